# vox blocks: vox_scan and its companion blocks

Verilog-2005 blocks for a digital I/O chip that drives railway-interlocking
safety outputs. Each block has its own top module, specification, file list,
bound checkers, tests, SDC and flow settings, and is usable alone.

| block | specification | what it is | state |
|---|---|---|---|
| `vox_scan` | `doc/spec.rst`, `doc/vox_scan.bsd` | IEEE 1149.1 TAP and boundary-scan register with a TCK stall guard | release 1.2 (see Release 1.2) |
| `vox_fmon` | `doc/vox_fmon.rst` | clk_sys frequency and loss-of-clock monitor against a reference clock | release 1.1 (see Release 1.1 of vox_fmon) |
| `vox_xchk` | `doc/vox_xchk.rst` | two-out-of-two cross-checker for redundant output channels | release 1.0 (see Release 1.0 of vox_xchk) |
| `vox_lbist` | `doc/vox_lbist.rst` | power-on pin-loopback self-test sequencer that drives a 1149.1 target from clk_sys | spec, RTL, checkers, unit and top-level tests; coverage, formal, mutants and pnr not run yet |
| `vox_spi2jtag` | `doc/vox_spi2jtag.rst` | SPI-to-JTAG master for the safety processor | spec, RTL, checkers, top-level tests and a CRC unit test; coverage, formal, mutants and pnr not run yet |

Common units, used by the blocks and specified in `doc/vox_common.rst`
(`doc/vox_jtag_master.rst` for the engine): the record arbiter
`vox_evt_arb`, the config front end `vox_cfg_front`, the asynchronous FIFO
`vox_async_fifo`, the reset-safe bundle handshake `vox_bundle_sync`, the
glitch-free clock switch `vox_clk_mux`, the wrappers `vox_sync_bit`,
`vox_reset_sync` and `vox_regfile`, and the JTAG master engine
`vox_jtag_master` that vox_lbist and vox_spi2jtag share (linted, elaborated
and tested like a block: `test-vox_jtag_master`).

**vox_scan** adds a *stall guard* to the TAP: when EXTEST owns the pins and
TCK stops for the configured number of clk_sys cycles, every output pin
takes its configured safe value and enable, TDO_oe drops and a TRIP record
is sent; the override holds until the TAP passes through Test-Logic-Reset.
SAMPLE/PRELOAD never touches the pins. `doc/vox_scan.bsd` is a hand-written
BSDL file for the default parameters, checked against the RTL by
`top-bsdl`.

| parameter | default |
|---|---|
| N_BIDIR, N_IN | 16, 4 (52 boundary cells) |
| IR_LEN | 5 |
| IDCODE | 32'h1B5C_A0C3 |
| IDCODE_OP, SAMPLE_OP, EXTEST_OP | 00001, 00010, 00110 (BYPASS is all ones) |
| STALL_CYCLES | 800000 (2 ms at 400 MHz), 64 to 2^20-1 |
| RESET_SAFE_O, RESET_SAFE_OE | all zeros |

All blocks share one config-word and event-record format (`rtl/vox_defs.vh`:
config `[31:24]` index, `[23:0]` value, READ of the active set at 0x80 +
field and of the shadow set at 0xC0 + field, COMMIT 0x40, DISCARD 0x41,
reject codes 1 to 5 with the same meanings; records `[31:28]` type, `[27]`
lost, `[26:20]` tag, `[19:0]` value, types 5 to 7 COMMIT, CFG_ERROR and
READBACK). One `vox_cfg_front` and one `vox_evt_arb` carry them in every
block.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `<block>.f` lists a block's design, `<block>_checkers.f` its bound checkers; `vox_*.v` without a block name are the common units |
| `rtl/checkers/` | bound SystemVerilog checkers (one per unit and one per top; the three plain wrappers have none), each block's cover module and property checker; simulation only |
| `tests/unit/<unit>/` | vox_scan's and the common units' unit testbenches (SystemVerilog, Verilator), each with a `unit.mk` |
| `tests/model/`, `tests/top/` | vox_scan's C++ reference model and Verilator top-level harness and tests, OpenOCD and sigrok checks, parameter sets (`params.mk`) |
| `tests/<block>/` | each companion block's (and the engine's) unit tests, model and top-level harness |
| `tests/netlist/` | ports-only testbenches run on the synthesized and routed netlists of vox_scan, vox_fmon and vox_xchk |
| `tests/mutants/` | the mutant tables per block (deliberate test bugs), the line draw, the line follower and the runner |
| `tests/cases/` | test inputs written by the project (OpenOCD configs, scripted TAP sequence) |
| `formal/` | SymbiYosys proofs (`<unit>.sby`, `<unit>_props.sv`; companion blocks' units carry the block's short name) |
| `constraints/<block>.sdc` | clocks, port delays and crossing exceptions, each with its reason |
| `flow/` | Yosys elaboration script, ORFS `<block>_config.mk` for ASAP7, synthesis/STA, CTS and pnr scripts, flow hooks |
| `mk/` | make fragments: the companion blocks and the engine, coverage, formal, mutants, pnr, the canned recipe of a parameter's elaboration check |

## Build and test

The test command, which `.ci/run` runs after installing its packages:

    make -j"$(nproc)" lint test elab coverage formal
    make mutants

- `make lint`: per block, Verilator `-Wall` (Verilog-2005) on the RTL,
  Verilator again with the checkers, slang `-Werror` on both; Verible's
  format check on every `.v` and `.sv` file.
- `make test`: every block's tests (`test-vox_scan`, `test-vox_fmon`,
  `test-vox_xchk`, `test-vox_jtag_master`, `test-vox_lbist`, `test-vox_spi2jtag`): unit tests
  (`make unit-<name>`) and top-level tests (`make top-<name>`), each on
  fixed named seeds, from random initial state (`--x-initial unique`,
  `+verilator+rand+reset+2`), with the bound checkers on (`--assert`). A
  seed written `N:xfail` in a test's seed list is a known failure listed
  below: it runs, prints XFAIL or XPASS and does not fail the target. Each
  test binary is built once for all its seeds; `VSIM_JOBS` (default 2) sets
  the threads of each Verilator build.
- `make elab`: per block, Yosys reads the whole design (slang front end),
  flattens it and fails on any latch, combinational loop, undriven or
  multiply driven net.
- `make coverage`, `make formal`, `make mutants`: the closure checks of the
  released blocks (`COVERAGE_BLOCKS` in `mk/coverage.mk`, `FORMAL_BLOCKS`
  in `mk/formal.mk`, every table in `tests/mutants/`); per block
  `coverage-<block>`, `formal-<block>`, `mutants-<block>`. Mutant copies run
  one a core (`MUTANT_JOBS`, default the number of cores) with
  single-threaded builds.
- Outside CI: `make synth-timing-<block>` (ORFS synthesis and OpenSTA at WC
  and BC on the unplaced netlist), `make cts-timing-<block>` (through
  clock-tree synthesis), `make pnr` (`pnr-vox_scan`, `pnr-vox_fmon`,
  `pnr-vox_xchk`: a routed layout with its sign-off checks and the netlist
  simulations), `make netlist-test-<block>` and `make netlist-reset-x-<block>`.

`.ci/run` installs `sigrok-cli`, `openocd`, `make`, `g++` and `python3` from
Debian and expects Verilator 5.052 (with `verilator_coverage`), slang,
Verible, Yosys (with read_slang and yosys-abc), SymbiYosys and Yices on
PATH, as on the EDA image this project is developed on; it fails if any is
missing. It needs no HOME.

`.ci/run` (lint, test, elab, coverage, formal and mutants of every block
named above) passed from a clean clone with an empty HOME in 41 min 30 s
on this 8-core machine (2.0 GHz Xeon) with nothing beside it: above the
30-minute aim (earlier runs of fewer tests took 36 min 39 s and 26 min
33 s; where the time between them went was not measured). The run of
36 min 39 s, restricted to 2 cores (`taskset -c 0,1`, so `nproc` gives
2), was cut by a 125-minute time-out in the mutants, with 89 of 90
mutants started: it does not fit a 120-minute limit on 2 cores (Known
issues).
No seed is marked xfail.

## Lint waivers

