=====================================================
vox_lbist: power-on pin-loopback self-test sequencer
=====================================================

vox_lbist runs a boundary-scan interconnect test of the chip's own pins
through the TAP of an IEEE 1149.1 target (vox_scan, or any TAP with the same
parameters), at rst_sys release or on command, and reports per-pin results.
The test program is hardware (a step counter, no microcode RAM); it drives
the target's TAP through the common JTAG master engine ``vox_jtag_master``.
While the test runs, a TAP selector gives the target's TAP pins to the
engine and ignores the external TAP pins; the target's TCK is switched by a
glitch-free clock switch, ``vox_clk_mux``, that completes even when the
external TCK is stopped. The TAP is handed back only in Test-Logic-Reset.

The block runs on clk_sys with rst_sys; the engine's TCK is a divided
clk_sys. The external TCK is the only other clock; it reaches only the clock
switch. Config words and records use the common formats (``rtl/vox_defs.vh``,
``doc/vox_common.rst``).

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                              clk_sys domain (rst_sys)
                                                                     tgt_guard_tripped
   s_cfg --> cfg_ctrl (vox_cfg_front) --settings, drive mask-----+         |
               | start, abort    ^ results, status                |    vox_sync_bit
               v                 |                                v         |
            seq (program steps) -+----- pattern index --> pattern (TDI)     |
               |  s_cmd words      ^ judged, causes                |        |
               v                   |                     cell vector        |
            vox_jtag_master  --m_tdo--> check (judge, per-pin flags) <-guard+
               |   |  tck tms tdi trst_n        ^ pattern (expected)
               |   |     |                      |
               |   +-----|----- m_err ------+   +-- results --> rec --+
               |         v                  |                         v
               |    tap_sel (FSM) -- sel --> vox_clk_mux <-- ext_tck   evt_arb --> m_evt
               |         | owned, trst_sel, ignore   |  (clk_ref = clk_sys)
               |         v                           v                 ^
   ext_tms,  --+--> tms/tdi/trst_n muxes ---> tgt_tms, tgt_tdi,        | cfg records
   ext_tdi,                                   tgt_trst_n, tgt_tck      |
   ext_trst_n                                                          |
   ext_tdo, ext_tdo_oe <--- tgt_tdo, tgt_tdo_oe (oe gated while not EXT)

Units, each in its own file:

=====================  ===================================================================
unit                   what it holds
=====================  ===================================================================
vox_lbist_seq          the program: step counter, command words to the engine, TDI data
                       register, pattern counter, start/abort/guard handling, run timer
vox_lbist_pattern      the pattern generator (combinational): pattern vector of a pattern
                       number for the active pattern sets; two instances (TDI and judge)
vox_jtag_master        the common engine (instanced, unchanged)
vox_lbist_check        TDO stream position, Capture-IR/IDCODE/BYPASS checks, per-pin
                       judge and flags, first failing pattern, cause
vox_lbist_tap_sel      TAP selector FSM, the TMS/TDI/trst_n muxes, tdo_oe gate
vox_clk_mux            common wrapper: glitch-free two-clock switch with stopped-clock escape
vox_lbist_cfg_ctrl     field table around ``vox_cfg_front`` (shadow and active sets, READs,
                       START, ABORT)
vox_lbist_rec          result records (START, PIN_FAIL per failing pin, SUMMARY)
vox_evt_arb            common record arbiter, 3 inputs
=====================  ===================================================================

``lbist_busy``, ``lbist_done``, ``lbist_pass``, ``m_evt_valid``,
``m_evt_data`` are flop outputs; ``s_cfg_ready`` is a gate of flops. The
target-side pins are combinational from the external pins (when the
external TAP owns the target) or from engine flops (when the sequencer owns
it), through muxes whose selects are clk_sys flops.

Ports
=====

Reset values are those loaded by an edge that samples rst_sys high.

==================  ====  =====  ========  =============================================
port                dir   width  domain    reset value / notes
==================  ====  =====  ========  =============================================
clk_sys             in    1      clk_sys   system clock
rst_sys             in    1      clk_sys   synchronous, active high; hold >= 4 cycles
ext_tck             in    1      ext TCK   external tester's TCK (may be stopped)
ext_tms             in    1      ext TCK   external TMS
ext_tdi             in    1      ext TCK   external TDI
ext_trst_n          in    1      async     external TRST, active low
ext_tdo             out   1      tgt TCK   = ``tgt_tdo`` always
ext_tdo_oe          out   1      comb      ``tgt_tdo_oe`` while the selector is EXT, else 0
tgt_tck             out   1      clock     the clock switch's output (external or engine TCK)
tgt_tms             out   1      comb      ``ext_tms`` or the engine's tms
tgt_tdi             out   1      comb      ``ext_tdi`` or the engine's tdi
tgt_trst_n          out   1      comb      0 while rst_sys is sampled high; else ``ext_trst_n``
                                           or the engine's trst_n
tgt_tdo             in    1      tgt TCK   target TDO; asynchronous to clk_sys
tgt_tdo_oe          in    1      tgt TCK   target TDO enable
tgt_guard_tripped   in    1      async     target's guard-tripped level (vox_scan
                                           ``guard_tripped``); 0 for a target without one
s_cfg_valid         in    1      clk_sys   config word valid
s_cfg_ready         out   1      clk_sys   0 from the first edge that samples rst_sys to one
                                           edge after release
s_cfg_data          in    32     clk_sys   config word
m_evt_valid         out   1      clk_sys   0
m_evt_ready         in    1      clk_sys   record sink ready
m_evt_data          out   32     clk_sys   0; held while valid and not ready
lbist_busy          out   1      clk_sys   0; a run is in progress (start to done)
lbist_done          out   1      clk_sys   0; the last run ended (results final), until
                                           the next start
