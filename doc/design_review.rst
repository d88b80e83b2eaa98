Dezhou-T2T design review
========================

The plan was reviewed before any design work by reviewers who had no part in it, working concrete
cases through it. A second review of the plan followed, and the Murphi models and the unit work
found further cases. Each row gives the failing case, its severity, the fix now in the design, and
the test or run that covers it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 25G an abortable order's last block is still in the TX pipeline when the next frame of
       the same session takes the following sequence number. A bad verdict then aborts the first
       frame, and its returned range leaves a hole or an overlap in the TCP stream.
     - critical
     - Sequence number and IPv4 ID are allocated only after the previous frame on the port has
       committed its last block. A back-to-back start is held a cycle or two.
     - ``ord_commit``, ``ord_abort``, ``ord_release_abort``, ``model/order_port.m``, and at the
       top level ``abort_gearbox``: a bad FCS arrives while the last block waits in the gearbox,
       at 10G and 25G, for T0 to T7, and an order of the same session queued behind leaves whole
       with the aborted frame's sequence number. The proofs ``ord_seq_small`` and
       ``ord_seq_large`` of make formal show that each session's committed frames follow on
       without hole or overlap across orders, host frames and aborts.
   * - 2
     - Sessions in both modes share an order port. An abortable order waits for its verdict at
       the head of a single port queue, and an immediate order behind it misses its latency.
     - major
     - A four-entry queue per session. The scheduler starts the oldest released head, and order
       is kept per session only.
     - ``ord_mixed``, ``ord_small_mixed``, and at the top level ``abort_mixed`` (immediate
       orders beside a waiting abortable order on one port, 21 to 22 cycles at 10G and 21 at 25G)
   * - 3
     - At 25G with a fast rx_clk, the FIFO reader merges an entry holding the last FCS byte with
       one holding the next frame's preamble, so one beat carries two frames and a frame is lost.
     - major
     - Two entries are merged only when they do not hold bytes of two frames, preamble counting
       with its own frame. The bound checker asserts that a beat never carries two frames.
     - ``pcs_rx_25g_ppm_p200_tight``, ``pcs_rx_ppm_p200_tight`` with the checker bound
   * - 4
     - The decision fires at the later of key + 6 and last field + 2, so latency varies by up to 4
       cycles with the distance between the key and the last field.
     - critical
     - The decision fires a fixed delay after the last field the rule reads, equal to the path in
       which the key is that field.
     - ``trig_fixed_delay_25g``, ``trig_fixed_delay_10g``, ``top_latency_10g``
   * - 5
     - A session host frame starts in the two cycles in which risk accepts an order whose window
       check did not count it, and the peer's window is exceeded.
     - minor
     - A session host frame passes the risk session stage as a slot when it is complete, and its
       bytes are reserved before it may start.
     - ``risk_tokens_window``, ``top_host_race_window``
   * - 6
     - The accepted line loses lock in mid-packet, or the leading line drops one packet that the
       lagging line carries. Because the expected number advanced at acceptance and gaps were
       declared at once, data that the other line delivered is lost.
     - critical
     - The expected number advances per delivered message. A gap is declared only when the other
       line's head has passed, that line is down, the hold expires or the waiting buffer is full.
     - ``model/ab_arbitration.m``, ``feed_ab_any``, ``feed_ab_hold``, ``feed_ab_full``,
       ``feed_ab_b_down``, and the proofs ``feed_arb_model_prove`` (unbounded) and
       ``feed_arb_bmc`` (10 cycles) of make formal
   * - 7
     - Room in the shared port queue and order log was outside the same-cycle hazard rule, so two
       orders from different sessions or venues both take the last place.
     - major
     - Queue room per session and log room are session-stage state, chained in trigger order within
       a cycle and forwarded to the next.
     - ``risk_queue_log``, ``risk_small_queue_log``
   * - 8
     - The host switches a session from abortable to immediate while an order waits for a bad
       verdict. The order starts at once and leaves with a valid FCS.
     - major
     - The mode is latched into each order at acceptance, and release and abort use only that.
     - ``ord_abortable`` checks that the latched mode is used. ``abort_mode_switch`` switches a
       session both ways between two triggers of one failed frame at 10G and 25G at the top
       level.
   * - 9
     - A 2 KiB single-port line buffer needs about 1.16 accesses per cycle at 25G when a packet
       waits, so the backlog grows until frames are lost.
     - critical
     - 8 KiB per line in one 256 x 256 macro with 32-byte gathered writes and a read register,
       using under a third of the cycles for writes.
     - ``feed_rate_25g_big`` and ``feed_rate_25g_64b`` run line rate without loss.
       ``feed_lag_drain_25g`` runs 2,000 packets of 91 messages at 25G with line B eight packet
       slots behind line A. Every 64 packets A loses one packet that B carries and one that
       neither line carries, so A's packets wait behind the missing number, up to 10 at a time,
       and drain while A keeps arriving. Every wait is seen in FEED_STATUS, every gap is
       reported, and every message is shown once and in order with none dropped.
       ``feed_lag_drain_25g_20k`` of ``make test-long`` does the same over 20,000 packets.
   * - 10
     - With a session's token bucket empty, rejects come at about 1.15 per cycle across both
       venues, overflowing a single event queue, so gap reports are lost or decisions stall.
     - major
     - Separate queues for feed events and reject records. Reject records are written only while
       there is room, with exact per-session and per-reason counters and a lost-record counter.
       No host queue back-pressures the decision path.
     - ``host_reject``, ``host_event``, ``risk_tokens_window``, and the proofs ``recq_rej``,
       ``recq_evt``, ``host_writers_small`` and ``host_writers_large`` of make formal (no record
       of the reject and event queues is lost or duplicated). At the top level
       ``large_reject_flood`` runs all four feed ports at 25G with every message deciding on a
       session with an empty bucket and no refill or on a killed session, about one reject per
       cycle across both venues, while gaps occur. The reject counters equal the model, the
       records read are the model's rejects in order, REJ_RECORDS + REJ_LOST equals the rejects,
       every gap report arrives, no packet is dropped, and probe orders on two other sessions
       leave at 21 cycles.
   * - 11
     - The 32 x 8 decoder descriptors exceed 4,096 bits, so the wrapper rule forces them into a
       macro read a cycle after the type byte.
     - minor
     - Descriptors are held in flops, one array per descriptor index.
     - ``feed_latency_any`` (key in the type byte's beat). The descriptor arrays are flop
       arrays in the RTL. The synthesis report of dzh_feed has not been checked for this.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A bit error in the sequence number of a packet on the only live line makes it look far
       ahead. It is accepted at once with a gap, and although its FCS then fails, the expected
       number stays near 2^40 and every later packet is dropped as a duplicate.
     - critical
     - A packet above the expected number is accepted only after its own FCS verdict is good.
       Such packets already wait whole in the line buffer.
     - ``model/ab_arbitration.m`` (the corrupted-header case), ``feed_corrupt_seq``
   * - 13
     - At 25G one beat ends the last field of message N and carries the key of message N+1, whose
       rule reads only book values. Both decisions fall due in one cycle, and a pipeline taking one
       per cycle per venue loses or delays one.
     - major
     - Each venue has two decision lanes through dzh_trig and dzh_risk. The older message is
       applied first and its effect is forwarded to the younger.
     - ``trig_two_decisions``, ``risk_random``, ``risk_same_instr``
   * - 14
     - Messages that all update different instruments of one book state bank need a read and a
       write per message in one single-port bank, 1.15 accesses per cycle at 25G, so the write
       buffer and then the line buffer overflow.
     - major
     - Each bank is two single-port copies. A read goes to the copy with fewer writes waiting and
       every write goes to both.
     - ``book_same_bank``. The proofs ``copy_pair_prove`` (the write buffer of a copy pair never
       overflows under its load contract), ``risk_wb_small``, ``risk_wb_prove`` (the risk bank at its
       full depth of 8 entries) and ``book_wb_prove`` (every book bank, after the fix of row 33)
       pass.
   * - 15
     - A lost order segment keeps the peer window closed. Two session host frames fill the port's
       host buffers while waiting for window space, so the raw retransmission that would open the
       window cannot be injected and the session hangs.
     - major
     - A session host frame that does not fit the window is refused, its buffer is freed and the
       refusal is reported to the host.
     - ``ord_refuse``, ``risk_tokens_window``, ``model/order_port.m``

Found in the design work
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - One 25G RX word can hold the last byte of a frame (a terminate block with seven data bytes)
       and the preamble of the next (a start in lane 4). Read as one beat, it carries two frames.
     - major
     - The FIFO reader emits such an entry over two cycles.
     - ``pcs_rx_25g_frames``, ``pcs_rx_25g_ppm_p200_tight``
   * - 17
     - A waiting packet is accepted with a gap because the other line's head looks ahead of it,
       but that head's sequence number is corrupted and the other line still holds the missing
       range behind it.
     - major
     - The other line's head counts as having passed only once its own FCS verdict is good.
     - ``model/ab_arbitration.m``
   * - 18
     - Both lines wait above the expected number and the one with the higher first number is
       accepted, so the range the other line holds is declared a gap.
     - major
     - The packet with the lower first number is accepted and the gap runs only up to it.
     - ``model/ab_arbitration.m``
   * - 19
     - A packet cut by a lock loss before its header landed can never be judged and blocks its
       line.
     - major
     - Such a packet is dropped.
     - ``model/ab_arbitration.m``
   * - 20
     - RAM contents are unknown after power-up, so a stale hash slot or rule could match or fire
       before the host has written the table.
     - major
     - Every RAM table with valid or enable bits is cleared by a hardware sweep after core_rst,
       and table requests are served after it.
     - ``book_reset_mid``, ``risk_reset``
   * - 21
     - A packet waits above the expected number on line A while line B lags. Line A counted as
       full at 31 packets or fewer than 98 free rows, so it declared a gap after about 5 KiB of
       its 8 KiB buffer, and a range that line B still delivered was lost. Even 8 KiB holds under
       six 1,500-byte packets, about 2.7 us at 25G.
     - major
     - Each line has 32 KiB in four 256 x 256 macros, written through a write register and read
       through a read register, with its packet records in a RAM. A waiting packet is released
       for a full line once the ended packets on its line take 926 rows, a lead bound of 29,632
       bytes.
     - ``feed_full_big_at``, ``feed_full_big_over``, ``feed_full_small_at``,
       ``feed_full_small_over``, ``feed_lag_25g``, ``model/ab_arbitration.m``
   * - 22
     - At 10G a frame whose last FCS block is a terminate block with one to three data bytes is
       aborted while the next frame waits, and the next start block follows the error block
       directly. The Clause 49 transmit and receive state machines turn a start block after an
       error block into an error, so the next frame is lost as well.
     - major
     - The abort replaces only the last FCS block with an error block, and the gap is counted as
       if the frame had not been aborted, so at least one idle or remote fault block follows the
       last block of every frame at both rates, also when the error block and the next block
       share a 25G word. The gearbox checker asserts that a start block is never loaded right
       after an error block.
     - ``pcs_tx_unit``, ``pcs_tx_unit_small`` (aborts at every terminate position with a second
       frame queued behind, decoded by the testbench's own Clause 49 receive state machine), and
       ``abort_gearbox`` at the top level (T0 to T7 at 10G and 25G with an order of the same
       session queued behind, decoded by the TX monitor's Clause 49 receive process). Every
       top-level test fails on a frame with a valid FCS lost behind an error block, and
       ``abort_monitor`` shows that the monitor loses such a frame.
   * - 23
     - The abortable release aims at the last block of the order frame. When the last FCS byte
       ends a data block (an 84-byte frame, for example), an empty terminate block follows, so
       the block that carries the last FCS byte commits one block earlier than assumed, up to
       3 cycles at 10G. A bad trigger verdict then comes after that block has committed, and the
       order leaves with a valid FCS.
     - critical
     - The release and the pending-verdict abort count to block floor((max(L, 60) + 11) / 8), the
       block that carries the last FCS byte, as in the TX commit point.
     - ``ord_release``, ``ord_release_abort``, ``ord_small_release``,
       ``ord_small_release_abort`` (84-byte template at every rate pairing, exact start cycle), and
       ``abort_release`` at the top level (84-byte template at every rate pairing, start within
       the TX gearbox wait and clock crossing allowance of the formula). PENDING_ABORTS reads
       zero at the end of every top-level test.
   * - 24
     - A session host frame of 200 bytes is refused for want of window, and a 100-byte frame of
       the same session, which fits, is granted. The host sends the first frame again after it,
       so the exchange sees the session's host frames out of order.
     - major
     - A refusal holds the session. Every later reservation of the session is refused with the
       same reason until the host writes its bit of ``RISK_HOST_RELEASE``.
     - ``risk_host_hold``, ``risk_small_host_hold``, ``risk_random``, ``large_host_refusal``
   * - 25
     - A 25G feed port with a 10G order port has three sources of spread: the clock crossing
       (0 to 1 cycle), a 25G FIFO entry that waits behind one it cannot be merged with (0 to 1)
       and the 10G TX block boundary (0 to 2). When the first two add, the spread can reach 4
       cycles against the limit of 3. The wait arises when one RX word holds the end of a frame
       and the start of the next, which the reader splits, or when two words become visible in
       one cycle at +100 ppm.
     - major
     - The fix would remove the backlog term in dzh_pcs_rx. Measured first, with frames five
       characters apart the spread reaches exactly 3 cycles (21 to 24) over 1,000 pairs, so the
       case is at the limit without exceeding it, and no change was made.
     - ``large25_backlog``, ``large25_backlog_f25o10_1000``, ``large25_latency_f25o10``,
       ``large25_latency_f25o10_slow``, ``large25_latency_pairs_100``

Review of the closure revision
------------------------------

The plan was revised so that a frame may allocate behind a frame that can no longer be aborted,
each order carries its trigger frame's verdict state, and dzh_trig forms the product of price and
quantity. One reviewer worked cases through the revision.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - Line B's copy of a packet waits for the decoder while A's copy decodes. A loses lock
       mid-packet and B's copy is accepted cut-through. Marked good because it waited, its order
       starts and the next frame allocates behind it. B's copy then fails FCS, so the order
       leaves with a valid FCS or aborts after its range was taken.
     - critical
     - The packet record holds its frame's verdict state, and each message is stamped with it at
       acceptance. Only a packet accepted after its own good verdict is good from the start. One
       accepted cut-through is pending.
     - ``feed_stamp_good``, ``feed_stamp_cut_good`` and ``feed_stamp_cut_bad`` (unit), and at the top level ``verdict_lock_cut`` (B's copy bad, then
       good), with the wire sequence check and tshark.
   * - 27
     - A trigger in the last 70 bytes of a 25G frame (25 at 10G) has its verdict broadcast before
       the order's queue entry is written, so the verdict is recorded nowhere. A good abortable
       order is aborted on a pending verdict, and an immediate order misses its unconfirmed report.
     - critical
     - The order port keeps each feed port's recent verdicts by frame id, stamps a pending order
       from them when its queue entry is written, and updates pending entries on later
       broadcasts.
     - ``ord_verdicts``, ``ord_verdicts_25g``, ``ord_small_verdicts``, and at the top level
       ``verdict_short_frames`` (74, 90 and 124-byte frames at 10G and 25G, good and bad FCS,
       both modes, PENDING_ABORTS zero). ``verdict_queue_old`` and ``verdict_queue_bad`` cover an
       order that waits while more than 64 frames of its trigger port end.
   * - 28
     - A session host frame whose descriptor names the other order port allocates the session's
       next sequence number there while an order of the session with an open verdict is on its
       own port. That order aborts and its range is lost.
     - minor
     - A session host frame leaves on its session's own order port. A descriptor naming another
       port is refused with ``REJ_WRONG_PORT``, holds its session (row 31) and is counted in
       ``ORD_PORT_REFUSED``.
     - ``ord_host_port``, ``ord_host_port_25g``, and ``order_host_port`` at the top level

Release review
--------------

A reading of the RTL, the tests, the known lists and a CI run before the release found the cases
below. Rows 29 and 33 were found by the proofs that the reading asked for.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - ``rx_rst`` clears the write side's copy of the read pointer at once, while the reader still
       takes entries for up to three core cycles. With a full FIFO the free-slot load overwrites
       the head entry that the reader is about to take, so bytes that were never received can
       reach the line beat before the cut.
     - critical
     - The free-slot load also needs ``write_open``, which falls with ``rx_rst`` and with the
       reader's reset. No cycle is added to the RX path.
     - ``rx_fifo_prove`` (a tracked entry is read unchanged through a restart of either side, and
       by core rise 2a + 4 after its write) and ``rx_fifo_bmc`` (40 global clock steps),
       ``a_entry_unchanged`` and ``a_entry_in_time`` in ``dzh_pcs_rx_chk``, the unit tests
       ``pcs_rx_restart_p100``, ``pcs_rx_restart_m100``, ``pcs_rx_25g_restart_p100`` and
       ``pcs_rx_25g_restart_m100``, which do not fill the FIFO, and at the top level
       ``top_restart_cut_p100``, ``top_restart_cut_m100`` and ``large25_restart_cut`` (lock loss
       and ``rx_rst`` in mid-frame at +100 and -100 ppm).
   * - 30
     - Two CSR writes issued from one line of the order unit testbench in consecutive cycles lose
       the second, because Verilator commits the nonblocking assignments of an inlined task in
       source order. The "25G" order unit tests ran their order ports at 10G and passed.
     - major
     - The unit testbenches drive the CSR and table buses through clocking blocks or blocking
       assignments at the falling edge, and a request monitor on each bus fails a test on any
       request lost, doubled, held or issued during reset.
     - ``dzh_req_monitor`` in every unit testbench, and every unit test of ``make test``
   * - 31
     - A session host frame for another order port is refused without holding its session, so
       the host's next frame of the session takes the sequence number first and the session's
       byte stream leaves out of order.
     - major
     - Risk refuses such a frame with ``REJ_WRONG_PORT`` ahead of every other reason, and the
       refusal holds the session like any other until ``RISK_HOST_RELEASE``.
     - ``risk_host_port``, ``risk_small_host_port``, ``ord_host_port``, ``ord_host_port_25g``,
       and at the top level ``order_host_port`` (the reason, the hold of a later frame for the
       right port, the release and contiguous sequence numbers, also behind an aborted order)
   * - 32
     - Whether port traffic can produce ``REJ_NO_STATE`` was not settled, and no test produced it.
     - minor
     - None needed. Under the guarantees that the risk part of the specification lists for the
       units upstream, every decision finds its prefetch entry ready, so the reason is a
       defensive check only.
     - ``risk_prefetch_prove``, and ``a_decision_state`` and ``a_no_state`` in
       ``dzh_risk_chk`` in every risk unit test
   * - 33
     - A book state write is granted on its bank's occupancy alone, so the write buffer can be
       promised more entries than it has: the entries in use, the pushes the stall rule counted
       and the keys the feed may still show exceed its eight entries twelve cycles after reset in
       a bounded run.
     - major
     - A state write is granted only while the bank's stall count, with the write, stays within
       the stall limit.
     - ``book_wb_prove``, ``a_bank_demand`` in ``dzh_book_chk``, and ``book_host_pressure`` and
       ``book_host_pressure_small``, which reach the old state
   * - 34
     - No test reset an order port while exchange segments were arriving on its RX path, so the
       session state after such a cut was not shown.
     - minor
     - None needed. The test found no fault.
     - ``large_order_ack_reset`` (orders in flight leave whole, the cut ACK is not applied and
       the window rejects after relock follow the last ACK taken)
   * - 35
     - Four long runs saw one RX timestamp in thousands one core cycle later than the testbench
       predicted, on ports at +100 ppm. The stamp was that of the start beat, as specified. The
       testbench's formula missed a 10G start entry that becomes visible with the entry before it,
       a 25G FIFO wait that reaches the next start, and a write edge on a core edge to the
       femtosecond, and the RX PCS latency section said such a wait happened only at 25G.
     - minor
     - The latency section states how a wait passes on to later entries at both rates, and the
       SerDes RX BFM predicts the start beat from a model of the FIFO reader.
     - ``large25_latency_f25o10``, ``large25_latency_f10o25``, ``large25_backlog_f25o10_1000``,
       ``large_latency_10g`` (``make test-long``)
   * - 36
     - An exchange ACK in a 64-byte frame at a 25G order port left SND_UNA and the peer window
       unchanged. The session logic held each segment until a later verdict of its frame, but
       when the window is in the frame's last beat the verdict comes with the TCP fields or one
       cycle ahead of them, so it was never seen and the session's window did not reopen.
     - major
     - The segment is also matched to the verdict of its own cycle and of the cycle before, and
       the acknowledgement section of the order port specification states both timings.
     - ``ord_ack`` (verdict from one cycle before to three cycles after the TCP fields, fails on
       the old RTL), ``host_frames_mixed_f25o25``
   * - 37
     - A slow-path frame could leave the host with a wrong last row. The row write queue of each
       port holds two rows and writes one per cycle. With two rows queued, a row pushed in the
       same cycle took the slot of the second row in place of the slot that the head row was
       leaving, so when a frame's last beat queued two rows and a frame of the same port ended
       in the next cycle, the first frame's last row was never written.
     - major
     - A row pushed while two are queued takes the head slot, which is written to the RAM in that
       cycle.
     - ``host_slow`` at seeds 17, 35, 43 and 46 and ``host_slow_small`` at seed 19, and at the
       top level ``host_slow_runt_25g``, with runts of one or two bytes five characters behind
       slow-path frames on a 25G order port (each fails on the old RTL)

One decision was taken without a failing case: a gap declared because the other line was down is
final, so messages of that range that the line carries after it recovers are dropped as
duplicates.

Review of the RS-FEC links
--------------------------

The RS-FEC links were added to the plan as later work and reviewed in the same way before their
design. The receive side is built as its fast path, the syndrome, the decoder and the cancel with
its settle events, with the data passed on uncorrected. The codeword buffer and the replay are not
built, so the fixes of rows 40 and 41 are not yet in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - A busy 25G FEC feed with 64-byte frames ends 7 or 8 frames in one codeword. If their
       verdicts wait for its syndrome and then leave one per cycle, the last comes 7 cycles after
       the release's aim and a good abortable order is aborted. A frame whose last FCS byte ends
       the last block of a codeword has its terminate block in the next codeword, 66 cycles later.
     - major
     - One settle event per codeword settles every waiting frame of the port in one cycle, and the
       release aims at the codeword of the terminate block.
     - ``fec_settle_burst`` (400 frames of 64 bytes in 76 codewords, up to 7 terminates in one
       codeword, 25 frames whose FCS ends a codeword, every order whole and PENDING_ABORTS at 0),
       ``ord_settle_fec_release``, ``mac_rx_fec``
   * - 39
     - Line A leads. One symbol error changes a price inside an accepted 1,500-byte packet. The
       book is written with the wrong price, the range is tainted, and the corrected copies are
       dropped as duplicates.
     - critical as reported, adopted in part
     - A cancelled message's book write is kept and its range reported as tainted, as for a bad
       FCS, because data is used before correction. Every later codeword is to be corrected
       before it is read until the reader is back at the write point.
     - ``fec_cancel_single``: single symbol errors in accepted packets are cancelled, their ranges
       tainted and their orders aborted or reported as the reference model predicts.
       ``fec_symbol_errors`` for errors in data and parity. The correction of later codewords
       before they are read is not built.
   * - 40
     - With 64-byte frames at minimum gap, a replay that reads one word per cycle and drops
       idle-only blocks never shrinks its backlog, so the port stays late for the whole burst.
     - critical
     - The reader is to read up to two words and send up to 16 bytes per cycle and be bypassed
       once it reaches the write point at a frame boundary. Not built.
     - None yet
   * - 41
     - One symbol error turns the start block of a frame into a data block. The fast path drops
       the frame's bytes as outside a frame, no frame touched the codeword, and the frame is never
       replayed.
     - major
     - Every nonzero syndrome is to rewind from the earlier of the codeword's first block and the
       first block of the earliest frame that touched it. Not built: the frame is lost and counted
       only as a corrected or uncorrectable codeword.
     - ``fec_start_errors`` checks that a frame made from idle is cancelled, that an ACK in it
       leaves SND_UNA alone and that a frame whose start was destroyed is lost as the model
       predicts. The rewind is not built.
   * - 42
     - The transmit encoder adds about 6 cycles to a 22-cycle 25G path, and the parity position
       and the marker slot push the spread past 3.
     - major
     - The requirements' targets apply to ports with FEC off. FEC ports have their own targets: 30
       cycles and a spread of 7 with a 25G FEC order port, and 2 cycles above the same pairing
       with a spread of 3 for an FEC feed port.
     - ``fec_latency_order`` and ``fec_latency_feed`` (a few hundred triggers). The 10,000-trigger
       runs of ``make test-long`` have not finished

Faults found after the release
------------------------------

Top-level runs at line rate with trailers and fast receive clocks, a reading of the
constraints and a top-level run with many triggers in one frame found the cases below after the
release.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - Four 25G feed ports at +100 ppm carry 64-byte frames of one 6-byte message at the minimum
       gap. When the FIFO merges entries, the single payload beat of a packet reaches its feed
       line in the cycle of its own frame's verdict, and a header-only payload in a closing beat
       reaches it a cycle after the verdict. The new packet record was loaded without that
       verdict, so a bad packet was shown with no tainted event, and a packet waiting above the
       expected number was never released and the venue stopped decoding.
     - critical
     - The record is loaded with the verdict and settle event of its own cycle and with the
       verdict of the cycle before. The record RAM, record queue, settle slots, walker, host
       slow path and order unit were checked for the same pattern and already kept the verdict.
     - ``feed_first_verdict_bad``, ``feed_first_verdict_hold``, ``feed_first_settle`` and
       ``feed_first_verdict_early`` (each fails on the old line), ``host_slow_same_cycle`` and
       ``host_slow_same_cycle_small``, and at the top level ``admit_tainted`` and
       ``admit_above`` (8,000 frames per port), with 20,000-frame versions in
       ``make test-long``
   * - 44
     - A good trigger frame carries bytes after its IPv4 datagram, as a timestamping switch
       appends them. The abortable release takes the frame end from the IPv4 total length, so
       the verdict comes after the aim and the order is aborted for a pending verdict and never
       sent.
     - major
     - The release rule is kept, because it is exact for frames without a trailer. A frame
       aborted for a pending verdict keeps its sequence range and IPv4 ID and holds its session.
       The order is sent again whole once its trigger is good, with no second start to risk, and
       dropped with its range returned once the trigger is bad.
     - ``ord_resend`` and ``ord_small_resend`` (fail on the old RTL), ``ord_seq_prove``,
       ``model/order_port.m``, and at the top level ``trailer_f10o25``, ``trailer_f10o10``,
       ``trailer_f25o25``, ``trailer_bad_fcs``, ``trailer_bad_fcs_f25o25``,
       ``trailer_host_behind`` and ``trailer_small``
   * - 45
     - The constraints put ``core_clk`` and every ``rx_clk`` in asynchronous clock groups, so the
       read of the FIFO storage on ``core_clk``, which has no synchronizer, and the skew of the
       Gray pointer bits were never timed.
     - major
     - Every path between the domains is held to one core period of data path delay and the
       pointer paths to half a period, and the synthesis and layout reports give the crossing
       slacks and the pointer skew.
     - ``make synth-pcs_rx`` on the large build, and the layout of the small build's dzh_pcs_rx
       (Synthesis and timing, Clock crossings)
   * - 46
     - A 10G feed frame of 1,458 bytes carries ten triggers 35 cycles apart for one immediate
       session on an idle 25G order port. Every started order kept its place in the port's log
       hold of eight until its trigger verdict, so the ninth order started 81 cycles after its
       field, after the frame's FCS. An abortable order waiting to be sent again held the hold in
       the same way for the other sessions of its port.
     - major
     - The log hold of each order port has LOG_ORDERS entries, the log room that risk reserves,
       so a start or queue drop never looks at the hold.
     - ``ord_pending_starts``, ``ord_small_pending_starts``, ``ord_resend_others`` and
       ``ord_small_resend_others``, and at the top level the 25 tests of ``dv/lists/top_start.tests`` (each fails on the old RTL)
