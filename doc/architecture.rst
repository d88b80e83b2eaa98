Dezhou-T2T microarchitecture
============================

Dezhou-T2T joins the SerDes of the line ports to the host. Market data enters on the feed ports
and is decoded while it arrives. When a message satisfies a rule and passes the risk gate, an order
leaves on an order port as a TCP segment, normally before the frame that triggered it has ended.
From the RX clock-crossing FIFOs onward everything runs on one core clock of 322.265625 MHz, which
is also the TX word clock of every port.

.. code-block:: text

   feed RX  -> pcs_rx -> mac_rx -> parse -> feed (lines A, B) -> book -> trig --+
   order RX -> pcs_rx -> mac_rx -> parse ---------------------------+          |
                                     |                              v          v
                                     +-> host slow path      ord <------ risk (both venues)
                                                              |
                                                              v
                                                           pcs_tx -> TX words
   host AXI4-Lite and AXI4-Stream <-> host <-> CSR bus, table bus, host queues
   ts beside every unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 10 46 30

   * - Unit
     - Instances
     - Job
     - Main storage
   * - dzh_pcs_rx
     - one per port
     - Word gearbox, block lock, descrambler, byte decode, clock-crossing FIFO, BER and link
       fault monitors
     - FIFO flops
   * - dzh_mac_rx
     - one per port
     - Preamble and SFD, running CRC-32 and verdict, runt and oversize, VLAN tags
     -
   * - dzh_parse
     - one per port
     - Ethernet, VLAN, IPv4, UDP and TCP headers, IPv4 checksum, multicast filter,
       classification
     - Filter entries in flops
   * - dzh_feed
     - one per venue
     - A/B arbitration, per-line cut-through buffers, template decoder
     - Line buffers, decoder tables in flops
   * - dzh_book
     - one per venue
     - Hash lookup, top-of-book and last-trade state with forwarding
     - Hash buckets, state banks
   * - dzh_trig
     - one per venue
     - Rule fetch, condition evaluation, action, fixed decision delay
     - Rule table
   * - dzh_risk
     - one
     - Per-instrument and per-session checks of both venues in trigger order
     - Risk state banks, limit profiles
   * - dzh_ord
     - one
     - Every TX frame source, scheduling per port, templates, sequence allocation, checksums,
       ACK processing, order log
     - Order queues, templates, host frame buffers
   * - dzh_pcs_tx
     - one per port
     - MAC TX, 64B/66B encoder, scrambler, gearbox, abort
     -
   * - dzh_host
     - one
     - AXI4-Lite, CSR bus, table engine, AXI4-Stream queues
     - Log, slow-path and event buffers
   * - dzh_ts
     - one
     - Time counter and frame timestamps
     -

The package ``dzh_pkg`` holds both build parameter sets, the beat and record types passed between
units and every reason code. Field widths inside records do not change with the build, so record
formats are the same in both. Units talk through SystemVerilog interfaces with modports. Links
between two units (line, frame, parse, message, book) have one interface instance per port or per
venue. Buses with many sources (CSR read data, table responses, TX ports, decisions, host queues)
are one interface instance holding an unpacked array, and each unit instance drives only the
element given by its port or venue parameter.

Clocks and resets
-----------------

Only the front of dzh_pcs_rx runs on ``rx_clk[p]``: input register, gearbox, lock, descrambler,
decoder, BER and fault monitors and the FIFO write side. Each domain has its own synchronous reset.
The FIFO pointers, the reset state of the other domain, the link state and the configuration
cross through ``dzh_sync_bits`` (independent bits, Gray-coded pointers and slow levels). The FIFO
entries do not. They are read on ``clk`` straight from the storage flops, which is safe because an
entry's data reaches the core registers within one ``clk`` cycle, while the write pointer that
shows the entry takes two synchronizer stages. The constraints hold that path to one cycle and
bound the skew of the pointer bits (Synthesis and timing, Clock crossings). A reset of one domain
alone is specified in the interface specification.

