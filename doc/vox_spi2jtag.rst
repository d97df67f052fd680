=====================================================
vox_spi2jtag: SPI-to-JTAG master
=====================================================

vox_spi2jtag lets the safety processor run JTAG on the chip over SPI: an SPI
target in front of the common JTAG master engine ``vox_jtag_master``
(``doc/vox_jtag_master.rst``). The processor sends frames, one per cs_n low
period; a frame writes engine command words, reads captured TDO words, reads
the status or writes and reads the block's registers. Every frame carries a
CRC-8 both ways and is taken whole or not at all: the command words of a
write frame reach the engine only when its CRC checks, and a read is
committed only when the next frame acknowledges it, so a read whose answer
was corrupted returns the same words again.

The block runs on clk_sys alone. The SPI pins are oversampled in clk_sys
through synchronizers: there is no SCLK clock domain. It has no config port:
the processor sets it up over SPI. Link and engine errors leave as records
on m_evt in the common format.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                          clk_sys domain only (rst_sys)

  sclk  --> vox_sync_bit --+                      +--> miso (flop)
  cs_n  --> vox_sync_bit --+--> spi: edge detect, |
  mosi  --> vox_sync_bit --+    rx/tx shift, two  +--> miso_oe = oe flop AND NOT cs_n
                                crc8 steps, bit count
                                 | rx byte, byte index, frame start/end, crc ok
                                 v              ^ next tx byte
                              frame: opcode, count, address, word assembly,
                              expected length, tx byte select, time-out,
                              end-of-frame judgement, commit strobes
             spec. write  |         | commit n   | spec. read, pop P  | reg write, err event
                          v         v            v                    v
                     cmd_fifo (32 x 32,    tdo_fifo (32 x 32,     regs: TCK_HALF, TDO_SAMPLE_DLY,
                     vox_regfile)          vox_regfile)           IRQ_MASK, FRAME_TIMEOUT,
                          | s_cmd            ^ m_tdo              flags, counters, status, irq,
                          v                  |                    link record register
                     vox_jtag_master --------+  m_err ---+            | link records
                     tck tms tdi trst_n <- tdo           v            v
                                                     vox_evt_arb (input 0 link, 1 engine) --> m_evt

Units, each in its own file:

=======================  ================================================================
unit                     what it holds
=======================  ================================================================
vox_spi2jtag_spi         the three SPI synchronizers, edge detect, receive and transmit
                         shift registers, the MISO and output-enable flops, the receive
                         and transmit CRC registers, the frame's bit counter
vox_spi2jtag_crc8        one bit of the CRC-8 (combinational; two instances)
vox_spi2jtag_frame       frame decoder: opcode, count, address and value, command word
                         assembly, expected length, next transmit byte, time-out, the
                         end-of-frame judgement, the acknowledged-read state, commit
                         strobes and the error event
vox_spi2jtag_cmd_fifo    command FIFO with the held-back (transactional) write
vox_spi2jtag_tdo_fifo    TDO FIFO with the look-ahead read and the acknowledged pop
vox_spi2jtag_regs        the four registers, error flags and counters, the status byte,
                         the status block, irq, the link record register
vox_evt_arb              common record arbiter, 2 inputs
vox_jtag_master          common JTAG master engine
vox_regfile              storage of the two FIFOs (common wrapper)
vox_sync_bit             synchronizers (common wrapper)
=======================  ================================================================

``miso``, ``irq``, ``m_evt_valid``, ``m_evt_data``, ``tck``, ``tms``,
``tdi`` and ``trst_n`` are flop outputs. ``miso_oe`` is the one gate: the
output-enable flop AND NOT ``cs_n``, so that MISO's driver lets go as soon
as cs_n rises, without waiting for the synchronizer (another target may be
selected right after).

Ports
=====

Reset values are those loaded by a clock edge that samples rst_sys high.

