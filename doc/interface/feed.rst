Feed arbitration and decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each venue has one dzh_feed. It takes the UDP payload of its two lines (line A on port 2v,
line B on port 2v+1), buffers each line, judges every packet by its sequence numbers against
the venue's next expected number, and decodes the accepted packets message by message with
templates loaded by the host. Decoded messages and their fields go to dzh_book and dzh_trig on
the message interface, and gaps, tainted and malformed ranges go to the host as feed events.

The rules for choosing between the two lines are given in the A/B line arbitration part. This
part gives the packet format, the templates, the line buffers and the details of the arbitration
that are particular to dzh_feed.

Packet format
^^^^^^^^^^^^^

The UDP payload starts with a packet header of 12 bytes, followed by the messages back to
back. All multi-byte header fields are big-endian. Payload offset 0 is the first byte after
the UDP header.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Offset
     - Bytes
     - Field
   * - 0
     - 8
     - Sequence number of the first message.
   * - 8
     - 2
     - Message count.
   * - 10
     - 2
     - Reserved, ignored.
   * - 12
     -
     - First message.

A message starts with its length and its type. The length counts the whole message, including
the length and type bytes. Message offset 0 is the first length byte.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Offset
     - Bytes
     - Field
   * - 0
     - 2
     - Length, big-endian, at least 3.
   * - 2
     - 1
     - Type.
   * - 3
     - length - 3
     - Body, decoded by the template of the type.

Message i of a packet (counting from 0) has the sequence number of the header plus i. Bytes
after the counted messages are ignored. The payload ends at the last byte that the IPv4 total
length covers, and FCS or padding bytes are never read.

Templates
^^^^^^^^^

The type byte indexes the template tables directly. Types 32 to 255, and types whose
``TBL_MSG_TYPE`` entry is disabled, are unknown. An unknown message is skipped by its length.
It still takes its sequence number and is shown on the message interface with ``known``
clear and no fields.

Each type has up to eight field descriptors. A field occupies message bytes ``offset`` to
``offset + width - 1``. Its value is sign- or zero-extended to 64 bits and placed in the field
slot that the descriptor names. Slot 0 is the instrument key. If two enabled descriptors of
one type name the same slot, the lower-numbered descriptor fills it and the other is ignored.

Table entries are written and read through the table bus. Bits that the tables below do not
name are written as zero and read as zero.

.. list-table:: ``TBL_MSG_TYPE`` entry, index = venue x 32 + type
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 0
     - enable
     - The type is known.
   * - 6:4
     - book_op
     - Book update made at message end (``dzh_book_op_e``), see below.

.. list-table:: ``TBL_FIELD_DESC`` entry, index = venue x 256 + type x 8 + descriptor
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 0
     - enable
     - The descriptor is used.
   * - 1
     - little
     - Byte order: 0 big-endian, 1 little-endian.
   * - 2
     - signed
     - 1 sign-extends the value, 0 zero-extends it.
   * - 5:4
     - width
     - Field width: 0 one byte, 1 two bytes, 2 four bytes, 3 eight bytes.
   * - 10:8
     - slot
     - Field slot (0 is the instrument key).
   * - 23:16
     - offset
     - Message offset of the first field byte.

The book update of a type is shown as ``book_op`` on every slot of the message. dzh_book
applies it in the cycle that shows ``last`` with ``known`` set and ``malformed`` clear, using
the field values shown earlier for that message.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - book_op
     - Update
   * - BOOK_OP_NONE (0)
     - None.
   * - BOOK_OP_BID (1)
     - Bid price from slot 1 and bid quantity from slot 2.
   * - BOOK_OP_ASK (2)
     - Ask price from slot 1 and ask quantity from slot 2.
   * - BOOK_OP_TRADE (3)
     - Last-trade price from slot 1 and quantity from slot 2.
   * - BOOK_OP_QUOTE (4)
     - Bid price and quantity from slots 1 and 2, ask price and quantity from slots 3 and 4.
   * - 5 to 7
     - Reserved, treated as none.

A slot that the message did not fill leaves the corresponding book value unchanged.

