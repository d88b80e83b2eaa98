RS-FEC links
~~~~~~~~~~~~

A port of the large build can run 25GBASE-R with the RS-FEC sublayer of IEEE 802.3 Clause 108,
which reuses the 256B/257B transcoder, the RS(528,514) code and the codeword structure of
Clause 91. CTRL.FEC of the port's RX PCS selects the mode for both directions, because the link
partner runs the same mode in both. It takes effect only while CTRL.RATE is 25G. The small build
has no RS-FEC logic, and there CTRL.FEC reads back what was written and has no effect.

Codeword format
^^^^^^^^^^^^^^^

The 64B/66B blocks of the port, scrambled as without FEC, are taken four at a time into a
transcoded block of 257 bits (Clause 91, 64B/66B to 256B/257B transcoder). Bit 0 of a transcoded
block is sent first.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Blocks of the group
     - Transcoded block
   * - Four data blocks
     - Bit 0 is 1, and bits 1 to 256 are the four 64-bit payloads in order.
   * - At least one control block
     - Bit 0 is 0. Bits 1 to 4 hold one flag per block in order, 1 for a data block and 0 for a
       control block. The four payloads follow in order, except that bits 7:4 of the first control
       block's payload, the second nibble of its scrambled block type, are left out.

The 15 valid block types have distinct low nibbles, so the receiver restores the missing nibble
from the descrambled low nibble and scrambles it again.

Twenty transcoded blocks, 5,140 bits, are the message of one codeword. Message bit i is bit
i mod 10 of message symbol m(513 - floor(i / 10)), so the first symbol sent is the coefficient of
the highest power. The code is RS(528,514) over GF(2^10) with the field polynomial
x^10 + x^3 + 1 and the generator polynomial g(x), the product of (x - a^j) for j from 0 to 13,
where a is a root of the field polynomial. It is systematic: the 14 parity symbols are the
remainder of m(x) x^14 divided by g(x), sent after the message with the highest power first and
bit 0 of each symbol first. A codeword is 5,280 bits, exactly 66 SerDes words of 80 bits, and
codeword bit k is bit k mod 80 of word floor(k / 80) of the codeword.

The first transcoded block of every SPACING.CODEWORDS-th codeword is the codeword marker in place
of four blocks. The marker is not scrambled. Its bit 0 is 0 and bits 1 to 256 are four copies of
the 64-bit pattern of the lane 0 alignment marker of Clause 82 (M0 to M7 0xC1, 0x68, 0x21, 0x33,
0x3E, 0x97, 0xDE, 0xCC), M0 first and bit 0 of each byte first.

Receive
^^^^^^^

In FEC mode dzh_fec_rx replaces the gearbox and block lock of the port on ``rx_clk``. The byte
decoder, the FIFO, the reader and everything after them are the same as without FEC.

Alignment lock follows the alignment lock of Clause 91 for one lane. Without lock every bit
position of the RX words is searched for bits 0 to 64 of the marker. A match sets the codeword
boundary there, and the next marker is expected SPACING.CODEWORDS codewords later. A marker found
at the expected position is valid when at most 8 of its 257 bits differ from the marker. A second
valid marker gains lock, and an invalid one restarts the search. With lock, each invalid marker
counts in MARKER_ERRORS, and 4 invalid markers in a row lose lock, count in ALIGN_LOSSES and
restart the search. The marker position is still taken as the marker while lock holds, so its bits
never carry bytes. Lock falls on ``rx_rst`` and when CTRL.RATE or CTRL.FEC changes as seen on
``rx_clk``.

With lock, the RX words are shifted so that whole symbols sit in each word, and the transcoded
blocks are turned back into 64B/66B blocks as their bits arrive. A transcoded block with bit 0 set
gives four data blocks. Otherwise the flags give each block's kind, and the restored nibble
completes the first control block's type. A transcoded block with bit 0 clear whose flags show
no control block gives four blocks with an invalid sync header. The only first nibble that no
valid type has is 0, and a first control block with that nibble is completed as type 0x00, an
invalid block type, while the other blocks of its transcoded block are taken as received. Both
count in ERRORED_BLOCKS and mark a frame in progress as errored. The blocks are then descrambled
and classified as the Byte classification part of the RX PCS states. Each byte is forwarded in
the RX word in which its last bit arrives, as without FEC. Marker and parity bits carry no bytes.

