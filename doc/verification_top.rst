Top-level testbench
-------------------

The top-level testbench ``dzh_top_tb`` (``dv/top``) instantiates ``dzh_t2t`` with its flat ports
and drives every interface through a bus-functional model. It is written from the interface
specification and the top-level port list only. One module serves every top-level test, and the
plusarg ``+test=<name>`` selects the test. ``dv/top/top_small.f`` and ``dv/top/top_large.f`` build
it on the two builds.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``dzh_tb_pkg.sv``
     - Frame objects, queues shared with the BFMs, CRC-32, pcap reading and writing, byte
       helpers and the exchange session records.
   * - ``dzh_serdes_rx_bfm.sv``
     - One per port. Frames to XGMII characters with the deficit idle count (starts in lane 0
       or 4, 12-byte mean gap), clause 49 block encoder, x^58 + x^39 + 1 scrambler and gearbox to
       32 or 80 bits with bit 0 first. It generates ``rx_clk`` with a random phase and a set ppm
       offset, drives ``rx_rst``, and can flip random bits and slip the stream by one bit. It
       records the ``rx_clk`` edge that samples the word carrying the last bit of a marked byte.
   * - ``dzh_serdes_tx_mon.sv``
     - One per port. Block lock on ``tx_word`` (64 good headers to lock, 16 bad in 64 to lose
       it), descrambler, block decoder and frame assembly. Every frame goes to the port's pcap
       with its FCS, aborted or errored frames to a second pcap, and each frame carries the core
       edge that launched the word with the first bit of its start block.
   * - ``dzh_tcp_peer.sv``
     - One per order port. Checks each session's TCP sequence continuity and that no byte lies
       beyond the right window edge it has advertised, and answers with pure ACK segments after a
       random delay and with a random window whose right edge never moves left.
   * - ``dzh_axil_bfm.sv``, ``dzh_axis_source.sv``, ``dzh_axis_sink.sv``
     - AXI4-Lite master with random stalls on every channel, TX injection source, and sinks for
       the four host streams with random ``tready`` that check a stalled beat is held unchanged.
   * - ``dzh_ref_pkg.sv``
     - The transaction-level reference model (below).
   * - ``dzh_top_prog.svh``
     - Register and table access (staging registers, TBL_CMD, polling TBL_STATUS) and one task
       per table entry format, each of which also updates the model.
   * - ``dzh_top_env.svh``
     - Order port scoreboard, invariant checks, order log check, counter check, latency report
       and end of test.
   * - ``dzh_top_tests.svh``
     - The tests.

Feed traffic comes from pcaps in ``dv/tests/cases`` that ``dv/scripts/gen_cases.py`` writes with
scapy, together with ``feed_types.txt`` (message layouts and instrument keys) and
``rx_cases.txt`` (the class of every RX case frame). Every pcap frame carries its FCS, and its
timestamp gives the earliest time it may start on the wire. The testbench reads the pcaps with
``$fgetc``.

Reference model
~~~~~~~~~~~~~~~