| waiver | where | reason |
|---|---|---|
| UNUSEDPARAM | `rtl/vox_defs.vh` and every block's `rtl/<block>_defs.vh` | each includer uses only some of the shared constants |
| SYNCASYNCNET | `rtl/vox_reset_sync.v` | a reset synchronizer's last stage is both chain data and a downstream asynchronous reset |
| SYNCASYNCNET | `rtl/vox_scan.v` (`trst_n`) | trst_n resets the TAP asynchronously, and the event source samples its level at tck rising edges to tell whether the TAP stays in Test-Logic-Reset (with tck running trst_n has tms timing, which the SDC times) |
| PINCONNECTEMPTY | `rtl/vox_fmon.v` (record FIFO, both bundles) | the FIFO's write-side reset output is not needed (no clk_ref flop takes it); neither bundle's source needs to know a word's fate |
| PINCONNECTEMPTY | `rtl/vox_scan_cfg_ctrl.v`, `rtl/vox_xchk_cfg_ctrl.v`, `rtl/vox_fmon_cfg_ctrl.v`, `rtl/vox_lbist_cfg_ctrl.v` (config front end) | each block uses only the front-end outputs its field table needs (a block whose words all apply one edge after their handshake needs no word_valid or verdict) |
| PINCONNECTEMPTY | `rtl/vox_lbist.v` (engine status, sequencer phase) | the sequencer never lets the engine stall and takes bad words as records; only the checker reads the phase flag |
| DECLFILENAME | `rtl/checkers/vox_*_cover.sv`, `rtl/checkers/vox_*_props_chk.sv` | one simulation-only file holds the cover or property module of every unit of a block |
| UNUSEDSIGNAL, PROCASSINIT, SYNCASYNCNET | checker lint run only (`Makefile`) | checkers observe part of what they bind to, start their bookkeeping from a declared value and sample asynchronous resets on a clock |

## Release 1.2 (vox_scan)

Changes from 1.1:

- A Test-Logic-Reset entry by trst_n in the tck cycle right after the first
  rising edge at which trst_n is high again is recorded (TAP_RESET, cause
  trst_n), like every other entry: the event source takes "the previous
  edge left the TAP in reset" from trst_n's level at that edge, sampled like
  tms, instead of from the flag of trst_n asserted since the edge before.
  The specification's limit that accepted the loss is gone.
