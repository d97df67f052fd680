=====================================================
vox_xchk: two-out-of-two cross-checker
=====================================================

vox_xchk sits between two redundant channels, A and B, that compute the same
safety outputs, and the pins (typically vox_scan's ``core_o``/``core_oe``). An
output pin follows the channels only while both agree on it; a pin on which
they disagree takes its configured safe value and enable on the next clock
edge, before any fault is declared. A leaky-bucket discrepancy counter decides
when disagreement is a fault; the fault latch then puts every pin in its safe
state until rst_sys. A comparator self-test proves that the comparator sees
a disagreement on a pin: on command for a chosen pin, and, with
SELFTEST_PERIOD set, by a hardware sweep that tests pin 0, 1, ... in turn
with no software. The block runs on clk_sys
alone, is configured over a valid/ready word stream and reports over a
valid/ready record stream, in the formats every vox block shares.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                      clk_sys domain only (rst_sys)

  a_o, a_oe --> skew_line --a_dly, a_valid--+
                (SKEW flops)                |   inject_mask (one pin, one edge)
                                            v      |
  b_o, b_oe -----------------------------> compare <-----------------+
                                            |  |  |                   |
          safe_o, safe_oe (active set) ---->|  |  +--> out_o, out_oe  |
          force_safe (fault at this edge) ->|  |       (flops)        |
                                            |  |                      |
                     stage-1 flops: flags,  |  +--mismatch_any_reg    |
                     B values               v         v               |
                                  selftest --fail--> bucket --fault--> fault
                         (injector, sweep)              |  |  (counter, latch)
       start, pin, SELFTEST_PERIOD   ^  |  rec ---+  rec-+  +--count, cause
       (up); busy, sweep count       |  |         v     v             |
       (down)                        |  v         v                   |
  s_cfg ----------------------> cfg_ctrl --rec--> evt_arb --> m_evt   |
                                 | weight, limit, fault_level  <------+
                                 +--> bucket           safe set --> compare

``out_o``, ``out_oe``, ``fault``, ``m_evt_valid`` and ``m_evt_data`` are
flop outputs; ``s_cfg_ready`` is a gate of flops. There is no
clock-domain crossing and no RAM; the block uses none of the common
wrappers.

Ports
=====

Reset values are those loaded by a clock edge that samples rst_sys high.

=============  ====  ========  =======  ===========================================
port           dir   width     domain   reset value / notes
=============  ====  ========  =======  ===========================================
clk_sys        in    1         clk_sys  system clock
rst_sys        in    1         clk_sys  synchronous, active high
a_o            in    N_PINS    clk_sys  channel A output data (leads B by SKEW cycles)
a_oe           in    N_PINS    clk_sys  channel A output enable, 1 = drive
b_o            in    N_PINS    clk_sys  channel B output data
b_oe           in    N_PINS    clk_sys  channel B output enable
out_o          out   N_PINS    clk_sys  RESET_SAFE_O; checked output data (flops)
out_oe         out   N_PINS    clk_sys  RESET_SAFE_OE; checked output enable (flops)
fault          out   1         clk_sys  0; fault latched (level, flop)
s_cfg_valid    in    1         clk_sys  config word valid
s_cfg_ready    out   1         clk_sys  0 from the first edge that samples rst_sys to one edge after release
s_cfg_data     in    32        clk_sys  config word
m_evt_valid    out   1         clk_sys  0
m_evt_ready    in    1         clk_sys  record sink ready
m_evt_data     out   32        clk_sys  0; event record, held while valid and not ready
=============  ====  ========  =======  ===========================================

Parameters
==========

=======================  ========  ==================  =====================================
parameter                default   legal range         elaboration check
=======================  ========  ==================  =====================================
N_PINS                   16        1 .. 256            yes (16 banks of 16; 8-bit pin index)
SKEW                     0         0 .. 7              yes
RESET_SAFE_O             all 0     N_PINS bits         -
RESET_SAFE_OE            all 0     N_PINS bits         -
RESET_MISMATCH_WEIGHT    4         1 .. 255            yes
RESET_FAULT_LIMIT        32        1 .. 65535          yes, and >= RESET_MISMATCH_WEIGHT
RESET_SELFTEST_PERIOD    0         0, or 7 .. 65535    yes (0: sweep off; see
                                                       `Self-test sweep`_)
=======================  ========  ==================  =====================================

An illegal setting instances a module named after the broken rule
(``vox_xchk_param_error_...``), which stops elaboration in every tool.

With the defaults, a disagreement that persists for 8 compare edges from an
empty counter latches the fault and one of 7 edges does not; a
single-edge disagreement repeating regularly every 4 edges or more often
latches eventually, one every 5 edges or less often never does.

Timing convention
=================

Edges are clk_sys rising edges, numbered. A value *at edge n* is the value an
input holds when edge n samples it (driven after edge n - 1). A flop loaded
*at edge n* shows its new value after edge n. The *compare at edge n* uses
``b_o``/``b_oe`` at edge n and ``a_o``/``a_oe`` at edge n - SKEW.

Skew delay line
===============

Channel B lags channel A by SKEW cycles; a line of SKEW flops per bit on
``a_o`` and ``a_oe`` realigns them: ``a_dly`` at edge n is A at edge n -
SKEW. With SKEW = 0 there are no flops and A goes straight to the
comparator. The data flops are not reset; a valid line of SKEW flops is
cleared by rst_sys and fills with 1 at each edge without it.

A compare at edge n is *valid* when none of the edges n - SKEW .. n - 1
sampled rst_sys (always, for SKEW = 0). If r is the last edge that samples
rst_sys high, the compares at edges r + 1 .. r + SKEW are invalid and the
compare at edge r + 1 + SKEW is the first valid one.

Compare and output stage
========================

Per pin *p*, at every edge n (``a`` is ``a_dly``):

* ``disagree[p]`` = (``a_o[p]`` != ``b_o[p]``) or (``a_oe[p]`` !=
  ``b_oe[p]``). o is compared whatever oe says: the channels must agree on
  both.
* The output flops load, in this order of precedence:

==========================================  ==================================
condition at edge n                         ``out_o[p]``, ``out_oe[p]`` after edge n
==========================================  ==================================
rst_sys                                     RESET_SAFE_O[p], RESET_SAFE_OE[p]
fault latched at or before edge n           safe_o[p], safe_oe[p] (every pin)
pin p injected by the self-test at edge n   unchanged (hold)
compare at edge n invalid                   safe_o[p], safe_oe[p]
disagree[p]                                 safe_o[p], safe_oe[p]
otherwise (agreement)                       b_o[p], b_oe[p] (= A's values)
==========================================  ==================================

``safe_o``/``safe_oe`` is the active safe set in the cycle before edge n.
There is no hysteresis: a pin that agrees again follows the channels from
that compare on, unless the fault is latched.

Latency: a change of A presented at edge m and the matching change of B at
edge m + SKEW reach the pin after edge m + SKEW, that is 1 + SKEW cycles from
A and 1 cycle from B (a value driven after edge m - 1 shows after edge m +
SKEW). A disagreement at the compare at edge n shows the safe value on that
pin after edge n, one cycle after the later channel's value was driven.

Pipeline stage
--------------

The compare is registered before the counter, so that no path runs from
the channel ports through the reduction of all 2 x N_PINS comparisons into
one "any disagreement", the counter, its limit compares and the fault
decision, and back out to every output multiplexer; the counter's path then
starts at flops whatever N_PINS is. At edge n the stage-1 flops load

* ``mismatch_any`` = some pin disagrees at edge n, the compare is valid, and
  the self-test's injected pin (if any) is left out;
* the per-pin flags ``diff_o[p]`` = ``a_o[p] != b_o[p]`` and ``diff_oe[p]``,
  forced to 0 for an invalid compare except on the injected pin (see
  `Comparator self-test`_), and B's values ``b_o``/``b_oe`` (A's values for a
  record are B's values with the flags applied).

The counter acts on them at edge n + 1. The cost is one cycle between a
disagreement and the counter (and the fault); the pin itself goes safe at
edge n, before the stage.

The counter counts the compare at edge n as disagreeing, ``disc_seen``, when
``mismatch_any`` is 1 *or* some stage-1 flag ``diff_o[p]`` or ``diff_oe[p]``
is 1 on a pin p that is not the injected one (the self-test's check mask).
In a working block the two are the same; taking either means that a flag
flop or a comparator XOR stuck at 1 on any pin is counted at every compare
(and latches the fault, see `What the counter catches`_), and that one
stuck-at-0 on the path into ``mismatch_any`` or on the reduction of the
flags does not stop the counting. Both paths start at flops.

Discrepancy counter and fault latch
===================================

A 16-bit counter *C* (reset 0) with the active MISMATCH_WEIGHT *W* (1 ..
255) and FAULT_LIMIT *L* (1 .. 65535, L >= W). At edge n + 1, from
``disc_seen`` of the compare at edge n (see `Pipeline stage`_):

=====================  ============================================
disc_seen              C after edge n + 1
=====================  ============================================
1                      min(C + W, 65535)   (saturating)
0                      max(C - 1, 0)       (floor 0)
=====================  ============================================

The counter runs in the same way after the fault has latched (the STATUS and
counter READs show it), and compares made while the self-test injects count
only the pins not injected. W and L are those of the active set in the cycle
before edge n + 1.

**Fault latch.** The fault latches at the first edge at which the counter's
new value is >= L (it *reaches* the limit), or at the edge that decides a
failed self-test. At that edge E:

* ``fault`` rises (shows 1 after E) and stays 1 until an edge samples
  rst_sys; nothing else clears it;
* every output flop loads the safe set (after E every pin is safe), with
  precedence over the hold of an injected pin;
* the FAULT record enters its slot: tag = cause, value = C after E.

For a disagreement that starts at compare edge n with C = 0 and persists,
the counter is k x W after edge n + k, so the fault latches at edge
E = n + ceil(L / W) (n + 8 with the defaults); the disagreeing pin has been
safe since edge n. A COMMIT that lowers L below the present C makes the
fault latch at the next edge whose new value is still >= L, also on a
decrement. The limit is checked on the counter's new value only, never on
an older one.

Comparator self-test
====================

One injector serves two sources: a SELFTEST word (index 0x42, value = pin
number *k*), and the sweep, which tests pin 0, 1, ... N_PINS - 1 in turn
every SELFTEST_PERIOD edges (`Self-test sweep`_). Either *starts* a
self-test on pin k at a *start edge* s; from there both run alike:

=========  =====================================================================
edge       what happens
=========  =====================================================================
s          start: the injector loads a one-hot mask for pin k (a SELFTEST word
           accepted at handshake edge h starts at its apply edge, s = h + 1;
           see `Pipeline and ready`_)
s + 1      the injected compare: it sees A's o and oe of pin k inverted from
           B's: (``a_o[k]``, ``a_oe[k]``) := (not ``b_o[k]``, not ``b_oe[k]``).
           The output flops of pin k hold; ``mismatch_any`` leaves pin k out;
           the stage-1 flags load pin k's injected flags and the real flags of
           the other pins (0 for an invalid compare)
s + 2      check: **pass** if ``diff_o[k]`` and ``diff_oe[k]`` are both 1,
           else **fail**. The other pins' flags are not judged. A commanded
           self-test makes SELFTEST_PASS or SELFTEST_FAIL; a sweep check makes
           SELFTEST_FAIL only when it fails (and a SWEEP record when it
           completes a sweep). On fail the fault latches at s + 2 (cause
           bit 1)
=========  =====================================================================

* The injection reaches only the comparator's view. No output changes
  because of it (pin k holds for that one edge, unless the fault latches),
  and the counter never sees pin k at the injected compare: neither
  ``mismatch_any`` nor ``disc_seen`` includes it.
* The self-test judges its own pin only. A real disagreement on another pin
  at the injected compare neither fails nor passes it: that pin goes safe
  and the counter counts the compare, exactly as at any other edge (the
  record's value bit 2 says that another pin was flagged). So a transient
  disagreement at an injection edge is left to the leaky bucket, as
  everywhere else.
* A real disagreement on pin k at the injected compare is not seen (the
  injection replaces A's view of pin k for that edge), and pin k holds its
  output from edge s. This is the self-test's one-edge blind spot.
* Busy: the injector is *busy* in the cycles before edges s + 1 .. s + 6,
  that is from the start edge to SELFTEST_COOLDOWN = 4 edges after the
  check edge. No self-test starts while it is busy: the next start is at
  edge s + 7 at the earliest, so injected compares are at least
  SELFTEST_MIN_PERIOD = 7 edges apart, whatever s_cfg carries and whatever
  SELFTEST_PERIOD is. Every pin is compared at at least 6 of every 7 edges;
  a real disagreement on pin k therefore still reaches the counter (at
  weight W per compare, at least 6 compares in 7) and the output stage.
* Sharing the injector. A SELFTEST applied at an edge whose previous cycle
  shows the injector busy *or the sweep due* is refused: CFG_ERROR with code
  7 (self-test busy), tag 0x42, no injection, no poison (the word is well
  formed; the shadow is untouched). The sweep starts at the first edge at
  which it is due and the injector is not busy. So the two never start at
  the same edge, a commanded self-test can delay a due sweep start by at
  most 6 edges, and the sweep never has to wait for s_cfg. Both are a
  function of flops, so ``s_cfg_ready`` still comes from flops only.
* A self-test (commanded or sweep) also runs while the fault is latched;
  its record still tells whether the comparator works.

Self-test sweep
---------------

SELFTEST_PERIOD *P* is a field of the active set (index 0x22, reset
RESET_SELFTEST_PERIOD): 0 turns the sweep off; otherwise P >= 7 (code 3 for
1 .. 6, which the busy rule could not honour).

* *wait* is the number of edges since the last sweep start or since the
  last edge that sampled rst_sys, whichever is later, saturating at 65535:
  in the cycle before edge e it is e - x for that edge x.
* The sweep is *due* in a cycle when P (active set, same cycle) is not 0 and
  wait >= P. It starts at the first edge whose previous cycle shows it due
  and the injector not busy; while the injector is busy it stays due (wait
  keeps counting).
* The *sweep pin* is 0 after rst_sys. A sweep start injects on the sweep pin
  and advances it: to 0 after N_PINS - 1, else by one. Commanded self-tests
  do not move it, and it keeps its value while the sweep is off (turning it
  on again resumes at that pin).
* With no commanded self-test the sweep starts at edges r + P, r + 2P, ...
  after rst_sys at edge r, on pins 0, 1, ..., N_PINS - 1, 0, ...: every
  pin's comparator is tested once in every N_PINS x P edges; with
  commanded self-tests, once in every N_PINS x (P + 6) edges at most.
* A sweep check on pin N_PINS - 1 *completes a sweep*: at that check edge
  the sweep count (20 bits, wraps; 0 after rst_sys; read at index 0x33)
  increments and a SWEEP record is made with the new count. Its tag bit 0
  says that one or more sweep checks failed since the previous completed
  sweep (or since rst_sys), this one included.
* A sweep check that fails makes SELFTEST_FAIL (value bit 3 = 1) and
  latches the fault like any failed self-test. A passing sweep check makes
  no record.
* A COMMIT that changes P acts from the next cycle on; wait is not
  restarted, so a lower P may make the sweep due at once. P = 0 stops new
  starts; a self-test already started completes.
* At P = 7 the injector is never free at a due edge: the sweep takes every
  seventh edge and every SELFTEST is refused with code 7. Leave room for
  commanded self-tests with P >= 14.

What the counter catches
------------------------

Each pin's flags are checked in both directions. A stuck-at-0 anywhere
from pin k's view multiplexer to its flag flops fails pin k's self-test,
within N_PINS x (P + 6) edges with the sweep on. A stuck-at-1 on a pin's
comparator XOR or flag flop makes ``disc_seen`` 1 at every compare but
that pin's own injected compares (at most one in 7 edges), so the counter
sees it as a persistent disagreement and latches the fault (E = n +
ceil(L / W) from an empty counter if no injection of that pin falls in
between; with a stuck XOR the pin is also safe from the first compare). The
self-test does not judge the other pins' flags: a passing self-test of pin
k says nothing about them, and their stuck-at-1 is the counter's to find.

Coverage
--------

Covered by a self-test of pin k: the pin-number decode (the command's or
the sweep pin's), pin k's view multiplexer selecting the injected value,
pin k's two comparator XORs producing 1, the flag gating, pin k's flag
flops and the check logic. Covered by the counter: a stuck-at-1 on any pin's
XOR or flag (above). Not covered: the view multiplexer's A path and the
XORs producing 0 for equal inputs (ordinary operation shows that every
cycle), crosstalk from the injection into another pin's flag (it shows as
a disagreement on that pin: safe output for one edge and counted), a
stuck-at-0 in one of the two paths into ``disc_seen`` (the other keeps
counting), the counter, the fault latch and pin k's output multiplexer (the
hold overrides it).

What it relies on: each pin's two XORs are one instance of
``vox_xchk_pin_compare`` (rtl/vox_xchk_pin_compare.v) and the view
multiplexer sits outside it, in front of its inputs. Inside one module
synthesis may legally fold the injection into the flag (flag = inject or
(a xor b)), after which a stuck XOR still passes; with the XORs behind a
kept module boundary the injected value must go through them. The
guarantee therefore depends on synthesis keeping the hierarchy of
``vox_xchk_pin_compare``; see `Integration requirements`_.

Events (m_evt)
==============

Record: ``m_evt_data[31:28]`` type, ``[27]`` lost, ``[26:20]`` tag,
``[19:0]`` value. Types 5 to 7 are common to every vox block.

====  =============  ==========  ===============  ==============================
type  name           source      tag              value
====  =============  ==========  ===============  ==============================
1     MISMATCH       bucket      pin[6:0]         see below
2     FAULT          bucket      cause            [15:0] C after the latching edge
3     SELFTEST_PASS  selftest    pin[6:0]         see below
4     SELFTEST_FAIL  selftest    pin[6:0]         see below
5     COMMIT         cfg         0                commit count after this commit
6     CFG_ERROR      cfg         index[6:0]       error code
7     READBACK       cfg         index[6:0]       active or shadow value, STATUS, a count
8     SWEEP          selftest    [0] a sweep      sweep count after this sweep
                                 check failed
====  =============  ==========  ===============  ==============================

MISMATCH (first disagreement) is made at edge n + 1 for the compare at edge
n when ``disc_seen`` is 1, C is 0 before edge n + 1 and the fault is not
latched: the first disagreeing compare after the counter was empty. It
describes the lowest-numbered flagged pin *p* (the injected pin left out;
pin 0 with both flags 0 if only ``mismatch_any`` is 1, which a working
block never shows):

========  ===========================================================
value     MISMATCH
========  ===========================================================
[0]       o differs (``diff_o[p]``)
[1]       oe differs (``diff_oe[p]``)
[2]       A's o, as compared (after the skew line)
[3]       A's oe, as compared
[4]       B's o
[5]       B's oe
[6]       another pin, the injected one left out, also disagrees at this
          compare
[7]       0
[15:8]    pin p (all 8 bits; the tag holds bits 6:0)
[19:16]   0
========  ===========================================================

FAULT tag: bit 0 = the counter reached FAULT_LIMIT, bit 1 = a self-test
failed (both may be set), bits 6:2 = 0. FAULT value bits [19:16] are 0. One
FAULT record is made per fault latch, that is at most one per rst_sys.

SELFTEST_PASS and SELFTEST_FAIL have one layout (a pass is exactly
``[1:0]`` = 11; bit 2 is information, not judged):

========  ===========================================================
value     SELFTEST_PASS / SELFTEST_FAIL
========  ===========================================================
[0]       ``diff_o[k]`` seen at the check
[1]       ``diff_oe[k]`` seen at the check
[2]       another pin's ``diff_o`` or ``diff_oe`` seen at the check
          (a real disagreement, counted by the counter)
[3]       the self-test was a sweep check (0: a SELFTEST word)
[7:4]     0
[15:8]    pin k
[19:16]   0
========  ===========================================================

SWEEP is made at the check edge that completes a sweep (`Self-test
sweep`_): tag bit 0 = one or more sweep checks failed since the previous
completed sweep, this one included; tag bits 6:1 = 0; value = the sweep
count after this sweep (20 bits).

Record path
-----------

* **bucket** holds one MISMATCH slot and one FAULT slot; when both are full
  the MISMATCH record, always the older, is offered first. **selftest**
  holds one result slot (SELFTEST_PASS, SELFTEST_FAIL) and one SWEEP slot;
  when both are full the older is offered first, and at a check edge that
  makes both, the result counts as the older. **cfg** holds one record
  register and never drops: it holds ``s_cfg_ready`` low instead (as in
  vox_scan).
* A slot whose record evt_arb takes at an edge is free for a new record at
  that same edge. A new MISMATCH or self-test record that finds its slot
  full is dropped and sets its source's sticky lost flag; the next record
  that enters a slot of that source (bucket: MISMATCH or FAULT; selftest)
  carries ``lost = 1`` and clears the flag. The FAULT slot is written once
  per rst_sys and so never drops. At the latching edge the MISMATCH of the
  same edge, if any, counts as the older: it takes a pending lost flag if it
  enters its slot, and if it is dropped the FAULT record carries lost = 1.
  The selftest source does the same with its result (older) and SWEEP
  records of one edge, and a SWEEP record that finds its slot full is
  dropped and sets the flag too. Config records carry lost = 0.
* **Lost rule.** lost = 1 on a record means that one or more records of the
  same source were dropped since that source's previous record.
* evt_arb: fixed priority bucket > selftest > cfg into registered
  ``m_evt_valid``/``m_evt_data``, held while ``m_evt_ready`` is low; one
  record a cycle while the sink stays ready. A record entering a slot at edge
  x can be on m_evt after edge x + 1 at the earliest.
* The outputs, the counter and the fault latch never wait for the record
  path: a dropped record changes nothing but the lost flag.

Configuration (s_cfg)
=====================

Word: ``s_cfg_data[31:24]`` index, ``[23:0]`` value. Index bit 7 set means
READ of field ``index[5:0]``; in a READ, index bit 6 selects the shadow set.
COMMIT, DISCARD, the READ rules and error codes 1 to 5 mean what they mean
in vox_scan.

=================  ================================  ==========  =========================
index              field                             value bits  rule
=================  ================================  ==========  =========================
0x00 + b           safe_o, pins 16b .. 16b+15        [15:0]      b < ceil(N_PINS/16)
0x10 + b           safe_oe, pins 16b .. 16b+15       [15:0]      b < ceil(N_PINS/16)
0x20               MISMATCH_WEIGHT                   [7:0]       >= 1
0x21               FAULT_LIMIT                       [15:0]      >= 1
0x22               SELFTEST_PERIOD                   [15:0]      0, or >= 7
0x30               STATUS (read only)                see below   READ only
0x31               commit count (read only)          [19:0]      READ only
0x32               counter C (read only)             [15:0]      READ only
0x33               sweep count (read only)           [19:0]      READ only
0x40               COMMIT                            0           -
0x41               DISCARD: shadow <- active         0           -
0x42               SELFTEST of pin k                 [7:0] = k   k < N_PINS
0x80 + field       READ of the active value          0           any field 0x00 .. 0x33 above
0xC0 + field       READ of the shadow value          0           any field 0x00 .. 0x22 above
=================  ================================  ==========  =========================

The safe set (both bank groups), MISMATCH_WEIGHT, FAULT_LIMIT and
SELFTEST_PERIOD are one shadow set. A write to 0x30 .. 0x33 is a bad index;
a shadow READ of them (0xF0 .. 0xF3) is a bad index. Bits of a bank word that name pins at or
beyond N_PINS are outside the field and must be 0. All other indices are
unknown.

========  ===================================================================
STATUS    meaning
========  ===================================================================
[0]       ``fault``
[1]       the shadow is poisoned (the next COMMIT is refused as poisoned)
[2]       fault cause: the counter reached FAULT_LIMIT
[3]       fault cause: a self-test failed
[19:4]    0
========  ===================================================================

STATUS and the three counts are sampled in the cycle before the edge that
applies the READ (edge h + 1). The commit count is that of the last COMMIT
record (0 after rst_sys); the sweep count is that of the last completed
sweep, whether or not its SWEEP record was dropped (0 after rst_sys).

Checks, in this order; the first that fails gives the word's error code:

====  ==================  =============================================================
code  name                cause
====  ==================  =============================================================
1     bad index           unknown index, bank beyond N_PINS, READ of an unknown field,
                          write of a read-only field, shadow READ of a read-only field
2     bad value           nonzero bits outside the field (COMMIT, DISCARD, READ: any
                          bit); SELFTEST with bits [23:8] set or k >= N_PINS
3     value below min.    MISMATCH_WEIGHT = 0, FAULT_LIMIT = 0, or SELFTEST_PERIOD
                          1 .. 6 (below SELFTEST_MIN_PERIOD; 0 is legal, sweep off)
5     poisoned            COMMIT after a rejected word
4     locked              COMMIT while the output stage is forced safe (``force_safe``:
                          the fault latched, or latching at this edge)
6     limit below weight  COMMIT with shadow FAULT_LIMIT < shadow MISMATCH_WEIGHT
7     self-test busy      SELFTEST while a self-test runs or cools down, or while
                          the sweep is due (see `Comparator self-test`_); no poison
====  ==================  =============================================================

* Writes go to the shadow set and make no record. An accepted SELFTEST makes
  no config record (its result comes from the self-test).
* A word rejected with codes 1 to 3 (SELFTEST included) leaves the shadow as
  it was and poisons it. A COMMIT while poisoned is refused with code 5: the
  shadow reloads from the active set and the poison clears. DISCARD also
  reloads the shadow and clears the poison.
* A COMMIT refused with code 4 or 6 keeps the shadow for a retry and does
  not poison. A COMMIT refused with 6 while the fault is latched reports 4.
* A COMMIT that is not refused copies the whole shadow into the active set
  at the edge that applies it and sends COMMIT with the new commit count
  (20 bits, wraps). The active set changes in no other cycle, and never in
  part. The lock is ``fault`` or ``force_safe`` in the cycle before that
  edge: the latched fault, or a fault that latches at that very edge (the counter's
  new value reaches the limit, or a failed self-test check). A COMMIT
  applied at the fault-latching edge is therefore refused with code 4, and
  the latched fault keeps the safe set that was active when it latched.
  ``force_safe`` is the fault flop or a compare of the counter flops and the
  self-test check flops; it is not a function of s_cfg, so ``s_cfg_ready``
  still comes from flops only.
* READ sends READBACK with tag = ``index[6:0]`` and value = the active or
  shadow value (bank bits beyond N_PINS read 0). READ changes nothing.
* rst_sys loads both sets from RESET_SAFE_O, RESET_SAFE_OE,
  RESET_MISMATCH_WEIGHT, RESET_FAULT_LIMIT and RESET_SELFTEST_PERIOD and
  clears the poison and the commit count.

An active set committed at edge x is used by the output flops from edge x + 1
(the safe values), by the counter from edge x + 1 (W and L; that update
acts on the compare at edge x) and by the sweep from edge x + 1 (P decides
whether the sweep is due in the cycle before edge x + 1).

Pipeline and ready
------------------

As in vox_scan: a word is taken into an input register at its handshake
(edge h); at edge h + 1 it is applied and its record, if any, enters the
record register. ``s_cfg_ready = accept_enable and not record_valid and not
(input_valid and the input word makes a record)``, from flops only;
``accept_enable`` is cleared by rst_sys and set at every edge without it. A
handshake at an edge that samples rst_sys is void. Words without a record
(accepted writes, DISCARD, SELFTEST) flow at one a cycle.

Resets
======

==================  ==========================  ========================================
reset               kind                        resets
==================  ==========================  ========================================
rst_sys high        clk_sys, synchronous        out_o/out_oe (RESET_SAFE_O/OE), fault (0),
                                                fault cause (0), counter (0), stage-1
                                                flops (0), skew valid line (0),
                                                injector and check masks (0), busy
                                                and cool-down (0), sweep wait (as if
                                                a sweep started at this edge), sweep
                                                pin (0), sweep count (0), sweep
                                                failed flag (0), config
                                                sets (parameters), poison (0), commit
                                                count (0), input register, record
                                                slots and registers (empty), lost flags
                                                (0), evt_arb output (empty)
==================  ==========================  ========================================

Not reset: the skew line's data flops (the valid line covers them).

Integration requirements
========================

* Channel A must lead channel B by exactly SKEW clk_sys cycles, both on
  clk_sys. A channel pair that is off by a cycle disagrees on every change
  and will latch the fault.
* Hold rst_sys for at least one edge; the outputs are safe from the first
  edge that samples it and for SKEW edges after it.
* The outputs are flops: a stopped clk_sys freezes them at their last value
  and stops the comparison. vox_xchk does not detect it; the clk_sys monitor
  (vox_fmon) does.
* The self-test means something only if the injection stays in front of
  the comparator's XORs; merging the injection multiplexer into the XOR is
  a legal optimization that would leave pin k's XOR untested. Synthesis must
  keep the hierarchy of ``vox_xchk_pin_compare`` (keep_hierarchy, as for the
  synchronizer wrappers), and a flow that restructures logic after synthesis
  must not flatten it either. A ``keep`` on the view nets is not enough: it
  keeps the net, not its use.
* The sweep is off unless RESET_SELFTEST_PERIOD or a committed
  SELFTEST_PERIOD turns it on. Choose P so that N_PINS x P edges meet the
  system's diagnostic test interval (16 pins at P = 1000 and 400 MHz: every
  pin once in 40 us), and P >= 14 if commanded SELFTESTs must also get
  through.
* Feed ``out_o``/``out_oe`` to vox_scan's ``core_o``/``core_oe`` with the same
  N_PINS = N_BIDIR; vox_scan's own safe set then applies on a stall trip, this
  one on a disagreement or fault.

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_xchk_``. Constants are in
``rtl/vox_xchk_defs.vh``, which includes the formats common to every vox block
(``rtl/vox_defs.vh``). The common units ``vox_cfg_front`` and ``vox_evt_arb``
(``doc/vox_common.rst``) carry the prefix ``vox_``. The top level
``rtl/vox_xchk.v`` holds ports, parameter checks and instances only.

============  ==================================================================================
unit          ports (beyond clk_sys and rst_sys)
============  ==================================================================================
skew_line     SKEW, N_PINS; in a_o, a_oe; out a_dly_o, a_dly_oe, a_valid
compare       in a_dly_o, a_dly_oe, a_valid, b_o, b_oe, inject_mask, safe_o, safe_oe,
              force_safe; out out_o, out_oe (flops), mismatch_any, diff_o, diff_oe,
              stage_b_o, stage_b_oe (stage-1 flops)
bucket        in mismatch_any, diff_o, diff_oe, stage_b_o, stage_b_oe, check_mask,
              selftest_fail, weight[8], limit[16], fault_level[16] (= limit - weight);
              out force_safe (fault latched at or before this edge), fault, fault_cause[2],
              disc_count[16] (flops); m_rec valid/ready/data
pin_compare   one per pin, combinational: in view_o, view_oe, b_o, b_oe; out raw_o,
              raw_oe
              (the XORs; kept as its own hierarchy by synthesis)
selftest      in selftest_start, selftest_pin[8], sweep_period[16], diff_o, diff_oe;
              out inject_mask, check_mask (flops), selftest_fail (at the check edge),
              selftest_busy (busy or the sweep due; from flops), sweep_count[20]
              (flops); m_rec valid/ready/data
cfg_ctrl      s_cfg valid/ready/data; in fault, force_safe, fault_cause, disc_count,
              selftest_busy, sweep_count; out safe_o, safe_oe, weight, limit,
              fault_level, sweep_period (active set, flops), selftest_start,
              selftest_pin (from the input register); m_rec valid/ready/data; the
              field table, sets, commit rule and SELFTEST around one ``vox_cfg_front``
              (COMMIT_ACK 0, no word held; SELFTEST is its block command)
evt_arb       ``vox_evt_arb``, N_IN 3: s_valid/s_ready/s_data input 0 bucket, 1 self-test,
              2 config; m_evt valid/ready/data
============  ==================================================================================

Inside the block every valid/ready pair follows the usual rules: valid held
until ready, data stable while valid and not ready.

Checkers
========

Each unit and the top level has a bound SystemVerilog checker in
``rtl/checkers/`` (``rtl/vox_xchk_checkers.f``), compiled into every
simulation with ``--assert`` and never synthesized:

* the skew line delays by exactly SKEW edges and its valid line fills in
  SKEW edges;
* an output pin equals B's value only after an agreeing valid compare (or a
  hold), and is safe after every disagreement, invalid compare and while
  ``fault``;
* the counter steps exactly by +W, -1, saturation or floor; ``fault`` rises
  exactly at the edge whose new count reaches L (or a failed check) and
  never falls without rst_sys; one FAULT record per latch;
* one injection at a time per edge, never onto an output, never into the
  counter; check edge exactly one after the injection; no start while busy,
  never a commanded and a sweep start at one edge, at most one injection in
  SELFTEST_MIN_PERIOD edges; the check judges the injected pin's flags only;
  the sweep starts exactly when due and free, on the sweep pin, which steps
  0 .. N_PINS - 1; one SWEEP record per completed sweep, with the count;
* the counter counts exactly ``disc_seen`` (``mismatch_any`` or a stage-1
  flag outside the check mask);
* the active set changes only whole and in a commit cycle, never while
  ``fault`` or ``force_safe``; FAULT_LIMIT >= MISMATCH_WEIGHT >= 1 in the active set;
* valid/ready rules on s_cfg, m_evt and the internal record streams; fixed
  priority; record types from their own sources only.

Test plan and coverage
======================

``make coverage-vox_xchk`` builds every unit test and every top-level
scenario and set (first seed) a second time with Verilator's coverage
counters and the cover module ``rtl/checkers/vox_xchk_cover.sv``, merges the
runs and reads the counts of each RTL file of ``rtl/vox_xchk.f``, counted as
vox_scan's specification describes (a branch is one arm of an ``if``, an
``else if`` chain, a ``case`` or a ``?:``). Targets: 90 % of lines and of
branches per file and overall, every cover point below hit; exclusions, each
with its reason, in ``tests/coverage_exclusions_vox_xchk.txt``.

================  ===================================================================
unit              cover points
================  ===================================================================
top               every record type with lost 0 (MISMATCH, FAULT and SELFTEST_PASS
                  also with lost 1); FAULT by the limit and by a self-test; a pass
                  with another pin flagged; a failed sweep check and a failed
                  commanded self-test; a SWEEP with its failure tag; READ of the
                  sweep count; the fault latched; every reject code 1 to 7
compare           an injected pin's hold across a change; an invalid compare while
                  the channels disagree; force_safe over an injection; several pins
                  disagreeing
bucket            a latch by both causes at one edge; a latch on a decrementing
                  edge; the counter saturated; a MISMATCH dropped; MISMATCH with
                  more pins; a disagreement counted beside an injection
selftest          a commanded start; a sweep start; the sweep due while busy; a
                  completed sweep; a failed sweep check; a result and a SWEEP at
                  one edge; a result and a SWEEP dropped; the wait saturated
skew line         the valid line rising
================  ===================================================================

Formal proofs
=============

``make formal-vox_xchk`` runs SymbiYosys on ``formal/xchk_<unit>.sby`` with
``formal/xchk_<unit>_props.sv``; every task must end in a complete proof
(abc pdr, or smtbmc k-induction for cfg_ctrl), an undecided one fails. The
same properties run as concurrent SVA in ``rtl/checkers/vox_xchk_props_chk.sv``
in every simulation.

=================  ============================  =============================================
task               configuration                 property
=================  ============================  =============================================
xchk_compare       3 and 1 pins                  an output pin follows B only after an agreeing
                                                 valid compare; safe after a disagreement
xchk_bucket        3 pins                        step +W / -1, floor 0, saturation, the fault
                                                 rising exactly at the limit, sticky, one FAULT
                                                 record
xchk_selftest      3 and 1 pins                  the check judges the injected pin only, one
                                                 edge after the injection; at least 7 edges
                                                 between injections
xchk_core          2 pins SKEW 2, 1 pin SKEW 0   outputs the safe set at every edge from the
                                                 latching edge until rst_sys; follow-B through
                                                 the real skew line
xchk_cfg_ctrl      16 and 20 pins                the active set changes only at a COMMIT, whole;
                                                 a refused COMMIT changes nothing; locked
                                                 COMMITs refused; the active set legal
=================  ============================  =============================================

Not proved: the whole top level, the record slots and lost flags, and the
sweep schedule (simulation only); metastability is not modelled.