The tables are double-buffered. Table writes and reads reach the shadow copy only. A write of 1
to ``COMMIT.GO`` sets ``STATUS.COMMIT_PENDING``. The decoder then copies the whole shadow into
the active copy in one cycle at the next packet boundary, when no packet is being decoded, and
clears the pending bit. That copy holds the next packet header for one cycle. Every packet is
therefore decoded by one consistent set of templates. A table access is acknowledged in the
cycle after its request.

Line buffers
^^^^^^^^^^^^

Each line has a cut-through buffer of 32 KiB, four single-port RAMs of 256 rows of 32 bytes,
written through a write register and read back through a read register.
Every payload byte is written to it in gathered rows, and every packet starts at a new row. A
byte of payload offset o sits in column o mod 32. While the decoder keeps up with a line, its
bytes are passed to the decoder in the cycle they arrive and the RAM copy is never read. When
the decoder falls behind, it reads the rows back through a four-row read queue. A line writes
one row for every 32 bytes and one at each packet end, and writes take priority over reads.

A packet is buffered only if its line has at least 49 free rows (1,536 bytes and one spare row)
when the first payload byte arrives. Otherwise the packet is dropped and counted in ``DROPPED``. A payload longer than 1,536 bytes is cut there, and its
packet is dropped at the head.

Sequence numbers
^^^^^^^^^^^^^^^^

The venue holds the next expected sequence number E. A packet is judged in the first cycle in
which its whole header is present at the head of its line, and judged again in every later
cycle until it is accepted or dropped. With S the header sequence number and N the message
count:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Packet at the head
     - Outcome
   * - ``ENABLE`` clear, or payload cut at 1,536 bytes
     - Dropped, counted in ``DROPPED``.
   * - Payload shorter than 12 bytes
     - Dropped, counted in ``MALFORMED``.
   * - N = 0 or S + N <= E
     - Duplicate, counted in ``DUPLICATES``.
   * - S <= E < S + N
     - Accepted when the decoder is free, counted in ``PACKETS``. Messages S to E - 1 are walked
       but not shown.
   * - S > E, verdict bad
     - Dropped unseen, counted in ``DROPPED``.
   * - S > E, verdict good, released
     - A gap event for E to S - 1 is sent and counted in ``GAPS``, and the packet is accepted.
   * - S > E otherwise
     - Waits at the head. ``STATUS.WAITING_A`` or ``STATUS.WAITING_B`` is set.

Dropped packets, including duplicates, drain from their line at up to 16 bytes per cycle (32 for
the first beat) beside the decoder, so a line can drop while the other line is being decoded. A
waiting packet is released when one of the following holds in the cycle it is judged:

* The head of the other line has a whole header, a good verdict and S at or above this S.
* The other line holds no packet and its receive side is down: ``block_lock`` clear, or
  ``hi_ber``, ``local_fault`` or ``in_reset`` set. A remote fault alone does not count.
* The packet has waited ``HOLD`` cycles at the head.
* Its own line is full, that is its ended packets take at least 926 rows, as given in the A/B
  line arbitration part.

When both heads can be accepted in one cycle, a packet that covers E goes before a released one
and line A goes before line B. The decoder's input is switched between the lines one cycle
ahead, so a packet on the line not served last is accepted a cycle later when its first payload
beat already holds the whole header.

E becomes a message's number plus one in the cycle that message starts. When an accepted packet
ends normally, or is ended by a malformed message, E becomes S + N. When its frame was cut short
(``cut`` on the payload beat, or a payload beyond 1,536 bytes), E stays after the last message
shown, and the rest of the range is left to the other line or to a later gap. A sequence number
that has been shown is never shown again.

When an accepted packet fails its FCS, a tainted event covers the messages of the packet that
were shown. It is sent when both the end of the packet and its verdict are known.

Waiting verdicts
^^^^^^^^^^^^^^^^