The library also holds ``dzh_sync_pulse``, which carries single pulses as a toggle. It is in both
file lists, but neither build instantiates it. A reset of its source or destination alone can
leave the two toggles unequal, and the destination then gives one extra pulse.

RX path
-------

dzh_pcs_rx forwards each byte in the RX word in which its last bit arrives. Once locked, the
gearbox knows where the sync headers sit in the word, strips them and descrambles the payload
with x^58 + x^39 + 1, so the payload is a byte-aligned stream. The block type byte is the first
payload byte of a control block, so every byte can be classified as it lands. A 10G word yields 3
or 4 bytes and a 25G word 9 or 10.

The FIFO into the core clock holds one entry per RX word, eight deep, with Gray-coded pointers.
The reader takes an entry as soon as the synchronized write pointer shows it and merges two entries
into one beat when their bytes fit 16 lanes and do not belong to two frames. At 25G one word can
hold the last byte of a frame and the preamble of the next (a terminate block with seven data
bytes, then a start in lane 4), so the reader splits such an entry over two cycles. Above a high
mark the write side deletes an entry that carries only idle, and a cycle with nothing to read is an
empty cycle that every later unit tolerates.

The line beat into dzh_mac_rx carries up to 16 bytes of one frame in arrival order, with the start
at lane 0 and the terminate after the last byte. dzh_mac_rx checks preamble and SFD, runs CRC-32 on
every byte and broadcasts the verdict within two cycles of the terminate. Its frame beat carries the
frame's byte offset of lane 0, a lane mask, the port and a 16-bit frame id. FCS bytes are passed
on and consumers bound payloads by the IP length. dzh_parse parses headers in place, with no
realignment, and publishes the frame's end offset as soon as the IPv4 total length lands.

Decision path
-------------

dzh_feed keeps, per venue, the next expected sequence number and judges each packet at the head of
its line buffer. Each line has a 32 KiB buffer in four single-port 256 x 256 macros, written in
gathered 32-byte rows through a write register, read through a read register and bypassed when
empty, and keeps its packet records in a RAM. The decoder takes each beat whole into a two-beat
queue, walks message boundaries by their length fields in the next cycle, starting at most one
message per cycle, and extracts the fields in the cycle after, so every field is presented three
cycles after its last byte lands. The descriptor tables are held in flops. Because a beat can end one message and start the next, the
message interface has two slots: the older message and the one starting in the cycle.

dzh_book hashes the key in the cycle it lands and reads one bucket in each of two sub-tables of
four-way buckets. The matching slot gives the instrument index, which addresses the state banks,
and the rule index, which dzh_trig reads in parallel. dzh_trig evaluates conditions as their
operands exist and fires the decision a fixed number of cycles after the last field the rule
reads, equal to the path in which the key is that field, so latency does not depend on the key's
position. Two decisions of one venue can fall in one cycle, so each venue has two decision lanes.

dzh_risk receives the instrument of each message from the lookup before the decision, reads the
per-instrument state early and runs every check in two cycles once the decision arrives. Up to two
decisions per venue per cycle are chained in trigger order (venue 0 before venue 1, older message
first), so orders in one cycle or in consecutive cycles see each other exactly as if applied one
at a time. Host adjustments and session host frame reservations enter the same pipeline as slots.

TX path
-------

