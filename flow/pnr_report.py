#!/usr/bin/env python3
"""Checks a finished OpenROAD flow run of one block and prints its figures:
flow metrics, DRC report, synthesis statistics, sign-off STA, routing check
and the synchronizer chains. Fails on a missing file, figure or section, an
unparsed line, an unrouted net, a DRC or antenna violation, negative slack,
a port without a timed path or a clock period other than the requirements'."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
failures = []


def fail(message):
    failures.append(message)
    print("FAIL: " + message)


def read_text(path):
    if not os.path.isfile(path):
        fail("missing file " + path)
        return None
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_metrics(path):
    """The flow's json repeats some keys (power once per corner); a key read
    here must not carry two different values."""
    text = read_text(path)
    if text is None:
        return {}
    metrics = {}
    conflicting = set()

    def keep(pairs):
        for key, value in pairs:
            if key in metrics and metrics[key] != value:
                conflicting.add(key)
            metrics[key] = value
        return metrics

    try:
        json.loads(text, object_pairs_hook=keep)
    except ValueError as error:
        fail("unparsable json %s: %s" % (path, error))
        return {}
    return {"values": dict(metrics), "conflicting": conflicting, "path": path}


def metric(metrics, key):
    if not metrics:
        return None
    if key in metrics["conflicting"]:
        fail("%s: %s has two different values" % (metrics["path"], key))
        return None
    if key not in metrics["values"]:
        fail("%s: no %s" % (metrics["path"], key))
        return None
    value = metrics["values"][key]
    if not isinstance(value, (int, float)):
        fail("%s: %s is not a number (%r)" % (metrics["path"], key, value))
        return None
    return value


TIMING_LINE = re.compile(
    r"^TIMING corner=(?P<corner>\w+) (?:"
    r"constraints_complete=(?P<complete>[01])"
    r"|clock=(?P<clock>\S+) period_ps=(?P<period>[-0-9.]+)"
    r"|ports=(?P<ports>\d+) unconstrained_ports=(?P<unconstrained>\S+) constant_ports=(?P<constant>\S+)"
    r"|unannotated_drivers=(?P<unannotated>\S+)"
    r"|groups=(?P<groups>\d+) clocks=(?P<clocks>\S+)"
    r"|group=(?P<group>\S+) check=(?P<check>setup|hold) (?:slack_ps=(?P<slack>-?[0-9.]+)|slack=(?P<none>none))"
    r")$")


def check_sta(path, corner, periods):
    """Returns {(group, check): slack} for one corner."""
    text = read_text(path)
    if text is None:
        return {}
    slacks = {}
    seen = set()
    clocks = []
    for line in text.splitlines():
        if not line.startswith("TIMING"):
            continue
        match = TIMING_LINE.match(line)
        if not match:
            fail("%s: unparsed line: %s" % (path, line))
            continue
        if match["corner"] not in CORNERS:
            fail("%s: line for an unknown corner: %s" % (path, line))
        if match["corner"] != corner:
            continue
        if match["complete"] is not None:
            seen.add("complete")
            if match["complete"] != "1":
                fail("%s: check_setup found unconstrained endpoints or broken clocks" % corner)
        elif match["clock"] is not None:
            seen.add("period")
            want = periods.get(match["clock"])
            if want is None:
                fail("%s: clock %s is not one of the requirements' clocks" % (corner, match["clock"]))
            elif abs(float(match["period"]) - want) > 0.05:
                fail("%s: clock %s period %s ps, requirements %s ps"
                     % (corner, match["clock"], match["period"], want))
        elif match["ports"] is not None:
            seen.add("ports")
            if match["unconstrained"] != "none":
                fail("%s: ports without a timed path: %s" % (corner, match["unconstrained"]))
            print("PNR %s ports=%s constant_ports=%s" % (corner, match["ports"], match["constant"]))
        elif match["unannotated"] is not None:
            seen.add("parasitics")
            if match["unannotated"] != "0":
                fail("%s: %s drivers without extracted parasitics" % (corner, match["unannotated"]))
        elif match["groups"] is not None:
            seen.add("groups")
            clocks = match["clocks"].split(",")
        else:
            key = (match["group"], match["check"])
            if match["none"]:
                fail("%s: no timed path in group %s %s" % (corner, key[0], key[1]))
            else:
                slacks[key] = float(match["slack"])
    for section in ("complete", "period", "ports", "parasitics", "groups"):
        if section not in seen:
            fail("%s: %s: no %s line" % (path, corner, section))
    if sorted(clocks) != sorted(periods):
        fail("%s: clocks %s, requirements %s" % (corner, clocks, sorted(periods)))
    want = set()
    for source in clocks:
        for target in clocks:
            if source == target:
                want |= {(source, "setup"), (source, "hold")}
            else:
                want.add(("%s_to_%s" % (source, target), "setup"))
    for key in sorted(want - set(slacks)):
        fail("%s: %s: no slack figure for %s %s" % (path, corner, key[0], key[1]))
    return slacks


def check_route(path):
    text = read_text(path)
    if text is None:
        return
    figures = {}
    for line in text.splitlines():
        if not line.startswith("ROUTE"):
            continue
        match = re.match(r"^ROUTE (?:signal_nets=(\d+) unrouted_nets=(\d+)|design_is_routed=([01])"
                         r"|unrouted_net=(\S+))$", line)
        if not match:
            fail("%s: unparsed line: %s" % (path, line))
        elif match[1] is not None:
            figures["nets"], figures["unrouted"] = int(match[1]), int(match[2])
        elif match[3] is not None:
            figures["routed"] = match[3] == "1"
        else:
            print("PNR unrouted net %s" % match[4])
    if "unrouted" not in figures or "routed" not in figures:
        fail("%s: no routing figures" % path)
        return
    print("PNR signal_nets=%d unrouted_nets=%d" % (figures["nets"], figures["unrouted"]))
    if figures["unrouted"] or not figures["routed"] or figures["nets"] == 0:
        fail("unrouted nets: %d (design_is_routed %s)" % (figures["unrouted"], figures["routed"]))


def check_drc_report(path):
    """The detailed router's DRC report lists one violation a block opened by
    'violation type:'; an empty file means none."""
    text = read_text(path)
    if text is None:
        return
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if text.strip() and count == 0:
        fail("%s: not empty, but no violation found in it (unparsed)" % path)
    print("PNR drc_report_violations=%d" % count)
    if count:
        fail("%d DRC violations in %s" % (count, path))


def chain_flops_elaborated(path):
    """Synchronizer stages as elaborated: the width of each wrapper
    instance's chain register in the canonicalized RTLIL."""
    text = read_text(path)
    if text is None:
        return None
    total = 0
    module = None
    for line in text.splitlines():
        match = re.match(r"^module \\(\S+)$", line)
        if match:
            module = match[1]
            continue
        if module and re.match(r"^(vox_sync_bit|vox_reset_sync)(\$|$)", module):
            match = re.match(r"^\s*wire width (\d+) \\(sync_chain_reg|rst_chain_reg)$", line)
            if match:
                total += int(match[1])
    if total == 0:
        fail("%s: no synchronizer chain register found" % path)
        return None
    return total


INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\((\\\S+ |[^()]*?)\)")


def check_chains(netlist_path, elaborated):
    """Every chain flop is in the routed netlist, and each stage's D is
    driven directly by a cell of its own wrapper instance (no buffer or
    logic from outside was put into the chain)."""
    text = read_text(netlist_path)
    if text is None or elaborated is None:
        return
    drivers = {}
    flops = {}
    for match in INSTANCE.finditer(text):
        master, name, body = match[1], match[2].lstrip("\\"), match[3]
        pins = {pin: net.strip() for pin, net in PIN.findall(body)}
        for pin in ("Y", "Q", "QN", "CON", "SN", "H", "L"):
            if pin in pins:
                drivers[pins[pin]] = name
        chain = re.match(r"^(.*)/(sync_chain_reg|rst_chain_reg)\[(\d+)\]", name)
        if chain:
            flops[name] = (chain[1], int(chain[3]), master, pins.get("D"))
    print("PNR synchronizer_flops elaborated=%d routed=%d" % (elaborated, len(flops)))
    if len(flops) != elaborated:
        fail("%d synchronizer flops elaborated, %d in %s" % (elaborated, len(flops), netlist_path))
    for name, (prefix, stage, master, data_net) in sorted(flops.items()):
        if not master.startswith("DFF"):
            fail("synchronizer flop %s is a %s" % (name, master))
        if stage == 0:
            continue
        driver = drivers.get(data_net)
        if driver is None or not driver.startswith(prefix + "/"):
            fail("synchronizer stage %s: D net %s driven by %s, outside its chain" % (name, data_net, driver))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--block", required=True)
    parser.add_argument("--signoff", required=True)
    parser.add_argument("--periods", required=True)
    parser.add_argument("--elapsed", type=int, required=True)
    args = parser.parse_args()
    base = os.path.join("asap7", args.block, "base")
    logs = os.path.join(args.work, "logs", base)
    reports = os.path.join(args.work, "reports", base)
    results = os.path.join(args.work, "results", base)

    periods = {}
    for item in args.periods.split():
        clock, _, value = item.partition("=")
        periods[clock] = float(value)
    if not periods:
        fail("no requirement clock periods (VOX_CLOCK_PERIODS)")

    stat = read_text(os.path.join(reports, "synth_stat.txt"))
    if stat is not None:
        cells = re.findall(r"^\s*(\d+)\s+([0-9.]+)\s+cells$", stat, re.MULTILINE)
        if not cells:
            fail("synth_stat.txt: no cell total")
        else:
            print("PNR synth_cells=%s synth_area_um2=%s" % cells[-1])

    route = read_metrics(os.path.join(logs, "5_2_route.json"))
    drc = metric(route, "detailedroute__route__drc_errors")
    if drc is not None:
        print("PNR detailedroute_drc_errors=%d" % drc)
        if drc:
            fail("detailed route left %d DRC errors" % drc)
    antenna = metric(route, "detailedroute__antenna__violating__nets")
    if antenna is not None:
        print("PNR detailedroute_antenna_violating_nets=%d" % antenna)
        if antenna:
            fail("detailed route left %d nets with antenna violations" % antenna)
    check_drc_report(os.path.join(reports, "5_route_drc.rpt"))

    finish = read_metrics(os.path.join(logs, "6_report.json"))
    flow_figures = {}
    for key in ("finish__timing__setup__ws", "finish__timing__hold__ws",
                "finish__timing__drv__setup_violation_count", "finish__timing__drv__hold_violation_count",
                "finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
                "finish__design__instance__utilization"):
        flow_figures[key] = metric(finish, key)
        if flow_figures[key] is not None:
            print("PNR %s=%s" % (key, flow_figures[key]))
    for key in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
        if flow_figures[key] is not None and flow_figures[key] < 0:
            fail("flow reports %s = %s" % (key, flow_figures[key]))
    for key in ("finish__timing__drv__setup_violation_count", "finish__timing__drv__hold_violation_count"):
        if flow_figures[key]:
            fail("flow reports %s = %s" % (key, flow_figures[key]))

    # Each figure is the worse of the shared-session STA and the corner's
    # own-library STA.
    worst = {}
    shared_worst = {}
    for corner in CORNERS:
        shared = check_sta(os.path.join(args.signoff, "sta.log"), corner, periods)
        alone = check_sta(os.path.join(args.signoff, "sta_%s.log" % corner), corner, periods)
        for key in sorted(set(shared) | set(alone)):
            slack = min(shared.get(key, float("inf")), alone.get(key, float("inf")))
            print("PNR %s group=%s %s_slack_ps=%.1f (shared session %s, own libraries %s)"
                  % (corner, key[0], key[1], slack, shared.get(key, "none"), alone.get(key, "none")))
            if slack < 0:
                fail("%s: negative %s slack %.1f ps in group %s" % (corner, key[1], slack, key[0]))
            check = (corner, key[1])
            worst[check] = min(slack, worst.get(check, slack))
            if key in shared:
                shared_worst[check] = min(shared[key], shared_worst.get(check, shared[key]))
    for corner in CORNERS:
        if (corner, "setup") in worst and (corner, "hold") in worst:
            print("PNR %s routed_wns_ps=%.1f routed_whs_ps=%.1f"
                  % (corner, worst[(corner, "setup")], worst[(corner, "hold")]))

    # The sign-off STA reads the corners as the flow does, so its worst slack
    # over both corners must be the flow's own finish figure.
    for check, key in (("setup", "finish__timing__setup__ws"), ("hold", "finish__timing__hold__ws")):
        ours = [shared_worst[(corner, check)] for corner in CORNERS if (corner, check) in shared_worst]
        if len(ours) == len(CORNERS) and flow_figures[key] is not None \
                and abs(min(ours) - flow_figures[key]) > 0.1:
            fail("sign-off worst %s %.1f ps differs from the flow's %s %.2f ps"
                 % (check, min(ours), key, flow_figures[key]))

    check_route(os.path.join(args.signoff, "route_check.log"))
    check_chains(os.path.join(results, "6_final.v"),
                 chain_flops_elaborated(os.path.join(results, "1_1_yosys_canonicalize.rtlil")))

    print("PNR flow_wall_time_s=%d" % args.elapsed)
    if failures:
        print("FAIL pnr-%s: %d checks failed" % (args.block, len(failures)))
        return 1
    print("PASS pnr-%s" % args.block)
    return 0


if __name__ == "__main__":
    sys.exit(main())
