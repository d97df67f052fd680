# vox blocks: vox_scan and its companion blocks

Verilog-2005 blocks for a digital I/O chip that drives railway-interlocking
safety outputs. Each block has its own top module, specification, file list,
bound checkers, tests, SDC and flow settings, and is usable alone.

| block | specification | what it is | state |
|---|---|---|---|
| `vox_scan` | `doc/spec.rst`, `doc/vox_scan.bsd` | IEEE 1149.1 TAP and boundary-scan register with a TCK stall guard | release 1.0 (see Release 1.0) |
| `vox_fmon` | `doc/vox_fmon.rst` | clk_sys frequency and loss-of-clock monitor against a reference clock | RTL, checkers, tests; coverage, formal, mutants and pnr not run yet |
| `vox_xchk` | `doc/vox_xchk.rst` | two-out-of-two cross-checker for redundant output channels | RTL, checkers, tests; coverage, formal, mutants and pnr not run yet |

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
READBACK), and the common wrappers `vox_sync_bit`, `vox_reset_sync`,
`vox_regfile`, `vox_async_fifo` and `vox_bundle_sync`.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `<block>.f` lists a block's design, `<block>_checkers.f` its bound checkers; `vox_*.v` are the common wrappers |
| `rtl/checkers/` | bound SystemVerilog checkers (one per unit and one per top; the three plain wrappers have none) and vox_scan's cover modules; simulation only |
| `tests/unit/<unit>/` | vox_scan unit testbenches (SystemVerilog, Verilator), each with a `unit.mk` |
| `tests/model/`, `tests/top/` | vox_scan's C++ reference model and Verilator top-level harness and tests, OpenOCD and sigrok checks, parameter sets (`params.mk`) |
| `tests/vox_fmon/`, `tests/vox_xchk/` | each companion block's unit tests, model and top-level harness |
| `tests/netlist/` | ports-only testbench run on the synthesized and routed vox_scan netlist |
| `tests/mutants/` | the mutant table (deliberate test bugs), the line draw and the runner |
| `tests/cases/` | test inputs written by the project (OpenOCD configs, scripted TAP sequence) |
| `formal/` | SymbiYosys proofs of vox_scan's units (`<unit>.sby`, `<unit>_props.sv`) |
| `constraints/<block>.sdc` | clocks, port delays and crossing exceptions, each with its reason |
| `flow/` | Yosys elaboration script, ORFS `<block>_config.mk` for ASAP7, synthesis/STA, CTS and pnr scripts, flow hooks |
| `mk/` | make fragments: the companion blocks, coverage, formal, mutants, pnr |

## Build and test

The test command, which `.ci/run` runs after installing its packages:

    make -j"$(nproc)" lint test elab coverage formal
    make mutants

- `make lint`: per block, Verilator `-Wall` (Verilog-2005) on the RTL,
  Verilator again with the checkers, slang `-Werror` on both; Verible's
  format check on every `.v` and `.sv` file.
