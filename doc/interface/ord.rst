Order transmission (dzh_ord)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

dzh_ord is the source of every TX frame. Each port has two host frame buffers of 256 bytes, and
each order port also sends the orders of the sessions assigned to it. A session has a four-entry
order queue, a double-buffered template of up to 128 bytes and its TCP send state (next sequence
number, unacknowledged sequence number, peer window, IPv4 ID and a down flag). Ports are numbered
feed first, so order port o is port NUM_FEED_PORTS + o. Feed ports send host frames only.

At every frame boundary of a port the scheduler starts one frame and never interrupts it. An
order frame is built from the session template with the decided fields patched in, a session
host frame is a stored host frame with its sequence number, acknowledgement, window, IPv4 ID and
checksums filled in, and a raw host frame is sent as written. Every order that was accepted by
risk is logged to the host as a copy record followed by a status record.

Everything runs on core_clk.

Scheduling
^^^^^^^^^^

risk.order carries up to RISK_LANES accepted orders per cycle, lane 0 the oldest. dzh_ord takes
every one, because risk has already reserved room in the session queue and in the order log. An
order belongs to the order port of its session (PORT field of the session table entry) and is
released for sending as follows:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Latched mode
     - Release
   * - MODE_IMMEDIATE
     - At once.
   * - MODE_ABORTABLE
     - In the release cycle given under Abortable release, or once the trigger state of the
       order is VSTATE_GOOD if that comes first. A VSTATE_BAD trigger state before the release
       drops the order from its queue without sending it.

The mode is the one that comes with the order on risk.order and is latched when the order is
taken, so a mode change of the session in risk applies to later orders only.

A frame can no longer be aborted once it has started if it is a host frame, or an order frame
whose trigger state was VSTATE_GOOD in its start cycle. Every other order frame is abortable
until its end_commit. A port can start a frame in cycle t when all of these hold:

#. Every beat of the previous frame of the port has been taken by pcs_tx (valid and ready) in
   a cycle before t.
#. If the previous frame is abortable, or the port runs at 10G, its tx.end_commit has pulsed
   in a cycle before t.
#. Of the frames started on the port before cycle t, at most one has not yet had its
   tx.end_commit in a cycle before t.

tx.end_commit pulses of a port belong to its started frames in start order. At 25G, behind a
frame that can no longer be aborted, the next frame therefore starts in the cycle after the last
beat of that frame has been taken, and pcs_tx takes its first beat before the last block of the
previous frame has committed. Its start block then waits inside pcs_tx for the inter-frame gap
and the deficit idle count only. At 10G pcs_tx still holds up to 19 cycles of line time when
the last beat is taken, so a frame chosen then would make an order that arrives next wait for
the rest of the previous frame and the whole chosen one. A 10G port therefore starts its next
frame at the earliest in the cycle after end_commit, as it does behind an abortable frame at
either rate, so the abort of a frame is settled before the next frame of its port allocates.

When a port can start, it picks, in this order:

#. An order to be sent again after an abort for a pending trigger state (see Abort) once it is
   released.
#. The oldest released order among the heads of the session queues of the port. Orders are
   aged by the cycle and lane in which they left risk.
#. An order arriving in this cycle on risk.order whose session is enabled, has a committed
   template and an empty queue, and which is the first arrival of its session in this cycle
   (queue bypass). Lower lanes go first. Abortable orders never bypass.
#. The older of the two host frame buffers of the port, if it is ready to send and its first row
   is staged (see Host frame storage). A session host frame is ready once risk has granted it, a
   raw frame once it is stored.

An order that cannot start at once joins its session queue. Orders of one session leave in the
order they came from risk. Because a frame is never interrupted and a host frame can never be
aborted, a host frame of L bytes delays the start block of an order that waits behind it by at
most its own time on the line, which is 66 x ceil((max(L, 60) + 24) / 8) / W cycles with W the
TX word width of the port (28.875 cycles for 256 bytes at 25G).

An abortable order at the head of its queue whose trigger state is VSTATE_BAD is dropped in a
cycle in which its port starts no order frame. risk.queue_pop of a session pulses in the cycle
in which one of its orders first starts, bypasses its queue or is dropped from it.

While an order waits to be sent again, its session is held: no order of the session starts,
bypasses its queue or is dropped from it, and no session host frame of the session starts,
until the order has been sent again or dropped. A held session host frame also holds back the
host frames stored after it on its port. The other sessions of the port are not held.

Trigger verdict state
^^^^^^^^^^^^^^^^^^^^^