=============  ====  =====  =======  ===================================================
port           dir   width  domain   reset value / notes
=============  ====  =====  =======  ===================================================
clk_sys        in    1      clk_sys  system clock
rst_sys        in    1      clk_sys  synchronous, active high; hold >= 4 cycles (engine)
sclk           in    1      async    SPI clock from the processor, mode 0 or 3
cs_n           in    1      async    SPI chip select, low for one frame
mosi           in    1      async    SPI data to the block
miso           out   1      clk_sys  0; SPI data to the processor (flop)
miso_oe        out   1      mixed    0; 1 = drive miso; only while cs_n is low
irq            out   1      clk_sys  0; level, the enabled causes (`Interrupt`_)
m_evt_valid    out   1      clk_sys  0
m_evt_ready    in    1      clk_sys  record sink ready
m_evt_data     out   32     clk_sys  0; record, held while valid and not ready
tck            out   1      clk_sys  0 (engine)
tms            out   1      clk_sys  1 (engine)
tdi            out   1      clk_sys  1 (engine)
trst_n         out   1      clk_sys  0 while rst_sys is sampled high (engine)
tdo            in    1      async    from the target; through the engine's synchronizer
=============  ====  =====  =======  ===================================================

Parameters
==========

================  =======  ==============  ==================  ======================
parameter         default  legal range     elaboration check   what
================  =======  ==============  ==================  ======================
RESET_HALF        16       4 .. 65,535     yes                 TCK_HALF after reset
RESET_SAMPLE_DLY  4        1 .. 65,535     yes                 TDO_SAMPLE_DLY after reset
RESET_TIMEOUT     1024     0, 4 .. 65,535  yes                 FRAME_TIMEOUT after reset
================  =======  ==============  ==================  ======================

An illegal value instances a module named after the broken rule, which stops
elaboration. RESET_TIMEOUT 1 to 3 would time out every WRITE_REG from reset
on, so that no frame could raise it (`Registers`_). The FIFO depth (32), the
word width (32), the synchronizer depth (2) and the record types are fixed;
the names are in ``rtl/vox_spi2jtag_defs.vh``. With the defaults TCK is clk_sys / 32 and a
frame may stay open 262,145 clk_sys cycles (655 us at 400 MHz).

SPI timing
==========

Bits are MSB first. The block samples MOSI on the rising SCLK edge and
changes MISO after the falling edge, which is modes 0 (CPOL 0, CPHA 0) and 3
(CPOL 1, CPHA 1); it does not need to know which. MISO shows bit 7 of the
status byte from the start of the frame, and moves to the next bit at every
falling edge that follows a rising edge of the same frame: in mode 3 the
first falling edge of a frame precedes every rising edge and moves nothing.

Sampling. ``sclk``, ``cs_n`` and ``mosi`` each pass a ``vox_sync_bit`` of
2 flops, then one more flop for edge detect. A pin change first sampled by
the synchronizer at edge k acts at edge k + 2 (k + 3 when the synchronizer
resolves late). The three pins pass equal paths, so MOSI is taken as
sampled at the same edge as the SCLK rise that takes it.

=======================================  ==========================  ====================
quantity                                 limit, clk_sys cycles       at 400 MHz
=======================================  ==========================  ====================
SCLK period                              >= 16 (SCLK <= clk_sys/16)  >= 40 ns
SCLK high, SCLK low                      >= 7 each                   >= 17.5 ns
cs_n low to first SCLK edge (tCSS)       >= 8                        >= 20 ns
last SCLK edge to cs_n high (tCSH)       >= 8                        >= 20 ns
cs_n high between frames (tCSW)          >= 8                        >= 20 ns
MOSI setup before SCLK rise              >= 2                        >= 5 ns
MOSI hold after SCLK rise                >= 3                        >= 7.5 ns
MISO change after SCLK fall (pin)        2 .. 4, plus clk-to-out     5 .. 10 ns
MISO bit 7 and miso_oe after cs_n low    2 .. 4, plus clk-to-out     5 .. 10 ns
miso_oe low after cs_n high              one gate, no clk_sys edge
=======================================  ==========================  ====================

MISO change: a fall of the pin just before edge k acts at k + 2, 2 cycles
later; a fall just after edge k - 1 is first sampled at k and, resolving
late, acts at k + 3: 4 cycles later. So MISO is stable from 4 cycles after a
falling edge until 2 cycles after the next one. With SCLK low >= 7 cycles
the host has at least 3 cycles (7.5 ns) for the pads and its own setup
before it samples at the rise, and 2 cycles of hold after the fall. Below
the limits (a faster SCLK, short phases) the block may miss or merge edges;
the frame then fails its length or CRC check and is not taken.

