Host interface (dzh_host)
~~~~~~~~~~~~~~~~~~~~~~~~~

dzh_host connects the host to the core. It turns every AXI4-Lite access into a request on the
CSR bus, serves the registers of the host block itself, moves table entries between its staging
registers and the owning unit over the table bus, and carries the AXI4-Stream queues: TX
injection into dzh_ord, and the order log, reject records, feed events and slow-path frames to
the host. Everything runs on core_clk, and the integrator crosses these interfaces to the host
clock outside the block.

No host queue back-pressures the decision path. The order log has no ready signal because its
space is reserved at risk acceptance, and the other receive queues drop and count what does not
fit.

AXI4-Lite
^^^^^^^^^

The slave has a 16-bit byte address and 32-bit data. The AW and W channels are independent and
either may come first. The slave holds one write and one read at a time.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Use
   * - s_axil_awaddr, s_axil_araddr
     - Byte address. Bits 1:0 are ignored.
   * - s_axil_wstrb
     - Ignored. Every write writes all 32 bits.
   * - s_axil_awprot, s_axil_arprot
     - Ignored.
   * - s_axil_bresp
     - OKAY (0), or SLVERR (2) for a write to a read-only or unmapped offset of the host block
       (0x0000 to 0x00ff). Such a write is not sent on the CSR bus and has no effect.
   * - s_axil_rresp
     - Always OKAY. A read of an address that no unit owns returns zero.

s_axil_awready is high while no write address is held, and s_axil_wready while no write data is
held. Both stay low from their handshake until the B handshake of that write. s_axil_arready is
low from an AR handshake until the R handshake of that read. No ready depends on a valid.

Every access becomes one request on the CSR bus, including those to the host block, except a
write that is answered with SLVERR. A write is issued in the cycle after both its address and
its data are held, and s_axil_bvalid rises in the same cycle. A read is issued in the cycle after
its address is held. When a write and a read are both ready to issue in the same cycle, the write
is issued first and the read one cycle later, so a read of the address being written returns the
new value.

The read data is the OR of the rdata of every CSR target and of the host block's own registers,
all sampled CSR_READ_LAT = 2 cycles after the request. The host block reads its registers as they
are in the cycle after the request. The read data is registered once before it reaches
s_axil_rdata. The latency is therefore fixed:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Rising edge
   * - AR handshake
     - n
   * - CSR read request issued (req.valid high in the following cycle)
     - n + 1
   * - s_axil_rvalid high from
     - n + 4
   * - Earliest R handshake
     - n + 5
   * - AW and W both held (the later of the two handshakes)
     - m
   * - CSR write request issued, s_axil_bvalid high from
     - m + 1
   * - Earliest B handshake
     - m + 2

A read that loses its issue cycle to a write moves one cycle later. A write takes effect in its
unit in the cycle after its request, so any read issued after it sees the new value.

Host registers
^^^^^^^^^^^^^^

The host block occupies offsets 0x000 to 0x0ff of the global scope, and the register map lists
its registers. Counters are 32 bits wide, wrap, and are cleared only by core_rst. A write to ID,
VERSION, BUILD, TBL_STATUS or a counter, or to an offset of the block that holds no register,
is answered with SLVERR and changes nothing. TBL_CMD reads as zero.

A reference model that sees the streams and their handshakes can predict LOG_RECORDS,
LOG_CREDITS, TXI_FRAMES, REJ_RECORDS, EVT_RECORDS and SLOW_FRAMES, and all of the counters while
no receive queue fills. It cannot predict REJ_LOST, EVT_MERGED, EVT_LOST and SLOW_DROPPED once a
queue fills, and REJ_RECORDS, EVT_RECORDS and SLOW_FRAMES then follow them. Whether a record or
frame finds room depends on the cycle in which its queue's RAM frees a place, which is decided by
the write priority of the RAM and by the exact cycles of tready, not by the order of the data.

BUILD is taken from the build parameters: VENUES = NUM_VENUES, ORDER_PORTS = NUM_ORDER_PORTS,
SESSIONS = NUM_SESSIONS, and RATE_25G is 1 in the large build and 0 in the small build.

Table engine
^^^^^^^^^^^^

The table engine moves one 256-bit entry per command between the staging registers TBL_DATA0 to
TBL_DATA7 (TBL_DATA0 holds bits 31:0) and a table in the unit that owns it. TBL_CMD.TABLE selects
the table and INDEX the entry, as below. The entry format of each table is given in the part of
its owner.