- Every port has a minimum delay for hold: inputs may change at the clock
  edge (`-min 0`), outputs hold for a 40 ps receiver hold time (an ASAP7
  DFFHQNx1's, `-min -40`); the 20 % delays stay for setup. The layout
  repairs hold at every port path (744 hold buffers in clock-tree
  synthesis, with the repair's buffer cap raised from 20 % to 50 % of the
  instances: `flow/hold_repair.tcl`).
- The sign-off STA and every flow stage time paths through asynchronous set
  and clear arcs (OpenSTA's `sta_preset_clear_arcs_enabled`, off by default,
  which left them neither timed nor reported): trst_n through the TAP, IR,
  trst-flag and tdo flops into the event FIFO's storage, Gray pointer and
  lost flags, to tdo and tdo_oe, and through the EXTEST latch to the pad mux
  and the clk_sys synchronizers. Those into clk_sys are bound to one clk_sys
  period from trst_n's arrival (an exception with its reason in the SDC);
  `make pnr-vox_scan` reports trst_n's own worst setup and hold slack and
  the data endpoints its timed paths reach.

Each check below was run on the 1.2 RTL at the default parameters (and,
where named, at the second parameter set of `tests/top/params.mk`).

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint-vox_scan`, `elab-vox_scan` | Verilator, slang, Verible; Yosys elaboration | clean |
| tests | `test-vox_scan` | the 1.1 unit and top-level tests; `unit-evt_src` and `top-events` (both sets) expect the record, and `top-events` runs the sequence that lost it (fails on the 1.1 RTL) | all pass |
| coverage | `coverage-vox_scan` | as for 1.1 | lines 410/410 (100 %), branches 226/226 (100 %), per file and overall, target 90 %; 90 of 90 cover points hit |
| formal | `formal-vox_scan` | the 36 tasks of 1.1 (no task covers evt_src) | all PASS |
| mutants | `mutants-vox_scan` | the 30 rows of 1.1 (no row is on a changed line) | 29 killed, 1 proved equivalent by eqy (c13), 0 waived |
| layout | `pnr-vox_scan` | stock ORFS through finish on ASAP7 at WC and BC with the minimum port delays and set/clear arcs timed, sign-off STA on the routed netlist and SPEF | routed worst setup slack WC 944.1 (tck to clk_sys, the trst_n path) / BC 1269.7 ps (clk_sys), worst hold slack WC 81.2 / BC 22.1 ps (clk_sys); trst_n setup WC 944.1 / BC 1485.7, hold WC 143.3 / BC 41.7 ps, 223 data endpoints; 0 DRC, 0 antenna, 0 of 3668 nets unrouted, 22 of 22 synchronizer flops intact (see Synthesis and layout) |
| netlist simulation | `pnr-vox_scan` | ports-only testbench in Icarus on the ASAP7 cell models, on the synthesized and on the routed netlist | pass on both netlists: stall trip and release with 7 of 7 records, trip at threshold + 1.88; from X, every control output known after reset (5 of 5 records) |

## Release 1.1 (vox_scan)

Kept as it was measured (the table below); its layout was constrained with
20 % port delays as the minimum too, and did not time set/clear arcs.


Changes from 1.0 (vox_scan's ports and behaviour are unchanged but for the
lost rule):

- The record arbiter and the front half of the config controller are the
  common `vox_evt_arb` and `vox_cfg_front`; an abc pdr miter proof showed
  the new cfg_ctrl and arbiter equal to the old ones at every port from
  reset at 16 and 20 pins.
- The event FIFO (`vox_async_fifo`) reads full while its write side is in
  reset, and a TCK event refused then sets lost in the next record: the
  lost rule's rst_sys exception is gone (one corner stays, see Known
  issues).
- The stall-guard trip and no-trip bounds are proved at threshold 64, at
  800,000 and for any constant threshold 64 to 2^20 - 1.
- Synchronizer chains keep their flops but are no longer dont_touch, so
  hold repair reaches the nets between stages.

Each check below was run on the 1.1 RTL at the default parameters (and,
where named, at the second parameter set of `tests/top/params.mk`: 20 pins,
3 inputs, an 8-bit IR with other opcodes and IDCODE, threshold 200, nonzero
reset safe set).

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint-vox_scan`, `elab-vox_scan` | Verilator, slang, Verible; Yosys elaboration | clean |
| unit tests | `unit` | vox_scan's 17 unit targets and the common units' (`vox_evt_arb` at 1, 2, 3 and 8 inputs, `vox_cfg_front` with and without COMMIT_ACK), 4 seeds each | all pass |
| top-level tests | `top-*` | stall, sample, tap, corner, config, events, events-reset, soak, bsdl, fasttck, cov-guard-lost, OpenOCD, sigrok; the same at the second set except bsdl and sigrok | all pass |
| coverage | `coverage-vox_scan` | all unit tests and the default-set top-level tests (seed 1, soak shortened), Verilator line and branch counters; 2 exclusions with reasons (`tests/coverage_exclusions_vox_scan.txt`) | lines 410/410 (100 %), branches 226/226 (100 %), per file and overall, target 90 %; 90 of 90 test-plan cover points hit |
| formal | `formal-vox_scan` | 36 SymbiYosys tasks over 7 units (abc pdr or smtbmc k-induction, none bounded-only), table in the specification's section "Formal proofs"; the stall bounds at 8..12 (pdr, no helper invariants), 64, 800,000 and any legal threshold (k-induction, depth 6) | all PASS |
| mutants | `mutants-vox_scan` | the 30 rows of 1.0 (`tests/mutants/vox_scan.tsv`), following their lines; 7 rows whose lines the common units replaced drawn again from the unit that now holds them (the table's header lists them) | 29 killed, 1 proved equivalent by eqy (c13: the TAP controller's unreachable `default` arm), 0 waived |
| layout | `pnr-vox_scan` | stock ORFS through finish on ASAP7 at WC and BC, sign-off STA on the routed netlist and SPEF | routed WNS WC 1196.0 / BC 1304.0 ps, WHS WC 81.7 / BC 22.8 ps; 0 DRC, 0 antenna, 0 of 3173 nets unrouted, 22 of 22 synchronizer flops intact |
| netlist simulation | `pnr-vox_scan` | ports-only testbench in Icarus on the ASAP7 cell models, on the synthesized and on the routed netlist | pass on both netlists: stall trip and release with 7 of 7 records, trip at threshold + 1.88; from X, every control output known after reset (5 of 5 records) |

## Release 1.0 (vox_scan)

Kept as it was measured: lint, elab, 17 unit targets, the top-level tests at
both parameter sets, coverage (lines 398/398, branches 218/218, 90/90 cover
points), 21 formal tasks (stall bounds at thresholds 8 to 12 only), 30
mutants (28 killed, 1 equivalent, 1 waived), `make pnr` (routed WNS WC
1162.3 / BC 1302.6 ps, WHS WC 37.5 / BC 3.8 ps, 0 DRC, 0 of 3024 nets
unrouted) and both netlist simulations, all passing; `.ci/run` took 17 min
49 s.

## Measured figures (vox_scan)

Each figure is printed by the named make target (the `FIGURE` lines of
`make test`, beside their targets; a test fails when its figure misses).

| figure | target (requirements) | measured | make target |
|---|---|---|---|
| trip latency after the last tck rising edge, stopped high and low, every TAP state with EXTEST active | <= threshold + 4 | threshold + 1.08 to threshold + 2.00 (both parameter sets) | `top-stall`, `top-stall-p2` |
| trip latency over 16 synchronizer phases, including the late-capture case | <= threshold + 4 | threshold + 2 to threshold + 3 | `unit-stall_guard` |
| trip bound and no-trip bound, any activity phase | <= threshold + 4; none at a period of threshold - 4 | proved at 64, 800,000 and any legal threshold (bounds tight to one cycle) | `formal-stall_guard-trip_t64`, `-trip_t800k`, `-trip_legal`, `-no_trip_*` |
| trips with a tck period of threshold - 4 | 0 | 0 | `unit-stall_guard`, `top-corner`, `top-corner-p2` |
| trip at a tck period of threshold + 4 | within threshold + 4 | threshold + 2.00, none missed | `top-corner` |
| trip latency with f_tck = f_clk_sys / 3, / 2, / 1.5, phases swept, stopped high and low | <= threshold + 4 | at most threshold + 2.00, none missed; early trips while TCK runs are counted (only with jitter at 1.5 and at ratio 0.5) | `top-fasttck`, `top-fasttck-p2` |
| pad_o/pad_oe differing from core under SAMPLE/PRELOAD, tck far below the threshold | 0 cycles | 0 | `top-sample`, `top-sample-p2` |
| COMMIT effective after its s_cfg handshake | <= 4 cycles | 1 cycle | `unit-cfg_ctrl`, `top-config` |
| config words accepted a cycle when no record waits | 1 | 1.000 | `unit-cfg_ctrl`, `top-config`, `unit-vox_cfg_front` |
| event records a cycle, sink always ready | 1 | 1.000 | `unit-evt_arb`, `top-events`, `unit-vox_evt_arb` |
| TCK events refused during the event FIFO's write-side reset and reported by lost | all | 5 of 5 a seed | `top-events-reset`, `top-events-reset-p2` |
| Test-Logic-Reset entries by trst_n recorded, one in the tck cycle after the TAP left reset included | all (no silent loss) | all, TAP_RESET cause trst_n, lost 0 | `top-events`, `top-events-p2`, `unit-evt_src` |
| shadow, active, STATUS and count readback against the model | equal | 0 mismatches | `top-config`, `top-config-p2` |
| OpenOCD: TAPs found, IR length, IDCODE | 1, 5, 0x1b5ca0c3 | 1, 5, 0x1b5ca0c3 | `top-openocd` |
| OpenOCD at the second set | 1, 8, 0x2e7f3a95 | 1, 8, 0x2e7f3a95 | `top-openocd-p2` |
| BSDL rows, opcodes and capture pattern against the RTL | all | 52 rows, 4 instructions, IDCODE and Capture-IR | `top-bsdl` |
| sigrok JTAG decoder state sequence against the model | equal | equal | `top-sigrok` |

`top-stall` also prints the latency from the last tck edge of either kind;
its minimum is negative where TCK stops low after a long high phase, since
the guard counts from the last rising edge (the specification's Latency
budget).

### Synthesis and layout

`make pnr-vox_scan`: the stock ORFS flow through finish on ASAP7 (slang
front end, `-noabc`), then OpenSTA on the routed netlist with extracted
parasitics at WC and BC, each corner timed both in the flow's two-corner
session and alone with its own libraries (the worse is shown); clk_sys
2500 ps, tck 20000 ps, 100 ps setup and 30 ps hold uncertainty,
buffer-driven inputs, 3 fF output loads. Port delays: 20 % of the period
for setup; for hold, inputs may change at the edge (`-min 0`) and outputs
hold for a 40 ps receiver hold time (`-min -40`). Paths through
asynchronous set and clear arcs are timed in the sign-off STA and in every
flow stage (`flow/platform_hook.tcl`). Synchronizers keep their hierarchy
through synthesis (`flow/keep_hierarchy_synth.tcl`) and nothing is retimed;
their chains are not dont_touch, so hold repair may buffer a stage-to-stage
net, and the layout check traces every elaborated chain flop to a routed
flop fed by its previous stage through buffers only. Hold is repaired with
a 25 ps margin (`HOLD_SLACK_MARGIN`), so that the routed BC hold meets
20 ps (routing after repair takes about 2 ps); the repair may add buffers
up to 50 % of the instances (`flow/hold_repair.tcl`): at the flow's 20 %
it stopped with 631 buffers and 18.7 ps short, as every port path needs its
own hold delay. Worst slack in ps (the tck setup figure is trst_n, changing
at most 4000 ps after a falling edge, to tdo_oe through the tdo_oe flop's
clear, sampled 4000 ps before the next rising edge):

| corner | clk_sys setup | clk_sys hold | tck setup | tck hold | tck to clk_sys | clk_sys to tck | trst_n setup | trst_n hold |
|---|---|---|---|---|---|---|---|---|
| WC (slow) | 1123.3 | 81.2 | 1074.9 | 86.4 | 944.1 | 1756.8 | 944.1 | 143.3 |
| BC (fast) | 1269.7 | 22.1 | 1485.7 | 22.9 | 1487.3 | 1884.0 | 1485.7 | 41.7 |

| layout figure | value |
|---|---|
| cells after synthesis / area | 2623 / 379.8 um^2 |
| hold buffers inserted in clock-tree synthesis | 744 (430 endpoints with a hold violation before repair) |
| instances after finish (no fill) / area / utilization | 3887 / 465.9 um^2 / 49.6 % |
| detailed-route DRC, antenna violations | 0, 0 |
| unrouted signal nets | 0 of 3668 |
| data endpoints of trst_n's timed paths (setup / hold) | 223 / 188, among them the event FIFO's storage, write Gray pointer and the event source's lost flags |
| synchronizer flops elaborated / intact in the routed netlist (hold buffers inside chains) | 22 / 22 (23) |
| flow wall time | 1256 s (2 threads, loaded machine) |

`make synth-timing` (unplaced netlist, ideal clocks, before hold repair)
fails hold at the ports (WC -51.1, BC -53.1 ps clk_sys, as an input may
change at the edge) and BC tck hold by 1.2 ps (the `tck_activity` toggle's
own Q to D); the routed figures above settle both.

## vox_fmon

Measures clk_sys against an independent reference clock (clk_ref,
constrained at 100 MHz; defaults assume 25 MHz: WINDOW 250, expected count
4000, limits 3800 and 4200, RESP_TIMEOUT 16) and raises a sticky,
fail-safe `fault` (a clk_ref flop, set by rst_ref, cleared only by an
accepted CLEAR after an in-range window) when clk_sys is too slow, too fast
or stopped. The self-test swaps the limits for one window and fails in
hardware unless both swapped compares give their expected values; with
SELFTEST_PERIOD set the monitor runs it itself every SELFTEST_PERIOD judged
windows. Counts and commands cross in the common `vox_bundle_sync`, which
needs no order of the two resets. Measured by `make test-vox_fmon` (four
seeds a test):

| figure | target | measured | make target |
|---|---|---|---|
| judged windows at nominal and +-4 % clk_sys, no fault | >= 1000 windows over the seeds, 0 faults | 514 to 517 windows a seed (over 2,000 over 4 seeds), 0 faults, 0 LOW/HIGH/LOSS records | `top-fmon-range` |
| fault after clk_sys moves to +-6 %, 2x, 0.5x | within two windows plus the handshake time (2W + H = 505 reference cycles) | at most 458.2, none missed (32 changes) | `top-fmon-fault` |
| LOSS after clk_sys stops high or low, random phase | within W + RESP_TIMEOUT + 4 = 270 reference cycles | at most 258.2, none missed (32 stops) | `top-fmon-stop` |
| windows judged by a mixed set, COMMIT during a window | 0 | 0 of 322 | `top-fmon-commit` |
| a limit comparator stuck at "not below" or "not above", count between the limits | self-test fails, fault set | 2 of 2 (25 stuck and healthy cases as the model) | `unit-fmon_selftest` |
| periodic self-test every SELFTEST_PERIOD judged windows, beside commanded ones | as the model | 46 to 52 self-tests a seed (40 to 46 periodic, 6 commanded), all as the model | `top-fmon-periodic`, `unit-fmon_selftest` |
| records refused during the record FIFO's write-side reset | lost on the next record | 15 to 16 records refused a seed over 12 events; every first record after a refusal carried lost | `top-fmon-fifo_reset` |
| recovery from rst_ref and rst_sys in operation, in either order and overlapping | all | 12 of 12 a seed | `top-fmon-reset` |
| bundle words: none not sent, none twice, none changed while offered, one fate each, every reset pattern | 0 errors | 0 | `unit-fmon_bundle_sync`, `unit-fmon_bundle_powerup`, `formal-fmon_bundle_sync-*` |
| records under back-pressure | no silent loss | 0 silent losses (229 to 231 records a seed, 5 to 6 with lost) | `top-fmon-backpressure` |
| config words accepted a cycle | 1 | 1.000 | `unit-fmon_cfg_ctrl`, `top-fmon-config` |
| every reject code | as the model | codes 1, 2, 3, 5, 6, 7 seen, all as the model | `top-fmon-config` |
| a resync dropped by rst_ref while a COMMIT, CLEAR or SELFTEST waits (and after rst_sys): the first word after the bundle's return | the resync, the command once after it | 16 of 16 repetitions a seed (4 of each kind and 4 after rst_sys) | `top-fmon-resync_order`, `unit-fmon_cfg_ctrl` |
| an ended COMMIT's record with the record register busy and s_ready low again | enters at the first edge the register is empty, before any word's record | 8 of 8 repetitions a seed (6 with s_ready low again when the register frees) | `top-fmon-commit_ack`, `unit-fmon_cfg_ctrl` |

### Release 1.1 (vox_fmon)

Changes from 1.0 (ports, parameters, formats and the reference domain are
unchanged; the changes are in `vox_fmon_cfg_ctrl`):

- After a resync dropped by rst_ref, the resync goes before a COMMIT, CLEAR
  or SELFTEST waiting in the input register. cfg_ctrl takes the first cycle
  with the command bundle's s_ready high after a send as the end of that
  command, so in an idle cycle a stale level is a due resync. In 1.0 a
  waiting user command went in that first cycle, and the resync applied up
  to a window late.
- An ended COMMIT's acknowledge holds until the config front end takes it,
  so a second rst_ref (s_ready low again) no longer withdraws it. The COMMIT
  record enters at the first edge at which the record register is empty,
  ahead of any word's record.
- Checkers: the front end's acknowledge held until taken (COMMIT_ACK 1);
  cfg_ctrl's due resync and acknowledge judged from the checker's own record
  of the command bundle. Tests: `top-fmon-resync_order`,
  `top-fmon-commit_ack` and new `unit-fmon_cfg_ctrl` cases; all three fail
  on the 1.0 RTL.

Each check below was run on the 1.1 RTL at the default parameters.

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint-vox_fmon`, `elab-vox_fmon` | Verilator, slang, Verible; Yosys elaboration | clean |
| tests | `test-vox_fmon` | 7 unit targets and 12 top-level scenarios (those of 1.0, `resync_order` and `commit_ack`), fixed seeds | all pass |
| coverage | `coverage-vox_fmon` | every unit test and every top-level scenario (first seed); 3 exclusions with reasons (`tests/coverage_exclusions_vox_fmon.txt`) | lines 402/402 (100 %), branches 187/187 (100 %), per file and overall, target 90 %; 42 of 42 cover points hit |
| formal | `formal-vox_fmon` | the 6 tasks of 1.0 (none covers cfg_ctrl) | all PASS (abc pdr, complete proofs) |
| mutants | `mutants-vox_fmon` | the 30 rows of 1.0, following their lines; c13 drawn again from the same file and pool, as its line (the reset of a flop that 1.1 removed) is gone, and its waiver with it (the table's header) | 30 killed, 0 equivalent, 0 waived |
| layout | `pnr-vox_fmon` | stock ORFS through finish on ASAP7 at WC and BC, with the constraints of 1.0's second layout | pass: routed WNS WC 958.2 (clk_sys) / 6897.1 (clk_ref), BC 1436.3 / 7434.9 ps; WHS WC 79.6 / 78.4, BC 23.9 / 23.3 ps; crossings WC 2111.9 and 1480.8 ps; 0 DRC, 0 antenna, 0 of 5628 nets unrouted; 80 of 80 synchronizer flops intact; 5075 cells after synthesis (714.5 um^2), 707 hold buffers in clock-tree synthesis, 6029 instances after finish (784.3 um^2, 44.1 %); flow 1391 s (4 threads, loaded machine) |
| netlist simulation | `pnr-vox_fmon` | `tests/netlist/fmon_netlist_tb.sv` in Icarus on the synthesized and routed netlist, from X | pass on both netlists: LOSS sets fault 166.0 clk_ref cycles after the last clk_sys edge (target <= 270), 6 of 6 records; from X, every control output known after reset, a RESTART refused in the write-side reset reported by lost (3 of 3 records) |

### Release 1.0 (vox_fmon)

Kept as it was measured (the table below).

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint-vox_fmon`, `elab-vox_fmon` | Verilator, slang, Verible; Yosys elaboration | clean |
| tests | `test-vox_fmon` | 7 unit targets and 10 top-level scenarios, fixed seeds, power-up in three reset orders | all pass |
| coverage | `coverage-vox_fmon` | every unit test and every top-level scenario (first seed); 3 exclusions with reasons (`tests/coverage_exclusions_vox_fmon.txt`) | lines 402/402 (100 %), branches 187/187 (100 %), per file and overall, target 90 %; 41 of 41 cover points hit |
| formal | `formal-vox_fmon` | 6 SymbiYosys tasks: the verdict unit from rst_ref (fault lowered only by an accepted CLEAR after a judged in-range window; a count judged only complete, current and chained; LOSS within W + RESP_TIMEOUT + 4 of the last count), from any state (an upset state code sets fault), covers; the bundle handshake with both clocks and both resets free (from one edge, and from four), covers; the same properties as SVA in `rtl/checkers/vox_fmon_props_chk.sv` | all PASS (abc pdr, complete proofs) |
| mutants | `mutants-vox_fmon` | 30 deliberate one-line RTL faults (`tests/mutants/vox_fmon.tsv`), drawn once by `tests/mutants/draw_lines.sh vox_fmon` | 29 killed, 1 waived (c13: the reset value of `resync_inflight_reg`, masked by `resync_pending_reg` until the resync sets it in both versions; equivalent by reasoning, not proved) |
| layout | `pnr-vox_fmon` | stock ORFS through finish on ASAP7 at WC and BC, clk_sys 2500 ps and clk_ref 10000 ps, 20 % port delays for setup, `-min 0` at inputs and `-min -40` (a 40 ps receiver hold) at outputs, set/clear arcs timed; run again on the 1.0 RTL with those constraints | pass: routed WNS WC 1024.0 (clk_sys) / 6945.3 (clk_ref), BC 1474.3 / 7458.5 ps; WHS WC 79.9 / 81.4, BC 23.7 / 24.8 ps; crossings WC 2076.8 and 1504.8 ps; 0 DRC, 0 antenna, 0 of 5571 nets unrouted; 80 of 80 synchronizer flops intact; 4996 cells after synthesis (702.4 um^2), 705 hold buffers in clock-tree synthesis, 5961 instances after finish (772.6 um^2, 44.4 %); flow 1558 s (2 threads, loaded machine). The first layout (20 % port delays as the minimum too, arcs not timed): WNS WC 1020.4 / BC 1472.0, WHS BC 24.0 ps |
| netlist simulation | `pnr-vox_fmon` | `tests/netlist/fmon_netlist_tb.sv` in Icarus on the synthesized and routed netlist, from X | pass on both netlists of both layouts: LOSS sets fault 166.0 clk_ref cycles after the last clk_sys edge (target <= 270), 6 of 6 records; from X, every control output known after reset, a RESTART refused in the write-side reset reported by lost (3 of 3 records) |

## vox_xchk

Compares redundant output channels A and B (N_PINS 16, B lagging A by SKEW
0 to 7 cycles); an agreeing pin follows them one cycle later, a disagreeing
pin takes its safe value and enable on the next cycle, and a leaky-bucket
discrepancy counter latches the fault (every pin safe) until rst_sys. A
comparator self-test injects a disagreement into the comparator's view of
one pin and judges that pin only; with SELFTEST_PERIOD set, a hardware
sweep tests pin 0, 1, ... in turn with no software, and a SWEEP record
reports each completed sweep. Measured by `make test-vox_xchk` (16 and 20
pins, SKEW 0, 3 and 7 and a set with the sweep on at the top level, every
SKEW at unit level):

| figure | target | measured | make target |
|---|---|---|---|
| agreement to output | 1 + SKEW cycles | 1 (SKEW 0), 4 (SKEW 3), 8 (SKEW 7) on every checked change | `top-xchk-*` |
| disagreeing pin safe on the next cycle | every time | every time (0 misses) | `top-xchk-*`, `unit-xchk_compare` |
| fault latched in the cycle the model's counter reaches FAULT_LIMIT | exactly | 0 latches off by any cycle | `top-xchk-*`, `top-xchk-latch` |
| disagreement every W edges / every W + 1 edges | latches / never | 5 of 5 / 0 of 5 | `top-xchk-leak` |
| self-test detects every pin | all | 16/16, 20/20 (256/256 at unit level) | `top-xchk-selftest`, `unit-xchk_selftest` |
| self-test while another pin disagrees | passes (bit 2 set), that pin counted | as the model | `top-xchk-selftest` |
| sweep: every pin once in N_PINS x P edges; SWEEP records and count | as the model | as the model; commanded SELFTEST refused while due (code 7) | `top-xchk-sweep`, `unit-xchk_selftest` |
| comparator XOR or flag stuck at 0 / another pin's stuck at 1 | self-test fails / counter latches at n + ceil(L/W) | 8/8 (sweep: within 276 of the 282-edge bound) / 8/8 | `unit-xchk_stuck` |
| COMMIT refused while latched, and at the latching edge | always | 8/8, 4/4 | `top-xchk-commit` |
| COMMIT atomic | all pins at one edge | 6/6 | `top-xchk-commit` |
| records under back-pressure | no silent loss | 0 silent losses | `top-xchk-backpressure` |
| every reject code 1 to 7 | as the model | all seen, all equal | `top-xchk-badcfg` |
| COMMIT effective after its handshake | <= 4 cycles | 1 | `unit-xchk_cfg_ctrl` |

### Release 1.0 (vox_xchk)

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint-vox_xchk`, `elab-vox_xchk` | Verilator, slang, Verible; Yosys elaboration | clean |
| tests | `test-vox_xchk` | 9 unit targets (3 seeds), 8 top-level scenarios at 6 sets (16 and 20 pins, SKEW 0, 3, 7) and 4 at the sweep set, 3 seeds | all pass |
| coverage | `coverage-vox_xchk` | every unit test and every top-level scenario and set (first seed); 3 exclusions with reasons (`tests/coverage_exclusions_vox_xchk.txt`) | lines 358/358 (100 %), branches 161/161 (100 %), per file and overall, target 90 %; 45 of 45 cover points hit |
| formal | `formal-vox_xchk` | 9 SymbiYosys tasks: compare at 1 and 3 pins (follows B only after an agreeing valid compare), bucket (step, floor, saturation, exact latch, sticky fault), self-test at 1 and 3 pins (judges the injected pin only, at least 7 edges between injections), the checking core at 2 pins SKEW 2 and 1 pin SKEW 0 (outputs safe from the latching edge until rst_sys), cfg_ctrl at 16 and 20 pins (refused COMMIT changes nothing); the same properties as SVA in `rtl/checkers/vox_xchk_props_chk.sv` | all PASS (9 tasks, complete proofs) |
| mutants | `mutants-vox_xchk` | 30 deliberate one-line RTL faults (`tests/mutants/vox_xchk.tsv`), drawn once by `tests/mutants/draw_lines.sh vox_xchk` (15 control, 15 datapath, a share per unit) | 30 killed, 0 equivalent, 0 waived |
| layout | `pnr-vox_xchk` | stock ORFS through finish on ASAP7 at WC and BC, clk_sys 2500 ps, 20 % port delays for setup, `-min 0` at inputs and `-min -40` (a 40 ps receiver hold) at outputs, set/clear arcs timed; run again on the 1.0 RTL with those constraints | pass: routed WNS WC 1014.0 / BC 1463.5 ps, WHS WC 75.4 / BC 23.9 ps; 0 DRC, 0 antenna, 0 of 4773 nets unrouted; 3815 cells after synthesis (527.1 um^2), `vox_xchk_pin_compare` kept, 1020 hold buffers in clock-tree synthesis (buffer cap 50 %, `flow/hold_repair.tcl`: at the flow's 20 % the repair stopped 30.4 ps short), 5033 instances after finish (608.3 um^2, 46.4 %); flow 1573 s (2 threads, loaded machine). The first layout (20 % port delays as the minimum too): WNS WC 1016.1 / BC 1464.8, WHS BC 24.3 ps |
| netlist simulation | `pnr-vox_xchk` | `tests/netlist/xchk_netlist_tb.sv` in Icarus on the synthesized and routed netlist, from X | pass on both netlists of both layouts: the fault latches 8 compare edges after the first disagreement (ceil(L/W) = 8), 7 of 7 records; from X, every control output known after reset (2 of 2 records) |

## vox_jtag_master (common engine)

Drives a 1149.1 target's TAP from clk_sys: TCK divided from clk_sys (HALF
4 to 65,535 cycles, set at run time), TMS and TDI changed with TCK low, TDO
through a synchronizer sampled min(D, HALF) cycles after the rise; commands
TMS, MOVE (shortest paths; to Test-Logic-Reset always five TMS = 1), SHIFT
of 1 to 65,535 bits with exit-on-last and capture, RUNTEST, TRST, WAIT; TCK
stops low while a data word or TDO room is missing and resumes where it
stopped; bad words are consumed one each with an error record. Measured by
`make test-vox_jtag_master` (a cycle-exact model from the specification,
vox_scan as the target behind a pad round-trip delay line):

| figure | target | measured | make target |
|---|---|---|---|
| TCK periods per shifted bit while words are there, HALF 4, 5, random, 300 | 1 | 1.000 | `unit-jtag_master_timing` |
| dead TCK periods between back-to-back commands | 0 | 0 | `unit-jtag_master_timing` |
| IDCODE, Capture-IR and BYPASS through vox_scan with the round trip at the specification's limit | read correctly | read correctly; one cycle beyond, each bit reads the previous period's TDO as the specification says | `unit-jtag_master_timing` |
| engine state tracker against vox_scan's TAP | equal at every rise | equal | `unit-jtag_master_stream` |

`make synth-timing-vox_jtag_master`: 1977 cells, WC setup slack 1378.8 ps,
BC hold 7.2 ps.

## vox_lbist

Runs a boundary-scan interconnect test of the chip's own pins through the
TAP of a 1149.1 target (vox_scan, or any TAP with the same parameters), at
rst_sys release (AUTO_START) or on a START word, through the common engine:
TRST and Test-Logic-Reset, chain integrity (Capture-IR 01, IDCODE against
the expected value, BYPASS one-bit delay), SAMPLE/PRELOAD with the first
pattern, EXTEST with one DR scan per pattern, back to Test-Logic-Reset.
Patterns: the counting sequence and its complement, and on request walking
one and walking zero, on the pins the drive mask allows; per-pin fail flags
with the kind seen, the first failing pattern and the chain cause by READ
and as records. While it runs, a TAP selector gives the target's TAP to the
engine (external pins ignored, their tdo_oe low) through the glitch-free
clock switch `vox_clk_mux`, and hands back only in Test-Logic-Reset; a
target guard trip aborts the test with its own cause. Measured by
`make test-vox_lbist` (a real vox_scan behind a pad model with faults):

| figure | target | measured | make target |
|---|---|---|---|
| cycles from start to done, counting set and complement, defaults (16 + 4 pins, IR 5, HALF 4) | <= 10,000 | 5,785 (second vox_scan set: 6,847) | `top-lbist-pass` |
| diagnosis of driver stuck at 0/1, receiver stuck, open, wired-AND and wired-OR shorts (adjacent and not) | as the model | as the model | `top-lbist-faults` |
| chain-integrity causes (TDO stuck at Capture-IR, IDCODE, BYPASS; wrong IDCODE) | as the model | as the model | `top-lbist-chain`, `top-lbist-badid` |
| pins outside the drive mask moved | never | never (every cycle) | `top-lbist-*` |
| longest TCK low phase under EXTEST | <= 3 HALF | 4 cycles | `top-lbist-pass` |
| rst_sys or ABORT in mid-test: target in Test-Logic-Reset, pins to the core | all | all | `top-lbist-reset`, `top-lbist-abort` |
| pins outside the drive mask enabled by a stop (ABORT or guard level) at any edge from a PATTERNS TMS word's offer to its SHIFT's take, core enabling every pin | never | never (about 840 ABORT points a seed, every edge of the windows of scans 1 and 2) | `top-lbist-abort_mask`, `top-lbist-guard_mask` |
| a guard trip left from before the run (real vox_scan trip, or a level falling 0, 3 or 6 cycles after RESET's TRST starts) | cause NONE, the run passes | passes, as the model; a level raised during INTEGRITY or PATTERNS still gives GUARD | `top-lbist-stale_trip` |
| ABORT applied from 8 edges before to 3 after the done edge | before: cause ABORT, pass 0; at or after: CFG_ERROR 7, cause NONE, pass 1; SUMMARY, RESULT and lbist_pass agree | as stated at every edge | `top-lbist-abort_done`, `unit-lbist_cfg_ctrl` |
| clock switch: no output phase shorter than the shorter input half-period, completes with either clock stopped | all | all | `unit-lbist_clk_mux`, `unit-lbist_clk_mux_pending` |
| engine command words against the specification's program, under back-pressure, stop, START and rst_sys | as the program | as the program | `unit-lbist_seq`, `unit-lbist_seq_reset_strobe` |
| OpenOCD on the external pins after the test: TAPs, IR length, IDCODE | 1, 5, 0x1b5ca0c3 | 1, 5, 0x1b5ca0c3 | `top-lbist-openocd` |

`make synth-timing-vox_lbist`: 6056 cells, WC clk_sys setup slack
1250.5 ps, BC hold 7.2 ps (the two TCK clocks 3.6 ps, before clock-tree
synthesis). Coverage, formal proofs, mutants and `make pnr` come with its
release.

## vox_spi2jtag

Lets the safety processor run JTAG on the chip over SPI: an SPI target
(modes 0 and 3, SCLK up to clk_sys / 16, sampled in clk_sys) in front of the
common engine. Frames (one per cs_n low period) carry an opcode, a payload
and a CRC-8 (CRC8H2F) both ways; a write frame's command words enter the
32-word command FIFO only when its CRC checks, and a read of the 32-word TDO
FIFO is committed only when the next frame acknowledges it. Every link
error (bad CRC, frame cut short, unknown opcode, write beyond the free
space, read beyond the words waiting, frame time-out, cs_n without SCLK) has
its status flag, counter and record and changes nothing else. Measured by
`make test-vox_spi2jtag` (an SPI host model and a frame model from the
specification, a vox_scan behind the block):

| figure | target | measured | make target |
|---|---|---|---|
| TCK stops in a long SHIFT without capture, SCLK = clk_sys / 16, TCK = clk_sys / 32, 8-word frames | 0 | 0 (16,383 bits) | `top-spi2jtag-throughput` |
| TCK stops in a long SHIFT with capture at the specification's ratio (f_SCLK / f_TCK >= 2.25: TCK_HALF 18) | 0 | 0 (8,191 bits); at TCK_HALF 16, 7 stops (printed, as the specification says) | `top-spi2jtag-throughput` |
| MISO change after the SCLK falling edge, miso_oe after cs_n low | 2 to 4 clk_sys cycles | within 2 to 4 at every edge, SCLK clk_sys / 16 to / 64 | every `top-spi2jtag-*` |
| IDCODE, SAMPLE/PRELOAD capture and EXTEST drive through vox_scan | as vox_scan's specification | as expected | `top-spi2jtag-scan` |
| error frames, 60 a seed at random points: flags, counters, records, nothing else changed | as the model | as the model | `top-spi2jtag-errors` |
| reads under line faults re-read without an acknowledge | no word lost or repeated | none | `top-spi2jtag-ack` |
| a host stalling under EXTEST | trips the target's guard | trips, holds until Test-Logic-Reset | `top-spi2jtag-stall` |
| LINK record's opcode field against its bits, the opcode byte's last SCLK rise stepped one cycle at a time across the time-out edge (FRAME_TIMEOUT 4, modes 0 and 3, a known and an unknown opcode) | opcode byte with 8 bits, 0 below | as specified at 100 positions a seed; bits 8 up to a rise taken at the edge before the time-out | `top-spi2jtag-timeout_edge` |
| judgement and record of a frame cut by cs_n right after the opcode byte (tCSH violated), cs_n's rise stepped across the last rise | LENGTH or BAD_OP by the specification's order, opcode byte with 8 bits | as specified at 44 positions a seed | `top-spi2jtag-end_edge` |

`make synth-timing-vox_spi2jtag`: 16,179 cells, WC setup slack 1365 ps,
BC hold 7.2 ps. Coverage, formal proofs, mutants and `make pnr` come with
its release.

## What the tests check

vox_scan unit tests (`tests/unit/`, SystemVerilog on Verilator, four fixed
seeds each, random initial state, bound checkers on): each unit against a
model written from the specification, directed and random, with reset in
operation and bad input; several units at more than one parameter set
(`ir_len8`, `ir_len3`, `bsr_small`, `cfg_ctrl_n20`, `async_fifo_a3`). The
common units have their own (`vox_evt_arb*`, `vox_cfg_front*`,
`async_fifo_a3`, `evt_fifo`).

vox_scan top-level tests (`tests/top/`, C++ harness on the Verilated top
with all bound checkers, at two parameter sets): clk_sys and tck as
independent clocks with chosen ratio, phase and jitter; a bit-banged TAP;
an s_cfg driver; an m_evt sink with random back-pressure; random
core_o/core_oe/pad_i every cycle. Every clk_sys cycle the pins, tdo_oe and
core_i are compared with the C++ model (the guard as a window of allowed
trip cycles); tdo is compared at every falling edge while tdo_oe is high;
every record goes through a scoreboard that allows a missing record only
where the next record of its source carries lost. The OpenOCD and sigrok
checks run their own harness (`tests/top/jtag_server.cpp`) serving
remote_bitbang on a Unix socket.

Companion blocks and the engine: unit tests of every unit and a top-level
harness with its own reference model per block, written from the block's
specification by someone other than its designer (see their sections
above).

What they do not check:
- Metastability: Verilator is deterministic, so at the top level the
  synchronizers always take the nominal path; the stall-guard unit test
  moves tck edges just past a clk_sys edge to produce the late-capture case,
  and the proofs leave the synchronized inputs free (but do not model a
  synchronizer resolving late).
- X propagation in RTL simulation: Verilator simulates two states; random
  initial state stands in for unknown power-up values. The netlists run in
  four-state Icarus.
- The netlist simulations are zero-delay (no SDF, no timing checks),
  directed and at the default parameters.

## Known issues

A line each: what is missing or limited, and why.

### CI time

- `.ci/run` took 41 min 30 s on 8 cores (aim: 30 minutes) and, in an
  earlier run with fewer tests, did not end within 120 minutes on 2 cores:
  cut at 125 minutes in the mutants (89 of 90 started). `/usr/bin/time` counted 1.22 cores in use on average (a
  lower bound: processes killed by the time-out are not counted); where
  the idle time falls was not measured.

### Common units

- `vox_evt_arb` and `vox_cfg_front`: the elaboration checks (N_IN outside 1
  to 8, COMMIT_ACK outside 0 to 1) are not tested; the absence of a
  combinational path from the inputs to the registered outputs is a probe
  between edges, not a proof.
- `vox_async_fifo`: wr_rst asserts asynchronously, so a write strobe at the
  very write edge where the reset asserts may be taken and discarded with
  the reset rather than refused and marked lost.
- `vox_jtag_master`: no coverage, formal proofs or mutants yet; ERR_EVT_TYPE
  is simulated at one value only (the others are checked at elaboration);
  EXTEST and the target's stall guard are not exercised by its tests; the
  engine cannot check the round-trip rule (RT + 2 <= HALF + min(D, HALF)):
  the integrator sets the sample delay; an rst_sys in mid-period cuts TCK's
  high phase short, harmless only with the target's trst_n connected (rst_sys
  holds trst_n low); WAIT N takes N + 2 cycles (as specified).
- The mutant draw's random source does not include the block name, so the
  vox_fmon and vox_xchk tables drew the same two lines of `vox_cfg_front.v`
  (with different mutations). Mutant copies are taken from the working
  tree, not from a commit.

### vox_scan

- `make synth-timing` fails hold before clock-tree synthesis and hold
  repair: at the ports (WC -51.1, BC -53.1 ps; an input may change at the
  clock edge) and BC tck hold by 1.2 ps (the `tck_activity` toggle's own Q
  to D, ideal clocks, 30 ps hold uncertainty); the routed figures of
  `make pnr-vox_scan` meet them. vox_fmon's and vox_xchk's synth-timing fail
  the same way at their ports (vox_fmon WC -51.1, BC -42.4 ps; vox_xchk
  clk_sys hold WC -16.2, BC -25.5 ps, with 3815 cells; both with `-min 0`
  at the inputs); their layouts meet them.
- Hold at the ports costs 744 hold buffers (about a fifth of the routed
  instances), since `-min 0` assumes a neighbour that may change its output
  at the clock edge; an integrator who knows the neighbour's minimum (the
  same clock tree's insertion delay and a flop's clock-to-Q) can set it and
  save most of them.
- The 20 ps routed hold target is met by repairing to a 25 ps margin; no
  check fails below 20 ps (the figure is printed, the check is that hold is
  not negative).
- Lost rule, the one corner left: a tck edge that sees trst_n asserted while
  the event FIFO's write side is in reset clears the report of TCK events
  refused during that reset (or an earlier one with no record written
  since), as at power-up, when both resets are asserted together: the flop
  that holds the report has no other defined starting value, and a power-up
  trst_n cannot be told from a later one (specification, Events).
- Records that an rst_sys removes (words in the event FIFO, waiting guard
  slots, the output register) are not reported as lost: rst_sys resets the
  event path and the software that asserts it knows.
- A Test-Logic-Reset entry by TMS with a trst_n pulse before the edge that
  records it is reported with cause trst_n.
- `top-events`' sequence of a trst_n entry right after the TAP left reset
  checks that the pins are with the core, but the IR holds IDCODE
  throughout it, so the pins are never test-owned there.
- trst_n while tck runs: a trst_n edge inside the setup or hold window of a
  tck rising edge can corrupt the kind, lost bit or value of the one TCK
  word written at that edge. Only the TCK-side fields cross, so the record
  still reads as UPDATE_IR or TAP_RESET, never as another type; its value or
  lost bit may be wrong. The specification requires trst_n to change with
  tms timing while tck runs; no test drives a violating edge (two-state
  simulation cannot show it).
- OpenOCD 0.12 treats the TAP as in BYPASS after TRST and aborts on a DR
  scan before an IR scan, so `top-openocd` reads IDCODE after an explicit IR
  scan; IDCODE selected by trst_n and by five TMS = 1 clocks is checked in
  `top-tap` and `unit-ir` instead.
- sigrok's JTAG decoder starts in Run-Test/Idle and ignores TRST; the
  comparison in `top-sigrok` accounts for its first two states, scans that
  pass through Pause are compared by kind, not by bits, and it runs at the
  default parameters only (its sequence file is written for a 5-bit IR).
- `top-bsdl` runs at the default parameters only (the file describes them);
  it does not read REGISTER_ACCESS, PIN_MAP or TAP_SCAN_*, checks pad_o only
  on enabled pins and the rslt column only for being Z.
- The pad mux may glitch a pin for a gate delay when its select changes
  between equal inputs (specification, Integration requirements); no
  hazard-free cell is mapped.
- The guard's state and override are single flops: an upset is not detected.
- Two-state power-up: a reset flop that powers up already 1 sees no
  asserting edge in Verilator, so the top-level harnesses clock tck under
  reset at power-up, and the `evt_fifo` unit test checks the power-up write
  reset from the first tck edge; the harness's scoreboard accepts any TCK
  record born before the power-up reset is first released (`top-events`
  and `top-events-reset` check lost = 0 on the first records instead).
  Power-up with tck stopped is covered by `netlist-reset-x` in four-state
  Icarus.
- The guard's STATUS state INIT cannot be read at the top level (s_cfg_ready
  is low while the guard is in INIT); `unit-cfg_ctrl` drives it directly.
  The stall-counter READ always shows the nominal synchronizer offset, since
  the synchronizers never resolve late in simulation.
- The top-level harness handles at most 32 pins and a 20-bit IR (compile-time
  checks). The second set's IDCODE decodes in OpenOCD as a real JEDEC
  manufacturer; it is a test value only.
- Formal: the stall proofs' helper invariants fit this RTL exactly (reload
  value, pipeline depth); the covers reach threshold 64, not 800,000 (that
  would take about 800,000 steps), so non-vacuity above 64 rests on the same
  harness; the FIFO's word order is proved at 1 bit wide (the FIFO never
  looks at its data) and the 8-deep FIFO only by `unit-async_fifo_a3`;
  metastability and liveness are not modelled.
- Coverage counts lines and branch arms only (no expression or toggle
  coverage), merged per module; the second parameter set, OpenOCD and sigrok
  are not in the coverage runs; TRIP lost = 1 is hit 2 times, RELEASE
  lost = 1 4 times, TAP_RESET lost = 1 5 times.
- Mutants: the 1.0 draw left out continuous assignments written in a
  declaration (`wire x = ...`); the table keeps that draw (rows follow their
  lines), and only the later draws take them. For 26 of the 29 kills the
  first failure reported is a bound checker's.
- The netlist simulations are zero-delay, directed and at the default
  parameters only.

### vox_fmon

- The bundle handshake's safety rests on its proofs with ideal
  synchronizers (no late resolution; liveness not proved) and on the
  reasoning in its specification; after a destination reset it always
  cancels the word in flight, even one the destination could still have
  taken, and a reset costs up to one more round trip before the next word.
- An rst_sys less than one clk_ref cycle after a count word is sent usually
  drops it, so that window is judged as LOSS and raises `fault` (the safe
  side).
- `vox_async_fifo`'s wr_full rises asynchronously with the write-side reset:
  a record written at the very clk_ref edge where that reset asserts may be
  discarded with the reset rather than refused and marked lost. Records
  already in the FIFO when rst_sys comes are cleared with its read side and
  not reported (rst_sys resets the record path).
- A STATUS read within about 3 clk_sys edges of rst_ref may show a mixed
  self-test count (the count crosses as a Gray code).
- A rst_sys held across a window boundary for longer than RESP_TIMEOUT
  reports LOSS, also at power-up if rst_sys is released late.
- rst_ref drops a CLEAR or SELFTEST in flight without a record (a RESTART
  record tells software to repeat it); after rst_ref alone the reference
  domain runs the parameter set until the resync arrives.
- No run-time check that WINDOW x SYS_PER_REF lies between the limits; only
  the parameter set is checked at elaboration.
- The no-aliasing argument for a clk_sys far too slow (Gray window index,
  step and chain rules) is an argument checked by probes at 91 periods from
  2.6 ns to 4.2 us, not a proof.
- The self-test exercises the two limit comparators only, and only while
  synthesis keeps `vox_fmon_limit_compare` (the flow hook does); it does not
  cover the counter, the synchronizers, the timeout path, the clear path or
  the outputs. The periodic self-test is off by default (SELFTEST_PERIOD
  0).
- `fault` and the verdict state are single flops: an upset of `fault` is not
  detected (an upset state code is, and sets `fault`).
- A clk_sys below about f_ref / 2.6 (9.6 MHz at the defaults) is reported as
  LOSS rather than LOW.
- The top-level harness forces the record FIFO's two asynchronous-reset
  flops at power-up, to model a reset held by its level (Verilator sees no
  edge on a reset flop that powers up at 1); it depends on internal names of
  the common FIFO. The simulation model of `vox_reset_sync` sets on a rising
  `rst_in`, so the bundle's reset-return assertion is checked from the
  source's second reset on.
- The STATUS self-test count is compared only where the model knows it is
  settled (about 19 of 31 reads a seed in `top-fmon-periodic`).
- Formal: the verdict proof runs at one small set (WINDOW 16, RESP_TIMEOUT
  8) with the WINDOW field held fixed.
- No formal task covers cfg_ctrl: the command order after a dropped resync
  and the held COMMIT acknowledge are checked by simulation only (the
  bound checker, `top-fmon-resync_order`, `top-fmon-commit_ack` and
  `unit-fmon_cfg_ctrl`).
- The top-level harness's model, on rst_ref, replaces a pending COMMIT by a
  resync even while that COMMIT still waits in the input register, and takes
  a COMMIT's set as active at its handshake rather than when it applies;
  `top-fmon-resync_order` and `top-fmon-commit_ack` model their commands
  themselves. Both scenarios and the cfg_ctrl checker read internal names of
  `vox_fmon.v`, cfg_ctrl and the front end (a rename breaks the build). In
  `top-fmon-commit_ack` 2 of 8 repetitions a seed free the record register
  before s_ready falls again, so they do not hold the acknowledge; in the
  rst_sys variant of `top-fmon-resync_order` an rst_ref can come before the
  resync is sent (15 of 16 repetitions dropped one on seed 1).

### vox_xchk

- Self-test blind spot: at the injected compare the chosen pin's real
  compare is not made and its output holds for one edge, so a change or a
  disagreement on that pin at exactly that edge shows one edge late. A
  self-test is refused while one runs, for 4 edges after it and while the
  sweep is due (code 7), so at most one injected compare happens in 7 edges.
- The sweep is off by default (RESET_SELFTEST_PERIOD 0): comparator coverage
  without software needs the integrator to set it. The sweep keeps running
  and making records while the fault is latched.
- The self-test covers each pin's two comparator XORs and flag flops for a
  stuck-at-0 (a stuck-at-1 is caught by the counter), only while synthesis
  keeps `vox_xchk_pin_compare` (the flow hook does); a stuck-at-0 on one of
  the counter's two input paths is masked by the other and not detected;
  crosstalk from the injection into another pin counts as a disagreement on
  that pin, not as a self-test failure.
- The fault latch, the counter and the output flops are single flops: an
  upset (one that clears `fault`, say) is not detected. A stopped clk_sys
  freezes the outputs and is not detected here (vox_fmon's job).
- MISMATCH reports only the lowest disagreeing pin and a "more pins" flag;
  config records can be held off by a flood of higher-priority records under
  back-pressure.
- `unit-xchk_stuck` and `unit-xchk_bucket_pin0` run without the bound
  checkers (they force faults that break the checkers' working-block
  invariants; Verilator 5.052's `$assertoff` ignores its scope). A failing
  self-test is shown only by `unit-xchk_stuck`: the top-level harness cannot
  provoke one. The sweep set runs 4 of the 9 top-level scenarios.
- Formal: small pin counts; no proof of the whole top level, of the record
  slots and lost flags or of the sweep schedule (simulation only).
- Not tested: the commit count's 20-bit wrap (about 2^20 COMMITs), a
  self-test start on a pin >= N_PINS and a multi-hot injection mask (the
  checkers treat both as impossible inputs).

### vox_lbist

- Coverage, formal proofs, mutants and `make pnr` are not run for this block
  yet (they come with its release); synthesis timing was run once.
- `top-lbist-openocd` runs at the default parameters only, with the external
  TCK stopped during the test; OpenOCD's srst is not connected.
- Not tested: the engine's command stream in abort, chain or guard runs at
  the top level (the sequencer's unit test covers them against handshake
  models of the engine, checker and selector); AUTO_START = 1 at the top
  level other than `top-lbist-openocd`; ext_trst_n held low at hand-back; a
  guard trip before chain integrity; the Capture-IR guard bit and BYPASS
  2-bit or 0-bit at the top level (unit level only); the TDI-level bit of the
  TRST, MOVE and TMS words (the specification does not give it).
- Clock switch window: a clock that restarts within about 3 to 4 clk_sys
  cycles of the switch's stopped-clock decision can have one phase cut (the
  specification says so; the TRST after the takeover makes it harmless to
  the test). A running external TCK slower than 12.5 MHz counts as stopped
  (STOP_CYCLES 16), so that window applies at every switch.
- The clock switch's bound checker asserts break-before-make from the first
  reset on, while the specification lets the unreset clock-side flops settle
  over two falling edges: its unit test keeps both clocks stopped through
  reset, and power-up with running clocks is untested.
- While rst_sys lasts and for about 10 cycles after, the target gets no TCK
  (its TAP is held in reset meanwhile); an external ext_trst_n held low
  stalls takeover and hand-back, by design. A simulation of the integrated
  chip needs a trst_n edge and TCK edges during the power-up reset to reset
  vox_scan's record FIFO (the top-level testbench feeds ext_tck to the target
  during power-up for this).
- A stop ends the run with TRST before the MOVE to Test-Logic-Reset, so
  no Update-xR applies a captured register; a target without trst_n (the
  specification requires it) reaches Test-Logic-Reset through the MOVE,
  which passes Update-xR.
- `top-lbist-guard_mask` stops the run with a forced guard level, not a
  real trip: vox_scan trips only after a TCK stall, which never comes at
  HALF 4, and its override would then hold the pins safe anyway. The four
  stop and guard tests run at the default set only; `top-lbist-abort_mask`
  uses about 2.5 M of its testbench's 4 M-cycle watchdog.
- Pin settle time between update and capture is fixed at 2.5 TCK periods
  (50 ns at the defaults); slow pads need a larger HALF. An ABORT during END,
  DRAIN or GIVE, before the done edge, reports a completed run as ABORT
  (one at the done edge is refused). Under the counting set
  alone, a wired-AND short between pins with complementary codes shows as
  STUCK0; the walking set tells them apart.

### vox_spi2jtag

- Coverage, formal proofs, mutants and `make pnr` are not run for this block
  yet (they come with its release); synthesis timing was run once (BC hold
  7.2 ps before hold repair).
- Only the CRC unit has a unit test; the SPI target, frame decoder, FIFOs and
  registers are tested through the top level only.
- FIFO levels in the status byte and STATUS are checked exactly only while
  the engine is idle or stopped for TDO room, within bounds otherwise; the
  engine-error flag and counter are checked only after the engine is next
  idle; a frame time-out's exact moment and bits field are checked only in
  `top-spi2jtag-timeout_edge` (the opcode byte's last rise, within the
  synchronizers' one edge of slack either way); a
  record sink slow enough to set lost and a TCK stop during TRST are not
  tested; line faults never hit the status byte.
- Any frame that is not taken clears the "last frame taken" flag, so a
  pending read can then no longer be acknowledged and is returned again by
  the next read (no word is lost; the specification says so).
- FRAME_TIMEOUT 1 to 3 can still be written at run time by a WRITE_REG and
  then times out every WRITE_REG until rst_sys; only the specification and
  RESET_TIMEOUT's elaboration check guard it.
- miso_oe is a gate (its flop and not cs_n), timed only by the SDC's port
  delays. A cs_n already low when rst_sys ends opens no frame and is not
  timed out. The counters are 8 bits and saturate.
