==========================================
Common units of the vox blocks
==========================================

Every vox block (vox_scan and its companion blocks) uses the units on this
page, each once in ``rtl/`` under the ``vox_`` prefix and named in every file
list that needs it. A block's own specification says which it instances and
with which parameters; this page says what each unit does. The word and
record formats they carry are in ``rtl/vox_defs.vh``:

* config word: ``[31:24]`` index, ``[23:0]`` value; index bit 7 set is a
  READ of field ``index[5:0]``, and in a READ bit 6 selects the shadow set;
  0x40 COMMIT, 0x41 DISCARD; 0x42 .. 0x7F are a block's own commands.
* event record: ``[31:28]`` type, ``[27]`` lost, ``[26:20]`` tag,
  ``[19:0]`` value; types 5 COMMIT, 6 CFG_ERROR and 7 READBACK mean the same
  in every block.
* reject codes 1 bad index, 2 bad value, 3 below the field's minimum,
  4 locked, 5 poisoned; codes from 6 up are a block's own.

.. contents::
   :local:

Record arbiter (vox_evt_arb)
============================

Merges ``N_IN`` record streams of one clock onto one output stream with a
fixed priority, input 0 highest, through an output register.

::

   s_valid[0] s_data[0]  --+
   s_valid[1] s_data[1]  --+--> priority grant --> [ m_valid_reg | m_data_reg ] --> m_valid, m_data
   ...                     |          ^                         |
   s_valid[N-1] ...      --+          +------- load_slot -------+---- m_ready

================  ====  ==========  ====================================================
port              dir   width       notes
================  ====  ==========  ====================================================
clk_sys, rst_sys  in    1           rst_sys synchronous, active high
s_valid           in    N_IN        bit i: input i has a record
s_ready           out   N_IN        bit i: input i's record is taken at this edge
s_data            in    32 x N_IN   input i in bits ``[32i+31:32i]``
m_valid           out   1           flop; 0 from the first edge that samples rst_sys
m_ready           in    1           sink ready
m_data            out   32          flop; 0 after rst_sys; held while valid and not ready
================  ====  ==========  ====================================================

Parameter ``N_IN``, 1 to 8 (elaboration check).

* ``load_slot = not m_valid or m_ready``: the output register takes a record
  when it is empty or being emptied at this edge.
* The grant goes to the lowest-numbered valid input; ``s_ready[i] =
  load_slot and grant[i]``. At most one ``s_ready`` bit is high, and only for
  a valid input.
* With ``load_slot`` the register loads ``m_valid = any s_valid`` and the
  granted input's data; without it, the register holds. So the grant cannot
  change the output while ``m_valid`` is high and ``m_ready`` low, and a
  sink that is always ready sees one record a cycle.
* ``m_valid`` and ``m_data`` are flop outputs: no path runs from ``m_ready``
  or any ``s_*`` input to them. ``s_ready`` is combinational from
  ``m_valid``, ``m_ready`` and ``s_valid``.
* A record is never dropped or duplicated: each handshake on input i puts
  exactly that record into the register, and each output handshake removes
  one.

A block puts the source that can only drop (a clock-domain FIFO that cannot
be held back, a guard with one pending slot) above its config records, which
wait without loss.

Config front end (vox_cfg_front)
================================

The part of every block's config controller that is the same in every
block: the input register, the word decode, COMMIT and DISCARD, the poison
flag, the reject checks in their order, the commit count and the record
register with its READBACK, COMMIT and CFG_ERROR records. The block keeps its
own field table (which index names what, which values are legal, what a
READ returns), its shadow and active sets, its commit rule and its own
commands.

::

   s_cfg --> [ input register ] --> decode --> word_* ------------------> block field table
                     |                                                        |
                     |     field_ok, value_ok, value_low, read_value,        |
                     |     refuse_code, word_hold  <--------------------------+
                     v
             checks in order --> write_en, commit_en, reload_en, command_en --> block shadow/active
                     |
                     +--> [ record register ] --> m_rec