The first control block of a transcoded block sends only four bits of its type, so an RX word can
finish eleven bytes. The byte decoder of the large build therefore takes eleven lanes in both
modes, and without FEC the eleventh lane stays empty. The FIFO entry of the large build carries 16
bytes, because the replay of the codeword buffer sends up to two blocks per cycle.

Bytes are forwarded only while alignment lock is held and HI_SER is low. In FEC mode the STATUS
register of the RX PCS shows alignment lock as BLOCK_LOCK and HI_SER as HI_BER, and so does
``line.link``, so LINK_UP follows them. The block lock, hi-BER and LOCK_LOSSES of the 64B/66B path
are not used.

Received data is used as it arrives, before its codeword is checked. The syndrome of every
codeword received in lock is formed from its 66 words. A codeword with a nonzero syndrome goes to
the decoder, which finds up to 7 symbol errors or flags the codeword uncorrectable. It keeps up
with a codeword in error in every codeword, and its result is known at most 132 ``rx_clk`` cycles
after the codeword's last word. The result is counted in CODEWORDS, CORRECTED, CORRECTED_SYMBOLS
and UNCORRECTABLE. The frames that a codeword with a nonzero syndrome touched are cancelled, as
Cancel and settle describes, and the frames are read again with the corrections applied, as
Codeword buffer and replay describes.

HI_SER follows the high symbol error state of Clause 91. Symbol errors are counted over windows of
SER.WINDOW codewords, with each uncorrectable codeword counted as 8. HI_SER is asserted as soon as
the count within a window exceeds SER.LIMIT and is cleared at the end of a window whose count did
not exceed it. Without lock HI_SER is low and the window restarts.

The latency of a byte in FEC mode is at most 2 ``rx_clk`` cycles longer than the latency that the
Latency part of the RX PCS gives for 25G without FEC. The receive path adds exactly one register
stage, so a byte whose last bit is in the RX word sampled at ``rx_clk`` edge e is classified and
written to the FIFO at edge e + 3 instead of e + 2, and every other rule of that part holds with
e + 3 in place of e + 2.

Receive timing
^^^^^^^^^^^^^^

The marker search, the marker check and the syndrome work on the codeword-aligned words, so their
results follow the RX words by a fixed number of ``rx_clk`` edges. Edge e below is the edge that
samples the RX word named in the table into the input register of dzh_fec_rx.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Event
     - RX word at edge e
     - Edge of the event
   * - Search match taken, marker position fixed
     - holds bit 0 of the marker
     - e + 3
   * - Marker check decided (lock gained, MARKER_ERRORS, lock lost)
     - holds codeword bit 319
     - e + 4, one edge later when the codeword starts at bit 0 of an RX word
   * - Codeword counted and decoder request made
     - holds the last codeword bit
     - e + 4, one edge later when the codeword starts at bit 0 of an RX word

The marker found by the search is not itself checked against the 8-bit rule, because it matched bits
0 to 64 exactly, and the check of a later marker covers all 257 bits. A codeword is counted in
CODEWORDS, and its nonzero syndrome goes to the decoder, when alignment lock is held in the cycle
before the edge of its decoder request, so the codeword whose marker gains lock is counted and the
one whose marker loses it is not. The decoder result is counted in the cycle it arrives, in
CORRECTED and CORRECTED_SYMBOLS when the decoder corrected the codeword and in UNCORRECTABLE
otherwise.

HI_SER counts windows in codewords as they are counted in CODEWORDS, and adds a result's symbol
errors (8 for an uncorrectable codeword) in the cycle the result arrives, so the errors of a
codeword can fall into the window after its own. HI_SER rises at the edge after the result that
takes the count past SER.LIMIT. A SER.WINDOW of 0 is taken as 1.

The FEC events ride in the FIFO entries to the counters on ``clk``, as the other events of the
front end do, so events made while the FIFO is restarting are not counted. LOCK_LOSSES of the RX
PCS does not count in FEC mode, and ALIGN_LOSSES takes its place.

Cancel and settle
^^^^^^^^^^^^^^^^^