.. list-table::
   :header-rows: 1
   :widths: 10 25 15 50

   * - TABLE
     - Table
     - Owner
     - Index
   * - 1
     - TBL_FILTER
     - dzh_parse
     - port x 16 + entry
   * - 2
     - TBL_MSG_TYPE
     - dzh_feed
     - venue x 32 + type
   * - 3
     - TBL_FIELD_DESC
     - dzh_feed
     - venue x 256 + type x 8 + descriptor
   * - 4
     - TBL_HASH0
     - dzh_book
     - venue x 16384 + bucket
   * - 5
     - TBL_HASH1
     - dzh_book
     - venue x 16384 + bucket
   * - 6
     - TBL_BOOK_STATE
     - dzh_book
     - venue x 16384 + instrument
   * - 7
     - TBL_RULE
     - dzh_trig
     - venue x 16384 + rule
   * - 8
     - TBL_LIMIT
     - dzh_risk
     - venue x 256 + profile
   * - 9
     - TBL_RISK_INSTR
     - dzh_risk
     - venue x 16384 + instrument
   * - 10
     - TBL_RISK_SESSION
     - dzh_risk
     - session
   * - 11
     - TBL_RISK_ADJUST
     - dzh_risk
     - venue x 16384 + instrument, or 32768 + session
   * - 12
     - TBL_SESSION
     - dzh_ord
     - session
   * - 13
     - TBL_TEMPLATE
     - dzh_ord
     - session x 4 + row
   * - 14
     - TBL_TEMPLATE_FMT
     - dzh_ord
     - session

To write an entry the host writes the eight staging registers and then TBL_CMD with WRITE = 1,
TABLE and INDEX. To read an entry it writes TBL_CMD with WRITE = 0, polls TBL_STATUS until BUSY
is clear, checks ERROR and reads the staging registers.

A TBL_CMD write that finds the engine idle sets BUSY and issues one table request
(tbl.req.valid high for exactly one cycle) in the cycle after its CSR request. The request
carries table_id, index, write and, as wdata, the staging registers as they are in the request
cycle. The engine then waits for an ack. The owning unit answers with rsp[its index].ack for one
cycle. Any ack ends the wait, and the read data is the OR of the rdata of every target that acks
in that cycle. For a read, the data replaces all eight staging registers at the edge that ends
the ack cycle, and BUSY clears at the same edge.

An ack is accepted in the request cycle and in the TBL_TIMEOUT.CYCLES cycles that follow it
(4,096 after reset). If none arrives, the engine gives up at the end of the last of them: ERROR
is set, TIMEOUTS counts the event, the staging registers keep their contents and BUSY clears.
ERROR is cleared by the next accepted command. Acks that arrive while the engine is idle are
ignored. Every target must acknowledge well within the timeout, because an ack that arrives after
the engine has given up on its request is taken as the ack of the next command.

A request with a TABLE value outside 1 to 14, or whose index names a port, venue or session that
the build does not have (for example TBL_FILTER index 96, TBL_HASH0 index 32,768 or TBL_SESSION
index 8), is acknowledged by no unit. It therefore ends with ERROR, counts in TIMEOUTS and changes
nothing. An index beyond the build inside a port or venue that the build has is acknowledged, as
the part of its table states. dzh_risk acknowledges every request of its tables, ignores the index
bits that its tables do not name, and gives no effect to a venue, session or instrument that the
build does not have (Risk gate, Tables).

A TBL_CMD write while BUSY is set is ignored and counted in DROPPED. A staging register write
while BUSY is set is accepted but is not sent, because wdata was taken in the request cycle. For
a read command it is overwritten by the read data, which wins over a staging write in the ack
cycle. The staging registers are cleared by core_rst.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - TBL_STATUS field
     - Meaning
   * - BUSY (bit 0)
     - A command is waiting for its ack.
   * - ERROR (bit 1)
     - The last command timed out.
   * - DROPPED (bits 15:8)
     - Commands ignored while busy, saturating at 255.
   * - TIMEOUTS (bits 23:16)
     - Commands that timed out, saturating at 255.

TX injection
^^^^^^^^^^^^

s_axis_txi carries host frames to the host frame buffers of dzh_ord. The beats pass unchanged
(tdata, tkeep, tlast) and in order to hostq.txi_beat, which dzh_ord takes while hostq.txi_ready
is high. dzh_ord defines the header beat and the frame format. A two-entry register slice sits
between the two sides, so s_axis_txi_tready is high whenever the slice has a free entry and
hostq.txi_beat is driven from flops. A beat taken at edge n is offered to dzh_ord from the cycle
after edge n. hostq.txi_ready may depend on hostq.txi_beat.tvalid. TXI_FRAMES counts the beats
with tlast taken by dzh_ord.

