A/B line arbitration
~~~~~~~~~~~~~~~~~~~~

Each venue holds the next expected sequence number, which advances by one for every message
delivered to decision. A packet is judged when its header reaches the head of its line buffer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Packet at the head
     - Outcome
   * - Wholly below the expected number
     - Duplicate. It is dropped at full rate without using the decoder.
   * - Covers the expected number
     - Accepted from the expected number on, once the decoder is free. A packet cut short on
       one line is therefore completed from the other.
   * - Above the expected number
     - Waits at the head. It is dropped unseen if its own FCS verdict is bad.
   * - Ended before its header landed
     - Dropped.

A waiting packet is accepted only after its own FCS verdict is good, because the sequence
number is not covered by the IPv4 checksum and a corrupted one must never move the expected
number. It is accepted, and the missing range from the expected number up to its first number is
reported as a gap, when one of the following holds:

* The other line's head has passed it. This means the other line's head packet has a good FCS
  verdict and a first number at or above the waiting packet's first number. A head whose verdict
  is still pending is waited for, because its sequence number may be corrupted.
* The other line has no lock or link and its buffer is empty.
* The packet has waited ``HOLD`` cycles at the head.
* Its own line is full, as defined under line capacity below.

When both lines wait above the expected number, the packet with the lower first number is
accepted and the gap runs only up to it, so the other line can still supply its own range. A gap
declared because the other line was down is final: messages of that range that the line carries
after it recovers are dropped as duplicates.

Only one accepted packet decodes at a time. A packet at the head of the other line waits and is
judged again when the decoder is free. If an accepted packet later fails its FCS, the range it
delivered is reported to the host as tainted and is not replayed from the other line. The decided
sequence numbers of a venue are strictly increasing, and no number is both decided and reported
as a gap.

The messages of a packet leave the feed marked good when its good verdict had arrived by the
time it was accepted, which always holds for a packet that waited above the expected number. A
packet accepted before its verdict, including a copy that waited only for the decoder, is marked
pending. The feed part gives the rule with the message slot fields.

Line capacity
^^^^^^^^^^^^^

Each line buffers 32 KiB of payload as 1,024 rows of 32 bytes, and keeps one record for every
packet it holds. Every packet starts at a new row, so a packet of payload length L takes
ceil(L / 32) rows. The records are as many as the rows, so the number of packets a line holds
is limited only by its rows.

A packet is admitted to its line if the line has at least 49 free rows (1,536 bytes and one
spare row) when its first payload byte arrives. Otherwise it is dropped and counted in
``DROPPED``.

The occupancy of a line is the number of rows taken by the packets it holds whose payload has
ended (last byte, ``cut``, or the 1,536-byte limit). A line is full when its occupancy is at least
926 rows. While a packet waits at the head nothing leaves its line, so the occupancy is the rows
of the waiting packet plus those of every packet admitted to the same line after it and already
ended. It is therefore known from the line's own payload beats. A line becomes full in the
cycle after the payload beat that ends the packet taking it to 926 rows, and a waiting packet is
released for fullness when it is judged in that cycle or later. A line that is already full
when a packet reaches the head releases that packet as soon as it is judged.

The lead bound is 29,632 bytes (926 rows). A line whose head waits is not released for
fullness while the payload held on it, with each packet rounded up to whole rows and the
waiting packet included, stays below that figure. The other line can therefore lag by up to the
lead bound and still supply the missing range. The effective hold is the smaller of ``HOLD`` and
the time that the waiting line takes to receive the lead bound. A line that is not full has at
least 98 free rows once its last packet has ended, so the packet that makes it full and the next
one after the release are both admitted, whatever their size.

The following cases set the bound for tests.

.. list-table::
   :header-rows: 1

   * - Packets on the waiting line
     - Rows each
     - Held, waiting packet included, without release
     - Released when the packet that ends is
   * - 1,536-byte payloads
     - 48
     - 19
     - the 20th
   * - Payloads of 32 bytes or less
     - 1
     - 925
     - the 926th

These rules were checked with the A/B Murphi model described in the verification plan.
