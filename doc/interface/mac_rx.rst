RX MAC (dzh_mac_rx)
~~~~~~~~~~~~~~~~~~~

One dzh_mac_rx instance per port checks the preamble and SFD of each frame on its line beats,
passes the frame bytes on in place as frame beats, and runs a CRC-32 over every frame byte so
that the verdict on the frame is known two cycles after its end. Bytes are never moved between
lanes. A frame beat holds the lanes of one line beat, with ``keep`` marking those that belong to
the frame, so the preamble bytes of the first beat are left out by ``keep`` alone.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``line.beat``
     - in
     - Line beat (``dzh_line_beat_t``) from dzh_pcs_rx.
   * - ``line.link``
     - in
     - Link state of the port.
   * - ``frame.beat``
     - out
     - Frame beat (``dzh_frame_beat_t``), registered.
   * - ``frame.verdict``
     - out
     - Frame verdict (``dzh_verdict_t``), registered, valid for one cycle.
   * - ``frame.link``
     - out
     - ``line.link`` delayed by one register, so it stays aligned with the beats.
   * - ``frame.settle``
     - out
     - Settle event (``dzh_settle_t``) of waiting verdicts, registered, valid for one cycle.
   * - ``frame.cw``
     - out
     - Codeword position (``dzh_cw_pos_t``) of each frame beat, registered with it.
   * - ``csr``
     - target
     - Register bus, target index CSR_T_MAC_RX + PORT.

Frames
^^^^^^

A frame opens with a line beat that has ``start`` set and closes with ``term`` or ``cut``. Its
first seven bytes are the preamble and the SFD, which must be six 0x55 bytes and one 0xD5. Frame
offset 0 is the byte after the SFD (the first destination address byte). The FCS is part of the
frame and is passed on. Line beats outside a frame are ignored. A line beat with ``start`` while a
frame is open, which dzh_pcs_rx never sends, opens a new frame and the open one is dropped without
a last beat or a verdict.

Every frame gets a 16-bit frame id when it opens. Ids count up by one per frame on each port,
wrap, and start from 0 after ``core_rst``.

Frame beats
^^^^^^^^^^^

A line beat of an open frame gives a frame beat in the next cycle if it holds at least one byte
at frame offset 0 or later, or if it closes a frame that has already had a frame beat. The frame
beat has:

* ``data`` equal to the line beat data, lane for lane,
* ``keep`` set on the lanes that hold bytes at frame offset 0 or later,
* ``ofs`` equal to the frame offset of lane 0 modulo 2^14, which lies before offset 0 on a beat
  that still holds preamble bytes,
* ``first`` set on the first frame beat of the frame,
* ``last`` set on the beat of the line beat with ``term`` or ``cut``,
* ``port`` equal to PORT and ``frame_id`` equal to the id of the frame,
* ``discard`` clear.

A line beat that holds only preamble bytes, or no bytes, gives no frame beat unless it closes the
frame. When the frame is closed by a line beat without bytes, the frame beat with ``last`` has
``keep`` all zero. A frame that closes before its first byte at offset 0 has no frame beats.

Verdict
^^^^^^^

The verdict of a frame is valid for one cycle, exactly two cycles after the line beat that closes
the frame, and it always comes. ``length`` counts the frame bytes from offset 0 through the FCS,
and it saturates at 16,383. ``good`` is set when ``reason`` is VERDICT_GOOD. When several reasons
apply, the first one in the table is given.

.. list-table::
   :header-rows: 1

   * - Reason
     - Condition
   * - VERDICT_CUT
     - The frame was closed by ``cut``.
   * - VERDICT_ERROR
     - A line beat of the frame had ``error`` set.
   * - VERDICT_PREAMBLE
     - A preamble byte was not 0x55, the SFD was not 0xD5, or the frame closed before the SFD.
   * - VERDICT_RUNT
     - ``length`` is below 64.
   * - VERDICT_OVERSIZE
     - ``length`` is above MAX_LEN plus 4 bytes for each VLAN tag.
   * - VERDICT_FCS
     - The last four bytes are not the CRC-32 of the bytes before them (IEEE 802.3 clause 3.2.9).
   * - VERDICT_CANCEL
     - On an FEC port, a codeword that the frame touched was found bad no later than the closing
       line beat.
   * - VERDICT_GOOD
     - None of the above. On an FEC port ``waiting`` is also set.