Order log
^^^^^^^^^

dzh_ord sends every record of the order log on hostq.log_beat as 64-bit beats with tkeep and
tlast, at most one beat per cycle and with no ready. The log buffer passes the beats to
m_axis_log unchanged and in order. The host relies on three properties of the records that
dzh_ord sends:

* The first beat of every record carries its record type in tdata[7:0], and type 0x02 marks the
  status record that ends an order.
* An order has two records, a copy record of at most six beats and then its status record of
  at most two beats.
* Risk holds at most LOG_ORDERS = 16 orders whose status record has not yet left m_axis_log.

hostq.log_credit is high for one cycle in the cycle after the handshake on m_axis_log of the
last beat of a status record, which returns the order's space to risk. At most one credit is
returned per cycle. LOG_RECORDS counts the records sent on m_axis_log and LOG_CREDITS the
credits returned.

Order records are made by dzh_ord_log in dzh_ord. In any cycle it moves the oldest ended order of
every order port from the port's log hold of LOG_ORDERS orders into a queue of two orders for that
port, and it sends the records from these queues one order at a time, taking the ports in turn,
with a beat in every cycle while an order waits. The hold has room for every order that risk can
have reserved (see Order log under Order transmission), so an order start never waits for the log
or for a trigger verdict. The log carries one order every seven cycles, 46 million orders per
second at 322.265625 MHz. Order ports that start orders faster than that, such as two 25G ports
sending minimum-length orders back to back, use up the reservations, and risk then refuses
decisions with REJ_LOG until status records have left m_axis_log. The rate at which the host drains
the log stream therefore bounds the order rate through the reservation, and never stalls a start.

The buffer is one single-port RAM of 64 rows of two beats. Incoming beats are paired and written
a row at a time, and every record starts a new row, so a record of b beats takes ceil(b / 2) rows
and an order takes at most four rows. Writes always take the RAM, and reads use the other cycles,
which are at least every other cycle while beats arrive one per cycle.

Reject records
^^^^^^^^^^^^^^

dzh_risk sends rejected decisions on hostq.reject[lane], up to RISK_LANES in one cycle. The
reject queue holds 16 records waiting in its RAM and two more in its output stage. In a cycle
with k rejects and r free places in the RAM, the rejects of the lowest min(k, r) lanes that
carry one are kept, in lane order, and the others are lost. REJ_RECORDS counts the records kept
and REJ_LOST the records lost. With m_axis_reject stalled from empty the queue keeps exactly 18
records. Records leave in the order they were kept, each as four beats with tkeep all ones and
tlast on the fourth.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Beat
     - Bits
     - Field
   * - 0
     - 4:0
     - reason (dzh_reject_e)
   * - 0
     - 8
     - venue
   * - 0
     - 11:9
     - session
   * - 0
     - 12
     - side (0 buy, 1 sell)
   * - 0
     - 15:13
     - trig_port
   * - 0
     - 31:16
     - trig_frame
   * - 0
     - 45:32
     - instr
   * - 0
     - 57:48
     - rule
   * - 0
     - 61:58
     - tag
   * - 1
     - 31:0
     - price
   * - 1
     - 63:32
     - qty
   * - 2
     - 63:0
     - seq
   * - 3
     - 31:0
     - key
   * - 3
     - 63:32
     - rx_ts bits 31:0

Bits not listed are zero.

Feed events
^^^^^^^^^^^

Feed events come from each venue's dzh_feed on hostq.event_in[venue] and from dzh_ord on
hostq.event_in[NUM_VENUES], at most one per source in a cycle. Events of one cycle are taken in
source order, and every record leaves in the order it was written, as two beats with tkeep all
ones and tlast on the second.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - kind (dzh_feed_event_e), FEV_GAP (1), FEV_TAINTED (2), FEV_MALFORMED (3),
       FEV_SESSION_DOWN (4) or FEV_HOST_REFUSED (6)
   * - 0
     - 8
     - venue
   * - 0
     - 11:9
     - session
   * - 0
     - 63:32
     - count
   * - 1
     - 63:0
     - first_seq

Bits not listed are zero.

The event queue holds 16 records waiting in its RAM and two more in its output stage. While four
or fewer places of the RAM are free, the first event of a cycle is merged into the newest record
when both are ranges of the same kind (FEV_GAP, FEV_TAINTED or FEV_MALFORMED), venue and session,
and the event's first_seq equals the record's first_seq plus its count. The record's count then
grows by the event's count and saturates at 2^32 - 1. Other events are kept while the RAM has a
free place and lost otherwise. EVT_RECORDS counts the records written, EVT_MERGED the events
merged and EVT_LOST the events lost. No FEV_OVERFLOW record (kind 5) is written. With
m_axis_event stalled from empty and one venue sending adjacent gaps, 14 records are written and
every later gap is merged.