dzh_ord owns every TX frame source. On order ports each session has a four-entry order queue, and
at each frame boundary the scheduler starts the oldest released order at the head of any session
queue, otherwise a host frame. Sequence numbers and IPv4 IDs are allocated at frame start, never
before the previous frame on the port has committed its last block, so an abort can return its
range. Checksums are finished incrementally from the patched fields. An abortable order is
released once its trigger verdict is sure to arrive before dzh_pcs_tx commits the block that
carries the order's last FCS byte. The time is predicted from the trigger frame's IPv4 total
length, the bytes already received and the rates of both ports. A trigger frame that carries
bytes after its IPv4 datagram gets its verdict later than predicted, so its order is aborted
while the verdict is pending. The order then keeps its range in its log hold entry and holds its
session, and it is sent again whole once the verdict is good, or dropped and its range returned
once it is bad. dzh_pcs_tx pulls 16-byte beats
just in time, encodes up to two 64B/66B blocks per cycle, scrambles at the gearbox input and keeps
the block that carries the last FCS byte unscrambled until its first bit is committed, so an abort
can still replace it with an error block.

Host and time
-------------

dzh_host turns each AXI4-Lite access into a request on the CSR bus, which every unit decodes for its
own registers. Every unit returns read data a fixed two cycles after the request, zero when the
address is not its own, and the host ORs them. Table entries move over a separate table bus: the
host stages an entry in eight 32-bit registers and issues one command, and the owning unit writes
the whole entry into its RAM in one slot that its pipeline leaves free, then acknowledges. The
register map is written once in ``regs/*.yaml``, from which ``scripts/regmap.py`` generates the
SystemVerilog constants, the C header and the register tables of the specification.

dzh_ts keeps 64-bit nanoseconds and a 32-bit fraction. The carry out of the low nanosecond word is
applied to the high word one cycle later, so no stage holds a 64-bit carry chain.

Storage
-------

Every RAM is a ``dzh_ram_sp`` instance: single port, no write mask, read data in the next cycle.
In synthesis an array over 4,096 bits becomes a tiling of the ASAP7 fakeram macros, and smaller
arrays stay in flops. Small arrays with a read and a write port use ``dzh_ram_1r1w``, which is
limited to 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Array (per venue unless noted)
     - Large build
     - Port use
   * - Hash sub-tables
     - 2 x 4,096 buckets of four slots
     - one read per message, host writes
   * - Book state
     - 4 banks, 16,384 instruments in all
     - read and write per message, banked
   * - Risk state
     - 4 banks, 16,384 instruments in all
     - read per message, write per accept
   * - Rules
     - 1,024 rules
     - one read per message
   * - Line buffers
     - 2 x 32 KiB, four 256 x 256 macros each, records in a 1,024-entry RAM
     - 32-byte rows
   * - Decoder descriptors
     - 8 arrays of 32 entries, flops
     - read in the cycle after the type lands
   * - Host TX buffers (all ports)
     - 48 rows of 512 bits, two 64 x 256 macros, and four staging rows per port in flops
     - one row write per eight host words, rows read into the staging rows ahead of use

Latency budget
--------------

The budget is the worst case, in which the instrument key is itself the last field a rule reads.

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Cycles
   * - Input register, header strip and descramble, decode and FIFO write
     - pcs_rx
     - 3
   * - Pointer synchronizer and read
     - pcs_rx
     - 2 to 3
   * - SFD and offset, header parse, line bypass
     - mac_rx, parse, feed
     - 3
   * - Decoder intake and boundary walk
     - feed
     - 1
   * - Field extract and hash
     - feed, book
     - 1
   * - Bucket read, key compare
     - book
     - 2
   * - State, rule and risk reads
     - book, trig, risk
     - 1
   * - Conditions and action
     - trig
     - 2
   * - Risk checks
     - risk
     - 2
   * - Queue bypass and start
     - ord
     - 1
   * - Encode, scramble, gearbox, output register
     - pcs_tx
     - 2
   * - Total
     -
     - 20 to 21, plus 0 to 2 for the TX block boundary at 10G or 0 to 1 at 25G

Only three sources of spread are allowed: the clock crossing (0 to 1), the TX block boundary (0 to 1
at 25G, 0 to 2 at 10G) and, at 25G, a FIFO backlog that cannot yet be merged (0 to 1). Every core
stage between the FIFO and the gearbox therefore has a fixed latency. The measured figures are
given in the README and the unit parts of the interface specification.
