=====================================================
vox_xchk: two-out-of-two cross-checker
=====================================================

vox_xchk sits between two redundant channels, A and B, that compute the same
safety outputs, and the pins (typically vox_scan's ``core_o``/``core_oe``). An
output pin follows the channels only while both agree on it; a pin on which
they disagree takes its configured safe value and enable on the next clock
edge, before any fault is declared. A leaky-bucket discrepancy counter decides
when disagreement is a fault; the fault latch then puts every pin in its safe
state until rst_sys. A comparator self-test proves, on command, that the
comparator sees a disagreement on a chosen pin. The block runs on clk_sys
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
                                     ^  |               |  |  (counter, latch)
                       start, pin    |  +--rec--+   rec-+  +--count, cause
                                     |          v          v          |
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

Discrepancy counter and fault latch
===================================

A 16-bit counter *C* (reset 0) with the active MISMATCH_WEIGHT *W* (1 ..
255) and FAULT_LIMIT *L* (1 .. 65535, L >= W). At edge n + 1, from the
stage-1 ``mismatch_any`` of the compare at edge n:

=====================  ============================================
mismatch_any           C after edge n + 1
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

A SELFTEST word (index 0x42, value = pin number *k*) that is accepted at
handshake edge h (see `Pipeline and ready`_) runs:

=========  =====================================================================
edge       what happens
=========  =====================================================================
h + 1      the word is applied: the injector loads a one-hot mask for pin k
h + 2      the compare at h + 2 sees A's o and oe of pin k inverted from B's:
           (``a_o[k]``, ``a_oe[k]``) := (not ``b_o[k]``, not ``b_oe[k]``). The
           output flops of pin k hold; ``mismatch_any`` leaves pin k out; the
           stage-1 flags load pin k's injected flags and the real flags of the
           other pins (0 for an invalid compare)
h + 3      check: **pass** if ``diff_o[k]`` and ``diff_oe[k]`` are 1 and no
           other pin's ``diff_o`` or ``diff_oe`` is 1; else **fail**. The
           SELFTEST_PASS or SELFTEST_FAIL record enters the self-test slot. On
           fail the fault latches at h + 3 (cause bit 1)
=========  =====================================================================

* The injection reaches only the comparator's view. No output changes
  because of it (pin k holds for that one edge, unless the fault latches),
  and the counter never sees pin k at edge h + 2.
* A real disagreement on another pin at edge h + 2 fails the self-test: the
  check cannot tell it from an injection that reached the wrong pin, and
  failing is the safe reading. That disagreement also counts in the counter
  as usual. Run the self-test while the channels agree.
* A real disagreement on pin k at edge h + 2 is not seen (the injection
  replaces A's view of pin k for that edge), and pin k holds its output from
  edge h + 1. This is the self-test's one-edge blind spot.
* Rate bound: the self-test is *busy* from the apply edge h + 1 to
  SELFTEST_COOLDOWN = 4 edges after its check edge (through edge h + 7). A
  SELFTEST applied while busy is refused: CFG_ERROR with code 7 (self-test
  busy), tag 0x42, no injection, no poison (the word is well formed; the
  shadow is untouched). So the next injection is at edge h + 9 at the
  earliest: at most one injected compare in every SELFTEST_PERIOD = 7 edges,
  and every pin is compared at at least 6 of every 7 edges, whatever
  s_cfg carries. A real disagreement on pin k therefore still reaches the
  counter (at weight W per compare, at least 6 compares in 7) and the
  output stage. A SELFTEST is also run while the fault is latched (its
  record still tells whether the comparator works).

Covered: the pin-number decode, pin k's view multiplexer selecting the
injected value, pin k's two comparator XORs producing 1, the flag gating,
pin k's flag flops, the check logic, and (while the other pins agree) the
absence of crosstalk from the injection into any other pin's flag. Not
covered: the view multiplexer's A path and the XORs producing 0 for equal
inputs (ordinary operation shows that every cycle), the OR reduction into
``mismatch_any``, the counter, the fault latch and pin k's output
multiplexer (the hold overrides it).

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
====  =============  ==========  ===============  ==============================

MISMATCH (first disagreement) is made at edge n + 1 for the compare at edge
n when ``mismatch_any`` is 1, C is 0 before edge n + 1 and the fault is not
latched: the first disagreeing compare after the counter was empty. It
describes the lowest-numbered disagreeing pin *p* (the injected pin left
out):

========  ===========================================================
value     MISMATCH
========  ===========================================================
[0]       o differs (``diff_o[p]``)
[1]       oe differs (``diff_oe[p]``)
[2]       A's o, as compared (after the skew line)
[3]       A's oe, as compared
[4]       B's o
[5]       B's oe
[6]       another pin also disagrees at this compare
[7]       0
[15:8]    pin p (all 8 bits; the tag holds bits 6:0)
[19:16]   0
========  ===========================================================

FAULT tag: bit 0 = the counter reached FAULT_LIMIT, bit 1 = a self-test
failed (both may be set), bits 6:2 = 0. FAULT value bits [19:16] are 0. One
FAULT record is made per fault latch, that is at most one per rst_sys.

SELFTEST_PASS and SELFTEST_FAIL have one layout (a pass is exactly
``[2:0]`` = 011):

========  ===========================================================
value     SELFTEST_PASS / SELFTEST_FAIL
========  ===========================================================
[0]       ``diff_o[k]`` seen at the check
[1]       ``diff_oe[k]`` seen at the check
[2]       another pin's ``diff_o`` or ``diff_oe`` seen at the check
[7:3]     0
[15:8]    pin k
[19:16]   0
========  ===========================================================

Record path
-----------

* **bucket** holds one MISMATCH slot and one FAULT slot; when both are full
  the MISMATCH record, always the older, is offered first. **selftest**
  holds one slot. **cfg** holds one record register and never drops: it
  holds ``s_cfg_ready`` low instead (as in vox_scan).
* A slot whose record evt_arb takes at an edge is free for a new record at
  that same edge. A new MISMATCH or self-test record that finds its slot
  full is dropped and sets its source's sticky lost flag; the next record
  that enters a slot of that source (bucket: MISMATCH or FAULT; selftest)
  carries ``lost = 1`` and clears the flag. The FAULT slot is written once
  per rst_sys and so never drops. At the latching edge the MISMATCH of the
  same edge, if any, counts as the older: it takes a pending lost flag if it
  enters its slot, and if it is dropped the FAULT record carries lost = 1.
  Config records carry lost = 0.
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
0x30               STATUS (read only)                see below   READ only
0x31               commit count (read only)          [19:0]      READ only
0x32               counter C (read only)             [15:0]      READ only
0x40               COMMIT                            0           -
0x41               DISCARD: shadow <- active         0           -
0x42               SELFTEST of pin k                 [7:0] = k   k < N_PINS
0x80 + field       READ of the active value          0           any field 0x00 .. 0x32 above
0xC0 + field       READ of the shadow value          0           any field 0x00 .. 0x21 above
=================  ================================  ==========  =========================

The safe set (both bank groups), MISMATCH_WEIGHT and FAULT_LIMIT are one
shadow set. A write to 0x30 .. 0x32 is a bad index; a shadow READ of them
(0xF0 .. 0xF2) is a bad index. Bits of a bank word that name pins at or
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

STATUS and the two counts are sampled in the cycle before the edge that
applies the READ (edge h + 1). The commit count is that of the last COMMIT
record (0 after rst_sys).

Checks, in this order; the first that fails gives the word's error code:

====  ==================  =============================================================
code  name                cause
====  ==================  =============================================================
1     bad index           unknown index, bank beyond N_PINS, READ of an unknown field,
                          write of a read-only field, shadow READ of a read-only field
2     bad value           nonzero bits outside the field (COMMIT, DISCARD, READ: any
                          bit); SELFTEST with bits [23:8] set or k >= N_PINS
3     value below min.    MISMATCH_WEIGHT = 0 or FAULT_LIMIT = 0
5     poisoned            COMMIT after a rejected word
4     locked              COMMIT while the output stage is forced safe (``force_safe``:
                          the fault latched, or latching at this edge)
6     limit below weight  COMMIT with shadow FAULT_LIMIT < shadow MISMATCH_WEIGHT
7     self-test busy      SELFTEST while a self-test runs or cools down (see
                          `Comparator self-test`_); no poison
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
  RESET_MISMATCH_WEIGHT and RESET_FAULT_LIMIT and clears the poison and
  the commit count.

An active set committed at edge x is used by the output flops from edge x + 1
(the safe values) and by the counter from edge x + 1 (W and L; that update
acts on the compare at edge x).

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
                                                injector and check masks (0), config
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
* Feed ``out_o``/``out_oe`` to vox_scan's ``core_o``/``core_oe`` with the same
  N_PINS = N_BIDIR; vox_scan's own safe set then applies on a stall trip, this
  one on a disagreement or fault.

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_xchk_``. Constants are in
``rtl/vox_xchk_defs.vh``, which includes the formats common to every vox block
(``rtl/vox_defs.vh``). The top level ``rtl/vox_xchk.v`` holds ports,
parameter checks and instances only.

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
selftest      in selftest_start, selftest_pin[8], diff_o, diff_oe; out inject_mask,
              check_mask (flops), selftest_fail (at the check edge), selftest_busy
              (from flops); m_rec valid/ready/data
cfg_ctrl      s_cfg valid/ready/data; in fault, force_safe, fault_cause, disc_count,
              selftest_busy; out safe_o, safe_oe, weight, limit, fault_level (active
              set, flops), selftest_start,
              selftest_pin (from the input register); m_rec valid/ready/data
evt_arb       s_bucket, s_selftest, s_cfg_rec valid/ready/data; m_evt valid/ready/data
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
  counter; check edge exactly one after the injection; no start while busy
  and at most one injection in SELFTEST_PERIOD edges;
* the active set changes only whole and in a commit cycle, never while
  ``fault`` or ``force_safe``; FAULT_LIMIT >= MISMATCH_WEIGHT >= 1 in the active set;
* valid/ready rules on s_cfg, m_evt and the internal record streams; fixed
  priority; record types from their own sources only.