Every line beat of a port in FEC mode holds bytes of one codeword only, because a codeword ends on
an RX word boundary and a byte is forwarded in the word of its last bit. dzh_pcs_rx marks the
stream for dzh_mac_rx with the fields of the line beat below. The marks pass the FIFO with the
bytes, so they need no crossing of their own.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``fec``
     - The beat comes from dzh_fec_rx with alignment lock.
   * - ``cw_last``
     - The beat holds the last RX word of its codeword.
   * - ``cw_left``
     - RX words of the beat's codeword after the beat's own word, 0 with ``cw_last``.
   * - ``cw_block``, ``cw_marker``
     - The codeword position of the beat's last byte, as ``frame.cw`` below gives it.
   * - ``cw_check``
     - The syndrome of the oldest codeword whose ``cw_last`` has passed and that is not yet
       checked. It comes before the ``cw_last`` of the next codeword and can share the beat of
       its own ``cw_last``.
   * - ``cw_bad``
     - With ``cw_check``, the syndrome is nonzero.

The ``cw_check`` beat of a codeword comes at most 6 cycles after its ``cw_last`` beat at the
input of dzh_mac_rx. dzh_pcs_rx writes the check into the FIFO entry of the third RX word after
the codeword's last word, so it follows ``cw_last`` through the FIFO by three entries.

A frame touches a codeword when one of its bytes, its start or its terminate is in a beat of that
codeword. The codeword of a frame's terminate is its last codeword, and for a frame whose FCS
ends the last block of a codeword this is the next codeword.

On an FEC port dzh_mac_rx gives the verdict at its usual time. A frame whose own checks fail gets
its reason as without FEC, and that verdict is final. A frame that passes them gets VERDICT_CANCEL
if an earlier codeword that it touched was found bad, and otherwise a good verdict with
``waiting`` set. A waiting verdict is settled by exactly one later settle event of its port.
When the ``cw_check`` of a codeword arrives, one settle event covers every frame of the port whose
waiting verdict has been given, that is not yet settled and whose terminate lies in that codeword
or an earlier one. With a nonzero syndrome it also covers a waiting frame whose terminate lies in
the next codeword and which touched the checked one, because a frame can close before the check
of the codeword before its last. Its range runs from the oldest to the newest of these frame ids,
and frames inside the range that have a final verdict are left as they are. ``cancel`` is set
when the syndrome was nonzero. The settle event is valid for one cycle on ``frame.settle``,
exactly 3 cycles after the ``cw_check`` beat, which is at least one cycle after the last verdict
it covers. A check that covers no waiting frame gives no settle event. A cut closes the frame in
progress with VERDICT_CUT as without FEC, and a settle event with ``cancel`` set then covers every
waiting frame of the port, so no waiting verdict survives loss of alignment, ``rx_rst``, a mode
change or a FIFO overflow. When no frame is in progress, dzh_pcs_rx marks these events with a
line beat that has ``fec`` clear after beats with ``fec`` set, and dzh_mac_rx takes it as the cut
of the codeword stream. That settle event also comes exactly 3 cycles after the beat.
``core_rst`` drops every waiting verdict.

Each consumer of verdicts (the packet records of dzh_feed, the verdict table and the pending
orders of dzh_ord and the slow path of dzh_host) treats a waiting good verdict as no verdict yet,
and applies a settle event to every one of its frames of that port inside the range whose verdict
is waiting, in the cycle it sees the event. A cancelled frame then counts as a frame with a bad
verdict of reason VERDICT_CANCEL, so an order it triggered is aborted or reported, a packet
accepted from it taints its range, and the slow path reports it as bad.

dzh_mac_rx also gives ``frame.cw`` with each frame beat, for the release of abortable orders in
dzh_ord. ``cw.fec`` is set on an FEC port, ``cw.left`` is the ``cw_left`` of the line beat that
carried the frame beat's last byte, and ``cw.block`` is the index of that byte's 64B/66B block
among the blocks of its codeword, 0 to 79, or 0 to 75 with ``cw.marker`` in a codeword that
begins with the codeword marker. A frame's terminate block follows the block of its last FCS byte,
so dzh_ord can tell from these fields, the frame's length and ``rx_bytes`` in which codeword the
terminate lies and when its settle event comes. MAC_RX
CANCELLED counts the frames with verdict VERDICT_CANCEL and the waiting frames settled with
``cancel``.

Codeword buffer and replay
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every RX word of a port in FEC mode that belongs to a codeword received in alignment lock is
written to the port's codeword buffer on ``rx_clk``, and the port's stream is read from the buffer
by one reader. While the reader stands at the write point, which is the normal case, it is
bypassed: the fast path described under Receive feeds the FIFO and the latency is that of the fast
path. After a codeword with a nonzero syndrome the reader rewinds, reads the cancelled frames
again with the decoder's corrections applied and catches up with the line, and the port then
returns to the bypass.

