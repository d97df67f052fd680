=====================================================
vox_jtag_master: common JTAG master engine
=====================================================

vox_jtag_master drives the TAP of an IEEE 1149.1 target (vox_scan, or any
TAP) from clk_sys. It is a shared unit, not a block: vox_lbist and
vox_spi2jtag each instance it and keep its settings in their own config
registers. It takes commands on a stream of 32-bit words, sends TCK, TMS,
TDI and trst_n as clk_sys flop outputs, samples TDO through a synchronizer,
returns the captured TDO bits as 32-bit words, tracks the target's TAP state
from the TMS it sends, and reports bad command words as records in the
common format.

TCK is clk_sys divided by a counter: half-period HALF clk_sys cycles, 4 to
65,535, set at run time. It is never a gated or multiplexed clk_sys. TCK
stops, low, when the next bit's data word has not arrived or there is no room
for the next TDO bit, and resumes where it stopped; commands follow each
other with no unused TCK period.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                         clk_sys domain only (rst_sys)

  s_cmd --> [ input register ] --+--> decode, checks --> [ error record ] --> m_err
            (one word)           |        |
                                 |        v
                                 |   command sequencer ----------- bit: tms, tdi,
                                 |   (IDLE/PLAN/RUN/WAIT)    ^      trst_n, capture,
                                 |   count, TMS pattern      |      last, ready
                                 |   plan state <-tap_next   |        |
                                 |   move (path table)       |        v
                                 +--> [ data register ] -----+   tck timer --period_start--+
                                      (SHIFT's TDI word)          (phase counter,          |
                                                                  STOP/LOW/HIGH)           |
      cfg_half, cfg_sample_dly --> settings (taken while idle)       |                      |
                                                                     v                      |
                                         [ tck tms tdi trst_n flops ] --> tck, tms, tdi, trst_n
                                         tracker <-tap_next --> status_tap_state
                                                                     | rise, high end
                                                                     v
  tdo --> vox_sync_bit (2) --> sampler (delay counter) --> [ packing register ] --> [ m_tdo ] --> m_tdo
                                                            \-- tdo_room -------------> sequencer

Units, each in its own file:

=========================  ===============================================================
unit                       what it holds
=========================  ===============================================================
vox_jtag_master_cmd        input register, word decode and checks, error record register,
                           command sequencer, data register, plan state, MOVE planning
vox_jtag_master_move       the MOVE path table (combinational)
vox_jtag_master_tap_next   the 1149.1 next-state function (combinational; two instances)
vox_jtag_master_tck        HALF setting, phase counter, the pin flops, the TAP-state tracker
vox_jtag_master_tdo        sample-delay setting, TDO synchronizer, sampler, packing
                           register, m_tdo output register
=========================  ===============================================================

``tck``, ``tms``, ``tdi``, ``trst_n``, ``m_tdo_valid``, ``m_tdo_data``,
``m_err_valid``, ``m_err_data``, ``status_tap_state`` and ``status_error``
are flop outputs. ``s_cmd_ready``, ``status_idle`` and ``status_stalled`` are
gates of flops only: no path runs from any input to any output. The only
crossing is ``tdo``, through ``vox_sync_bit``.

Ports
=====

Reset values are those loaded by an edge that samples rst_sys high.

