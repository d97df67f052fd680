#!/usr/bin/env python3
"""Checks a finished OpenROAD flow run of one block (flow/pnr.sh): reads every
figure into one table and prints it; fails on a missing file or figure, a line
or figure it does not understand, or a figure that misses its rule."""
import json, os, re, sys

LOGS = {"sta": ("WC", "BC"), "sta_WC": ("WC",), "sta_BC": ("BC",)}  # the flow's shared session; each corner alone
QUALIFIERS = ("corner", "clock", "group", "check")  # name a figure; the other fields of a line are figures
figures, failures = {}, []
fail = lambda message: failures.append(message) or print("FAIL: " + message)
number = lambda value: float(value) if re.match(r"^-?[0-9.]+(e[-+]?[0-9]+)?$", str(value)) else float("nan")
read = lambda path: open(path, encoding="utf-8", errors="replace").read() if os.path.isfile(path) else (
    fail("missing file " + path) or "")

def json_figures(path, keys):
    """The flow's json repeats some keys (once per corner): a key read here must carry one value."""
    pairs = []
    try:
        json.loads(read(path) or "{}", object_pairs_hook=lambda items: pairs.extend(items) or {})
    except ValueError as error:
        fail("unparsable json %s: %s" % (path, error))
    for key in keys:
        values = set(repr(value) for name, value in pairs if name == key)
        figures.update({key: values.pop()} if len(values) == 1 else {})
        if values:
            fail("%s: %s has two values" % (path, key))

def line_figures(path, tag, prefix, corners=("",)):
    """Lines "<tag> name=value ...", as flow/sta_report.tcl and flow/pnr_check.tcl print them."""
    for line in [line for line in read(path).splitlines() if line.startswith(tag)]:
        fields = dict((name, value) for name, _, value in (field.partition("=") for field in line.split()[1:]))
        if line.split()[0] != tag or not all(fields.values()) or fields.get("corner", "") not in corners:
            fail("%s: unparsed line: %s" % (path, line))
        for name in [name for name in fields if name not in QUALIFIERS]:
            figures[" ".join([prefix] + [fields[key] for key in QUALIFIERS if key in fields] + [name])] = fields[name]

def chains(rtlil, netlist, modules):
    """Chain flops elaborated and routed (flops named as a chain stage; the flow names its tie cells
    after their load). Each stage's D comes from the previous stage through buffers (hold repair)
    and inverters only, keeping its value (QN inverts)."""
    bodies = re.findall(r"^module \\(\w+)\S*$(.*?)^end$", read(rtlil), re.M | re.S)
    elaborated = sum(int(width) for module, body in bodies if module in modules
                     for width in re.findall(r"^ *wire width (\d+) \\(?:sync|rst)_chain_reg$", body, re.M))
    cells, drivers, flops, count, buffers = {}, {}, {}, 0, 0
    for master, name, body in re.findall(r"^\s*(\w+)\s+\\?(\S+)\s*\((.*?)\);", read(netlist), re.M | re.S):
        pins = cells[name] = dict(re.findall(r"\.(\w+)\((\\\S+|[^()]*?) ?\)", body), master=master)
        drivers.update((net, (name, pin)) for pin, net in pins.items() if pin in "Y Q QN CON SN H L".split())
        chain = re.match(r"^(.*/(?:sync|rst)_chain_reg)\[(\d+)\]", name) if master.startswith("DFF") else None
        flops.update({(chain[1], int(chain[2])): name} if chain else {})
        count += bool(chain)
    for (chain, stage), name in sorted(flops.items()):
        driver, path = drivers.get(cells[name].get("D"), ("", "")), []
        while stage and driver[0] and re.match(r"(BUF|HB\d|INV)", cells[driver[0]]["master"]) and len(path) < 8:
            path.append(cells[driver[0]]["master"])
            driver = drivers.get(cells[driver[0]].get("A"), ("", ""))
        buffers += sum(not master.startswith("INV") for master in path)
        inverted = (sum(master.startswith("INV") for master in path) + (driver[1] == "QN")) % 2
        if stage and (driver[0] != flops.get((chain, stage - 1)) or inverted):
            fail("synchronizer flop %s: D from %s through %s, not from stage %d" % (name, driver, path, stage - 1))
    figures.update(sync_flops_elaborated=elaborated, sync_flops_routed=count, sync_stage_buffers=buffers)

if len(sys.argv) != 7:
    sys.exit("usage: pnr_report.py WORK BLOCK SIGNOFF_DIR 'clock=period_ps ...' 'sync modules' ELAPSED_S")
work, block, signoff, period_list, sync_modules, elapsed = sys.argv[1:]
where = lambda kind, name: os.path.join(work, kind, "asap7", block, "base", name)
periods = dict((clock, float(value)) for clock, _, value in (item.partition("=") for item in period_list.split()))
groups = [(a if a == b else a + "_to_" + b) + " " + check for a in sorted(periods) for b in sorted(periods)
          for check in (("setup", "hold") if a == b else ("setup",))]