.. list-table:: Codeword buffer
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Capacity
     - 1,024 RX words of 80 bits (15 codewords and 34 words), in 256 rows of four words of a
       single-port RAM
   * - Write
     - One word per ``rx_clk`` cycle in alignment lock, gathered into a row and written when the row
       is full, so at most one row write in four cycles
   * - Read
     - One row per access, so up to two words per cycle on average, in the cycles without a row
       write
   * - Reach
     - The oldest 4 words are overwritten when a row completes, so the reader can read back 1,020
       words behind the write point
   * - Longest frame recovered
     - 1,534 bytes on the line (MAX_LEN 1,518 with two VLAN tags, preamble and SFD), which spans at
       fewer than 240 words from its start block to the check of its terminate codeword

A codeword's state is kept with it in the buffer: its syndrome once formed, and for a nonzero
syndrome the decoder result once it arrives (corrected with up to 7 symbol positions and values,
or uncorrectable). A codeword is checked when its syndrome is known and decoded when, in
addition, a nonzero syndrome has its decoder result.

Rewind
""""""

A codeword with a nonzero syndrome rewinds the reader when CORRECT.BYPASS is clear and the port's
stream has passed the codeword's first block, which the fast path always has. The rewind takes
effect in the cycle after the syndrome is known and is counted in REWINDS. A nonzero syndrome of a
codeword that the reader has not yet reached causes no rewind, because the reader will read it
decoded.

The restart point is the earlier of these two blocks:

* the first block of the cancelled codeword, which is block 0, or block 4 in a codeword that
  begins with the marker,
* the start block of the frame that was in progress in the port's stream at that first block, if
  any.

The second is the start block of the earliest frame that touched the cancelled codeword, since
every later frame that touched it starts inside it. A start block that an error destroyed is
therefore still read again, because the restart point is at or before it. A restart point that
lies more than 1,020 words before the write point cannot be read, and the reader then restarts at
the first block of the cancelled codeword, so the earliest frame is lost.

At the rewind the port's stream breaks as after loss of alignment (RX PCS, Codeword marks). The
frame in progress is closed with ``cut`` (VERDICT_CUT), and the settle event of the break cancels
every waiting frame of the port. The frames cancelled at a rewind are therefore those that the
check of the codeword cancels (Cancel and settle), the frame in progress, and every other frame
still waiting. All of them start at or after the restart point and are read again, except a frame
lost to the reach above.

Replay
""""""

The reader starts at the transcoded block before the one that holds the restart point, skipping
the marker and the parity, and runs its own reverse transcoder and descrambler over it, so the
descrambler and the restored nibble of the first control block are primed from the block before the
restart point. Blocks before the restart point are dropped.

As it reads, the reader applies each codeword's corrections to the words that hold the corrected
symbols. It handles each codeword by its state when it reaches the codeword's first word:

.. list-table:: Codewords read by the replay
   :header-rows: 1
   :widths: 30 70

   * - State of the codeword
     - Read
   * - Checked, zero syndrome
     - As stored. ``cw_check`` comes with its ``cw_last``, with ``cw_bad`` clear.
   * - Decoded, corrected
     - With the corrections applied. ``cw_check`` comes with its ``cw_last``, with ``cw_bad``
       clear.
   * - Decoded, uncorrectable
     - Every one of its blocks as an error block (control block type 0x1E with eight error
       characters), so a frame that touches it gets a bad verdict. ``cw_check`` comes with its
       ``cw_last``, with ``cw_bad`` set.
   * - Checked, nonzero syndrome, not yet decoded
     - Not read. The reader waits at the codeword's first word until the result arrives, at most
       132 cycles after the codeword's last word.
   * - Not yet checked
     - As stored, with the cancel armed again. ``cw_check`` comes with the first entry that the
       reader writes after the syndrome is known. A nonzero syndrome then rewinds again.

The reader sends the port's stream as FIFO entries of up to 16 bytes. Each cycle in which the FIFO
fill seen by the write side is below 6 it passes up to two blocks. A control block of type 0x1E
whose eight characters are all idle is dropped and does not take one of the two places, so a
backlog shrinks by the idle blocks of the line as well. An entry never holds bytes of two codewords,
and its marks follow Codeword marks of the RX PCS, with one difference: ``cw_left`` is the number
of words of the entry's codeword that had not been written to the buffer when the entry was
written, which is the definition of the fast path for an entry at the write point.