=================  ====  =====  ==========================================================
port               dir   width  reset value / notes
=================  ====  =====  ==========================================================
clk_sys            in    1      system clock
rst_sys            in    1      synchronous, active high; hold >= 4 cycles (see `Reset`_)
cfg_half           in    16     TCK half-period in clk_sys cycles; below 4 counts as 4
cfg_sample_dly     in    16     TDO sample delay in clk_sys cycles; 0 counts as 1
s_cmd_valid        in    1      command or data word valid
s_cmd_ready        out   1      0 from the first edge that samples rst_sys high to the first that samples it low
s_cmd_data         in    32     command or data word
m_tdo_valid        out   1      0; a TDO word waits
m_tdo_ready        in    1      TDO sink ready
m_tdo_data         out   32     0; held while valid and not ready
m_err_valid        out   1      0; an error record waits
m_err_ready        in    1      record sink ready
m_err_data         out   32     0; held while valid and not ready
err_clear          in    1      strobe: clears ``status_error``
status_tap_state   out   4      Test-Logic-Reset (4'hF); the tracked TAP state
status_idle        out   1      1 (nothing loaded); see `Status`_
status_stalled     out   1      0; a command waits with TCK stopped
status_error       out   1      0; sticky: a bad word was seen since the last clear
tck                out   1      0
tms                out   1      1
tdi                out   1      1
trst_n             out   1      0 while rst_sys is sampled high, 1 from the first edge after
tdo                in    1      from the target; asynchronous to clk_sys
=================  ====  =====  ==========================================================

Parameters
==========

=============  =======  ===========================  ==================================
parameter      default  legal range                  elaboration check
=============  =======  ===========================  ==================================
ERR_EVT_TYPE   4'h1     1 .. 4, 8 .. 15              yes (0 is no record type; 5 .. 7
                                                     are the common COMMIT, CFG_ERROR,
                                                     READBACK)
=============  =======  ===========================  ==================================

The instancing block numbers its own record types; ``ERR_EVT_TYPE`` is the
type it gives the engine's error records. An illegal value instances a module
named after the broken rule, which stops elaboration in every tool. Widths
and the synchronizer depth (2) are fixed; the names are in
``rtl/vox_jtag_master_defs.vh``.

Timing convention
=================

Edges are clk_sys rising edges, numbered. A value *at edge n* is the value an
input holds when edge n samples it (driven after edge n - 1). A flop loaded
*at edge n* shows its new value after edge n. "Before edge n" means in the
cycle that edge n ends, from flops loaded at edge n - 1 or earlier. H is the
effective half-period and D the effective sample delay (`Settings`_).

Settings
========

============  ===============================  =====================================
setting       effective value                  range of the input
============  ===============================  =====================================
H (HALF)      ``cfg_half``, or 4 if below 4    16 bits: 4 .. 65,535 act as given
D (delay)     ``cfg_sample_dly``, or 1 if 0;   16 bits; the sample is never later
              the sample is taken at           than the end of the high phase
              ``min(D, H)`` after the rise
============  ===============================  =====================================

The engine takes both into its own registers (``half_reg``,
``sample_dly_reg``) at every edge that samples rst_sys high and at every edge
before which it is idle (``status_idle``); while it is busy they hold. The
settings of a command stream are therefore those on the inputs at the edge of
the handshake that ends idle. Changing them while the engine is busy has no
effect until it is idle again. 4 gives 50 MHz at 400 MHz, the TAP's limit.

Command words
=============

A word on s_cmd is a *command word* unless it is one of the data words that
a SHIFT expects (`SHIFT`_). A command word is ``[31:28]`` opcode and the
fields below; every bit marked *reserved* must be 0. TDI is the level the
command drives on tdi in every period it sends (SHIFT takes TDI from its data
words instead).

===========  =======  ========================================================
opcode       name     periods it sends
===========  =======  ========================================================
4'h1         TMS      1 to 16, TMS from a pattern
4'h2         MOVE     0 to 7, the shortest path to a stable state
4'h3         SHIFT    1 to 65,535, TDI from data words, optional TDO capture
4'h4         RUNTEST  1 to 65,535 with TMS = 0
4'h5         TRST     1 to 65,535 with trst_n = 0 and TMS = 1
4'h6         WAIT     none: 1 to 65,535 clk_sys cycles with TCK stopped
0, 7 .. 15   -        unknown opcode: error 1
===========  =======  ========================================================

TMS
---

===========  ======================================================================
bits         field
===========  ======================================================================
[31:28]      4'h1
[27:25]      reserved
[24]         TDI level
[23:21]      reserved
[20:16]      COUNT, the number of periods, 1 .. 16; 0 is error 2; 17 .. 31 error 3
[15:0]       PATTERN: period i (0 first) sends TMS = PATTERN[i]; bits at and above
             COUNT are ignored
===========  ======================================================================