::

   mode 0, SCLK = clk_sys / 16 (8 cycles a phase)
   clk_sys edges    |0      |8      |16     |24     |32     |40     ...
   cs_n       ~~~~\_________________________________________________ ...
   sclk       ____________/~~~~~~~\_______/~~~~~~~\_______/~~~~~~~ ...
   mosi       ----X== b7 of opcode ==X== b6 =========X== b5 ====== ...
   miso_oe    ______/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~ ... (2..4 after cs_n)
   miso       ------X== status b7 =========X== b6 ==========X== b5  ... (2..4 after fall)
   block takes MOSI at           ^ rise + 2               ^

   mode 3: sclk idles high; its first fall (before the first rise) moves nothing.
   cs_n       ~~~~\_________________________________________________ ...
   sclk       ~~~~~~~~~~~~\_______/~~~~~~~\_______/~~~~~~~\_______ ...
   miso       ------X== status b7 ==================X== b6 ======= ...

``miso_oe`` rises at the edge that sees cs_n low and falls through the gate
when the pin ``cs_n`` rises; the flop behind it falls 2 to 4 cycles later.
``miso`` is only meaningful while ``miso_oe`` is 1.

Frames
======

A frame is everything between a falling and the next rising edge of cs_n, as
seen through the synchronizer. Byte 0 on MOSI is the *opcode byte*; its bit
7 is ACK (`Acknowledged reads`_), bits 6..0 the opcode. The payload follows,
then one CRC byte. MISO carries the status byte during the opcode byte, then
the operation's answer, then the block's own CRC byte, which runs parallel to
the host's. Words are sent MSB first: byte ``[31:24]`` first. *Filler*
bytes on MOSI are any value (0x00 recommended); they count in the CRC.
Bytes marked 0x00 on MISO are zero.

=======  ==========  ======================  ===========================
opcode   name        frame length (bytes)    what it does when taken
=======  ==========  ======================  ===========================
0x01     NOP         2                       nothing (ACK, status byte)
0x02     WRITE_CMD   3 + 4 n                 n command words into the FIFO
0x03     READ_TDO    3 + 4 n                 n TDO words read (pending)
0x04     STATUS      18                      nothing (status block)
0x05     WRITE_REG   7                       one register written
0x06     READ_REG    7                       nothing (register value)
other    -           -                       error BAD_OP
=======  ==========  ======================  ===========================

After the status byte, a frame with an unknown opcode gets 0x00 on MISO to
its end, with no CRC byte: its length is unknown. So does a frame from the
byte after a time-out.

NOP
---

====  ==============  =====================
byte  MOSI            MISO
====  ==============  =====================
0     ACK, 0x01       status byte
1     CRC             CRC
====  ==============  =====================

WRITE_CMD
---------

====================  ===========================  ===============================
byte                  MOSI                         MISO
====================  ===========================  ===============================
0                     ACK, 0x02                    status byte
1                     n, words (0 .. 255)          F, command FIFO free words (0 .. 32)
2 + 4i .. 5 + 4i      command word i, MSB first    0x00
3 + 4n                CRC                          CRC
====================  ===========================  ===============================

The words are written into the FIFO's storage behind its committed words as
they arrive and become visible to the engine only at the end of a taken
frame, all n at once (`FIFOs`_). F is the free space as at the end of byte
0; n above F is error CMD_FULL; n = 0 is legal.

READ_TDO
--------

====================  ===========================  ===============================
byte                  MOSI                         MISO
====================  ===========================  ===============================
0                     ACK, 0x03                    status byte
1                     n, words (0 .. 255)          TDO words available, A (0 .. 32)
2 + 4i .. 5 + 4i      filler                       TDO word i, MSB first; 0x00 if n > A
3 + 4n                CRC                          CRC
====================  ===========================  ===============================

A is the number of TDO words waiting beyond the read that this frame
acknowledges, as at the end of byte 0; word i is the i-th of those. n above
A is error TDO_SHORT. A taken READ_TDO pops
nothing: its n words become the *pending read*.

