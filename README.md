# vox_scan

An IEEE 1149.1 test access port and boundary-scan register, in Verilog-2005,
for a digital I/O chip that drives railway-interlocking safety outputs. It adds
a *stall guard*: when EXTEST owns the pins and TCK stops for the configured
number of clk_sys cycles, every output pin takes its configured safe value and
enable, TDO_oe drops and a TRIP record is sent; the override holds until the
TAP passes through Test-Logic-Reset. SAMPLE/PRELOAD never touches the pins.

The specification is `doc/spec.rst` (ports, parameters, TAP timing, boundary
register table, stall-guard latency budget, config and event formats, CDC and
reset tables, integration requirements). `doc/vox_scan.bsd` is a hand-written
BSDL file for the default parameters.

| parameter | default |
|---|---|
| N_BIDIR, N_IN | 16, 4 (52 boundary cells) |
| IR_LEN | 5 |
| IDCODE | 32'h1B5C_A0C3 |
| IDCODE_OP, SAMPLE_OP, EXTEST_OP | 00001, 00010, 00110 (BYPASS is all ones) |
| STALL_CYCLES | 800000 (2 ms at 400 MHz), 64 to 2^20-1 |
| RESET_SAFE_O, RESET_SAFE_OE | all zeros |

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `<block>.f` lists a block's design, `<block>_checkers.f` its bound checkers |
| `rtl/checkers/` | bound SystemVerilog checkers, one per unit (the three wrappers have none) and one for the top; simulation only |
| `tests/unit/<unit>/` | unit testbenches (SystemVerilog, Verilator), each with a `unit.mk` |
| `tests/model/` | C++ reference model of the TAP, registers, guard, config rules and event scoreboard |
| `tests/top/` | C++ Verilator top-level harness and tests, OpenOCD and sigrok checks |
| `tests/cases/` | test inputs written by the project (OpenOCD config, scripted TAP sequence) |
| `constraints/vox_scan.sdc` | clocks, port delays and crossing exceptions, each with its reason |
| `flow/` | Yosys elaboration script, ORFS `config.mk` for ASAP7, synthesis/STA and CTS scripts |

## Build and test

The test command, which `.ci/run` runs after installing its packages:

    make -j"$(nproc)" lint test elab

- `make lint`: Verilator `-Wall` (Verilog-2005) on the RTL, Verilator again with
  the checkers, slang `-Werror` on both, Verible's format check on every `.v`
  and `.sv` file.
