TX MAC and PCS (dzh_pcs_tx)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One dzh_pcs_tx instance per port turns the frame beats of dzh_ord into SerDes words. It adds the
preamble, SFD, padding and FCS, keeps the inter-frame gap, encodes 64B/66B blocks, scrambles them
and packs them into the TX word. Frames always start in lane 0 of a block (type 0x78), so the
start block is the first block after the gap. Blocks are made as they are needed, and a start
block takes the next block boundary at which the gap allows it.

The encoder turns one beat into up to two blocks per cycle and the gearbox loads up to two blocks
per cycle, which is what 25G needs. At 10G the word is 32 bits wide and is placed in bits 31:0 of
``tx_word`` (bit 0 is sent first). In the large build the upper bits are driven low at 10G, and at
25G the whole 80-bit word is used. The small build has a 32-bit word and runs at 10G only.

In the large build a 25G port can also send RS-FEC codewords. The encoder and the block queue are
the same, and the queue then feeds the transcoder and Reed-Solomon encoder described under
Transmit in RS-FEC links in place of the gearbox. The sections below describe the port without
FEC, which works exactly as it does in a build without RS-FEC logic.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``tx.beat[PORT]``
     - in
     - Frame beat (``dzh_tx_beat_t``): bytes in lanes 0 to count-1, no preamble, SFD, padding or FCS.
   * - ``tx.ready[PORT]``
     - out
     - The beat shown in this cycle is taken if ``valid`` is asserted.
   * - ``tx.abort_req[PORT]``
     - in
     - Abort request for the frame whose last FCS block is waiting.
   * - ``tx.fcs_waiting[PORT]``
     - out
     - The block that carries the last FCS byte is at the gearbox input, or in RS-FEC mode at the
       head of the queue or in its group, and not yet committed.
   * - ``tx.start_commit[PORT]``
     - out
     - One-cycle pulse with the word that carries the first bit of a start block, or in RS-FEC
       mode its first payload bit.
   * - ``tx.end_commit[PORT]``
     - out
     - One-cycle pulse with the word that carries the first bit of the last FCS block, or in
       RS-FEC mode bit 0 of the transcoded block that holds it.
   * - ``tx.end_aborted[PORT]``
     - out
     - Asserted with ``end_commit`` when that block was replaced by an error block.
   * - ``tx.rx_link[PORT]``
     - in
     - Link state of the port's own RX (``local_fault`` selects remote fault signalling).
   * - ``tx_word``
     - out
     - SerDes word, registered.

Beat protocol
^^^^^^^^^^^^^

A beat is taken in every cycle in which ``valid`` and ``ready`` are both asserted. ``ready``
depends only on the state of dzh_pcs_tx, never on the beat of the same cycle, and may be asserted
while ``valid`` is low. The source holds a beat unchanged until it is taken.

The rules for the source are:

* The first beat has ``first`` set and the last beat has ``last`` set. A one-beat frame has both.
* Every beat except the last has ``count`` = 16. The last beat has ``count`` from 1 to 16.
* Once the first beat of a frame has been taken, ``valid`` must be asserted in every cycle in
  which ``ready`` is asserted, until the last beat has been taken. A frame therefore has no gaps
  and dzh_pcs_tx never runs out of blocks inside a frame.
* Frames shorter than 60 bytes are allowed and are padded with zeros to 60 bytes. The FCS is
  always appended by dzh_pcs_tx.
* ``abort_req`` must be driven from a flop. It is a level that is sampled in every cycle in
  which ``fcs_waiting`` is asserted, and it is ignored in all other cycles.

``ready`` for the first beat of a frame is asserted once the previous frame has been fully turned
into blocks, which is usually well before its last block is committed. The gap to the previous
frame is kept by holding the start block at the gearbox input, not by holding ``ready`` low. A
frame offered early therefore waits inside dzh_pcs_tx, and its start block is loaded at the first
block boundary that the gap and the deficit idle count allow, exactly as for a frame offered
later. dzh_ord offers a frame this early only at 25G and behind a frame that can no longer be aborted.
``ready`` is low while ``core_rst`` is asserted.

``abort_req`` applies to whichever frame has its last FCS block waiting. While the last FCS block
of an earlier frame can still wait, the source must not assert ``abort_req`` for a later frame.

Inside a frame, ``ready`` is asserted while the block queue in front of the gearbox has room.
The queue fills in the first few cycles of a frame, after which beats are taken at the block rate
of the line, 8 beats in 33 cycles at 10G and 20 beats in 33 cycles at 25G.

Block stream
^^^^^^^^^^^^

A frame of L bytes is sent as a start block, the data blocks and a terminate block. The stream
after the start block holds the frame bytes, zero padding up to P = max(L, 60) bytes, and the
four FCS bytes. The FCS is the CRC-32 of the P bytes, complemented and sent least significant
byte first. Data block j carries stream bytes 8j to 8j+7, so beat i of the frame lands in data
blocks 2i and 2i+1 unchanged. The terminate block carries the last (P + 4) mod 8 stream bytes.

