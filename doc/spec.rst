=====================================================
vox_scan: boundary scan with a TCK stall guard
=====================================================

vox_scan is an IEEE 1149.1 test access port (TAP) and boundary-scan register
for a digital I/O chip that drives railway-interlocking safety outputs. It
adds a *stall guard*: when EXTEST owns the pins and TCK stops, every output
pin is put into its configured safe state, TDO_oe is dropped, and an event is
reported. The guard runs on the system clock, is configured over a
valid/ready word stream and reports over a valid/ready record stream.

The protection is done on purpose and only where it belongs. A
microcontroller described in *Fehlersuche innerhalb des µ-Controllers vom
Typ PIC32MX* (sections "Testen mittels ATE" and "Logischer Zustand der
IO-Pins") sent TDO and every pin to high-Z
whenever TCK ran below 500 Hz, even under SAMPLE/PRELOAD. vox_scan never
touches the pins under SAMPLE/PRELOAD; it acts only while EXTEST owns them.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

          TCK domain (tck, trst_n)                 |      clk_sys domain (rst_sys)
                                                   |
  tms --> tap_ctrl --state--> ir --instr_*--+      |
  tdi -->   |   |              ^            |      |
            |   |   guard_tripped (sync_bit)|<-----|---- guard_tripped
            |   +--> dr_regs (BYPASS, IDCODE)      |
            |   +--> bsr (52 cells) --upd_o/oe--+  |
            |            |                      |  |
            |        tdo (negedge) -------------|--|------------------> tdo
            |        tdo_oe (negedge) ----------|--|--- & ~override --> tdo_oe
            |                                   |  |
            +--> tck_activity (toggle) ==sync==>|==|==> stall_guard --override--+
            +--> tap_tlr              ==sync==>|==|==>   ^   |                 |
            ir.instr_extest          ==sync==>|==|==>    |   +--records--+     |
            |                                   |  |  cfg_lock           |     |
            +--> evt_src --> evt_fifo (4, Gray) |==|==>  |  <== s_cfg    v     |
                                                |  |  cfg_ctrl --rec--> evt_arb --> m_evt
                                                |  |     | safe set            |
  core_o, core_oe ---------------------------> pad_mux <-+---------------------+
  pad_o, pad_oe <------------------------------  (combinational)
  pad_i --------------------------------------> core_i, bsr capture

``==>`` marks a clock-domain crossing; each one is listed in `Clock-domain
crossings`_. ``pad_mux`` is combinational; its selects come from a TCK flop
(``instr_extest``), a TCK flop (``tap_tlr``) and a clk_sys flop
(``guard_override``). Not drawn: stall_guard also gives cfg_ctrl its state,
its owned level and its stall counter, for the STATUS and counter READs.

Ports
=====

Widths use the parameters below. Reset values are those held while the
named reset is asserted.

=================  ====  ==================  ========  ==============================
port               dir   width               domain    reset value / notes
=================  ====  ==================  ========  ==============================
tck                in    1                   TCK       test clock
trst_n             in    1                   async     TAP reset, active low
tms                in    1                   TCK       sampled on tck rising edge
tdi                in    1                   TCK       sampled on tck rising edge
tdo                out   1                   TCK       0 (trst_n); changes on tck falling edge
tdo_oe             out   1                   TCK/comb  0 (trst_n); Shift-IR/Shift-DR retimed on the falling edge; 0 under override
clk_sys            in    1                   clk_sys   system clock
rst_sys            in    1                   clk_sys   synchronous, active high, held >= 4 cycles
core_o             in    N_BIDIR             core      core output data
core_oe            in    N_BIDIR             core      core output enable, 1 = drive
core_i             out   N_BIDIR+N_IN        comb      = pad_i, always
pad_o              out   N_BIDIR             comb      see `Pad multiplexer`_
pad_oe             out   N_BIDIR             comb      see `Pad multiplexer`_
pad_i              in    N_BIDIR+N_IN        pad       bidirectional pins first, then inputs
s_cfg_valid        in    1                   clk_sys   config word valid
s_cfg_ready        out   1                   clk_sys   0 from the first edge that samples rst_sys to one cycle after release
s_cfg_data         in    32                  clk_sys   config word
m_evt_valid        out   1                   clk_sys   0 (rst_sys)
m_evt_ready        in    1                   clk_sys   record sink ready
m_evt_data         out   32                  clk_sys   event record, held while valid
guard_tripped      out   1                   clk_sys   0 (rst_sys); 1 while the guard is TRIPPED (interrupt level)
=================  ====  ==================  ========  ==============================

Parameters
==========

=============  =============  ===============================  ===========================================
parameter      default        legal range                      elaboration check
=============  =============  ===============================  ===========================================
N_BIDIR        16             1 .. 256                         yes
N_IN           4              0 .. any                         yes (not negative)
IR_LEN         5              3 .. 20                          yes (bit 2 holds the guard status; the
                                                               UPDATE_IR record value is 20 bits)
IDCODE         32'h1B5C_A0C3  bit 0 = 1                        yes
IDCODE_OP      5'b00001       IR_LEN bits                      distinct, not all ones
SAMPLE_OP      5'b00010       IR_LEN bits                      distinct, not all ones
EXTEST_OP      5'b00110       IR_LEN bits                      distinct, not all ones, not all zeros
STALL_CYCLES   800000         64 .. 2^20 - 1                   yes
RESET_SAFE_O   all 0          N_BIDIR bits                     -
RESET_SAFE_OE  all 0          N_BIDIR bits                     -
=============  =============  ===============================  ===========================================

BYPASS is all ones at any IR_LEN. The opcode defaults are the values shown,
zero-extended to IR_LEN. EXTEST may not be all zeros so that a TDI
stuck low cannot select it. STALL_CYCLES = 800,000 is 2 ms at 400 MHz, one
period of a 500 Hz TCK. An illegal setting instances a module named after
the broken rule (``vox_scan_param_error_...``), which stops elaboration in
every tool.

The default cell count is 3 x 16 + 4 = 52 cells, as on the device of the
PIC32MX fault-tracing paper, *Fehlersuche innerhalb des µ-Controllers vom Typ
PIC32MX* (section "Aufbau").

TAP controller
==============

The 16-state controller of IEEE 1149.1, clocked on the tck rising edge.
trst_n low forces Test-Logic-Reset asynchronously; five tck rising edges with
tms = 1 reach it from any state. State codes are the 4-bit codes of the
standard (``TAP_*`` in ``rtl/vox_scan_defs.vh``).

::

   Test-Logic-Reset (F) --0--> Run-Test/Idle (C) --1--+     F stays on 1, C stays on 0
        ^                                             v
        +----------1---------- Select-IR (4) <--1-- Select-DR (7) <-- 1 from Update-xR
                                 |0                   |0
                                 v                    v
                            Capture-IR (E)        Capture-DR (6)
                                 |0   \1               |0   \1
                                 v     \               v     \
                            Shift-IR (A) |        Shift-DR (2) |      Shift stays on 0
                                 |1      |             |1      |
                                 v       v             v       v
                            Exit1-IR (9)          Exit1-DR (1)
                                 |0   \1               |0   \1
                                 v     \               v     \
                            Pause-IR (B) |        Pause-DR (3) |      Pause stays on 0
                                 |1      |             |1      |
                                 v       |             v       |
                            Exit2-IR (8) |        Exit2-DR (0) |      Exit2 -0-> Shift
                                 |1      |             |1      |
                                 v       v             v       v
                            Update-IR (D)         Update-DR (5)       Update -0-> Run-Test/Idle

The table below is the full next-state function; the diagram is its picture.

=============  ==========  ==========  ==============================================
state          tms = 0     tms = 1     action on this state's tck edge
=============  ==========  ==========  ==============================================
Test-Logic-R.  Run-Idle    Test-Logic  falling edge: IR latch <- IDCODE, BSR latches <- 0
Run-Test/Idle  Run-Idle    Select-DR   -
Select-DR      Capture-DR  Select-IR   -
Capture-DR     Shift-DR    Exit1-DR    rising edge: selected DR captures
Shift-DR       Shift-DR    Exit1-DR    rising edge: selected DR shifts toward TDO
Exit1-DR       Pause-DR    Update-DR   -
Pause-DR       Pause-DR    Exit2-DR    -
Exit2-DR       Shift-DR    Update-DR   -
Update-DR      Run-Idle    Select-DR   falling edge: BSR update latches load (SAMPLE, EXTEST)
Select-IR      Capture-IR  Test-Logic  -
Capture-IR     Shift-IR    Exit1-IR    rising edge: IR shift stage <- capture pattern
Shift-IR       Shift-IR    Exit1-IR    rising edge: IR shifts toward TDO
Exit1-IR       Pause-IR    Update-IR   -
Pause-IR       Pause-IR    Exit2-IR    -
Exit2-IR       Shift-IR    Update-IR   -
Update-IR      Run-Idle    Select-DR   falling edge: IR latch and decode load
=============  ==========  ==========  ==============================================

``tap_tlr`` is a flop loaded with "next state is Test-Logic-Reset" and set
asynchronously by trst_n, so it equals "state is Test-Logic-Reset" at all
times and can be synchronized into clk_sys without a decode glitch.
``tck_activity`` is a flop that toggles on every tck rising edge (reset to 0
by trst_n); it is the stall guard's only view of TCK.

Capture, shift and update timing
--------------------------------

::

   tck        __/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__
   state      | Cap-DR| Sh-DR | Sh-DR |Exit1-DR|Upd-DR | RTI
   rising        ^capture ^shift  ^shift(last)
   tdo              X  b0  X  b1   X  b2  X
   (falling)        ^tdo <- b0 ^tdo <- b1 ^tdo <- b2
   tdo_oe     ______/~~~~~~~~~~~~~~~~~~~~~\______________
   update latch                                   ^ falling edge in Update-DR

* Rising edge: the controller moves, shift stages capture (in Capture-xR) or
  shift (in Shift-xR); TMS and TDI are sampled.
* Falling edge: TDO and tdo_oe are retimed (TDO takes the low bit of the
  stage being shifted; tdo_oe = state is Shift-IR or Shift-DR); the IR latch
  and decode load in Update-IR and Test-Logic-Reset; BSR update latches load
  in Update-DR and clear in Test-Logic-Reset.

Instructions
============

============== ================ ==================== ===========================
instruction    opcode (default) data register        pins
============== ================ ==================== ===========================
BYPASS         11111            BYPASS (1 bit)       core
IDCODE         00001            IDCODE (32 bits)     core
SAMPLE/PRELOAD 00010            BSR                  core, always
EXTEST         00110            BSR                  update latches (test-owned)
any other      -                BYPASS               core
============== ================ ==================== ===========================

The IR latch holds the whole opcode (``ir_value``); the decode is held in
one-hot flops (``instr_bypass``, ``instr_idcode``, ``instr_sample``,
``instr_extest``) loaded on the same falling edge, so that the pad mux and
the crossings see flop outputs, never a decode of changing bits. After trst_n
or in Test-Logic-Reset, IDCODE is selected.

Capture-IR loads:

============ ====================================================
IR bit       value
============ ====================================================
0            1
1            0
2            guard_tripped, synchronized to tck (sync_bit, 2 flops)
3 .. IR-1    0
============ ====================================================

BYPASS captures 0; IDCODE captures the IDCODE parameter. Both shift LSB
first.

Boundary-scan register
======================

Per bidirectional pin *p*: an output cell (BC_1) at 3p, its control cell
(BC_1) at 3p+1 and an input cell (BC_4, observe only) at 3p+2. Per input pin
*j*: an input cell (BC_4) at 3·N_BIDIR + j. Cell 0 is nearest TDO; TDI enters
at the highest cell. Three cells per bidirectional pin (input, output,
control) follow the device of *Fehlersuche innerhalb des µ-Controllers vom Typ
PIC32MX* (section "Anwendung des D-Algorithmus"); their order toward TDO is
this design's choice.

* Capture (SAMPLE or EXTEST, Capture-DR rising edge): output cells capture
  core_o, control cells core_oe, input cells pad_i.
* Shift (SAMPLE or EXTEST, Shift-DR rising edge): cell k takes cell k+1,
  the top cell takes tdi, cell 0 drives TDO.
* Update (SAMPLE or EXTEST, Update-DR falling edge): the output and control
  cells' update latches (``upd_o``, ``upd_oe``) load from their shift stages.
  They clear to 0 (control cells disabled) on trst_n and on the falling edge
  in Test-Logic-Reset. Input cells have no update latch.
* Under any other instruction the BSR holds.

Boundary register for the default parameters (``doc/vox_scan.bsd`` states
the same in BSDL; the safe column gives the reset safe set, which config
words can change at run time):

====  =====  =======  =========  =====  ======  =======  =====
num   cell   port     function   safe   ccell   disval   rslt
====  =====  =======  =========  =====  ======  =======  =====
0     BC_1   IO(0)    output3    0      1       0        Z
1     BC_1   *        control    0
2     BC_4   IO(0)    input      X
3     BC_1   IO(1)    output3    0      4       0        Z
4     BC_1   *        control    0
5     BC_4   IO(1)    input      X
6     BC_1   IO(2)    output3    0      7       0        Z
7     BC_1   *        control    0
8     BC_4   IO(2)    input      X
9     BC_1   IO(3)    output3    0      10      0        Z
10    BC_1   *        control    0
11    BC_4   IO(3)    input      X
12    BC_1   IO(4)    output3    0      13      0        Z
13    BC_1   *        control    0
14    BC_4   IO(4)    input      X
15    BC_1   IO(5)    output3    0      16      0        Z
16    BC_1   *        control    0
17    BC_4   IO(5)    input      X
18    BC_1   IO(6)    output3    0      19      0        Z
19    BC_1   *        control    0
20    BC_4   IO(6)    input      X
21    BC_1   IO(7)    output3    0      22      0        Z
22    BC_1   *        control    0
23    BC_4   IO(7)    input      X
24    BC_1   IO(8)    output3    0      25      0        Z
25    BC_1   *        control    0
26    BC_4   IO(8)    input      X
27    BC_1   IO(9)    output3    0      28      0        Z
28    BC_1   *        control    0
29    BC_4   IO(9)    input      X
30    BC_1   IO(10)   output3    0      31      0        Z
31    BC_1   *        control    0
32    BC_4   IO(10)   input      X
33    BC_1   IO(11)   output3    0      34      0        Z
34    BC_1   *        control    0
35    BC_4   IO(11)   input      X
36    BC_1   IO(12)   output3    0      37      0        Z
37    BC_1   *        control    0
38    BC_4   IO(12)   input      X
39    BC_1   IO(13)   output3    0      40      0        Z
40    BC_1   *        control    0
41    BC_4   IO(13)   input      X
42    BC_1   IO(14)   output3    0      43      0        Z
43    BC_1   *        control    0
44    BC_4   IO(14)   input      X
45    BC_1   IO(15)   output3    0      46      0        Z
46    BC_1   *        control    0
47    BC_4   IO(15)   input      X
48    BC_4   INP(0)   input      X
49    BC_4   INP(1)   input      X
50    BC_4   INP(2)   input      X
51    BC_4   INP(3)   input      X
====  =====  =======  =========  =====  ======  =======  =====

Pad multiplexer
===============

Per bidirectional pin *p*; *test-owned* means ``instr_extest = 1`` and
``tap_tlr = 0``. The ``tap_tlr`` term hands the pins back to the core on the
rising edge that enters Test-Logic-Reset, half a TCK cycle before the IR latch
clears; the two flops change on opposite tck edges, so the AND cannot glitch.

==========  ===========  ============  ============  ==============
override    test-owned   pad_o[p]      pad_oe[p]     tdo_oe
==========  ===========  ============  ============  ==============
0           0            core_o[p]     core_oe[p]    as the TAP drives it
0           1            upd_o[p]      upd_oe[p]     as the TAP drives it
1           any          safe_o[p]     safe_oe[p]    0
==========  ===========  ============  ============  ==============

``core_i = pad_i`` always. SAMPLE/PRELOAD is never test-owned: under it the
pads equal the core on every cycle, whatever TCK does, unless a trip from an
earlier EXTEST still holds the override (only Test-Logic-Reset releases it).
The mux has no state.

Stall guard
===========

The guard lives in clk_sys. It sees TCK only through three flops of the TCK
domain, each brought in by a ``vox_sync_bit`` (2 flops on the receiving clock's
rising edge, not reset, sampling continuously):

* ``tck_activity`` (toggle): a change of the synchronized value is one
  *activity pulse*, detected against one more flop.
* ``instr_extest`` and ``tap_tlr``: levels; owned = extest and not TLR.

A 20-bit counter counts clk_sys cycles since the last activity pulse. A pulse
loads it with ``STALL_RELOAD_VALUE`` = 3; otherwise it counts up and saturates
at 2^20 - 1. A registered flag ``expired`` is set when count >= threshold (the
active threshold from cfg_ctrl) and no pulse is present. The counter runs in
every state; only ARMED acts on it.

::

                rst_sys
                   |
                   v
                +------+  owned           +-------+
                | INIT |----------------->|TRIPPED|<-----------------+
                +------+  TRIP(sys reset) +-------+                  |
                   | not owned             |  tlr seen: RELEASE       | expired:
                   v                       |                          | TRIP(stall)
                +------+                   |                          |
                | IDLE |<------------------+                          |
                |      |                                              |
                |      |  owned        +-------+                      |
                |      |-------------->| ARMED |----------------------+
                |      |<--------------|       |
                +------+  not owned    +-------+

* INIT is the state under rst_sys and for the one cycle after it. While
  rst_sys is asserted, ``guard_override`` follows the synchronized owned level; on
  the first cycle after release the guard goes to TRIPPED (TRIP, cause
  "system reset") if the pins are owned, else IDLE. A clk_sys reset is
  treated as a stall because the guard cannot vouch for TCK across its own
  reset; test-owned pins never leave the safe state through it. During
  rst_sys the safe set is the reset set (``RESET_SAFE_O``/``RESET_SAFE_OE``),
  since rst_sys reloads the config, and ``guard_tripped`` reads 0.
* A rst_sys while TRIPPED with the pins no longer owned (another instruction
  loaded since the trip) ends the trip without Test-Logic-Reset and without a
  RELEASE record: the override follows the owned level during rst_sys, so
  the pins, not test-owned, return to the core, and the guard re-decides
  from the owned level at release.
* TRIPPED drives ``guard_override = 1`` and ``guard_tripped = 1``. Only the
  synchronized ``tap_tlr`` leaves it (to IDLE), with a RELEASE record, whatever
  instruction is loaded meanwhile and whether or not TCK resumes. trst_n sets
  ``tap_tlr`` asynchronously, so the release does not wait for TCK.
* In ARMED, loss of ownership is checked before expiry: if both come in one
  cycle the guard goes to IDLE without a trip, since the pins are back with
  the core and there is nothing left to protect.
* rst_sys loads the counter with ``STALL_RELOAD_VALUE`` and clears
  ``expired``.
* ``cfg_lock = owned or state != IDLE`` tells cfg_ctrl that a COMMIT must be
  refused.

``guard_override`` and ``guard_tripped`` are flops loaded from the next state, so
the pads move on the clk_sys edge that enters TRIPPED.

Latency budget
--------------

Let *t0* be the last tck rising edge (the only edge that toggles
``tck_activity``) and *e1* the first clk_sys rising edge after it
(0 < e1 - t0 <= 1 cycle). *S* is the edge at which the synchronizer output
changes: e1 + 1 if the first synchronizer flop took the new value at e1, or
e1 + 2 if it took it one edge later (setup missed or metastability resolved
the old way). T is the active threshold in cycles.

=================  ==========================================================
clk_sys edge       what happens
=================  ==========================================================
e1                 synchronizer flop 1 samples the toggle (maybe too early)
S = e1+1 or e1+2   synchronizer output changes: activity pulse during [S, S+1)
S + 1              counter <- 3
S + 1 + k          counter = 3 + k
S + T - 2          counter = T: compare true during [S+T-2, S+T-1)
S + T - 1          ``expired`` <- 1
S + T              ARMED -> TRIPPED, ``guard_override`` <- 1: pads take the safe set,
                   tdo_oe drops (combinational after the flop)
=================  ==========================================================

* **Trip bound.** The override lands at S + T <= e1 + T + 2 <= t0 + T + 3
  cycles, one cycle inside the required T + 4, plus the flop's clock-to-out
  and the mux. If TCK stops low, its last edge is a falling edge that comes
  later than t0, so the bound from the last edge of either kind holds too.
* **No-trip bound.** A later rising edge t0' = t0 + P cycles gives a pulse at
  S' <= e1' + 2 with e1' - e1 <= ceil(P). ``expired`` is blocked by the pulse
  at S' + 1 and the counter restarts, so no trip occurs if S' + 1 <= S + T - 1,
  i.e. S' - S <= T - 2. The worst case, S fast and S' slow, gives
  S' - S <= ceil(P) + 1; for P <= T - 4 that is T - 3, one cycle of margin.
* Reload value 3 is what places both bounds one cycle inside the window; the
  window itself is not widened.

Aliasing. With f_tck <= f_clk_sys / 4 every toggle level lasts at least 4
clk_sys cycles, more than the 2-flop synchronizer needs, so no toggle is
missed. Faster TCK can make two toggles cancel inside the synchronizer: the
guard then sees fewer pulses than TCK edges, which can only let the counter
run longer and trip earlier (the safe direction); it can never make a stopped
TCK look active, because a stopped TCK produces no toggle at all.

Trip and release records
------------------------

The guard holds one pending record of each type (TRIP, RELEASE) and an order
bit telling which of the two is older; the older one is offered to evt_arb
first. A slot whose record evt_arb takes in a cycle is free for a new record
in that same cycle. A new record whose slot is still full is dropped and a
sticky ``lost`` flag is set; the next record that enters a slot carries ``lost = 1`` and
clears it. rst_sys clears both slots and the flag.

Configuration (s_cfg)
=====================

Word: ``s_cfg_data[31:24]`` index, ``[23:0]`` value. Index bit 7 set means READ
of field ``index[5:0]``; in a READ, index bit 6 selects the shadow set instead
of the active set. The word formats, COMMIT, DISCARD and the error codes are
common to every vox block (``rtl/vox_defs.vh``).

=================  ================================  ==============  ==================
index              field                             value bits      rule
=================  ================================  ==============  ==================
0x00 + b           safe_o, pins 16b .. 16b+15        [15:0]          b < ceil(N_BIDIR/16)
0x10 + b           safe_oe, pins 16b .. 16b+15       [15:0]          b < ceil(N_BIDIR/16)
0x20               stall threshold                   [19:0]          >= 64
0x30               STATUS (read only)                see below       READ only
0x31               commit count (read only)          [19:0]          READ only
0x32               stall counter (read only)         [19:0]          READ only
0x40               COMMIT                            0               -
0x41               DISCARD: shadow <- active         0               -
0x80 + field       READ of the active value          0               any field above (0x00 .. 0x32)
0xC0 + field       READ of the shadow value          0               a writable field (0x00 .. 0x20)
=================  ================================  ==============  ==================

A write to 0x30 .. 0x32 is a bad index. A shadow READ of a read-only field
(0xF0 .. 0xF2) is a bad index. STATUS and the two counts are sampled by the
edge that applies the READ (edge h + 1, see `Pipeline and ready`_): the record
carries their values in the cycle before that edge, as a COMMIT samples
``cfg_lock``.

========  ===================================================================
STATUS    meaning
========  ===================================================================
[1:0]     guard state: 0 INIT, 1 IDLE, 2 ARMED, 3 TRIPPED
[2]       ``cfg_lock`` (a COMMIT now would be refused as locked)
[3]       the shadow is poisoned (the next COMMIT is refused as poisoned)
[4]       the pins are test-owned (synchronized EXTEST level and not TLR)
[19:5]    0
========  ===================================================================

The commit count is the count of the last COMMIT record (0 after rst_sys).
The stall counter is the guard's raw 20-bit counter: loaded with
``STALL_RELOAD_VALUE`` by the edge that ends an activity pulse and by every
edge that samples rst_sys, one more on each other edge, saturating at
2^20 - 1 (see `Latency budget`_); it
runs in every guard state, so software can watch how close an EXTEST session
runs to the threshold.

An integrator writes the shadow, reads every written field back with a
shadow READ, compares, and only then commits; a READ of the active set after
the COMMIT record confirms it.

Bits of a bank word that name pins at or beyond N_BIDIR are outside the
field: they must be 0. All other indices are unknown.

Checks, in this order; the first that fails gives the word's error code:

====  ==============  =================================================================
code  name            cause
====  ==============  =================================================================
1     bad index       unknown index, bank beyond N_BIDIR, READ of an unknown field,
                      write of a read-only field, shadow READ of a read-only field
2     bad value       nonzero bits outside the field (COMMIT, DISCARD, READ: any bit)
3     threshold low   threshold value below 64
5     poisoned        COMMIT after a rejected word
4     locked          COMMIT while ``cfg_lock`` (EXTEST owns the pins or guard not IDLE)
====  ==============  =================================================================

* Writes go to the shadow set and produce no record.
* A word rejected with codes 1 to 3 leaves the shadow as it was and poisons
  it. A COMMIT while poisoned is refused with code 5 (checked before
  locked, as the table lists them): the shadow reloads from the active set and the poison clears.
  DISCARD also reloads the shadow and clears the poison.
* A COMMIT that is not poisoned and not locked copies the whole shadow into
  the active set in one clk_sys cycle and sends COMMIT with the new commit
  count (20 bits, wraps). A locked COMMIT sends CFG_ERROR 4 and keeps the
  shadow for a retry; it does not poison.
* READ sends READBACK with tag = ``index[6:0]`` (the field, with bit 6 set for a
  shadow READ) and value = the active or shadow value (bank bits beyond
  N_BIDIR read 0), or the read-only field's value. An accepted READ neither
  changes nor poisons anything.
* The active set changes in no other cycle, and never in part.
* rst_sys loads the active and shadow sets from STALL_CYCLES, RESET_SAFE_O
  and RESET_SAFE_OE and clears the poison and the commit count.

Pipeline and ready
------------------

A word is taken into an input register on its handshake (edge *h*); at edge
h + 1 it is applied: the shadow or active set changes and its record, if any,
enters the record register. ``cfg_lock`` is sampled in the cycle before
h + 1, so a COMMIT is effective at h + 1, one cycle after its handshake (the
target is 4).

``s_cfg_ready = accept_enable and not record_valid and not (input_valid and
the input word makes a record)``, from flops only. ``accept_enable`` is a flop
cleared by rst_sys and set on every edge without it: ready is low from the
first edge that samples rst_sys until one cycle after its release, and no
reset net reaches the port combinationally. As on any stream with a
synchronous reset, a handshake on an edge that samples rst_sys is void: the
word is discarded. A word is therefore taken only when its
record, if any, has a free register one edge later; writes flow at one word a
cycle, and a word that makes a record holds ready low until evt_arb takes
its record. No config record is ever dropped.

A COMMIT arriving in the cycle that an EXTEST update crosses into clk_sys is
decided by ``cfg_lock`` in its one deciding cycle: it lands whole before the
guard arms, or it is refused whole. The guard never uses a part-updated set.

Events (m_evt)
==============

Record: ``m_evt_data[31:28]`` type, ``[27]`` lost, ``[26:20]`` tag,
``[19:0]`` value.

====  ==========  =========  ============  =================================================
type  name        source     tag           value
====  ==========  =========  ============  =================================================
1     UPDATE_IR   TCK, FIFO  0             new IR latch contents (IR_LEN bits)
2     TAP_RESET   TCK, FIFO  0             cause: 1 = TMS sequence, 2 = trst_n
3     TRIP        guard      0             cause: 1 = stall, 2 = system reset
4     RELEASE     guard      0             0
5     COMMIT      cfg        0             commit count after this commit
6     CFG_ERROR   cfg        index[6:0]    error code
7     READBACK    cfg        index[6:0]    active or shadow value, STATUS, a count
====  ==========  =========  ============  =================================================

* UPDATE_IR is written into the FIFO on the tck rising edge that leaves
  Update-IR.
* TAP_RESET is written at a tck rising edge that finds the TAP in
  Test-Logic-Reset (``tap_tlr = 1``) when it was not, by either of two views
  of the previous rising edge held in flops that neither trst_n nor the
  write-side reset touches: ``tap_tlr`` as that edge sampled it (an entry by
  TMS is recorded one edge after the edge that makes it), and the state that
  edge left the TAP in, which is its next-state decode ``tlr_next`` from
  tap_ctrl, or Test-Logic-Reset if trst_n was low at that edge. An entry by
  trst_n is recorded at the next rising edge, even in the cycle right after
  the TAP left Test-Logic-Reset; trst_n's level at an edge, sampled like tms
  (with tck running trst_n changes with tms timing), tells whether the TAP
  stays in reset.
* One entry gives one record, however long trst_n is held low across tck
  edges. trst_n asserted while the TAP is in Test-Logic-Reset is no entry and
  gives none.
* The cause is trst_n if trst_n has been low since the previous tck rising
  edge (a flag set asynchronously by trst_n and cleared by each rising edge
  while trst_n is high), else TMS. An entry by trst_n with TCK stopped is
  recorded at the next tck rising edge: the TLR *record* waits for TCK; the
  guard's release does not.
* While the FIFO's write side is in reset (see `Resets`_), the FIFO reads as
  full: a record is refused and the next record written carries lost = 1,
  exactly as after a full FIFO. The write side leaves reset on the second
  tck rising edge after the registered rst_sys falls (after an rst_sys with
  TCK stopped, the first two tck rising edges once TCK resumes; a record at
  either of these two edges is refused). rst_sys clears the words the FIFO
  holds and the lost flag of words a full FIFO refused before it; the flag
  of words refused during the reset is cleared only by the next record
  written, or by a tck edge that finds trst_n
  asserted since the previous edge while the write side is in reset (this
  reset or a later one, if no record was written in between): trst_n and
  rst_sys together reset the whole event path. That is the
  power-up reset (both asserted, see `Integration requirements`_), so the
  power-up TAP reset makes no record and sets no lost flag.
* **Lost rule.** lost = 1 on a record means that one or more records of the
  same source were dropped since that source's previous record. The sources
  are: TCK records (a full FIFO or its write side in reset refuses; evt_src
  marks its next written record), guard records (a full slot drops; see
  above). Config records are never dropped and carry lost = 0. Nothing is
  dropped without a later record of the same source saying so. Records that
  an rst_sys removes (words in the FIFO, waiting slots, the output register)
  are not drops: rst_sys resets the event path and the software that asserts
  it knows; a TCK event while rst_sys holds the write side in reset is a
  drop. The one reset that clears the report of such drops is trst_n seen
  at a tck edge during a write-side reset, that one or a later one before
  the next record is written (both resets together, as at power-up: the
  flop that holds the report has no other defined starting value, and a
  power-up trst_n cannot be told from a later one).
* evt_arb: fixed priority guard > FIFO > config into a registered
  ``m_evt_valid``/``m_evt_data`` that holds while ``m_evt_ready`` is low; one
  record a cycle when the sink is always ready.

Event FIFO
----------

The TCK side writes only its own fields, a 22-bit word: ``[21]`` kind (0
UPDATE_IR, 1 TAP_RESET), ``[20]`` lost, ``[19:0]`` value. The record's type
and tag are built on the clk_sys side from the word read out, so a word
corrupted at its write (see `Integration requirements`_) can only ever read
as an UPDATE_IR or a TAP_RESET record, never as a TRIP, COMMIT or any other
type that software would act on.

The FIFO itself is the common ``vox_async_fifo`` (WIDTH 22, ADDR_WIDTH 2),
shared with the companion blocks. 4 entries of 22 bits in ``vox_regfile``; a 3-bit Gray write pointer
(its binary form decoded from it, so that one increment changes one flop) and
3-bit binary and Gray read pointers; each Gray bit crosses through its own ``vox_sync_bit``. Full (TCK
side): write Gray = read Gray synchronized with the two top bits inverted,
or the write side in reset (``wr_full`` reads 1 then, so evt_src refuses the
word and marks lost). Empty (clk_sys side): read Gray = write Gray synchronized. Storage is read
combinationally on the clk_sys side only at an address whose write the
synchronized pointer already covers, so the entry is stable when read.

Clock-domain crossings
======================

=====================  =================  ==========================================
signal                 from -> to         how
=====================  =================  ==========================================
tck_activity           TCK -> clk_sys     sync_bit, change detect in the guard
instr_extest           TCK -> clk_sys     sync_bit level; dwell >= 4 clk_sys cycles
tap_tlr                TCK -> clk_sys     sync_bit level; dwell >= 4 clk_sys cycles
FIFO write pointer     TCK -> clk_sys     Gray, sync_bit per bit
FIFO read pointer      clk_sys -> TCK     Gray, sync_bit per bit
FIFO storage           TCK -> clk_sys     22-bit TCK word, read only after the pointer
                                          crossed; the record is built after it
guard_tripped          clk_sys -> TCK     sync_bit on tck, captured in Capture-IR
override, safe set     clk_sys -> pins    combinational to pad_o/pad_oe/tdo_oe only;
                                          never sampled by a TCK flop
rst_sys                clk_sys -> TCK     registered, then reset_sync on tck
core_o, core_oe,       core -> TCK        sampled asynchronously by the BSR input
pad_i                                     and output cells in Capture-DR, as in any
                                          boundary scan: a pin changing at the
                                          capture edge may read either value
=====================  =================  ==========================================

No other signal crosses. The bound checkers assert that each Gray pointer
changes at most one bit a clock.

Resets
======

=====================  ==========================  =====================================
reset                  domain, kind                resets
=====================  ==========================  =====================================
trst_n low             TCK, asynchronous           TAP state (to TLR), tap_tlr (1),
                                                   tck_activity (0), IR latch (IDCODE),
                                                   BSR update latches (0), tdo/tdo_oe (0),
                                                   IR, BYPASS, IDCODE and BSR shift
                                                   stages (0), evt_src trst flag (set);
                                                   not evt_src's TLR history flops
Test-Logic-Reset       TCK, synchronous            IR latch (IDCODE, falling edge), BSR
                                                   update latches (0, falling edge), pins
                                                   to core (at once through tap_tlr)
rst_sys high           clk_sys, synchronous        guard (INIT), counter, record slots,
                                                   cfg sets (parameters), evt_arb output,
                                                   FIFO read side
rst_sys (registered)   TCK, async assert, release  FIFO write side (reads as full) and
                       on tck via reset_sync       evt_src's full-FIFO lost flag; not its
                                                   in-reset lost flag (see `Events (m_evt)`_)
=====================  ==========================  =====================================

trst_n never resets the event FIFO; rst_sys never resets the TAP, the IR or
the BSR: resetting one side of a Gray FIFO alone would break its pointer
relation. Synchronizer flops are not reset.

Integration requirements
========================

* Assert trst_n and rst_sys at power-up (IEEE 1149.1 requires a power-up
  TAP reset). Hold rst_sys for at least 4 clk_sys cycles (a bound assertion
  checks it) so that the level synchronizers settle before the guard decides.
  Hold trst_n low for at least 4 clk_sys cycles.
* f_tck <= f_clk_sys / 4 (400 MHz / 50 MHz gives 8). Outside this ratio the
  activity toggle can alias; see `Latency budget`_ for why that only trips.
* clk_sys must run whenever the pins may be test-owned: the guard is the
  only protection and it counts clk_sys cycles. A stopped clk_sys is not
  detected here.
* trst_n resets the TAP asynchronously and may change at any time while tck
  is stopped. While tck runs, assert and release it with the timing of tms
  (driven from the tck falling edge, as the SDC constrains it), and release it
  with tms = 1. The event FIFO's write side is not reset by trst_n, so a
  trst_n edge inside the setup or hold window of a tck rising edge can
  corrupt the content of the one TCK word written at that edge (its kind,
  lost bit or value); since only the TCK-side fields cross, the record read
  out is still an UPDATE_IR or a TAP_RESET record, never another type. The
  write pointer is held in Gray code only and ends at its old or new value,
  and the pins are not affected. With tms = 1 at release, a release near an edge
  leaves the TAP in Test-Logic-Reset whichever way the edge resolves.
* The pad mux is combinational. When a select changes (EXTEST update,
  Test-Logic-Reset entry, trip) between two data inputs that are equal, a pin
  may still glitch for a gate delay; where a pin cannot tolerate that, map
  the mux to a hazard-free cell and keep it through synthesis.
* Debug adapters that pause TCK for longer than the active threshold during
  an EXTEST session will trip the guard; this is the intended behaviour. The
  default threshold is 2 ms at 400 MHz.

Test plan and coverage
======================

``make coverage`` builds the unit and top-level tests a second time, with
Verilator's coverage counters (``--coverage-line --coverage-user``) and the
cover modules of ``rtl/checkers/vox_scan_cover.sv`` bound into the units, in
a build folder of its own (``make test`` keeps its flags). It runs them,
merges the coverage file of every passing run with ``verilator_coverage`` and
reads the counts of each RTL file of ``rtl/vox_scan.f``
(``tests/coverage_report.py``); checkers and testbenches are not measured.
Targets: 90 % of lines and 90 % of branches, per RTL file and overall, and
every cover point below hit at least once. A figure below target, a cover
point at 0 or missing, a failed run, a point of a kind the script does not
know, an RTL file without points and an exclusion that matches nothing or
whose point is hit each fail the target.

Runs: every unit test on all of its seeds; at the default parameters, on
seed 1, ``top-stall``, ``top-sample``, ``top-tap``, ``top-corner``,
``top-config``, ``top-events``, ``top-bsdl``, ``top-fasttck``,
``top-cov-guard-lost`` and ``top-soak`` (500,000 cycles instead of
2,000,000). Not run for coverage, and printed as skipped by the target: the
OpenOCD and sigrok checks (their own JTAG server harness) and the top-level
tests at the second parameter set. A top-level test that is neither run nor
listed as skipped fails the target.

How points are counted. Verilator 5.052 writes every point with a type and a
comment; the arms of a decision are filed under both types, so the script
sorts the points by the pair:

==============================  ==============================================  ===========
type, comment                   point                                           counted as
==============================  ==============================================  ===========
line, block                     a statement block that is no decision arm       line
branch, if / else               the two arms of an ``if`` without ``else if``   branch
line, if / elsif / else         each arm of an ``if`` ... ``else if`` chain     branch
line, case                      each case item, ``default`` included            branch
branch, cond_then / cond_else   the two arms of ``?:``                          branch
user                            a cover property                                cover point
==============================  ==============================================  ===========

A branch is therefore one arm of an ``if``, an ``else if`` chain, a ``case``
or a ``?:``, each arm one point, whichever type Verilator gives it. The line
figure counts source lines: every point names the lines its statements stand
on, and a line is covered when a point standing on it is hit. A point counts
once per module, over all instances, parameter sets and runs. A generate
branch that no tested parameter set elaborates has no points, and a
continuous assignment without ``?:`` has none either: neither is measured.

Exclusions are kept in ``tests/coverage_exclusions_vox_scan.txt``, one a line (file,
point kind, the source line, the reason); an excluded point leaves both
figures. Each exclusion names a point that the design cannot reach, or an RTL
file that has no point at all (the top level: instances and wiring only).

Cover points (``c_*`` in ``rtl/checkers/vox_scan_cover.sv``), each counted in
every unit and top-level run that contains its unit:

================  ==========================================================================
unit              cover points
================  ==========================================================================
tap_ctrl          each of the 16 states; each of the 32 arcs of the next-state table, seen
                  as the state after the edge, with no trst_n pulse between the two edges
stall_guard       INIT -> IDLE, INIT -> TRIPPED (reset release with the pins owned),
                  IDLE -> IDLE, IDLE -> ARMED, ARMED -> ARMED, ARMED -> IDLE,
                  ARMED -> TRIPPED, TRIPPED -> TRIPPED, TRIPPED -> IDLE; ARMED -> IDLE in
                  the cycle that ``expired`` is set (ownership lost first); rst_sys in IDLE,
                  in ARMED, in TRIPPED, and in TRIPPED with the pins no longer owned
cfg_ctrl          a CFG_ERROR record with each code 1 to 5, taken by evt_arb
evt_src           a record dropped because the FIFO is full
evt_fifo          FIFO full (TCK side); FIFO empty again after a read (clk_sys side)
evt_arb           a guard, a FIFO and a config record each granted right after it waited
                  while ``m_evt_valid`` was held with ``m_evt_ready`` low; guard granted
                  over a waiting FIFO record; FIFO granted over a waiting config record
vox_scan (top)    at m_evt: UPDATE_IR, TAP_RESET, TRIP and RELEASE with lost = 0 and with
                  lost = 1; COMMIT, CFG_ERROR and READBACK with lost = 0; TAP_RESET by TMS
                  and by trst_n; TRIP by stall and by system reset
================  ==========================================================================

Config records are never dropped, so they carry lost = 0 only and have no
lost = 1 point. INIT -> TRIPPED cannot come in a cycle with ``expired`` set:
INIT is the state under rst_sys and one cycle after it, and rst_sys clears
``expired``.

``make coverage-vox_scan`` measures the lines, the branches (target 90 %
each) and these cover points; the README's release table of vox_scan gives
the current figures, and ``tests/coverage_exclusions_vox_scan.txt`` lists
each excluded point with its reason.

RELEASE with lost = 1 needs a TRIP dropped while the first TRIP and RELEASE
still wait and then a free RELEASE slot; ``top-cov-guard-lost`` builds that
order four times a seed and checks the guard records TRIP, RELEASE, RELEASE
with lost = 1 from the slot rule of `Trip and release records`_.

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_scan_``. Shared constants are in
``rtl/vox_scan_defs.vh``, which includes the formats common to every vox block
(``rtl/vox_defs.vh``). The wrappers, the asynchronous FIFO, the record
arbiter and the config front end are common to every vox block and carry the
prefix ``vox_`` (``doc/vox_common.rst``). The top level ``rtl/vox_scan.v``
fixes every connection.

==============  ========  =====================================================================
unit            domain    ports (beyond clocks and resets)
==============  ========  =====================================================================
tap_ctrl        TCK       in tms; out state[3:0], tlr, tlr_next, capture_dr, shift_dr, update_dr,
                          capture_ir, shift_ir, update_ir (decodes of the state flop),
                          tck_activity
ir              TCK       in tdi, tlr, capture_ir, shift_ir, update_ir, guard_tripped
                          (clk_sys level); out ir_so, ir_value[IR_LEN], instr_bypass,
                          instr_idcode, instr_sample, instr_extest (one-hot flops)
dr_regs         TCK       in tdi, capture_dr, shift_dr, instr_bypass, instr_idcode;
                          out bypass_so, idcode_so
bsr             TCK       in tdi, tlr, capture_dr, shift_dr, update_dr, instr_sample,
                          instr_extest, core_o, core_oe, pad_i; out bsr_so, upd_o, upd_oe
tdo             TCK       in shift_ir, shift_dr, instr_idcode/sample/extest, ir_so,
                          bypass_so, idcode_so, bsr_so, guard_override; out tdo, tdo_oe
pad_mux         comb.     in instr_extest, tap_tlr, guard_override, core_o, core_oe, upd_o,
                          upd_oe, safe_o, safe_oe, pad_i; out pad_o, pad_oe, core_i
stall_guard     clk_sys   in tck_activity, instr_extest, tap_tlr, stall_threshold[20];
                          out guard_override, guard_tripped, cfg_lock, guard_state[2],
                          guard_owned, stall_count[20] (for STATUS; guard_state and
                          stall_count are flops, guard_owned the AND of two synchronizer
                          outputs); m_rec valid/ready/data
cfg_ctrl        clk_sys   s_cfg valid/ready/data; in cfg_lock, guard_state[2], guard_owned,
                          stall_count[20]; out safe_o, safe_oe, stall_threshold[20];
                          m_rec valid/ready/data (the field table, sets and commit rule
                          around one ``vox_cfg_front``, COMMIT_ACK 0, no word held)
evt_src         TCK       in trst_n, wr_rst, tap_state, tap_tlr, tap_tlr_next, ir_value, wr_full;
                          out m_wr_valid, m_wr_data[22] (TCK word; write strobe on tck)
evt_fifo        both      in rst_sys; out wr_rst (TCK); s_wr_valid/s_wr_data[22] (TCK, no
                          ready: TCK cannot wait), wr_full; m_rd valid/ready/data[32]
                          (clk_sys; the record built from the word)
evt_arb         clk_sys   ``vox_evt_arb``, N_IN 3: s_valid/s_ready/s_data input 0 guard,
                          1 event FIFO, 2 config; m_evt valid/ready/data
vox_async_fifo  both      WIDTH, ADDR_WIDTH; in rd_rst (read clock); out wr_rst (write clock);
                          s_wr_valid/s_wr_data, wr_full; m_rd valid/ready/data
vox_sync_bit    any       clk, d; q (STAGES flops, not reset)
vox_reset_sync  any       clk, rst_in; rst_out (asserted at once, released after STAGES edges)
vox_regfile     write     wclk, we, waddr, wdata; raddr, rdata (combinational read)
==============  ========  =====================================================================

Inside a domain, every valid/ready pair follows the usual rules: valid held
until ready, data stable while valid and not ready.

Checkers
========

Each unit but the three wrappers (vox_sync_bit, vox_reset_sync, vox_regfile: a flop
chain and an array, tested directly) has a bound SystemVerilog checker in
``rtl/checkers/``, and the top level has one more; they are compiled into
every simulation with ``--assert`` and never synthesized:

* valid/ready rules on s_cfg, m_evt and the internal record streams;
* Gray pointers change at most one bit a clock; the FIFO full while its
  write side is in reset; no FIFO write when full, no read when empty; a
  record from the FIFO is UPDATE_IR or TAP_RESET only; the lost bit of each
  TCK word against a reference of both lost flags;
* evt_arb: at most one ready, only to the lowest-numbered valid input,
  records conserved through the output register; the config front end:
  strobes one at a time and only when a word applies, the record register
  never overwritten, poison and commit count by their rules;
* the active config set changes only in a commit cycle, whole;
* override only in TRIPPED (or following the owned level in INIT);
* pad == core when not test-owned and no override;
* tdo_oe only in Shift-IR or Shift-DR;
* one-hot instruction decode; rst_sys held >= 4 cycles.

Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``formal/``: one
``<unit>.sby`` per unit, its properties in ``formal/<unit>_props.sv`` bound to
the unit, and one make target per task (``formal-<unit>-<task>``). A task
passes only with status PASS: a failed, undecided, erroring or timed-out
proof fails the target, and so does a task listed in a ``.sby`` but not in
``mk/formal.mk``, or a harness with fewer or more properties than its
``.sby`` counts. ``abc pdr`` decides a property for every reachable state, with
no depth; ``smtbmc`` k-induction proves the base case and the induction step
at the depth given. Each property is also a concurrent assertion in the
unit's bound checker, so every simulation checks it too.

.. list-table::
   :header-rows: 1
   :widths: 46 14 12 10 18

   * - property
     - unit
     - engine
     - depth / induction
     - make target
   * - Next state as in the TAP controller table, from any state; an edge
       with trst_n low ends in Test-Logic-Reset; five TMS = 1 edges reach it;
       trst_n forces it at once; ``tlr`` = (state is Test-Logic-Reset);
       ``tlr_next``, the decodes and the activity toggle
     - tap_ctrl
     - abc pdr
     - unbounded
     - ``formal-tap_ctrl-prove``
   * - Instruction flags one-hot and the decode of the IR latch, every other
       opcode (all ones included) BYPASS; IDCODE under trst_n and after a
       falling edge in Test-Logic-Reset; Update-IR loads the shift stage
     - ir, IR_LEN 5, 3 and 8
     - abc pdr, multiclock
     - unbounded
     - ``formal-ir-len5``, ``-len3``, ``-len8``
   * - Pad multiplexer table (override, test-owned, core) for every pin and
       input value; core_i = pad_i
     - pad_mux, 16 + 4 and 1 + 0 pins
     - abc pdr
     - combinational
     - ``formal-pad_mux-n16``, ``-n1``
   * - Override = TRIPPED, or under rst_sys the owned level; guard_tripped =
       TRIPPED; TRIPPED left, and the override dropped, only on the
       synchronized Test-Logic-Reset level (or through rst_sys)
     - stall_guard
     - abc pdr (T 8 .. 12); smtbmc (yices) k-induction (T 64, 800000,
       any in 64 .. 2^20 - 1)
     - unbounded; k = 6
     - every ``formal-stall_guard-*`` proof task
   * - Trip bound: owned and no change of the sampled tck_activity for
       T + 4 cycles gives the override; also at T + 2, the budget above;
       T constant: 8 .. 12; 64; 800000; any in 64 .. 2^20 - 1
     - stall_guard
     - abc pdr (8 .. 12); smtbmc (yices) k-induction
     - unbounded; k = 6
     - ``formal-stall_guard-trip``, ``-trip_t64``, ``-trip_t800k``,
       ``-trip_legal``
   * - No trip: changes at most T - 4 cycles apart from power-up; at most
       T - 2 apart (the margin a late capture uses); locally, no stall trip
       after T + 4 edges of restarts at most T - 2 apart; T as in the row
       above
     - stall_guard
     - abc pdr (8 .. 12); smtbmc (yices) k-induction
     - unbounded; k = 6
     - ``formal-stall_guard-no_trip``, ``-no_trip_margin``, ``-trip_local``
       and the same with ``_t64``, ``_t800k``, ``_legal``
   * - Invariants the k-induction proves with the bounds, so that its depth
       does not grow with T: from 3 edges after power-up the synchronizer
       and pulse flops hold the samples 1 to 3 edges back; the stall
       counter is at least the edges since the last restart (change or
       rst_sys, saturating) and equal to them after the first restart;
       ``expired`` is set once that age reaches T + 1, and after the first
       restart only then; pins owned at the inputs for 2 edges give the
       owned level, for 3 a state other than IDLE; owned and no restart for T + 2
       edges gives TRIPPED, and so does owned across the last rst_sys; INIT
       only on the edge after rst_sys
     - stall_guard
     - smtbmc (yices) k-induction
     - k = 6
     - the ``_t64``, ``_t800k`` and ``_legal`` tasks
   * - The active set (safe_o, safe_oe, stall_threshold) changes only on the
       edge that applies a COMMIT (0x40, value 0) with cfg_lock low and the
       shadow clean in the cycle before that edge, and then equals the whole
       shadow; such a COMMIT always lands
     - cfg_ctrl (with vox_cfg_front), 16 and 20 pins
     - abc pdr
     - unbounded
     - ``formal-cfg_ctrl-n16``, ``-n20``
   * - Each Gray pointer moves at most one bit an edge; no write into a full
       FIFO and no read of an empty one (port counts and pointers); the record
       is built from the word read
     - evt_fifo (22 bits, 4 deep)
     - abc pdr, multiclock
     - unbounded
     - ``formal-evt_fifo-evt``
   * - Every accepted word is read exactly once and in order (one tracked
       word, picked freely), and the properties of the row above
     - vox_async_fifo, 1 bit, 4 deep
     - abc pdr, multiclock
     - unbounded
     - ``formal-evt_fifo-order``
   * - m_evt_valid and m_evt_data held until m_evt_ready; a granted record is
       on the output one edge later; no record made up; at most one ready;
       the readies are the fixed priority guard > FIFO > config (input 0 >
       1 > 2) into a free output register
     - vox_evt_arb, N_IN 3
     - abc pdr
     - unbounded
     - ``formal-evt_arb-prove``
   * - Reachability of each assumption set: a trip exactly at T + 2, ARMED
       at the widest allowed gap (T = 12 and T = 64), a COMMIT that changes the whole set and a
       locked one, a full FIFO and a tracked word from a reused entry, a
       take on the edge a stall ends
     - stall_guard, cfg_ctrl, FIFO, evt_arb
     - smtbmc cover
     - 40 and 72, 12, 40, 8 steps
     - the ``*_cover`` and ``*_cover_t64`` tasks

Models and their limits:

* tap_ctrl, stall_guard, cfg_ctrl and evt_arb take one model step per edge of
  their clock, all other inputs free (trst_n between tck edges). ir and the
  FIFO are multiclock models: tck, clk_sys and trst_n are free inputs, so
  every order, ratio and coincidence of edges is included and no clocking
  assumption is made. A synchronizer that resolves late behaves as if its
  input had changed one edge later, which the free inputs include;
  metastability itself is not modelled.
* Assumptions, all from the integration requirements: rst_sys at power-up
  (cfg_ctrl), held at least 4 cycles (the no-trip tasks, the FIFO) and at
  least 4 clk_sys cycles at every assertion (the FIFO). The stall threshold
  is a constant (the active threshold changes only in a COMMIT, which the
  lock keeps out of an EXTEST session): 8 to 12 for abc pdr, 64, 800000 and
  a free constant in 64 .. 2^20 - 1 for k-induction. The covers run at 12
  and 64 only: at 800000 a cover would need that many BMC steps. The
  stall_guard harness counts edges in 21 bits (8 at 8 to 12), one more than
  the stall counter, so that no bound reaches its saturation.
* The trip and no-trip bounds are counted from a change of tck_activity as
  clk_sys samples it; the tck edge comes up to one cycle before that sample
  (see `Latency budget`_). For the no-trip bound, rst_sys counts as a
  restart of the stall counter two edges before its release.
* The word order is proved at 1 bit of data: the FIFO never looks at its
  data, so each data bit is its own copy of the 1-bit FIFO. The common FIFO
  at other depths (8 entries) is simulated only (``unit-async_fifo_a3``).
* Only safety properties are proved: that a word written is eventually
  readable out of the FIFO is not.