No data words follow.

MOVE
----

===========  ======================================================================
bits         field
===========  ======================================================================
[31:28]      4'h2
[27:25]      reserved
[24]         TDI level
[23:4]       reserved
[3:0]        TARGET, a 1149.1 state code: 4'hF Test-Logic-Reset, 4'hC Run-Test/Idle,
             4'h2 Shift-DR, 4'hA Shift-IR, 4'h3 Pause-DR, 4'hB Pause-IR; any other
             code is error 3
===========  ======================================================================

No data words follow. The path is taken from the state that the TAP reaches
after every period sent before the MOVE (`TAP state tracking`_):

* to Test-Logic-Reset: always five periods with TMS = 1, from every state,
  including Test-Logic-Reset itself. Five ones reach Test-Logic-Reset from
  any state, so this move also holds when the target's state differs from the
  tracked one (a target without trst_n after power-up);
* to any other target: the shortest TMS path from the planned state (table
  below; each is the unique shortest path, the standard one). A MOVE to the
  state already reached sends no period and is not an error.

Paths, TMS in sending order (first period left); ``-`` is the empty path:

==============  ======  ======  ========  ========  ========  =========
from / to       TLR     RTI     Shift-DR  Shift-IR  Pause-DR  Pause-IR
==============  ======  ======  ========  ========  ========  =========
Exit2-DR (0)    11111   10      0         11100     010       111010
Exit1-DR (1)    11111   10      010       11100     0         111010
Shift-DR (2)    11111   110     -         111100    10        1111010
Pause-DR (3)    11111   110     10        111100    -         1111010
Select-IR (4)   11111   10      10100     00        101010    010
Update-DR (5)   11111   0       100       1100      1010      11010
Capture-DR (6)  11111   110     0         111100    10        1111010
Select-DR (7)   11111   110     00        100       010       1010
Exit2-IR (8)    11111   10      1100      0         11010     010
Exit1-IR (9)    11111   10      1100      010       11010     0
Shift-IR (A)    11111   110     11100     -         111010    10
Pause-IR (B)    11111   110     11100     10        111010    -
Run-Test (C)    11111   -       100       1100      1010      11010
Update-IR (D)   11111   0       100       1100      1010      11010
Capture-IR (E)  11111   110     11100     0         111010    10
Test-Logic (F)  11111   0       0100      01100     01010     011010
==============  ======  ======  ========  ========  ========  =========

The longest path is 7 periods. Paths that cross Update-DR or Update-IR (for
example Shift-DR to Shift-IR) update the target's register on the way, as
any 1149.1 master does on that move.

SHIFT
-----

===========  ======================================================================
bits         field
===========  ======================================================================
[31:28]      4'h3
[27:18]      reserved
[17]         CAPTURE: the TDO bit of every period is returned on m_tdo
[16]         EXIT: TMS = 1 in the last period (Shift-xR to Exit1-xR); else TMS = 0
             in every period
[15:0]       N, the number of periods, 1 .. 65,535; 0 is error 2
===========  ======================================================================

``ceil(N / 32)`` data words follow the SHIFT word on s_cmd, whatever they
contain: period j (0 first) sends TDI = bit ``j mod 32`` of data word
``floor(j / 32)``; bits of the last data word above the last period are
ignored. TMS is 0 except in the last period when EXIT is set. The engine does
not check the TAP state: SHIFT sends its periods wherever the TAP is.

A bad SHIFT word (error 1, 2 or 3) is consumed as one word and expects no
data words; the words after it are decoded as command words. The data words
of a good SHIFT are counted from N, so a data word is never decoded as a
command and a command word never taken as data.

With CAPTURE, TDO bit j goes to bit ``j mod 32`` of TDO word
``floor(j / 32)``; ``ceil(N / 32)`` words are sent on m_tdo, in order, the
last one zero above its last bit. Without CAPTURE no TDO word is sent.

RUNTEST, TRST, WAIT
-------------------