Every order carries the verdict state of its trigger frame (trig_port, trig_frame) as a
dzh_vstate_e. It arrives as dec.trig_vstate, which is VSTATE_GOOD when the trigger packet was
accepted after its own good verdict and VSTATE_PENDING otherwise. The state then changes only
from VSTATE_PENDING to VSTATE_GOOD or VSTATE_BAD, and never again after that.

dzh_ord keeps the recent verdicts of each feed port in a table of 64 entries indexed by
frame_id bits 5:0, each holding the full frame id and the verdict. An order taken from
risk.order in cycle A with VSTATE_PENDING is stamped from the entry of its trigger frame when
the entry holds trig_frame, and from a verdict of its trigger frame on rxinfo.verdict in cycle A
itself. Sixty-four frames of a feed port last more than 500 cycles even at 25G, far longer than
the path from a verdict to the queue write, so no verdict is lost between its broadcast and the
queue write.

After that, every verdict on rxinfo.verdict in a cycle V sets the state of every order still in
VSTATE_PENDING whose (trig_port, trig_frame) equals its (port, frame_id), from cycle V + 1. This
holds wherever the order is: in its session queue, in flight or waiting for its log records. An
order therefore keeps its verdict however long it waits, and the number of frames that its
trigger port receives meanwhile does not matter. Only the state decides release, drop, abort and
log status. A frame cut by lock loss or rx_rst has a bad verdict (VERDICT_CUT) and is handled in
the same way as a bad FCS.

On a feed port in RS-FEC mode a good verdict can come with ``waiting`` set (Dezhou-T2T interface
specification, RS-FEC links, Cancel and settle). Such a verdict leaves the state VSTATE_PENDING,
and the table entry of its frame is marked waiting. A settle event on rxinfo.settle of the port in
a cycle Z settles every waiting table entry of that port inside its range, and sets the state of
every order still in VSTATE_PENDING whose trigger frame lies inside the range, from cycle Z + 1,
to VSTATE_GOOD, or to VSTATE_BAD when ``cancel`` is set. An order taken in cycle Z is stamped from
the settle event as well. A cancelled trigger frame (VERDICT_CANCEL) therefore drops, aborts or
reports its orders exactly as a bad FCS does, whether its cancel comes as a final verdict or as a
settle event. Table entries with a final verdict are left as they are.

Abortable release
^^^^^^^^^^^^^^^^^

An abortable order is released before its trigger verdict is known, as early as possible while
the verdict still comes in time to abort the frame. The verdict must be on rxinfo.verdict in
cycle E - 2 at the latest, where E is the cycle in which pcs_tx loads the block that carries the
last FCS byte of the order frame. pcs_tx loads that block no earlier than T + 1 + D, where T is
the cycle in which the first beat is taken and D = floor(66 n / W) with
n = floor((max(L, 60) + 11) / 8), L the frame length without FCS and W the TX word width of the
order port (32 at 10G, 80 at 25G). The release therefore aims at that block, which is the last
block of the frame only when it is a terminate block.

On an order port in RS-FEC mode the block is sent with its group of four, and E is the cycle
before its end_commit. Over every group, parity and marker position that is no earlier than
T + 1 + D with

    D = 3q + floor(q / 5) + 1 + floor((r + 1) / 2),  q = floor(n / 4),  r = n mod 4

(Dezhou-T2T interface specification, RS-FEC links, Transmit), and the release uses this D in
place of floor(66 n / W).

For an order that arrives in cycle A the trigger port gives the frame end
F = max(end_ofs, 60) + 4 from its last rxinfo.frame_end before cycle A, if that frame_end
carried trig_frame, and r, the value of rxinfo.rx_bytes in cycle A - 1. The earliest start is then

    S = A + max(2, ceil((c x R + 640 K) / 640) - D),  R = max(0, F - r)

with L, W and the form of D taken from the template and the order port rate and mode in the cycle
of the start. F is the end of a frame that carries nothing after its IPv4 datagram but padding.
The order is released from cycle S, or from V + 2 if its trigger state becomes
VSTATE_GOOD by a verdict on rxinfo.verdict in a cycle V before that, and starts as soon as its
port picks it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Trigger port rate
     - 10G
     - 25G
   * - c, time of one byte in 1/640 cycle
     - 165
     - 66
   * - K, margin in cycles
     - 10
     - 8

One byte is 8.25 line bits, and a cycle carries 32 line bits at 10G and 80 at 25G, so c is
exact and all four pairings of RX and TX rates use the same expression. The time base is a
counter that advances by 640 in every cycle, so no division is needed. K covers the pcs_rx
latency, which places a block on rx_bytes at least 5 cycles and its verdict at most 9 cycles
after the RX word that completes it, the rounding of the closing block, and 100 ppm between
rx_clk and core_clk over a frame of 16,387 bytes. The two cycles from the verdict to the abort
request are in E - 2.

