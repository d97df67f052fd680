=========================================================
vox_fmon: clk_sys frequency and loss-of-clock monitor
=========================================================

vox_fmon measures clk_sys against an independent reference clock, clk_ref,
and raises ``fault`` when clk_sys runs too slow, too fast or not at all. It
exists because vox_scan's stall guard counts clk_sys cycles: its threshold
means the intended time only while clk_sys runs at its nominal frequency, and
a stopped clk_sys leaves the guard blind (vox_scan specification,
Integration requirements).

The decision lives in the reference domain. clk_ref cuts time into windows;
clk_sys counts its own cycles between window boundaries and returns each count
as one bundle through a request/acknowledge handshake; the reference domain
judges the count against two limits and times out a count that does not come.
``fault`` is a clk_ref flop, sticky, fail-safe (1 from rst_ref until a judged
in-range window and an accepted CLEAR), and works with clk_sys stopped.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

        clk_ref domain (rst_ref)                 |     clk_sys domain (rst_sys)
                                                 |
   +-------------------------------+             |
   | verdict                       | boundary    |    +-------------+
   |  window counter --------------|--index======|===>| counter     |
   |  timeout counter              |             |    |  cycle count|
   |  verdict FSM, fault ----------|--> fault    |    |  snapshot   |
   |  settings (active, judged)    |             |    +------+------+
   |                               |<==count bundle (bundle_sync)==+ 23 bits
   |                               |<==command bundle (bundle_sync)==+ 74 bits
   |                               |             |                 |
   |  records -> FIFO write        |--fault, in_range, stale,======|==> cfg_ctrl <== s_cfg
   |                               |  self-test count (Gray)       |
   +---------------+---------------+             |                 |     |  fault_sys
                   |                             |                 |     v
                   +--> record FIFO (4, Gray) ===|===========> evt_arb <--+ config records
                        vox_async_fifo           |                 |
                                                 |                 +--> m_evt