lbist_pass          out   1      clk_sys   0; ``lbist_done`` and the last run's cause NONE
==================  ====  =====  ========  =============================================

The target is connected: ``tgt_tck``, ``tgt_tms``, ``tgt_tdi``,
``tgt_trst_n`` to its TAP inputs, its ``tdo``/``tdo_oe`` to ``tgt_tdo`` /
``tgt_tdo_oe``, its ``guard_tripped`` to ``tgt_guard_tripped``. The
external TAP pads connect to ``ext_*``. The target's pads (``pad_o``,
``pad_oe``, ``pad_i``) are the chip's pins; vox_lbist never touches them:
it tests them through the target's boundary-scan register.

Parameters
==========

Parameters follow the target's; the defaults are vox_scan's.

==================  =============  ============================  ==============================
parameter           default        legal range                   elaboration check
==================  =============  ============================  ==============================
N_BIDIR             16             1 .. 256                      yes
N_IN                4              0 .. 256                      yes
IR_LEN              5              3 .. 20                       yes
IDCODE              32'h1B5C_A0C3  bit 0 = 1                     yes
IDCODE_OP           5'b00001       IR_LEN bits                   distinct, not all ones
SAMPLE_OP           5'b00010       IR_LEN bits                   distinct, not all ones
EXTEST_OP           5'b00110       IR_LEN bits                   distinct, not all ones,
                                                                 not all zeros
IR_GUARD_BIT        2              2 .. IR_LEN - 1, or -1        yes
SAFE_O              all 0          N_BIDIR bits                  -
RESET_DRIVE_MASK    all 0          N_BIDIR bits                  -
RESET_HALF          4              4 .. 65,535                   yes
RESET_SAMPLE_DLY    4              1 .. 65,535                   yes
RESET_PATTERN_SET   2'b01          1 .. 3                        yes
AUTO_START          0              0, 1                          yes
CLK_STOP_CYCLES     16             4 .. 255                      yes
==================  =============  ============================  ==============================

* ``IR_GUARD_BIT``: the Capture-IR bit in which the target shows its
  guard-tripped status (vox_scan: bit 2); -1 for a target without one.
* ``SAFE_O``: the output-cell value of a pin outside the drive mask. Its
  control cell is 0, so the driver is off and the value does not reach the
  pad; it is the target's safe value (vox_scan's ``RESET_SAFE_O``) so that the
  update latch never holds anything else.
* ``RESET_DRIVE_MASK``: pins that may be driven during the test (1 = may
  drive). The reset value drives none: a run then checks only the chain.
* ``RESET_HALF``, ``RESET_SAMPLE_DLY``: the engine's TCK half-period and TDO
  sample delay (``doc/vox_jtag_master.rst``). 4 and 4 give 50 MHz and a round
  trip of up to 6 clk_sys cycles.
* ``RESET_PATTERN_SET``: bit 0 the counting sequence and its complement,
  bit 1 walking one and walking zero.
* ``AUTO_START``: 1 starts a run at the first edge after each rst_sys.
* ``CLK_STOP_CYCLES``: clk_sys cycles without an edge after which the clock
  switch treats a TCK as stopped (`Clock switch (vox_clk_mux)`_).

An illegal value instances a module named after the broken rule
(``vox_lbist_param_error_...``), which stops elaboration in every tool.

Derived sizes:

==========  ==============================  =====================================
name        value                           defaults
==========  ==============================  =====================================
L           3 N_BIDIR + N_IN                52 boundary cells
NW          ceil(L / 32)                    2 TDO words per DR scan
W           ceil(log2(N_BIDIR + 2))         5 code bits
P           2W (bit 0) + 2 N_BIDIR (bit 1)  10 (counting set), 42 (both sets)
==========  ==============================  =====================================

Timing convention
=================

Edges are clk_sys rising edges. A *period* is one engine TCK period, 2H
clk_sys cycles (H the effective half-period). "At edge n" is as in
``doc/vox_jtag_master.rst``. The *start edge* of a run is the edge that
applies an accepted START word (``command_en``), or the first edge that
samples rst_sys low after an rst_sys with ``AUTO_START`` = 1. A run *ends*
at the edge that raises ``lbist_done``, its *done edge* (the run's last
edge). A run is *in progress* at the edges after its start edge and before
its done edge; ``lbist_busy`` rises at the start edge and falls at the done
edge.

Program
=======

The sequencer issues the engine's command words (opcodes and fields as in
``doc/vox_jtag_master.rst``) in this order. Every SHIFT sets EXIT, so each
scan ends in Exit1-xR. "cap" marks CAPTURE: its TDO words go to the checker.
The target's TAP is the sequencer's from the end of TAKE to the start of
GIVE.

==========  ==========================================  ==============================
phase       engine commands (TDI data)                  checked
==========  ==========================================  ==============================
TAKE        none: the selector takes the target's TAP   -
            (`TAP selector`_)
