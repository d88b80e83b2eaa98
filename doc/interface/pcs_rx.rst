RX PCS (dzh_pcs_rx)
~~~~~~~~~~~~~~~~~~~

One dzh_pcs_rx instance per port turns the SerDes words of the port into line beats for dzh_mac_rx.
The front end runs on ``rx_clk``. It finds the 66-bit block boundaries, strips the sync headers,
descrambles the payload with x^58 + x^39 + 1 and classifies every payload byte as soon as its last
bit arrives, without waiting for the rest of its block. The bytes of frames are written with their
marks into a clock-crossing FIFO of eight entries, one entry per RX word, and are read on ``clk`` as
soon as the entry is visible there. Block lock, the hi-BER monitor and link fault detection also run
on ``rx_clk`` and reach ``clk`` through synchronizers.

The datapath, the FIFO entry and the reader take the 80-bit word of 25G, which yields up to ten
bytes and touches up to three blocks. With RS-FEC a word can yield eleven bytes (RS-FEC links,
Receive), so the lanes of the large build are eleven wide in both modes, and the replay of an
RS-FEC port sends up to 16 bytes per cycle (RS-FEC links, Codeword buffer and replay), so its FIFO
entry is 16 bytes wide. At 10G the word is in bits
31:0 of ``rx_word`` and the rest of the word is ignored. The small build has the 32-bit word only.
There CTRL.RATE reads back what was written and has no effect on the datapath.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Clock
     - Meaning
   * - ``rx_clk``
     - in
     -
     - Recovered clock of the port, 322.265625 MHz within 100 ppm of ``clk``. The unit
       testbench also runs 200 ppm.
   * - ``rx_rst``
     - in
     - ``rx_clk``
     - Synchronous reset of the front end.
   * - ``rx_word``
     - in
     - ``rx_clk``
     - SerDes word, bit 0 received first. 10G uses bits 31:0.
   * - ``clk``, ``rst``
     - in
     -
     - Core clock and its synchronous reset (``core_rst``).
   * - ``csr``
     - target
     - ``clk``
     - Register bus, target index CSR_T_PCS_RX + PORT.
   * - ``line.beat``
     - out
     - ``clk``
     - Line beat (``dzh_line_beat_t``), registered.
   * - ``line.link``
     - out
     - ``clk``
     - Link state (``dzh_link_t``), registered.

Block lock
^^^^^^^^^^

Block lock follows the lock state diagram of IEEE 802.3, clause 49.2.13 (Figure 49-12). Every sync
header is tested. Without lock, LOCK.GOOD valid headers in a row (64) gain lock and a single invalid
header causes a slip. With lock, headers are counted in windows of LOCK.GOOD headers, and LOCK.BAD
invalid headers within one window (16) lose lock and cause a slip. A slip moves the assumed block
boundary one bit earlier in the bit stream. The two RX words that are already in the pipeline when a
slip is made are not tested. A bit slip or a dropped or repeated bit on the SerDes side is therefore
seen as a burst of invalid headers, and lock is regained by slipping.

Bytes are forwarded only while lock is held and hi-BER is low, because the receive state diagram
(Figure 49-15) sends local fault otherwise. Lock falls to zero on ``rx_rst`` and, in the large
build, when CTRL.RATE or CTRL.FEC changes as seen on ``rx_clk``.

Byte classification
^^^^^^^^^^^^^^^^^^^

A valid sync header is 01 (data block) or 10 (control block) in order of reception. Each payload
byte is classified from the sync header of its block, its position in the block and the block type,
which is the first payload byte of a control block.

.. list-table::
   :header-rows: 1

   * - Block
     - Bytes forwarded
     - Effect on the frame
   * - Data block
     - all eight
     - none
   * - 0x78 (start in lane 0)
     - payload bytes 1 to 7
     - frame starts at byte 1
   * - 0x33, 0x66 (start in lane 4)
     - payload bytes 5 to 7
     - frame starts at byte 5
   * - 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF (terminate in lane 0 to 7)
     - payload bytes 1 to n for terminate in lane n
     - frame ends after byte n
   * - 0x1E, 0x2D, 0x55, 0x4B (idle, error and ordered sets)
     - none
     - none
   * - Invalid sync header, or any other block type
     - none
     - error