``==>`` marks a clock-domain crossing; each is listed in `Clock-domain
crossings`_. The command bundle carries COMMIT (a whole settings set), CLEAR
and SELFTEST from cfg_ctrl to the reference domain; the count bundle carries
each window's count from the counter (`Bundle handshake
(vox_bundle_sync)`_). Every record made in the reference
domain (verdicts, CLEAR, SELFTEST, a refused CLEAR, RESTART) reaches m_evt
through the record FIFO; COMMIT, CFG_ERROR and READBACK records of cfg_ctrl
join in evt_arb.

Ports
=====

=================  ====  =====  ========  ==================================================
port               dir   width  domain    reset value / notes
=================  ====  =====  ========  ==================================================
clk_ref            in    1      clk_ref   reference clock (independent oscillator)
rst_ref            in    1      clk_ref   synchronous, active high, held >= 4 clk_ref cycles
clk_sys            in    1      clk_sys   monitored clock
rst_sys            in    1      clk_sys   synchronous, active high, held >= 4 clk_sys cycles
fault              out   1      clk_ref   1 (rst_ref); the safety output: flop, sticky
fault_sys          out   1      clk_sys   ``fault`` through a 2-flop synchronizer (not reset)
s_cfg_valid        in    1      clk_sys   config word valid
s_cfg_ready        out   1      clk_sys   0 from the first edge that samples rst_sys to one
                                          cycle after release
s_cfg_data         in    32     clk_sys   config word
m_evt_valid        out   1      clk_sys   0 (rst_sys)
m_evt_ready        in    1      clk_sys   record sink ready
m_evt_data         out   32     clk_sys   event record, held while valid
=================  ====  =====  ========  ==================================================

``fault_sys`` follows ``fault`` two or three clk_sys edges later, through
rst_sys as well, and is meaningful from the third clk_sys edge after clk_sys
starts. It is for interrupts and software; the safety path uses ``fault``.

Parameters
==========

================  =======  ===================================  =============================
parameter         default  legal range                          elaboration check
================  =======  ===================================  =============================
WINDOW            250      RESP_TIMEOUT + 8 .. WINDOW_MAX       yes
LOW_LIMIT         3800     1 .. HIGH_LIMIT - 1                  yes
HIGH_LIMIT        4200     LOW_LIMIT + 1 .. 2^20 - 2            yes
RESP_TIMEOUT      16       8 .. 255                             yes
SYS_PER_REF       16       1 .. 65535                           yes
SELFTEST_PERIOD   0        0 .. 65535                           yes
================  =======  ===================================  =============================

* WINDOW is the window length in clk_ref cycles, RESP_TIMEOUT the time in
  clk_ref cycles a count may take to arrive after its window ended.
  SYS_PER_REF is the nominal number of clk_sys cycles per clk_ref cycle; it is
  used only to bound WINDOW (and in the elaboration checks): the block never
  relies on the nominal frequency otherwise.
* ``WINDOW_MAX = min(65535, floor((2^20 - 2) / SYS_PER_REF))``: the expected
  count ``E = WINDOW x SYS_PER_REF`` must fit below the saturated count
  2^20 - 1 (65535 at the default ratio).
* The reset set must be consistent: ``LOW_LIMIT < WINDOW x SYS_PER_REF <
  HIGH_LIMIT`` (checked at elaboration only; see `Configuration (s_cfg)`_).
* ``WINDOW >= RESP_TIMEOUT + 8`` makes every window's count judged (or timed
  out) before the next boundary: the verdict FSM spends at most
  RESP_TIMEOUT + 2 cycles outside RUN after a boundary.
* SELFTEST_PERIOD is the reset value of the config field of that name: a
  self-test every SELFTEST_PERIOD judged windows, 0 for none (see
  `Self-test`_).
* The defaults assume a 25 MHz reference and a 400 MHz clk_sys: a window is
  10 us, the expected count 4000, the limits +/-5 %, the timeout 640 ns.

An illegal setting instances a module named after the broken rule
(``vox_fmon_param_error_...``), which stops elaboration in every tool.

Fixed sizes: the count is 20 bits and saturates at 2^20 - 1 (``COUNT_MAX``);
the record FIFO has 4 entries.

Measurement
===========

Window generator (clk_ref). A down-counter is loaded with ``W - 1`` (W the
active WINDOW) under rst_ref and at every *boundary edge*, the clk_ref edge
at which it reads 0. The first boundary edge is the W-th edge after the last
edge that samples rst_ref; later ones follow every W edges (W as active when
the window started). At a boundary edge the 2-bit *window index* flops step
to the next Gray code (00, 01, 11, 10, 00, ...); rst_ref loads 00. Window
*k* is the W clk_ref cycles that end at boundary edge B_k; its index is the
value after B_k.

Counter (clk_sys). Each index bit enters clk_sys through its own
``vox_sync_bit`` (2 flops, not reset); since one bit changes per boundary and
boundaries are at least 16 clk_ref cycles apart, the two synchronizers give
either the old or the new index, never a mix. A change detector (2 more flops
that follow the synchronizers on every edge, rst_sys included) compares the
synchronized index with its value at the previous edge. A change is a
*boundary pulse*, one cycle long; it is a *single step* if the new index is
the Gray successor of the previous one. A 20-bit cycle counter is loaded with 1 at the edge that ends a
pulse cycle and otherwise counts up, saturating at COUNT_MAX, so during the
pulse cycle of boundary k it holds ``c_k = S_k - S_(k-1)``, the clk_sys edges
between the two synchronizer changes. At the edge that ends the pulse cycle the
snapshot slot takes the *count word* if the slot is empty or is being emptied
at that edge; else the count is dropped and the reference domain times it out:

========  ===================================================================
bits      count word (23 bits, count bundle)
========  ===================================================================
[19:0]    c_k, saturating at COUNT_MAX
[21:20]   window index: the synchronized index after this boundary
[22]      complete: a boundary pulse was seen since rst_sys before this one,
          and this pulse is a single step (no boundary was missed)
========  ===================================================================

The slot offers the word to the count bundle; the bundle takes it on the
next edge if idle. ``latest_count`` and ``latest_complete`` (for READ) take
the word's count and complete fields at the same edge, whether or not the
slot takes the word.

Error bounds. Let E be the expected count (window length over the clk_sys
period, not necessarily whole). The clk_sys edges between two boundary edges
number floor(E) or ceil(E), exactly E if E is whole. Each synchronizer change
comes one or two edges after its boundary (late capture when the index moves
inside a setup window, or metastability resolving the old way), which adds
-1, 0 or +1. So

* without jitter: ``floor(E) - 1 <= c_k <= ceil(E) + 1``;
* with jitter, *j* being the largest displacement of a window end from its
  ideal position (clk_sys edge jitter and reference jitter together, in
  clk_sys periods): ``floor(E - 2j) - 1 <= c_k <= ceil(E + 2j) + 1``.

With ``j < 0.5``, a clk_sys whose E lies at least 2 inside both limits
(``LOW + 2 <= E <= HIGH - 2``) always reads ``LOW <= c_k <= HIGH``: no fault,
at any phase. Without jitter, a clk_sys whose E lies at least 2 outside a limit
(``E <= LOW - 2`` or ``E >= HIGH + 2``) always reads outside it; with
``j < 0.5`` the margin needed outside is 3. Between these bands either verdict
may come.

No aliasing. The count is made in clk_sys by a binary counter of clk_sys's own
edges; no clk_sys-derived signal is sampled by clk_ref. A clk_sys that is far
too fast gives a large count, saturating at COUNT_MAX > HIGH, never a wrapped
small one; HIGH_LIMIT <= 2^20 - 2 makes a saturated count a HIGH verdict. Only
the window index is sampled, and it steps once per window (at least
RESP_TIMEOUT + 8 = 16 clk_ref cycles). A clk_sys too slow to answer within
RESP_TIMEOUT (see `Latency budget`_) is reported as LOSS. A clk_sys so slow
that it misses boundaries (two or more index steps between two of its
synchronizer samples) must never have a count judged, at any frequency; two
rules together guarantee it, with T_s the clk_sys period and W T_r the
window:

* *Step rule* (clk_sys). A pulse that is not a single step makes an
  incomplete word, never judged. Two steps between samples need
  T_s > W T_r / 2 (allowing one edge of synchronizer resolution); the 2-bit
  index shows them as a change of 2 or 3 steps, which is not a single step,
  unless the index moved 4 or more steps, which needs T_s > 2 W T_r less one
  edge.
* *Chain rule* (clk_ref). A count is judged only if the window before it was
  answered too: a count word was accepted in the wait of the previous
  boundary. Two words accepted at consecutive boundaries come at most
  W + RESP_TIMEOUT < 2 W clk_ref cycles apart, while two count words of one
  clk_sys need at least 6 of its edges between their sends (the bundle's
  acknowledge has to cross to clk_sys, the request return to 0 and the
  acknowledge's fall cross again before the next send: 2, then at least 4
  clk_sys edges), so at least 6 T_s.
  A clk_sys with T_s > W T_r / 3, which includes every clk_sys that can
  move the index by 4 or more steps unseen, can never have a count judged.

Every clk_sys that misses a boundary is therefore caught by at least one
rule: its windows time out (LOSS) or its counts are not judged, and the
in-range flag that allows CLEAR is never set by such a count. A clk_sys that
misses no boundary counts every window within the error bounds above.

Response matching. The reference domain accepts a count word only in WAIT
(after a boundary, before the timeout) and only if its window index equals
the current index; any other word is acknowledged and discarded. A count
word is *judged* only if it is complete, its window began after rst_ref (the
window that ends at the first boundary after rst_ref started before it, and
is never judged) and the previous window was answered (chain rule). After
rst_ref, after a LOSS and after a count dropped at the snapshot slot, the
next window's count is therefore not judged; the one after it is. A count
word that is accepted but not judged ends the wait without a verdict.

A clk_sys that stops in the one cycle between the snapshot slot and the
bundle leaves its word in the slot; when clk_sys resumes the word is sent.
The stop timed out at least the window before the one whose wait may accept
that word, so the chain rule keeps it from being judged.

Verdict FSM
===========

The verdict unit (clk_ref) holds the FSM, the window and timeout counters, the
settings, ``fault`` and the record writer. States (3-bit codes):

===========  ====  =================================================================
state        code  meaning
===========  ====  =================================================================
INIT         0     under rst_ref and for the one cycle after it
RUN          1     window running, no count awaited
WAIT         2     a boundary passed, its count awaited (timeout counter runs)
JUDGE        3     a judged count is compared with the limits of its window
SELFTEST     4     the same count is compared with the limits swapped
===========  ====  =================================================================

::

      rst_ref
         |
         v
     +------+  RESTART  +-----+  boundary  +------+  word judged  +-------+
     | INIT |---------->| RUN |----------->| WAIT |-------------->| JUDGE |
     +------+           +-----+            +------+               +-------+
                         ^ ^ ^   word not judged |  |                 |  |
                         | | +-------------------+  | timeout: LOSS   |  | self-test
                         | +------------------------+                 |  | armed
                         +--------------------------------------------+  v
                         |                not armed               +----------+
                         +----------------------------------------| SELFTEST |
                                                                  +----------+

Per edge, by state (W, RT: the active WINDOW and RESP_TIMEOUT; *judged
limits* are the LOW/HIGH pair that was active while the window ran):

* INIT -> RUN, writing a RESTART record.
* RUN: at a boundary edge -> WAIT, the timeout counter loads RT - 1, the
  judged limits load the active pair, the chain flag takes the answered flag
  (a count word was accepted in the previous boundary's wait) and the
  answered flag clears, and a waiting COMMIT is applied (see below). A CLEAR
  or SELFTEST command is taken in RUN only.
* WAIT, at edge B + i (i = 1 .. RT): an acceptable count word present in the
  cycle before the edge is taken and sets the answered flag; if it is judged the count is registered and
  the FSM goes to JUDGE, else to RUN. If none is taken and the timeout counter
  reads 0 (edge B + RT), the FSM goes to RUN with a LOSS verdict: ``fault``
  <- 1, LOSS record, in-range flag <- 0.
* JUDGE: ``below = count < LOW``, ``above = count > HIGH`` (judged limits).
  Either sets ``fault`` and writes a LOW (below) or HIGH (above) record; the
  in-range flag <- not (below or above); the count becomes the *judged count*;
  ``below`` and ``above`` are kept for the self-test. Next SELFTEST if a
  self-test is armed or the periodic self-test is due, else RUN (see
  `Self-test`_).
* SELFTEST: the same two comparators with the judged limits swapped
  (``below' = count < HIGH``, ``above' = count > LOW``), each checked
  against its expected value (see `Self-test`_). A SELFTEST record carries
  both and the fail bit; a fail sets ``fault`` and clears the in-range flag.
  Disarms, counts the self-test, restarts the period count; next RUN.

The window index, the window counter and the FSM never stop while rst_ref
is low: a boundary always finds the FSM in RUN (WINDOW >= RESP_TIMEOUT + 8).
A state code of 5 to 7 (an upset) sets ``fault``, clears the in-range flag and
returns to RUN.

``fault`` rises at the edge of a LOSS, LOW or HIGH verdict, a failed
self-test or an illegal state and stays high. rst_ref sets it (fail-safe: a
stuck or pulsed rst_ref never shows "no fault"). Only an accepted CLEAR
lowers it, and CLEAR is accepted only while the in-range flag is set, which
rst_ref clears and only a judged in-range window sets. So ``fault`` is 0
only after a judged in-range window and an accepted CLEAR since the last
rst_ref, and software must CLEAR once after every rst_ref (at power-up
too). Nothing in clk_sys can lower it except through CLEAR.

Out-of-range windows give a record each, as long as they last; in-range
windows give none.

CLEAR
-----

CLEAR is taken in RUN. If the in-range flag is set (the latest judged window
was in range and no LOSS or failed self-test came after it), ``fault`` <- 0 and
a CLEAR record with the judged count is written. Otherwise ``fault`` is left
as it is and a CFG_ERROR record with code 7 (clear refused) is written. A CLEAR
while ``fault`` is 0 behaves the same. Windows that were not judged (partial)
do not change the in-range flag.

Self-test
---------

A self-test runs in the SELFTEST cycle after a judged window's JUDGE. That
window is judged normally first, so the monitor is never blind while
testing, and its count is then compared again with the limits swapped. Each
swapped compare must give its *expected* value, worked out without the two
comparators under test: from two equality compares of the count with the
judged limits (gates outside ``vox_fmon_limit_compare``) and the ``below``
and ``above`` kept from JUDGE:

* expected ``below'`` = not (count = HIGH or ``above``);
* expected ``above'`` = not (count = LOW or ``below``).

================================  ==========  ==========  ===================================
judged count                      ``below'``  ``above'``  why
================================  ==========  ==========  ===================================
below LOW (a LOW verdict)         1           0           count < LOW < HIGH
equal to LOW                      1           0           on a limit: not above LOW
strictly between LOW and HIGH     1           1           both swapped compares true
equal to HIGH                     0           1           on a limit: not below HIGH
above HIGH (a HIGH verdict)       0           1           count > HIGH > LOW
================================  ==========  ==========  ===================================

The self-test *fails* if either swapped compare differs from its expected
value: ``fault`` <- 1, the in-range flag <- 0, and the SELFTEST record has
the fail bit with both compares in its tag. So a comparator stuck at "not
below" or at "not above" fails the self-test of any count strictly between
the limits, which is where a clk_sys in range sits; a count on a limit
checks only the compare that must be true there and the one that must be
false. A self-test never changes the judgement of its window: the LOW or
HIGH verdict (or none) was made in JUDGE.

Two ways arm it, and one self-test serves both:

* *Commanded*: SELFTEST (0x43) arms it; the next judged window runs it (LOSS
  and partial windows leave it armed; a second SELFTEST while armed changes
  nothing).
* *Periodic*: the active SELFTEST_PERIOD (a config field, committed with the
  set; reset value the parameter) counts judged windows. A *period count*
  (16 bits) starts at 0 under rst_ref; at every JUDGE that runs no self-test
  it increments, and a JUDGE finds the periodic self-test *due* when the
  active SELFTEST_PERIOD is not 0 and the period count is at least
  SELFTEST_PERIOD - 1. SELFTEST_PERIOD 0 turns it off (the count holds).

A window runs one self-test if it is armed or due or both, with one SELFTEST
record; the self-test disarms and restarts the period count at 0, whichever
asked for it. So at most SELFTEST_PERIOD judged windows pass without a
self-test while the period is set, a commanded self-test counts as the
periodic one, and a commanded SELFTEST is confirmed by the next SELFTEST
record whatever its origin. The records of the two are the same. An 8-bit
*self-test count* (Gray coded, wraps; 0 under rst_ref) increments at every
SELFTEST cycle; cfg_ctrl reads it in STATUS.

Covered: both magnitude comparators (a single output stuck either way) and
their operand path from the judged limits and the registered count, the
verdict decode, the fault set path of a failed self-test, and the record
path to m_evt. That the self-test exercises
the very gates that judge relies on the comparators being one instance of
``vox_fmon_limit_compare`` (the swap multiplexer sits in front of it) whose
hierarchy synthesis keeps: without keep_hierarchy on that module, synthesis
may legally build the swapped and unswapped comparisons as separate gates,
and the self-test would then test gates that do not judge. See `Integration
requirements`_. Not covered: the clk_sys cycle
counter and its snapshot, the synchronizers and the bundle crossings, the
window and timeout counters (LOSS), the ``fault`` flop's clear path and the
``fault``/``fault_sys`` outputs themselves (a passing self-test does not touch
``fault``), and the two equality compares that give the expected values (a
stuck one either fails a self-test falsely or, only together with a fault
of a comparator, hides it).

Settings and COMMIT
-------------------

The reference domain holds the *active* set (LOW, HIGH, WINDOW,
SELFTEST_PERIOD) and the judged limits. A COMMIT (or resync, see `Resets`_) command waits in the command
bundle until the next boundary edge in RUN; there the active set takes the
bundle's set whole if the set keeps the settings rules (1 <= LOW < HIGH <=
2^20 - 2, RESP_TIMEOUT + 8 <= WINDOW <= WINDOW_MAX; any SELFTEST_PERIOD), the
window that starts at that edge runs with the new WINDOW, and it is judged
with the new limits; the new SELFTEST_PERIOD applies from the JUDGE that
follows (the window that ends at that edge is the first it counts, and
the period count is kept). The window that ends at that
edge is judged with the old limits (the judged limits load the old active
pair at the same edge). No window is judged by a mix. The same edge
acknowledges the bundle and clears the *settings stale* flag. A set that
breaks the rules (cfg_ctrl never sends one; only an upset or a power-up
word could) is acknowledged and ignored: the active set and the stale flag
stay as they are, so cfg_ctrl resends its own set as a resync.

Configuration (s_cfg)
=====================

Word: ``s_cfg_data[31:24]`` index, ``[23:0]`` value. Index bit 7 set is a READ
of field ``index[5:0]``; in a READ, bit 6 selects the shadow set. The formats,
COMMIT, DISCARD and codes 1 to 5 are those common to every vox block.

==========  =======================================  ==========  =============================
index       field                                    value bits  write rule
==========  =======================================  ==========  =============================
0x00        LOW_LIMIT                                [19:0]      >= 1
0x01        HIGH_LIMIT                               [19:0]      <= 2^20 - 2
0x02        WINDOW                                   [15:0]      RESP_TIMEOUT + 8 .. WINDOW_MAX
0x03        SELFTEST_PERIOD (judged windows, 0 off)  [15:0]      any
0x10        STATUS (read only)                       see below   READ only
0x11        latest count (read only)                 [19:0]      READ only
0x12        commit count (read only)                 [19:0]      READ only
0x40        COMMIT: shadow -> reference domain       0           -
0x41        DISCARD: shadow <- active                0           -
0x42        CLEAR: drop ``fault`` if in range        0           -
0x43        SELFTEST: arm the self-test              0           -
0x80 + f    READ of the active value                 0           f in 0x00..0x03, 0x10..0x12
0xC0 + f    READ of the shadow value                 0           f in 0x00..0x03
==========  =======================================  ==========  =============================

A write to 0x10 .. 0x12 and a shadow READ of them (0xD0 .. 0xD2) are bad
indices; all indices not listed are unknown. STATUS and the latest count are
sampled in the cycle the READ is applied:

========  =====================================================================
STATUS    meaning
========  =====================================================================
[0]       ``fault_sys``
[1]       in-range flag of the reference domain (synchronized level)
[2]       the shadow is poisoned
[3]       busy: the command bundle is not idle, a resync is pending (after
          rst_sys, or from the edge after one falls due), or a COMMIT waits
          for its record
[4]       ``latest_complete``: the latest count word was complete
[5]       settings stale: the reference domain runs the parameter set after
          rst_ref and has not yet taken a resync (synchronized level)
[13:6]    self-test count: self-tests run (commanded and periodic) since
          rst_ref, modulo 256; the reference domain's Gray count through a
          ``vox_sync_bit`` per bit, decoded to binary
[19:14]   0
========  =====================================================================

The latest count is the counter's ``latest_count``: the most recent c_k seen
in clk_sys (0 after rst_sys), whether or not the reference domain judged it.
The commit count is the value of the last COMMIT record (0 after rst_sys).
The *active* values cfg_ctrl reads back are the last committed set: the
reference domain runs it from the boundary that takes it, which is when the
COMMIT record is sent (for a COMMIT dropped by rst_ref the record comes
first).

Checks, in this order; the first that fails gives the word's code:

====  =================  ==================================================================
code  name               cause
====  =================  ==================================================================
1     bad index          unknown index, write of a read-only field, shadow READ of one
2     bad value          nonzero bits outside the field (commands and READ: any bit); a
                         HIGH_LIMIT of 2^20 - 1; a WINDOW above WINDOW_MAX; a
                         SELFTEST_PERIOD above 65535
3     below minimum      LOW_LIMIT 0; WINDOW below RESP_TIMEOUT + 8
5     poisoned           COMMIT after a rejected word
6     limits crossed     COMMIT of a shadow with LOW_LIMIT >= HIGH_LIMIT
7     clear refused      CLEAR while the latest judged window was not in range (reference
                         domain, through the record FIFO)
====  =================  ==================================================================

Code 4 (locked) is common but never produced by vox_fmon: nothing locks the
settings.

* Writes go to the shadow set and make no record.
* A word rejected with codes 1 to 3 leaves the shadow as it was and poisons
  it (commands too). COMMIT while poisoned: code 5, the shadow reloads from the
  active set, the poison clears. DISCARD reloads the shadow and clears the
  poison. COMMIT with crossed limits: code 6, the shadow is kept for a
  correction, no poison.
* An accepted COMMIT copies the shadow into the active set at once (READ of
  the active set returns it from then on) and sends it through the command
  bundle. When the bundle is acknowledged (the boundary edge that applied it),
  the commit count increments and the COMMIT record carries the new count.
* CLEAR and SELFTEST make no clk_sys record: their result is a CLEAR,
  CFG_ERROR 7 or SELFTEST record from the reference domain.
* READ sends READBACK with tag = ``index[6:0]`` and the value. READ changes
  nothing.
* The expected count is not checked against the limits at run time (only
  the parameter set is, at elaboration): a committed set whose expected count
  lies outside its limits faults at once.

Pipeline and ready
------------------

A word is taken into the input register on its handshake (edge *h*) and
applied at the first edge h + n (n >= 1) at which it can be: a word that makes
a record needs the record register empty before the edge and no COMMIT
record being made in that cycle; an accepted COMMIT, CLEAR or SELFTEST needs
the command bundle idle, no resync due (settings stale and none in flight)
or pending, and no earlier COMMIT still waiting for its record (a COMMIT
holds the channel, a resync included, until its record is made); a refused
one applies at once with its CFG_ERROR. A due resync goes before any user
command, so a stream of commands cannot delay it beyond the command in
flight; a user command is offered to the bundle only in a cycle the bundle
takes it. The common config
front end (``vox_cfg_front``, COMMIT_ACK 1, see ``doc/vox_common.rst``) holds
the input and record registers: a command that waits for the bundle is its
``word_hold``, and the COMMIT record of an acknowledged commit its
``commit_ack``. ``s_cfg_ready = accept_enable and not record_valid and not
(input_valid and (the input word makes a record or waits for the bundle))``.
Writes and DISCARD therefore flow one word a cycle while no record waits; a
READ holds ready low until its record is taken; a command waits in the input
register while an earlier command is in flight (a COMMIT stays in flight up
to one window plus the handshake).

Priority of the record register: the COMMIT record of a completed commit
first, then the input word's record.

Events (m_evt)
==============

Record: ``[31:28]`` type, ``[27]`` lost, ``[26:20]`` tag, ``[19:0]`` value.

====  =========  ===========  ========================  ==========================================
type  name       source       tag                       value
====  =========  ===========  ========================  ==========================================
1     LOW        verdict      0                         the count (below LOW_LIMIT)
2     HIGH       verdict      0                         the count (above HIGH_LIMIT)
3     LOSS       verdict      0                         RESP_TIMEOUT (clk_ref cycles waited)
4     CLEAR      verdict      0                         the judged count that allowed it
5     COMMIT     cfg_ctrl     0                         commit count after this commit
6     CFG_ERROR  cfg_ctrl,    index[6:0] (0x42 for 7)   error code
                 verdict (7)
7     READBACK   cfg_ctrl     index[6:0]                the value read
8     SELFTEST   verdict      [0] fail, [1] below',     the count
                              [2] above'
9     RESTART    verdict      0                         0: the reference domain left rst_ref
====  =========  ===========  ========================  ==========================================

* The verdict unit writes at most one record an edge into the record FIFO
  (vox_async_fifo, 4 entries of the 32-bit record). A record that finds the
  FIFO full is dropped and a sticky lost flag is set; the next record written
  carries lost = 1 and clears it. rst_ref clears the flag. Records made while
  clk_sys is stopped wait in the FIFO and are delivered when it returns.
* While the FIFO's write side is in reset (rst_sys, see `Resets`_) the FIFO
  reads full (``wr_full`` 1), so a record made then is refused and sets the
  lost flag exactly as on a full FIFO: the first record written after the
  write side leaves reset carries lost = 1. ``fault`` and STATUS keep the
  verdict. No reference-domain record is ever dropped without a lost mark
  (rst_ref, which clears the flag, makes a RESTART record instead).
* cfg_ctrl's records are never dropped: a word that makes one waits.
* evt_arb: fixed priority FIFO (reference-domain records) > cfg_ctrl into a
  registered ``m_evt_valid``/``m_evt_data`` that holds while ``m_evt_ready``
  is low; one record a cycle when the sink is always ready.
* lost = 1 means that one or more reference-domain records were dropped since
  the previous reference-domain record.

Bundle handshake (vox_bundle_sync)
==================================

Both crossings from clk_sys to clk_ref are the common ``vox_bundle_sync``
(doc/vox_common.rst, Bundle handshake), source clk_sys with rst_sys,
destination clk_ref with rst_ref, ``STAGES`` 2: the count bundle (23
bits, source the counter, destination the verdict unit, ``m_ready``
always 1) and the command bundle (74 bits, source cfg_ctrl, destination the
verdict unit). Each bundle tells its source whether a word was delivered or
dropped whatever the two resets do; no order of the two resets is
required.

Command bundle word: ``[19:0]`` LOW, ``[39:20]`` HIGH, ``[55:40]`` WINDOW,
``[57:56]`` command (0 settings, 1 CLEAR, 2 SELFTEST; 3 never sent),
``[73:58]`` SELFTEST_PERIOD. The set fields of CLEAR and SELFTEST are the
active set and are ignored.

What each source does with a word's fate (the bundle's ``s_delivered`` and
``s_dropped`` are not used by vox_fmon):

* Count words: a word dropped by rst_ref needs nothing (the verdict unit
  restarts); a word in flight at rst_sys is delivered if the verdict unit
  had it offered, else dropped, and its window then times out (LOSS), as for
  any rst_sys across a boundary.
* Commands: rst_ref drops one that the verdict unit has not taken, and
  also raises the settings-stale flag, so cfg_ctrl resends its active set
  (a resync) and a dropped COMMIT's set still arrives; a dropped CLEAR or
  SELFTEST gives no record, and the RESTART record tells software to
  repeat it. A command in flight at rst_sys is delivered if the verdict unit
  had it offered, else dropped; cfg_ctrl is reset and resyncs the parameter
  set either way.
* The bundle's ``s_ready`` is low from the edge after a send until the word
  is delivered or dropped, so cfg_ctrl takes the first cycle with
  ``s_ready`` high after a send as the end of that command. From that cycle
  no command is in flight: a resync is due again at once if the settings
  are still stale (a dropped resync), and it goes before a waiting user
  command. A COMMIT's acknowledge rises in that cycle and holds until its
  record is made, whatever ``s_ready`` does after.

Clock-domain crossings
======================

======================  ================  =====================================================
signal                  from -> to        how
======================  ================  =====================================================
window index (2, Gray)  clk_ref->clk_sys  vox_sync_bit per bit, one bit changes per boundary;
                                          change detect in the counter
count word (23)         clk_sys->clk_ref  vox_bundle_sync: 2-bit request code and its echo
                                          through vox_sync_bit per bit, acknowledge and
                                          rst_ref caught by vox_reset_sync then
                                          vox_sync_bit, rst_sys's round trip through
                                          vox_reset_sync on clk_ref and on clk_sys;
                                          data held from the send until delivered or
                                          dropped
command word (74)       clk_sys->clk_ref  vox_bundle_sync, as above
fault                   clk_ref->clk_sys  vox_sync_bit level (fault_sys, STATUS)
in-range flag           clk_ref->clk_sys  vox_sync_bit level (STATUS)
settings stale          clk_ref->clk_sys  vox_sync_bit level (cfg_ctrl resync)
self-test count (8)     clk_ref->clk_sys  Gray, vox_sync_bit per bit, one step per self-test
                                          (STATUS); rst_ref may jump it to 0
record FIFO pointers    both ways         Gray, vox_sync_bit per bit (vox_async_fifo)
record FIFO storage     clk_ref->clk_sys  read only after the write pointer crossed
rst_sys                 clk_sys->clk_ref  registered, then vox_reset_sync (FIFO write side)
======================  ================  =====================================================

No other signal crosses, and no multi-bit value crosses through plain
synchronizers except as Gray codes that step once. Each level crossing
changes at most once per window. A READ of STATUS within 3 clk_sys edges of
a rst_ref that jumps the self-test count to 0 may return a mix of the old
and new count.

Resets
======

=====================  =========================  ============================================
reset                  while the other runs       effect
=====================  =========================  ============================================
rst_ref                clk_sys runs on            verdict: INIT, ``fault`` 1, in-range 0, lost
                                                  flag 0, self-test disarmed, settings stale 1,
                                                  active and judged sets = parameters, window
                                                  counter W - 1, index 00, answered and chain
                                                  flags 0, period count 0, self-test count 0.
                                                  Both bundle destinations: a word not yet
                                                  taken is dropped (cancelled by the source),
                                                  and nothing is offered until the request is
                                                  seen low at 2 clk_ref edges in a row.
                                                  The record FIFO is not touched (its records
                                                  wait). RESTART record on release.
rst_sys                clk_ref runs on            counter (cycle count 1, snapshot empty,
                                                  complete 0, latest 0), cfg_ctrl (shadow and
                                                  active = parameters, poison 0, commit count
                                                  0, no command in flight, resync pending),
                                                  evt_arb output, record FIFO read side, and
                                                  through reset_sync its write side. Both
                                                  bundle sources: a word in flight is
                                                  delivered if the verdict unit had it offered,
                                                  else dropped; the source sends again once the
                                                  destination has echoed its reset state and
                                                  the reset's round trip through clk_ref has
                                                  returned.
                                                  ``fault`` is untouched.
=====================  =========================  ============================================

Consequences, each intended:

* rst_ref may move the index to 00 by any number of steps: the counter sees
  one more boundary (a single step or not); its count word arrives outside
  WAIT or with another index and is discarded; the window ending at the
  first boundary after release is never judged anyway (partial), and the
  second is judged only if the first one's count word was accepted (chain
  rule). A stopped clk_sys is still caught at the first boundary's
  timeout. ``fault`` is 1 from rst_ref until software's CLEAR after the first
  judged in-range window, the second window after release at the earliest.
* After rst_ref alone the reference domain judges with the parameter set
  while cfg_ctrl holds the committed set; the settings stale level makes
  cfg_ctrl resend its active set (a *resync*, no record), applied at a
  boundary like a COMMIT. A resync may be sent twice (the stale level and
  the acknowledge cross separately); the second applies the same set again.
  User commands wait while a resync is due.
  A COMMIT, CLEAR or SELFTEST in flight at rst_ref and not yet taken is
  dropped: the COMMIT's set still arrives through the resync. A dropped
  COMMIT still gets its COMMIT record once the command bundle is idle
  again, and its set runs from the resync's boundary. A dropped CLEAR or
  SELFTEST gives no record, and RESTART tells software to repeat it.
* After rst_sys, cfg_ctrl sends a resync of the parameter set once the command
  bundle is ready, so both domains return to the parameter set. A COMMIT in
  flight at rst_sys is applied if the verdict unit had it offered (the
  resync then replaces it), else dropped; it gives no COMMIT record.
* rst_sys stops the count words. A rst_sys held across a boundary for more
  than the timeout gives LOSS: a clk_sys domain held in reset cannot vouch for
  its clock. So may a rst_sys that drops the count word in flight (a word
  sent less than one clk_ref cycle before it is usually dropped). The first
  count word after rst_sys is not complete and is not judged.
* Once clk_sys has sampled rst_sys (at least two clk_sys edges with rst_sys
  high), the FIFO write side stays in reset while rst_sys is held, even with
  clk_sys stopped: records are refused and set lost; ``fault`` still works.
  Before clk_sys's first edge the registered rst_sys that feeds the write
  side's reset synchronizer holds its power-up value, so the write side may
  run or be in reset until clk_sys starts; ``fault`` works either way, and
  records refused meanwhile set lost.
* After either reset each bundle needs about one round trip of its echo
  (a few edges of each clock: after rst_sys 3 clk_ref and 5 clk_sys edges,
  or 2 clk_ref then 3 clk_sys edges for the reset's own round trip if
  later; after rst_ref 2 clk_ref edges to arm, then 4 clk_sys edges) before
  its next word; a count word waits in the snapshot slot meanwhile.

Synchronizer flops are not reset; every control flop is, by its own
domain's reset. No order of the two resets is required, at power-up or
later: they may come in any order, overlap and length (each at least 4
cycles of its clock, see `Integration requirements`_).

Latency budget
==============

Let T_r and T_s be the clk_ref and clk_sys periods, B a boundary edge. The
count path, edge by edge (late capture at either synchronizer adds one edge
of its clock):

======================  =============================================================
edge                    what happens
======================  =============================================================
B (clk_ref)             window index steps
e1 (clk_sys)            first clk_sys edge after B: synchronizer flop 1 samples
S = e1+1 or e1+2        synchronizer output changes: boundary pulse during [S, S+1)
S + 1                   snapshot slot <- count word; cycle counter <- 1
S + 2                   count bundle (IDLE): data register <- word, request rises
q1 (clk_ref)            first clk_ref edge after S + 2
Q = q1+1 or q1+2        ``m_valid`` of the count bundle during [Q, Q+1)
Q + 1                   verdict takes the word (WAIT -> JUDGE), acknowledge rises
Q + 2                   JUDGE: ``fault`` and the LOW/HIGH record written
======================  =============================================================

The count bundle is IDLE at S + 1 in operation: its previous word ended
about 6 edges of each clock after it was sent, far inside a window (and
after a reset the bundle is ready again after about one round trip, see
`Resets`_). S + 2 <= B + 5 T_s, so the word is taken at edge B + a with
``a <= floor(5 T_s / T_r) + 4``, and a verdict's ``fault`` edge comes at most
``H = floor(5 T_s / T_r) + 5`` clk_ref edges after B, the *handshake time*
(5 for any clk_sys faster than 5 f_ref, so at the defaults). A count is on
time if ``a <= RESP_TIMEOUT``; a clk_sys with ``floor(5 T_s / T_r) + 4 >
RESP_TIMEOUT`` may be timed out instead of judged (at RESP_TIMEOUT 16, below
f_ref / 2.6, 9.6 MHz at a 25 MHz reference): it gives LOSS rather than LOW.

Targets (the tests measure each):

=================================================  =============================================
figure                                             target
=================================================  =============================================
clk_sys changes at time t to an E at least 2       ``fault`` by t + 2 W + H clk_ref cycles (W the
(3 with jitter) outside a limit                    window length): window k+1, the first whole
                                                   window after t, ends before t + 2 W
clk_sys stops (high or low, any phase) after its   ``fault`` by t + W + RESP_TIMEOUT + 4 clk_ref
last edge t                                        cycles; the design gives t + W + RESP_TIMEOUT:
                                                   the first boundary after t comes within W and
                                                   its LOSS at edge B + RESP_TIMEOUT
clk_sys with LOW + 2 <= E <= HIGH - 2, any phase,  no fault, no LOW/HIGH/LOSS record
jitter j < 0.5
COMMIT applied                                     at the first boundary edge in RUN at or after
                                                   the command's ``m_valid`` (at most W + the
                                                   bundle latency after its apply edge)
config words accepted a cycle, no record waiting   1
=================================================  =============================================

Loss detail: at B the timeout counter loads RT - 1; a word can be taken at
edges B+1 .. B+RT; at edge B+RT with none taken, ``fault`` <- 1 and the LOSS
record is written. If clk_sys's last edge comes after the count word of B
was sent, the next boundary times out instead: B + W + RT, still within
t + W + RT since t > B.

Integration requirements
========================

* Assert rst_ref and rst_sys at power-up, each for at least 4 cycles of its
  clock (counted from the clock's first edge if it starts later), so the
  synchronizers settle (a bound assertion checks the length of each). The
  two resets need no order: either may end first, at power-up or later.
* clk_ref must be independent of clk_sys (its own oscillator) and must run:
  the monitor is only as good as its reference. A stopped clk_ref freezes
  ``fault`` at its value.
* A rst_sys held across a boundary for longer than RESP_TIMEOUT gives LOSS;
  release rst_sys within one window after rst_ref at power-up, or CLEAR once
  clk_sys is in range.
* Software confirms every command by its record: COMMIT, CLEAR or CFG_ERROR 7,
  SELFTEST; a RESTART record means the reference domain restarted and pending
  commands must be repeated. ``fault`` is 1 after every rst_ref: software
  sends CLEAR (repeating it while CFG_ERROR 7 comes back) once clk_sys runs.
* Synthesis must keep the hierarchy of ``vox_fmon_limit_compare`` (as it
  keeps the synchronizer wrappers'); the self-test's coverage of the judging
  comparators depends on it (see `Self-test`_).

Unit interfaces
===============

One module per file in ``rtl/``, prefix ``vox_fmon_``; shared constants in
``rtl/vox_fmon_defs.vh``, which includes the common formats
(``rtl/vox_defs.vh``). Common wrappers: ``vox_sync_bit``, ``vox_reset_sync``,
``vox_regfile``, ``vox_async_fifo``, ``vox_bundle_sync``; common units
``vox_cfg_front`` and ``vox_evt_arb`` (``doc/vox_common.rst``).

===============  ========  ==========================================================================
unit             domain    ports (beyond clocks and resets)
===============  ========  ==========================================================================
verdict          clk_ref   params WINDOW, LOW_LIMIT, HIGH_LIMIT, RESP_TIMEOUT, SYS_PER_REF,
                           SELFTEST_PERIOD; s_count valid/ready/data[23]; s_cmd
                           valid/ready/data[74]; in wr_full; out window_index[2], fault,
                           in_range, settings_stale, selftest_count[8] (Gray), m_wr_valid,
                           m_wr_data[32] (FIFO write, no ready)
limit_compare    clk_ref   WIDTH; in count, limit_low, limit_high; out below, above (combinational,
                           kept as its own hierarchy by synthesis)
counter          clk_sys   in window_index[2] (clk_ref, Gray); m_count valid/ready/data[23];
                           out latest_count[20], latest_complete
cfg_ctrl         clk_sys   params WINDOW, LOW_LIMIT, HIGH_LIMIT, RESP_TIMEOUT, SYS_PER_REF,
                           SELFTEST_PERIOD; s_cfg valid/ready/data; m_cmd valid/ready/data[74];
                           in fault, in_range, settings_stale, selftest_count[8] (clk_ref
                           levels and Gray count, synchronized inside), latest_count,
                           latest_complete; out fault_sys; m_rec valid/ready/data; around one
                           ``vox_cfg_front`` (COMMIT_ACK 1)
evt_arb          clk_sys   ``vox_evt_arb``, N_IN 2: s_valid/s_ready/s_data input 0 record FIFO,
                           1 config; m_evt valid/ready/data
vox_bundle_sync  both      WIDTH; src_clk, src_rst, s valid/ready/data, s_delivered,
                           s_dropped (not used); dst_clk, dst_rst, m valid/ready/data
vox_async_fifo   both      WIDTH 32, ADDR_WIDTH 2; rd_rst = rst_sys; wr_rst to nothing else
===============  ========  ==========================================================================

``m_count_ready`` of the count bundle's destination is always 1 (the verdict
unit discards what it does not accept). Inside a domain every valid/ready pair
follows the usual rules: valid held until ready, data stable while valid and
not ready.

Checkers
========

Each unit and the top have a bound SystemVerilog checker in
``rtl/checkers/`` (``vox_fmon_*_chk.sv``, ``vox_bundle_sync_chk.sv``, and the
common ``vox_async_fifo_chk.sv``), compiled into every simulation with
``--assert`` and never synthesized:

* valid/ready rules on s_cfg, m_evt and every internal stream (count word,
  command word, config records, FIFO read side);
* bundle (doc/vox_common.rst): the source's code stepping one bit at a
  time and SYNC after src_rst, the reset's round trip high after src_rst
  and SYNC kept until it returns, ``s_ready`` only in IDLE with the
  acknowledge low, the held word changed only by a send, no send at an edge
  that samples the source reset, ``m_valid`` only once armed and with the
  acknowledge low, armed only after the request was seen low at STAGES
  edges in a row and shown to the source as reset until then, the echo at
  WORD while a word is held, low in destination reset, held until
  ``m_ready`` and only while the source is not IDLE, the acknowledge
  rising only on a take,
  every take a word sent and not yet taken or dropped (none twice, none not
  sent, the word as sent), one outcome per send, ``s_delivered`` only for a
  taken word and ``s_dropped`` only for one never taken and never taken
  after;
* verdict: legal FSM state, boundaries only in RUN, INIT for one cycle,
  ``fault`` set by rst_ref, raised only by a verdict (or an illegal state)
  and lowered only by an accepted CLEAR, in-range flag low after rst_ref, a
  count judged only with the chain rule met, a LOSS exactly RESP_TIMEOUT
  edges after its boundary, counts taken only inside the timeout, the active
  set changed only whole at a boundary and only to a legal set, an illegal
  set ignored, judged limits equal to those the window ran with, the
  self-test's fail bit equal to the expected-value rule, a self-test after
  every JUDGE that is armed or due, the self-test count stepping once per
  self-test in Gray code, record types, lost marking on every refused
  record (full or in reset), no write into a full FIFO;
* counter: restart at 1 on a pulse, increment or saturate otherwise, the slot
  word equal to the pulse cycle's count, complete only after a single index
  step, slot held until taken;
* cfg_ctrl: the active set always legal and changed only whole by a COMMIT
  (SELFTEST_PERIOD included), offered settings always legal, the command
  word's SELFTEST_PERIOD that of the set it carries, one command at a time,
  resync before user commands (a due resync judged from the checker's own
  record of the last command sent and the bundle's ``s_ready``), the COMMIT
  acknowledge held from its rise until taken, the record register never
  overwritten, the STATUS self-test count the binary of the synchronized
  Gray count, reset values;
* record FIFO: the common ``vox_async_fifo`` checker (Gray pointers, no write
  when full, no read when empty);
* top: rst_ref and rst_sys held at least 4 cycles, ``fault_sys`` equal to
  a settled ``fault``, ``fault`` high during rst_ref, record types on m_evt,
  reset values.

Test plan and coverage
======================

``make coverage-vox_fmon`` builds every unit test and every top-level
scenario (first seed) a second time with Verilator's coverage counters and
the cover module ``rtl/checkers/vox_fmon_cover.sv``, merges the runs and
reads the counts of each RTL file of ``rtl/vox_fmon.f``, counted as vox_scan's
specification describes. Targets: 90 % of lines and of branches per file and
overall, every cover point below hit; exclusions, each with its reason, in
``tests/coverage_exclusions_vox_fmon.txt``.

============  =====================================================================
unit          cover points
============  =====================================================================
top           LOW, HIGH (also with lost 1), LOSS (also with lost 1), CLEAR (also
              with lost 1), COMMIT, CFG_ERROR, READBACK, SELFTEST and RESTART
              records; a CLEAR refused; ``fault`` rising in operation and cleared
verdict       RUN to WAIT, WAIT to JUDGE, a count not judged, a time-out, a judged
              window in and out of range, a commanded and a periodic self-test and
              both at once, a self-test passing and failing, settings applied and
              ignored, CLEAR accepted and refused, a record refused by the FIFO
counter       a complete and an incomplete count word, a word dropped at the slot,
              the count saturated
cfg_ctrl      a resync sent, a COMMIT, SELFTEST_PERIOD written, a COMMIT's
              acknowledge held while the command bundle is busy again
bundle        a word delivered, a word dropped, a word delivered after a cancel
============  =====================================================================

There is no RESTART-with-lost point: rst_ref clears the lost flag, so it
cannot happen.

Formal proofs
=============

``make formal-vox_fmon`` runs SymbiYosys on ``formal/fmon_<unit>.sby`` with
``formal/fmon_<unit>_props.sv``; every task must end in a complete proof, an
undecided one fails. The same properties run as concurrent SVA in
``rtl/checkers/vox_fmon_props_chk.sv`` in every simulation.

======================  ==========================================================
task                    property (abc pdr)
======================  ==========================================================
fmon_verdict prove      from rst_ref: ``fault`` falls only at an accepted CLEAR with
                        in-range after a judged in-range window; JUDGE only with a
                        complete count of the current index, chained, not partial;
                        LOSS within W + RESP_TIMEOUT + 4 reference cycles of the
                        last count (WINDOW 16, RESP_TIMEOUT 8)
fmon_verdict upset      from any state: an illegal state code sets ``fault`` and
                        clears in-range
fmon_bundle_sync prove  both clocks and both resets free, resets from one edge: an
                        offered word was sent and is live, taken once and never after
                        a drop, held unchanged while offered; ``s_delivered`` only
                        when taken, ``s_dropped`` only when not
bundle prove_rst4       the same with resets of at least four edges
covers                  a fault cleared, a self-test, a LOSS; a word delivered, a
                        word dropped, a word taken after a source reset
======================  ==========================================================

Not modelled: a synchronizer resolving late, and liveness.