===========  ===========================  ===========================  ========================
bits         RUNTEST                      TRST                         WAIT
===========  ===========================  ===========================  ========================
[31:28]      4'h4                         4'h5                         4'h6
[27:25]      reserved                     reserved                     reserved
[24]         TDI level                    TDI level                    reserved
[23:16]      reserved                     reserved                     reserved
[15:0]       N periods, TMS = 0           N periods, trst_n = 0,       N clk_sys cycles,
                                          TMS = 1                      TCK stopped
===========  ===========================  ===========================  ========================

N = 0 is error 2 in all three. No data words follow.

* RUNTEST sends N periods with TMS = 0 (N TCK cycles in Run-Test/Idle when
  started there).
* TRST drives trst_n low at the start edge of its first period and high at
  the edge that ends its last period (that edge either starts the next period
  or stops TCK), so trst_n is low for exactly 2·H·N cycles; TCK keeps running
  and TMS is 1, so trst_n rises with TMS = 1 (vox_scan's integration rule).
* WAIT holds the next command for N cycles counted with TCK stopped
  (`Sequencing`_).

Errors
======

A command word is checked in this order; the first check that fails gives its
code:

====  ============  ================================================================
code  name          meaning
====  ============  ================================================================
1     UNKNOWN_OP    opcode 0 or 7 .. 15
2     ZERO_LENGTH   TMS COUNT, or SHIFT, RUNTEST, TRST or WAIT N, is 0
3     BAD_FIELD     a reserved bit is 1, TMS COUNT above 16, or MOVE TARGET not one of
                    the six stable states
====  ============  ================================================================

A bad word is consumed as one word at the edge that decodes it: it changes no
pin, no setting, no counter and no state except the error record and
``status_error``. Its record, on m_err in the common format:

===========  ==================================================
bits         value
===========  ==================================================
[31:28]      ERR_EVT_TYPE
[27]         lost: always 0 (no record is ever dropped)
[26:20]      the error code (1 .. 3)
[19:16]      the word's opcode, ``[31:28]``
[15:0]       the word's ``[15:0]``
===========  ==================================================

The error record register holds one record. A bad word is decoded only when
the register is empty before its decode edge (it is not looked through
``m_err_ready``); otherwise the bad word waits in the input register, so a
record is never lost. At the decode edge the record loads, ``m_err_valid``
rises after it, and ``status_error`` is set. ``err_clear`` at an edge clears
``status_error`` unless a bad word is decoded at the same edge. With
``m_err_ready`` always high, bad words in a row are decoded every second
edge.

Pin timing
==========

Each bit is one TCK *period*: a low phase of H cycles, then a high phase of H
cycles. The period starts at its *start edge* e:

* at e: ``tck`` <- 0 (a falling edge, or TCK stays low after a stop), and
  ``tms``, ``tdi``, ``trst_n`` <- the bit's values;
* at e + H: ``tck`` <- 1 (the *rise*; the target samples TMS and TDI);
* at e + 2H: the high phase ends: ``tck`` <- 0. If the next bit is ready
  before e + 2H, e + 2H is the next period's start edge; otherwise TCK stops
  low: ``tms`` and ``tdi`` hold, and ``trst_n`` <- 1.

::

   H = 4, D = 3, back to back          start edge e            e+H             e+2H = next start
   clk_sys edge      ... e-1 |  e   e+1  e+2  e+3 | e+4  e+5  e+6  e+7 |e+8
   tck               ~~~~~~~~\__________________/~~~~~~~~~~~~~~~~~~~\_______
   tms, tdi, trst_n  ==prev==X=========== bit k ======================X== bit k+1
   target samples                                ^ rise (tracker moves here)
   target tdo        ==bit k-1's TDO==X==== TDO for bit k ===========X===
                                ^ changes on the fall, round trip RT later
   sync first flop samples pin              at e+H+D-2 = e+5 ^
   TDO bit k taken (capture)                       at e+H+D = e+7 ^

TMS and TDI therefore change only at an edge that leaves TCK low and is
followed by H cycles of TCK low before the next rise: the edge that drops
TCK, or (after a stop or from idle, when TCK is already low) the start edge
of the next period. They are stable for H cycles before every rise and H
cycles after it. ``trst_n`` changes only at start edges, at the edge that
ends a high phase, at an edge that samples rst_sys high and at the first
edge after it, always with TCK low after the edge. ``tck`` high lasts
exactly H cycles; ``tck`` low lasts at least H cycles.

TDO sampling and the round-trip rule
------------------------------------

``tdo`` enters through a ``vox_sync_bit`` of 2 flops. For a captured bit
with rise at edge r, the sampler takes the synchronizer output at edge
``r + min(D, H)``, which is the ``tdo`` pin as sampled by the first
synchronizer flop at edge ``r + min(D, H) - 2``.

The target changes TDO at TCK's falling edge. Let RT be the worst-case delay,
in clk_sys cycles and rounded up, from the clk_sys edge that drops ``tck`` to
the new TDO value at the first synchronizer flop, setup time included (the
tck flop, the pads and board both ways, the target's TCK-to-TDO). The TDO bit
that belongs to the rise r is driven at the fall at or before r - H and
replaced at the fall at r + H or later. It is sampled correctly when

    **RT + 2 <= H + min(D, H)**

The upper side needs no rule: the first flop samples at ``r + min(D, H) - 2
<= r + H - 2``, two cycles before the next fall is even launched. With
HALF = 4 and D = 4 a round trip of up to 6 cycles (15 ns at 400 MHz) is
sampled correctly; the engine does not check RT, the integrator chooses D
from it. The sample is always taken by the end of the high phase, so no
sample is ever pending while TCK is stopped.

Sequencing
==========

Input register and ready
------------------------

The input register holds one word. A handshake at edge h loads it (a
handshake at an edge that samples rst_sys is void). Its word is *taken* at
edge e if, before e:

* it is a data word of the running SHIFT and the data register is empty: it
  moves into the data register at e; or
* it is a command word, no command is loaded (sequencer IDLE), and it is a
  good word or the error record register is empty: it is decoded at e.

``s_cmd_ready = accept_enable and (input register empty or its word is taken
at this edge)``, so words that are taken at once flow at one a cycle.
``accept_enable`` is a flop cleared by rst_sys and set at every edge without
it, so ready is low after every edge that samples rst_sys high and can be
high again after the first edge that samples it low.

Sequencer
---------

=========  ===================================================================
state      meaning
=========  ===================================================================
IDLE       no command loaded; the input register's command word is decoded
PLAN       a MOVE was decoded; its path is looked up at the next edge
RUN        a command that sends periods is loaded; each start edge takes one bit
WAIT       a WAIT counts down
=========  ===================================================================

* Decode at edge e: TMS, SHIFT, RUNTEST, TRST go to RUN at e; MOVE to PLAN
  (at e + 1 to RUN with its path, or back to IDLE when the path is empty);
  WAIT to WAIT; a bad word stays in IDLE.
* RUN: the start edge that takes a command's last bit returns to IDLE at that
  edge, so the next command word is decoded at the next edge at the earliest.
* WAIT N: counts the edges before which TCK was stopped, from the edge after
  its decode; the N-th such edge returns to IDLE.
* The next bit is *ready* before edge e when the sequencer is RUN and, for a
  SHIFT, the data register is full and, for a SHIFT with CAPTURE, there is
  TDO room (`Flow control`_).
* A period starts at edge e when the next bit is ready before e and either
  TCK is stopped before e or e ends a high phase.

Latency from idle (TCK stopped, nothing loaded), word handshake at edge h:

========================  ======================================================
command                   first start edge
========================  ======================================================
TMS, RUNTEST, TRST        h + 2 (decoded at h + 1); first rise at h + 2 + H
SHIFT                     d + 2, where d >= h + 1 is the handshake of its first
                          data word (h + 3 with a source that is never empty)
MOVE, non-empty path      h + 3 (decoded at h + 1, planned at h + 2)
after WAIT N              a TMS word waiting behind a WAIT decoded at edge w from
                          idle starts at w + N + 2
========================  ======================================================

A WAIT decoded while a period runs counts from the edge E that ends that
period's high phase: the next command is decoded at E + N + 1 and a TMS,
RUNTEST or TRST starts at E + N + 2, so TCK is low for N + 2 + H cycles
before the next rise (H without the WAIT).

Throughput: no dead cycle
-------------------------

One bit per TCK period (2H cycles) while words are there. Let the last bit
of a command start at edge e; its high phase ends at e + 2H. The next
command's first period starts at e + 2H, with no stop, when its first bit is
ready before e + 2H. With a source that offers the next word in every cycle
in which ``s_cmd_ready`` is high and ``m_tdo_ready`` held high:

* back-to-back TMS, MOVE, SHIFT, RUNTEST and TRST commands never stop TCK, at
  any H: each command word is decoded at e + 1, a MOVE planned at e + 2, a
  SHIFT's first data word in the data register at e + 2;
* within a SHIFT, each next data word waits in the input register and moves
  into the data register at the edge after the previous one is used up;
* words that send no period between two commands (a bad word: one edge when
  the error record register is empty before it, else it waits for the edge
  after the record is taken; a MOVE with an empty path: two edges)
  delay the next decode by that many edges; TCK does not stop as long as they
  add up to at most 2H - 3 edges (2H - 2 when the next command is TMS,
  RUNTEST or TRST);
* a WAIT stops TCK by design (above).

Flow control
============

TCK stops low, at the edge that ends a high phase, when the next bit is not
ready, and in no other case. The pins hold (trst_n returns to 1), the
tracker holds, and the engine resumes with the bit it waited for: no bit is
skipped, repeated or sent twice. The next bit is not ready when no command
that sends periods is loaded (the stream has ended or is late, a WAIT runs,
words that send no period are being consumed: see `Sequencing`_), or, while
a SHIFT runs, for one of two causes (``status_stalled`` is then 1 while TCK
is stopped):

* **data word missing**: a SHIFT's data register is empty. The data register
  empties at the start edge that takes the word's 32nd bit or the SHIFT's
  last bit. When the missing data word's handshake is at edge d (input
  register empty), it moves into the data register at d + 1 and, if TCK is
  stopped, the period starts at d + 2.
* **no TDO room**: a captured bit needs a place for its TDO bit. The engine
  holds at most two TDO words not yet taken: one in m_tdo and one complete in
  the packing register. Before edge e let W = ``m_tdo_valid`` + (packing
  register holds a complete word) + (a sample is still pending and it
  completes a word). There is TDO room when W <= 1. When W drops because the
  sink takes a word at edge t, a stopped TCK restarts at t + 1.

A word completes at the sample of its 32nd bit or of the SHIFT's last bit. At
that sample edge s the word loads into m_tdo if m_tdo is empty before s or
is taken at s; otherwise it stays, complete, in the packing register and
loads into m_tdo at the edge that takes the word before it. A sink with
``m_tdo_ready`` always high never stops TCK (the samples of two completing
bits are at least 2H edges apart).

A stop is never longer than the cause lasts, but the source and sink decide
how long that is. A stop with EXTEST loaded in the target longer than the
target's stall threshold trips the target's stall guard (vox_scan: the pins
take their safe values until Test-Logic-Reset): that is the protection
against a master that stalls under EXTEST, and the engine does not try to
prevent it.

TAP state tracking
==================

The engine keeps two copies of the TAP state, both reset to Test-Logic-Reset
(rst_sys also asserts trst_n, so the reset value is the target's state):

* the **tracker** (``status_tap_state``) follows the target: at each rise it
  moves by the 1149.1 next-state table with the TMS on the pin; at a start
  edge whose bit has trst_n = 0 it becomes Test-Logic-Reset (trst_n resets
  the target asynchronously) and stays there at the rises of that period.
* the **plan state** is the state after every period already started: at
  each start edge it moves with the bit's TMS (Test-Logic-Reset for a TRST
  bit). MOVE plans its path from it, so a MOVE can be planned while the
  previous period still runs.

The two are equal whenever no period is between its start edge and its rise
(TCK stopped or high). The state codes are those of vox_scan (``TAP_*``);
``vox_jtag_master_tap_next`` is the one next-state function of both copies.
The bound checker compares the tracker with a table of its own at every
rise.

Status
======

==================  =============================================================
output              meaning
==================  =============================================================
status_tap_state    the tracker
status_idle         input register empty, sequencer IDLE, TCK stopped and no sample
                    pending (m_tdo and m_err may still hold a word)
status_stalled      sequencer RUN, TCK stopped and the next bit not ready: the
                    engine waits for a data word or for TDO room
status_error        sticky, set by each bad word, cleared by ``err_clear``
==================  =============================================================

Reset
=====

An edge that samples rst_sys high loads every control flop: input register
empty, sequencer IDLE, counters 0, data and packing registers empty,
``m_tdo_valid`` and ``m_err_valid`` 0 and their data 0, ``status_error`` 0,
tracker and plan state Test-Logic-Reset, and the pins to the idle levels
``tck`` 0, ``tms`` 1, ``tdi`` 1 and ``trst_n`` 0. The settings registers load
from the inputs. The synchronizer is not reset.

* ``trst_n`` is low exactly while rst_sys is sampled high and returns to 1 at
  the first edge that samples it low, with TCK stopped and TMS = 1. So a
  system reset also resets the target's TAP, which makes the tracker's reset
  value true and, under EXTEST, returns the target's pins to the core at once
  instead of waiting for its stall guard. vox_scan wants trst_n low for at
  least 4 clk_sys cycles: hold rst_sys for 4 or more.
* rst_sys during a period ends it at once: ``tck`` drops at the first edge
  that samples rst_sys, at the same edge as trst_n, so the target's TAP is
  reset while the shortened phase ends. A target whose trst_n is not
  connected sees a high phase as short as one clk_sys cycle there; its
  falling-edge flops (TDO, update latches) are then not protected by the
  reset. Words in flight are dropped; a TDO word not yet taken is lost with
  them.
* Idle levels: TMS = 1 keeps a target in Test-Logic-Reset if TCK moves; TDI
  = 1 is the level of the target's pull-up.

Integration notes
=================

vox_lbist
---------

* HALF = 4 (50 MHz) drives the on-chip vox_scan; the on-chip round trip
  (tck flop, the target's clock tree, its falling-edge TDO flop) is a cycle
  or two, well inside RT + 2 <= H + min(D, H) at any D from 1 to 4.
* The sequencer feeds its own command words, so TCK stops only if it is late
  with a data word or its result checker does not take TDO words; keep both
  within a few TCK periods under EXTEST (the target's guard trips otherwise,
  as above).
* The TAP selector switches trst_n only while both trst_n are high: the
  engine's trst_n is high except during rst_sys and during TRST. Hand the TAP
  back when ``status_tap_state`` is Test-Logic-Reset and ``status_idle`` is 1.
* Five TMS = 1: MOVE to Test-Logic-Reset (always five periods).
* Budget: at HALF = 4 a period is 8 cycles, so the 10,000-cycle target of
  the counting-sequence test is 1,250 periods, commands back to back.

vox_spi2jtag
------------

* Command FIFO to s_cmd, m_tdo to the TDO FIFO, m_err to the block's record
  arbiter (with the block's own ERR_EVT_TYPE); ``status_*`` for the status
  byte and the idle interrupt; ``cfg_half``/``cfg_sample_dly`` from its
  registers. The engine counts no errors; the block counts records.
* A host that stops sending data words in the middle of a SHIFT stops TCK; a
  host that stops reading TDO words stops TCK once both TDO words are held.
  Under EXTEST that trips the target's guard after its threshold: the
  intended protection.
* The engine takes the settings only while idle: a HALF written during a
  stream applies to the next one.

Target stall guard
------------------

A running TCK never trips vox_scan's guard when its period, 2H cycles, is at
most the threshold T - 4 (vox_scan's no-trip bound): at the largest H, 2H =
131,070 cycles, far below the default threshold of 800,000; at the smallest
threshold, 64, H must be at most 30. A WAIT under EXTEST adds N + 2 cycles to
one low phase and trips the guard when 2H + N + 2 exceeds T - 4.

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_jtag_master_``; shared
constants in ``rtl/vox_jtag_master_defs.vh``, which includes
``rtl/vox_defs.vh``. All units are clk_sys with rst_sys; the top level
``rtl/vox_jtag_master.v`` fixes every connection and forms ``status_idle``
(``cmd_idle`` and ``tck_stopped`` and not ``sample_pending``), which is also
``settings_load``, and ``status_stalled`` (``cmd_run`` and ``tck_stopped``
and not ``bit_ready``).

========  ================================================================================
unit      ports (beyond clk_sys, rst_sys)
========  ================================================================================
cmd       ERR_EVT_TYPE; s_cmd valid/ready/data; m_err valid/ready/data; in err_clear;
          out status_error; out bit_ready, bit_tms, bit_tdi, bit_trst_n, bit_capture
          (a SHIFT with CAPTURE), bit_last (the command's last bit), all from flops and
          tdo_room; in period_start (the bit is taken at this edge), tck_stopped,
          tdo_room; out cmd_idle (input register empty and IDLE), cmd_run (RUN)
tck       in cfg_half, settings_load, bit_ready, bit_tms, bit_tdi, bit_trst_n; out
          period_start = bit_ready and (tck_stopped or high_end_now), tck_stopped (no
          period in progress), rise_now (tck rises at this edge), high_end_now (the
          high phase ends at this edge); out tck, tms, tdi, trst_n, tap_state (flops)
tdo       in cfg_sample_dly, settings_load, tdo (pin), period_start, rise_now,
          high_end_now, bit_capture, bit_last (latched at period_start for the period
          in progress); m_tdo valid/ready/data; out tdo_room, sample_pending (flop)
move      in state[4], target[4]; out path_len[3], path_tms[7] (first period in bit
          0): the MOVE path table; targets other than the five non-reset stable
          states give five TMS = 1
tap_next  in state[4], tms; out state_next[4]: the 1149.1 table of vox_scan's
          TAP controller
========  ================================================================================

Internal timing that the units agree on: ``period_start``, ``rise_now`` and
``high_end_now`` are true in the cycle before the edge they name, from flops
only (the phase counter's last-cycle flag is registered from ``count == 2``,
so no 16-bit compare sits in front of them). The phase counter loads H at a
start edge and at a rise and counts down by one each edge.

Checkers
========

``rtl/checkers/vox_jtag_master_chk.sv`` is bound to the top and asserts,
after the first rst_sys:

* handshakes: ``m_tdo_valid`` and ``m_err_valid`` hold until ready with their
  data stable; ``s_cmd_ready`` low at and after an edge that samples rst_sys;
  the outputs' reset values;
* pins: ``tck`` high for exactly H cycles and low for at least H; ``tms``,
  ``tdi`` and ``trst_n`` change only at an edge that leaves ``tck`` low and
  stay stable for H cycles before each rise and H after it; ``trst_n``
  follows rst_sys and TRST only; the edge that decodes a bad word is never a
  start edge;
* the tracker against an independent 1149.1 next-state table in the checker
  at every rise, and Test-Logic-Reset while ``trst_n`` is low; tracker equal
  to the plan state while TCK is stopped or high; every MOVE path, walked
  through the checker's table from the plan state, reaches its target and is
  as short as the checker's breadth-first search finds (five TMS = 1 to
  Test-Logic-Reset);
* no dead cycle: a high phase that ends with the next bit ready starts the
  next period; a stopped TCK with the next bit ready starts at the next edge;
  a TMS, RUNTEST or TRST word waiting in the input register when the previous
  command's last bit starts never lets TCK stop at that period's end; a data
  word waiting when a SHIFT starts the 32nd bit of its data register never
  lets TCK stop at that period's end, except for TDO room;
* TDO: a sample never finds the packing register holding a complete word; at
  most one sample is pending; the sample is ``min(D, H)`` after its rise;
* settings change only at edges before which the engine was idle.
