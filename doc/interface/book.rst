Instrument book (dzh_book)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each venue has one dzh_book. It watches the message stream of its venue on dzh_msg_if, looks up
the instrument key of every known message in a two-choice hash table, and keeps the top of book
and the last trade of every instrument. The lookup result and the state before the message go
to dzh_trig on dzh_book_if, and the message's own update is written when the message ends.

Lookup
^^^^^^

The key is field slot 0. In the cycle it lands (cycle K) both hash functions are computed, and
bucket h0(key) of sub-table 0 and bucket h1(key) of sub-table 1 are read in parallel. Each
bucket has four slots. A slot matches when its valid bit is set and its key equals the message
key. The first match in the order sub-table 0 slots 0 to 3, then sub-table 1 slots 0 to 3, gives
the instrument index and the rule index. A key with no match is a miss.

The result leaves in cycle K+3 on dzh_book_if and, as the prefetch record of the decision
interface, on ``pre[venue]`` (``valid``, ``tag``, ``hit``, ``instr``). Exactly one result is
given for every message whose key lands, in key order, and at most one per cycle.

Hash functions
""""""""""""""

Both functions are CRC remainders of the 32-bit key without reflection, initial value or final
inversion. With the key read as a polynomial k(x) of degree below 32 (bit 31 is the coefficient
of x^31),

* h0(key) is the low B bits of k(x) x^32 mod P0(x), with P0 = 0x04C11DB7 (the CRC-32 polynomial
  of IEEE 802.3),
* h1(key) is the low B bits of k(x) x^32 mod P1(x), with P1 = 0x1EDC6F41 (CRC-32C),

where B is 12 in the large build and 9 in the small build, so there are 4,096 or 512 buckets in
each sub-table. The same value is produced by a 32-bit shift register that starts at zero and
takes the key from bit 31 down to bit 0, where each step shifts left by one and XORs in P when
the bit shifted out differs from the key bit.

.. list-table::
   :header-rows: 1

   * - Key
     - Remainder P0
     - h0 large, small
     - Remainder P1
     - h1 large, small
   * - 0x00000001
     - 0x04C11DB7
     - 0xDB7, 0x1B7
     - 0x1EDC6F41
     - 0xF41, 0x141
   * - 0x12345678
     - 0x188E5750
     - 0x750, 0x150
     - 0x4BCF4339
     - 0x339, 0x139
   * - 0xDEADBEEF
     - 0x46DEC763
     - 0x763, 0x163
     - 0xBC4C781E
     - 0x81E, 0x01E

Hash tables (TBL_HASH0, TBL_HASH1)
""""""""""""""""""""""""""""""""""

A table entry is one whole bucket, and the index is venue x 16384 + bucket. Slot s of the bucket
occupies entry bits 64s+63 to 64s. An index beyond the bucket count of the build is acknowledged,
reads as zero and writes nothing, and the same holds for state indices beyond the instrument
count.

.. list-table::
   :header-rows: 1

   * - Bits of slot
     - Field
   * - 31:0
     - Key
   * - 45:32
     - Instrument index (bits 45:43 must be zero in the small build)
   * - 55:46
     - Rule index (bits 55:54 must be zero in the small build)
   * - 62:56
     - Ignored on write, read as zero
   * - 63
     - Valid

A bucket write replaces all four slots in one cycle that no lookup uses, so a lookup sees the old
or the new bucket. To move a key between its two buckets the host first writes the destination
bucket with the key added and then the source bucket without it. A lookup in between finds the
key in both, and the order above makes sub-table 0 win, so it never misses. The host must give
both copies the same indices.

Book state
^^^^^^^^^^

The state of an instrument holds the bid price and quantity, the ask price and quantity, and the
last trade price and quantity. Prices are signed and quantities unsigned, all 32 bits. A
message's rules see the state as it was before that message, including the updates of every
earlier message of the venue, whether or not that update has reached the RAM yet.

The update of a message is chosen by its ``book_op`` and replaces values with the low 32 bits of
field slots:

.. list-table::
   :header-rows: 1

   * - book_op
     - Values replaced
   * - NONE
     - none
   * - BID
     - bid price from slot 1, bid quantity from slot 2
   * - ASK
     - ask price from slot 1, ask quantity from slot 2
   * - TRADE
     - last price from slot 1, last quantity from slot 2
   * - QUOTE
     - bid price and quantity from slots 1 and 2, ask price and quantity from slots 3 and 4

A value whose field slot was not delivered keeps its old value. The update is made when the
message has ended and its lookup has hit, in message order, whatever the later verdict of the
frame. A message that ends with ``malformed`` set makes no update. The book takes ``book_op``
from the start cycle of the message.

State table (TBL_BOOK_STATE)
""""""""""""""""""""""""""""