On a port in RS-FEC mode a good verdict can arrive with ``waiting`` set, and a settle event of
the port later makes it final (Dezhou-T2T interface specification, RS-FEC links, Cancel and
settle). dzh_feed takes a waiting good verdict as no verdict yet wherever a packet's verdict is
held: the packet records of the line, the decoder's queue and the packets that the decoder has
finished. A settle event on ``line_a.settle`` or ``line_b.settle`` applies, in the cycle it is
seen, to every packet of that port in its range whose verdict is waiting. Packets in the range
that have a final verdict or no verdict are left as they are.

A settle with ``cancel`` clear acts as a good verdict arriving in that cycle, and one with
``cancel`` set acts exactly as a bad verdict. A cancelled packet that waits above E is therefore
dropped unseen and counted in ``DROPPED``, and one that was accepted before its settle has its
shown messages reported by a tainted event and counted in ``TAINTED``. A packet accepted while
its verdict waits is stamped ``VSTATE_PENDING``.

Each line keeps up to 16 packets whose waiting verdict has moved to the record RAM and is not yet
settled, and the decoder keeps up to 16 finished packets of each line whose verdict is not final.
Between two settle events a 25 Gb/s port ends at most ten frames of 64 bytes or more, so both
limits hold with room. A packet that finds no free place in the record RAM is taken as cancelled.

The host writes E through ``EXPECTED_LO`` and then ``EXPECTED_HI``. The write of
``EXPECTED_HI`` loads both halves in the next cycle. It must be made while ``ENABLE`` is clear
or while no packet is being decoded, because a packet in progress goes on updating E.

Malformed messages
^^^^^^^^^^^^^^^^^^

A message is malformed when its length is below 3, when an enabled descriptor of a known type
ends beyond its length (offset + width > length), or when it runs past the end of the payload.
A counted message whose header never arrives because the payload ends first is missing and is
handled in the same way. A malformed or missing message ends the packet. A malformed message
that is shown is closed in the cycle the fault is found, with ``last`` and ``malformed`` set
and no further fields. A message found malformed at its start (by its length or its
descriptors) shows no field at all, not even one that ends before the type byte. A message that
runs past the end of the payload shows every field that lies wholly inside the payload, each in
the cycle its last byte arrives, so rules can act on them before the message is closed, and
never shows the others. A missing message is not shown. A malformed event then reports the
range from that message (or from E, if that is later) to S + N - 1, and ``MALFORMED`` counts
the packet. dzh_book makes no update for a message with ``malformed`` set.

A frame that was cut short is not malformed. A message that it leaves open is closed with
``last`` and ``malformed`` set in the same way, but no malformed event is sent, and the messages
after it are not reported.

Message interface
^^^^^^^^^^^^^^^^^

Messages are shown on ``msg.msg`` (``dzh_msg_t``) as described in ``dzh_pkg``. The following
rules are the feed's part of that contract.

* A message starts in the cycle in which its type byte reaches the decoder. It is shown in slot
  1 in that cycle with ``start`` set, and in slot 0 in later cycles.
* Slot 0 is valid only in a cycle in which the message lands a field or ends.
* A field is shown in the cycle in which its last byte reaches the decoder. A field that ends
  before the type byte is shown in the start cycle.
* ``last`` is set in the cycle in which the message's final byte reaches the decoder, or in the
  cycle in which it is found malformed.
* ``seq`` is the message's own number, and ``tag`` counts shown starts modulo 16.
* ``port``, ``frame_id`` and ``rx_ts`` are those of the frame that carried the packet.
  ``rx_ts`` is ``ts.rx_ts[port]`` taken with the first payload byte.
* ``vstate`` is the verdict state that the packet record held when the packet was accepted,
  as given below. It is the same for every message of the packet.
* ``book_op`` and ``type_index`` (the low 5 bits of the type byte) are shown in every valid
  cycle of the message.

The packet record of a line holds its frame's verdict as it arrives. When the packet is
accepted, every message it shows is stamped with the state the record holds in that cycle,
a verdict arriving in the same cycle included:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Record at acceptance
     - ``vstate`` of every message
   * - Verdict received and good, or waiting verdict settled good
     - ``VSTATE_GOOD``
   * - No verdict yet, waiting verdict, or verdict bad
     - ``VSTATE_PENDING``

