Dezhou-T2T verification plan
============================

The block is tested in simulation by self-checking SystemVerilog testbenches under Verilator,
with assertions on, from random initial state and on fixed seeds. Unit testbenches exercise the units
whose behaviour is hardest to reach from the ports, and the top-level testbench drives the flat
ports of ``dzh_t2t`` through bus-functional models and compares everything the block emits with a
transaction-level reference model written from the interface specification. Two Murphi models
check the A/B arbitration protocol and the sequence allocation of an order port before and beside
the RTL.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - What it runs
   * - ``make test``
     - Every test listed in ``dv/lists/*.tests``. A test passes when its simulation exits
       normally, prints ``TEST PASSED`` and prints no error or failed assertion. A failing test
       that is listed in ``dv/lists/*.known`` is reported as a known issue and does not fail the
       run. The run ends with the line ``N passed, N failed``.
   * - ``make test TESTS="a b"``
     - The named tests only.
   * - ``make test-long``
     - The tests in ``dv/lists/long/*.tests``, which take too long for CI, with a time-out of two
       hours per test. Known issues are read from the same ``dv/lists/*.known`` files.
   * - ``make lint``
     - Verilator ``-Wall`` and slang on both builds, and a check that the generated register
       files are up to date.
   * - ``make elab``
     - Yosys ``read_slang`` on both builds. It fails on any latch, combinational loop, undriven
       or multiply driven net.
   * - ``make model``
     - The two Murphi models with rumur. It is not part of CI.
   * - ``make coverage``
     - Merges the line, branch and covergroup data that each test of ``make test`` wrote, and
       reports it against the exclusion list (see Coverage).
   * - ``make formal``
     - The SymbiYosys proofs of ``formal/`` (see Formal proofs).
   * - ``make mutants``
     - Every row of ``dv/mutants.tsv`` applied to a copy of the RTL and run against its test.
   * - ``make gate``
     - Synthesis of the small build with the fast mapping, then ``gate_main_path`` on its netlist
       in Verilator and a reset from X in Icarus (see Synthesis and timing, Gate-level
       simulation). It is not part of CI.

CI must finish within 100 minutes on a machine with two cores, so the longest top-level tests run
in ``make test-long`` and not in ``make test``: ``top_latency_10g``, ``top_line_rate_1500b_2k``,
``top_line_rate_64b_20k``, ``large_random_seed7``, ``large_random_seed18``,
``large_latency_10g_500``, ``large_same_instrument``, ``large25_latency_pairs_100``,
``large25_line_rate_short``, ``large25_host_frames_o10``, ``large25_host_frames_o25``,
``large25_backlog``, ``large25_restart_cut``, ``host_frames_all_ports_25g_seed6``,
``host_frames_mixed_f25o10``, ``fec_order_traffic`` and ``fec_cancel_reset``. Each keeps its name, its plusargs and its checks. Without them
``make coverage`` still reaches its targets.

The last clean-clone ``bash .ci/run`` with an empty HOME, on the eight cores of an otherwise idle
machine, passed in 13.8 minutes on the RTL of this release:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - Result
   * - ``make lint``, ``make elab``
     - Passed, 73 s
   * - ``make test``
     - 276 passed, none failed, 11 known, 635 s (builds 322 s, runs 2,238 s summed)
   * - ``make coverage``
     - 98.4 % of lines, 96.9 % of branches, 66 of 68 bins
   * - ``make formal``
     - 19 passed, 74 s with two jobs
   * - ``make mutants``
     - 28 killed, 1 shown equivalent, 1 waived, 44 s

Every test has a cycle watchdog that fails it when it stops making progress. Each test line names
the build it runs on. Of the 287 tests of ``make test``, 201 run on the large build and 86 on the
small build. The 24 tests whose names end in ``_seed`` and a number run a random test at another
seed, each of which a seed sweep found failing.

Test plan and cover points
--------------------------

The table lists what must be seen to happen, and the tests that show it. A cover point counts as
covered only where the named test checks it against a model and passes. Rows whose test fails are
listed in ``dv/lists/*.known`` and in the README.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Area
     - Cover point
     - Tests
   * - PCS RX
     - Lock from random state, lock loss and relock after bit slips, hi-BER and fault thresholds
       at their exact values, every byte and mark against the transmitted frames at 0, +-100 and
       +-200 ppm, an entry holding two frames split over two beats, rx_rst in mid-frame, core_rst
       alone, 10G and 25G
     - ``pcs_rx_*`` (26 tests)
   * - RS-FEC receive
     - Alignment lock and its loss, clean codewords at +-100 ppm, symbol errors against the model
       decoder, HI_SER, a mode change under traffic, rx_rst and core_rst, the FEC registers in
       both builds (see RS-FEC receive tests)
     - ``pcs_rx_fec_*``, ``pcs_rx_small_fec_regs`` (9 tests)
   * - RS-FEC end to end
     - Latency with an FEC feed port and with an FEC order port, orders, host frames and ACKs on
       an FEC order port, the abort of a waiting last FCS block, host frames across the marker,
       symbol errors on a feed port, a mode change, rx_rst and core_rst
     - ``fec_*`` of ``top_fec.tests`` (see Top-level testbench, RS-FEC)
   * - MAC RX
     - Every verdict reason, one and two VLAN tags, the verdict exactly two cycles after the
       terminate, reset in mid-frame
     - ``mac_rx_unit``, ``mac_rx_unit_small``, ``top_rx_cases``
   * - Parser
     - Every drop reason, each filter action, payload and cut beats, frame end offset, TCP fields
       on an order port
     - ``parse_unit``, ``parse_unit_small``, ``top_rx_cases``
   * - Feed decoder
     - Random templates and message streams, unknown and malformed messages, both byte orders and
       signs, pushback for a second start or key, stall, fixed field latency at 10G, 25G and random
       beat sizes, line rate with 64-byte frames and with 1,500-byte frames of 16-byte messages
     - ``feed_random_*``, ``feed_latency_*``, ``feed_rate_*``, ``feed_small_random``,
       ``feed_walk_*``, ``feed_stamp_*``, ``feed_regs``, ``feed_rx_pattern``, ``feed_reset_mid``
   * - A/B arbitration
     - Duplicates, acceptance mid-range, waiting above the expected number until the verdict,
       release by the other line, by a line down, by the hold and by a full buffer
     - ``feed_ab_*``, ``feed_small_ab``, ``feed_wait_*``, ``feed_small_wait_twice``,
       ``feed_full_*``, ``feed_b_leads``, ``feed_own_down``, ``feed_lag_*``, ``feed_corrupt_seq``,
       ``model/ab_arbitration.m``
   * - Book
     - Keys in either sub-table and misses, forwarding on consecutive messages, the same-bank worst
       case at 25G without stall, host access, reset sweep
     - ``book_*``
   * - Rules
     - Every condition kind true and false, price and quantity sources, fixed decision delay for
       random key and field positions, two decisions in one cycle
     - ``trig_*``
   * - Risk
     - Two triggers on one instrument in consecutive cycles that fit only one at a time, both
       venues on one session in one cycle, host adjustments between decisions, tokens and window
       at their limits, queue and log room at their limits, bank pressure, reset
     - ``risk_*``, ``top_same_instrument``
   * - Orders
     - Queue order per session, the oldest released head first, host frames delaying an order by at
       most one frame, allocation only after the previous commit, abort returning the range, ACK
       and window processing, refused host frames, log records, order starts with LOG_ORDERS
       trigger verdicts open or behind an order waiting to be sent again, host frames on every port
       at once from the shared host frame storage at 10G and 25G, frames ending just past a row or
       in an empty last word, discards and refusals of one buffer while the other is staged
     - ``ord_*``, ``model/order_port.m``
   * - PCS TX
     - Frames, padding, FCS, minimum gap and deficit idle count, abort at every position of the
       last FCS block including the waiting block, remote fault, reset in mid-frame
     - ``pcs_tx_unit``, ``pcs_tx_unit_small``
   * - RS-FEC transmit
     - Codewords against the model encoder and reedsolo, the marker at SPACING 4 to 64 and 1024
       and against the groups on either side, every frame length from 60 to 1,514 bytes at the
       minimum gap, host frame lengths across the marker, the abort of a waiting last FCS block,
       the release bound, CTRL.FEC set and cleared under traffic (see RS-FEC transmit tests)
     - ``pcs_tx_fec``, ``pcs_tx_fec_*`` (6 tests)
   * - Host
     - Every host register, CSR read latency, table commands with random ack delays and timeouts,
       order log under backpressure with credits, TX injection, reject, event and slow-path queues,
       an access in the first cycle after reset
     - ``host_*``, ``top_reg_sweep``, ``top_reg_sweep_large``
   * - Time
     - Fractional increment at several rates, SET and ADJUST, RX and TX frame stamps against the
       testbench's time model, random register sequences
     - ``ts_*``, ``top_timestamps``
   * - End to end
     - One template, one rule, one order on both builds; many instruments, rules and sessions at
       random; 10G latency and spread over 10,000 random triggers; sequence continuity across
       orders and session host frames; a host frame racing an order with a small window; core_rst
       and rx_rst alone in mid-traffic with an access in the first cycle after each; 10G line rate
       with 64-byte frames (20,000 per port) and 1,500-byte frames (2,000 per port)
     - ``top_*`` and the tests of ``top_large.tests``, ``top_25g.tests`` and ``top_abort.tests``
       (see Top-level testbench)

``make gate`` was run end to end on the current RTL, and both gate-level simulations pass, in
37.5 minutes on two cores with a peak of 8.21 GB.

Not run: ``make gate GATE_ABC=speed`` (the gate-level runs use the fast mapping), the layout of
the dzh_feed, dzh_book, dzh_trig, dzh_risk, dzh_ord and dzh_host blocks beyond those listed in
Synthesis and timing (Block layouts), and ``make synth`` on the whole large build (see Synthesis
and timing, Whole design). Not hit: the cover points listed in ``dv/coverage/bins.known``. The
25G abort, where the error block and the next block share a word, is tested in the pcs_tx unit
testbench only. ``make test-long`` was run on the final RTL of this release, and its 26 tests
pass.

A seed sweep ran 66 random tests of ``make test`` without coverage at other seeds, the top-level
and order tests at seeds 2 to 19 and the unit tests at seeds 2 to 59, 2,138 runs in all. A seed
is given as ``+verilator+seed+N`` after the one that ``scripts/run_tests.py`` passes, and lines
with their own ``+seed=`` take N there as well. The 24 failing runs were added to ``make test``
as ``<test>_seed<N>`` lines, and the README lists them under known issues. The latency, A/B
arbitration, walker, trig, pcs_rx, mac_rx, parse and pcs_tx tests were not swept.

The stimulus of three of the tests that missed their aims was changed afterwards, and their
checks were left as they were. In ``book_host_traffic`` and ``book_host_traffic_small`` each
state write waits for the key of an upcoming long message of a written instrument whose update
changes the written value, and follows it by 0 to 9 cycles, so that most writes are placed while
that message is open. ``large_random`` keeps a killed session killed for up to 20 more frame
slots and steers the first trade of each frame to it until a decision has been rejected with
REJ_SESSION_KILL, as it does for a closed session. ``host_tbl_timeout`` takes the handshake
cycles of its own AXI4-Lite BFM into account: when the AR handshake of the status read after a
command without an owner comes less than four cycles before the end of the ack window, the test
waits for BUSY to clear, checks TBL_STATUS for the timeout and sends the command again, until a
read falls inside the window, where BUSY must be set.

The testbench's model of the RX FIFO reader does not follow the bytes dropped by a lock loss
inside a frame or the random bit errors of ``rx_error_words``, and assumes that a reset of rx_rst
empties the entries in the write pipeline.

Bus request counts
~~~~~~~~~~~~~~~~~~

Every unit testbench counts the requests its unit takes on the CSR bus and the table bus against
those its tasks issued. A ``dzh_req_monitor`` on each bus is told of every request as a task drives
it. The requests issued before a rising edge of clk are due at that edge, and the unit takes one
exactly when req.valid is high and rst is low. A lost request, two requests in one cycle, a request
held for a second cycle and a request issued during reset are reported with $error at that edge,
which stops the test, and the totals are compared again before the verdict. dzh_host drives both
buses itself, so the host testbench counts the requests its stand-in targets take against the
accesses its tasks completed: every read, every write answered OKAY and every TBL_CMD write that was
not dropped. An access cut short by a reset or a disabled thread may or may not have reached the
bus, so it widens the allowed range by one. The pcs_rx testbench drives its requests on the falling
edge and compares every request at the unit's CSR port with the one issued.

The order unit testbench and the shared CSR tasks drive the buses through a clocking block, because
Verilator 5.052 commits the nonblocking assignments of an inlined task in source order, and a plain
nonblocking drive lost the second of two writes issued from one line in consecutive cycles.

Stream beat and line word counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level TX injection source, the host unit's stream sources and the order unit's TX
injection count the beats they issue against the beats the DUT takes (tvalid and tready high at a
rising edge). Every SerDes RX BFM keeps the words it generates and checks at each rising edge of
its rx_clk that exactly one word is due and that rx_word carries it. A difference fails the test at
its end. The host testbench counts apart the one beat that a reset may abandon, and the order unit
testbench counts apart the injection beats that a reset clears from its queue. The data drives of
the top-level BFMs and of the unit testbenches drive each signal from one process, at most once per
time step, or with blocking writes at the falling edge.

RS-FEC receive tests
~~~~~~~~~~~~~~~~~~~~

The pcs_rx testbench makes its own RS-FEC line from the blocks of its 64B/66B encoder. Four
blocks at a time go through the transcoder of the testbench model package
(``dv/lib/dzh_fec_model_pkg.sv``), and twenty transcoded blocks, or the marker and nineteen, make
the message of a codeword. Message bits are sent as they are made and the parity follows once the
message is complete, so the character queue never runs dry inside a frame. The last bit of every
frame byte is placed in its codeword, and the latency of a byte is measured from the RX word that
carries that bit, as without FEC. Symbol errors are added as the bits go out, after the parity
is formed on the clean message, and the model decoder gives the counts that CORRECTED,
CORRECTED_SYMBOLS and UNCORRECTABLE must show. A codeword with an error in its message marks its
bits as impaired, and every frame clear of the impaired spans is checked byte for byte. Marker
errors are made in the message before the parity is formed, so they leave the decoder counts at
zero.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Test
     - Setting
     - What it checks
   * - ``pcs_rx_fec_align``
     - 25G, SPACING 4
     - The search runs before the first codeword, so ``line.link.block_lock`` must rise on the
       second marker, 6 to 12 cycles after the RX word with its codeword bit 319 (the marker is
       judged 4 or 5 edges after that word and ``line.link`` follows 3 to 4 cycles later). Three
       invalid markers (9, 20 and 9 bits wrong) and then one with 8 bits wrong keep lock, with
       MARKER_ERRORS at 3. Four invalid markers in a row must drop lock within the same 6 to 12
       cycles of the fourth, with MARKER_ERRORS at 7 and ALIGN_LOSSES at 1, and lock must come
       back on the second marker after it. ERRORED_BLOCKS and LOCK_LOSSES stay zero, and the
       frames outside the loss arrive whole.
   * - ``pcs_rx_fec_frames_p100``, ``pcs_rx_fec_frames_m100``
     - 25G, +100 ppm with SPACING 1024, -100 ppm with SPACING 16
     - 300 random frames without FEC, then the same frames with FEC. Every frame must arrive
       once with the bytes and marks it had without FEC, on beats that keep the line beat
       rules. The largest latency with FEC must be at most 2 cycles above the largest without
       it, and both ranges are printed. CODEWORDS must step with the codewords sent, within one,
       and the other FEC counters, ERRORED_BLOCKS and LOCK_LOSSES stay zero.
   * - ``pcs_rx_fec_errors``
     - 25G, +100 ppm, SPACING 64
     - 1 to 16 symbol errors at random places, 1 to 13 in the parity only, one in the symbol
       holding the first bit of transcoded blocks 1, 4 and so on to 19, and one in the type of
       four start blocks, each in a codeword of its own among random frames. The decoder
       counters must equal the model decoder's, every frame clear of an error must arrive
       unchanged (parity errors touch none), and ALIGN_LOSSES, MARKER_ERRORS and HI_SER stay
       zero.
   * - ``pcs_rx_fec_ser``
     - 25G, -100 ppm, SPACING 16, SER.WINDOW 64, SER.LIMIT 6
     - 6 symbol errors in one codeword must not assert HI_SER and 7 must, with the link down
       until a clean window clears it. A codeword of 16 errors must assert it exactly when the
       model decoder gives it a weight above 6 (8 when uncorrectable). Errors of 3 and 4 in two
       codewords of one window must assert it.
   * - ``pcs_rx_fec_mode``
     - 25G, +100 ppm, SPACING 8
     - CTRL.FEC set and then cleared in the middle of a 1,400-byte frame. Each write must cut
       the frame in progress and count neither a lock nor an alignment loss, lock must come
       back in the new mode, and the frames around the writes must arrive whole.
   * - ``pcs_rx_fec_resets``
     - 25G, -100 ppm, SPACING 4
     - rx_rst in a frame, with STATUS read in the first cycle after it showing no alignment
       lock, and rst in a frame, with SPACING read in the first cycle after it at its reset
       value. A SER write during rst must be ignored, CTRL and CODEWORDS must read zero after
       it, and alignment must come back once SPACING and CTRL are written again. Neither reset
       counts an alignment loss.
   * - ``pcs_rx_fec_regs``, ``pcs_rx_small_fec_regs``
     - 10G, both builds
     - Reset values and read-back of the FEC registers, their field masks, a read-only counter,
       the hole at 0x0c and the block of another port reading zero. CTRL.FEC must read back at
       10G, where the port stays a 64B/66B port. Each change of CTRL.FEC restarts block lock once
       in the large build and never in the small build, counts no lock loss, and frames sent
       after it arrive whole.

The nine tests were run on the RS-FEC receive RTL, with the 26 other pcs_rx tests, which still
pass. Eight pass and ``pcs_rx_fec_mode`` fails, because clearing CTRL.FEC counts one errored
block while the line still carries clean codewords (it is listed in ``dv/lists/pcs_rx.known``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Figures
   * - ``pcs_rx_fec_align``
     - Lock gained, lost and regained 9.63 cycles after the word with bit 319 of the marker.
   * - ``pcs_rx_fec_frames_p100``
     - Latency 4.01 to 5.98 cycles without FEC and 5.00 to 6.88 with it, 90,549 bytes each.
   * - ``pcs_rx_fec_frames_m100``
     - Latency 4.00 to 5.78 cycles without FEC and 5.00 to 6.94 with it, 76,831 bytes each.
   * - ``pcs_rx_fec_errors``
     - 21 codewords corrected with 51 symbols and 11 uncorrectable, as the model decoder found.
   * - ``pcs_rx_fec_ser``
     - The codeword of 16 errors was uncorrectable and weighed 8.

RS-FEC transmit tests
~~~~~~~~~~~~~~~~~~~~~

The pcs_tx testbench receives an FEC port from the word that starts with the codeword marker.
Each transcoded block is taken as soon as its 257 bits are in, turned back into 64B/66B blocks
with the type nibble restored, descrambled and passed to the same Clause 49 receiver and frame
checks as the 64B/66B path, so every frame must arrive once, in order and with the bytes and FCS
it was sent with. ``start_commit`` must come with the word that holds the first payload bit of
the start block and ``end_commit`` with the word that holds bit 0 of the transcoded block with the
last FCS block, and every frame's ``end_commit`` must meet the release bound of the specification.
Every whole codeword is encoded again from its message by the model encoder of
``dv/lib/dzh_fec_model_pkg.sv`` and must match bit for bit, and the marker must be in exactly
every SPACING-th codeword from the first one. At the end every word dump goes through
``dv/scripts/check_fec_tx.py``, which checks the parity with reedsolo and the marker places once
more, and FEC_CODEWORDS and FEC_MARKERS must have risen by the whole codewords and the whole
marker codewords received.

A marker is placed against the two groups around it: a start block or a terminate block in each of
the four places of the group before it and of the group after it (16 bins), data blocks on both
sides and idle blocks on both sides. Each SPACING runs in an FEC period of its own, entered and
left on an idle port.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Test
     - Setting
     - What it checks
   * - ``pcs_tx_fec``
     - SPACING 2 (taken as 4) and 5
     - Frames after idle gaps, every length from 1 to 140 bytes and random lengths back to back,
       and aborts at every waiting cycle of the last FCS block for lengths 60 to 75, with late
       requests and a frame queued behind each. The latency from the first beat to
       ``start_commit`` must be 4 to 10 cycles, some frames must meet the release bound exactly,
       at least 5 aborts must come from a request in the last waiting cycle, and start blocks
       must be seen in every group of a marker codeword.
   * - ``pcs_tx_fec_marker_sweep``
     - SPACING 4 to 8, 9 to 24, 0 to 3 written on port 0 and 25 to 64 on port 1
     - 30 times SPACING codewords per setting, with frames of 1 to 130 bytes back to back and
       some of up to 700 bytes or after 1 to 110 idle cycles. Every marker bin must be hit on
       both ports, at least 200 markers sent on each, start blocks seen in every group of a
       marker codeword, and a latency above 7 cycles allowed only for a start in transcoded
       block 1 or 2 of a marker codeword.
   * - ``pcs_tx_fec_spacing1024``
     - SPACING 1024
     - The same traffic until 2,068 codewords have been sent on each port, so three markers
       (codewords 0, 1,024 and 2,048) and the 2,045 codewords between them without one are
       checked.
   * - ``pcs_tx_fec_lengths``
     - SPACING 16 and 5
     - Every length from 60 to 1,514 bytes once, with random payload and back to back, in
       ascending order on port 0 and shuffled on port 1. All 1,455 frames of each port must
       arrive whole.
   * - ``pcs_tx_fec_host``
     - SPACING 4 and 6
     - 1,200 frames per port with the lengths of host frames (1 to 256 bytes, two in five a
       multiple of 64 bytes or one past it), back to back. Every frame must arrive whole, and at
       least 20 markers must fall inside frames on each port.
   * - ``pcs_tx_fec_mode_change``
     - SPACING 4 and 6
     - CTRL.FEC set and cleared 24 times on port 0 and 20 times on port 1, 5 to 250 cycles into
       a run of back-to-back frames of up to 400 bytes or, every fourth time, of frames after
       idle gaps. No frame may span a change, every frame must arrive whole in the mode it was
       sent in, STATUS must show the written mode at once, each FEC period must begin with a
       marker codeword, and the codewords of every period go through the checks above.

In ``pcs_tx_fec_mode_change`` the receiver follows the words through each change. The first FEC
word is the one that starts with the marker, and the return to 64B/66B is the first word from
which 40 block boundaries show valid sync headers, the words before it being the last of the cut
codeword. The first block of a new mode is descrambled with the line history, the history of the
mode's previous period or the reset state, whichever gives an idle or start block, because the
specification does not say whether the two modes share a scrambler. Two things are not checked
across a change: the gap, because the cut word or codeword can take an idle block with it, and
the first 64B/66B block after FEC when fewer than 58 bits of the block before it were sent, since
it cannot be descrambled. The receiver then waits for the next idle block, and the frames before
it are counted as unchecked.

The figures below are from the last run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Figures
   * - ``pcs_tx_fec``
     - 1,909 frames (150 aborted), 918 codewords and 207 markers, latency 4 to 10 cycles over 315
       frames, 57 frames at the release bound.
   * - ``pcs_tx_fec_marker_sweep``
     - 3,833 codewords, 434 markers, every bin hit on both ports (the rarest 1 time), latency 4
       to 10 cycles over 1,485 frames, 8 starts above 7 cycles, each behind a marker.
   * - ``pcs_tx_fec_spacing1024``
     - 2,069 and 2,070 codewords with 3 markers each, 10,501 frames, latency 4 to 7 cycles.
   * - ``pcs_tx_fec_lengths``
     - 1,859 and 1,873 codewords with 117 and 375 markers, 112 and 369 of them inside frames.
   * - ``pcs_tx_fec_host``
     - 327 codewords per port with 82 and 55 markers, 70 and 48 of them inside frames.
   * - ``pcs_tx_fec_mode_change``
     - Passes. Every change of CTRL.FEC takes effect only after the idle block behind the last
       frame is sent, the first block of the new mode is an idle or start block descrambled from
       the reset state, and no frame is left unchecked.

.. include:: verification_top.rst

Murphi models
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Model
     - What it checks
     - What it leaves out
   * - ``model/ab_arbitration.m``
     - Two lines carry the same three packets (four sequence numbers). Each copy can arrive
       whole, be dropped, be cut by a lock loss after any number of messages, fail its FCS, or
       fail its FCS with a corrupted sequence number. Line speeds are independent, the hold can
       expire at any time and a buffer holds two packets. Checked: every decided number is
       decided once and in increasing order, no number is both decided and reported as a gap,
       every number below the expected one is decided or reported, a corrupted header never
       moves the expected number, every number that either line carries whole is decided unless a
       gap was forced (hold, full buffer or a line down), and nothing deadlocks. 861,586 states.
     - Message-level decoding and malformed messages, the buffer's byte capacity (a full buffer
       is folded into the hold rule), different packet boundaries on the two lines, the hold
       timer's duration, and more than one venue.
   * - ``model/order_port.m``
     - One order port with two sessions, each with two orders in immediate or abortable mode
       and one session host frame, a peer window of three units and acknowledgements at any
       time. Every order is stamped good, bad or pending when it is queued, and a pending order
       can turn good or bad at any time, in its queue or on the wire. A frame allocates as soon
       as the frame before it can no longer be aborted (a host frame, or an order stamped good
       before it started), while that frame's last block still waits, and otherwise only after
       that block has committed. At its last block an abortable order whose state is not good is
       aborted, and so is an immediate order whose state is bad. An abortable order aborted
       while its state is pending keeps its range and holds its session, and is sent again with
       that range once its state is good, or dropped and its range returned once it is bad. An abortable order whose state
       turns bad before its release is dropped from its queue. A session host frame whose descriptor names the
       other order port is refused. Checked: no frame has been allocated behind a frame that
       is aborted, an abort returns the range last allocated to its session, the exchange sees
       each session's sequence numbers with no hole or overlap, orders of a session arrive in
       trigger order, no abortable order leaves whole without a good verdict, no byte goes
       beyond the peer window, and nothing deadlocks. 2,095,138 states in 12 s on eight threads.
     - Byte lengths (sequence numbers count frames in units), two orders per session and a
       queue of two rather than four entries, raw host frames, the second order port (a misdirected session host frame is refused at
       its reservation, so its allocation there is not modelled), the IPv4 ID, which follows
       the same allocation and return as the sequence number, the timing of the release and of
       verdicts (any order of events is allowed), the verdict history (every verdict reaches
       every order of its trigger frame), retransmission contents, mode changes after
       acceptance, and window scaling.

Decisions the models forced are written into the interface specification: a packet that ends
before its header is dropped, the other line's head counts as having passed a waiting packet only
once its own FCS verdict is good and its first number is at or above the waiting one, the lower
first number wins when both lines wait, a gap declared because a line was down is final, and a
session host frame that does not fit the window is refused and its buffer freed. A deliberately
broken copy of each model was run once and each failed with the expected counterexample: the A/B
model accepting a waiting packet before its verdict, and the order port model letting the next
frame allocate behind an order whose verdict is merely not yet bad, where a pending verdict turns
bad after the next frame has started.

Formal proofs
-------------

The proofs run with SymbiYosys on Yosys ``read_slang``. Each one wraps a unit in a harness module
(``formal/dzh_*_proof.sv``) that drives every input freely, holds reset in the first cycle, states
what the rest of the design guarantees as assumptions, and checks immediate assertions. Unbounded
proofs use k-induction with ``smtbmc`` and bitwuzla, or property-directed reachability with ``abc
pdr``. Where the induction step needs it, the harness also asserts invariants over the unit's own
registers, which are then proven with the rest.

``make formal`` runs every task of every ``formal/*.sby`` file, two at a time unless ``JOBS`` is
given, with a time-out of 240 s per proof, and prints a table of proof, engine, depth, result and
time. A proof passes only when sby reports ``PASS``. A failed, undecided or timed-out proof fails
the run unless ``dv/lists/formal.known`` lists it with its reason, and a listed proof is still
printed with its result. Work directories are written to ``build/formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 30 10

   * - Proof
     - Design and sizes
     - Environment
     - Checked
     - Bound
   * - ``feed_arb_model_prove``
     - ``dzh_feed_arb`` with a packet-level model of the intake and the walk. Sequence numbers
       below 2^8, message counts below 256.
     - Line heads, verdicts, link state, full and empty flags, enable and hold are free in every
       cycle. The model shows numbers one at a time from the expected number (or from the first
       number after a gap) and ends a packet whole or cut. Host loads of the expected number are
       left out.
     - An accepted packet always brings a new number. A packet is accepted with a gap only above
       the expected number and without one only at or below it. Numbers are shown in increasing
       order, so none is shown twice or after its gap, and the expected number never moves back.
     - unbounded
   * - ``fec_buf_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 2 s
   * - ``feed_arb_bmc``
     - ``dzh_feed_arb``, ``dzh_feed_intake`` and ``dzh_feed_walk`` as in ``dzh_feed``. Sequence
       numbers below 2^8, at most three messages per packet, no field descriptors.
     - As above, with the template entry and ``msg.stall`` free.
     - Every message shown and every gap event starts at or above the first number not yet
       delivered or declared a gap, and a gap is never empty.
     - 10 cycles
   * - ``ord_seq_small``, ``ord_seq_large``
     - ``dzh_ord_port`` with two (small build) or eight (large build) sessions, and the session
       send pointers loaded from its allocation and return outputs as ``dzh_ord_sess`` loads them.
     - Session frames and orders name existing sessions. pcs_tx ends the open frames in start
       order, each no earlier than the cycle after its start, and ends a frame with end_aborted
       only if abort_req was asserted since the previous end_commit. Templates, queue heads and
       their trigger states, verdicts, fcs_waiting, the port rate and host frames are otherwise
       free, except that no order starts or is dropped into a full log hold, which risk's log
       room ensures. No table write, no second order port.
     - With up to two frames open, an allocation begins where the previous frame of its session
       ended and covers exactly the frame's bytes. Every committed session frame begins where the
       last committed frame of its session ended, across orders, host frames and aborts. An abort
       returns exactly the range of its frame, which is the oldest open one, and only an aborted
       session frame returns. No return coincides with an allocation.
     - unbounded
   * - ``recq_rej``, ``recq_evt``, ``recq_evt_small``
     - ``dzh_host_recq`` at the sizes of the reject queue (4 writers, 4 beats, 16 records) and of
       the event queue (3 or 2 writers, 2 beats, 16 records).
     - Records written never exceed the room. The newest record is rewritten only while at least
       two records wait and fewer records than banks are written in that cycle. The queue never
       looks at record contents, so only 4 bits of each beat are free.
     - A tracked record, chosen among all records written, leaves whole, unchanged and in its turn.
       No beat leaves without a record in the queue.
     - unbounded
   * - ``host_writers_small``, ``host_writers_large``
     - ``dzh_host_evt`` and ``dzh_host_rej`` of each build, with 16 records per queue.
     - Events, rejects and the AXI4-Stream ready inputs are free.
     - Both writers keep the contract that the ``recq`` proofs assume.
     - unbounded
   * - ``host_slow_prove``
     - ``dzh_host_slow_port`` with 64 rows and 4 frames. Frame data is tied to zero, because
       capacity depends only on control.
     - A beat starts a frame exactly when no frame is open, as ``a_slow_first`` in
       ``dzh_parse_chk`` checks. Beats, verdicts and host reads are otherwise free. The host
       finishes only a frame it was offered.
     - The row write queue never holds more than two rows, and rows and frames stay within their
       capacity. The queued frames hold the rows from ``free_ptr`` on, each starting at its row
       field and holding as many rows as its length needs, directly after the frame before, and
       the last ends where the frame being packed begins. A frame's rows are therefore never
       lost, shared with another frame or freed twice.
     - unbounded
   * - ``book_wb_prove``
     - ``dzh_book`` of the small build, with RAM read data free in every cycle.
     - Messages, CSR and table requests are free, except that no key lands in the second cycle
       after a cycle with ``msg.stall`` high.
     - Every push into a bank write buffer finds a free entry. For every bank, the entries in use,
       the updates and state writes that the stall rule counts for the bank, and the keys the
       feed can still show never exceed the eight entries. The feed can show a key in the next
       cycle unless ``msg.stall`` was high in the last one, and in the cycle after unless it is
       high now.
     - unbounded
   * - ``copy_pair_prove``, ``copy_pair_bmc``
     - ``dzh_copy_pair`` with 4 entries, 4 rows and 1-bit data, and an owner buffer that pushes
       into the lowest entry with no copy waiting.
     - Pushes and reads follow the load contract below. The sweep runs only before the first
       push or read.
     - Every push finds a free entry.
     - unbounded, 24 cycles
   * - ``risk_wb_prove``, ``risk_wb_bmc``
     - ``dzh_risk_bank`` (bank 0) of the small build with its 8-entry write buffer and a bucket of
       8, RAM read data free. Commits name at most 16 instruments of the bank, twice the buffer
       depth, because the buffer only compares whole indices.
     - Commits of all three lanes and reads follow the load contract below. Commits to other
       banks are free. The sweep runs only before the first commit or read.
     - The bank never raises ``overflow``. For the induction step the harness also asserts, with
       a bucket of size B and a buffer of D entries, that the bucket holds 2 to B tokens, that no
       entry is in use before the first commit or read, that the writes waiting in both copies
       plus the tokens are at most B + 2, that twice the writes waiting in the copy further
       behind plus the tokens are at most B + 3, and that at most D - 1 entries are in use.
     - unbounded, 16 cycles
   * - ``risk_wb_small``
     - As ``risk_wb_prove`` with WB_DEPTH = 4, a bucket of 4 and at most 8 instruments.
     - As above.
     - As above.
     - unbounded
   * - ``risk_prefetch_prove``
     - ``dzh_risk_instr`` of the small build (16 tags, a sweep of 512 cycles), RAM read data free.
     - Prefetches, host instrument requests, commits, limit requests and decisions are free
       except for the guarantees of the decision interface in the risk part of the
       specification (Prefetch). No prefetch has ``hit`` set in the first 512 cycles after
       reset. The last prefetch of a decision's tag since reset had ``hit`` set, named the
       decision's instrument and came at least 3 cycles earlier. The copies of a decision
       are equal.
     - Every decision finds its entry ready, so ``dzh_risk_check``, which gives
       ``REJ_NO_STATE`` only to a decision whose entry is not ready, never gives it. The
       harness also asserts that its count of cycles since reset equals the sweep count, and
       that the entry, the fill stages and the ready flag of each tag follow its last prefetch.
     - unbounded
   * - ``rx_fifo_prove``, ``rx_fifo_bmc``
     - ``dzh_pcs_rx_fifo`` with its two ``dzh_sync_bits`` synchronizers and ``dzh_pcs_rx_read``.
     - Both clocks are toggles of a global clock, and neither clock rises twice without a rise of
       the other in between. Each reset is a flop of its own domain, asserted at any time, and both
       stay asserted until both clocks have risen once. The writer follows the write rule of
       ``dzh_pcs_rx_decode`` without its idle hold, which only holds writes back.
     - While both sides run, the pointers never hold more than FIFO_DEPTH entries, the reader never
       sees more than were written or takes more than it sees, and the write side never sees more
       than FIFO_DEPTH in use. A tracked entry, written while the reader runs, is read unchanged
       even when ``rx_rst`` comes before its read, is offered to the reader by the second core clock
       rise after its write, and is taken by core clock rise 2a + 4, where a is the number of
       entries ahead of it at its write.
     - unbounded, 40 global clock steps
   * - ``fec_buf_prove``
     - ``dzh_fec_buf`` with ``dzh_ram_sp`` and its bound checker ``dzh_fec_buf_chk``.
     - The writer gives at most one word per cycle. A seek never goes back further than the buffer
       holds or than has been written, and the reader never takes more words than are offered.
     - The read point never passes the write point, no row that holds an unread word is
       overwritten, and a tracked word is read with the value it was written with, from the gather
       register, the read cache or the RAM.
     - unbounded

The write buffers of ``dzh_copy_pair`` have no guard, so their users must keep a load contract,
which the ``copy_pair`` and ``risk_wb`` harnesses assume. It is a token bucket because the two
copies give two writes per cycle. Every push or commit to the bank costs two tokens (one write
per copy) and every read costs one. The bucket gains two tokens per cycle up to its size, and a
cycle may not cost more than the tokens it holds. The size is 4 in ``copy_pair`` and ``risk_wb_small``, and 8 in
``risk_wb_prove`` and ``risk_wb_bmc``. ``a_bank_load`` in ``dzh_risk_chk`` checks the same contract with a bucket of 8 for
every bank of both venues in simulation, counting every prefetch as a read of its bank, and
``a_no_commit_in_sweep`` checks that no commit arrives before the sweep ends. ``dzh_risk_bank_chk``
keeps the bucket of the reads and commits that each bank sees and checks it together with the
``risk_wb_prove`` invariants. That the risk side keeps the contract in all traffic is not proven.

Results
~~~~~~~

The figures below are from one ``make formal`` run with two jobs on a shared 8-core machine, which
took about 4 min in all. The ``risk_prefetch_prove`` and ``risk_wb_prove`` rows are from a later
run of the four risk proofs alone, also with two jobs, at a load of about 20, and the RX FIFO rows
from a run of those two proofs alone. The ``fec_buf_prove`` row is from ``python3
formal/run_formal.py --jobs 1 --only fec_buf`` on a loaded machine. The k-induction proofs use an induction depth of 1 to 4
cycles and 8 steps of the global clock in the RX FIFO proof.

.. list-table::
   :header-rows: 1
   :widths: 28 22 14 18 18

   * - Proof
     - Engine
     - Depth
     - Result
     - Time
   * - ``book_wb_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 10 s
   * - ``copy_pair_bmc``
     - smtbmc bitwuzla
     - depth 24
     - PASS
     - 4 s
   * - ``copy_pair_prove``
     - abc pdr
     - unbounded
     - PASS
     - 2 s
   * - ``feed_arb_bmc``
     - smtbmc bitwuzla
     - depth 10
     - PASS
     - 18 s
   * - ``feed_arb_model_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 2 s
   * - ``host_slow_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 22 s
   * - ``host_writers_large``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 3 s
   * - ``host_writers_small``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 2 s
   * - ``ord_seq_large``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 16 s
   * - ``ord_seq_small``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 10 s
   * - ``recq_evt``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 4 s
   * - ``recq_evt_small``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 3 s
   * - ``recq_rej``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 7 s
   * - ``risk_wb_bmc``
     - smtbmc bitwuzla
     - depth 16
     - PASS
     - 18 s
   * - ``risk_prefetch_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 99 s
   * - ``risk_wb_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 6 s
   * - ``risk_wb_small``
     - abc pdr
     - unbounded
     - PASS
     - 5 s
   * - ``rx_fifo_bmc``
     - abc bmc3
     - depth 40
     - PASS
     - 77 s
   * - ``rx_fifo_prove``
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 33 s

Every proof passes, and ``dv/lists/formal.known`` is empty. ``book_wb_prove`` did not close while
a host state write was granted on its bank's occupancy alone. A bounded run on a copy of
``dzh_book`` with a three-row sweep then reached a state, twelve cycles after reset, in which the
entries in use, the pushes the stall rule counts and the keys the feed may still show exceed the
eight entries of the buffer. Since a state write is granted only while that count leaves room, the
count is inductive and the proof closes at depth 2. ``host_slow_prove`` closes at depth 1 with an
invariant that the queued frames form a chain of rows from the free pointer to the frame being
packed, each as long as its length needs.

``risk_prefetch_prove`` was also run once with each of its two timing assumptions relaxed by one
cycle (a decision 2 cycles after its prefetch, and a hit in the last cycle of the sweep). Both runs
ended in a failed induction step. ``risk_wb_bmc`` run with WB_DEPTH = 4 and a bucket of 8 fails at
step 3 on ``overflow``.

``rx_fifo_prove`` describes the restart handshake with counters, kept for each clock, of the rises
that sampled the writer stopped, the writer stopped at pointer zero and the published read pointer
at zero. Because neither clock rises twice without the other, each count bounds the count of the
other clock, and the states of both sides and of the four synchronizer stages follow from the
counts. The harness flops are turned into flops of the implicit global clock in the script, because
``read_slang`` does not pass on the ``gclk`` attribute, so every solver step is one global clock
cycle. ``rx_fifo_bmc`` checks the properties alone, without the induction invariants, which the
unbounded proof covers. A core reset loads both stages of the ``write_active`` synchronizer with
ones while the reader is inactive, so an invariant that required the core side to see the writer
stopped five cycles into its restart does not hold and was replaced. The same harness run on the
FIFO before its free-slot load was gated by ``write_open`` fails the induction step on the tracked
entry. There ``rx_rst`` clears the synchronized read pointer of a full FIFO, and the free slot,
which is then the head the reader still takes, is overwritten.

Four proofs were also run once on a copy of the RTL with one planted fault each. None of them
passed. The basecase depths are short, so three of them ended in a failed induction step rather
than a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Fault
     - Proof
     - Result
   * - ``dzh_feed_arb``: a packet ending exactly at the expected number is no longer a duplicate
     - ``feed_arb_model_prove``
     - UNKNOWN (induction step fails). ``feed_arb_bmc`` passes, because such a packet shows no
       number.
   * - ``dzh_feed_arb``: a packet starting at the expected number counts as a gap
     - ``feed_arb_bmc``
     - FAIL at step 4, an empty gap
   * - ``dzh_ord_port``: the returned sequence number is one too high
     - ``ord_seq_small``
     - UNKNOWN (induction step fails)
   * - ``dzh_host_recq``: the tail rewrite goes to the record before the newest
     - ``recq_evt``
     - UNKNOWN (induction step fails)

Design review rows
~~~~~~~~~~~~~~~~~~

The rows are those of the Dezhou-T2T design review.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Proof
   * - 1, sequence contiguity across orders, host frames and aborts
     - ``ord_seq_small``, ``ord_seq_large``
   * - 6, A/B arbitration, and 12, 17, 18 and 19 as far as acceptance goes
     - ``feed_arb_model_prove`` (unbounded), ``feed_arb_bmc`` (10 cycles)
   * - 10, host queues
     - ``recq_rej``, ``recq_evt``, ``recq_evt_small``, ``host_writers_small``,
       ``host_writers_large``, and ``host_slow_prove``. The order log and the event
       merge logic of ``dzh_host_evt`` are not covered.
   * - 14, book write buffer
     - ``book_wb_prove``, and ``risk_wb_prove`` for the risk banks
   * - 3 and 16, RX clock-crossing FIFO
     - ``rx_fifo_prove`` (unbounded) and ``rx_fifo_bmc`` (40 global clock steps)

Simulation forms
~~~~~~~~~~~~~~~~

Yosys takes only immediate assertions and single-expression clocked assertions, so each property is
also written as a concurrent assertion in the bound checker of its unit, which runs in the unit
tests with ``--assert``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Properties
   * - ``dzh_feed_chk``
     - ``a_gap_above_mark`` and ``a_message_above_mark``: gap events and delivered messages start
       at or above the first number not yet delivered or declared a gap.
   * - ``dzh_host_chk``
     - The writer contract of the event and reject queues, and a count of records written against
       the records held in each queue.
   * - ``dzh_pcs_rx_chk``
     - ``a_held_range``, ``a_avail_held`` and ``a_sync_delay``: the pointer distance stays within
       FIFO_DEPTH, the reader sees no more than was written, and the synchronized write pointer
       is never older than the write pointer two core clock cycles earlier. ``a_entry_unchanged``
       and ``a_next_unchanged``: every entry taken is the one last written to its slot.
       ``a_entry_in_time`` and ``a_next_in_time``: an entry written while the reader runs is taken
       by core clock rise 2a + 4 after its write. ``a_restart_reader_stopped``: the reader has
       stopped by the fifth ``rx_clk`` cycle of the writer's restart, before the write pointer is
       cleared.
   * - ``dzh_book_chk``
     - The existing write buffer assertion ``a_push_has_room``.
   * - ``dzh_risk_chk``
     - ``a_write_buffer`` (no bank raises its overflow flag), ``a_bank_load`` and
       ``a_no_commit_in_sweep`` (the load contract of the ``risk_wb`` proofs).
       ``a_decision_state`` (every decision finds its entry ready, as in
       ``risk_prefetch_prove``) and ``a_no_state`` (no reject carries ``REJ_NO_STATE``). A test
       whose decisions break the prefetch rules on purpose turns these two off with
       ``+prefetch_contract_off``.
   * - ``dzh_risk_bank_chk``
     - ``a_load``, ``a_sweep_idle`` and ``a_overflow`` (the harness contract and property of the
       ``risk_wb`` proofs on each bank's own reads and commits), and ``a_tokens``,
       ``a_waiting``, ``a_behind`` and ``a_occupied`` (the invariants of ``risk_wb_prove``).
   * - ``dzh_ord_chk``
     - ``a_alloc_covers_frame`` and ``a_return_whole_range``: an allocation covers exactly its
       frame, and a return after an abort gives back exactly the range of the frame in flight.

Planted test bugs
-----------------

A planted test bug (mutant) is a deliberate one-line fault in a copy of the RTL. The faults are
kept in ``dv/mutants.tsv``, one row each, with the unit, file, line, kind (control or data), the
old and new text, the test expected to catch the fault and, for a fault that survives, the reason
it stands. ``make mutants`` copies ``rtl``, ``dv`` and ``scripts`` to ``build/mutants/m<id>``,
replaces the line there and runs the named test with ``scripts/run_tests.py --coverage``. The
product RTL is never changed. Before the first row, ``make mutants`` builds the coverage build of
every testbench that the rows name in ``build/mutant_clean``, through the compiler cache in
``build/ccache``, which ``make test`` has usually filled already. Each copy then compiles only the
C++ files that its changed line altered and takes every other object from the cache.

A mutant is killed only when its test fails at run time, by a check, an assertion or the cycle
watchdog. A build failure is reported as ``does not build`` and a wall-clock time-out as
``timeout``, and neither counts as a kill. A line moved by edits above it is found again by its old
text, and it is gone only when that text is no longer in the file exactly once. A row that does not
build or whose line is gone leaves the table with ``scripts/mutants.py drop`` and is kept at its
end as a ``# removed`` comment, so that the line is not drawn again.

Draw rule
~~~~~~~~~

The 30 rows were drawn once from all eleven units with
``python3 scripts/mutants.py draw --seed 2026 --count 30``. Candidates are the lines of
``rtl/<unit>/*.sv``, checker files excepted, to which at least one operator applies. Comments,
declarations, assertions and simulation-only system tasks are left out. A line is a control line
when it contains ``if`` or ``case`` or one of the names valid, ready, state, stall, busy, full,
empty, start, last, first, lock, abort, grant and accept, and a data line otherwise. All candidates
go through ``shuf`` once, with a random source made from the seed, and the first 15 control and 15
data lines are taken. A later draw with the same seed adds rows only for the shortfall, continuing
in the same order, and skips every line that is or was in the table.

Each line gets one operator from the fixed list below, chosen among those that apply by the sum of
the character codes of ``file:line`` modulo their number. The first match on the line is replaced.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Old text
     - New text
   * - ``==``
     - ``!=``
   * - ``!=``
     - ``==``
   * - ``&&``
     - ``||``
   * - ``||``
     - ``&&``
   * - ``+`` between spaces
     - ``-``
   * - ``-`` between spaces
     - ``+``
   * - ``>=`` between spaces
     - ``>``
   * - ``>`` between spaces
     - ``>=``
   * - ``1'b1``
     - ``1'b0``
   * - ``1'b0``
     - ``1'b1``
   * - ``!`` before a name or parenthesis
     - removed
   * - ``~`` before a name or parenthesis
     - removed

Results
~~~~~~~

The first run of the 30 rows killed 22 and left 7 survivors. Row 3 was reported as a gone line
because the feed RTL had been edited above it after the draw, and the script then looked only at
the line number. The lookup by text was added, and the row was killed when it was run again. For the
survivors, two tests were added and the test column of their rows was changed to them:

* ``pcs_rx_framing`` sends, at 10G, 12 frames with an invalid sync header in a data block in their
  middle and 24 frames left open by a start block that follows their last data block. It checks
  that none of these arrives good, that every open frame ends with ``error``, that every other
  frame arrives once, good and unchanged, and the ERRORED_BLOCKS count. It kills rows 13 and 16.
* ``risk_host_collide`` trades one instrument per venue in nearly every group under position
  limits of 24, while the host sets that instrument's position every one to six cycles. Every
  verdict is checked against the reference model. It kills row 28.

Both tests pass on the RTL, and the pcs_rx and risk test lists still pass in full. The final run
of all 30 rows, after rows 1, 2, 6, 7, 10, 18, 20, 27 and 29 left the table with the 25G rewrite of
dzh_pcs_tx, row 23 left it when its line came to appear twice in dzh_ord_port, and rows 31 to 40
were drawn in their place, gave:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - Rows
   * - killed
     - 28
   * - survived, shown equivalent by eqy
     - 1 (row 19)
   * - survived, waived
     - 1 (row 11)
   * - does not build, line gone or time-out
     - 0

The equivalence proofs compare the unit module before and after the fault with eqy and its ``sat``
strategy. To repeat one, make the mutated copy with
``python3 scripts/mutants.py run --only <id>`` and run
``eqy -d build/eqy/mutant_<id> dv/eqy/mutant_<id>.eqy`` from the repository root.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Row
     - Unit
     - Why the fault stands
   * - 19
     - host
     - Equivalent. ``write_count`` is 2 bits wide in both builds, so a 3-bit cast gives the same
       value as the 5-bit one.
   * - 11
     - book
     - Waived. ``state_host_read_q`` is high without ``state_host_done`` only in the cycle after a
       reset cycle, when ``init_done`` is low and no answer is given. The fault then changes
       ``rdata`` without ``ack``, which the host engine ignores.

Rows 47 to 50 were drawn for the RS-FEC transmit files, which had no row, with
``python3 scripts/mutants.py draw --count 40 --units pcs_tx --files dzh_pcs_tx_fec.sv
dzh_pcs_tx_rs.sv``. The file filter is applied after the shuffle of the whole pool, so the order of
the draw is kept and only the lines of other files are skipped. All four lines fell in
dzh_pcs_tx_fec.sv. The first test of the pcs_tx list runs without FEC, so their test column names
an FEC test. Rows 49 and 50 are killed by ``pcs_tx_fec``, and row 48 by
``pcs_tx_fec_marker_sweep``, in which a start block then waits up to 12 cycles against the 10 that
the specification allows. Row 47 survives. ``pcs_tx_fec``, ``pcs_tx_fec_marker_sweep``,
``pcs_tx_fec_lengths`` and ``pcs_tx_fec_host`` print the same figures with the fault as without
it. It is waived by argument, not by a proof. The fault changes the room table only at slots that
send a group, and there fewer than 80 bits are held, because block b is loaded in the word that
carries its bit 0. ``sending`` is then set, so ``start_pos``, the only user of the room, is not
read. An eqy run with the ``sat`` strategy on dzh_pcs_tx_fec was stopped after 10 minutes with 48
partitions proved and most still to go.

Row 50 changed ``1'b0`` at the end of one return of the transcoder function, a line that appears
four times in dzh_pcs_tx_fec.sv. The port added for the TX mode change moved it from line 101 to
102, so the script found it neither by number nor by text, and it left the table as a gone line.
The draw skipped only the line numbers of earlier rows, so a moved line could be drawn a second
time. It now also skips every line whose text is the old text of a row of the same file. The same
command then drew row 51, which weakens ``sending`` in dzh_pcs_tx_fec.sv, and its test column names
``pcs_tx_fec`` for the reason above. ``python3 scripts/mutants.py run --only 47 48 49 51`` killed
rows 48, 49 and 51 (row 51 by the bound checker assertion ``a_no_group_with_marker``) and row 47
survived as before. The other 36 rows come from one ``make mutants`` run of the same RTL, in
which rows 11 and 19 survived and every other row was killed. That run had no reedsolo installed,
so its results for rows 47 to 49 were discarded for the run above. Of the 40 rows, 37 are killed,
rows 11 and 47 are waived and row 19 is shown equivalent.

Coverage
--------

``make test`` builds every testbench with Verilator's line coverage and user coverage
(``--coverage-line --coverage-user``). The configuration file ``dv/coverage/dzh_cov.vlt`` turns
coverage off for every file under ``dv``, so only the RTL is instrumented, while the covergroups
of the top-level testbench are kept. Each test writes ``coverage.dat`` and ``result.json`` to
``build/tests/run/<test>``. The result holds the test line, the outcome and a digest of every
file under ``rtl`` and ``dv`` (the test lists and the exclusion list left out). A test that
stops on ``$fatal`` or ``$stop`` still writes its data, because ``dv/coverage/dzh_cov_exit.cpp``
replaces Verilator's ``vl_stop`` with one that writes the data first.

``make coverage`` runs ``scripts/coverage.py``, which builds nothing. It merges the data of every
test in ``dv/lists/*.tests`` with ``verilator_coverage``, prints the report and writes it to
``build/coverage/report.md``. The data of a failing test that is listed as a known issue is
merged, and the report names it. The target fails when any of the following holds:

* a test has no data, or its data was written by another test line, by a build without
  coverage, or before the last change to the sources,
* a test failed and is not a known issue,
* a line of the merged data cannot be parsed, or a coverage point is of an unknown kind,
* line or branch coverage of the RTL is below 90 %,
* a covergroup bin is neither hit nor excluded.

Measures
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Measure
     - Definition
   * - Line
     - A source line under ``rtl`` that belongs to a statement block of a line coverage point.
       It is hit when any instance of its module executed it in any test on either build.
   * - Branch
     - Each arm of an ``if`` (an absent ``else`` included), of a conditional operator and each
       case item, counted once per source position and hit when any instance took it.
   * - Bin
     - A bin or cross bin of a covergroup in ``dv/top/dzh_top_cov.sv``, read from the merged
       data because ``get_coverage()`` returns zero in Verilator 5.052.

Code that neither build elaborates has no coverage points, and a generate branch that one build
elaborates is counted once, from that build. Toggle coverage is not measured.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with four tab-separated fields: kind,
target, pattern and reason. For code the target is a file pattern under ``rtl`` and the pattern is
a regular expression matched against the source line of each coverage point, or ``*`` for the
whole file. For a bin the target is the bin's name, as ``reject_cg.reason_cp.no_state``. The
report lists every rule with the number of points it removed.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Allowed for
   * - ``assertion``
     - Code that only feeds an assertion.
   * - ``checker``
     - Checker modules (``*_chk.sv``) and bind files.
   * - ``generate``
     - A generate branch that no build uses.
   * - ``unreachable``
     - A defensive default that cannot be reached. The reason must say why.
   * - ``bin``
     - A covergroup bin that cannot be reached from the ports. The reason must say why.

Code is never excluded only because no test reaches it.

Top-level cover points
~~~~~~~~~~~~~~~~~~~~~~

``dzh_top_cov`` is bound into ``dzh_top_tb`` and samples the cover points of the top-level test
plan. It reads the host streams at the ports, the RX BFMs, and design signals by hierarchical
reference where nothing at the ports shows the case.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Covergroup
     - Bins
     - Sampled from
   * - ``reject_cg``
     - Every reject reason from ``REJ_QTY`` to ``REJ_NO_STATE``.
     - The first beat of every record on the reject stream.
   * - ``ab_cg``
     - Duplicate, head covering the expected number, wait above it, packet ended before its
       header, waiting packet dropped on a bad FCS, packet dropped on admission, release because
       the other line passed, because it was down and empty, by the hold and by a full line, both
       lines waiting, gap event and tainted event.
     - The line heads at ``u_arb`` and the admission drop of each line of every venue, and the
       event stream for gaps and tainted ranges.
   * - ``abort_cg``
     - Position of the last FCS byte in its block (T0 to T7) crossed with the order port rate.
     - Every aborted frame end of an order port, with the position taken from the frame length
       as (max(L, 60) + 4) mod 8.
   * - ``rate_cg``
     - The trigger port rate crossed with the order port rate.
     - Every order start on an order port.
   * - ``full_cg``
     - A full session queue and a full order log.
     - The queue and log room of ``dzh_risk``.
   * - ``reset_cg``
     - ``core_rst``, ``rx_rst`` of a feed port and ``rx_rst`` of an order port.
     - The rising edge of each reset while some RX BFM sends a frame or has frames queued.

Cost
~~~~

The cost of the instrumentation was measured with ``scripts/run_tests.py --jobs 2`` on a subset,
with and without ``--coverage``, each a full build, while other jobs kept the
8-core machine at a load of about 25. The figures are therefore rough, and CPU seconds (user and
system, from ``/usr/bin/time``) are steadier than wall time.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Subset
     - Measure
     - Without coverage
     - With coverage
   * - ``book.tests`` and ``trig.tests`` as they were then, 19 tests on 2 builds
     - CPU time
     - 170 s
     - 224 s
   * - The same, builds
     - Wall time
     - 193 s
     - 286 s
   * - The same, test runs summed
     - Wall time
     - 29 s
     - 25 s
   * - Top-level testbench, small build
     - Build wall time
     - 518 s
     - 558 s
   * - ``top_main_path``
     - Run wall time
     - 3 s
     - 7 s

The coverage setup function of the top-level testbench has one line per coverage point, some
25,000 in the large build. With that file at ``-O1`` the small build took 1,291 s of wall time, so
``scripts/run_tests.py`` compiles any file whose setup function is longer than 2,000 lines at
``-O0``, as it does for the long testbench functions. A full ``make test`` without coverage was
not run, so the cost of coverage over the whole suite is not known. The time of a full
``make test`` with coverage is given in the README (Measured results, CI on two cores).

Results
~~~~~~~

``make coverage`` after the complete ``make test`` of the last clean-clone CI run (276 passed, none
failed, 11 known) reports 98.4 % of the RTL's lines
(3,029 of 3,078) and 96.9 % of its branches (1,880 of 1,940), with 66 of 68 cover point bins
hit. ``ab_cg.case_cp.admit_drop`` is a known issue in
``dv/coverage/bins.known`` and ``reject_cg.reason_cp.no_state`` is excluded as unreachable.