The reader returns the port to the bypass when all of the following hold in one cycle:

* it has read every word written to the buffer,
* no frame is in progress in its stream,
* no frame is in progress in the fast path.

The first entry of the fast path then follows the reader's last entry, with no break of the
codeword stream. Until then the reader reads each word as it is written. BEHIND counts the cycles
in which the port is not bypassed.

The row that holds the reader's read point would be overwritten when the word being written is
1,024 words ahead of the read point. The replay is then abandoned instead. The frame in progress is cut, the stream breaks
as at a rewind, and the port returns to the bypass at the next start block of the fast path.
OVERRUNS counts these.

Replayed frames
"""""""""""""""

A replayed frame is a new frame for dzh_mac_rx and every unit after it. It gets a new frame id, a
new verdict (waiting while a codeword that it touched is not yet checked, as in Cancel and settle),
and is handled by dzh_feed like any late copy of its packet. Its RX stamp is the time at which its
start block arrived on the wire. The line beat that carries its ``start`` also carries ``behind``,
the number of RX words written to the buffer after the word that holds the start block, up to the
word that the reader read last, and 0 on the bypass. The RX stamp of that frame is
T(s) + ``RX_CORR`` - b x increment, where s is the cycle of ``ts.rx_sof`` as in Frame timestamps,
b the ``behind`` of the beat and the increment the one held in cycle s. It equals the stamp that the
frame would have had on the bypass when ``rx_clk`` and ``clk`` run at the same rate and the
increment did not change.

Bypass of correction
""""""""""""""""""""

With CORRECT.BYPASS set, no codeword rewinds the reader. A codeword with a nonzero syndrome still
cancels the frames that touched it, and those frames are lost. The decoder still runs and is still
counted. A write of CORRECT.BYPASS is seen on ``rx_clk`` through a synchronizer and applies to the
next syndrome known after it. A replay in progress when it is set runs on to the write point.

Resets and faults in a replay
"""""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect on the buffer and the reader
   * - ``rx_rst``
     - The buffer is emptied, every codeword state and decoder result is dropped and the port is
       bypassed. The core side closes a frame in progress with ``cut`` as the Resets part of the
       RX PCS states, and the settle event of the break cancels every waiting frame.
   * - Loss of alignment lock
     - As ``rx_rst``, without resetting the registers on ``rx_clk``. The buffer starts again with
       the first codeword after lock is regained.
   * - Change of CTRL.FEC or CTRL.RATE
     - As loss of alignment, because it restarts alignment.
   * - ``core_rst``
     - The FIFO restarts as the Resets part of the RX PCS states, which breaks the codeword stream,
       so the reader abandons the replay and the port is bypassed. CTRL.FEC and CORRECT.BYPASS return to 0
       and the FEC counters are cleared.

Transmit
^^^^^^^^

In FEC mode dzh_pcs_tx turns the blocks of its encoder into transcoded blocks, codewords and
80-bit words in the format above. A slot counter runs over the 66 words of a codeword, one word
per cycle. Word 64 carries the last 20 message bits and the parity symbols 13 to 8, and word 65
the parity symbols 7 to 0. A transcoded block is sent in the cycle that forms the word carrying
its bit 0, which for transcoded block j of a codeword is word floor(257 j / 80). No group is sent
in words 64 and 65 or with the marker, which takes the place of transcoded block 0.

Blocks wait unscrambled in a group of four. They are taken from the block queue as soon as the
frame source offers them, up to two in a cycle, except in the cycle in which a group is sent. In
that cycle the group is completed with idle or remote fault blocks (error blocks inside a frame,
counted as underruns), its four blocks are scrambled and transcoded, and the parity of the
codeword is computed 8 symbols at a time, one word behind the words sent. The 64B/66B rules for
the gap and the deficit idle count apply to the blocks in group order, so the next start block
still follows at least one idle block.

A start block is taken into the group only where the rest of the group can still be filled
before it is sent. Its data blocks arrive two in a cycle from the cycle after it, so with c
cycles left until the group is sent the start block goes to place 0 for c >= 3, to place 1 for
c = 2 and to place 3 for c = 1, with idle blocks before it, or to a later place if the gap or the
blocks already in the group require. Otherwise it waits for the next group.