The first forwarded byte of a frame is the first preamble byte after the start character, which is
where ``start`` is placed. A control block of a valid type other than a terminate that begins while
a frame is in progress (including a start block) ends that frame at once with ``term`` and
``error``. A block with an invalid sync header or type inside a frame marks ``error`` and the frame
continues, so its eight bytes are missing from the frame. Data and terminate blocks outside a frame
are dropped, as are errors outside a frame. Ordered sets are used only by the fault detection.

If lock is lost or hi-BER is asserted inside a frame, the frame is closed with ``cut``.

At 25G a second start in the same RX word as an earlier start cannot come from a valid transmitter.
The frame opened by the first start is then closed with ``term`` and ``error``, and bytes up to the
next start are dropped.

Line beats
^^^^^^^^^^

A line beat carries the bytes of at most one frame, in lanes 0 to ``count`` - 1 in order of arrival.
``start`` means lane 0 is the first byte of a frame, ``term`` and ``cut`` close the frame after lane
``count`` - 1 (``count`` may be zero), and ``error`` marks the frame in progress as errored.
``start`` is never asserted while a frame is open, a byte is never carried outside a frame, and
``term`` and ``cut`` are never asserted outside a frame. A cycle with ``valid`` low carries nothing
and is an inserted idle.

The reader takes the oldest FIFO entry in every cycle in which it is visible on ``clk``. When two
entries are visible it takes both in one beat if all of these hold:

* their bytes fit in 16 lanes,
* the older entry (or the part of it that is left) does not end a frame,
* the newer entry does not start a frame.

A frame's preamble belongs to that frame, so an entry that starts a frame is never appended to
another. An entry that holds the end of one frame and the start of the next (at 25G, for example,
the tail of a terminate block in lane 7 and a start in lane 4 of the next block in one word) is read
over two cycles. The first beat carries the bytes up to the end of the old frame with its ``term``,
``error`` or ``cut``, and the second carries the new frame from its start. The same happens when a
frame starts in an entry that carries an error or a cut of the frame before.

An entry with no bytes and no marks gives a beat with ``valid`` low.

Codeword marks
^^^^^^^^^^^^^^

In FEC mode every entry carries the codeword marks of its RX word, and the beat carries those of
the entry (RS-FEC links, Cancel and settle). An RX word belongs to the codeword that holds its last
bit, so a codeword owns 66 consecutive RX words and the word that holds the end of the parity and
the first bits of the next codeword belongs to the next one. ``cw_left`` counts the words of the
codeword after the entry's word. ``cw_block`` gives the block of the last byte that the beat
carries, and of a beat without bytes the block of the last byte received before the end of its
part of the word. ``cw_marker`` is set in every word of a codeword that begins with the marker.

The syndrome result of a codeword is written into the entry of the third RX word after the
codeword's last word, so the check passes the FIFO three entries behind ``cw_last``. An entry
that carries ``cw_last`` or ``cw_check`` is never dropped at a fill of 6. The reader puts
``cw_check`` on the first beat of an entry that it reads over two cycles and ``cw_last`` on the
second, and it does not merge an entry with ``cw_last`` with a newer one, so a beat never holds
words of two codewords. ``cw_bad`` is set only with ``cw_check``.

The codeword stream breaks when alignment lock falls (also by ``rx_rst`` or a mode change), when
an entry that carries bytes or marks is dropped, and when the FIFO restarts. A check is written
only for a codeword whose ``cw_last`` entry was written after the last break and after the last
``cut``, so no check of a codeword from before a cut reaches dzh_mac_rx after it. After a break
the reader sends one beat with ``fec`` clear, which is the ``cut`` of the frame in progress or,
outside a frame, a beat without bytes or marks. After a dropped entry in alignment lock the
front end forwards no bytes and no marks until that beat is written, because the words in
between are lost.

Latency
^^^^^^^

The front end has three register stages on ``rx_clk``: the input register, the stage that strips the
sync headers and descrambles, and the stage that classifies the bytes and writes the FIFO entry
together with the write pointer. In FEC mode dzh_fec_rx has one stage more in front of the
classification (RS-FEC links, Receive). The write pointer reaches ``clk`` through a two-flop
synchronizer and the beat register is loaded in the next cycle.