A frame has one VLAN tag when the bytes at offsets 12 and 13 are 0x8100 or 0x88A8, and two tags
when the bytes at offsets 16 and 17 are also 0x8100 or 0x88A8.

RS-FEC ports
^^^^^^^^^^^^

The codeword marks of the line beats (RS-FEC links, Cancel and settle) place every beat in a
codeword: the beats up to and including the one with ``cw_last`` belong to one codeword and the
beats after it to the next. ``cw_check`` refers to the oldest codeword whose ``cw_last`` has
passed, or to the beat's own codeword when it shares the beat with ``cw_last`` and no older check
is owed. A ``cw_check`` with no such codeword is ignored.

A frame touches the codewords from that of its starting beat to that of its closing beat. A
frame that is open at a check with ``cw_bad`` of a codeword it touched, including one that closes
in that beat, is marked and gets VERDICT_CANCEL if its own checks pass. Every other good frame
whose closing beat has ``fec`` set gets a good verdict with ``waiting`` set.

Waiting frames are kept in two groups: those that closed in the codeword of the next check, and
those that closed in the codeword after it. The check of a codeword settles the first group. When
the check has ``cw_bad``, the settle event has ``cancel`` set and also covers the oldest frame of
the second group if that frame had a beat in the checked codeword, and the rest of the second
group waits for the next check. The range of the event runs from the oldest to the newest frame
it covers. A check whose groups hold no waiting frame gives no event.

The codeword stream breaks at a line beat with ``cut``, and at a valid line beat with ``fec``
clear after one with ``fec`` set, which dzh_pcs_rx sends when alignment is lost, the FIFO restarts
or an entry was dropped. A settle event with ``cancel`` set then covers every waiting frame, the
codeword tracking starts again, and a frame still open is marked. ``core_rst`` drops every waiting
frame without a settle event.

``frame.cw`` copies ``fec``, ``cw_marker``, ``cw_block`` and ``cw_left`` of the line beat, so on a
frame beat it gives the position of the beat's last byte. On a port without FEC it stays zero,
no verdict is waiting and no settle event is sent.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Line beat to frame beat
     - 1
   * - Closing line beat to verdict
     - 2
   * - Line beat with ``cw_check``, ``cut`` or a break to settle event
     - 3

The CRC runs in two stages. The first stage right-aligns the frame bytes of the beat and finds
their CRC from a zero start value. The second advances the running CRC by the number of bytes of
the beat and adds the first result. Both are XOR trees of fixed depth, whatever the number of
bytes per beat.

Reset
^^^^^

While ``core_rst`` is asserted no frame beat or verdict is sent, CSR reads return zero and
writes are ignored. A frame open when ``core_rst`` is asserted is dropped without a verdict. Line
beats are taken from the first cycle after reset, and a line beat that continues a frame
opened before the reset is ignored. ``rx_rst`` of the port reaches dzh_mac_rx only as the ``cut``
that dzh_pcs_rx sends, which gives the open frame a VERDICT_CUT.

Registers
^^^^^^^^^

The registers are listed in the register map under mac_rx. Counters wrap and are cleared by
``core_rst``.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - MAX_LEN.BYTES
     - Longest frame without VLAN tags, 1518 after reset.
   * - GOOD, FCS, RUNT, OVERSIZE, PREAMBLE, ERROR, CUT
     - Verdicts given with each reason. Waiting verdicts count as GOOD when given.
   * - FEC CANCELLED
     - Verdicts VERDICT_CANCEL and waiting frames settled with ``cancel``. It is at offset 0x28 of
       the RS-FEC block of the port, because the RX MAC block is full, and dzh_mac_rx answers it.