``tx.start_commit`` pulses with the word that carries the first payload bit of the start block.
``tx.end_commit`` pulses with the word that carries bit 0 of the transcoded block that holds the
block with the last FCS byte. ``tx.fcs_waiting`` is asserted from the cycle in which that block
becomes one of the two blocks at the head of the queue through the cycle in which its group is
sent, the cycle before ``end_commit``. An abort request seen in any of these cycles replaces the
block with an error control block, which is transcoded as a control block, so an aborted frame
never ends with a valid FCS. A request in the cycle of ``end_commit`` comes too late, because
``tx_word`` is a register and the word with bit 0 and the flags of the transcoded block was formed
in the cycle before. At least one idle block still precedes the next start block after an abort.

Let T be the cycle in which the first beat of a frame of L bytes is taken and E the cycle before
``end_commit``. Over every position of the groups, the parity and the marker,

    E >= T + 1 + D,  D = 3q + floor(q / 5) + 1 + floor((r + 1) / 2)

with n = floor((max(L, 60) + 11) / 8) as in the block stream of the TX PCS, q = floor(n / 4) and
r = n mod 4. For n up to 63 it is the least value over those positions, and dzh_ord uses it for
the release of abortable orders on an FEC order port.

The latency from the first beat, taken while the port is idle, to ``start_commit`` is 4 to 7
cycles, and up to 10 cycles when the marker comes first.

FEC_CODEWORDS counts the codewords whose last word was sent and FEC_MARKERS those sent with the
marker.

A change of CTRL.FEC, or of CTRL.RATE while CTRL.FEC is set, takes effect at the next frame
boundary, once every block of the last frame, its terminate block and the idle or remote fault
block after it are on the wire. A change of CTRL.RATE with CTRL.FEC clear takes effect at once,
as the Rate part of the TX PCS states.

Let the write that changes the mode be taken in cycle w. The switch cycle D is the first cycle
after w in which the path that sends meets the condition below for its mode.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Mode left
     - Condition in cycle D
   * - 64B/66B
     - The terminate block of the last frame and the block after it were loaded into the gearbox
       before D, and no start block is loaded in D.
   * - FEC
     - No block waits in the group, and no start block is taken into it in D. The transcoded
       block that holds the last frame's terminate block has its last bit in the word formed in
       D or in an earlier word. When the terminate block is the last block of its group, so has
       the next transcoded block, which begins with the idle block after it.

The word formed in D, on ``tx_word`` in cycle D + 1, is the last word of the old mode, and the
first word of the new mode is on ``tx_word`` in cycle D + 2. A frame whose start block was not
loaded or taken into a group by D is sent in the new mode. The first word in FEC mode begins a
codeword with the marker, and the codeword in progress when FEC mode ends is cut after the word
formed in D. The first word in 64B/66B mode begins a block, because the gearbox buffer is kept
empty while FEC mode lasts. Both paths start their scrambler from all ones when they take over the
line, so the first block after a change is scrambled from that state in either direction. Each
path keeps its gap count over its own blocks, so the gap across a change is only known to hold the
idle block after the terminate. The far end loses block or alignment lock at every change.

Resets and mode changes
^^^^^^^^^^^^^^^^^^^^^^^

``rx_rst`` alone drops alignment lock, and the core side closes a frame in progress as the Resets
part of the RX PCS states. ``core_rst`` returns CTRL.FEC to 0 with CTRL.RATE, so the port restarts
at 10G without FEC and must be set again. The FEC counters are cleared only by ``core_rst``. A
write that changes CTRL.FEC restarts alignment on the RX side of the port, which cuts a frame in
progress as lock loss does. Codeword buffer and replay gives the effect of each on a replay in
progress.

Latency targets
^^^^^^^^^^^^^^^

The targets of Latency measurement hold for ports with FEC off. With FEC, the latency end point is
the word that carries the first payload bit of the order's start block.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Pairing
     - Target over 10,000 random triggers
   * - 25G FEC feed port, order port without FEC
     - At most 2 cycles above the same pairing without FEC, spread at most 3 cycles
   * - 25G FEC order port, any feed port
     - At most 30 cycles, spread at most 7 cycles, the marker included

After one cancel, with CORRECT.BYPASS clear and frames at line rate, the port must return to the
bypass within 2,000 cycles of the rewind, with 64-byte and with 1,500-byte frames. No frame may be
lost at dzh_mac_rx to a codeword that the decoder corrects.