A packet that waited above E is released only with a good verdict, so it is always
``VSTATE_GOOD``. A packet accepted before its verdict is ``VSTATE_PENDING`` and stays so even
when its verdict arrives while it is decoded, including a copy that first waited for the decoder
while the other line's copy was decoded. A bad verdict of an accepted packet is reported by the
tainted event. The feed never shows ``VSTATE_BAD``.

At most one message starts per cycle. When a beat holds a second type byte, the rest of the beat
from that type byte onward is walked in the next cycle, and the line holds its next bytes for
that cycle.

At most one key lands per cycle. When the key of the message that is starting would land in the
same cycle as the key of the message before it, the younger message's start, with the rest of
the beat, is held for a cycle. This can only happen when two keys end within 16 bytes of each
other, so it never happens for messages of 16 bytes or more whose keys sit at one offset.

Asserting ``msg.stall`` in cycle t stops the message walk in cycle t, so the message slots
carry nothing in cycle t + 2. A message already past the walk is shown in cycle t + 1. The
decoder takes up to two beats into its own queue while the walk is stopped, and further bytes
wait in the line buffer.

Latency
^^^^^^^

A byte that arrives on the payload beat of a line in cycle t reaches the decoder in cycle t
when the line buffer is bypassed, and a field whose last byte it is appears on ``msg.msg`` in cycle
t + 3. A message start appears in the same way three cycles after its type byte. The decoder
takes the whole beat in the first cycle, finds the message boundaries and reads the templates
in the second and extracts the fields in the third. None of these steps depends on byte lane,
key position or message position.

This fixed latency holds whenever the decoder has kept up with the line, for messages of 16
bytes or more whose keys sit at one offset. A beat holds at most 16 bytes while the line buffer
is bypassed, so it can then never hold two type bytes or two keys. It does not hold for bytes
that were held back by ``msg.stall``, by a second start or key in one beat, by a packet waiting
for its verdict or by a table commit. Once held back, a line catches up at 16 bytes per cycle
(32 for the first beat of a packet), less the cycles in which its RAM is busy. A switch between
the lines can cost one cycle, as described above.

Feed events
^^^^^^^^^^^

Events go to ``hostq.event_in[VENUE]`` (``dzh_feed_event_t``) with ``venue`` set to the venue
and ``session`` zero. ``first_seq`` is the first number of the range and ``count`` its length,
which saturates at 2^32 - 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - kind
     - Range
   * - FEV_GAP
     - E to S - 1, when a packet above E is accepted.
   * - FEV_TAINTED
     - The shown messages of an accepted packet whose verdict was bad or cancelled.
   * - FEV_MALFORMED
     - From the malformed or missing message (or E) to the last counted message.

Events leave in the order they were raised, at most one per cycle, through a queue of 8. An
event that finds the queue full is lost and counted in ``EVENTS_LOST``. The tainted events of
finished packets leave at most one per line in a cycle, so a settle that cancels several of them
raises their events over several cycles, after events that later packets may have raised.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - A table write and a commit copy in one cycle
     - The copy takes the shadow as it was before the write. The host waits for the write's
       acknowledgement before it writes ``COMMIT``, so this only happens when a write follows
       a commit that is still pending.
   * - A commit pending and a packet header at the head
     - The copy is made first and the header is judged in the next cycle.
   * - ``EXPECTED_HI`` written while a packet is decoded
     - The host value is loaded, and the packet goes on updating E from it.
   * - Both line heads acceptable in one cycle
     - The packet that covers E goes first, then line A before line B.
   * - Events of several kinds in one cycle
     - They enter the queue in the order gap, malformed, tainted.

Reset
^^^^^

``rst`` empties both line buffers and the event queue, ends any packet in progress without
further events, clears the counters, E and ``ENABLE``, sets ``HOLD`` to its reset value and
clears the enable bit of every template entry in both copies. The other template bits are not
reset. Payload beats that arrive while ``rst`` is asserted are discarded, and so are the later
beats of a packet whose first beat arrived during reset. The unit takes payload beats, table
requests and CSR requests from the first cycle after ``rst`` is released.