STATUS
------

====  ===========  ===================================================================
byte  MOSI         MISO
====  ===========  ===================================================================
0     ACK, 0x04    status byte
1     filler       CMD_LEVEL: committed words in the command FIFO, 0 .. 32
2     filler       TDO_LEVEL: words in the TDO FIFO (the pending read included), 0 .. 32
3     filler       PENDING: [7] the pending read can be acknowledged, [5:0] its words P
4     filler       ENGINE: [7:4] TAP state (engine tracker), [3] idle, [2] stalled,
                   [1] engine error (the engine's sticky flag), [0] 0
5     filler       ERR_FLAGS (`Errors`_)
6+i   filler       ERR_COUNT[i], i = 0 .. 7, saturating at 255
14    filler       GOOD_FRAMES[15:8], frames taken (wraps)
15    filler       GOOD_FRAMES[7:0]
16    filler       IRQ: [3] the irq pin, [2:0] the causes before the mask
17    CRC          CRC
====  ===========  ===================================================================

Each byte is the value two clk_sys edges after the rise that completes the
byte before it.

WRITE_REG and READ_REG
----------------------

====  ===========================  ===========================  =======================
byte  WRITE_REG MOSI               READ_REG MOSI                MISO
====  ===========================  ===========================  =======================
0     ACK, 0x05                    ACK, 0x06                    status byte
1     register address             register address             0x00
2..5  value, MSB first             filler                       WRITE_REG: 0x00;
                                                                READ_REG: the register's
                                                                value, MSB first
6     CRC                          CRC                          CRC
====  ===========================  ===========================  =======================

A register is written at the end of a taken frame. An address not in the
table of `Registers`_, or a READ_REG of the write-only ERR_CLEAR, is error
BAD_OP (READ_REG then sends 0x00 as its value).

Status byte
-----------

MISO byte 0 of every frame, as at the edge that sees cs_n low:

========  ==========  ===============================================================
bits      name        meaning
========  ==========  ===============================================================
[7:6]     GOOD_SEQ    frames taken since reset, modulo 4
[5]       READ_SEQ    reads committed since reset, modulo 2
[4]       ERROR       any of the eight error flags is set
[3:2]     CMD_FREE    command FIFO free words: 0 below 8, 1 8..15, 2 16..31, 3 32
[1:0]     TDO_AVAIL   TDO words beyond a pending read that can be acknowledged (A as
                      if ACK were set): 0 none, 1 1..7, 2 8..15, 3 16 or more
========  ==========  ===============================================================

The host learns from the next frame's status byte whether a frame was taken
(GOOD_SEQ moved by one) and whether a read was committed (READ_SEQ
toggled). An error frame never moves either, whoever caused it (a cs_n
glitch makes an EMPTY frame the host did not send).

CRC-8
=====

AUTOSAR CRC8H2F, both directions: polynomial x^8 + x^5 + x^3 + x^2 + x + 1
(0x2F), initial value 0xFF, no reflection, final XOR 0xFF. Check value: CRC
of the ASCII bytes ``123456789`` is 0xDF.

* Bit step, MSB first: ``feedback = crc[7] ^ bit; crc = {crc[6:0], 0} ^
  (feedback ? 0x2F : 0)``. Both CRC registers load 0xFF at the frame start
  and step at every rising SCLK edge of the frame: the receive CRC with the
  MOSI bit taken, the transmit CRC with the MISO bit on the pin.
* Host to block: the last byte on MOSI is ``crc ^ 0xFF`` over all bytes
  before it. The block checks the frame by stepping the receive CRC through
  the CRC byte too: the frame's CRC is right exactly when the register then
  holds the residue 0x42.
* Block to host: the last byte on MISO is the transmit CRC over all MISO
  bytes before it, XOR 0xFF. Every MISO byte counts, the status byte and the
  0x00 bytes included. The host checks it the same way.

Worked example, a WRITE_REG of TCK_HALF = 32 (``05 00 00 00 00 20``),
register after each byte (computed bit by bit as above):

======  ======  ======  ======  ======  ======  ==========================
0x05    0x00    0x00    0x00    0x00    0x20    CRC byte = 0x38 ^ 0xFF
0xD1    0x84    0x5F    0xD2    0xF5    0x38    **0xC7**
======  ======  ======  ======  ======  ======  ==========================

So the frame is ``05 00 00 00 00 20 C7``. More: NOP ``01 92``; NOP with
ACK ``81 71``; STATUS ``04``, 16 bytes 0x00, ``2C``; WRITE_CMD of
one word MOVE to Run-Test/Idle (0x2000000C) ``02 01 20 00 00 0C 9D``.

Acknowledged reads
==================

The TDO FIFO has a committed read pointer; a READ_TDO only looks ahead of
it. State: the pending read of P words (the n of the last taken frame if it
was a READ_TDO, else 0) and LAST_OK (the last frame, of any kind, was taken).

* A frame *acknowledges* when its ACK bit is 1, LAST_OK is 1 and P > 0:
  the pending read was made by the frame just before. This is fixed at the
  end of byte 0.
* While it runs, an acknowledging frame reads (A and the TDO words of a
  READ_TDO) as if the P words were gone; a frame that does not acknowledge
  reads from the committed read pointer. The status byte, sent before the
  ACK bit is known, always shows TDO_AVAIL as if the frame acknowledged.
* At the end of a taken frame: if it acknowledges, the P words are popped
  and READ_SEQ toggles; then P becomes this frame's n if it is a READ_TDO,
  else 0, and LAST_OK becomes 1. A pending read that is not acknowledged by
  the next taken frame is dropped: its words stay and are returned again.
* At the end of a frame that is not taken (any error), P, the pointers and
  READ_SEQ hold; LAST_OK becomes 0 (it is part of the error state), so that
  pending read can no longer be acknowledged and the next taken frame drops
  it.

Host rule: set ACK in the frame after a READ_TDO whose answer passed the
host's CRC check, and clear it otherwise. Keep the words of read frame k
only when READ_SEQ in the status byte of the frame after k + 1 differs from
READ_SEQ in the status byte of frame k + 1; otherwise drop them, they come
again. A read is never lost (its words stay until acknowledged) and never
kept twice (an acknowledged read is popped once).

Errors
======

Each frame that is not taken has exactly one error, the first in this
order; it sets the flag, increments the counter (saturating at 255), sends
one link record and clears LAST_OK. It changes nothing else: no FIFO
pointer, no FIFO word visible to the engine, no register, no pending read,
no sequence count.

====  ===========  =============================================================  ====
code  name         when                                                           flag
====  ===========  =============================================================  ====
1     EMPTY        cs_n rose with no SCLK edge in the frame                       [0]
2     TIMEOUT      the frame still open at the (256 x FRAME_TIMEOUT + 1)-th       [1]
                   edge after the edge that opens it (the one that sees cs_n
                   low); 0 = off. Flag, counter and link record are taken at
                   that edge, unless cs_n's rise acts there; the record's bits
                   are the SCLK rises taken before that edge. The rest of the
                   frame is ignored and MISO sends 0x00 from the next byte on
3     BAD_OP       unknown opcode (a complete opcode byte); later, after the      [2]
                   length and CRC checks, a bad register address
4     LENGTH       the frame's bit count is not its operation's length: cut       [3]
                   short mid-byte or mid-word, shorter than the opcode byte,
                   or longer
5     CRC          the receive CRC does not end at the residue 0x42               [4]
6     CMD_FULL     WRITE_CMD with n above F, the command FIFO's free space        [5]
7     TDO_SHORT    READ_TDO with n above A, the words waiting                     [6]
8     ENGINE       a record from the engine (a bad command word)                  [7]
====  ===========  =============================================================  ====

Order at the end of a frame: EMPTY, BAD_OP (opcode), LENGTH, CRC, BAD_OP
(address), CMD_FULL, TDO_SHORT. So a frame whose count byte was corrupted
is judged on its length or CRC first, never on a count it did not send.
CMD_FULL and TDO_SHORT are judged against F and A as at the end of byte 0
(the values MISO byte 1 shows): free space can only grow and TDO words can
only increase while the frame is open, so a taken frame never overwrites a
word the engine has not taken and never returns a word that is not there.

ENGINE is not a frame error: it counts the engine's records (code 1
UNKNOWN_OP, 2 ZERO_LENGTH, 3 BAD_FIELD of the engine's specification), sets
flag [7] and leaves the frame state alone; the engine consumes the bad word
itself and shifts the framing of nothing.

The flags are sticky; ERR_CLEAR clears them with their counters.

Registers
=========

Written by a taken WRITE_REG, read by READ_REG; bits above a field are
ignored on write and read as 0.

=======  ===============  ======  ==================  ======================================
addr     name             bits    reset               meaning
=======  ===============  ======  ==================  ======================================
0x00     TCK_HALF         [15:0]  RESET_HALF          engine HALF; below 4 acts as 4 (engine)
0x01     TDO_SAMPLE_DLY   [15:0]  RESET_SAMPLE_DLY    engine sample delay D; 0 acts as 1
0x02     IRQ_MASK         [2:0]   0                   1 enables a cause (`Interrupt`_)
0x03     FRAME_TIMEOUT    [15:0]  RESET_TIMEOUT       frame time-out in units of 256 cycles;
                                                      0: no time-out. Legal: 0, or longer
                                                      than the longest frame the host
                                                      sends at its SCLK (at least 4 at
                                                      clk_sys / 16); a shorter time-out
                                                      fails every such frame, and one
                                                      below a WRITE_REG's length can only
                                                      be left by rst_sys
0x04     ERR_CLEAR        [7:0]   write only          bit i clears flag i and ERR_COUNT[i];
                                                      bit 7 also clears the engine's flag
=======  ===============  ======  ==================  ======================================

The engine takes TCK_HALF and TDO_SAMPLE_DLY only while it is idle: a value
written during a command stream applies from the next one. Choose them by
the engine's round-trip rule ``RT + 2 <= H + min(D, H)``.

FRAME_TIMEOUT. A frame times out when cs_n stays low more than 256 x
FRAME_TIMEOUT + 1 cycles, one more or less through the synchronizers
(`Errors`_). A frame of b bytes at SCLK period S, even duty cycle, keeps
cs_n low tCSS + (8 b - 0.5) S + tCSH cycles (first to last SCLK edge between
the two). A WRITE_REG (7 bytes) at S = 16 and the 8-cycle tCSS and tCSH is
8 + 55.5 x 16 + 8 = 904 cycles: 1 to 3 (256 to 768) time out every
WRITE_REG, so only rst_sys sets the register back, and 1 also times out a
NOP (2 bytes, 264 cycles).

Interrupt
=========

``irq`` is a flop, ``|(causes & IRQ_MASK)`` one edge after the causes:

====  ============  ===========================================================
bit   cause         level
====  ============  ===========================================================
0     TDO waiting   the TDO FIFO holds a word
1     engine idle   the engine is idle and the command FIFO is empty
2     error         an error flag is set
====  ============  ===========================================================

Records
=======

On m_evt, common format (``[31:28]`` type, ``[27]`` lost, ``[26:20]`` tag,
``[19:0]`` value), through ``vox_evt_arb``; input 0, highest, is the link
record register, input 1 the engine's record register:

=====  =======  ========================  ==========================================
type   name     tag                       value
=====  =======  ========================  ==========================================
4'h1   ENGINE   engine error code 1 .. 3  the engine's: [19:16] opcode, [15:0] word bits
4'h2   LINK     error code 1 .. 7         [19:12] opcode byte (0 below 8 bits),
                                          [11:0] the frame's bits, saturating at 4,095
=====  =======  ========================  ==========================================

A LINK record's opcode field and bits field describe the same edge, the one
at which the error is taken: the bits are the SCLK rises taken before it, and
the opcode byte is in the record whenever they number 8 or more, even when
its last rise was taken at the edge just before. The judgement at a frame's
end (`Errors`_) reads the opcode byte the same way.

Types 5 to 7 (COMMIT, CFG_ERROR, READBACK) are not used: there is no config
port. The link record register holds one record. A link error that finds it
full and not emptied at that edge is lost: it still sets its flag and
counter, and the next link record carries lost = 1. Engine records are never
lost (the engine waits for its record register to be free). A frame error
is at most one record per frame, and frames are at least 8 + 8 + 8 cycles
apart (tCSS, tCSH, tCSW), so a sink that takes one record in 20 cycles loses
none.

FIFOs
=====

Two FIFOs of 32 words of 32 bits, each a ``vox_regfile`` (DEPTH 32,
ADDR_WIDTH 5) with 6-bit pointers (the top bit tells full from empty).

Command FIFO. The engine sees the committed words: ``s_cmd_valid`` while
the committed level is above 0, ``s_cmd_data`` the word at the read
pointer; each handshake pops one. A WRITE_CMD that passes the CMD_FULL check
at byte 1 writes word i into the storage at write pointer + i as
its fourth byte arrives; those places are free, so no word the engine can
see changes. The end of a taken frame moves the write pointer by n; any other
end leaves it, and the words written are never seen.

TDO FIFO. The engine writes on ``m_tdo`` while the FIFO is not full
(``m_tdo_ready``); a full FIFO stops TCK by the engine's flow control. The
read side never pops on a read: the frame reads at the committed read
pointer (+ P when it acknowledges) + i, and only an acknowledging taken
frame moves the read pointer, by P.

Flow control and throughput
===========================

The engine shifts one bit per TCK period while the command FIFO holds words
(and, with capture, while the TDO FIFO has room). TCK stops when the FIFO
runs dry and resumes where it stopped (engine specification).

The host keeps the FIFO fed from the status bytes: the status byte of frame
k shows the free space after every frame before k; free space only grows
while the engine runs, so before frame k + 1 at least CMD_FREE(k) minus the
words of frame k are free. A host that writes 8 words when that bound is 8
or more, and sends NOP frames otherwise, never causes CMD_FULL. Reading
works the same way: TDO_AVAIL(k) gives a lower bound of the words waiting
after frame k - 1 (1, 8 or 16 for codes 1, 2, 3); TDO words only arrive
while the engine runs, so frame k + 1, acknowledging a READ_TDO k of n
words, finds at least that bound minus n words beyond its pending read. A
host that reads 8 words only when that bound is 8 or more never causes
TDO_SHORT.

Per data bit, with SCLK period S and TCK period T (in clk_sys cycles), frames
of n words and G = 24 cycles between frames (tCSS + tCSH + tCSW):

* long SHIFT without capture: one frame of 8 (3 + 4n) = 280 SCLK periods
  carries 256 TDI bits. At S = 16, T = 32: the frame takes 280 x 16 + 24 =
  4,504 cycles, the engine uses its words in 256 x 32 = 8,192; the link
  carries 1.82 times what the engine uses, so the 32-word FIFO never runs
  dry once filled and TCK does not stop. It holds while ``T >= (280 S +
  G) / 256``, about 1.1 S: f_SCLK / f_TCK >= 1.1.
* long SHIFT with capture: a WRITE_CMD and a READ_TDO of 8 words each, 560
  SCLK periods and 2G for 256 bits in and 256 out:
  ``T >= (560 S + 2 G) / 256``. At S = 16 that is T >= 35.2, so the sustained
  ratio is **f_SCLK / f_TCK >= 2.25** (8-word frames; 2.07 with 32-word
  frames, 262 bytes of both per 1,024 bits). At SCLK = clk_sys / 16 a long
  SHIFT with capture runs without a TCK stop at TCK_HALF >= 18; at TCK_HALF
  = 16 (T = 32) TCK stops for TDO room now and then, by design.

These figures are computed here; the top-level test measures them, the
first as the target (no TCK stop at S = 16, T = 32 with 8-word frames), the
second at the ratio stated.

A host that stalls (stops sending words in the middle of a SHIFT, or stops
reading TDO words once both engine TDO words and the FIFO are full) stops
TCK. Under EXTEST that trips the target's stall guard after its threshold
(vox_scan: the pins take their safe values until Test-Logic-Reset): that is
the intended protection, and the block does not try to prevent it. At the
defaults a 32-word FIFO holds 32 x 32 x 32 = 32,768 cycles of SHIFT, far
below vox_scan's default threshold of 800,000, so the host must keep
sending: a host pause longer than about threshold - 32,768 cycles under
EXTEST trips the guard.

Reset
=====

An edge that samples rst_sys high loads: the frame state idle (no frame
open; a frame in progress is dropped, and the rest of it, until cs_n rises,
is ignored), MISO 0, the output-enable flop 0, both FIFOs empty (pointers
0), P 0, LAST_OK 0, GOOD_SEQ and READ_SEQ 0, the registers their reset
values, flags and counters 0, irq 0, the link record register empty, the
arbiter and the engine as their specifications say. The FIFO storage and
the synchronizers are not reset. A frame whose cs_n fall came before the
release of rst_sys is not a frame: the block waits for cs_n high first.

Clock-domain crossings
======================

=======================  =================  ================================================
signal                   from -> to         how
=======================  =================  ================================================
sclk, cs_n, mosi         async -> clk_sys   ``vox_sync_bit`` (2) each; equal paths, so MOSI
                                            is taken with its SCLK rise
tdo                      async -> clk_sys   the engine's ``vox_sync_bit``, by its
                                            round-trip rule
cs_n -> miso_oe          async -> pin       one AND gate with a clk_sys flop; no flop takes
                                            it; bounded by the SDC as a port-to-port path
everything else          clk_sys            single clock
=======================  =================  ================================================

Checkers
========

Bound checkers (``rtl/checkers/vox_spi2jtag*_chk.sv``, simulation only):

* top: ``miso_oe`` never 1 while ``cs_n`` is 1 (at every clk_sys edge and
  at the rise of ``cs_n``); ``m_evt`` valid and data held until ready; reset
  values; a frame error commits no words, pops no read and writes no
  register;
* spi: MISO changes only at the edge that acts on a falling SCLK edge after
  a rise, or at the frame start; the bit counter counts rises of the frame;
  the CRC registers start at 0xFF;
* frame: at most one of taken / error at a frame end; an error end moves no
  pointer and writes no register; a commit of n words only with n not above
  the free space;
* cmd_fifo: level 0 .. 32; no held-back write lands on a committed place;
  ``s_cmd`` valid and data held until ready;
* tdo_fifo: level 0 .. 32; a pop never exceeds the level; no write when full;
* regs: ``irq`` equals the masked causes one edge later; flags stay set until
  ERR_CLEAR; counters never wrap; the link record held until taken.

The engine's and the arbiter's own checkers (``vox_jtag_master_chk``,
``vox_evt_arb_chk``) are bound as well.

Test plan
=========

For the tester (unit tests, a model from this specification, a top-level
test); the README lists which are written.

* CRC: the check value 0xDF, the worked examples, single-bit and burst
  errors in every byte position on both directions.
* SPI: modes 0 and 3, SCLK = clk_sys / 16, / 17, / 24, / 64 and a slow one,
  with duty cycles at the 7-cycle limit, random MOSI setup within the
  limits; MISO sampled by the host model at the rise checks the 2 .. 4
  cycle change window and ``miso_oe`` against cs_n at every cycle.
* Frames: each operation good; each error case (EMPTY, TIMEOUT with small
  FRAME_TIMEOUT, BAD_OP opcode and address, LENGTH cut mid-byte, mid-word,
  after the opcode byte and one byte too long, CRC, CMD_FULL, TDO_SHORT),
  each checked for flag, counter, record and that nothing else changed
  (FIFO contents and pointers through STATUS, registers through READ_REG,
  TAP pins idle).
* Record edges: the opcode byte's last SCLK rise stepped one cycle at a
  time across the time-out edge, and cs_n's rise stepped across it; every
  LINK record's opcode field checked against its own bits field.
* Acknowledged reads: corrupted answers (host drops, no ACK, same words
  again), lost ACK frames, a cs_n glitch between a read and its ACK,
  READ_SEQ and GOOD_SEQ by the host rule; no word lost or duplicated over
  a long random run.
* Top level: a C++ SPI host model drives IDCODE, SAMPLE/PRELOAD and EXTEST
  on a vox_scan behind the block, checked against the vox_scan model; the
  throughput figures above measured (TCK stops counted); a stalled host
  under EXTEST trips the target's guard; records lost only as stated;
  rst_sys in the middle of a frame and of a SHIFT; random initial state.