A byte whose last bit is in the RX word sampled at ``rx_clk`` edge e is carried by the beat that
``line.beat`` presents from the second ``clk`` edge after the first ``clk`` edge that follows
``rx_clk`` edge e + 2 (a ``clk`` edge at the same instant as that edge does not follow it). With no
older entry waiting, this is more than 4 and at most 5 ``clk`` cycles after edge e, and the spread of
one cycle is the phase of the two clocks.

The reader reads one entry, or two that it merges, per cycle and in order. An entry is read in the
cycle given above or in the cycle after the read of the entry before it, whichever is later, unless
it is merged into that read. The second part of an entry that is read over two cycles is read one
cycle after the first. A wait therefore passes on to the following entries until a read merges two
of them.

When ``rx_clk`` is faster than ``clk``, two entries become visible in one cycle once per slip of the
two clocks (about every 10,000 cycles at 100 ppm). At 10G an entry holds at most 4 bytes, so the next
two entries that neither end nor start a frame are merged and the wait ends there. An entry that
starts a frame is never merged, so it comes one cycle late when it becomes visible together with
the entry before it, even an entry with no bytes. At 25G two data entries of 9 or 10 bytes do not fit
in one beat, so a wait that begins inside a frame lasts until a merge and can reach the start of the
next frame.

.. list-table:: Latency measured in the unit testbench, in ``clk`` cycles from edge e
   :header-rows: 1

   * - Rate
     - ``rx_clk`` offset
     - Gap after a terminate
     - Minimum
     - Maximum
   * - 10G
     - 0 ppm (fixed phase)
     - 5 or more characters
     - 4.63
     - 4.63
   * - 10G
     - +100 and -100 ppm
     - 5 or more characters
     - 4.00
     - 5.00
   * - 10G
     - +200 ppm, both builds
     - 5 or more characters
     - 4.00
     - 5.00
   * - 10G
     - +200 and -200 ppm
     - 1 or more characters
     - 4.00
     - 5.98
   * - 25G
     - 0 ppm (fixed phase)
     - 5 or more characters
     - 4.63
     - 5.63
   * - 25G
     - +200 and -200 ppm
     - 1 or more characters
     - 4.00
     - 6.95

At 10G a terminate and the next start share an RX word only when the gap is below the minimum of 5
characters, so with legal gaps no entry is split and the latency is 4 to 5 cycles.

Clock crossing and rate differences
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The FIFO has eight entries with Gray-coded pointers. Each side sees the pointer of the other through
dzh_sync_bits. The reader moves its Gray pointer by at most one entry per cycle, so when it takes
two entries at once the Gray pointer follows one cycle later, and the write side then sees one entry
more in use than there is.

The write side computes the fill from its own pointer and the synchronized read pointer. When the
fill is 6 or more, an entry that holds no bytes, no marks and no counted event is not written, and
FIFO_DELETED counts it. An entry that finds the FIFO full is dropped and counted the same way. If
that entry belonged to a frame, the next entry written carries ``cut`` for it and bytes up to the
next start are dropped. When ``rx_clk`` is slower than ``clk``, the reader finds nothing in some
cycles, and each such cycle inside a frame is counted in FIFO_EMPTY.

Link state
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field of ``line.link``
     - Meaning
   * - ``block_lock``
     - Block lock.
   * - ``hi_ber``
     - High bit error ratio.
   * - ``local_fault``
     - Local fault sequences received, or no block lock, or hi-BER.
   * - ``remote_fault``
     - Remote fault sequences received.
   * - ``link_up``
     - ``block_lock`` without ``hi_ber``, ``local_fault``, ``remote_fault`` or ``in_reset``.
   * - ``in_reset``
     - Either clock domain of the port is in reset, or the FIFO has not yet restarted after one.

``block_lock``, ``hi_ber``, ``local_fault`` and ``remote_fault`` pass through two-flop synchronizers
and a register, so they follow the ``rx_clk`` state by 3 to 4 ``clk`` cycles.

Hi-BER follows the BER monitor state diagram of clause 49.2.13 (Figure 49-13). A window timer of
BER_WINDOW ``rx_clk`` cycles runs while lock is held. Every invalid sync header in lock is counted,
hi-BER is asserted as soon as the count reaches BER_LIMIT, and at the end of each window hi-BER is
cleared if the count stayed below BER_LIMIT, after which the count restarts from zero. Without lock,
hi-BER is low, the count is zero and the timer restarts.