The last FCS block is the block that carries the last FCS byte. It is the terminate block unless
(P + 4) mod 8 = 0, in which case it is the last data block and a terminate block with no data
(type 0x87) follows it. Counting the start block as block 0, the last FCS block is block
n = floor((P + 11) / 8).

.. list-table:: Blocks sent by dzh_pcs_tx
   :header-rows: 1

   * - Block
     - Type
     - Contents
   * - Idle
     - 0x1E
     - Eight idle characters (0x00).
   * - Remote fault
     - 0x55
     - Two remote fault sequence ordered sets (O = 0x0, data 0x00, 0x00, 0x02).
   * - Start
     - 0x78
     - Six 0x55 preamble bytes and the SFD 0xD5.
   * - Data
     - sync 01
     - Eight stream bytes.
   * - Terminate
     - 0x87 to 0xFF
     - 0 to 7 stream bytes, then idle characters.
   * - Error
     - 0x1E
     - Eight error characters (0x1E), sent for an aborted frame or an underrun.

Remote fault blocks replace idle blocks while ``tx.rx_link[PORT].local_fault`` is asserted,
sampled when the block is loaded into the gearbox. Frames are still sent in that state, and the
bytes of the terminate block after the terminate character stay idle characters.

Scrambler and gearbox
^^^^^^^^^^^^^^^^^^^^^

Blocks wait unscrambled in an eight-entry queue. In every cycle the gearbox loads as many blocks
as it needs to fill the word, scrambles their 64 payload bits with the self-synchronizing
scrambler of IEEE 802.3 clause 49.2.6 (1 + x^39 + x^58) and adds them to its bit buffer. With W
the word width (32 at 10G, 80 at 25G) and h the number of bits held, it loads one block when
h < W, and at 25G two blocks when h < W - 66. At 10G this gives 16 loads in every 33 cycles with
intervals of 2 or 3 cycles. At 25G one block is loaded in every cycle and a second one in 7 of
every 33 cycles. The pattern does not depend on the traffic.

A block is committed in the cycle it is loaded, because the word formed in that cycle always
holds its first bit. Block k of a frame (the start block being block 0) is therefore loaded in
cycle S + floor((b + 66 k) / W), where S is the cycle in which the start block is loaded and b
is the bit of that word at which the start block begins (an even number below W).

When the queue is empty, or its head is a start block that the gap does not yet allow, the
gearbox loads an idle or remote fault block made on the spot. At 25G, when a start block is the
only block in the queue in a cycle with two loads, an idle block is loaded first and the start
block second, because the first data block is not in the queue yet. The gearbox starts empty at
reset, so the first word it forms starts a block. While RS-FEC mode lasts, its buffer is kept
empty and its scrambler at all ones, so the first word after that mode also starts a block
(RS-FEC links, Transmit). Reset sets every bit of the scrambler state to
one. A self-synchronizing descrambler does not need that, but it keeps every bit of ``tx_word``
defined from the first word after reset.

Inter-frame gap
^^^^^^^^^^^^^^^

The gap g of a frame is the number of byte times between its last FCS byte and its start block,
that is the bytes after the data of the terminate block (8 - k for a terminate block with k data
bytes, the terminate character included) plus 8 for every idle or remote fault block in between.
A deficit idle count d from 0 to 3 follows IEEE 802.3 clause 46.3.1.4. The start block goes at the
first block boundary at which g >= 9 + d, and after every frame d becomes max(0, d + 12 - g). The
count is cleared by reset. With a frame waiting, the gap is therefore 16 - k bytes if
k <= 7 - d, and 24 - k bytes otherwise, so the average gap is at least 12 bytes. The rule is the
same at both rates, and the gap after an aborted frame is the same as if the frame had not been
aborted.

Because g >= 9 and a terminate block holds at most 8 byte times of gap, at least one idle or
remote fault block is sent between the last block of a frame and the next start block.

Abort
^^^^^

The last FCS block of every frame waits unscrambled at the gearbox input. ``fcs_waiting`` is
asserted from the cycle in which it becomes one of the two blocks at the head of the queue
through the cycle in which it is loaded. If ``abort_req`` is asserted in any of these cycles, the
block is replaced by an error block when it is loaded. The abort is decided in the load cycle
also when the last FCS block and the block after it are loaded into the same word, in which case
the block after it is scrambled behind the error block.

An aborted frame of n + 1 blocks (n as in the block stream) looks as follows on the wire:

#. The start block and blocks 1 to n - 1, unchanged. The receiver gets the first 8(n - 1) stream
   bytes.
#. An error block in place of block n. The stream bytes it held, among them the last FCS byte,
   are not sent in any form.
#. When block n was a data block, the terminate block with no data (type 0x87).
#. At least one idle or remote fault block, then the next start block after the same gap as for
   a frame that was not aborted.