The index is venue x 16384 + instrument.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Bid price
   * - 63:32
     - Bid quantity
   * - 95:64
     - Ask price
   * - 127:96
     - Ask quantity
   * - 159:128
     - Last trade price
   * - 191:160
     - Last trade quantity
   * - 255:192
     - Zero

A state read takes the bank read port in a cycle in which no lookup result hits. It returns the
state after every update made up to that cycle, which is the state some message of the
instrument saw or will see.

A state write is placed in the write buffer in a cycle with no update, with no message of the same
instrument in the cycle after its lookup hit, and only while the entries in use in its bank, every
key in the lookup pipeline and the updates waiting for that bank number at most four. When the message of that instrument whose state was read last is still open, its update is
made on the written state instead of the state it read. Every message therefore sees either the
whole state before the write or the whole written state with the updates of later messages, and
no update that began before the write can undo it.

Table access bound
^^^^^^^^^^^^^^^^^^

A bucket, state or rule request that has waited HOST_PATIENCE = 16 cycles for its slot holds
``msg.stall`` high until it is served. The book watches the rule requests of its venue for this,
because dzh_trig serves them in a cycle with no lookup hit. Once INIT_DONE is set, every request of
TBL_HASH0, TBL_HASH1, TBL_BOOK_STATE or TBL_RULE of the venue is acknowledged no later than
40 cycles after its request cycle, whatever the traffic. In the worst case the feed is held from
17 cycles after the request, the last key lands two cycles later, the pipeline is empty four
cycles after that and the write buffer has drained to three entries (four with an update waiting
for its message end) within five more cycles.

The hold costs the messages of the venue a few cycles of delay, so triggers that meet a held
table access are late by that much. A request served within its first 16 cycles, as in a feed
with frame gaps, does not hold the feed.

State banks and the write buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The state is held in four banks selected by instrument bits 1:0. Each bank is a pair of
single-port RAMs with the same contents. A message read goes to the copy with fewer writes
waiting (alternating when they are equal), and every update is written to both copies. Updates
wait in a write buffer of eight entries per bank, which merges updates of one instrument and from
which reads take their data. A copy writes an entry it still lacks in any cycle in which it is
not read, and an entry leaves the buffer when both copies have it.

The second copy exists because one copy cannot keep up with a read and a write per message in
the worst case. With 16-byte messages at 25G (about 0.6 messages per cycle) on different
instruments of one bank, one copy needs about 1.2 accesses per cycle, while each of the two
copies needs about 0.9. In the testbench, 200 frames of 1,500 bytes in that pattern ran without
a stall, and no write buffer held more than two entries. Messages shorter than about 15 bytes at
25G in that pattern can still fill the buffer, and then the stall below holds the feed.

Flow control
^^^^^^^^^^^^

``msg.stall`` is a register output. It is high while the write buffer of some bank could
overflow if every message already past its key, and the keys that can still land, were to
update that bank, and while a table request holds the feed as described above. The book relies on the feed showing no key from the second cycle after a cycle
with ``msg.stall`` high, for as long as it stays high. Fields and ends of messages whose key has
landed may continue during a stall. The book never drops a message.

Reset and initialisation
^^^^^^^^^^^^^^^^^^^^^^^^

core_rst clears the write buffers and the pipeline. After it the book sweeps its RAMs, writing
every bucket slot invalid and every state to zero, one row of each RAM per cycle. The sweep takes
4,096 cycles in the large build and 512 in the small build. ``msg.stall`` is high from reset
until the sweep ends, table requests that arrive during the sweep are held and served after it,
and STATUS.INIT_DONE is set when it ends. The host must wait for INIT_DONE before it sends table
requests, because the table engine timeout is 4,096 cycles by default.

Registers
^^^^^^^^^

The book registers are listed in the register map. The counters are 32 bits, wrap and are
cleared by core_rst.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - STATUS.INIT_DONE
     - The sweep after reset has ended.
   * - STATUS.STALL
     - msg.stall is high.
   * - LOOKUPS
     - Keys looked up.
   * - MISSES
     - Lookups that matched no slot.
   * - STALL_CYCLES
     - Cycles with msg.stall high after the sweep.
   * - WB_PEAK
     - Highest occupancy of any bank write buffer since reset.

A reference model can predict LOOKUPS and MISSES. It cannot predict STALL_CYCLES and WB_PEAK,
because they depend on which copy each read is steered to, on the cycles in which each copy
drains its write buffer and on the timing of table requests, none of which are visible at the
unit's ports.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Key lands on dzh_msg_if
     - K
   * - Lookup result on dzh_book_if and on ``pre[venue]``
     - K+3
   * - State before the message on dzh_book_if
     - K+4
   * - Update written to the write buffer
     - the later of K+4 and E+1, where E is the cycle of ``last``