RESET       TRST N = 1; MOVE Test-Logic-Reset           -
INTEGRITY   MOVE Shift-IR; SHIFT IR_LEN cap             Capture-IR 1
            (IDCODE_OP); MOVE Shift-DR; SHIFT 32 cap    IDCODE
            (all ones); MOVE Shift-IR; SHIFT IR_LEN     Capture-IR 2
            cap (all ones: BYPASS); MOVE Shift-DR;
            SHIFT 8 cap (8'hA5)                         BYPASS delay
            wait until the 4 words are judged
PRELOAD     MOVE Shift-IR; SHIFT IR_LEN cap             Capture-IR 3
            (SAMPLE_OP); MOVE Shift-DR; SHIFT L
            (pattern 0), no capture
EXTEST_IR   MOVE Shift-IR; SHIFT IR_LEN cap             Capture-IR 4
            (EXTEST_OP); wait until both words judged
            (TAP in Exit1-IR, EXTEST not yet updated)
PATTERNS    for s = 1 .. P: TMS 4 periods 1,1,0,0       scan s judges pattern s - 1
            (Update-xR, Select-DR, Capture-DR,
            Shift-DR); SHIFT L cap (pattern s; the
            safe vector for s = P)
END         MOVE Test-Logic-Reset (five TMS = 1);       -
            after a stop TRST N = 1 first (below)
GIVE        wait: engine idle, tracker in Test-Logic-   -
            Reset, every TDO word taken; the selector
            hands the TAP back
==========  ==========================================  ==============================

* The first TMS of PATTERNS leaves Exit1-IR through Update-IR: EXTEST takes
  the pins with the update latches that PRELOAD filled with pattern 0, and
  the same four periods reach Capture-DR, which captures the pins under
  pattern 0. Each later TMS word leaves Exit1-DR through Update-DR, which
  applies the pattern just shifted in; the capture two periods later sees
  the pins under it. So one DR scan per pattern shifts in the next pattern
  while it shifts out the pins captured under the last one. The engine's
  MOVE from Exit1-DR to Shift-DR goes through Pause-DR and would skip the
  update, hence the TMS word.
* The final scan (s = P) shifts in the *safe vector* (every control cell 0,
  every output cell ``SAFE_O``); END's first period is Update-DR, which
  turns every driver off before Test-Logic-Reset returns the pins to the
  core.
* Settle time: from the Update-DR falling edge to the Capture-DR rising
  edge is 2.5 periods (5H cycles, 50 ns at the defaults). A pad slower than
  that needs a larger HALF.
* Waits happen only outside EXTEST (Exit1-DR of the BYPASS scan, Exit1-IR
  before the EXTEST update). Under EXTEST every command and data word is
  offered in the cycle after the previous one is taken, so TCK never stops
  there (`Guard`_).
* A *stop* is a latched cause other than PINS (a failed chain check, a
  guard trip, ABORT). Fails stop the program at the failing phase (INTEGRITY,
  PRELOAD or EXTEST_IR). Pin fails never stop it: every pattern runs, for
  diagnosis.
* A stop acts at the next command word: the sequencer finishes the data
  words of a SHIFT already issued (that scan is judged as usual) and then
  issues END. A word already offered on s_cmd is never withdrawn, so a stop
  latched while a command word waits for the engine lets that word go; the
  next one is END's. An ABORT during TAKE makes END's two words the first
  commands; one during END or GIVE only sets the cause.
* After a stop END starts with TRST N = 1, which takes the target's TAP to
  Test-Logic-Reset from any state without passing Update-DR or Update-IR
  (vox_scan's trst_n also clears its update latches); the MOVE follows.
  Every TMS path from Shift-xR to Test-Logic-Reset passes Update-xR, and a
  stop can come right after a word that leaves the TAP in Shift-xR with
  captured bits in the register: a PATTERNS TMS word (under EXTEST the
  Update-DR would drive the captured core values, shifted one cell, on the
  pins, those outside the drive mask too), PRELOAD's MOVE Shift-DR (the same
  into the update latches), any MOVE Shift-IR (a shifted Capture-IR word
  loaded as the instruction). From Exit1-IR after EXTEST_IR's SHIFT the
  Update-IR would load EXTEST. With the TRST, pins under EXTEST go from the
  last vector applied, which respects the drive mask, straight to the core
  at the TRST's start edge. Two stops need no TRST: once RESET's TRST is issued it
  stands for END's (END is the MOVE alone), and after the final scan's SHIFT
  word END is the MOVE alone (its Update-DR applies the safe vector).
* TRST rather than a scan of the safe vector before END: one word covers
  every state above (IR and DR, before and under EXTEST), it lasts one
  period where a scan lasts L, and it keeps TCK running under EXTEST. It
  relies on the target's trst_n, which `Ports`_ requires; a target without
  one reaches Test-Logic-Reset through the MOVE, which passes Update-xR.

Patterns
========

Pattern numbers count from 0 in run order. With pattern set bit 0 the
counting set comes first; the walking set follows (or starts at 0 without
bit 0). Per bidirectional pin p (``c_p = p + 1``, W bits; never all 0 nor
all 1 because 1 <= c_p <= N_BIDIR < 2^W - 1):

================  ==============  =========================================
pattern number    set             pin p's value
================  ==============  =========================================
k, 0 <= k < W     counting        bit k of ``c_p``
W + k             complement      not bit k of ``c_p``
B + i, i < N      walking one     1 if p = i, else 0
B + N + i         walking zero    0 if p = i, else 1
================  ==============  =========================================

B is 2W with bit 0, else 0. A pattern drives only the pins in the drive
mask; patterns are numbered for every pin, so a walking pattern for a pin
outside the mask drives the others as listed and judges nothing new.

Cell vector of a pattern, in vox_scan's BSR order (cell 0 nearest TDO; SHIFT
data bit j is cell j, because the first bit shifted in ends in cell 0):

===========  ===========  ===================================================
cell         function     value
===========  ===========  ===================================================
3p           output       pattern value of pin p if ``drive_mask[p]``, else
                          ``SAFE_O[p]``
3p + 1       control      ``drive_mask[p]`` (1 enables the driver)
3p + 2       input        0 (an observe-only cell; ignored by the update)
3N + j       input pin j  0
===========  ===========  ===================================================

Default example (16 pins, drive mask 0x0005, counting pattern 0): pin 0 code
00001, pin 2 code 00011; cells 0..8 = 1,1,0, 0,0,0, 1,1,0; every other
control cell 0.

The safe vector: every control cell 0, output cells ``SAFE_O``, input cells 0.

Why the counting set finds the faults listed: each driven pin sees 0 and 1
(its code is not constant over the W bits and the complement inverts it),
so stuck-at 0, stuck-at 1 and an open that settles to one level fail. Two
driven pins a and b have distinct codes, so some pattern drives them
opposite and its complement drives them the other way round; a wired-AND
short then reads 0 on the pin driven 1 in both, a wired-OR reads 1 on the
pin driven 0: both pins fail.