A receiver that follows IEEE 802.3 clause 49.2.11 reports an error for the frame. The idle block
before the next start block is needed because the receive state machine of clause 49 turns a
start block that directly follows an error block into an error, and that frame would be lost.

``end_commit`` pulses in the cycle after the load, with the word that carries the first bit of
the last FCS block or of the error block that replaced it, and ``end_aborted`` is asserted with it
for an aborted frame.

Commit point
^^^^^^^^^^^^

The last FCS block of a frame of L bytes is loaded, and its abort decided, in cycle

    E = S + floor((b + 66 n) / W),  n = floor((max(L, 60) + 11) / 8)

with S, b and W as in the gearbox section. ``end_commit`` pulses in E + 1 and ``start_commit`` in
S + 1. The start offset b is 0 to 30 at 10G and 0 to 78 at 25G.

Let T be the cycle in which the first beat is taken. When the port is idle and the gap is already
met in T, the start block is loaded in the first load cycle after T. That is S = T + 1 at 25G
and S = T + 1 to T + 3 at 10G. The commit point then lies in the following range.

.. list-table::
   :header-rows: 1

   * - Rate
     - E - T
     - Example, L <= 60 (n = 8)
   * - 10G
     - 1 + floor(66 n / 32) to 3 + floor((30 + 66 n) / 32)
     - 17 to 20
   * - 25G
     - 1 + floor(66 n / 80) to 1 + floor((78 + 66 n) / 80)
     - 7 to 8

When the start block waits for the gap, S is later than T + 1 by the wait, and the formula for
E in terms of S still holds.

Latency
^^^^^^^

The latency is counted from the cycle in which the first beat of a frame is taken while the port
is idle (the queue empty and the gap already met) to the cycle in which ``start_commit`` pulses
with the word that carries the first bit of the start block.

.. list-table::
   :header-rows: 1

   * - Path
     - 10G cycles
     - 25G cycles
   * - First beat taken to start block at the gearbox input
     - 1
     - 1
   * - Wait for the next gearbox load
     - 0 to 2
     - 0
   * - Load, scramble and word register
     - 1
     - 1
   * - Total
     - 2 to 4
     - 2

In RS-FEC mode the start block waits for its group and ``start_commit`` comes with the word that
carries its first payload bit, 4 to 10 cycles after the first beat is taken (RS-FEC links,
Transmit).

Underrun
^^^^^^^^

If the gearbox needs a block inside a frame and the queue is empty, which the beat protocol
rules out, an error block is loaded in its place, the frame goes on, and the underrun counter
counts the event.

Rate
^^^^

The port rate is the RATE bit of the RX PCS CTRL register of the same port. dzh_pcs_tx keeps its
own copy, taken from every write to that address, and shows it in STATUS.RATE. The copy only
selects the word width of its own port, so a rate change never disturbs another port. The FEC bit
of that register is kept and shown in STATUS.FEC in the same way, and the marker spacing is taken
from every write to the SPACING register of the port's RS-FEC block. While the FEC bit is set, a
change of either bit takes effect at the next frame boundary (RS-FEC links, Transmit).

The new rate applies from the cycle after the write. The block stream and the bit buffer are
kept as they are, and only the number of bits taken per cycle changes. A frame in flight is
therefore sent on at the new rate with every block unchanged, and it ends with ``end_commit`` as
usual, but the commit point formula does not hold for it. The far end loses block lock when the
rate changes, so that frame is lost on the wire. In the small build the copy is kept and shown,
and the port stays at 10G.

Reset
^^^^^

While ``core_rst`` is asserted, ``tx_word`` carries the fixed pattern 0x00FF00FF repeated over the
word, with which a receiver cannot gain block lock, and ``ready``, ``fcs_waiting`` and the commit
pulses are low. With edge R as defined under Host interface, Reset, the word launched at the edge
before edge R still carries the pattern, and the word launched at edge R starts a block. A beat
offered in the cycle before edge R is taken at edge R. A frame in progress when ``core_rst`` is
asserted is lost, and the receiver at the far end loses block lock. The counters, the rate and
FEC copies and the deficit idle count are cleared, so the port returns to 10G without FEC.

Registers
^^^^^^^^^

The registers are listed in the register map under pcs_tx. The counters wrap.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - STATUS.RATE
     - Port rate as last written to the RX PCS CTRL register, 0 for 10G and 1 for 25G.
   * - STATUS.FEC
     - RS-FEC mode as last written to the RX PCS CTRL register. Codewords are sent only while
       RATE is also set, and only in the large build.
   * - FRAMES
     - Frames whose start block was committed.
   * - ABORTS
     - Frames whose last FCS block was replaced by an error block.
   * - UNDERRUNS
     - Error blocks loaded because the queue was empty inside a frame.
   * - FEC_CODEWORDS
     - RS-FEC codewords whose last word was sent.
   * - FEC_MARKERS
     - RS-FEC codewords sent with the codeword marker.