Link fault detection follows IEEE 802.3, clause 46.3.4, on the two columns of each control and data
block received in lock, column 0 (lanes 0 to 3) before column 1 (lanes 4 to 7). A column holds a
fault sequence when its ordered set has sequence code 0x0 and its three data bytes are 0x00 0x00
0x01 (local fault) or 0x00 0x00 0x02 (remote fault). Column 0 is checked in blocks 0x4B, 0x55 and
0x66, and column 1 in blocks 0x2D and 0x55. A sequence of the same type as the previous one, with
fewer than FAULT.WINDOW columns between them, adds one to a run, and any other sequence starts a run
of one. When a run reaches FAULT.COUNT the fault of that type is set. FAULT.WINDOW columns in a row
without a fault sequence clear the fault and the run. Without lock the fault state is cleared.

Resets
^^^^^^

``rx_rst`` alone drops lock and stops the FIFO writes. The reader sees this within three cycles of
``clk``. Entries it takes in those cycles are delivered unchanged, even from a full FIFO, so a frame
cut by ``rx_rst`` carries only bytes received before the reset. The reader then discards what is
left in the FIFO and, if a frame is open on ``line.beat``, closes it with a beat that has ``cut`` set
and ``count`` zero. When ``rx_rst`` ends, the front end restarts the FIFO with both pointers at zero,
and the first frame forwarded is the first frame to start after lock is regained.

``rst`` alone leaves the front end locked at 10G. It also returns CTRL.RATE to 10G, so a port that
ran at 25G restarts block lock at 10G and must be set to 25G again. While ``rst`` is asserted,
``line.beat.valid`` is low, CSR reads return zero and CSR writes are ignored. The write side sees
the reset, stops writing, restarts the FIFO once the reader is out of reset, and then drops bytes
until the next start, so the first frame forwarded is whole. During ``rst`` the link state has only
``in_reset`` set, and ``in_reset`` stays set until the FIFO has restarted. A restart is a handshake
of both sides through the synchronizers. In the unit testbench ``in_reset`` fell 16 cycles after
``rx_rst`` ended and 14 cycles after ``rst`` ended.

The first CSR request after ``rst`` is accepted in the first cycle after it is released.

Registers
^^^^^^^^^

The registers are listed in the register map under pcs_rx. All but STATUS reset to the values
given there with ``rst``. The thresholds are carried to ``rx_clk`` as slow levels and should be
changed while the port is idle. The counters count on ``clk``, wrap at 2^32 and are cleared only by
``rst``. Events of the front end (errored blocks, deleted entries, lock losses) ride in the FIFO
entries to be counted, so those made while the FIFO is restarting are not counted.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - CTRL.RATE
     - Port rate, 0 for 10G and 1 for 25G. The TX PCS of the port takes its rate from writes to this
       register.
   * - CTRL.FEC
     - RS-FEC mode, used only at 25G in the large build (RS-FEC links).
   * - LOCK.GOOD, LOCK.BAD
     - Block lock thresholds, 64 and 16.
   * - BER_WINDOW.CYCLES, BER_LIMIT.COUNT
     - Hi-BER window of 40283 cycles (125 us) and limit of 16 invalid headers.
   * - FAULT.COUNT, FAULT.WINDOW
     - Fault run length of 4 sequences and window of 128 columns.
   * - STATUS
     - The fields of ``line.link``.
   * - ERRORED_BLOCKS
     - Blocks with an invalid sync header or an invalid block type received in lock.
   * - FIFO_DELETED
     - RX words not written to the FIFO.
   * - FIFO_EMPTY
     - Cycles inside a frame with ``valid`` low.
   * - LOCK_LOSSES
     - Falls of block lock not caused by a reset or a change of rate or mode. Not counted in FEC
       mode.

Limitations
^^^^^^^^^^^

The reset values of the lock, hi-BER and fault registers are those of clause 49 for 10G, and the
hi-BER window is counted in ``rx_clk`` cycles at both rates. The host sets the values it wants for
25G. At 25G an entry that cannot be merged can wait inside a long frame, where there is no idle
entry to delete. In the unit testbench the fill seen by the write side never passed 6 at 200 ppm at
either rate, so no entry found the FIFO full.