The rate of a port is the RATE bit of the CTRL register of its RX PCS, and the port is in RS-FEC
mode when the FEC bit of that register is set as well. dzh_ord keeps a copy of both bits for
every port, taken from every write to that address, and uses 10G without FEC after core_rst and
in the small build. pcs_tx changes its mode only at a frame boundary, so a frame that starts in
the few cycles between the write and that boundary can be released for the wrong mode.

RS-FEC feed ports
"""""""""""""""""

When the trigger port is in RS-FEC mode (its copy of RATE and FEC both set), a good verdict waits
for the settle event of the codeword that holds the terminate block of the frame, so the release
aims at that event instead of the verdict. The settle event must be on rxinfo.settle in cycle
E - 2 at the latest, with E as above. rxinfo.cw gives the codeword position of the last byte of
the frame beat, or of the last byte seen when the cycle has no frame beat, and that byte is at
offset rx_bytes - 1 or later. With F and R as above, taken from rxinfo in cycle A - 3, and b, m
and w the block, marker and left fields of rxinfo.cw in that cycle, the terminate block lies at
most

    t = b + ceil(R / 8) + 1

blocks after the start of the current codeword, because the last FCS byte is at most ceil(R / 8)
blocks after the block of the last byte seen and the terminate is in that block or the next. The
current codeword has N = 76 blocks when m is set and 80 otherwise. The position of the next
marker is not known in dzh_ord, so every later codeword is taken to have 76 blocks. The terminate
lies in the codeword k codewords after the current one, with

    k = 0 for t < N,  k = 1 + floor((t - N) / 76) otherwise,

and the last RX word of that codeword comes w + 66 k words after the word of the byte seen. The
latest settle event is then

    Z = A - 3 + 12 + w + 66 k

and the order is released from cycle S = max(A + 2, Z - D), with D as above for the order port, or
from Z' + 2 if a settle event in a cycle Z' before that sets its trigger state to VSTATE_GOOD.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycles
     - Step of the margin of 12
   * - -6
     - A frame beat comes more than 6 cycles after the RX word of its last byte (one ``rx_clk``
       stage more than without FEC).
   * - 8
     - The ``cw_last`` line beat of a codeword reaches dzh_mac_rx at most 8 cycles after the last
       RX word of the codeword.
   * - 6
     - The ``cw_check`` beat follows the ``cw_last`` beat by at most 6 cycles.
   * - 3
     - The settle event comes 3 cycles after the ``cw_check`` beat.
   * - 1
     - 100 ppm between ``rx_clk`` and ``core_clk`` over w + 66 k words, less than one cycle for
       every frame up to 16,387 bytes.

An RX word takes one cycle, so no division is needed, and k is found by comparing t - N with the
multiples of 76. The rule takes its inputs three cycles before the arrival because the
computation is pipelined over three cycles. A later codeword with the full 80 blocks, or a
terminate in the block of the last FCS byte, only makes the aim later than needed, so for a good
frame on clean codewords that carries nothing after its IPv4 datagram but padding PENDING_ABORTS
stays at zero. A port in RS-FEC mode whose
trigger frame end or codeword position is not known in cycle A - 3 (rxinfo.cw with ``fec``
clear) waits for its trigger state. Feed ports without RS-FEC use the rule above unchanged.

Untimed orders
""""""""""""""

An order whose trigger frame end is not known waits for its trigger state to leave
VSTATE_PENDING. An order whose state is VSTATE_GOOD when it is taken in cycle A, as it arrived
or as stamped in that cycle, starts in A + 2 at the earliest. One whose state is VSTATE_BAD is
dropped with status TXS_ABORTED. The template length and the port rate are read again
in every cycle for the head of the queue, so a template commit or rate change while the order
waits is taken into account. Orders of one session leave in order, so an immediate order behind
a waiting abortable order of its own session waits for it. Orders of the other sessions of the
port are not delayed, because only released heads take part in the start choice.

Latency
^^^^^^^

An immediate order that arrives on risk.order in cycle T, on a port that can start a frame in
that cycle, with no older released order for the port and an empty session queue, starts in
cycle T. Its first
beat is on tx.beat in cycle T + 1 with valid and first set. From then on a beat of 16 bytes is
ready in every cycle, so the beat register is refilled in the cycle it is taken and the frame
never has a gap at either rate. Template rows are read one per cycle, and host frame beats come
from staging rows that are filled ahead of use, so both give 16 bytes per cycle, which is more
than the 9.7 bytes per cycle that 25G takes on average.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Frame
     - First beat on tx.beat
   * - Order frame started in cycle S
     - S + 1
   * - Host frame started in cycle S
     - S + 2
   * - Abortable order whose state becomes VSTATE_GOOD by a verdict or settle event in cycle V
     - V + 3 at the earliest (start in V + 2)
   * - Abortable order taken in cycle A with VSTATE_GOOD
     - A + 3 at the earliest (start in A + 2)
   * - Abortable order released by the rule in cycle S
     - S + 1

Sequence numbers and IPv4 ID
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A session frame takes SND_NXT and the IPv4 ID of its session in its start cycle. SND_NXT then
advances by the TCP payload length and the IPv4 ID by one, both visible from the next cycle.
risk.tx_start of the order port is valid in the start cycle with the session, the payload length
and, for a host frame, host set. The payload length of a template must equal the ORDER_BYTES that
risk holds for the session. Sequence numbers are modulo 2^32 and IPv4 IDs modulo 2^16. An order
sent again after a pending-verdict abort takes no new range and gives no risk.tx_start, because
risk released its bytes at the first start.

When the frame ends with tx.end_aborted, SND_NXT goes back by the payload length and the IPv4 ID
by one, both visible from the cycle after end_commit. Only an abortable frame can end this way,
and the next frame of the port starts only after that cycle, so the returned range is always the
last one allocated on the port. A frame aborted for a pending trigger state keeps its range
instead until its order is sent again with it or dropped (see Abort). Its session allocates
nothing meanwhile, so the range returned at the drop is the last one of its session. A session
host frame always leaves on its session's own order port (see Host frames), so the sequence
space of a session stays contiguous across orders, host frames and aborts.

Abort
^^^^^

tx.abort_req of the port is asserted from a flop for an abortable order frame until its
end_commit cycle:

* from V + 2 for a bad verdict on rxinfo.verdict in a cycle V from its start cycle on, and from
  S + 2 for a frame that starts in cycle S with VSTATE_BAD, for immediate and abortable orders
  alike,
* from cycle T + 1 + D (as under Abortable release) for an abortable order whose state is still
  VSTATE_PENDING in cycle T + D (a pending-verdict abort). Such a frame is counted in
  PENDING_ABORTS of the port. For a good trigger frame received within 100 ppm this happens only
  when the frame carries bytes after its IPv4 datagram, which delay its verdict by their line
  time beyond the aim of the release rule, or on an RS-FEC feed port delay its settle event when
  they put the terminate in a later codeword.

pcs_tx aborts the frame if its last FCS block is still waiting then, so a bad verdict in cycle V
aborts a frame whose end_commit comes in V + 3 or later. An immediate order is never delayed by
its trigger. If its bad verdict arrives while its frame is still being sent and in time, the
frame is aborted (TXS_ABORTED). If the verdict comes later, or after the frame has ended, the
frame goes out whole and the order is logged as TXS_UNCONFIRMED. Host frames are never aborted by
dzh_ord, and neither is an order frame whose trigger state was VSTATE_GOOD in its start cycle.

pcs_tx samples tx.abort_req for whichever frame has its last FCS block waiting. When an abortable
frame started behind a frame that can no longer be aborted, its request is therefore held back
until the cycle after the end_commit of that earlier frame. Its own last FCS block comes at least
eight blocks later, so the delay never costs an abort.

A frame that ends with end_aborted after a pending-verdict abort does not end its order. The
order keeps its sequence range and IPv4 ID and waits, holding its session (see Scheduling),
for its trigger state to leave VSTATE_PENDING:

* When the state becomes VSTATE_GOOD by a verdict or settle event in cycle V, the order is
  released from V + 2 and sent again whole with the same sequence number, IPv4 ID and order
  fields. The template, ACK and WINDOW are those of the new start cycle, as for any frame. The
  state is good in that cycle, so the frame can no longer be aborted.
* When the state becomes VSTATE_BAD in cycle V, the order is dropped in a cycle from V + 2 on in
  which its port has no end_commit, and its range is returned then (SND_NXT back by the payload
  length and the IPv4 ID back by one, both visible from the next cycle).

A port takes its kept orders one at a time and a drop first, so an order that becomes final
while another kept order of its port is sent again or dropped waits up to two cycles more.

Every other aborted frame, for example one whose bad verdict came before cycle T + D, ends its
order at its end_commit.

Frame contents
^^^^^^^^^^^^^^

The acknowledgement number and advertised window of every session frame come from the ACK and
WINDOW registers of the session, as they are in the start cycle. Multi-byte fields are sent most
significant byte first.

.. list-table:: Patched fields
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bytes
     - Value
   * - seq
     - 4
     - Allocated sequence number.
   * - ack
     - 4
     - ACK register of the session.
   * - window
     - 2
     - WINDOW register bits 15:0.
   * - ipid
     - 2
     - Allocated IPv4 ID.
   * - ip_csum
     - 2
     - IPv4 header checksum.
   * - tcp_csum
     - 2
     - TCP checksum over the pseudo-header, TCP header and payload.
   * - price
     - 4
     - Order price (two's complement).
   * - qty
     - 4
     - Order quantity.
   * - side
     - 1
     - BUY_BYTE for SIDE_BUY, SELL_BYTE for SIDE_SELL.
   * - key
     - 4
     - Instrument key of the decision.
   * - token
     - 4
     - order_id of the accepted order.

The checksums are sums over the frame with the patched fields in place, computed as in RFC 1071.
The pseudo-header takes the source and destination addresses from IPv4 header bytes 12 to 19,
protocol 6 and a TCP length of the frame length minus the TCP header offset, so the frame must
not carry Ethernet padding.

Template frames
^^^^^^^^^^^^^^^

A template holds the frame bytes from the destination address on, without FCS. The host writes
the shadow copy with TBL_TEMPLATE and TBL_TEMPLATE_FMT and then writes 1 to the COMMIT register of
the session. The commit engine reads the shadow, sums its constant bytes for both checksums with
the patched bytes taken as zero, and makes the shadow active. COMMIT_PENDING in STATUS is set
from the cycle after the write request until the new template is active. The engine reads the
template through the RAM copy of order port 0, one 32-byte row in a cycle without a frame start
on that port, and then sums the row in four cycles. For a template of r rows COMMIT_PENDING is
set for 6r + 4 cycles when no frame starts on order port 0 meanwhile, and the new template is
used by frames that start after that. A frame uses the template that was active in its start
cycle. After a commit the shadow holds the template that was active before, so the
host writes the whole template and format before the next commit. Template writes to a
session are held (not acknowledged) while its commit is pending. A session sends no order frame
until its first commit, and its orders stay in its queue until then.

The TCP payload length of a template frame is LENGTH minus TCP_OFS minus four times the TCP data
offset field of the template.

.. list-table:: TBL_TEMPLATE entry (index = session x 4 + row)
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 8k+7 : 8k
     - Frame byte 32 x row + k, for k = 0 to 31.

.. list-table:: TBL_TEMPLATE_FMT entry (index = session)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - LENGTH
     - Frame length in bytes, 42 to 128.
   * - 15:8
     - IP_OFS
     - Offset of the IPv4 header, even and at least 14.
   * - 23:16
     - TCP_OFS
     - Offset of the TCP header, even and at least IP_OFS + 20.
   * - 31:24
     - SEQ
     - Field offset (see below).
   * - 39:32
     - ACK
     - Field offset.
   * - 47:40
     - WINDOW
     - Field offset.
   * - 55:48
     - IPID
     - Field offset.
   * - 63:56
     - IP_CSUM
     - Field offset, at least 24.
   * - 71:64
     - TCP_CSUM
     - Field offset, at least 48.
   * - 79:72
     - PRICE
     - Field offset.
   * - 87:80
     - QTY
     - Field offset.
   * - 95:88
     - SIDE
     - Field offset.
   * - 103:96
     - KEY
     - Field offset.
   * - 111:104
     - TOKEN
     - Field offset.
   * - 119:112
     - BUY_BYTE
     - Side byte of a buy order.
   * - 127:120
     - SELL_BYTE
     - Side byte of a sell order.

A field offset has the enable in bit 7 and the byte offset of the field's first byte in bits
6:0. A disabled field leaves the template bytes unchanged. Enabled fields must lie within bytes
16 to LENGTH - 1 and must not overlap, because the first beat is sent from the template as it
is. Both checksum fields must be enabled and placed in their
headers for the checksums to be valid. Other bits of the entry are ignored and read as zero.

Reads of TBL_TEMPLATE and TBL_TEMPLATE_FMT return the shadow copy.

Session table
^^^^^^^^^^^^^

TBL_SESSION has one entry per session (index = session). A write sets the configuration and
loads the TCP state: SND_UNA and SND_NXT from ISS, the IPv4 ID from IPID and the peer window from
PEER_WND, and clears the down flag. It must not be written while the session has orders queued,
a frame in progress or an order waiting to be sent again (see Abort). Before a write the host
sets KILL in the session's TBL_RISK_SESSION entry and then waits until every order that risk
accepted for the session has its status record in the order log. A read returns the
configuration with the current TCP state in place of the initial values.

.. list-table:: TBL_SESSION entry
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 0
     - ENABLE
     - Session in use.
   * - 1
     - PORT
     - Order port index o (port NUM_FEED_PORTS + o), 0 or 1. Bits 3:2 are ignored and read as
       zero.
   * - 7:4
     - WSCALE
     - Peer window scale. The peer window is the received window shifted left by WSCALE.
   * - 63:32
     - LOCAL_IP
     - Our IPv4 address.
   * - 95:64
     - REMOTE_IP
     - The exchange's IPv4 address.
   * - 111:96
     - LOCAL_PORT
     - Our TCP port.
   * - 127:112
     - REMOTE_PORT
     - The exchange's TCP port.
   * - 159:128
     - ISS
     - Initial SND_NXT and SND_UNA. Read: SND_NXT.
   * - 175:160
     - IPID
     - Initial IPv4 ID. Read: next IPv4 ID.
   * - 207:176
     - PEER_WND
     - Initial peer window in bytes. Read: current peer window.
   * - 239:208
     - (read only)
     - SND_UNA.
   * - 240
     - (read only)
     - Down flag.

Other bits are ignored and read as zero. A TBL_SESSION access is acknowledged in the cycle after
the request. TBL_TEMPLATE and TBL_TEMPLATE_FMT accesses wait while the commit engine runs, and a
write also waits while a commit of its session is pending. A TBL_TEMPLATE write then needs, for
every order port, one cycle in which that port reads no template row, and a read needs one such
cycle of order port 0. A frame reads its rows in the four cycles from its start, so an access
is acknowledged within a few cycles of the last commit.

The session enables and the template valid flags are flops cleared by core_rst, and the template
RAM holds no valid bits, so no sweep runs after reset and table accesses are served from the
first cycle after reset.

Acknowledgements from the exchange
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

For every order port segment that parse reports on rxinfo.tcp and whose frame then gets a good
verdict, the sessions of that port compare (REMOTE_IP, LOCAL_IP, REMOTE_PORT, LOCAL_PORT) with
the segment's source and destination addresses and ports. On a match:

* With ACK set, an acknowledgement number a with 0 < a - SND_UNA <= SND_NXT - SND_UNA (modulo
  2^32) becomes SND_UNA, and the peer window becomes the segment window shifted left by WSCALE.
  Other acknowledgement numbers leave both unchanged.
* With RST or FIN set, the session is marked down, and a FEV_SESSION_DOWN event is sent if it
  was up.

The segment updates the state three cycles after its verdict, or after rxinfo.tcp when the
verdict came first. A verdict is shown one cycle before the frame's last beat, so when the window
is in the last beat, as in a 64-byte frame at 25G, it comes with the TCP fields or one cycle ahead
of them, and the segment is matched to it there. A bad verdict discards the segment. Only the
latest segment of a port waits for its verdict, which is enough because the verdict of a frame
comes before the TCP header of the next frame.

On an order port in RS-FEC mode a good verdict with ``waiting`` set puts the segment into a queue
of 16 segments per order port, and so does a segment with a final good verdict while the queue is
not empty, so that segments are applied in the order of their frames. A settle event of the port
settles every queued segment inside its range, and a cancelled one is discarded. The oldest
queued segment leaves in the cycle in which it is settled, or in the cycle after the one before it
left, and updates the state three cycles later. At most 8 frames end in one codeword of 80 blocks
and 2 more before its settle event, so the queue never fills.

risk.sess_tcp shows DOWN, SND_UNA, SND_NXT and PEER_WND of every session from flops. A down
session stays down until the host writes its session table entry. risk.port_up[o] is link_up of
the order port's RX.

Host frames
^^^^^^^^^^^

The host sends frames on the TX injection stream. A frame is a header beat followed by the frame
bytes from the destination address on, eight per beat with byte 0 in tdata bits 7:0. Every beat
but the last has tkeep all ones, the last has tkeep ones from bit 0 up and tlast set. The frame
has no preamble, SFD or FCS, and pcs_tx pads it to 60 bytes.

.. list-table:: TX injection header beat
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - PORT
     - Port that sends the frame.
   * - 8
     - SESSION_MODE
     - 1 for a session frame, 0 for a raw frame.
   * - 18:16
     - SESSION
     - Session of a session frame.
   * - 31:24
     - IP_OFS
     - Offset of the IPv4 header of a session frame.
   * - 39:32
     - TCP_OFS
     - Offset of the TCP header of a session frame.

Other bits are ignored. hostq.txi_ready is low during core_rst and while the beat shown is a
header whose port has no free buffer. Otherwise it is high, so a frame stalls only at its header.

A raw frame is sent unchanged. A session frame has its seq, ack, window, ipid, ip_csum and
tcp_csum fields filled in as for templates, at the fixed positions TCP_OFS + 4, TCP_OFS + 8,
TCP_OFS + 14, IP_OFS + 4, IP_OFS + 10 and TCP_OFS + 16. Its TCP payload length is the frame
length minus TCP_OFS minus four times its TCP data offset.

When the frame is stored, a session frame asks risk for a window reservation on
risk.hostres_req (valid for one cycle, one request outstanding at a time, buffers served in the
order they were stored). The request carries the session, the PORT of the header, the buffer and
the TCP payload length. risk answers once on risk.hostres_rsp. A granted frame becomes ready to
send. A refused frame is discarded, its buffer is freed in the cycle after the answer and a
FEV_HOST_REFUSED event is sent with the risk reason.

A frame is discarded when stored, counted in TXI_DISCARDS and, for a session frame, reported with
reason REJ_NONE, when any of these holds:

* PORT is not a port of the build, or the frame has no bytes or more than 256.
* A session frame names a feed port or a session that is not enabled, or has IP_OFS odd or
  below 14, TCP_OFS odd or below IP_OFS + 20, or fewer than TCP_OFS + 20 bytes.

A discarded frame makes no request, and risk never sees it.

A session frame always leaves on its session's own order port, because sequence numbers are
allocated in start order per port. The order port of a session is the PORT field of its
TBL_RISK_SESSION entry, which the host must set to the same order port as the PORT field of its
TBL_SESSION entry. A session frame that passes the checks above but names another order port
asks for its reservation like any other session frame, and risk refuses it with REJ_WRONG_PORT.
That refusal holds the session in risk exactly like the other refusals, so the later host frames
of the session are refused with REJ_WRONG_PORT until the host writes RISK_HOST_RELEASE (see Host
frame reservations in the risk gate part). A later frame of the session can therefore never take
the sequence number that the refused frame would have taken.

Every refused session frame is counted once in ord, in PORT_REFUSED when the reason of the answer
is REJ_WRONG_PORT and in REFUSED for every other reason. A frame refused while its session is held
carries the reason that set the hold and is counted by that reason. Neither kind of refusal is
counted in TXI_DISCARDS.

The frames of one port are sent in the order they were stored. A session frame that waits for
its grant holds back a raw frame stored after it on the same port.

Host frame storage
^^^^^^^^^^^^^^^^^^

The host frame buffers of all ports are kept in one single-port RAM as rows of 64 bytes. Each
port has four staging rows in flops, which are filled from the RAM in the order the port will
send its frames, and the port takes the beats of a host frame from them. A row is read as soon as
txi has written it, from the older buffer of the port first, and rows of the other buffer only
once the older one is ready to send and wholly read. Of the ports waiting for a row, the one with
the fewest beats staged is served first, and a row write goes ahead of every read. With this
order a host frame that has started never waits for a beat, at either rate and with every port
sending host frames at once.

The first row of a frame is normally staged by the time the frame is ready to send. A frame
stored behind a frame of its port that is refused or discarded while its rows are staged has its
own rows read only after that. It starts at the earliest two cycles after the buffer of the older
frame is freed, and later while rows of other ports or a row write go first. An order is not
delayed by this, because it starts ahead of a host frame that waits.

Order log
^^^^^^^^^

When an order has ended, dzh_ord sends its copy record and then its status record on
hostq.log_beat, back to back with no other beat in between. Both records use tkeep all ones and
set tlast on their last beat. An order has ended when its frame has passed end_commit whole and
its trigger state is no longer VSTATE_PENDING, when its frame has passed end_commit with
end_aborted other than after a pending-verdict abort, when it was dropped after such an abort
(see Abort), or when it was dropped from its queue. An order that is sent again is logged once,
after the end_commit of the resend. The status is:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Status
     - Condition
   * - TXS_ABORTED
     - The frame ended with end_aborted and was not sent again, or the order was dropped from its
       queue.
   * - TXS_UNCONFIRMED
     - The frame was sent whole and its trigger state is VSTATE_BAD.
   * - TXS_SENT
     - The frame was sent whole and its trigger state is VSTATE_GOOD.

Each order port keeps its orders in a log hold of LOG_ORDERS entries, in start order, from their
first start or their drop from the queue until the log takes their records. An order waiting to
be sent again keeps its entry. In any cycle the log takes the oldest order of every port into a
queue of two orders for that port if it has ended, and it sends the records from these queues
one order at a time, taking the ports in turn, with a beat in every cycle while an order waits.
An order takes seven beats, so the log carries one order every seven cycles over all order ports.

Risk reserves log room for every order it accepts and gets it back only after the status record
of the order has left m_axis_log, with LOG_ORDERS places shared by all order ports. A port
therefore never has more than LOG_ORDERS orders in its hold, counting the one that starts, and
an order start or queue drop never waits for the log or for a trigger verdict, however many
orders of the port still wait for their verdicts or to be sent again. HOLD_OVERFLOW in ERRORS
flags an order start or drop into a full hold.

.. list-table:: Copy record (5 beats)
   :header-rows: 1
   :widths: 10 15 75

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Record type 0x01.
   * - 0
     - 10:8
     - session
   * - 0
     - 14:12
     - Line port number of the order port (NUM_FEED_PORTS + o)
   * - 0
     - 16
     - mode (dzh_mode_e)
   * - 0
     - 17
     - side (dzh_side_e)
   * - 0
     - 18
     - venue
   * - 0
     - 22:20
     - trig_port
   * - 0
     - 63:32
     - order_id
   * - 1
     - 31:0
     - TCP sequence number (zero for an order dropped from its queue)
   * - 1
     - 47:32
     - IPv4 ID (zero for an order dropped from its queue)
   * - 1
     - 63:48
     - TCP payload length
   * - 2
     - 31:0
     - price
   * - 2
     - 63:32
     - qty
   * - 3
     - 31:0
     - key
   * - 3
     - 47:32
     - trig_frame
   * - 3
     - 61:48
     - instr
   * - 4
     - 63:0
     - rx_ts of the decision

.. list-table:: Status record (2 beats)
   :header-rows: 1
   :widths: 10 15 75

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Record type 0x02.
   * - 0
     - 10:8
     - session
   * - 0
     - 14:12
     - Line port number, as in the copy record
   * - 0
     - 17:16
     - status (dzh_tx_status_e), TXS_SENT (0), TXS_ABORTED (1) or TXS_UNCONFIRMED (2)
   * - 0
     - 63:32
     - order_id
   * - 1
     - 63:0
     - ts.tx_ts of the port at the last end_commit of the order, which holds the time of that
       frame's start_commit (zero for an order dropped from its queue)

Bits not listed are zero.

Events
^^^^^^

hostq.event_in[NUM_VENUES] carries at most one event per cycle, with venue zero and these
fields:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Kind
     - Fields
   * - FEV_SESSION_DOWN
     - session, first_seq = segment sequence number, count bits 7:0 = segment flags.
   * - FEV_HOST_REFUSED
     - session, first_seq bits 2:0 = PORT of the header beat, count = reason (dzh_reject_e).
       The reason is REJ_NONE for a discarded session frame and the reason of the risk answer
       for a refused one, REJ_WRONG_PORT for a frame that names another order port than its
       session's.

When several are due in one cycle, session-down events go first, in session order.

Registers
^^^^^^^^^

The registers are in the register map under ord, ord_port and ord_session. Counters are 32 bits,
wrap and are cleared by core_rst.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Meaning
   * - ord_session ACK
     - Acknowledgement number of session frames.
   * - ord_session WINDOW
     - Advertised window of session frames (bits 15:0).
   * - ord_session COMMIT
     - Write 1 to commit the shadow template.
   * - ord_session STATUS
     - COMMIT_PENDING (bit 0), ACTIVE buffer (bit 1), TEMPLATE_VALID (bit 2), DOWN (bit 3).
       COMMIT_PENDING reads as set from the cycle after the COMMIT write request.
   * - ord_session SND_NXT, SND_UNA, PEER_WND
     - TCP state.
   * - ord_port TX_FRAMES
     - Frames started on the port.
   * - ord_port HOST_FRAMES
     - Host frames started on the port.
   * - ord_port HOST_SEQ
     - Sequence number given to the last session host frame started on the port.
   * - ord_port ABORTS
     - Frames that ended with end_aborted.
   * - ord_port PENDING_ABORTS
     - Abortable order frames aborted because their trigger state was still VSTATE_PENDING.
   * - ord TXI_DISCARDS
     - Host frames discarded when stored.
   * - ord PORT_REFUSED
     - Session host frames refused by risk with REJ_WRONG_PORT.
   * - ord REFUSED
     - Session host frames refused by risk with any other reason.
   * - ord LOG_ORDERS
     - Orders whose records were sent.
   * - ord ERRORS
     - QUEUE_OVERFLOW (bit 0) and HOLD_OVERFLOW (bit 1), sticky. Both stay clear when risk
       keeps its queue room and its log room.

Reset
^^^^^

core_rst clears the queues, the host frame buffers, the session enables, the template valid
flags, the verdict table and every counter, and stops any frame in progress. hostq.txi_ready
and every output valid is low during reset. The first beat on hostq.txi_beat can be taken in
the first cycle after reset, and an order on risk.order is taken from that cycle on as well.