- `make test`: every unit test (`make unit-<name>`) and every top-level test
  (`make top-<name>`), each on fixed named seeds, from random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`), with the bound checkers on
  (`--assert`).
- `make elab`: Yosys reads the whole design (slang front end), flattens it and
  fails on any latch, combinational loop, undriven or multiply driven net.
- `make synth-timing` (outside CI): ORFS synthesis on ASAP7, then OpenSTA at
  the WC and BC corners on the unplaced netlist.
- `make cts-timing` (outside CI): the ORFS flow through clock-tree synthesis,
  with the flow's own timing metrics.

`.ci/run` installs `sigrok-cli`, `openocd`, `make`, `g++` and `python3` from
Debian and expects Verilator 5.052, slang, Verible and Yosys (with read_slang)
on PATH, as on the EDA image this project is developed on; it fails if any is
missing. It needs no HOME.

## Lint waivers

| waiver | where | reason |
|---|---|---|
| UNUSEDPARAM | `rtl/vox_scan_defs.vh` | each includer uses only some of the shared constants |
| SYNCASYNCNET | `rtl/vox_reset_sync.v` | a reset synchronizer's last stage is both chain data and a downstream asynchronous reset |
| UNUSEDSIGNAL, PROCASSINIT, SYNCASYNCNET | checker lint run only (`Makefile`) | checkers observe part of what they bind to, start their bookkeeping from a declared value and sample trst_n on a clock |

## Measured figures

Figures printed by `make test` (each run's `FIGURE` lines, beside their
targets; a test fails when its figure misses), by `make synth-timing` and by
`make cts-timing`.
Values below are from the named make targets on the default parameters.

| figure | target (requirements) | measured | make target |
|---|---|---|---|
| trip latency after the last tck rising edge, stopped high and low, every TAP state with EXTEST active | <= threshold + 4 | threshold + 1.08 to threshold + 2.00 | `top-stall` |
| trip latency over 16 synchronizer phases, including the late-capture case | <= threshold + 4 | threshold + 2 to threshold + 3 | `unit-stall_guard` |
| trips with a tck period of threshold - 4 | 0 | 0 | `unit-stall_guard`, `top-corner` |
| trip at a tck period of threshold + 4 | within threshold + 4 | threshold + 2.00, none missed | `top-corner` |
| pad_o/pad_oe differing from core under SAMPLE/PRELOAD, tck far below the threshold | 0 cycles | 0 | `top-sample` |
| COMMIT effective after its s_cfg handshake | <= 4 cycles | 1 cycle | `unit-cfg_ctrl`, `top-config` |
| config words accepted a cycle when no record waits | 1 | 1.000 | `unit-cfg_ctrl`, `top-config` |
| event records a cycle, sink always ready | 1 | 1.000 | `unit-evt_arb`, `top-events` |
| OpenOCD: TAPs found, IR length, IDCODE | 1, 5, 0x1b5ca0c3 | 1, 5, 0x1b5ca0c3 | `top-openocd` |
| sigrok JTAG decoder state sequence against the model | equal | equal (3293 edges a seed) | `top-sigrok` |
| `.ci/run` wall time | about 10 min | 3 min 4 s on this 8-thread machine | `.ci/run` |

Synthesis and static timing, `make synth-timing` (ORFS on ASAP7, slang front
end, `-noabc`; OpenSTA on the synthesized netlist with ideal clocks, since it
is not placed; clk_sys 2500 ps, tck 20000 ps, 20% port delays, 100 ps setup
and 30 ps hold uncertainty, buffer-driven inputs, 3 fF output loads). Worst
slack in ps; hold is not checked between the asynchronous clocks (see the
SDC):

| corner | clk_sys setup | clk_sys hold | tck setup | tck hold | tck to clk_sys | clk_sys to tck |
|---|---|---|---|---|---|---|
| WC (slow) | 1279.8 | 45.5 | 5437.2 | 31.0 | 1623.0 | 1895.0 |
| BC (fast) | 1342.5 | 7.2 | 5706.8 | **-2.1** | 1820.3 | 1952.6 |

2486 cells after synthesis. `make synth-timing` therefore fails: the BC tck
hold figure is the reset synchronizer's output straight into the reset
removal check of the FIFO write-pointer flops (and, at -0.6 ps, the
`tck_activity` toggle's own Q-to-D), direct flop-to-flop connections timed
with 30 ps hold uncertainty before placement and clock-tree synthesis. There
is no RTL change that belongs there; hold is the flow's to repair, and
`make cts-timing` shows it repaired. Setup has ample margin everywhere: the
stall counter's compare is already registered (`expired`), and the
override's path to tdo_oe is bounded on its own in the SDC, since the
tester's tck-relative output delay on tdo_oe does not apply to a clk_sys
path.

`make cts-timing` (outside CI) runs the stock ORFS flow through placement
and clock-tree synthesis, with the flow's setup and hold repair, and prints
the flow's metrics after CTS over both corners (the worst hold path is at BC):

| metric after CTS | value |
|---|---|
| worst setup slack | 1193.2 ps |
| worst hold slack | 0.11 ps |
| setup / hold TNS | 0 / 0 |
| setup / hold violations | 0 / 0 |
| hold buffers inserted | 1 |

Routing, routed timing and the netlist simulations of `make pnr` are not
built yet.

## What the tests check

Unit tests (`tests/unit/`, SystemVerilog on Verilator, four fixed seeds each,
random initial state, bound checkers on): each unit against a model written
from the specification, directed and random, with reset in operation and bad
input; several units at more than one parameter set (`ir_len8`, `ir_len3`,
`bsr_small`, `cfg_ctrl_n20`).

Top-level tests (`tests/top/`, C++ harness on the Verilated top with all bound
checkers): clk_sys and tck as independent clocks with chosen ratio, phase and
jitter; a bit-banged TAP; an s_cfg driver; an m_evt sink with random
back-pressure; random core_o/core_oe/pad_i every cycle. Every clk_sys cycle
the pins, tdo_oe and core_i are compared with the C++ model (the guard as a
window of allowed trip cycles); tdo is compared at every falling edge while
tdo_oe is high; every record goes through a scoreboard that allows a missing
record only where the next record of its source carries lost. Tests:
`top-stall`, `top-sample`, `top-tap`, `top-corner`, `top-config`,
`top-events`, `top-soak` (four seeds, about 2 million cycles each), and the
OpenOCD (`top-openocd`) and sigrok (`top-sigrok`) checks, which run their own
harness (`tests/top/jtag_server.cpp`) serving remote_bitbang on a Unix socket.

What they do not check:
- Metastability: Verilator is deterministic, so at the top level the
  synchronizers always take the nominal path. The stall-guard unit test moves
  tck edges just past a clk_sys edge to produce the late-capture case.
- X propagation: Verilator simulates two states; random initial state stands
  in for unknown power-up values.
- Top-level runs use the default parameters only; other parameter sets are
  run at unit level only.
- tck faster than f_clk_sys / 4 is run at unit level only (stall guard and
  FIFO), not at the top level.
- The synthesized netlist is not simulated, and nothing is routed.

## Known issues

A line each: what is missing or limited, and why.

- `make synth-timing` fails on hold at BC by 2.1 ps before clock-tree
  synthesis (see Measured figures); `make cts-timing` closes it with the
  flow's hold repair, at 0.11 ps worst hold slack.
- `make pnr` (routing, routed timing at both corners, a top-level test and an
  Icarus reset-from-X run on the netlist) is not built yet: the timing
  figures above stop at clock-tree synthesis.
- `make coverage`, `make formal` and `make mutants` (line/branch coverage,
  SymbiYosys proofs of the key properties, 30 recorded one-line mutants) are
  not built yet. One-line fault probes were run by hand on copies of the RTL
  while the tests were written; they are not recorded in the repository.
- Event path, specification limit: trst_n asserted in the tck cycle right
  after the first rising edge at which trst_n is high again gives no
  TAP_RESET record, and no later record says so (`top-events` checks the
  limit as stated). Closing it would take a synchronizer on trst_n.
- A Test-Logic-Reset entry by TMS with a trst_n pulse before the edge that
  records it is reported with cause trst_n.
- OpenOCD 0.12 treats the TAP as in BYPASS after TRST and aborts on a DR scan
  before an IR scan, so `top-openocd` reads IDCODE after an explicit IR scan;
  IDCODE selected by trst_n and by five TMS = 1 clocks is checked in
  `top-tap` and `unit-ir` instead.
- sigrok's JTAG decoder starts in Run-Test/Idle and ignores TRST; the
  comparison in `top-sigrok` accounts for its first two states, and scans
  that pass through Pause are compared by kind, not by bits.
- The guard's record-slot overflow is reached in `top-events` only; the soak
  produces no guard drops.
- trst_n while tck runs: the event FIFO's write side is not reset by trst_n
  (both sides of a Gray FIFO must reset together), so a trst_n edge inside
  the setup or hold window of a tck rising edge can corrupt the content of
  the one record written at that edge (its type too). The write pointer is
  kept in Gray code only so that it cannot split. The specification requires
  trst_n to change with tms timing while tck runs (the SDC times it so); the
  pins are not affected. No test drives a violating trst_n edge: two-state
  simulation cannot show it.
- The pad mux may glitch a pin for a gate delay when its select changes
  between equal inputs (specification, Integration requirements); no
  hazard-free cell is mapped.
- The guard's state and override are single flops: an upset is not detected.
- In two-state simulation a reset flop that powers up already 1 sees no
  asserting edge; the top-level harnesses therefore clock tck under reset at
  power-up. Power-up with tck stopped is left to the gate-level reset-from-X
  run of `make pnr`.
- `doc/vox_scan.bsd` is hand-written and no BSDL parser is on the machine:
  its 52 cell rows, IDCODE and opcodes were compared with the specification
  once, by a throw-away script, and no test keeps them in step.
- The flow settings do not yet keep synchronizer flops together or away from
  optimization; that belongs with `make pnr`.