sta = lambda *names: ["%s %s %s" % (log, corner, name) for log in LOGS for corner in LOGS[log] for name in names]
slacks = sta(*(group + " slack_ps" for group in groups))
async_inputs = os.environ.get("VOX_ASYNC_INPUTS", "").split()  # inputs whose set/clear-arc paths are reported
async_slacks = sta(*("from_%s %s slack_ps" % (port, check) for port in async_inputs for check in ("setup", "hold")))
async_ends = sta(*("from_%s %s data_endpoints" % (port, check) for port in async_inputs for check in ("setup", "hold")))
for cells, area in re.findall(r"^\s*(\d+)\s+([0-9.]+)\s+cells$", read(where("reports", "synth_stat.txt")), re.M):
    figures.update(synth_cells=cells, synth_area_um2=area)  # the last total is the design's
drc = ["detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"]
flow = ["finish__" + key for key in ("timing__setup__ws timing__hold__ws timing__drv__setup_violation_count "
        "timing__drv__hold_violation_count design__instance__count__stdcell design__instance__area__stdcell "
        "design__instance__utilization").split()]
for name, keys in (("5_2_route.json", drc), ("6_report.json", flow)):
    json_figures(where("logs", name), keys)
report = read(where("reports", "5_route_drc.rpt"))
violations = len(re.findall(r"^\s*violation type:", report, re.M))
figures.update({"drc_report_violations": violations} if violations or not report.strip() else {})  # else unparsed
for log, corners in LOGS.items():
    line_figures(os.path.join(signoff, log + ".log"), "TIMING", log, corners)
line_figures(os.path.join(signoff, "route_check.log"), "ROUTE", "route")
chains(where("results", "1_1_yosys_canonicalize.rtlil"), where("results", "6_final.v"), sync_modules.split())

rules = [  # figures (each must be there), rule, what a miss means
    (drc + flow[2:4] + ["drc_report_violations", "route unrouted_nets"], lambda v: number(v) == 0, "violations"),
    (flow[:2], lambda v: number(v) >= 0, "the flow's worst slack is negative"),
    (flow[4:] + ["synth_cells", "route signal_nets"], lambda v: number(v) > 0, "no cells or nets"),
    (["route design_is_routed"], lambda v: v == "1", "routing check"),
    (sta("constraints_complete"), lambda v: v == "1", "check_setup: unconstrained or broken timing"),
    (sta("clocks"), lambda v: sorted(v.split(",")) == sorted(periods), "clocks other than the requirements'"),
    (sta("unconstrained_ports"), lambda v: v == "none", "ports without a timed path"),
    (sta("unannotated_drivers"), lambda v: v == "0", "drivers without extracted parasitics"),
    (slacks + async_slacks, lambda v: number(v) >= 0, "negative slack"),
    (async_ends, lambda v: number(v) > 0, "no data path timed through the set and clear arcs"),
    (sta("ports", "constant_ports", "groups"), lambda v: True, "")] + [
    (sta(clock + " period_ps"), lambda v, want=want: abs(number(v) - want) <= 0.05, "period vs requirements")
    for clock, want in periods.items()] + [
    (["sync_flops_routed"], lambda v: v == figures["sync_flops_elaborated"] and (v > 0) == bool(sync_modules.split()),
     "synchronizer flops routed vs elaborated in the modules: " + (sync_modules or "none"))]
for keys, rule, what in rules:
    for key in keys:
        if key not in figures or not rule(figures[key]):
            fail("%s: %s = %s" % (what, key, figures[key]) if key in figures else "no figure %s (%s)" % (key, what))
known = set(key for keys, _, _ in rules for key in keys)
for key in [key for key in figures if key.split()[0] in list(LOGS) + ["route"] and key not in known]:
    fail("unexpected figure (slack of no timed path, unrouted net, unknown field): %s = %s" % (key, figures[key]))
for check, key in (("setup", flow[0]), ("hold", flow[1])):  # sign-off reads the corners as the flow does
    ours = min([number(figures.get(name)) for name in slacks if name.split()[::3] == ["sta", check]] or [float("nan")])
    if not abs(ours - number(figures.get(key))) <= 0.1:
        fail("the flow's %s = %s, the sign-off worst %s slack %.1f" % (key, figures.get(key), check, ours))
figures.update(("worst %s %s slack_ps" % (corner, group), min(number(figures.get("%s %s %s slack_ps" % (
    log, corner, group))) for log in ("sta", "sta_" + corner))) for corner in LOGS["sta"] for group in groups)
figures["flow_wall_time_s"] = elapsed
for key, value in figures.items():
    print("PNR %s=%s" % (key, value))
print("%s pnr-flow-%s: %d checks failed" % ("FAIL" if failures else "PASS", block, len(failures)))
sys.exit(1 if failures else 0)