Judging and diagnosis
=====================

Scan s of PATTERNS (1-based) returns the cells captured under pattern
s - 1. The input cell of pin p is cell 3p + 2: bit ``(3p+2) mod 32`` of the
scan's TDO word ``floor((3p+2) / 32)``. Per bidirectional pin the checker
keeps three flags, cleared at the start edge:

* ``fail``: a pin in the drive mask read a value other than the pattern's;
* ``read0``, ``read1``: the pin in the mask read 0, read 1, in any judged pattern.

Pins outside the drive mask are never judged; input-only pins (cells
3N + j) are captured and not judged. The *kind seen* of a pin, 2 bits:

=====  ==========  ============================================  ==============================
kind   name        flags                                         shows
=====  ==========  ============================================  ==============================
0      PASS        not ``fail``                                  no fault seen, or not judged
1      STUCK0      ``fail``, never read 1                        stuck-at 0, an open reading 0,
                                                                 a wired-AND short with
                                                                 complementary codes
2      STUCK1      ``fail``, never read 0                        stuck-at 1, an open reading 1,
                                                                 a wired-OR short with
                                                                 complementary codes
3      DISAGREE    ``fail``, read both                           a short (wired-AND/OR), an
                                                                 open that follows a neighbour
=====  ==========  ============================================  ==============================

The kind is what the pin was seen to do, not a verdict. With the walking
set (N_BIDIR >= 3) a shorted pin reads its partner's level in the walking
pattern of a third pin, so it shows DISAGREE while a stuck pin stays
STUCK0/STUCK1: that is the walking set's use.

First failing pattern: the lowest pattern number at which any judged pin
failed (10 bits, 1023 if none). Failing pin count: the number of pins with
``fail`` (9 bits).

Chain integrity
---------------