=================  ====  =====  ==============================================================
port               dir   width  notes
=================  ====  =====  ==============================================================
clk_sys, rst_sys   in    1      rst_sys synchronous, active high
s_cfg_valid        in    1
s_cfg_ready        out   1      a gate of flops and of the block's inputs below
s_cfg_data         in    32
word_valid         out   1      a word waits in the input register
word_index         out   8      ``[31:24]`` of that word
word_value         out   24     ``[23:0]``
word_is_read       out   1      index bit 7
word_is_shadow     out   1      READ with index bit 6 (a shadow READ)
word_field         out   6      ``index[5:0]``: the field of a write or READ
word_is_command    out   1      a write with index bit 6: COMMIT, DISCARD or a block command
field_ok           in    1      block: the index names something for this access (see below)
value_ok           in    1      block: the value fits the field or the command
value_low          in    1      block: a write below the field's minimum (code 3)
read_value         in    20     block: what a READ of this index returns
refuse_code        in    20     block: nonzero refuses a COMMIT or a block command with it
word_hold          in    1      block: the word cannot be applied at this edge
word_ok            out   1      the word passes every check below (combinational; for ``word_hold``)
commit_ack_valid   in    1      block: its applied COMMIT completed; held until taken (COMMIT_ACK 1)
commit_ack_ready   out   1      the COMMIT record of that acknowledge enters the record register
write_en           out   1      strobe: an accepted write; the block writes ``word_field``
commit_en          out   1      strobe: the block copies its whole shadow into its active set
reload_en          out   1      strobe: the block copies its active set into its shadow
command_en         out   1      strobe: an accepted block command (index 0x42 .. 0x7F)
poisoned           out   1      flop: the shadow is poisoned
commit_count       out   20     flop: the count of the last COMMIT record, for a READ
m_rec_valid        out   1      flop
m_rec_ready        in    1
m_rec_data         out   32     flop; held while valid and not ready
=================  ====  =====  ==============================================================

The block's inputs are combinational from ``word_*`` and the block's own
flops; they matter only while ``word_valid`` is high. ``word_hold`` may also
use ``word_ok`` and the block's inputs (a command that waits for a channel
only when it is accepted); no front-end output depends on ``word_hold``
except the strobes, ``s_cfg_ready`` and the record register, so there is no
loop.

Parameter ``COMMIT_ACK``, 0 or 1 (elaboration check), default 0: 0 sends
the COMMIT record when the COMMIT applies; 1 sends it when the block
acknowledges the commit later (a block whose active set lives in another
clock domain, see `COMMIT acknowledged later`_).

What the front end decides itself, and what it asks the block:

==================  ============================  ========================================
word                index / value check           by
==================  ============================  ========================================
COMMIT 0x40         value 0                       front end; ``field_ok`` ignored
DISCARD 0x41        value 0                       front end; ``field_ok`` ignored
block command       ``field_ok``, ``value_ok``    block (0x42 .. 0x7F)
write 0x00 .. 0x3F  ``field_ok``, ``value_ok``,   block
                    ``value_low``
READ 0x80 .. 0xFF   ``field_ok``; value 0         block says which fields can be read from
                                                  which set; the front end checks the value
==================  ============================  ========================================

Checks, in this order; the first that fails gives the word's error code:

1. bad index: ``not field_ok`` (not for COMMIT and DISCARD);
2. bad value: a READ, COMMIT or DISCARD with a nonzero value, or ``not
   value_ok`` for a write or a block command;