- `make test`: every block's tests (`test-vox_scan`, `test-vox_fmon`,
  `test-vox_xchk`): unit tests (`make unit-<name>`) and top-level tests
  (`make top-<name>`), each on fixed named seeds, from random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`), with the bound checkers
  on (`--assert`). A seed written `N:xfail` in a test's seed list is a known
  failure listed below: it runs, prints XFAIL or XPASS and does not fail the
  target.
- `make elab`: per block, Yosys reads the whole design (slang front end),
  flattens it and fails on any latch, combinational loop, undriven or
  multiply driven net.
- `make coverage`, `make formal`, `make mutants`: vox_scan's closure checks
  (see Release 1.0).
- Outside CI: `make synth-timing-<block>` (ORFS synthesis and OpenSTA at WC
  and BC on the unplaced netlist), `make cts-timing-<block>` (through
  clock-tree synthesis), `make pnr` (vox_scan to a routed layout with its
  sign-off checks and the netlist simulations), `make netlist-test` and
  `make netlist-reset-x`.

`.ci/run` installs `sigrok-cli`, `openocd`, `make`, `g++` and `python3` from
Debian and expects Verilator 5.052 (with `verilator_coverage`), slang,
Verible, Yosys (with read_slang and yosys-abc), SymbiYosys and Yices on
PATH, as on the EDA image this project is developed on; it fails if any is
missing. It needs no HOME.

## Lint waivers

| waiver | where | reason |
|---|---|---|
| UNUSEDPARAM | `rtl/vox_defs.vh`, `rtl/vox_scan_defs.vh`, `rtl/vox_fmon_defs.vh`, `rtl/vox_xchk_defs.vh` | each includer uses only some of the shared constants |
| SYNCASYNCNET | `rtl/vox_reset_sync.v` | a reset synchronizer's last stage is both chain data and a downstream asynchronous reset |
| PINCONNECTEMPTY | `rtl/vox_fmon.v` (record FIFO instance) | the FIFO's write-side reset output is not needed: no clk_ref flop takes it |
| DECLFILENAME | `rtl/checkers/vox_scan_cover.sv` | one simulation-only file holds the cover module of every unit |
| UNUSEDSIGNAL, PROCASSINIT, SYNCASYNCNET | checker lint run only (`Makefile`) | checkers observe part of what they bind to, start their bookkeeping from a declared value and sample asynchronous resets on a clock |

## Release 1.0 (vox_scan)

vox_scan has all its features, and each check below was run on it on the
default parameters (and, where named, on the second parameter set of
`tests/top/params.mk`: 20 pins, 3 inputs, an 8-bit IR with other opcodes
and IDCODE, threshold 200, nonzero reset safe set).

| check | make target | what it ran | measured |
|---|---|---|---|
| lint, elab | `lint`, `elab` | Verilator, slang, Verible; Yosys elaboration | clean |
| unit tests | `unit` | 17 unit targets, 4 seeds each, several units at two or three parameter sets | all pass |
| top-level tests | `top-*` | stall, sample, tap, corner, config, events, soak, bsdl, fasttck, cov-guard-lost, OpenOCD, sigrok; the same at the second set except bsdl and sigrok | all pass |
| coverage | `coverage` | all unit tests and the default-set top-level tests (seed 1, soak shortened), Verilator line and branch counters; 2 exclusions with reasons (`tests/coverage_exclusions.txt`) | lines 398/398 (100 %), branches 218/218 (100 %), per file and overall, target 90 %; 90 of 90 test-plan cover points hit |
| formal | `formal` | 21 SymbiYosys tasks over 7 units (abc pdr or smtbmc k-induction, none bounded-only), table in the specification's section "Formal proofs" | all PASS |
| mutants | `mutants` | 30 deliberate one-line RTL faults (`tests/mutants/mutants.tsv`), 15 control and 15 datapath lines drawn once by `tests/mutants/draw_lines.sh` (shuf, fixed random source), each on its own copy of the tree against the smallest unit test | 28 killed, 1 proved equivalent by eqy (c13: the TAP controller's unreachable `default` arm), 1 waived (d02: the reset value of evt_arb's data register, seen only while m_evt_valid is low, where the specification leaves m_evt_data undefined) |
| layout | `pnr` | stock ORFS through finish on ASAP7 at WC and BC, sign-off STA on the routed netlist and SPEF | see Synthesis and layout |
| netlist simulation | `pnr` (`netlist-test`, `netlist-reset-x`) | ports-only testbench in Icarus on the ASAP7 cell models, on the synthesized and on the routed netlist | pass: stall trip and release with 7 of 7 records, trip at threshold + 1.88; from X, every control output known after reset |

`.ci/run` (all of the above but pnr, and every block's lint, test and
elab): 17 min 49 s from a clean clone with an empty HOME on this 8-thread
machine, against an aim of about 30 minutes; every target passed, no seed
is marked xfail.

## Measured figures (vox_scan)

Each figure is printed by the named make target (the `FIGURE` lines of
`make test`, beside their targets; a test fails when its figure misses).

| figure | target (requirements) | measured | make target |
|---|---|---|---|
| trip latency after the last tck rising edge, stopped high and low, every TAP state with EXTEST active | <= threshold + 4 | threshold + 1.08 to threshold + 2.00 (both parameter sets) | `top-stall`, `top-stall-p2` |
| trip latency over 16 synchronizer phases, including the late-capture case | <= threshold + 4 | threshold + 2 to threshold + 3 | `unit-stall_guard` |
| trip bound, any activity phase, thresholds 8 to 12 | <= threshold + 4 | proved (also threshold + 2) | `formal-stall_guard-trip` |
| trips with a tck period of threshold - 4 | 0 | 0 | `unit-stall_guard`, `top-corner`, `top-corner-p2` |
| trip at a tck period of threshold + 4 | within threshold + 4 | threshold + 2.00, none missed | `top-corner` |
| trip latency with f_tck = f_clk_sys / 3, / 2, / 1.5, phases swept, stopped high and low | <= threshold + 4 | at most threshold + 2.00, none missed; early trips while TCK runs are counted (only with jitter at 1.5 and at ratio 0.5) | `top-fasttck`, `top-fasttck-p2` |
| pad_o/pad_oe differing from core under SAMPLE/PRELOAD, tck far below the threshold | 0 cycles | 0 | `top-sample`, `top-sample-p2` |
| COMMIT effective after its s_cfg handshake | <= 4 cycles | 1 cycle | `unit-cfg_ctrl`, `top-config` |
| config words accepted a cycle when no record waits | 1 | 1.000 | `unit-cfg_ctrl`, `top-config` |
| event records a cycle, sink always ready | 1 | 1.000 | `unit-evt_arb`, `top-events` |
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

`make pnr`: the stock ORFS flow through finish on ASAP7 (slang front end,
`-noabc`), then OpenSTA on the routed netlist with extracted parasitics at
WC and BC, each corner timed both in the flow's two-corner session and alone
with its own libraries (the worse is shown); clk_sys 2500 ps, tck 20000 ps,
20 % port delays, 100 ps setup and 30 ps hold uncertainty, buffer-driven
inputs, 3 fF output loads. Synchronizers keep their hierarchy through
synthesis (`flow/keep_hierarchy_synth.tcl`), nothing is retimed, and the
nets inside each chain are dont_touch (`flow/keep_sync_place.tcl`); hold is
repaired to a 20 ps margin (`HOLD_SLACK_MARGIN`). Worst slack in ps:

| corner | clk_sys setup | clk_sys hold | tck setup | tck hold | tck to clk_sys | clk_sys to tck |
|---|---|---|---|---|---|---|
| WC (slow) | 1162.3 | 37.5 | 5608.9 | 43.0 | 1467.3 | 1861.6 |
| BC (fast) | 1302.6 | 3.8 | 5754.4 | 4.2 | 1732.5 | 1936.5 |

| layout figure | value |
|---|---|
| cells after synthesis / area | 2599 / 375.1 um^2 |
| instances after finish (no fill) / area / utilization | 3242 / 413.2 um^2 / 44.3 % |
| detailed-route DRC, antenna violations | 0, 0 |
| unrouted signal nets | 0 of 3024 |
| synchronizer flops elaborated / intact in the routed netlist | 22 / 22 |
| flow wall time | 1175 s and 1298 s on two runs (2 threads) |

`make synth-timing` (unplaced netlist, ideal clocks, before hold repair)
meets every figure but BC tck hold, -0.6 ps (the `tck_activity` toggle's own
Q to D); the routed figures above settle it.

## vox_fmon

Measures clk_sys against an independent reference clock (clk_ref,
constrained at 100 MHz; defaults assume 25 MHz: WINDOW 250, expected count
4000, limits 3800 and 4200, RESP_TIMEOUT 16) and raises a sticky,
fail-safe `fault` (a clk_ref flop, set by rst_ref, cleared only by an
accepted CLEAR after an in-range window) when clk_sys is too slow, too fast
or stopped. Measured by `make test-vox_fmon` (four seeds a test):

| figure | target | measured | make target |
|---|---|---|---|
| judged windows at nominal and +-4 % clk_sys, no fault | >= 1000 windows over the seeds, 0 faults | 2060 windows over 4 seeds, 0 faults, 0 LOW/HIGH/LOSS records | `top-fmon-range` |
| fault after clk_sys moves to +-6 %, 2x, 0.5x | within two windows plus the handshake time (2W + H = 505 reference cycles) | at most 454.5, none missed (32 changes) | `top-fmon-fault` |
| LOSS after clk_sys stops high or low, random phase | within W + RESP_TIMEOUT + 4 = 270 reference cycles | at most 258.2, none missed (32 stops); records delivered after clk_sys returned, 32 of 32 | `top-fmon-stop` |
| windows judged by a mixed set, COMMIT during a window | 0 | 0 of 325 | `top-fmon-commit` |
| CLEAR refused after a bad window / accepted after a good one | as the model | 8 refused, 9 accepted a seed, all as the model | `top-fmon-fault` |
| self-test | pass, fault unchanged | 6 a seed, pass (a failing self-test cannot be provoked without changing the design) | `top-fmon-selftest` |
| recovery from rst_ref and rst_sys in operation | all | 8 of 8 a seed | `top-fmon-reset` |
| records under back-pressure | no silent loss | 0 silent losses (231 records a seed, 4 to 5 with lost) | `top-fmon-backpressure` |
| config words accepted a cycle | 1 | 1.000 | `unit-fmon_cfg_ctrl`, `top-fmon-config` |
| every reject code | as the model | codes 1, 2, 3, 5, 6, 7 seen, all as the model | `top-fmon-config` |
| bundle: request to m_valid, take to s_ready | 2 to 3 edges | 2 and 2 edges | `unit-fmon_bundle_sync` |

`make synth-timing-vox_fmon`: 4167 cells; worst slack WC clk_sys setup
1323.7 ps, clk_ref setup 7293.2 ps; BC hold clk_ref 3.9 ps, clk_sys 7.2 ps;
crossings 1759.4 ps and 2177.8 ps (WC).

## vox_xchk

Compares redundant output channels A and B (N_PINS 16, B lagging A by SKEW
0 to 7 cycles); an agreeing pin follows them one cycle later, a disagreeing
pin takes its safe value and enable on the next cycle, and a leaky-bucket
discrepancy counter latches the fault (every pin safe) until rst_sys.
Measured by `make test-vox_xchk` (16 and 20 pins, SKEW 0 and 7 at the top
level, every SKEW at unit level):

| figure | target | measured | make target |
|---|---|---|---|
| agreement to output | 1 + SKEW cycles | 1 (SKEW 0), 8 (SKEW 7) on every checked change | `top-xchk-*` |
| disagreeing pin safe on the next cycle | every time | every time (0 misses) | `top-xchk-*`, `unit-xchk_compare` |
| fault latched in the cycle the model's counter reaches FAULT_LIMIT | exactly | 0 latches off by any cycle | `top-xchk-*`, `top-xchk-latch` |
| disagreement every W edges / every W + 1 edges | latches / never | 5 of 5 / 0 of 5 | `top-xchk-leak` |
| self-test detects every pin | all | 16/16, 20/20 (256/256 at unit level) | `top-xchk-selftest`, `unit-xchk_selftest` |
| COMMIT refused while latched, and at the latching edge | always | 8/8, 4/4 | `top-xchk-commit` |
| COMMIT atomic | all pins at one edge | 6/6 | `top-xchk-commit` |
| records under back-pressure | no silent loss | 0 silent losses | `top-xchk-backpressure` |
| every reject code 1 to 7 | as the model | all seen, all equal | `top-xchk-badcfg` |
| COMMIT effective after its handshake | <= 4 cycles | 1 | `unit-xchk_cfg_ctrl` |

`make synth-timing-vox_xchk`: 3153 cells, WC setup slack 1239.3 ps, BC hold
19.5 ps; through CTS (`make cts-timing-vox_xchk`) setup 1117.9 ps, hold
20.3 ps, before the last RTL changes.

## What the tests check

vox_scan unit tests (`tests/unit/`, SystemVerilog on Verilator, four fixed
seeds each, random initial state, bound checkers on): each unit against a
model written from the specification, directed and random, with reset in
operation and bad input; several units at more than one parameter set
(`ir_len8`, `ir_len3`, `bsr_small`, `cfg_ctrl_n20`, `async_fifo_a3`).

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

vox_fmon and vox_xchk: unit tests of every unit and a top-level harness
with its own reference model per block, written from the block's
specification (see their sections above).

What they do not check:
- Metastability: Verilator is deterministic, so at the top level the
  synchronizers always take the nominal path; the stall-guard unit test
  moves tck edges just past a clk_sys edge to produce the late-capture case,
  and the proofs leave the synchronized inputs free.
- X propagation in RTL simulation: Verilator simulates two states; random
  initial state stands in for unknown power-up values. The vox_scan netlist
  runs in four-state Icarus.
- The netlist simulations are zero-delay (no SDF, no timing checks),
  directed and at the default parameters.

## Known issues

A line each: what is missing or limited, and why.

### vox_scan

- `make synth-timing` fails on BC tck hold by 0.6 ps before clock-tree
  synthesis (the `tck_activity` toggle's own Q to D, ideal clocks, 30 ps
  hold uncertainty); the routed figures of `make pnr` meet it (+4.2 ps).
- Routed BC hold slack is thin, 3.8 ps (clk_sys) and 4.2 ps (tck), on nets
  inside synchronizer chains, which are dont_touch, so the flow's hold repair
  cannot add margin there; a later run could fail there.
- Event path, specification limit: trst_n asserted in the tck cycle right
  after the first rising edge at which trst_n is high again gives no
  TAP_RESET record, and no later record says so (`top-events` checks the
  limit as stated). Closing it would take a synchronizer on trst_n.
- A Test-Logic-Reset entry by TMS with a trst_n pulse before the edge that
  records it is reported with cause trst_n.
- rst_sys clears the whole event path: TCK events while the event FIFO's
  write side is in reset (after an rst_sys taken with TCK stopped, the first
  two tck rising edges once TCK resumes, such as an EXTEST load or a
  trst_n entry made meanwhile) are not recorded and no lost flag reports
  them; the specification's lost rule states this exception.
- The common `vox_async_fifo` accepts a write while its write side is in
  reset (`wr_accept` does not look at `wr_rst`): the word is lost and
  `wr_full` does not say so. vox_scan's event source gates its writes with
  `wr_rst`; vox_fmon does not (see vox_fmon below).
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
  reset from the first tck edge. Power-up with tck stopped is covered by
  `netlist-reset-x` in four-state Icarus.
- The guard's STATUS state INIT cannot be read at the top level (s_cfg_ready
  is low while the guard is in INIT); `unit-cfg_ctrl` drives it directly.
  The stall-counter READ always shows the nominal synchronizer offset, since
  the synchronizers never resolve late in simulation.
- The top-level harness handles at most 32 pins and a 20-bit IR (compile-time
  checks). The second set's IDCODE decodes in OpenOCD as a real JEDEC
  manufacturer; it is a test value only.
- Formal: the stall guard's trip and no-trip proofs use thresholds 8 to 12
  (at 64 and up the trip proof did not finish in 5 minutes); the FIFO's word
  order is proved at 1 bit wide (the FIFO never looks at its data) and the
  8-deep FIFO only by `unit-async_fifo_a3`; metastability and liveness are
  not modelled.
- Coverage counts lines and branch arms only (no expression or toggle
  coverage), merged per module; the second parameter set, OpenOCD and sigrok
  are not in the coverage runs; TRIP and TAP_RESET with lost = 1 are hit only
  2 to 3 times.
- Mutants: the line draw left out continuous assignments written in a
  declaration (`wire x = ...`), so the arbiter grants, the guard's record
  slot push/pop and the FIFO accept strobes were never candidates; 9 of the
  15 control lines fell in tap_ctrl, one in the guard, none in evt_src or
  evt_fifo. For 11 of the 28 kills the first failure reported is a bound
  checker's. `make mutants` alone took 16 min 31 s on a loaded machine
  (MUTANT_JOBS=3); under heavy load the stall-guard unit build can reach the 900 s limit,
  which fails the target (never a false pass).
- The netlist simulations are zero-delay, directed and at the default
  parameters only.

### vox_fmon

- Coverage, formal proofs, mutants and `make pnr` are not run for this block
  yet (they come with its release); synthesis timing was run once.
- The bundle handshake's request and acknowledge toggles and their
  synchronizers are not reset (the house rule is control state reset); they
  drain only through the destination's reset. At power-up rst_sys must end
  only after rst_ref has been sampled by 3 clk_ref edges and then 2 more
  clk_sys edges (specification, Integration requirements); bound assertions
  check this order in simulation (no proof), a four-state (Icarus)
  simulation never leaves X there, and a reviewed reset-aware handshake is
  still needed.
- The vox_fmon top-level harness forces the record FIFO's two
  asynchronous-reset flops at power-up, to model a reset held by its level
  (Verilator sees no edge on a reset flop that powers up at 1); it depends on
  internal names of the common FIFO.
- While rst_sys holds the record FIFO's write side in reset, reference-domain
  records (LOSS included) are dropped without a lost flag; `fault` and
  STATUS still show the verdict.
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
  the outputs. A failing self-test cannot be provoked without modifying the
  design, so that path is untested.
- `fault` and the verdict state are single flops: an upset is not detected.
- A clk_sys below about f_ref / 2.6 (9.6 MHz at the defaults) is reported as
  LOSS rather than LOW. READs are accepted at most one every two cycles.

### vox_xchk

- Coverage, formal proofs, mutants and `make pnr` are not run for this block
  yet (they come with its release); synthesis and CTS timing were run once.
- Self-test blind spot: at the injection edge the chosen pin's real compare
  is not made and its output holds for one edge, so a change or a
  disagreement on that pin at exactly that edge shows one edge late.
  SELFTEST is refused while one runs and for 4 edges after it (code 7), so
  at most one injected compare happens in 7 edges.
- A self-test run while the channels disagree on another pin fails and
  latches the fault (the safe reading): software must run it while the
  channels agree.
- The self-test covers each pin's two comparator XORs only, and only while
  synthesis keeps `vox_xchk_pin_compare` (the flow hook does, and
  `make synth-timing-vox_xchk` shows it kept); it does not test the OR
  reduction, the counter, the fault latch or the output multiplexer.
- The fault latch, the counter and the output flops are single flops: an
  upset (one that clears `fault`, say) is not detected. A stopped clk_sys
  freezes the outputs and is not detected here (vox_fmon's job).
- MISMATCH reports only the lowest disagreeing pin and a "more pins" flag;
  config records can be held off by a flood of higher-priority records under
  back-pressure.
- Not tested: the commit count's 20-bit wrap (about 2^20 COMMITs), a
  self-test start on a pin >= N_PINS and a multi-hot injection mask (the
  checkers treat both as impossible inputs), SKEW 1 to 6 at the top level
  (unit level only).