The model receives every frame when the RX BFM has sent its last byte, and every table and
register write made through the programming layer. It predicts the MAC verdict, the parse outcome
and filter match, the A/B arbitration of the two lines (duplicates, packets that wait above the
expected number, their release, gap, tainted and malformed ranges, and the expected number after
a frame cut short), message decoding with the field descriptors, the two-choice hash lookup (CRC
remainders computed by long division and checked against the specification's vectors), book state
and its updates, rule conditions and actions, the risk checks in the specified order with
position, notional and token state, and the accepted orders with their order ids. The order
frames are built from the template with the patched fields and RFC 1071 checksums.

The model also grants or refuses each session host frame in trigger order, holds a session after a
refusal until the host releases it, and raises the session-down and host refusal events of the
order unit. A session frame that names another order port than its session's is refused with
REJ_WRONG_PORT, and that refusal holds the session like the others. Token refills are counted
from the cycle in which the session table write returned, less 8 cycles, and tests that use
refilling buckets keep every decision, token change and token read at least 24 cycles away from a
refill as the model counts it. Queue and log room are kept when a test asks for them, and the
test then sets them before each frame from the orders that are still queued.

A waiting packet is released when the other line's head passes it, when its own line is full,
when its hold has run out, or when the other line is empty and down. A line is full when the
packets it holds take at least 926 rows of 32 bytes, each packet rounded up to whole rows and
taking at least one, and a packet is dropped on arrival when fewer than 49 of the 1,024 rows are
free. The model sees a frame when it has ended, so its hold is timed from the end of the waiting
frame, while the design times it from the header. Tests therefore keep other traffic well away
from the moment a hold runs out. The model is told when a test takes a line down.

Each order carries its trigger frame's verdict state, so the model judges an order by its own
trigger frame's verdict however many frames of the trigger port end while the packet waits for
arbitration or the order waits in its queue.

An immediate order whose trigger frame fails can be aborted at its last FCS block, depending on
when the verdict arrives. The scoreboard accepts an aborted frame only for the session's oldest
expected order with a failed trigger, compares its bytes up to the last block, expects status
TXS_ABORTED for it and returns its sequence range and IPv4 ID to the session.

An order often leaves before its trigger frame has ended, so the scoreboard holds a TX frame
until the model has predicted it, and fails it after 20,000 cycles. It takes each session's
frames in wire order. Each frame must carry the
session's next sequence number and IPv4 ID as the model allocates them, and equal either the
session's oldest expected order or its oldest host frame, padded to 60 bytes, with a good FCS.
Order log records are matched by order id and checked field by field, with the status expected
from the trigger frame's verdict and the session's mode. At the end, the feed, book, trigger,
risk, MAC and parse counters are compared with the model's counts, the feed event records with
the model's gap, tainted and malformed ranges in order, the reject records with the model's
rejects in order (unless REJ_LOST is nonzero), and ``check_tx.py`` runs on the order port pcaps
from inside the simulation.

Slow-path records are compared frame by frame, in each port's order, with the frames the model
sends to the host: every frame of an order port and every feed port frame that does not go to
the feed. The port, verdict, length, frame id, bytes and RX timestamp must match. An order port
frame cut by rx_rst reaches the host with as many bytes as had passed the RX FIFO, which depends on
the cycle of the cut, so its record must carry VERDICT_CUT and a leading part of the frame.

The testbench keeps its own time. The counter is zero in the cycle of the first edge that samples
``core_rst`` low and steps by the reset increment from then on. The RX BFM records the ``rx_clk``
edge e that samples the word carrying the last bit of the first preamble byte, where the start
mark is placed. The start beat leaves the clock-crossing FIFO at the second core edge after the
first core edge that follows ``rx_clk`` edge e + 2, and the expected stamp is the time of that
cycle plus ``RX_CORR``. The TX stamp is the time of the cycle in which the word with the start
block's first bit is on ``tx_word``, because ``start_commit`` pulses with that word.

Writes to the time unit are timed from the AXI4-Lite handshakes. A write whose address and data
are both held at edge m is a request in cycle m + 1, and the model applies increment changes,
SET, ADJUST and ``RX_CORR`` from the cycles the time specification gives for that request.

The counters are read after every test that checks them and compared with the model or with the
testbench's own counts. The table lists the counters beyond the feed, book, trigger, risk, MAC
and parse counts above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counter
     - Expected value
   * - ``MAC_RX`` PREAMBLE, ERROR, CUT, ``PARSE`` FILTER_DROP
     - The model's verdicts, and zero filter drops.
   * - ``PCS_RX`` LOCK_LOSSES, ERRORED_BLOCKS
     - Zero, except on ports a test impairs, where the test checks them itself.
   * - ``PCS_TX`` FRAMES, ``ORD_PORT`` TX_FRAMES, HOST_FRAMES
     - The frames the scoreboard matched on the port.
   * - ``PCS_TX`` ABORTS, ``ORD_PORT`` ABORTS
     - The aborted frames the scoreboard matched.
   * - ``PCS_TX`` UNDERRUNS
     - Zero.
   * - ``HOST`` TXI_FRAMES, ``RISK`` GRANTED
     - The host frames offered, and for GRANTED the session frames the model grants.
   * - ``ORD`` PORT_REFUSED, REFUSED
     - The session frames the model refuses with REJ_WRONG_PORT, and those it refuses for any
       other reason.
   * - ``RISK`` REFUSED
     - Every session frame the model refuses.
   * - ``ORD`` TXI_DISCARDS
     - Zero.
   * - ``ORD`` LOG_ORDERS, ``HOST`` LOG_RECORDS
     - The accepted orders, and two records for each.
   * - ``HOST`` EVT_RECORDS, REJ_RECORDS, SLOW_FRAMES
     - The model's events (feed ranges, session-down and host refusal events), rejects and
       slow-path frames.
   * - ``FEED`` EVENTS_LOST, ``HOST`` EVT_MERGED, EVT_LOST, REJ_LOST, SLOW_DROPPED
     - Zero. The sinks keep the queues from filling in these tests.

``PCS_RX`` FIFO_DELETED and FIFO_EMPTY depend on the phase and rate of ``rx_clk``, and ``BOOK``
STALL_CYCLES and WB_PEAK on the cycle of every book access. The transaction-level model cannot
predict them, and they are not compared.

Invariants
~~~~~~~~~~

The scoreboard process starts at time zero and sees every frame that leaves an order port, also
in tests that do not score frames against the model. The following are checked at the end of
every top-level test of both builds, and a violation names the order, record or message that
broke it.

* An abortable order whose trigger frame failed its FCS never leaves with a valid FCS. The
  scoreboard keeps the session, token and key of every order frame that left with a good FCS,
  and compares them with the abortable orders whose trigger the model found bad.
* Risk state equals the accepted orders and the host instrument writes and adjustments applied
  one at a time in trigger order. The orders are taken from the order log and applied in order id
  order. Each host write is placed after the orders whose ids are below the ORDER_ID register
  read right after it. Each order must fit its limits (quantity, collar, long or short position,
  notional) at its place in the replay, and the final position and notional of every instrument
  touched are read back from the risk table.
* Each feed sequence number reaches decision at most once and in increasing order per venue,
  and never inside a reported gap. Reject records carry the number. A logged order takes the
  lowest unused decision that the model saw with its venue, trigger port and frame, instrument,
  price and quantity, and orders are taken in order id order, so the two order ports may
  interleave their records in the log. While no reject record was lost, every decision the model
  saw must be carried by exactly one order or reject record.
* Each session's TCP sequence numbers stay contiguous across order and host frames, checked on
  the frames as they leave, apart from the model. A core reset restarts the check, because the
  host then programs new initial sequence numbers.

The abortable-mode tests add these checks to the end of every test, apart from the scoreboard:

* After the run every frame with a valid FCS on an order port is matched to its order by session,
  length and token, and no abortable order whose trigger failed may be among them.
* An immediate order whose trigger failed and whose frame left whole has a TXS_UNCONFIRMED
  status record.
* The TX monitor runs the receive state machine of IEEE 802.3 clause 49 on every port. A start
  block that follows an error block is refused and its frame is lost, and a lost frame with a
  valid FCS fails the test, naming the log status of its order.
* PENDING_ABORTS of every order port reads zero when no trigger frame carries bytes after its
  IPv4 datagram. With such trailers, an aborted frame of an abortable order whose trigger is
  good is taken once as an attempt, the order keeps its sequence number and IPv4 ID and its
  whole frame must follow, and PENDING_ABORTS must equal the attempts taken. For a failed
  trigger with a trailer an abort may count as pending or not, so the count may lie between the
  attempts taken and the attempts plus those aborts.

``dv/scripts/check_tx.py`` reads every frame with tshark with FCS, IPv4 and TCP checksum
validation on, checks the FCS again with Python's ``zlib.crc32``, and checks TCP sequence
continuity per session. Frames in the aborted pcaps must fail the FCS check. It exits nonzero on
any failure, a missing file or a missing tshark, and the test then fails.

Latency
~~~~~~~

The RX BFM records, for every frame byte, the ``rx_clk`` edge that samples the word carrying its
last bit. The start point is that edge for the last byte of the last field the rule reads, which
the model finds from the rule and the field descriptors. It is mapped
to the first following ``core_clk`` edge. The end point is the ``core_clk`` edge that launches the
``tx_word`` carrying the first bit of the sync header of the order's start block. The latency is
the number of core cycles between the two edges, and the test prints
``LATENCY min=<n> max=<n> spread=<n> cycles``.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Test
     - Build
     - What it checks
   * - ``top_main_path``
     - small
     - One template, one rule and one order from a quote and a trade on one instrument: order
       frame, log records, counters and the pcap checks.
   * - ``top_main_path_large``
     - large
     - The same on the large build, 10G.
   * - ``top_rx_cases``
     - small
     - Good frames, bad FCS, runts, oversize frames, one and two VLAN tags, IPv4 options, bad
       IPv4 checksums, fragments and frames of another group, checked through the MAC and parse
       counters and the feed, book and rule results. The model's own classification of each
       frame is compared with the generator's.
   * - ``top_random``
     - small
     - 200 instruments, 200 random rules over every operand and operator, every session, random
       positions, reference prices and limit profiles, 400 packets of random messages with 3 %
       bad FCS, and a line B copy that leads and drops packets.
   * - ``top_latency_10g``
     - small
     - 10,000 triggers with random key and field positions, message positions and phases, one
       per frame on an idle order port in immediate mode. Fails if the maximum exceeds 28 cycles
       or the spread exceeds 3.
   * - ``top_same_instrument``
     - small
     - Two triggers on one instrument one or two cycles apart, of which only one fits MAX_LONG,
       on 12 instruments with different alignments. The second must be rejected with REJ_LONG.
   * - ``top_seq_continuity``
     - small
     - Orders of both sessions and 60 session host frames on one port, with the peer
       acknowledging and varying its window. Every frame is checked by the scoreboard and tshark.
   * - ``top_host_race_window``
     - small
     - Host frames racing orders against a peer window of 60 to 200 bytes. The peer fails the
       test on any byte beyond the window, and accepted orders plus window rejects must equal the
       decisions.
   * - ``top_core_reset``
     - small
     - core_rst in mid-traffic. Ready and valid outputs must be low and every TX word must carry
       0x00FF00FF during reset. An AXI4-Lite write, an AXI4-Lite read and the first beat of a
       raw host frame offered in the last reset cycle must be taken at the first edge after it.
       The RX fronts must stay locked, the raw frame must be sent, and the block must trade again
       after it is programmed anew.
   * - ``top_rx_reset``
     - small
     - rx_rst of feed port 0 during a 1,500-byte frame. The frame must get VERDICT_CUT, a
       trigger that reaches the wire before lock must be lost, and lock must be low in the first
       core cycle after the reset. The expected number after a cut packet depends on how much
       of it was shown, so the host sets it, and the frames after relock must trigger again.
   * - ``top_reg_sweep``, ``top_reg_sweep_large``
     - small, large
     - Every register listed in ``regs/*.yaml`` for the build (``dv/scripts/reg_list.py``):
       reset values, three patterns on read-write bits, writes to read-only registers, SLVERR in
       the host block, empty offsets reading zero, missing sessions, and the fixed read and write
       latency with no stalls.
   * - ``top_line_rate_64b_20k``
     - small
     - 20,000 frames of 64 bytes on each feed port at the minimum gap, with ``rx_clk`` at +100
       and -100 ppm. Every frame must be counted good and every packet taken, and the model
       checks the feed counters (line B copies are duplicates).
   * - ``top_line_rate_1500b_2k``
     - small
     - 2,000 frames of 1,498 bytes with 90 messages of 16 bytes on each feed port, as above.
       The frames of port 1 carry line B's group and port, so they reach the feed as
       duplicates rather than filling the slow path.

   * - ``top_ab_lead``
     - small
     - 200 packets led by line B with line A 20 us behind, then a quiet spell and 200 led by A.
       The leader loses 6 % of its packets and spoils 3 % with a bad FCS, and the other line
       loses 2 % others. No packet is lost on both lines, so there must be no gap, and the
       spoiled packets that cover E must be tainted.
   * - ``top_ab_hold``
     - small
     - Line B copies line A 20 us later and every tenth packet is lost on A. With HOLD at 3,000
       cycles each loss leaves a gap before B can fill it (6 gaps), and with HOLD at 20,000
       cycles B fills it, except one packet lost on both lines (1 gap).
   * - ``top_ab_lead_bound``
     - small
     - Line B waits above E while line A is silent, with packets of 1,536 payload bytes (19 and
       20 held) and of one row (925 and 926 held), MAX_LEN at 1,600 and HOLD out of reach. At
       the lead bound A's copy of the missing packet must still be accepted, and one packet
       beyond it the wait must end with a gap.
   * - ``top_ab_lock_loss``
     - small
     - A run of invalid sync headers drops lock on line A inside a 1,486-byte packet that it is
       delivering. The trade and the open filler must be shown and tainted and B's copy must be a
       duplicate. While A hunts, a packet that waits on B must be released at once with a gap,
       and after relock A's copies must be duplicates. LOCK_LOSSES must be 1 and ERRORED_BLOCKS
       15 to 31, because the header that drops lock may or may not count as received in lock.
   * - ``top_restart_cut_p100``, ``top_restart_cut_m100``
     - small
     - A 1,500-byte packet of a known trade and a filler is cut inside the filler on line A, first
       by a run of invalid sync headers and then by rx_rst, with every RX clock at +100 or -100
       ppm. The trade's order is judged as for a bad FCS, the cut packet is tainted and B's copy
       is a duplicate. While A is down, B skips a packet and the packet after it must be released
       at once with a gap. After relock A's copies are duplicates and both lines trade again. The lock loss
       must count one lock loss and 15 to 31 errored blocks, rx_rst neither, and MAC_RX CUT must
       read 2.
   * - ``top_line_errors``
     - small
     - 300 packets led by B with A 10 us behind, ``rx_clk`` at +100 and -100 ppm, one bit flipped
       in about one frame in seven on each line and in 40 idle blocks per port. The flips in
       frames land in a filler message, so a spoiled frame must get VERDICT_FCS and change no
       decision, and a spoiled idle block must count one errored block and nothing else. A one
       bit gearbox slip on port 0 in a quiet spell must lose lock once and regain it, adding 15
       to 31 errored blocks.

   * - ``top_timestamps``
     - small
     - Orders and slow-path frames on line A in five spells, around writes of INCR_NS and
       INCR_FRAC, RX_CORR (-37 and 250 ns), a SET, an ADJUST of -1,000 ns and a write with both
       command bits. Every RX and TX stamp in the order log and every slow-path stamp must equal
       the testbench's time, and so must TIME_HI:TIME_LO read before and after each spell.

   * - ``large_random``
     - large
     - Both venues trade in turn on eight sessions of both modes over both order ports, with
       random limits and limit rewrites, token counts and two refilling buckets, small windows,
       host frames that the window or the hold refuses, host adjustments, kill switches,
       disabled sessions, exchange resets and a lost order port link. One session has no
       template for the first fifth of the test, so its queue fills, and the log stream stalls
       for 50 frame slots, so the log room runs out. Instrument 0 of each venue buys at its long
       limit and instrument 1 sells at its short limit. The model predicts every order, reject,
       event, host frame, sequence number, counter and the risk state read back, and every reject
       reason but REJ_NO_STATE must occur. While a session closed by an exchange reset has not yet
       seen REJ_SESSION_DOWN, the first trade of each frame goes to an instrument whose rule names
       it, and it stays down for up to 20 more frame slots until that reject comes. A session
       whose kill bit is set is treated the same way until REJ_SESSION_KILL has been seen.
   * - ``large_same_instrument``
     - large
     - Two decisions on one instrument where only the first fits MAX_LONG, at 10G in consecutive
       cycles and on a 25G feed port where both land in one cycle on the two lanes of the venue.
   * - ``large_two_venues``
     - large
     - Both venues decide on one session that has one token left. The earlier decision wins, and
       venue 0 in a tie.
   * - ``large_core_reset``
     - large
     - core_rst alone while both venues trade. An AXI4-Lite write and read and a raw host frame
       are offered while it is high and must be taken at the first edge after it. A frame on every
       line port starts in that cycle too and must be dropped whole, because the RX FIFOs restart
       through the synchronizers only later, and a second frame on every port must then reach the
       slow path. The block must trade again after it is programmed anew.
   * - ``large_feed_reset``, ``large_order_reset``
     - large
     - rx_rst of feed port 2 during a long frame, or of order port 1 while both venues trade. An
       AXI4-Lite write, a read of the port's status, a session host frame and a frame on every
       line port are offered in the first cycle after the reset ends. The read must not show link,
       the frame on the reset port is lost, and the others are checked by the model. The order port reset gives link rejects. In the feed port test
       the cut packet shows a number of messages that depends on when the reset lands, so the
       feed counters and events are not compared there.
   * - ``large_order_ack_reset``
     - large
     - ACKs of the exchange for two sessions of order port 0 arrive while their orders leave.
       After an ACK that leaves room for three orders of session 0, rx_rst of the port cuts an
       ACK with a wide window while orders of both sessions are on the wire or queued. Those
       orders must leave whole, the cut ACK must not be applied, a decision while the port is
       down is rejected with REJ_LINK, and after relock session 0 takes one order and has two
       rejected with REJ_WINDOW. A later ACK opens the window, and every session's sequence
       numbers stay contiguous.
   * - ``large_limits``
     - large
     - The token bucket (2 tokens every 400 cycles up to 3), a send window of nine orders and the
       kill switch reached while both venues trigger on the same sessions, a pair of trades at a
       time. The frames reach the model in decision order, so every outcome is predicted.
   * - ``large_host_refusal``
     - large
     - Host frame H1 (200 bytes) and then H2 (100 bytes) on a session with 150 bytes of window, 24
       of them taken. Both are refused with REJ_WINDOW, H2 because the session is held, while
       another session's host frame and the held session's orders go on. After an acknowledgement
       opens the window the host writes RISK_HOST_RELEASE and sends H1 and H2 again, and they
       leave in that order.
   * - ``abort_release``
     - large
     - The abortable release against the formula of the order port part at the four pairings of
       trigger and order port rate, for triggers early, in the middle and at the end of 122-byte
       and 1,500-byte frames, with an 84-byte template whose last FCS byte ends a data block. The
       arrival cycle is taken from an immediate order on the other order port triggered by the
       message before, and the start must fall within the TX gearbox wait, one cycle of clock
       crossing each way and two cycles of rx_bytes latency above the specified 5. The same frames
       with a bad FCS must not leave with a valid FCS, and at a 10G order port the early and
       middle 1,500-byte cases must be aborted on the wire.
   * - ``abort_gearbox``
     - large
     - A bad FCS whose verdict arrives while an abortable order's last FCS block waits in the
       gearbox, at 10G and 25G, with templates of 80 to 87 bytes (last FCS block T0 to T7) and an
       order of the same session, triggered on venue 1, queued behind. The error block must
       replace block floor((max(L, 60) + 11) / 8), a T0 block must follow when that block was a
       data block, at least one idle block must come before the next start, and the order behind
       must arrive whole with the sequence number of the aborted frame.
   * - ``abort_mode_switch``
     - large
     - The host flips a session between immediate and abortable between two triggers of one
       failed 1,500-byte frame, both ways at 10G and 25G. Each order keeps the mode it was
       accepted with.
   * - ``abort_mixed``
     - large
     - An abortable order of one session waits for its release while immediate orders of another
       session leave the same order port, 40 at 10G and 40 at 25G, within 28 and 24 cycles and a
       spread of 3.
   * - ``abort_cut``
     - large
     - Lock loss and rx_rst on the trigger port in mid-frame, with an immediate order already on
       the wire and with an abortable order still waiting. The immediate order leaves whole with
       TXS_UNCONFIRMED or is aborted, and the abortable one is dropped with TXS_ABORTED.
   * - ``abort_monitor``
     - large
     - A hand-made block stream forced onto a feed port's TX word. The monitor must take whole
       frames, place the error block of an aborted frame, and lose the frame whose start block
       follows an error block directly.
   * - ``trailer_f10o25``, ``trailer_f10o10``, ``trailer_f25o25``, ``trailer_small``
     - large, small
     - 40 good trigger frames of one trade message each, whose UDP datagram is followed by 0 to
       600 random bytes before the FCS, 12 to 51 bytes apart, with every session abortable on
       both order ports. Every order must leave whole exactly once with the sequence number and
       IPv4 ID that the model gives, after at most one aborted attempt, and PENDING_ABORTS must
       count the attempts.
   * - ``trailer_bad_fcs``, ``trailer_bad_fcs_f25o25``
     - large
     - The same with 30 % of the trigger frames failing FCS. Their orders must never leave with a
       valid FCS and are logged TXS_ABORTED.
   * - ``trailer_host_behind``
     - large
     - Session host frames offered behind orders of trigger frames with 600-byte trailers. Each
       must leave after the whole frame of the order before it, next in sequence.
   * - ``start_pending_*`` (``dv/lists/top_start.tests``)
     - large
     - One immediate session on order port 0 and three feed frames of 1,458 bytes, each with ten
       20-byte trade messages 140 bytes apart, so every order has left the wire before the next
       field arrives. Every order must start within 24 cycles of its field at a 25G order port and
       28 at a 10G one, at 10G/25G (0 and +-100 ppm), 10G/10G and 25G/25G (nine triggers 169 bytes
       apart in 1,579-byte frames) and four seeds, with fields, sequence numbers and TXS_SENT
       records as the model gives.
   * - ``start_resend_*``, ``start_drop_*``
     - large
     - An abortable order aborted for a pending verdict waits hundreds of cycles to be sent again
       behind a long trailer, while 11 orders of an immediate session of the same port start from
       the other venue. Each must start within 24 or 28 cycles of its field, and the kept order is
       then sent again whole (TXS_SENT) or dropped (TXS_ABORTED), with the next order of its
       session next in sequence and PENDING_ABORTS one higher.
   * - ``large25_main``
     - large
     - The main path at every pairing of feed and order port rates (10G or 25G each), set by
       register at run time.
   * - ``large25_latency_pairs_100``
     - large
     - Latency at the pairings 25G/25G, 10G/25G and 25G/10G with the trigger port at -100 ppm,
       100 triggers each, against 24 cycles with a 25G order port and 28 with a 10G one, and a
       spread of 3. ``make test-long`` runs 10,000 triggers at each pairing with the default
       offsets (+100 ppm on the even ports, the trigger port among them, and -100 ppm on the odd
       ones), and the 25G/10G pairing again with the trigger port at -100 ppm.
   * - ``large25_split_word``
     - large
     - A 25G RX word that holds a block tail and two more blocks, with the key split across
       them, checked against the latency limit with a 25G and a 10G order port.
   * - ``large25_backlog``
     - large
     - Frames five characters apart on a 25G feed port, so the end of one frame and the start of
       the next share an RX word, with 10G and 25G order ports. ``make test-long`` runs 1,000
       pairs.
   * - ``large25_line_rate_short``
     - large
     - All four feed ports at 25G line rate with 64-byte frames at the minimum gap and with
       1,498-byte frames of 16-byte messages, 500 and 50 frames per port. ``make test-long`` runs
       20,000 of each.
   * - ``large25_host_frames_o25``, ``large25_host_frames_o10``
     - large
     - 256-byte session host frames back to back on an order port while triggers arrive. An
       order may gain at most one host frame's wire time over its idle-port latency.
   * - ``abort_release_p100``, ``abort_release_m100``, ``abort_gearbox_p100``,
       ``abort_gearbox_m100``, ``abort_mixed_p100``, ``abort_mixed_m100``
     - large
     - The three abortable-mode tests with every RX clock at +100 and at -100 ppm, each printing
       the release margin from the trigger's last byte to the order's last FCS block on the wire.
   * - ``abort_release_small``, ``abort_gearbox_small``, ``abort_mixed_small``
     - small
     - The main abortable cases on the small build at 10G, where the abortable order may also
       wait behind an immediate frame on the one order port.
   * - ``order_good_alloc_o10``, ``order_good_alloc_o25``
     - large
     - An order stamped good followed by orders of the same and of another session. The next
       frame must start no later than the line time of the one before, and behind a pending
       order only after its last block has committed.
   * - ``order_open_verdict_o10``, ``order_open_verdict_o25``
     - large
     - An abortable order whose verdict is still open, with an order of the same session behind.
       The order behind waits for the abort and takes the aborted frame's sequence number and
       IPv4 ID.
   * - ``order_host_b2b_o10``, ``order_host_b2b_o25``
     - large
     - Back-to-back session and raw host frames. At 10G each start block comes no later than
       the line time of the frame before. At 25G the figure is printed only, because the host
       injection stream is slower than the line.
   * - ``order_host_port``
     - large
     - A session host frame whose descriptor names the other order port is refused with
       REJ_WRONG_PORT, counted in PORT_REFUSED and reported, and holds the session. A second
       frame of the session for its own port is refused with the same reason while the hold
       stands. After RISK_HOST_RELEASE the session's frames leave in order with contiguous
       sequence numbers. The same is shown behind an abortable order of a failed trigger that is
       aborted on the wire, whose sequence number the first frame after the release takes.
   * - ``host_frames_all_ports_25g``, ``host_frames_all_ports_10g``
     - large
     - Raw host frames on all six ports at once, 400 per port and 1 to 256 bytes long, at least
       two in five of them 64, 65, 128, 129, 192, 193 or 256 bytes, with 16 runs of three
       frames of up to 40 bytes per port. The injection stream runs without a stall of its own
       and always serves the port with the fewest frames waiting. Every frame must leave its
       port whole, in the order offered, padded to 60 bytes and with a good FCS, and no frame may
       be aborted, lost or doubled. The stream may stall only at a header, and every port must
       have had both buffers full at least once. A port that has not gets up to 32 more runs of
       three frames of up to 40 bytes after the planned frames.
   * - ``host_frames_mixed_f25o25``, ``host_frames_mixed_f25o10``
     - large
     - Session host frames of four sessions on both order ports, 150 per port, while triggers
       on both venues send orders on both ports and the feed ports send 150 raw frames each.
       Two sessions have a window of 700 bytes, and a few frames name the other order port. The
       model predicts every grant, REJ_WINDOW and REJ_WRONG_PORT refusal and hold. A held
       session is released after a few more frames, once every reservation has been answered
       and, for a window refusal, after an acknowledgement of all it has sent, and its refused
       frames are then sent again. Every acknowledgement must set SND_UNA and PEER_WND, every
       frame is compared byte for byte and RISK_HOST_HOLD is read against the model at each
       release. The test ends at the first acknowledgement or hold that differs from the model.
       ``make test-long`` runs both tests of this row and of the row above again at seeds 2 and
       3, each with every RX clock at +100 and at -100 ppm (``+ppm=``).
   * - ``host_slow_runt_25g``
     - large
     - 300 pairs on order port 0 at 25G, each a frame of the local experimental ethertype
       followed five characters later by a runt, of one or two bytes in two pairs of three and of
       three to five bytes in the third. The frame is 67 to 287 bytes long and 3 modulo 4, and
       every other frame ends 3 bytes past a 32-byte row, so that its last beat can queue two
       rows. A short runt can lie whole in the RX word after the frame's last word, so that it
       closes in the beat after the frame's last beat. Every frame on m_axis_slow is compared
       with the model byte for byte, with its length, verdict, frame id and RX stamp, and after
       every pair the number of records must equal the model's number of frames for the port.
       At least one pair in 50 must have its runt whole in the word after the frame's last word
       behind a frame that ends 3 bytes past a row. The RX BFM predicts the start beat of a runt
       that lies whole in one word a cycle late, so the test takes one cycle off that
       prediction. The test fails on the RTL before the fix of design review row 37.
   * - ``large25_restart_cut``
     - large
     - The cases of ``top_restart_cut_p100`` with both lines at 25G and every RX clock at -100
       ppm.
   * - ``admit_tainted``, ``admit_above``
     - large
     - Line A of both venues at 25G and +100 ppm, 8,000 64-byte frames per port at the minimum
       gap, each with one 6-byte message, so that merged FIFO entries bring a packet's single
       payload beat and its verdict to the feed in one cycle. In ``admit_tainted`` every other
       FCS is bad and every tainted event must come as the model predicts. In ``admit_above``
       every packet starts one number above the expected number with HOLD at 2, so every packet
       waits for its own good verdict, and every gap event and decision must come as predicted.
       ``make test-long`` runs 20,000 frames per port.
   * - ``verdict_b_lead``
     - large
     - A packet on line B that waits above the expected number while 70 more packets of its line
       end triggers an abortable and an immediate order, at 10G and 25G. Both leave whole.
   * - ``verdict_queue_old``, ``verdict_queue_bad``
     - large
     - An immediate order queued behind other sessions' frames while more than 64 frames of its
       trigger port end leaves whole, and a bad verdict arriving while an order waits in its
       queue still aborts it or reports it unconfirmed.
   * - ``verdict_lock_cut``
     - large
     - Line A loses lock mid-packet while B's copy waits for the decoder. B's copy is accepted
       cut-through with an order and a frame behind it, then fails FCS, and again with B's copy
       good.
   * - ``verdict_short_frames``
     - large
     - Triggers in the last message of 74, 90 and 124-byte frames at 10G and 25G, good and bad
       FCS, both modes, with PENDING_ABORTS at zero and every unconfirmed report present.
   * - ``large_latency_10g_500``
     - large
     - Latency at 10G with the RX clocks at +-100 ppm over 500 triggers. ``make test-long`` runs
       ``large_latency_10g`` with 10,000.
   * - ``large_reject_flood``
     - large
     - All four feed ports at 25G with frames of 90 trade messages, each deciding on a session
       with an empty token bucket and no refill or on a killed session, while line B runs three
       frames behind line A and A loses packets, some of them on both lines. With the reject
       stream stalled from empty exactly 18 records must be kept. The stream then drains at its
       own pace through the rest of the flood. The reject counters per reason and per session must
       equal the model, the records read must be the model's rejects of their venue in order,
       REJ_RECORDS must equal the records read and REJ_RECORDS + REJ_LOST the rejects, every gap
       must be reported and no packet dropped, and probe triggers on two other sessions must meet
       the 25G latency limit and spread.

The requirement for the line-rate tests is 20,000 frames per port. The 64-byte test runs the full
count. The 1,500-byte test runs 2,000 frames in CI, and ``make test-long`` runs
``top_line_rate_1500b_20k`` from ``dv/lists/long/top.tests`` with the full count.

RS-FEC
~~~~~~

The RX BFM and the TX monitor of every port have an RS-FEC mode. A test sets the mode of a port
with SPACING and CTRL through the host and gives the port's BFM and monitor the same mode and
spacing. The monitor changes mode before the CTRL write, because an aligned monitor fails on the
first word that is no codeword, and the BFM changes after it, because the 64B/66B path counts
errored blocks while it holds lock and the FEC path counts marker errors. The monitor finds the
marker, fails the test on a codeword with a nonzero syndrome or a misplaced marker, and passes the
blocks to its Clause 49 receive model, so the order scoreboard, the pcaps and ``check_tx.py``
work as without FEC. With FEC the latency end point is the word that carries the first payload
bit of the order's start block.

The RX BFM numbers the codewords it sends and tags every frame with the codewords of its start
block and of its terminate block, so the codeword of a frame whose FCS ends the last block of a
codeword is the next one. It decodes every codeword with its model decoder once the last word has
gone out and records those with a nonzero syndrome. On an FEC port the reference model holds each
frame until the BFM has decoded its terminate codeword, with the later frames of the port behind
it, and then gives it its own verdict as without FEC. A frame that passes its own checks becomes
VERDICT_CANCEL when a codeword from its start to its terminate had a nonzero syndrome, or when a
cut (rx_rst, loss of alignment or a mode change) came while it waited. A cancelled frame is then
handled as a bad FCS everywhere else in the model: its abortable orders must not leave whole, its
immediate orders are logged TXS_UNCONFIRMED or aborted, an accepted packet is tainted with its book
writes kept, and its slow-path record carries reason 7 with good clear. The tests mark a frame whose
data symbols they corrupt as corrupt, which the model takes as a bad FCS.

MAC_RX GOOD and the verdicts with good set that PARSE counts include the waiting verdicts that a
settle event later cancels, because such a verdict is given with reason GOOD. A bad codeword two or
more codewords before the terminate's is checked before the verdict, which is then VERDICT_CANCEL,
and a bad terminate codeword always settles a waiting verdict. A bad codeword just before the
terminate's is checked within a few cycles of the verdict on either side, unless the terminate lies
12 or more words into its codeword, so for such frames GOOD is checked within a range. MAC_RX
CANCELLED has no register yet and is not read.

Error injection in the BFM has three forms besides symbol errors at a codeword and marker bit
errors. A frame marked kill_start has bit 0 of the transcoded block of its start block set, which
turns the group into four data blocks that the receiver drops outside a frame, so the frame is
lost. A frame marked ghost is sent as it is, but the parity of every transcoded block that holds
its bytes is computed over four idle blocks, as if errors had made the frame out of idle. A frame
marked end_codeword waits in idle until its last byte ends the last block of a codeword. The BFM
predicts the start beat of a frame for the 64B/66B path, and the specification bounds the RS-FEC
path only by 2 cycles above it, so the RX stamp of a slow-path or log record of a port that has
run with FEC may be up to 2 cycles later than predicted. CORRECTED, CORRECTED_SYMBOLS and
UNCORRECTABLE of a port must equal the counts of its BFM's model decoder. CODEWORDS,
FEC_CODEWORDS and FEC_MARKERS are compared as steps over an interval, within one codeword,
against the codewords the BFM sent and the monitor took, because the line never stops.
ALIGN_LOSSES and MARKER_ERRORS must stay zero on every clean FEC port.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - What it checks
   * - ``fec_latency_feed``
     - large
     - Triggers on feed port 0 at 25G with a 25G and a 10G order port, 100 per pairing without
       FEC and then 100 with FEC on the feed port (SPACING 64). With FEC the maximum must be at
       most 26 cycles with a 25G order port and 30 with a 10G one, at most 2 above the maximum
       measured without FEC, and the spread at most 3. The test prints both ranges.
   * - ``fec_latency_order``
     - large
     - The same with FEC on both order ports instead, with the feed port at 25G and at 10G,
       against at most 30 cycles and a spread of 7.
   * - ``fec_order_traffic``
     - large
     - FEC on both order ports (SPACING 16) with the feed port at 25G and at 10G. 60 triggers on
       the idle port against 30 cycles and a spread of 7, then session host frames of another
       session back to back while triggers arrive. The exchange's ACKs come back through the
       FEC RX of the port, and SND_UNA of both sessions must equal the model's next sequence
       number at the end. Frames are checked on the wire, in the pcaps and by tshark, with IPv4
       IDs.
   * - ``fec_abort_group``
     - large
     - The cases of ``abort_gearbox`` on FEC order ports (SPACING 16) at 25G: a bad FCS that
       arrives while the abortable order's last FCS block waits for the rest of its transcoded
       group, for frames ending in T0 to T7, with an order of the same session queued behind.
       The error block must replace the last FCS block, a T0 block must follow a data block,
       an idle block must precede the next start, the order behind must take the aborted
       frame's sequence number, and PENDING_ABORTS must read zero.
   * - ``fec_host_marker``
     - large
     - Raw host frames as in ``host_frames_all_ports_25g``, 200 per port, with every port at
       25G with FEC and SPACING 4, so that back-to-back frames run across the marker and the
       parity. Every frame must leave whole and in order, every port must have had both buffers
       full, and FEC_CODEWORDS and FEC_MARKERS must step with the monitor's counts.
   * - ``fec_symbol_errors``
     - large
     - 24 trigger frames of 1,500 bytes on FEC feed port 0 (SPACING 16) for an immediate and an
       abortable session. Three in four get 1 to 16 symbol errors in the payload of the third
       transcoded block of the next codeword, which leaves the FCS bad, and the orders, log
       records and rejects must be those of a bad FCS without FEC. The others get 1 to 6
       errors in the parity alone, which cancel the frame. The decoder counters must
       equal the BFM's, with one decoded codeword per frame.
   * - ``fec_mode_change``
     - large
     - CTRL.FEC of feed port 2 set and later cleared in the middle of a long frame while both
       venues trade (SPACING 16). The frame is cut, the port regains lock in the new mode, and
       orders and rejects go on as the model predicts, with MAC_RX CUT at 2 and no alignment
       loss counted.
   * - ``fec_rx_reset``
     - large
     - rx_rst of FEC feed port 2 in a long frame and of FEC order port 0 while both venues
       trade (SPACING 16), with an AXI4-Lite write, a read of the port's status, a session host
       frame and a frame on every port offered in the first cycle after each reset. Link
       rejects while order port 0 is down, and the decoder counters and ALIGN_LOSSES checked
       after relock.
   * - ``fec_core_reset``
     - large
     - core_rst while four FEC ports trade. A write and a read of SPACING offered in the cycle
       before release must be taken in the first cycle after it, SPACING must read its reset
       value, CTRL, the TX mode, STATUS and every FEC counter of the four ports must read zero,
       and the block must trade again once FEC is set anew.

   * - ``fec_cancel_single``
     - large
     - Nine packets of 1,500 bytes with three trades each for an immediate and an abortable
       session on FEC line A of venue 0, each copied on FEC line B after A has ended. One in three
       gets one symbol error in a data symbol of a codeword inside the packet (a bad FCS), one in
       three one in a parity symbol (cancelled), and the rest none. The tainted ranges, the copies
       dropped as duplicates, the orders on the wire and in the log, and the book's last trades
       must be as the model predicts, with the book writes of tainted packets kept.
   * - ``fec_settle_burst``
     - large
     - 400 trade frames of 74 bytes, the shortest that carries a trade, back to back at the
       minimum gap on FEC feed port 0, so that up to 7 or 8 end in one codeword, each firing an
       abortable order on one of eight sessions. Every sixteenth frame is 80 bytes long and ends
       its FCS in the last block of a codeword. Every order must leave whole and PENDING_ABORTS
       must read zero on both order ports.
   * - ``fec_start_errors``
     - large
     - On FEC feed port 0, a trade whose start block is destroyed (lost, its copy on line B
       trades), a destroyed slow-path frame, and frames made out of idle: a trade (cancelled, its
       range tainted, the copy on line B a duplicate), a slow-path frame (reason 7) and one with a
       bad FCS (reason FCS). On FEC order port 0, ACKs of the session's orders made out of idle,
       with a destroyed start and in codewords with a parity error must leave SND_UNA alone, and
       a clean ACK must set it. Each frame is at least three codewords from the next.
   * - ``fec_cancel_counters``
     - large
     - 24 trade frames of 1,500 bytes on FEC feed port 0, each followed at the minimum gap by a
       slow-path frame, with random errors: 1 to 7 and 8 to 16 data symbols, 1 to 7 and 8 to 14
       parity symbols, parity errors in two consecutive codewords, up to 8 bit errors in the next
       marker, or none. CORRECTED, CORRECTED_SYMBOLS and UNCORRECTABLE must equal the BFM
       decoder's counts, CODEWORDS must step with the BFM, and every frame must get the verdict
       the model gives.
   * - ``fec_cancel_reset``
     - large
     - Three frames whose verdicts wait for the codeword open on FEC feed port 0 when rx_rst
       comes, which must all be cancelled, with an AXI4-Lite write and read, a host frame and a
       frame on every port offered in the first cycle after the reset. Then four markers with more
       than 8 bit errors lose alignment while slow-path frames arrive, with ALIGN_LOSSES at 1,
       MARKER_ERRORS at 4 and the decoder counts without the codeword whose marker lost lock.
       Last, core_rst while three verdicts wait, with a write and a read taken in the first
       cycle after it, and nothing of the traffic before the reset seen after it.

``make test-long`` runs ``fec_latency`` with 10,000 triggers at each of the four pairings and
``fec_order_traffic`` with 10,000 triggers, all at SPACING 1024 (``dv/lists/long/top_fec_long.tests``).

The nine tests were run on the RS-FEC RTL of the receive path, the decoder and the transmit
encoder, with the RS-FEC BFM and monitor, the three tests with triggers at the counts of their list
lines. Five pass. ``fec_order_traffic``, ``fec_rx_reset`` and ``fec_core_reset`` fail only on
slow-path RX stamps of frames on FEC order ports that come 1 cycle before the BFM's prediction for
the 64B/66B path, and ``fec_mode_change`` fails on an abortable order that does not leave after
CTRL.FEC is set. The four are listed in ``dv/lists/top_fec.known``. An earlier run of
``fec_latency_feed`` with 200 triggers per pairing and phase failed only on one errored block
counted on port 0 when CTRL.FEC was cleared between the pairings, the fault that
``pcs_rx_fec_mode`` shows. ``make test-long`` was not run on the RS-FEC tests.

The five cancel tests and ``fec_symbol_errors`` were run on the RTL of this release, whose receive
path has no cancel, with the model that cancels. Each fails on the frames that the model cancels
and the RTL trades as good (their orders leave whole, no tainted range, slow-path reason 0,
SND_UNA moved by an ACK made out of idle), and on nothing else that the runs showed, so the six
are listed in ``dv/lists/top_fec.known`` until the cancel is built. In the same runs the decoder
counters matched the BFM, PENDING_ABORTS read zero, the alignment loss of ``fec_cancel_reset``
gave ALIGN_LOSSES 1 and MARKER_ERRORS 4, and the reads in the first cycle after rx_rst and
core_rst were taken. ``fec_settle_burst`` sent all 400 orders whole, with up to 7 terminates in
one codeword and 25 frames whose FCS ended a codeword, and failed only on slow-path frames dropped
under an ACK for every order, which the test now stops. Those runs also showed an aborted order
scored before the model had taken its held trigger, which the scoreboard now waits for. Neither
change has been run yet. ``fec_cancel_single`` ran past the runner's 900 s timeout in that run,
because after that early score every case waited out the 100,000-cycle guard of its settling
wait. The other RS-FEC tests and ``top_main_path`` were not run on this testbench.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Figures
   * - ``fec_latency_feed``
     - 25G order port: 22 cycles with FEC, 21 without, spread 0. 10G order port: 22 to 24 with
       FEC, 21 to 23 without (22 to 25 in the run with 200 triggers).
   * - ``fec_latency_order``
     - 23 to 26 cycles with FEC with the feed port at 25G and at 10G, 21 without.
   * - ``fec_order_traffic``
     - 23 to 26 cycles at 25G and 23 to 25 at 10G on the idle FEC order port.
   * - ``fec_abort_group``
     - Every case aborted at block n (11 or 12), 19 to 23 cycles after the trigger's last byte,
       with 4 to 8 idle blocks before the next start.
   * - ``fec_host_marker``
     - 248 frames per port, both buffers full for 9 to 23 stall cycles on each port.
   * - ``fec_symbol_errors``
     - 24 frames, 18 with errors in their data symbols.

Corrected replay
~~~~~~~~~~~~~~~~

A port in FEC mode reads its stream from the codeword buffer, and after a codeword with a nonzero
syndrome the reader rewinds and reads the cancelled frames again with the corrections applied.
The cancel tests above set CORRECT.BYPASS, so that they keep checking the cancel without replay.
The replay tests leave it clear.

The RX BFM keeps every frame of an FEC port in wire order, including frames whose start an error
destroyed and frames that errors made out of idle. It records for each frame the RX word of its
start block within its codeword and the number of frame bytes placed before each later codeword,
and for each codeword whether its model decoder could correct it. It can place symbol errors in
the codeword that will carry a given character, so a test can hit the codeword of a frame's
terminate, and it can put 1 to 7 random parity symbol errors into one codeword in a given number,
at least a given number of codewords apart.

With correction on, the reference model takes the frames of a port from that list, each once its
last codeword has been checked. A nonzero syndrome rewinds the reader unless it comes within two
codewords of the last one, in which case the reader is still waiting behind it and reads the
codeword decoded. At a rewind the model settles the frames that the fast path had seen:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Frame at the rewind of codeword c
     - Model
   * - Terminate in c or earlier, or in RX word 0 or 1 of c + 1
     - Cancelled (a waiting verdict settled with cancel, or its own bad reason)
   * - Terminate in RX word 2 to 4 of c + 1
     - Cancelled or cut, so MAC_RX GOOD is checked within a range
   * - Started in c or earlier, or in RX word 0 or 1 of c + 1, and not ended
     - Cut, with the bytes before c + 1 and 24 more shown to the feed
   * - Started in RX word 2 to 4 of c + 1
     - Cut or not seen, so the number of frames is checked within a range
   * - Start destroyed by an error
     - Not seen

Every frame from the earliest one that the rewind touched is then read again as a new frame with
a new frame id and the RX stamp of its first arrival. A frame made out of idle is not read again.
A frame that starts in an uncorrectable codeword is lost, and one that runs into such a codeword
ends there with VERDICT_ERROR and the bytes placed before it. The copies then pass through the
feed, dzh_ord and the slow path like any other frame, so a packet already taken from the
cancelled copy is dropped as a duplicate and its range stays tainted. REWINDS must equal the
model's rewinds and OVERRUNS must read zero. BEHIND must be nonzero after a rewind and at most
2,000 cycles for each rewind (the return target). The tests keep message edges of feed packets
away from the point where the fast path is cut, keep errors either in consecutive codewords or at
least 40 codewords apart, and use random errors in parity symbols only, so that the bytes that
the fast path forwards before the check are those of the frame.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - What it checks
   * - ``fec_replay_leading``
     - large
     - Six trade packets of 1,500 bytes on FEC line A of venue 0 for an immediate and an
       abortable session, each with 1 to 3 parity symbol errors in the codeword of its
       terminate, and a copy on line B once A has settled. Every packet must be cancelled,
       tainted and read again, the replay and the copy must be dropped as duplicates, the
       abortable orders aborted, the immediate orders logged unconfirmed, and the book must hold
       what the cancelled packets wrote.
   * - ``fec_replay_start``
     - large
     - On FEC feed port 0 a trade and a slow-path frame whose start blocks are destroyed, which
       must arrive once from the replay with their orders sent, and slow-path frames made out of
       idle, which must be cancelled and not read again. On FEC order port 0 an ACK made out of
       idle must leave SND_UNA alone and an ACK whose start is destroyed must move it.
   * - ``fec_replay_return_64``, ``fec_replay_return_1500``
     - large
     - Packets of 64 and of 1,500 bytes at line rate on both FEC lines of venue 0, with one
       parity error on line A once the stream runs. BEHIND, the cycles from the rewind to the
       return to the bypass, must be at most 2,000. The feed must report no gap and no
       malformed packet and count every message once, and line B must not rewind.
   * - ``fec_replay_uncorrectable``
     - large
     - Four runs of slow-path frames on FEC feed port 0, about three to a codeword because the
       slow path holds four waiting frames of a port, each run with 8 to 14 parity symbols in
       error in one codeword. The frames of that codeword must be lost or end with
       VERDICT_ERROR as the model gives, and the decoder counters must match the BFM.
   * - ``fec_replay_consecutive``
     - large
     - Six trade packets of 1,500 bytes with parity errors in the codeword of the terminate and
       the one before it, and in every second case in the one after it too. Each run must give
       one rewind, the cut copy's trades in its first 420 bytes must fire orders from a bad
       frame, and the book must match the model.
   * - ``fec_replay_marker_parity``
     - large
     - Slow-path frames on FEC feed port 0 (SPACING 16), about two to a codeword, with 1 to 7
       parity symbols in error or 1 to 8 bit errors in a marker, alternately. Each must rewind,
       alignment must hold, and MARKER_ERRORS must stay zero, because a marker within 8 bits is
       valid.
   * - ``fec_replay_bypass``
     - large
     - The case of ``fec_replay_leading`` with CORRECT.BYPASS set for two packets, which must be
       lost with no rewind and traded from line B, and clear for two more, which must be read
       again. REWINDS must read 2.
   * - ``fec_replay_line_rate_64``, ``fec_replay_line_rate_1500``
     - large
     - 1,500 packets of 64 bytes and 120 of 1,500 bytes at line rate on both FEC lines of venue 0
       with random correctable parity errors, each codeword in error at least 40 codewords after
       the last. The feed must count every message once with no gap, MAC_RX GOOD must be at
       least the number of frames sent, and every rewind must return within 2,000 cycles.
       ``make test-long`` runs both with 20,000 frames per port
       (``dv/lists/long/top_fec_long.tests``).
   * - ``fec_replay_resets``
     - large
     - A replay on FEC feed port 0, started by a parity error among 1,500-byte packets, ended in
       turn by rx_rst, by loss of alignment (four markers with more than 8 bits in error and a
       parity error in the codeword before the fourth), by clearing CTRL.FEC and by core_rst.
       After rx_rst and core_rst an AXI4-Lite write and read must be taken in the first cycle,
       and after core_rst CORRECT, REWINDS and BEHIND must read zero. After each event six new
       frames must be counted good, BEHIND must stay still and OVERRUNS must read zero. The
       frames of the abandoned replay are not predicted, so the feed and MAC counters are not
       compared at the end.

The replay tests were run on the RTL without the codeword buffer, where CORRECT, REWINDS and
BEHIND read zero. Every replay test but ``fec_replay_resets`` failed there on the frames that the
model reads again and on REWINDS, and nothing else showed, so they are listed in
``dv/lists/top_fec.known`` until the replay is built. ``fec_replay_resets`` passed there, because
without a replay its checks hold trivially. The cancel tests with CORRECT.BYPASS set,
``fec_settle_burst``, ``fec_latency_feed`` and ``top_main_path`` passed with the new model on
that RTL. The 20,000-frame runs of ``make test-long`` were not run.

The same tests were then run on a work-in-progress RTL of the reader and its replay. REWINDS
matched the model in every test but ``fec_replay_start`` (3 against 4), and
``fec_replay_resets``, ``fec_cancel_single``, ``fec_start_errors``, ``fec_cancel_counters``,
``fec_symbol_errors``, ``fec_settle_burst``, ``fec_latency_feed`` and ``top_main_path`` passed. The other replay tests failed on replayed frames with broken bytes (FCS, preamble and
runt verdicts and extra slow-path frames), on RX stamps of replayed frames 21 to 22 units later
than the bypass stamp, and on the return to the bypass, so they stay in
``dv/lists/top_fec.known``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Figures on the work-in-progress replay RTL
   * - ``fec_replay_return_64``
     - BEHIND 7,713 cycles after one rewind (target 2,000), MAC_RX GOOD 676 of 808.
   * - ``fec_replay_return_1500``
     - BEHIND 9,688 cycles after one rewind (target 2,000), MAC_RX GOOD 11 of 60.
   * - ``fec_replay_line_rate_64``
     - 5 rewinds on line A, BEHIND 15,057 cycles, MAC_RX GOOD 1,192 of 1,500.
   * - ``fec_replay_line_rate_1500``
     - 7 rewinds on line A, BEHIND 20,614 cycles, MAC_RX GOOD 2 of 120.

The review rows of the RS-FEC links are covered by these tests:

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Finding
     - Tests
   * - F1
     - 7 or 8 verdicts waiting on one codeword, and a terminate in the next codeword
     - ``fec_settle_burst``
   * - F2
     - A symbol error inside an accepted packet on the leading line
     - ``fec_replay_leading``, ``fec_cancel_single``, ``fec_replay_bypass``. The errors lie in
       parity symbols or in data symbols away from the trades, so no test changes a price. The
       BFM does not work out the bytes that a data symbol error gives after descrambling, so
       the model could not predict a wrong price in the book.
   * - F3
     - The return to the fast path after one cancel at line rate
     - ``fec_replay_return_64``, ``fec_replay_return_1500``, ``fec_replay_line_rate_64``,
       ``fec_replay_line_rate_1500``
   * - F4
     - Errors that destroy a start block and that create one
     - ``fec_replay_start``, ``fec_start_errors``
   * - F5
     - Latency with an FEC feed port and with an FEC order port
     - ``fec_latency_feed``, ``fec_latency_order`` and the 10,000-trigger runs of
       ``dv/lists/long/top_fec_long.tests``

Not yet checked
~~~~~~~~~~~~~~~

* The abortable release is checked within the allowances of ``abort_release``, not to the
  cycle, because the arrival cycle and rx_bytes are not visible at the ports.
* Token refills are predicted only where no decision, table access or token read comes within
  a margin of a refill, because the testbench knows the result cycle of a session table write
  only to within a few cycles. Window rejects are predicted only while the peer does not
  acknowledge, or where the test sends each acknowledgement itself and the window is either too
  wide for an acknowledgement to change an outcome or left alone while decisions are made. Queue
  and log room are predicted in ``large_random`` only, where each frame comes after every order
  that can leave has left.
* Event merging under a stalled host stream. The sinks keep the event and slow-path queues from
  filling, so the counters of merged and lost events are only checked at zero. Lost reject
  records are checked in ``large_reject_flood``.
* Bit errors in frame headers and in the sync headers of data blocks, whose effect on the frame
  the model cannot follow. The impairment tests place their flips where the outcome is defined.
* Symbol errors in a transcoded header other than the flag of a start block's group, and HI_SER
  at the top level. The pcs_rx tests cover them.
* The counter MAC_RX CANCELLED, which has no register yet, and the cancel of verdicts that wait
  when a mode change or a FIFO overflow cuts an FEC port.
* The frames of a replay that rx_rst, loss of alignment, a change of CTRL.FEC or core_rst ends,
  and an overrun of the codeword buffer, which no test drives.
* A rewind while the reader is between 3 and 40 codewords behind an earlier one, where the model
  cannot tell whether the reader has reached the codeword.
* The loss of alignment with a verdict waiting. Lock falls a few words into the codeword of the
  fourth bad marker, after the check of the codeword before it, so no frame can then be waiting,
  and ``fec_cancel_reset`` keeps the line idle there.
* ppm offsets on the order ports, other than the tests that set every RX clock at +-100 ppm (the
  abortable-mode, 25G latency and restart tests, and the host frame variants of
  ``make test-long``).