3. below minimum: ``value_low`` for a write;
4. poisoned: a COMMIT while ``poisoned`` (code 5);
5. refused: a COMMIT or a block command with ``refuse_code`` nonzero, with
   that code (4 locked, or the block's own).

* A word rejected by checks 1 to 3 sends CFG_ERROR, changes nothing in the
  block and sets the poison.
* A poisoned COMMIT sends CFG_ERROR 5, pulses ``reload_en`` and clears the
  poison. DISCARD pulses ``reload_en`` and clears the poison without a record.
* A COMMIT that passes every check pulses ``commit_en``, increments the
  commit count (20 bits, wraps) and sends COMMIT with tag 0 and the new
  count. A refused COMMIT sends CFG_ERROR with ``refuse_code`` and keeps the
  shadow and the poison as they are.
* An accepted write pulses ``write_en`` and sends nothing. An accepted block
  command pulses ``command_en`` and sends nothing (a command that has a
  result reports it through a record source of the block's own). A refused
  block command sends CFG_ERROR with ``refuse_code``.
* An accepted READ sends READBACK with tag ``index[6:0]`` and
  ``read_value``, and changes nothing.
* Every word produces at most one record; a CFG_ERROR's tag is
  ``index[6:0]``.
* ``word_ok``: the word in the input register passes checks 1 to 5 (a
  poisoned COMMIT does not). A word that makes a record is one with
  ``word_ok`` low, a READ, or (COMMIT_ACK 0) a COMMIT.

Pipeline and ready. A word enters the input register on its handshake (edge
*h*) and applies at the first later edge at which ``word_hold`` is low and,
for a word that makes a record, the record register is empty before the
edge and no acknowledged COMMIT takes it at that edge: the strobes are high
in the cycle before that edge and its record enters the record register at
it. With ``word_hold`` low the word applies at h + 1, unless it makes a
record and an acknowledged COMMIT's record enters at h + 1; it then waits
until the register is empty again.

``s_cfg_ready = accept_enable and not record_valid and not (word_valid and
(the word makes a record or word_hold))``. ``accept_enable`` is a flop
cleared by rst_sys and set on every edge without it, so ready is low from the
first edge that samples rst_sys until one edge after its release. A word is
taken only when its record, if any, finds the record register free when it
applies; writes flow at one a cycle; a word that makes a record holds ready
low until the record is taken; no record is ever dropped. A handshake at an
edge that samples rst_sys is void.

rst_sys clears the input register, the poison, the commit count and the record
register; the block resets its own sets.

COMMIT acknowledged later
-------------------------

With ``COMMIT_ACK = 1`` a COMMIT that passes every check pulses
``commit_en`` and sends nothing when it applies; the block starts its commit
(for example sends the set to another clock domain) and raises
``commit_ack_valid`` when it completes, holding it until
``commit_ack_ready``. ``commit_ack_ready = not record_valid``: at that edge
the commit count increments and COMMIT with tag 0 and the new count enters
the record register, before any word's record (a word that makes a record
waits until the record register is free again). The block keeps one commit in flight at a time (its
``word_hold`` holds the next COMMIT), so every acknowledge stands for one
applied COMMIT. With ``COMMIT_ACK = 0``, ``commit_ack_valid`` is ignored and
``commit_ack_ready`` is 0.

Bundle handshake (vox_bundle_sync)
==================================

Moves a ``WIDTH``-bit word from a source clock to a destination clock as
one unit, with the word held in the source's data register until the source
knows its fate: *delivered* (taken by the destination) or *dropped*. Every
control flop is reset by its own side's reset; the two resets may come in
any order, overlap and length (at power-up too), with no reset-order rule.

::

    source (src_clk, src_rst)                         destination (dst_clk, dst_rst)
   +-----------------------+  code[1:0] ----------> sync -> +----------------------+
   | code = state          |                                | armed, held, ack     |
   |  SYNC IDLE WORD CANCEL|  <- sync <---------- echo[1:0] | echo <- code seen    |
   |  echo match (STAGES   |  <- sync <- catch <------- ack |                      |
   |  edges in a row)      |  <- sync <- catch <- dst_rst   | (or not armed)       |
   | src_rst registered ---|--------------------------------|-> relay -+          |
   | returned <- return <--|--------------------------------|----------+          |
   | data register ========|================================|=> m_data             |
   +-----------------------+                                +----------------------+

``sync`` is a ``vox_sync_bit`` of ``STAGES`` flops per bit on the receiving
clock; ``catch`` is a ``vox_reset_sync`` on src_clk, which sets at once on
its input, however short, even with src_clk stopped, and releases
``STAGES`` src_clk edges after the input falls. ``dst_rst`` (high also
while the destination is not armed, see Destination) is registered on
dst_clk before its catch. The source reset's *round trip*: src_rst is
registered on src_clk and sets the *relay*, a ``vox_reset_sync`` on
dst_clk, whose output sets the *return*, a ``vox_reset_sync`` on src_clk.
Both set at once, so the *returned* level is high from the edge after any
edge that samples src_rst (never a stale low), and falls ``STAGES``
destination edges after the reset ends and then ``STAGES`` source edges.
Set by the source's own reset and released by a reset synchronizer, it is
read on src_clk without a further ``sync``. Every crossing starts at a flop.

================  ====  =====  ==========================================================
port              dir   width  notes
================  ====  =====  ==========================================================
src_clk, src_rst  in    1      src_rst synchronous, active high
s_valid           in    1      a word to send
s_ready           out   1      IDLE, acknowledge seen low, no destination reset seen
                               (a destination not yet armed counts as reset)
s_data            in    WIDTH
s_delivered       out   1      pulse: the word in flight was taken by the destination
s_dropped         out   1      pulse: the word in flight will never be taken
dst_clk, dst_rst  in    1      dst_rst synchronous, active high
m_valid           out   1      0 while dst_rst is high; once high, held until m_ready
m_ready           in    1
m_data            out   WIDTH  the source's data register
================  ====  =====  ==========================================================

Parameters: ``WIDTH`` >= 1, ``STAGES`` >= 2 (elaboration checks).

Source
------

The source's state is the 2-bit *code* the destination sees, ``{request,
mark}``. Every step changes one bit, so the destination sees the old or the
new code; only a reset out of WORD changes both bits, and neither mix of
those two codes is WORD. The *echo* is the code as the destination sees it;
it *matches* when it equals the source's code at ``STAGES`` edges in a row
in one state (so neither a mix sampled while two echo bits change together
nor the echo synchronizer's power-up content is a match).

=======  ====  =====================================================================
state    code  per edge
=======  ====  =====================================================================
SYNC     01    reset state, and after a cancel. Echo matches, acknowledge seen low
               and the reset's round trip returned (returned low) -> IDLE
IDLE     00    ``s_ready`` = acknowledge seen low and no destination reset seen. A
               *send*, ``s_valid and s_ready and not src_rst``: data register <-
               ``s_data``, -> WORD
WORD     10    acknowledge seen: ``s_delivered``, -> IDLE. Else destination reset
               seen: -> CANCEL
CANCEL   11    acknowledge seen: ``s_delivered``, -> SYNC. Else echo matches:
               ``s_dropped``, -> SYNC
=======  ====  =====================================================================

The pulses are combinational from flops and high in the cycle before the
edge that leaves the state; one at an edge that samples src_rst is void
(the source's user is reset at the same edge). The data register is not
reset and changes only at a send.

Destination
-----------

* ``m_valid = not dst_rst and armed and not ack and (held or code seen is
  WORD)``; ``held`` <- ``m_valid and not m_ready``. So ``m_valid``, once high
  at an edge, stays high with ``m_data`` stable until ``m_ready``, whatever the
  source does meanwhile.
* A *take*, ``m_valid and m_ready``: ``ack`` <- 1. ``ack`` <- 0 at an edge
  at which the request bit is seen low and nothing is taken.
* ``armed`` <- 1 at the first edge at which the request bit has been seen
  low at ``STAGES`` edges in a row since dst_rst; a word is offered only
  once armed. Until then the destination is shown to the source as reset
  (its registered dst_rst stays high), so the source sends nothing to it.
* ``echo`` <- the code seen, except while ``held`` (the echo then keeps its
  value). So the echo takes WORD at the edge that first offers a word and
  shows WORD until the word is taken.
* dst_rst clears ``ack``, ``held``, ``armed``, the run of request-low
  edges and ``echo`` (00).

What the source learns
----------------------

Each send ends in exactly one of these:

==================================  ===========================  =================================
case                                the word                     the source
==================================  ===========================  =================================
no reset                            delivered once               ``s_delivered``
destination reset while in flight   delivered once if taken      ``s_delivered`` if taken, else
                                    before the destination saw   ``s_dropped``
                                    the cancel, else dropped
source reset while in flight        delivered once if the        neither: the source's own record
                                    destination offered it       of the word is reset with it
                                    (``m_valid``), else dropped
==================================  ===========================  =================================

A word in flight at src_rst is offered only if the destination's code
synchronizer had already sampled its WORD: then it is offered within
``STAGES`` destination edges of the reset, and held until taken. A word
sent less than one destination cycle before src_rst is therefore
usually dropped, an older one usually delivered.

No word is delivered that was not sent, none twice, and none changes while
in flight. Why, in short:

* A destination reset is caught on src_clk however short it is, and turns
  WORD into CANCEL. Once the echo shows CANCEL the destination has seen the
  cancel, and it takes only a code of WORD: the word can no longer be taken.
  A take before that raises ``ack`` at least one destination edge before the
  echo can show CANCEL; the acknowledge is caught (a take followed at the
  next edge by dst_rst leaves it one destination cycle long) and so is seen
  no later, and CANCEL checks it first. So ``s_dropped`` comes only for a
  word never taken and never taken after, ``s_delivered`` only for a taken
  one.
* After dst_rst the destination offers nothing until it has seen the
  request bit low at ``STAGES`` edges in a row (``armed``), and the source
  sees it as reset until then, so it sends nothing to a destination that
  could not offer the word. The source lowers the request only after the
  word in flight is delivered or dropped, so a word taken before the reset
  is never taken again, and a word seen after it was sent after the
  reset's cancel.
* After src_rst the source waits in SYNC for the echo of SYNC and for the
  reset's round trip. The echo alone is not enough: it may predate the
  reset (a fast source passes through IDLE and WORD unseen by a slow
  destination, or a held word kept an older echo), and stale echoes can
  pile up over repeated resets. The returned level falls only once the
  code synchronizer has been filled, at ``STAGES`` destination edges,
  with codes of the reset source, so no WORD from before the reset can be
  offered after that edge. The echo read after the return was set no
  earlier than that edge: a SYNC there means no word was held (a held word
  shows WORD) nor offered at that edge. A word held before has been taken
  (its echo shows WORD until then); the acknowledge back at 0 ends any
  take. Only then does the source send, and change its data register,
  again.
* The source sends only from IDLE with the acknowledge seen low, after the
  previous word was resolved.

Before a side's first reset its flops are unknown, and so is the content
of every synchronizer. A source not yet reset sends nothing, and its frozen
code is never taken as a word: after dst_rst the destination arms only
once it has seen the request bit low at ``STAGES`` edges in a row. At most
``STAGES`` - 1 of those can be the code synchronizer's power-up content,
so at least one is a sample of the source's own code, whose request bit is
low: the source is in SYNC or IDLE, reset or still frozen at power-up (a
frozen code changes only to SYNC, at the source's first reset), and from
either it shows WORD only after a send. The echo
match needs ``STAGES`` edges in a row for the same reason, and the reset's
round trip is set by the source's first reset whatever its catches held.
A destination not yet reset takes nothing while its clock is stopped, and
its first reset is caught and cancels a word sent to it meanwhile. Each
reset must be applied once at power-up (at least one edge of its clock;
no longer minimum); their order does not matter.

Timing
------

In edges of the clock named (``STAGES`` = 2; each step one more edge when
a synchronizer resolves late):

========================================================================  =======================
step                                                                      edges
========================================================================  =======================
send to ``m_valid`` (armed, nothing held)                                 2 destination edges
take to ``s_delivered``                                                   2 source edges
the source edge that ends ``s_delivered`` (request low) to ``ack`` low    3 destination edges
``ack`` low to ``s_ready``                                                4 source edges
src_rst released to ``s_ready`` (idle destination)                        the later of the echo's
                                                                          round trip (3
                                                                          destination and 5
                                                                          source edges) and the
                                                                          reset's (2 destination
                                                                          then 3 source edges)
dst_rst released to ``s_ready`` (no word in flight)                       ``STAGES`` destination
                                                                          edges to arm, then the
                                                                          catch and its sync (4
                                                                          source edges)
destination reset to ``s_dropped`` (word not taken)                       the catch (2 source
                                                                          edges), then one round
                                                                          trip of the echo
========================================================================  =======================

The first four steps are measured by ``unit-fmon_bundle_sync``; the reset
steps are counted from the RTL and not measured by a test. The source
waits for ever while the destination's clock is stopped, and a held word
waits for ``m_ready``; nothing is lost meanwhile.

Asynchronous FIFO (vox_async_fifo)
==================================

``2^ADDR_WIDTH`` entries of ``WIDTH`` bits from a write clock that cannot be
held back to a read clock; Gray pointers, each bit through a
``vox_sync_bit``; storage in ``vox_regfile``. The read side's synchronous
reset ``rd_rst`` is registered and resets the write side asynchronously
through ``vox_reset_sync`` (``wr_rst``, released at the second write-clock
edge after the registered ``rd_rst`` falls; a write at either edge is
refused), so both sides always reset together.

``wr_full`` reads 1 while the write side is in reset (``wr_rst`` high) as
well as when the FIFO holds ``2^ADDR_WIDTH`` words: a write then is refused,
exactly as on a full FIFO, and never lost without a word to the producer.
A producer that marks lost on a refused write therefore reports writes
attempted during a reset of the read side in its next record.

Level synchronizer, reset synchronizer, register file
=====================================================

* ``vox_sync_bit``: ``STAGES`` flops (2 or more) on ``clk``, not reset; the
  only place a level enters another clock domain.
* ``vox_reset_sync``: asserts ``rst_out`` at once on ``rst_in``, releases it
  after ``STAGES`` edges of ``clk``.
* ``vox_regfile``: write on ``wclk`` with ``we``, ``waddr``, ``wdata``;
  combinational read at ``raddr``; flops below 4,096 bits.