Slow path
^^^^^^^^^

dzh_parse sends frames for the host on hostq.slow[port], and hostq.verdict[port] carries the
verdict of every frame of the port. Each port has its own buffer of 64 rows of 32 bytes (2,048
bytes) and a queue of four complete frames. The bytes of a frame are the lanes marked by keep,
in order, and they are packed into rows as they arrive, so a frame of L bytes takes ceil(L / 32)
rows. A frame is sent only when it is complete and its verdict is known.

A verdict is matched to its frame by frame_id. A frame takes the verdict if it arrives while the
frame is stored or among the last four verdicts of its port seen before its last beat was
packed. The verdicts of one port must therefore arrive in frame order and no more than three
verdicts of later frames may come before a frame's last beat reaches the buffer, which holds
because every verdict follows its frame's terminate within two cycles. A complete frame whose
verdict never arrives holds back the later frames of its port.

A good verdict with ``waiting`` set (RS-FEC ports) is not yet known, so the frame waits at the
head of its port and holds back the later frames. hostq.settle[port] carries the settle events of
the port. A settle event is registered with the verdicts and applies to every frame of the port
in its range whose verdict waits, whether the frame is stored or its verdict is among the last
four. With ``cancel`` clear the verdict becomes good. With ``cancel`` set the frame is sent as a
bad frame with verdict reason VERDICT_CANCEL (7). Frames in the range with a final verdict keep
it. While frames wait for a settle, the four-frame queue can fill, and later frames of the port
are then dropped as above.

A frame is dropped and counted in SLOW_DROPPED when one of its rows finds the port's buffer full
or when four complete frames of the port are waiting at its last beat. A frame longer than 2,048
bytes is always dropped. A frame withdrawn with discard is neither sent nor counted. The rows of
a dropped or withdrawn frame are free again at its last beat.

The ports are served in turn, one whole frame at a time, and each port's frames leave in the
order they arrived. SLOW_FRAMES counts the frames sent. A frame is sent as two header beats
followed by its bytes (destination address first, FCS included), eight per beat with byte 0 in
tdata bits 7:0. Every beat has tkeep all ones except the last data beat, whose tkeep has ones
from bit 0 for its bytes. tlast is set on the last data beat, or on the second header beat for a
frame of no bytes.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Beat
     - Bits
     - Field
   * - 0
     - 2:0
     - port
   * - 0
     - 11:8
     - verdict reason (dzh_verdict_e), VERDICT_CANCEL for a cancelled frame
   * - 0
     - 15
     - verdict good
   * - 0
     - 31:16
     - frame length in bytes
   * - 0
     - 47:32
     - frame_id
   * - 1
     - 63:0
     - RX timestamp of the frame

Bits not listed are zero.

The RX timestamp is the one defined under Time and timestamps for the frame's start. dzh_host
counts the ``ts.rx_mark`` pulses of each port from core_rst and keeps the last four stamps by
that count. Because the count follows the frame ids that dzh_mac_rx gives (one per start, from 0
after core_rst), the first beat of a frame finds its stamp by the low two bits of its frame id,
even when the next frame of the port has already been stamped. This requires that a frame's
first slow-path beat reaches dzh_host before the fourth later start of its port is stamped. It
holds because that beat comes three cycles after the first line beat with frame bytes, and every
later start of the port comes after that line beat.

Reset
^^^^^

While core_rst is asserted every ready output (s_axil_awready, s_axil_wready, s_axil_arready,
s_axis_txi_tready) and every valid output (s_axil_bvalid, s_axil_rvalid, the m_axis tvalids,
csr.req.valid, tbl.req.valid, hostq.txi_beat.tvalid and hostq.log_credit) is low. A transfer
offered during reset is not taken.

Let edge R be the first rising edge of core_clk at which core_rst is sampled low. The AW, W and
AR channels and s_axis_txi each accept a transfer at edge R if their valid is high in the cycle
before it. Inputs on hostq are taken from that same cycle on. The remaining beats of a slow-path
frame whose first beat came during reset are ignored up to its last beat.

core_rst discards every held AXI4-Lite access, the table engine state, the staging registers and
the contents of every queue, and clears every counter. Credits of order log records that were
discarded are not returned, because risk is reset by the same core_rst.