Each Capture-IR word (IR_LEN bits, the first shifted out in bit 0) must have
bits [1:0] = 01. The IDCODE word must equal ``IDCODE``. The BYPASS word's
bits [7:0] must be ``{8'hA5[6:0], 0}`` = 8'h4A: BYPASS captures 0 and
delays TDI by one period; a zero or two-period delay, a broken chain (TDO
stuck: 8'h00 or 8'hFF) or the IDCODE register in its place all differ. The
Capture-IR bit ``IR_GUARD_BIT`` set (the target's guard tripped) is the
GUARD cause.

Causes
------

========  ==========  ==========================================================
code      name        set by
========  ==========  ==========================================================
0         NONE        a run that saw no fault (pass)
1         CAPTURE_IR  a Capture-IR word with bits [1:0] not 01
2         IDCODE      the IDCODE word differs from ``IDCODE``
3         BYPASS      the BYPASS word differs from 8'h4A
4         PINS        any pin ``fail`` at the end of a run with no other cause
5         GUARD       the target's guard tripped during the run: the synchronized
                      ``tgt_guard_tripped`` high at an edge of the guard watch
                      (below), or a Capture-IR word with bit ``IR_GUARD_BIT`` set
                      (and bits [1:0] = 01)
6         ABORT       an accepted ABORT word: one applied while a run is in
                      progress (`Timing convention`_); one at the done edge is
                      refused (code 7) and changes no result
========  ==========  ==========================================================

The first of causes 1, 2, 3, 5, 6 in time (TDO words in stream order, one
cause per edge, a word check before the guard level and ABORT at the same
edge) is latched; later ones are not reported. PINS is the cause only when
none of those was latched. ``lbist_pass`` = done and cause NONE.

How the block learns of a guard trip: ``tgt_guard_tripped`` through a
``vox_sync_bit`` (2 flops), and the Capture-IR guard bit, which also works
with the level tied 0. The level counts at the edges of the *guard watch*:
from the second edge after the rise at which the engine's tracker first
leaves Test-Logic-Reset in the run (the first period of INTEGRITY's MOVE
Shift-IR, to Run-Test/Idle) through the edge that drops the TAP request
(DRAIN to GIVE). The sequencer loads its watch flop at the edge after that
rise; the checker uses it from the next.

* The watch follows the engine's tracker, not the program steps: the engine
  takes words ahead of their periods, so the sequencer is past RESET's MOVE
  while up to six periods of the TRST and the MOVE remain.
* A trip left from before the run is no longer seen then. RESET's TRST
  starts at edge t and puts vox_scan's TAP in Test-Logic-Reset at once;
  vox_scan drops ``guard_tripped`` at about t + 3 and the synchronizer shows
  it low from about t + 6. The watch starts at t + 13H + 2 (TRST one period,
  the MOVE five, half a period to the rise, no stop between them): 48 edges
  later or more. A target without trst_n reaches Test-Logic-Reset at the
  MOVE's fifth rise at the latest, 2H + 2 >= 10 edges before the watch.
* A trip during the test is still caught: vox_scan trips only while EXTEST
  owns its pins (PATTERNS, and END up to Test-Logic-Reset), all within the
  watch, which covers INTEGRITY to DRAIN; the Capture-IR words of
  INTEGRITY, PRELOAD and EXTEST_IR show a trip as well.
* A stop before INTEGRITY's first period (ABORT in TAKE or RESET) leaves
  the tracker in Test-Logic-Reset: no watch in that run.

Results
=======

Records (types 1 to 4 this block's; 5 to 7 the common config records):

====  ===============  ===========================  ====================================================
type  name             tag [26:20]                  value [19:0]
====  ===============  ===========================  ====================================================
1     PIN_FAIL         kind (1 .. 3)                [7:0] pin number, [19:8] 0
2     SUMMARY          [3:0] cause, [4] pass,       [9:0] first failing pattern (1023 none),
                       [6:5] 0                      [18:10] failing pin count, [19] 0
3     ENGINE_ERROR     the engine's error record    the engine's error record (``ERR_EVT_TYPE`` = 3);
                                                    never sent by a correct sequencer, passed on for
                                                    diagnosis
4     START            0                            [1:0] source: 1 AUTO_START, 2 START word
====  ===============  ===========================  ====================================================

* START is sent at each start edge. At the end, one PIN_FAIL per failing pin
  in pin order, then SUMMARY. ``lost`` is 0 on every record: the record unit
  waits for the arbiter, nothing is dropped. A new START while the records
  of the last run are still being sent is refused (busy), so runs never mix.
* Arbiter inputs, 0 highest: result records, engine errors, config records.

Config (s_cfg)
==============

Common word format and checks (``vox_cfg_front``, COMMIT_ACK 0, no word
held). Writes go to the shadow set; COMMIT copies it whole into the active
set, which the run uses.

=================  ========================================  ===========  ===================
index              field                                     value bits   rule
=================  ========================================  ===========  ===================
0x00 + b           drive mask, pins 16b .. 16b+15            [15:0]       b < ceil(N_BIDIR/16);
                                                                          bits beyond N_BIDIR 0
0x10               HALF                                      [15:0]       >= 4 (code 3)
0x11               SAMPLE_DLY                                [15:0]       >= 1 (code 3)
0x12               PATTERN_SET (bit 0 counting, 1 walking)   [1:0]        >= 1 (code 3)
0x18               STATUS (read only)                        see below    READ only
0x19               commit count (read only)                  [19:0]       READ only
0x1A               RESULT (read only): [3:0] cause,          [13:0]       READ only
                   [13:4] first failing pattern
0x1B               failing pin count (read only)             [8:0]        READ only
0x1C               run cycles (read only): the number of     [19:0]       READ only
                   the done edge minus that of the start
                   edge, saturating at 2^20 - 1
0x1D, 0x1E         captured IDCODE [15:0], [31:16] (ro)      [15:0]       READ only
0x1F               first Capture-IR word (read only)         IR_LEN bits  READ only
0x20 + 2b + h      kinds of pins 16b+8h .. 16b+8h+7 (ro):    [15:0]       READ only;
                   pin 16b+8h+i in [2i+1:2i]                              b < ceil(N_BIDIR/16)
0x40, 0x41         COMMIT, DISCARD                           0            common
0x42               START                                     0            refused while busy
                                                                          or sending (code 6)
0x43               ABORT                                     0            refused while no
                                                                          run is in progress
                                                                          (code 7)
0x80 + field       READ of the active value / read-only      0            any field above
0xC0 + field       READ of the shadow value                  0            0x00 .. 0x12
=================  ========================================  ===========  ===================

* A COMMIT while a run is in progress (``lbist_busy``) is refused with code
  4 (locked): the active set is constant during a run.
* STATUS: [0] busy, [1] done, [2] pass, [3] the selector owns the target
  (not EXT), [4] poisoned, [5] the record unit holds a record that the
  arbiter has not yet taken, or has some still to form (START after a start
  edge, PIN_FAIL and SUMMARY after a run), [19:6] 0. START's code 6 refers
  to this bit.
* ABORT is applied only while a run is in progress: one whose apply edge
  is a run's done edge arrives after the run and is refused with code 7,
  as while idle; the run's cause, SUMMARY, RESULT and ``lbist_pass`` stay
  those the run ended with.
* Read-only results (RESULT, counts, IDCODE, Capture-IR, kinds) hold the
  last run's values until the next start edge clears them (cause NONE, first
  failing pattern 1023, counts 0, kinds 0, IDCODE and Capture-IR 0); after
  rst_sys they read as cleared.
* Reject codes 1 to 5 are the common ones; 6 BUSY, 7 NOT_RUNNING.

TAP selector
============

Selects which master drives the target's TAP. Its state is in clk_sys flops;
the muxes are combinational.

========  =======  ======  =========  ======  ===============================================
state     clk sel  owned   trst_sel   ignore  leaves when
========  =======  ======  =========  ======  ===============================================
EXT       0        0       0          0       take request and the switch reports external TCK
T_CLK     1        0       0          1       the clock switch reports engine TCK selected
T_PINS    1        1       0          1       next edge
T_TRST    1        1       0 -> 1     1       engine trst_n = 1 and ext_trst_n seen 1: -> OWNED
OWNED     1        1       1          1       give request (GIVE phase)
G_TRST    1        1       1 -> 0     1       engine trst_n = 1 and ext_trst_n seen 1
G_PINS    1        0       0          1       next edge
G_CLK     0        0       0          1       the clock switch reports external TCK selected
========  =======  ======  =========  ======  ===============================================

* ``tgt_tms = owned ? tms : ext_tms``, ``tgt_tdi`` likewise; ``tgt_trst_n
  = (trst_sel ? trst_n : ext_trst_n) and not rst_hold``, where ``rst_hold``
  is a flop loaded with rst_sys (a system reset resets the target's TAP, as
  the engine's trst_n does); ``ext_tdo_oe = tgt_tdo_oe and not ignore``;
  ``ext_tdo = tgt_tdo``.
* ``ext_trst_n seen`` is ``ext_trst_n`` through a ``vox_sync_bit``, high at
  two edges in a row. trst_sel changes only while both trst_n are high, so
  the switch itself never moves ``tgt_trst_n``; an ``ext_trst_n`` that
  falls inside the synchronizer's window can pass a short low pulse to the
  target. At takeover the RESET phase's TRST follows; at hand-back the
  target is in Test-Logic-Reset, where a trst_n pulse changes nothing. A
  tester that holds ``ext_trst_n`` low holds the selector in T_TRST or
  G_TRST (the target stays in reset meanwhile).
* Order: the clock is switched while the target's TAP is idle (engine TCK
  stopped low, TMS 1 from the engine once owned); TMS/TDI are switched only
  while the target's TCK is the engine's, stopped low; trst_n is switched
  while both are high. The external pins are ignored (``ignore`` = 1) from
  the take request to EXT.
* Hand-back only in Test-Logic-Reset: the give request is raised only with
  the engine idle and its tracker in Test-Logic-Reset, after END's five
  TMS = 1. The engine's TCK is then stopped low and stays so until EXT.
* rst_sys: the selector returns to EXT at the first edge that samples it
  (the clock switch then moves back to the external TCK by its own rules)
  and the target is held in reset while rst_sys lasts.

Clock switch (vox_clk_mux)
==========================

A common wrapper (``rtl/vox_clk_mux.v``), kept as its own hierarchy in
synthesis like the synchronizers. Ports: ``clk_ref``, ``rst_ref``
(synchronous, on clk_ref), ``clk0``, ``clk1``, ``sel`` (a clk_ref flop),
``clk_out``, ``sel_done`` (clk_ref flop). Parameter ``STOP_CYCLES``
(4 .. 255, elaboration check). In vox_lbist clk_ref is clk_sys, clk0 the
external TCK, clk1 the engine's TCK.

::

   want_i = (sel == i)                      en_eff_i = en_i | force_i
   clk_ref sequencer (all flops on clk_ref, cleared by rst_ref):
     seen_i = sync(clk_i); stopped_i = seen_i unchanged for STOP_CYCLES edges
     quiet_i = !sync(s1_i) & !sync(en_i) & !grant_i & !force_i
     off_i   = quiet_i at 4 edges in a row
     grant_i  <= want_i & (grant_i | off_other)            break before make
     kill_i   <= !want_i & stopped_i                       async clear of s1_i, en_i
     force_i  <= force_i ? !(sync(en_i) | (!want_i & stopped_i))
                         : want_i & grant_i & stopped_i & !sync(en_i)
     sel_done <= grant_sel & (sync(en_sel) | force_sel) & off_other
   clk_i falling edge:  s1_i <= (grant_i | force_i) & !en_eff_other;  en_i <= s1_i
   clk_out = (clk0 & en_eff_0) | (clk1 & en_eff_1)

``sel`` may change only while ``sel_done`` is high; one edge after a change
``sel_done`` still reports the old select (the selector compares the select
with its value one edge before).

* Break before make is decided in clk_ref: a side is granted only after the
  other side has been seen quiet (both its enable stages low, not granted,
  not forced) at 4 edges in a row, more than the synchronizers' latency, so
  a first stage still set by the old grant is seen before it is trusted.
  Once a side is not granted its first stage loads 0, so it stays off. The
  other side's effective enable, sampled by s1 as well, blocks a turn-on a
  second time (a sample caught between two flops' changes can only delay
  it).
* Running clocks: each enable changes only at a falling edge of its own
  clock, while the clock is low, where the AND cannot pulse. A switch
  between two running clocks gives one low phase that lasts from the old
  clock's fall until the new clock's first rise after its enable: at least
  the new clock's low phase.
* Stopped clocks: a clock that has not changed for ``STOP_CYCLES`` clk_ref
  cycles has no falling edge to switch on. ``kill_i`` clears its stages
  asynchronously; ``force_i`` sets its effective enable. Stopped low,
  neither moves ``clk_out``. Stopped high, a kill ends a high phase that
  has lasted at least ``STOP_CYCLES`` - 3 cycles; a force starts a high
  phase after a low phase of at least 6 clk_ref cycles (the off count, the
  grant and the force flop after the old side's fall) that lasts as long as
  clk_i stays high.
* A forced side stays forced until its falling-edge enable is seen on (its
  clock runs again; the first stage also samples the force, so the enable
  takes over and, if the side is no longer wanted, turns off at a falling
  edge) or, no longer wanted, its clock is seen stopped. So a forced enable
  is never removed from a running clock by a clk_ref flop, outside the
  window below.
* Completes in bounded time whatever the clocks do: a running clock
  switches at its falling edges, a stopped one after ``STOP_CYCLES`` + 3
  cycles; the off count and the grant add 6 cycles, ``sel_done`` one more.
* Both clocks at most clk_ref / 4 (the external TCK at most 50 MHz): each
  enable level then lasts longer than a synchronizer needs, so the quiet
  count never sees a false off.
* The limit: a clock that restarts within the 3-cycle sampling window of a
  kill or force can have one phase shortened. In vox_lbist the engine's
  TCK is stopped low at every switch (no risk); for the external TCK such a
  shortened phase reaches the target only during T_CLK (the RESET phase's
  TRST follows) or at the end of G_CLK (target in Test-Logic-Reset). A
  running external TCK slower than one edge per ``STOP_CYCLES`` cycles
  counts as stopped; the default 16 (40 ns) makes every TCK at or above
  12.5 MHz switch by its falling edges.
* rst_ref clears the clk_ref flops: no side is granted during rst_ref and
  until the first switch after it completes, so ``tgt_tck`` is low during
  rst_sys and for about 10 cycles after it (the target's TAP is held in
  reset by ``tgt_trst_n`` meanwhile). The clock-side flops are not reset:
  after power-up a running clock clears them at its falling edges and a
  stopped one is killed.

Guard
=====

The sequencer never leaves EXTEST without TCK for longer than a few
cycles: in PATTERNS each word is offered in the cycle after the previous one
is taken, the engine's input register and data register keep TCK running
(``doc/vox_jtag_master.rst``, "no dead cycle"), and the checker is always
ready for TDO words. The longest low phase under EXTEST is therefore H plus
at most the engine's 2H - 3 slack, within one period. The target's guard
trips only when 2H exceeds its threshold T - 4 (vox_scan: T >= 64, so HALF
up to 30 is safe at the smallest threshold, any HALF at the default).

Reset
=====

An edge that samples rst_sys high: sequencer IDLE, results cleared, flags
0, selector EXT, ``rst_hold`` 1 (target trst_n low), engine reset (its trst_n
low, TCK low), config sets to the parameters, records and arbiter empty,
``lbist_*`` 0. A run in progress is lost (no SUMMARY). With ``AUTO_START`` =
1 a run starts at the first edge that samples rst_sys low. Synchronizer flops
and vox_clk_mux's clock-side flops are not reset.

Power-up: before the first edge that samples rst_sys high, ``tgt_trst_n``
and ``tgt_tck`` come from flops not yet reset (selector, engine, clock
switch) and are undefined. From that edge ``tgt_trst_n`` is low for as long
as rst_sys lasts, which is the target's power-up TAP reset (vox_scan: at
least 4 cycles, so hold rst_sys for 4 or more). The clock switch then
settles by its own rules (`Clock switch (vox_clk_mux)`_). A testbench that
starts these flops at 0 must make the first assertion of ``tgt_trst_n`` an
edge, as at vox_scan's own power-up.

Cycle budget
============

Computed at the defaults (H = 4, a period is 8 cycles; counting set, P = 10,
L = 52), from the command list above and the engine's path lengths:

============  ===========================================  =======
phase         periods                                      cycles
============  ===========================================  =======
RESET         TRST 1 + 5                                   48
INTEGRITY     5 + 5 + 4 + 32 + 5 + 5 + 4 + 8 = 68          544
PRELOAD       5 + 5 + 4 + 52 = 66                          528
EXTEST_IR     5 + 5 = 10                                   80
PATTERNS      10 x (4 + 52) = 560                          4,480
END           5                                            40
TCK total     715 periods                                  5,720
TAKE, GIVE    clock switch with a stopped external TCK:    ~ 2 x 45
              STOP_CYCLES + ~6 per side, trst switch
waits, gaps   engine start latency, two judge waits        ~ 40
============  ===========================================  =======

About 5,850 cycles, within the 10,000-cycle target. The walking set adds
32 x 56 periods (14,336 cycles); it is for diagnosis and not in the target.
This figure is computed; the top-level test measures it.

Clock-domain crossings
======================

=====================  ==================  =================================================
signal                 from -> to          how
=====================  ==================  =================================================
tgt_tdo                tgt TCK -> clk_sys  engine's ``vox_sync_bit``, sampled by the round-trip
                                           rule
tgt_guard_tripped      target -> clk_sys   ``vox_sync_bit`` (2)
ext_trst_n             async -> clk_sys    ``vox_sync_bit`` (2), two equal samples
ext_tck, tgt TCK       clk -> clk_sys      vox_clk_mux: ``vox_sync_bit`` of each clock (stop
                                           detect), of each first stage and each enable
grant, force, kill     clk_sys -> clk_i    vox_clk_mux: s1 samples ``grant`` and the other
                                           side's ``en_eff`` on the falling edge of clk_i;
                                           kill is an async clear; force gates the output
ext_tms, ext_tdi,      ext -> target       combinational through the muxes, select from
ext_trst_n, tgt_tdo,                       clk_sys flops changed only while the path is
tgt_tdo_oe                                 not in use (see `TAP selector`_)
engine tck/tms/tdi/    clk_sys -> target   clk_sys flops through the muxes
trst_n
owned, trst_sel,       clk_sys -> target   mux selects and gates, clk_sys flops; each changes
ignore, rst_hold                           only while its path is unused (`TAP selector`_)
=====================  ==================  =================================================

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_lbist_``; shared constants in
``rtl/vox_lbist_defs.vh`` (included after ``rtl/vox_jtag_master_defs.vh``,
which brings ``rtl/vox_defs.vh``). All units are clk_sys with rst_sys; the
top level ``rtl/vox_lbist.v`` fixes every connection and registers
``lbist_pass`` at the end of a run.

=========  ====================================================================================
unit       ports (beyond clk_sys, rst_sys)
=========  ====================================================================================
seq        in start_cmd, pattern_set, drive_mask, tdi_pattern; out tdi_number (the pattern
           number of the next scan); in stop, integrity_judged, ext_ir_judged, check_idle
           (checker); out own_req, in granted, released (selector); engine s_cmd
           valid/ready/data, in eng_idle, eng_tap_state; out busy, done, run_start (strobe,
           the start edge), start_src, run_end (strobe, the done edge), watch_guard
           (the guard watch, a flop), in_patterns, run_cycles
pattern    in pattern_set, number; out pattern[N_BIDIR] (combinational)
check      in run_start, tdo_valid, tdo_data (the engine's m_tdo, always ready),
           drive_mask, judge_pattern; out judge_number; in guard_level, watch_guard,
           abort_hit; out integrity_judged (4 chain words judged), ext_ir_judged (6),
           stop (a cause latched), check_idle (no TDO word in its pipeline), cause,
           first_fail, fail_count, kinds, idcode_seen, ir_seen
tap_sel    in own_req; out granted (OWNED), released (EXT), not_ext (``ignore``); engine
           pins in; external pins in, ext_tdo, ext_tdo_oe out; target pins out, tgt_tdo,
           tgt_tdo_oe in; instances vox_clk_mux and the ext_trst_n vox_sync_bit
rec        in run_start, start_src, run_end, cause, first_fail, fail_count, kinds; out
           sending (walking the pins or a record waiting), m_rec valid/ready/data
cfg_ctrl   s_cfg; in busy, run_end (ABORT refused at the done edge), done, pass, not_ext,
           sending and the results; out drive_mask, half, sample_dly, pattern_set (active
           set), start_cmd, abort_cmd (strobes of accepted commands); m_rec (config records)
=========  ====================================================================================

Checker pipeline: a TDO word is registered at the edge after it is offered
(stage A), judged at the next edge (stage B: chain checks, pin flags, first
failing pattern, cause, stream position) and counted at the one after
(stage C: the failing-pin count adds the pins that failed for the first time
in that word, all of one scan word). The sequencer's waits and GIVE look at
the position and ``check_idle``, so the results are final at done.

Test plan
=========

What the tester's unit tests, model and top-level test must check (all from
this page; a model of the program, the patterns and the judge):

* Program: the exact command-word stream on the engine's s_cmd for each
  pattern set and several drive masks, N_BIDIR, N_IN and IR_LEN; TDI data of
  every scan (pattern cell vectors, safe vector last); no TCK stop longer
  than one period while the target's IR holds EXTEST (measure tck low
  time); END's five TMS = 1; hand-back only with the tracker in
  Test-Logic-Reset.
* Against a real vox_scan with pads looped back through a pad model: pass
  with every drive mask (none, all, random); every fault kind injected
  (stuck-at 0/1 on a driver or receiver, an open, wired-AND and wired-OR
  shorts between two driven pins, a short to an undriven pin) gives the
  model's kinds, first failing pattern and count; input-only pins and pins
  outside the mask never flagged; walking set distinguishes stuck from
  shorted.
* Chain integrity: a target model with a wrong IDCODE, a Capture-IR of 00 or
  11, a BYPASS of two bits or zero, TDO stuck 0/1: the cause, the program
  stops after the phase (no EXTEST update), SUMMARY and READs.
* Guard: ``tgt_guard_tripped`` raised during INTEGRITY or PATTERNS, and a
  Capture-IR guard bit: cause GUARD, END issued at the next command word. A
  level left from before the run that falls at or after the start of RESET's
  TRST: no GUARD (a passing run passes).
* Stops: a stop at every command word and in both waits gives END with its
  TRST first (none after RESET's TRST or the final scan's SHIFT word); a
  stop (ABORT or a guard level) at any edge from the offer of a PATTERNS
  TMS word to the take of its SHIFT never moves a pin outside the drive
  mask; a failed Capture-IR 4 loads no EXTEST.
* ABORT during each phase: cause ABORT, TLR reached, hand-back; ABORT while
  idle refused (7); ABORT at the done edge refused (7) with the run's cause,
  SUMMARY, RESULT and ``lbist_pass`` unchanged, at the edge before it
  accepted; START while busy refused (6); COMMIT while busy refused (4); the
  common config checks (bad index, value, below minimum, poison).
* Results: every READ field after pass and fail runs; records in order
  (START, PIN_FAILs by pin, SUMMARY) under m_evt back-pressure; results
  cleared at the next start.
* TAP selector: external TCK running, stopped low, stopped high at the start
  edge and at hand-back; no runt on ``tgt_tck`` outside the stated limit;
  ``ext_tdo_oe`` low from take to EXT; trst_sel changes only with both
  trst_n high; ``ext_trst_n`` held low stalls the takeover; the external TAP
  works (IDCODE read, OpenOCD) before and after a run.
* vox_clk_mux alone: random running, stopped and restarting clocks, sel
  changes after done: never both enables; every output phase at least the
  shorter input half-period, except the low phase before a forced rise (at
  least 6 clk_ref cycles) and a phase cut by a clock that restarts within
  the stated window; done in bounded time; a side whose first stage still
  holds a 1 at a select change never overlaps the new side.
* Reset: rst_sys in every phase (target TAP reset, selector EXT, no
  SUMMARY), AUTO_START 1, random initial state.
* Cycle budget: counting set at the defaults from the start edge to
  ``lbist_done`` below 10,000 cycles (the top-level test measures it).

Checkers
========

Bound checkers (``rtl/vox_lbist_checkers.f``, with the engine's, the config
front end's and the arbiter's own):

* ``vox_lbist_chk`` (top): ``lbist_pass`` implies ``lbist_done``;
  ``lbist_pass`` equals ``lbist_done`` and the checker's cause NONE;
  ``ext_tdo_oe`` low while the selector is not EXT; m_evt holds until ready;
  the engine's TCK low for at most 3H cycles at a time while the sequencer
  is in PATTERNS.
* ``vox_lbist_seq_chk``: s_cmd valid held until ready with data stable; the
  give request drops only with the engine idle, the checker idle and the
  tracker in Test-Logic-Reset; busy and done never both; a start only from
  idle; the TAP requested only during a run; a MOVE Test-Logic-Reset taken
  only right after a TRST, a MOVE Test-Logic-Reset or the final scan's
  SHIFT (so a stop never walks from Shift-xR through Update-xR); the guard
  watch only after the tracker left Test-Logic-Reset in the run, and always
  in PATTERNS.
* ``vox_lbist_tap_sel_chk``: trst_sel changes only while both trst_n are
  high; owned changes only while the clock switch reports the engine's TCK
  and that TCK is low; the clock select changes only after the last switch
  completed; granted only with the whole TAP; ``ext_tdo_oe`` low while
  ignored; the reset values.
* ``vox_lbist_check_chk``: the cause changes only from NONE within a run;
  a pin flag rises only for a pin in the drive mask; the fail count equals
  the flags whenever the pipeline is empty; each pin's kind is nonzero
  exactly when its flag is set.
* ``vox_lbist_cfg_ctrl_chk``: the active set changes only in a commit cycle
  and never while busy; START/ABORT strobes only for accepted commands and
  START never while busy; ABORT only while busy and not at the done edge;
  the active settings legal.
* ``vox_lbist_rec_chk``: the record stream rule; START never overwrites a
  waiting record; lost 0 and only types 1, 2, 4.
* ``vox_clk_mux_chk``: both effective enables never high (at every change
  and every clk_ref edge); kill and force only on a clock seen stopped,
  force only with the other side seen off, never both on one side;
  ``sel_done`` only with the selected side on alone; the reset values.
