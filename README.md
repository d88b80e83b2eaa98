# Dezhou-T2T

Dezhou-T2T is a cut-through tick-to-trade block in SystemVerilog. It takes the SerDes words of four
feed ports and two order ports (10GBASE-R or 25GBASE-R), decodes market data
while it arrives, looks up each instrument, evaluates rules, checks pre-trade risk and sends TCP
orders from per-session templates. The host sees AXI4-Lite registers and AXI4-Stream queues. The
design targets ASAP7 at 322.265625 MHz.

```
feed RX  -> pcs_rx -> mac_rx -> parse -> feed (A/B, decoder) -> book -> trig --+
order RX -> pcs_rx -> mac_rx -> parse ---------------------------+            |
                                  |                              v            v
                                  +-> host slow path      ord <-------- risk (both venues)
                                                           |
                                                           v
                                                        pcs_tx -> TX words
host AXI4-Lite / AXI4-Stream <-> host (CSR bus, table engine, queues);  ts beside every unit
```

Two builds ship from one top module, `dzh_t2t`: the large build (two venues, two order ports,
16,384 instruments and 1,024 rules per venue, 8 sessions, 80-bit SerDes words) and the small build
(one venue, one order port, 2,048 instruments, 256 rules, 2 sessions, 32-bit words).

## Release 1.0

This is release 1.0. Every feature of the requirements is built (see Features), and no known
issue corrupts data or hangs the block. The release checks gave the results below. CI ran on the
RTL of this release. The other runs predate a one-line fix of the slow-path row queue in
dzh_host_slow_port (Dezhou-T2T design review, row 37), which CI covers. Each miss is listed under
known issues with its figure and reason.

| Check | Result | Command |
|---|---|---|
| CI on a clean clone with an empty HOME | passed in 13.8 minutes on eight cores of an otherwise idle machine: lint and elab of both builds, 276 tests passed and none failed with 11 known, 98.4 % of lines and 96.9 % of branches, 66 of 68 bins, 19 proofs, 28 of 30 mutants killed with 1 shown equivalent and 1 waived | `bash .ci/run` |
| Long runs | 26 passed: 10,000 triggers at every rate pairing, 20,000-frame line-rate runs, 20,000 packets with a lagging line, and the host frame tests at two more seeds and +-100 ppm | `make test-long` |
| Gate level, small build, fast mapping | `top_main_path` passes on the netlist, and every control output is known after reset from X | `make gate` |
| Synthesis, each unit timed alone | every unit but dzh_risk keeps the 300 ps margin (see dzh_risk timing margin); the whole design was first synthesized at once after the release (see Measured results) | `make synth-<unit>` |
| Layout through route at the slow and fast corners | dzh_ts, dzh_mac_rx, dzh_parse, dzh_pcs_rx and dzh_pcs_tx meet sign-off whole, and four blocks of the larger units meet it as blocks: the dzh_ord port block, the dzh_feed walker, the dzh_host event queue and the dzh_trig rule evaluator; the rest is a miss (Layout of every block under known issues gives the blocks that meet it on the current RTL) | `make pnr`, `make pnr-report` |

Work since the release adds the RS-FEC links in part (see Features and RS-FEC under known issues),
with the cancel of frames on a nonzero syndrome and its settle events, the RS-FEC transmit path, the
decision field copies that give dzh_risk its margin, the first timing of the whole large build and
more layout blocks. It also mends the faults of design review rows 43 to 46 (Dezhou-T2T design
review, Faults found after the release): a feed line record now keeps the verdict that comes with or
just before its packet's first beat, an abortable order aborted for a pending verdict is sent again
once its trigger is good, the RX clock crossings are timed, and an order start no longer waits
behind earlier orders whose trigger verdict is open. The table above gives the figures of the
release itself. The figures of the later work are under Measured results. The last clean-clone
`taskset -c 0,1 bash .ci/run` with an empty HOME, on 46fe816 on two cores while block synthesis and
a layout ran on the other six, passed in 74.0 minutes: lint and elab of both builds, `make test`
with 374 tests passed, none failed and 12 known, 97.2 % of lines and 97.0 % of branches with 66 of
68 bins hit, 20 proofs passed, and 40 mutant rows with 37 killed and 3 survivors that carry a
reason. The commits after it change only README and the documents, which CI does not run.

## Documents

| Document | Contents |
|---|---|
| Dezhou-T2T interface specification (`doc/interface.rst`) | Ports, registers, tables, record formats and ordering rules |
| Dezhou-T2T microarchitecture (`doc/architecture.rst`) | Units, pipelines and latency budget |
| Dezhou-T2T verification plan (`doc/verification.rst`) | Test plan, Murphi models and how to run everything |
| Dezhou-T2T design review (`doc/design_review.rst`) | Design review findings, fixes and the tests behind each |
| Synthesis and timing (`doc/synthesis.rst`) | Synthesis, timing, layout and gate-level flows and their results |
| `sw/dzh_regs.h` | C register header, generated with the register package from `regs/*.yaml` |

## Running

CI needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, ccache,
Python 3 with scapy, PyYAML and reedsolo 1.7.0 (the second Reed-Solomon implementation of the FEC tests), and tshark. `.ci/run` installs the packages and runs the same
targets as CI. `make model` needs rumur, the equivalence proofs of surviving mutants need eqy, and
`make synth`, `make pnr` and `make gate` need the OpenROAD flow for ASAP7 and Icarus Verilog.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench with line, branch and covergroup coverage, runs every test in `dv/lists/*.tests` and prints `N passed, N failed` |
| `make coverage` | Merges the coverage data of the last `make test` and prints the report (see Coverage in the verification plan) |
| `make lint` | Verilator `-Wall` and slang on both builds, and the generated register files up to date |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | The SymbiYosys proofs of `formal/` |
| `make test-long` | The tests of `dv/lists/long/*.tests`, too long for CI (outside CI) |
| `make model` | The Murphi models (outside CI) |
| `make mutants` | The planted test bugs of `dv/mutants.tsv`, each on a copy of the RTL |
| `make synth` | Synthesis and pre-placement timing (outside CI) |
| `make pnr`, `make pnr-check`, `make pnr-report` | Layout of every block of `syn/pnr_blocks.txt` with the OpenROAD flow, or of one block with `PNR_UNIT`, and the table of their sign-off figures; `make pnr-check` only checks that the list covers every unit instance (outside CI) |
| `make gate` | Gate-level runs of the small build (outside CI) |
| `make regs` | Regenerates the register package, the C header and the register tables |

`.ci/run` installs its packages while the Verilator and slang lint and the elaboration of both
builds run, then runs the register check, `make test`, `make coverage` beside `make formal`, and
`make mutants`, and prints the wall and CPU time of each. Every target but `make formal`, which
runs two proofs at a time unless JOBS is given, uses one job per core that the run is given
(`nproc`, which follows `taskset`), and the Verilator runs, C++ compiles and
simulations of `make test` share those jobs. Generated code that runs once is compiled at -O0, and
the small generated files are compiled a dozen to a translation unit. The testbench C++ is compiled
through ccache, with its cache in `build/ccache`, and each mutant starts from the testbench that
`make test` built and recompiles only the files its changed line alters. On two cores the whole
run ends within the 100 minutes aimed at (see CI on two cores under Measured results).

## Features

The features below are built and pass their tests, apart from the failing tests named under
known issues (10G back-to-back host frames and the test aims missed at some seeds).

- RX PCS at 10G and 25G: word gearbox, block lock, x^58 descrambler, byte-by-byte decode as each
  byte's last bit arrives, hi-BER and link fault monitors, an eight-entry clock-crossing FIFO with
  merging, idle deletion and the split of a 25G word that holds two frames.
- RX MAC with preamble and SFD check, a 16-byte-per-cycle CRC-32 whose verdict comes exactly two
  cycles after the terminate, runt, oversize and VLAN handling.
- Parser for Ethernet, one or two VLAN tags, IPv4 with options, checksum and fragments, UDP and TCP,
  with the multicast filter and a counter per drop reason.
- Feed unit with two 32 KiB line buffers and their packet records in RAM, A/B arbitration by
  sequence number (duplicates, gaps, hold, full line with a lead bound of 29,632 bytes, line down,
  tainted ranges), each message stamped with its packet's verdict state at acceptance, and a
  pipelined template decoder of 32 message types with eight field descriptors each, at one
  message start per cycle.
- Book with a two-choice hash lookup into four-way buckets and duplicated state banks with write
  buffers and forwarding, host table access within 40 cycles under any traffic, and rules
  evaluated with a fixed six-cycle delay after the last field they read, two decisions per venue
  per cycle, each carrying the product of its price and quantity.
- Risk gate with every check of the specification in two cycles, up to four decisions per cycle
  chained in trigger order, per-instrument banks of two copies so no decision waits for state,
  host adjustments and host frame reservations as pipeline slots, and a session hold after a host
  frame refusal.
- Order transmission with 16-byte TX beats, per-session queues and double-buffered templates,
  sequence and IPv4 ID allocation as soon as the previous frame can no longer be aborted (at
  25G, and after its end_commit at 10G),
  incremental checksums, ACK and window processing, host frames in session and raw mode from one
  shared single-port RAM with staging rows per port (a session
  host frame that names another order port is refused with REJ_WRONG_PORT and holds its session
  like every other refusal), the trigger verdict state carried with
  every order, the release of abortable orders from the predicted verdict time, the resend of
  an abortable order aborted for a pending verdict once its trigger is good (a trigger frame
  with bytes after its IPv4 datagram gets its verdict later than the release predicts), unconfirmed
  reports, and an order log with a backlog per port.
- TX MAC and PCS at 10G and 25G with padding, FCS, deficit idle count, 64B/66B encoding of up to
  two blocks per cycle, scrambler, 32-bit and 80-bit gearbox, the abort of the last FCS block with
  an idle block before the next start, and remote fault.
- Host interface with AXI4-Lite registers, a table engine with timeout, TX injection, and the order
  log, reject, feed event and slow-path queues.
- Time counter with fractional increment, atomic set and adjust, and RX and TX frame timestamps on
  slow-path frames and order log records.
- RS-FEC links at 25G in the large build (IEEE 802.3 Clause 108), set per port by CTRL.FEC. The
  receive side finds codeword alignment from the marker, turns the transcoded blocks back into
  64B/66B blocks as their bits arrive (one cycle more than without FEC), forms the syndrome of
  every codeword and decodes up to 7 symbol errors for the FEC counters and the high symbol error
  state. The transmit side transcodes, inserts the codeword marker and encodes RS(528,514) at 8
  symbols per cycle, and an abortable order on an FEC order port is released against the send of
  the transcoded block that holds its last FCS block.
- Cancel on RS-FEC receive. Data is used before its codeword is checked. The line stream carries
  codeword ends and syndrome checks through the RX FIFO, dzh_mac_rx gives the frames of an FEC port
  waiting verdicts, and one settle event per checked codeword settles every waiting frame of the
  port in one cycle, good or cancelled with VERDICT_CANCEL. The feed's packet records, dzh_ord's
  verdict table, pending orders and order port segments, and the host slow path apply it to the
  range, and an abortable order triggered from an FEC feed port is released against the settle
  of the codeword that holds its trigger frame's terminate. A cancelled frame is lost, because the
  corrected replay is not built (see RS-FEC receive without replay under known issues).

## Measured results

Every figure below was printed by the test named (a test of `make test`, selected with
`make test TESTS=<name>`, or of `make test-long`), by `make coverage`, `make formal`,
`make mutants` or `make model`, or by the synthesis, layout or gate-level command named.

| Measure | Result | Source |
|---|---|---|
| Latency at 10G, 10,000 random triggers, small build | min 21, max 23, spread 2 cycles (targets 28 and 3) | `top_latency_10g`, `make test-long` |
| Latency at 10G, 500 random triggers at +-100 ppm, large build | min 21, max 23, spread 2 cycles | `large_latency_10g_500`, `make test-long` |
| Latency at 25G/25G, 10G/25G and 25G/10G (feed/order), 100 random triggers each at -100 ppm | min 21 and max 21, 21, 22 cycles, spread 0, 0, 1 (targets 24, 24, 28 and 3) | `large25_latency_pairs_100`, `make test-long` |
| Latency with the key split over a 25G word holding a block tail and two more blocks | 21 to 23 cycles with a 25G and with a 10G order port | `large25_split_word` |
| Immediate orders beside a waiting abortable order on one order port | 21 to 22 cycles at 10G (21 to 23 at -100 ppm), 21 at 25G at 0 and +-100 ppm, 40 orders each (targets 28 and 24) | `abort_mixed`, `abort_mixed_p100`, `abort_mixed_m100` |
| Abortable release at the top level, trigger's last byte to the order's last FCS block on the wire | at least 18 cycles at 0 and +-100 ppm over every rate pairing, 21 on the small build, no pending-verdict abort | `abort_release`, `abort_release_p100`, `abort_release_m100`, `abort_release_small` |
| RX PCS, word to line beat | 4.00 to 5.00 core cycles at +-100 ppm, 4.00 to 6.95 at +-200 ppm | `pcs_rx_ppm_p100`, `pcs_rx_ppm_m100`, `pcs_rx_ppm_p200_tight`, `pcs_rx_ppm_m200_tight`, `pcs_rx_25g_ppm_p200_tight`, `pcs_rx_25g_ppm_m200` |
| RX side restarted mid-frame in the pcs_rx testbench, 8 cuts each by rx_rst and lock loss | every cut frame closed once with a bad verdict, every later frame good, once and in order, at 10G and 25G and +-100 ppm | `pcs_rx_restart_p100`, `pcs_rx_restart_m100`, `pcs_rx_25g_restart_p100`, `pcs_rx_25g_restart_m100` |
| Feed line cut mid-frame by lock loss and by rx_rst at the top level, +-100 ppm | one lock loss and 15 to 28 errored blocks for the lock loss, none for rx_rst, the cut packet tainted, one gap, trading resumes after relock, every order and reject as the model predicts | `top_restart_cut_p100`, `top_restart_cut_m100`, `large25_restart_cut` (`large25_restart_cut` in `make test-long`) |
| Order port rx_rst during an exchange ACK | 5 orders in flight leave whole, the cut ACK is not applied, the window rejects after relock are those the model predicts | `large_order_ack_reset` |
| RX PCS at 10G, small build, +200 ppm | 4.00 to 5.00 core cycles, 20 reads that merge two entries with bytes | `pcs_rx_small_merge` |
| Feed, payload beat to field | 3 cycles, no spread, at 10G, 25G and random beat sizes | `feed_latency_10g`, `feed_latency_25g`, `feed_latency_any` |
| Feed, 16-byte and back-to-back short messages | 16-byte messages at a fixed 3 cycles, 3 to 8 byte messages shown in order | `feed_walk_short`, `feed_walk_short_small` |
| Feed line capacity | released for a full line at the 20th 1,536-byte packet and the 926th one-row packet, not before | `feed_full_big_at`, `feed_full_big_over`, `feed_full_small_at`, `feed_full_small_over` |
| Rules, last field read to decision | 6 cycles, no spread, over more than 10,000 decisions | `trig_fixed_delay_10g`, `trig_fixed_delay_25g` |
| Risk, one bank under a 25G burst on both venues | 36,000 decisions, none rejected for state, write buffer peak 3 of 8 | `risk_bank_pressure` |
| Order start after risk on an idle port | the next cycle | `ord_latency`, `ord_latency_25g` |
| Abortable release against its formula | 64 cases over every rate pairing, each start in the predicted cycle, no pending-verdict abort | `ord_release` |
| Resend after a pending-verdict abort in the order unit | 24 orders whose trigger verdict or RS-FEC settle came after the release's aim, at 10G and 25G trigger and order ports: 24 pending-verdict aborts, 12 orders sent again whole with their sequence number and IPv4 ID, 12 dropped with their range returned, the held session's order and host frame started only after the resend or drop, another session's order not held; fails on the RTL before the resend | `ord_resend`, `ord_small_resend` |
| Immediate orders while earlier orders of their port wait for a trigger verdict, at the top level | three 1,458-byte frames with ten triggers 35 cycles apart at four seeds: 21 cycles at a 10G feed and 25G order port at 0 and +-100 ppm, 21 to 23 at 10G/10G, and 21 with nine triggers a frame at 25G/25G; 11 orders of one session while an abortable order of another waits to be sent again or dropped: 21 to 22 cycles (targets 24 and 28) | `dv/lists/top_start.tests` (`start_pending_*`, `start_resend_*`, `start_drop_*`) |
| Order starts with open trigger verdicts in the order unit | 16 and 12 orders started at an idle port while every verdict was held back, at 10G and 25G, each in its arrival cycle; 14 orders of another session behind an order waiting to be sent again, at every rate pairing | `ord_pending_starts`, `ord_resend_others` and their small-build versions |
| Trigger frames with 0 to 600 bytes after the IPv4 datagram at the top level | 40 orders per run on abortable sessions of both order ports, every order of a good trigger whole exactly once with its sequence number and IPv4 ID, resent 11 to 13 cycles after the trigger's last byte after 23 to 37 pending-verdict aborts per run (PENDING_ABORTS equal to the attempts), every order of a failed trigger kept from leaving with a valid FCS (8 and 14 failed triggers), and 10 session host frames leaving after the resent order before them, next in sequence; each fails on the RTL before the resend | `trailer_f10o25`, `trailer_f10o10`, `trailer_f25o25`, `trailer_bad_fcs`, `trailer_bad_fcs_f25o25`, `trailer_host_behind`, `trailer_small` |
| Feed packet whose verdict comes with its first payload beat | line A of both venues at 25G and +100 ppm, 8,000 64-byte frames per port: 0 and 7 packets of venues 0 and 1 in `admit_tainted` and 7 and 2 in `admit_above` had their first payload beat and verdict at the feed in one cycle, and every tainted event, gap event and decision came as the model predicts; before the fix 3 tainted events were lost in `admit_tainted` and both venues stopped decoding in `admit_above` (14,257 gap events missing) | `admit_tainted`, `admit_above` |
| Feed line records loaded in the cycle of their verdict, or a cycle after it | bad, held and settled one-beat packets at the head, through the record queue and through the record RAM, each as the testbench model predicts; each test fails on the line before the fix | `feed_first_verdict_bad`, `feed_first_verdict_hold`, `feed_first_settle`, `feed_first_verdict_early` |
| TX PCS, first beat taken to start block commit | 2 to 4 cycles at 10G, 2 cycles at 25G | `pcs_tx_unit` |
| Order delayed by a host frame | at most 72 cycles against a longest host frame of 77 cycles | `ord_host_delay` |
| Order delayed by 256-byte host frames at the top level | at most 70 cycles at 10G (bound 73), 29 cycles at 25G (bound 29) | `large25_host_frames_o10`, `large25_host_frames_o25`, `make test-long` |
| Raw host frames on all six TX ports at once, 1 to 256 bytes, two in five at a multiple of 64 bytes or one past it | 448 frames per port at 25G and at 10G, every byte checked on the wire, none lost, doubled, aborted or underrun, up to 3 ports sending at once at 25G | `host_frames_all_ports_25g`, `host_frames_all_ports_10g` |
| Latency with a 25G FEC feed port, 100 random triggers at SPACING 64 | 22 cycles with a 25G order port (21 without FEC), 22 to 24 with a 10G order port (21 to 23 without), spread 0 and 2 (targets: 2 above the same pairing, spread 3) | `fec_latency_feed` |
| Latency with a 25G FEC order port, 100 random triggers at SPACING 64 | 23 to 26 cycles, spread 3, with a 25G and with a 10G feed port (21 without FEC; targets 30 and 7) | `fec_latency_order` |
| Latency with a 25G FEC order port, 10,000 random triggers at SPACING 1,024 | 23 to 26 cycles, spread 3, with a 25G and with a 10G feed port, every order whole on the wire, over about 15,850 codewords of each order port and so about 15 marker slots (targets 30 and 7) | `fec_latency_order_f25o25_10k`, `fec_latency_order_f10o25_10k`, `make test-long` |
| RX PCS, word to line beat with FEC at 25G | 5.00 to 6.88 core cycles at +100 ppm and 5.00 to 6.94 at -100 ppm, against 4.01 to 5.98 and 4.00 to 5.78 without FEC, 300 frames each matched byte for byte | `pcs_rx_fec_frames_p100`, `pcs_rx_fec_frames_m100` |
| RS decoder | result 96 cycles after the syndrome, one codeword every 66 cycles, every result as reedsolo gives it over 2,300 codewords with 0 to 16 symbol errors | `fec_dec_*` |
| FEC counters under symbol errors | 21 corrected codewords with 51 symbols and 11 uncorrectable in the RX PCS testbench, 15 with 52 symbols and 9 uncorrectable at the top level, each as the model decoder counts | `pcs_rx_fec_errors`, `fec_symbol_errors` |
| TX PCS in FEC mode | 1,909 frames decoded and checked, 153 of them aborted, 920 codewords checked by reedsolo, first beat to start commit 4 to 10 cycles | `pcs_tx_fec` |
| Abort on an FEC order port | frames ending in T0 to T7 aborted with an error block 19 to 22 cycles after the trigger's last byte, an idle block before the next start, and the order queued behind leaving whole | `fec_abort_group` |
| Cancel and settle at the top level | 400 frames of 64 bytes in 76 codewords of a 25G FEC feed, up to 7 terminates in one codeword and 25 frames whose FCS ends a codeword, every abortable order whole; single parity and data symbol errors: 3 of 9 frames cancelled with their orders and ranges as the model predicts; errors that make a frame from idle or destroy a start on a feed and an order port: 2 cancelled on each, an ACK in a cancelled frame ignored; 13 of 32 frames cancelled under random errors with 11 corrected codewords and 4 uncorrectable; waiting frames cancelled at rx_rst and core_rst | `fec_settle_burst`, `fec_cancel_single`, `fec_start_errors`, `fec_cancel_counters`, `fec_cancel_reset` (`fec_cancel_reset` in `make test-long`) |
| Waiting verdicts and settle events in dzh_mac_rx | 1,325 waiting verdicts, 692 VERDICT_CANCEL, settles 943 good, 234 cancelled and 54 after a break of the codeword stream, CANCELLED 1,001, each as the testbench model predicts | `mac_rx_fec` |
| Codeword marks of the RX PCS | every codeword end and syndrome check against the testbench's codeword model at +100 and -200 ppm, the check at most 3 cycles after the codeword's last beat (limit 6) | `pcs_rx_fec_marks_p100`, `pcs_rx_fec_marks_m200` |
| Release on an FEC feed port | 204 abortable orders released in the cycle the testbench model gives, 23 cancels aborted in flight, PENDING_ABORTS 0 | `ord_settle_fec_release` |
| TX PCS in FEC mode, marker positions and lengths | SPACING 4 to 64 with all 18 marker-position bins on both ports (9,802 frames), SPACING 1,024 with 3 markers per port (10,561 frames), every length from 60 to 1,514 bytes (2,970 frames) and host-frame lengths (2,460 frames), each codeword checked against the model encoder | `pcs_tx_fec_marker_sweep`, `pcs_tx_fec_spacing1024`, `pcs_tx_fec_lengths`, `pcs_tx_fec_host` |
| Slow-path row queue (design review row 37) | 300 frames at 25G each followed five characters later by a runt of 1 to 5 bytes, every slow-path record matched; on a copy of the RTL with the fix reverted it fails with 11 wrong last rows | `host_slow_runt_25g` |
| Session host frames beside orders and raw frames, with window and wrong-port refusals, holds and exchange ACKs | 238 orders, 280 session frames sent, 72 refused, 27 releases and 22 ACKs at 25G/25G, and 246, 281, 72, 27 and 22 at 25G/10G, every frame and ACK as the model predicts | `host_frames_mixed_f25o25`, `host_frames_mixed_f25o10` (`host_frames_mixed_f25o10` in `make test-long`) |
| Frame start behind an order stamped good, at 25G | start block 0 cycles after the line time of the frame before, and 2 to 3 behind a pending order | `order_good_alloc_o25` |
| Orders whose trigger frame left the verdict table | an order queued while 77 frames of its trigger port ended, and two orders of a packet that waited while 70 packets of its line ended, leave whole | `verdict_queue_old`, `verdict_b_lead` |
| Large-build random trading, 500 frame slots | 399 orders and 694 rejects as the model predicts, every reject reason that the ports can produce for a decision reached (REJ_NO_STATE cannot be produced, see Prefetch under Risk gate in the interface specification) | `large_random` |
| Book table access under a key every cycle at 25G | at most 25 cycles against the bound of 40 | `book_host_traffic` |
| Book state writes under same-bank keys at more than one key per cycle | 654 and 632 writes (large, small), write buffer peak 4, longest table access 26 cycles (bound 40) | `book_host_pressure`, `book_host_pressure_small` |
| Order log, two 25G order ports back to back | a beat every cycle, no order start waits | `host_ord_log_rate` |
| Feed ports at 10G, 64-byte frames at minimum gap | 20,000 frames per port, none lost | `top_line_rate_64b_20k`, `make test-long` |
| Feed ports at 10G, 1,500-byte frames of 16-byte messages | 2,000 frames per port, none lost | `top_line_rate_1500b_2k`, `make test-long` |
| Feed unit at 25G line rate | 2,000 frames of 91 messages and 20,000 64-byte frames, none lost | `feed_rate_25g_big`, `feed_rate_25g_64b` |
| Feed unit at 25G with line B eight packets behind and losses on line A | 2,000 packets (3,907 frames), 62 waits with up to 10 packets held, 31 gaps, 179,179 messages shown once and in order, none dropped | `feed_lag_drain_25g` |
| Reject flood at 25G on both venues | 19,701 rejects (REJ_TOKENS 13,131, REJ_SESSION_KILL 6,570), about one per cycle, 18 records kept behind a stalled stream, 2,749 read and 16,952 counted lost, every gap reported, probe orders at 21 cycles | `large_reject_flood` |
| CSR and table requests in the unit testbenches | every request issued taken exactly once, counted by a monitor on each bus | every unit test of `make test` |
| Stream beats and SerDes words | every TX injection beat issued taken exactly once, every RX word sampled once at the rx_clk edge after it was generated, and every beat of the host and order unit stream sources taken once | every top-level test, `host_*`, `ord_*` |
| All four feed ports at 25G line rate, +-100 ppm | 500 64-byte and 50 1,498-byte frames per port, none lost | `large25_line_rate_short`, `make test-long` |
| Book, same-bank worst case at 25G | 200 frames, no stall, write buffer peak 2 | `book_same_bank` |
| Planted test bugs | 40 rows, 37 killed, 1 shown equivalent, 2 waived | `make mutants` |
| Code and cover point coverage over `make test` | 97.2 % of lines and 97.0 % of branches of the RTL (target 90 %), 66 of 68 cover point bins hit, one known issue and REJ_NO_STATE excluded as unreachable | `make coverage` |
| Formal proofs | 20 pass, none known: 16 unbounded, 3 bounded at 10 to 24 cycles and `rx_fifo_bmc` at 40 steps of the global clock, 180 s with 2 jobs beside the coverage merge in the last CI run | `make formal` |
| A/B arbitration and order port models | 861,586 and 2,095,138 states, no error, 4 s and 12 s of search on eight threads (the order port model with the resend of an order aborted for a pending verdict) | `make model` |
| CI on two cores, clean clone of 46fe816, empty HOME | passed in 74.0 minutes (4,439 s) with the other six cores of the machine running block synthesis and a layout: lint and elab 161 s, `make test` with coverage 3,711 s (testbenches built after 1,466 s), coverage beside the proofs 115 s, mutants 450 s; aim 100 minutes | `taskset -c 0,1 bash .ci/run` |
| Synthesis of the whole large build, slow corner, before placement, clean clone of f130e0a | passed: each of the 34 unit instances timed alone keeps the 300 ps margin, the lowest being dzh_ord at 361.5 ps, dzh_risk at 426.7 ps and dzh_feed at 601.3 ps; the whole design (2,499,230 cells and macros) meets the clock by 559.3 ps, on a path inside dzh_risk; the Gray pointers of all six receive ports held to half a period, with a skew of at most 18.6 ps; no failing path (Synthesis and timing, Whole design) | `make synth`: 2 hours 2 minutes on eight cores shared with three layouts |
| Crossings between the unit instances of the whole large build | 949.2 ps or more on every crossing: dzh_trig to dzh_risk 949.2 ps, dzh_book to dzh_trig 962.1 ps, dzh_parse to dzh_ord 1,002.0 ps, dzh_risk to dzh_ord 1,004.0 ps and dzh_parse to dzh_feed 1,140.3 ps | the same `make synth` run |
| RX clock crossings of dzh_pcs_rx, large build, slow corner, before placement | worst slack 1,722.5 ps on the data paths from `rx_clk` to `core_clk` (limit one core period, 29 levels from the FIFO storage), 1,397.8 ps on the Gray pointer paths (limit half a period), pointer skew 16.8 ps; the unit at 55,811 cells and 1,323.5 ps | `make synth-pcs_rx` |
| Layout of the small build's dzh_pcs_rx (10,167 cells) with the RX clock crossings timed | every net routed, no DRC violation, setup and hold slack 1,306.0 and 32.8 ps at WC, 1,479.3 and 30.4 ps at BC; crossing data paths 1,844.9 ps (`rx_clk` to `core_clk`) and 2,931.7 ps (back) at WC, pointer skew at most 62.3 ps at WC against a limit of 1,551.5 ps | `make pnr PNR_BUILD=small PNR_UNIT=g_port_0_u_pcs_rx`, `make pnr-report` |
| Gate-level small build (1,048,829 cells and macros, fast mapping) from X in Icarus, combinational cells as assigns of the ASAP7 TT RVT Liberty functions (checked against the ASAP7 TT Verilog models with 0, 1 and X inputs), TT SEQ flop model | every control output, tx_word and the AXI4-Lite responses known in each of the 2,000 cycles after reset | `make gate` (37.5 minutes on two cores, synthesis included) |
| Gate-level small build, the same netlist in Verilator with the same cell functions and the flops as registers | `top_main_path` passes (`gate_main_path`), Verilation peak 8.21 GB | the same command |
| Layout of dzh_ts (9,283 cells) through route | every net routed, no DRC violation, setup and hold slack 1,586.9 and 20.3 ps at WC, 2,073.8 and 27.1 ps at BC | `make pnr PNR_UNIT=u_ts_unit`, `make pnr-report` |
| Layout of dzh_mac_rx (13,844 cells) through route | every net routed, no DRC violation, setup and hold slack 1,245.1 and 37.9 ps at WC, 1,936.0 and 28.5 ps at BC | `syn/synth.py --instance dzh_t2t_g_port_0_u_mac_rx`, `make pnr PNR_UNIT=g_port_0_u_mac_rx`, `make pnr-report` |
| Layout of dzh_parse (30,850 cells) through route, on the RTL of release 1.0, which synthesizes to another netlist than the current RTL | every net routed, no DRC violation, setup and hold slack 345.5 and 33.9 ps at WC, 1,510.6 and 27.2 ps at BC | `make pnr PNR_UNIT=g_port_0_u_parser`, `make pnr-report` |
| Layout of dzh_pcs_rx (22,327 cells) through route, on the RTL of release 1.0 with the crossings untimed | every net routed, no DRC violation, setup and hold slack 1,191.6 and 21.7 ps at WC, 2,213.8 and 29.6 ps at BC | `make pnr PNR_UNIT=g_port_0_u_pcs_rx`, `make pnr-report` |
| Layout of dzh_pcs_tx (18,918 cells) through route, on the RTL of release 1.0, before RS-FEC | every net routed, no DRC violation, setup and hold slack 1,399.5 and 35.7 ps at WC, 1,648.7 and 31.0 ps at BC | `make pnr PNR_UNIT=g_port_0_u_pcs_tx`, `make pnr-report` |
| Layout of the dzh_ord port block `u_ord.g_port[0].u_port` (5,185 cells), standing for the four feed ports of dzh_ord | every net routed, no DRC violation, setup and hold slack 561.5 and 79.4 ps at WC, 1,222.4 and 40.7 ps at BC | `syn/synth.py --block 'dzh_ord_port$dzh_t2t.u_ord.g_port[0].u_port'`, `make pnr PNR_UNIT=u_ord_g_port_0_u_port`, `make pnr-report` |
| Layout of the dzh_feed walker block `u_feed.u_walk` (17,763 cells after layout), on the RTL before the settle path (the current walker, with its events registered, has 36,252 cells before placement and no layout that meets sign-off) | every net routed, no DRC violation, setup and hold slack 39.6 and 34.6 ps at WC, 1,029.0 and 28.6 ps at BC | `syn/synth.py --block 'dzh_feed_walk$dzh_t2t.g_venue[0].u_feed.u_walk'`, `make pnr PNR_UNIT=g_venue_0_u_feed_u_walk`, `make pnr-report` |
| Layout of the dzh_host event queue block `u_host.u_evt` (20,699 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,485.4 and 48.0 ps at WC, 1,692.6 and 29.4 ps at BC | `syn/synth.py --block 'dzh_host_evt$dzh_t2t.u_host.u_evt'`, `make pnr PNR_UNIT=u_host_u_evt`, `make pnr-report` |
| Layout of the dzh_trig rule evaluator block `u_trig.u_eval` (36,660 cells after layout, 10,536 of them hold buffers) | every net routed, no DRC violation, setup and hold slack 763.3 and 73.5 ps at WC, 1,816.4 and 26.2 ps at BC | `syn/synth.py --block 'dzh_trig_eval$dzh_t2t.g_venue[0].u_trig.u_eval'`, `make pnr PNR_UNIT=g_venue_0_u_trig_u_eval`, `make pnr-report` |
| Layout of the dzh_ord host TX injection block `u_ord.u_txi` (10,686 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,164.9 and 30.6 ps at WC, 1,542.3 and 27.5 ps at BC | `syn/synth.py --block 'dzh_ord_txi$dzh_t2t.u_ord.u_txi'`, `make pnr PNR_UNIT=u_ord_u_txi`, `make pnr-report` |
| Layout of the dzh_feed event queue block `u_feed.u_event_queue` (10,118 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,186.3 and 24.2 ps at WC, 1,555.7 and 28.3 ps at BC | `syn/synth.py --block 'dzh_feed_event_queue$dzh_t2t.g_venue[0].u_feed.u_event_queue'`, `make pnr PNR_UNIT=g_venue_0_u_feed_u_event_queue`, `make pnr-report` |
| Layout of the dzh_feed intake block `u_feed.u_intake` (7,450 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,442.6 and 24.3 ps at WC, 1,661.6 and 28.4 ps at BC | `syn/synth.py --block 'dzh_feed_intake$dzh_t2t.g_venue[0].u_feed.u_intake'`, `make pnr PNR_UNIT=g_venue_0_u_feed_u_intake`, `make pnr-report` |
| Layout of the dzh_feed arbiter block `u_feed.u_arb` (3,932 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,099.7 and 9.6 ps at WC, 1,508.1 and 29.7 ps at BC | `syn/synth.py --block 'dzh_feed_arb$dzh_t2t.g_venue[0].u_feed.u_arb'`, `make pnr PNR_UNIT=g_venue_0_u_feed_u_arb`, `make pnr-report` |
| Layout of the dzh_host table engine block `u_host.u_tbl` (8,924 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,186.5 and 15.2 ps at WC, 1,558.6 and 24.8 ps at BC | `syn/synth.py --block 'dzh_host_tbl$dzh_t2t.u_host.u_tbl'`, `make pnr PNR_UNIT=u_host_u_tbl`, `make pnr-report` |
| Layout of the dzh_host TX injection block `u_host.u_txi` (961 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,649.6 and 16.5 ps at WC, 1,763.9 and 36.1 ps at BC | `syn/synth.py --block 'dzh_host_txi$dzh_t2t.u_host.u_txi'`, `make pnr PNR_UNIT=u_host_u_txi`, `make pnr-report` |
| Layout of the dzh_host AXI4-Lite block `u_host.u_axil` (920 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,615.0 and 9.2 ps at WC, 1,755.3 and 33.2 ps at BC | `syn/synth.py --block 'dzh_host_axil$dzh_t2t.u_host.u_axil'`, `make pnr PNR_UNIT=u_host_u_axil`, `make pnr-report` |
| Layout of the dzh_host order log block `u_host.u_log` with its buffer macro (4,137 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,422.4 and 21.3 ps at WC, 1,711.9 and 9.1 ps at BC | `syn/synth.py --block 'dzh_host_log$dzh_t2t.u_host.u_log'`, `make pnr PNR_UNIT=u_host_u_log`, `make pnr-report` |
| Layout of the dzh_host slow-path port block `u_host.u_slow.g_port[0].u_port` with its row macro (17,317 cells after layout) | every net routed, no DRC violation, setup and hold slack 1,415.4 and 43.3 ps at WC, 1,722.6 and 15.3 ps at BC | `syn/synth.py --block 'dzh_host_slow_port$dzh_t2t.u_host.u_slow.g_port[0].u_port'`, `make pnr PNR_UNIT=u_host_u_slow_g_port_0_u_port`, `make pnr-report` |
| Layout of the dzh_ord session queue block `u_ord.g_session[0].u_queue` (13,807 cells after layout), standing for the eight session queues, with the library's hold buffers allowed in the timing repair | every net routed, no DRC violation, setup and hold slack 1,085.8 and 31.7 ps at WC, 1,508.8 and 29.7 ps at BC; 60.5 minutes, 4,324 MB | `make pnr PNR_UNIT=u_ord_g_session_0_u_queue`, `make pnr-report` |
| Layout of the dzh_host rest block `u_host_rest`, the logic of dzh_host outside its blocks (17,034 cells after layout, 3,523 port bits) | every net routed, no DRC violation, setup and hold slack 1,410.1 and 33.3 ps at WC, 1,691.7 and 29.0 ps at BC; 99.6 minutes, 5,805 MB | `make pnr PNR_UNIT=u_host_rest`, `make pnr-report` |
| Layout of the dzh_book hash lookup block `u_book_unit.u_lookup` with its 24 table macros in columns (3,405 cells before layout) | misses sign-off: with the library's hold buffers allowed in the repair and a clock tree that gives each leaf the two macros facing each other across a channel, hold was met after the clock tree (1,657 hold buffers) and after global route, and detailed route left 769 violations after its first pass and was then stopped by the kernel for lack of memory at 9.5 GB beside other runs (see Layout of every block) | `syn/synth.py --block 'dzh_book_lookup$dzh_t2t.g_venue[0].u_book_unit.u_lookup'`, `make pnr PNR_UNIT=g_venue_0_u_book_unit_u_lookup` |
| Layout of the dzh_feed line buffer block `u_feed.u_line_a` with its seven macros placed by the flow (40,006 cells after layout), standing for the two lines of both venues, on the line RTL before the verdict fix of design review row 43 (no layout of the current RTL meets sign-off, see Layout of the dzh_feed line buffer block on the current RTL) | every net routed, no DRC violation, setup and hold slack 80.1 and 53.8 ps at WC, 991.7 and 17.4 ps at BC | `syn/synth.py --block 'dzh_feed_line$dzh_t2t.g_venue[0].u_feed.u_line_a'`, `make pnr PNR_UNIT=g_venue_0_u_feed_u_line_a`, `make pnr-report` |

The longer runs of `make test-long` below were made on this release's final RTL. All 10
passed, in 48 minutes with four jobs, builds included. The 16 host frame runs at seeds 2 and 3
were made later on the same RTL and passed, in 17 minutes with two jobs, build included.

| Measure (`make test-long`) | Result | Source |
|---|---|---|
| Latency, 25G feed and order ports, 10,000 random triggers at +-100 ppm | min 21, max 22, spread 1 cycle (targets 24 and 3) | `large25_latency_f25o25` |
| Latency, 25G feed and 10G order port, 10,000 random triggers at +100 and at -100 ppm | min 21, max 23, spread 2 cycles (targets 28 and 3) | `large25_latency_f25o10`, `large25_latency_f25o10_slow` |
| Latency, 10G feed and 25G order port, 10,000 random triggers | min 20, max 21, spread 1 cycle (targets 24 and 3) | `large25_latency_f10o25` |
| Latency, 10G feed and order ports, 10,000 random triggers at +-100 ppm, large build | min 20, max 23, spread 3 cycles, at the limit (targets 28 and 3) | `large_latency_10g` |
| Latency, 25G feed and 10G order port, frames five characters apart, 1,000 pairs | min 21, max 24, spread 3 cycles, at the limit | `large25_backlog_f25o10_1000` |
| Feed ports at 10G, 1,500-byte frames of 16-byte messages, +-100 ppm | 20,000 frames per port, none lost | `top_line_rate_1500b_20k` |
| All four feed ports at 25G line rate, +-100 ppm | 20,000 frames of 64 bytes and 20,000 of 1,498 bytes with 90 messages per port, none lost | `large25_line_rate_64b_20k`, `large25_line_rate_1500b_20k` |
| Feed unit at 25G with line B lagging, 20,000 packets | 39,063 frames, 1,791,608 messages, 625 waits with up to 10 packets held, 312 gaps, none dropped | `feed_lag_drain_25g_20k` |
| Raw host frames on all six TX ports at once at seeds 2 and 3, every RX clock at +100 and at -100 ppm | 448 frames per port at 25G and at 10G, every byte checked on the wire, none lost, doubled, aborted or underrun, every port with both buffers full for 3 to 178 stall cycles, up to 4 ports sending at once at 25G. The RX ports are idle in this test and `tx_word` is clocked by `core_clk`, so the two offsets of one seed give the same figures | `host_frames_all_ports_25g_seed2_p100`, `host_frames_all_ports_25g_seed2_m100`, `host_frames_all_ports_25g_seed3_p100`, `host_frames_all_ports_25g_seed3_m100`, `host_frames_all_ports_10g_seed2_p100`, `host_frames_all_ports_10g_seed2_m100`, `host_frames_all_ports_10g_seed3_p100`, `host_frames_all_ports_10g_seed3_m100` |
| Session host frames beside orders and raw frames at seeds 2 and 3, every RX clock at +100 and at -100 ppm | 220 to 255 orders, 276 to 281 session frames sent, 54 to 78 refused (43 to 61 REJ_WINDOW, 8 to 22 REJ_WRONG_PORT), 23 to 29 releases and 18 to 20 ACKs per run at 25G/25G and 25G/10G, every frame and ACK as the model predicts | `host_frames_mixed_f25o25_seed2_p100`, `host_frames_mixed_f25o25_seed2_m100`, `host_frames_mixed_f25o25_seed3_p100`, `host_frames_mixed_f25o25_seed3_m100`, `host_frames_mixed_f25o10_seed2_p100`, `host_frames_mixed_f25o10_seed2_m100`, `host_frames_mixed_f25o10_seed3_p100`, `host_frames_mixed_f25o10_seed3_m100` |

## Known issues

Each line gives the issue and its reason. Failing tests are listed in `dv/lists/*.known`, so
`make test` reports them without failing.

| Issue | Reason |
|---|---|
| dzh_risk timing margin | `make synth-risk` now meets the clock by 359.4 ps, 59.4 ps above the 300 ps margin, with the decision fields in 12 copies (Synthesis and timing, Results). ABC still buffers one tag copy bit with 12 BUFx2 cells, and this figure has moved by more than 100 ps with unrelated changes before, so the margin is thin. In the whole run of `make synth` on the current RTL it meets the clock by 426.7 ps when timed alone and by 559.3 ps between its own flops, with 949.2 ps on the path from the decision copies of dzh_trig. |
| dzh_ord size | 531,084 cells and 409.7 ps when timed alone (`make synth-ord`). The settle events of the RS-FEC ports took it from 397,441 to 478,001 cells, mostly for the range check of a settle on each of the 256 verdict table entries, the resend of orders aborted for a pending verdict to 500,732, and the log hold of LOG_ORDERS entries per order port to 531,084. `risk.tx_start` is driven combinationally from `risk.order` over 30 levels, because a bypassing order starts in its arrival cycle. The loop through dzh_risk meets the clock by 1,697.7 ps in the large link of dzh_trig, dzh_risk and dzh_ord, and by 1,585.1 ps in the whole run of `make synth`, where dzh_ord timed alone gave 466.8 ps. |
| Whole-design synthesis | `make synth` times the whole large build, but takes about two hours on two cores, so it is run by hand and not in CI. Its crossing search follows the nets that one instance drives into another, so it finds no crossing from dzh_pcs_rx to dzh_ts, whose `rx_sof` taps are formed by six AND cells at the top level. Those paths are covered by the timing of the whole design, whose worst path has 559.3 ps, and a separate OpenSTA search through the six cells gave 2,878.9 ps or more. |
| Cover points not hit | A packet dropped on arrival for a full line at the top level is shown by the feed unit tests only, because the reference model releases a full line at once and cannot predict how fast the decoder drains it (`dv/coverage/bins.known`). REJ_NO_STATE is excluded as unreachable from the ports (`dv/coverage/exclusions.tsv`, with the argument in the risk part of the specification and `risk_prefetch_prove`). |
| 10G back-to-back host frames | At 10G the next frame of an order port starts only after the previous frame's end_commit, because pcs_tx still holds up to 19 cycles of line time when the last beat is taken, and an earlier choice made an order wait for two host frames (`large25_host_frames_o10`, 91 cycles against 73). Back-to-back host frames therefore start 1 to 2 cycles after the line time of the frame before, and `order_host_b2b_o10` fails its bound of 0 (`dv/lists/top_25g.known`). |
| Test aims at seeds of the sweep | A sweep of 66 random tests over seeds 2 to 59 (2,138 runs, outside `make test`) had found seeds at which a test missed its own aim while every checked value matched the model. The stimulus of `book_host_traffic`, `book_host_traffic_small`, `large_random` and `host_tbl_timeout` was changed, not their checks, and their `_seed<N>` runs now pass and left the known lists (those of `large_random` are in `make test-long`, the others in `make test`). Beyond `make test` the new stimulus was run at seeds 1 to 12 for the book and host tests and at seeds 1, 2 and 7 for `large_random` only. `large_random_seed18` took 916 s on the loaded machine, just over the 900 s limit of `make test`, and passed with a longer limit. |
| Abortable release at the top level | The arrival cycle and rx_bytes are not visible at the ports, so `abort_release` accepts a start from one cycle before to three cycles after the range that the release formula gives over the possible arrival cycles and TX gearbox waits (one cycle of clock crossing each way and up to two of rx_bytes latency), not the exact cycle. The exact cycle is checked by `ord_release` in the order unit testbench. The start after an abort follows exactly one idle block only at 10G at the top level. The 25G case, where the error block and the next block share a word, is tested in the pcs_tx unit testbench only. |
| Verdict table depth | A pending order is stamped from the last 64 verdicts of its trigger port when its queue entry is written, and later broadcasts update it. A verdict broadcast more than 64 frames of its port before the queue write would not be found, so the order would keep VSTATE_PENDING: an abortable order would be aborted at its release, and an immediate order's log records would wait for a verdict that has already passed. The interface specification (Trigger verdict state) places this beyond the decision pipeline, because 64 frames last over 500 cycles even at 25G. No test reaches it, and no proof covers the bound. |
| Book host access and latency | A host table access that has waited 16 cycles holds the feed until it is served, so triggers of that venue can be delayed by about 20 cycles while host writes run. Under keys of one bank a state write is granted only with room in the bank's write buffer, so there it usually waits for that hold (`book_host_pressure`). |
| Rate after core reset | The RATE bit of each RX PCS resets to 10G with core_rst, as its register table states, so a 25G port is out of lock after a core reset until the host sets the rate again. |
| Latency spread at its limit | With a 25G feed and a 10G order port, frames five characters apart give a spread of exactly 3 cycles (21 to 24), the limit, because the FIFO backlog and the clock crossing can add (a wait that begins inside a 25G frame lasts until two entries can be merged, as the RX PCS latency section states), and 10,000 triggers at 10G at +-100 ppm on the large build give 20 to 23, also 3. The backlog term in dzh_pcs_rx has not been removed. |
| Layout of every block | Plain `make pnr` lays out the 76 blocks of `syn/pnr_blocks.txt` and fails, because most of them have no layout that meets sign-off. The list covers every cell of the 34 unit instances of the large build (`make pnr-check`), and only the six AND cells of the top level that form the `rx_sof` taps of dzh_ts lie outside every block. A unit of up to 40,000 cells is laid out whole (dzh_ts, and dzh_mac_rx, dzh_parse and dzh_pcs_tx for each port), and a larger one as submodule blocks and a rest block that holds the logic left when those children are cut out (Synthesis and timing, Layout blocks). One block stands for several instances only where they differ in no parameter and no tie-off, for example the four feed ports of dzh_ord, so the per-port units, the slow-path ports of dzh_host, the walker, table and rest of each dzh_feed and the four dzh_risk banks of a venue each have their own block. Sixteen blocks meet sign-off on the netlist of the current RTL: dzh_ts, dzh_mac_rx of port 0, the dzh_ord feed port block, session queue and host TX injection, the dzh_feed event queue, intake and arbiter, the dzh_trig rule evaluator of venue 0, and the dzh_host event queue, table engine, TX injection, AXI4-Lite, order log, slow-path port 0 and rest block (Measured results). These miss it: the dzh_feed walker of venue 0, whose outputs are now registered (36,252 cells), met setup and hold after global route at 30 % utilisation with its pins four tracks apart, and its detailed route was stopped by the kernel for lack of memory at 14.8 GB during the first optimization pass, with 10,394 violations after the first pass (two earlier runs of this session: at one-track pin spacing the global route overflowed beside the pins, and the RTL before the output registers missed setup by 26.1 ps after the repair at global route); the dzh_parse block of order port 4 (21,846 cells after layout) has every net routed and setup and hold slack of 345.3 and 20.1 ps at WC and 1,485.4 and 25.1 ps at BC, but 2 DRC violations; the dzh_book hash lookup met the clock tree stage with the library's hold buffers and its detailed route was stopped by the kernel for lack of memory at 9.5 GB beside other runs; the dzh_book bank and dzh_risk bank 0 met setup and hold after global route with the library's hold buffers and a clock tree that gives each leaf the two macros facing each other across a channel, and their detailed route has not been run; and the dzh_feed line buffer block (see Layout of the dzh_feed line buffer block on the current RTL). The other blocks have not been laid out on the current RTL: the FEC decoder block and the six rest blocks of dzh_pcs_rx, dzh_mac_rx of ports 1 to 5, dzh_parse of ports 0 to 3 and 5 (port 0 only on the RTL of release 1.0), dzh_pcs_tx of every port (39,531 to 39,701 cells, laid out only before RS-FEC), the dzh_feed extractor, the dzh_feed tables (66,084 cells, over 40,000 with no submodule), the walker of venue 1 and the rest blocks of dzh_feed, dzh_book and dzh_trig, the dzh_trig rule evaluator of venue 1, dzh_risk banks 1 to 3, its instrument, check and unit rest blocks and its session block, the dzh_ord order port block, session table, verdict table, templates, order log, host frame store (over 40,000 cells) and rest block, and the dzh_host reject queue and slow-path ports 1 to 5. A block sees its neighbours only through the port delays, so paths between blocks are signed off only by `make synth`, before placement. |
| Session port fields | Nothing in hardware checks that the PORT fields of a session's TBL_SESSION and TBL_RISK_SESSION entries agree. The specification makes it a requirement on the host. |
| Testbench drive timing | The AXI4-Lite BFM and the `send` task of the dzh_mac_rx testbench are safe from the Verilator ordering of nonblocking writes in inlined tasks only while no two writes of one signal share a time step, which holds for every test now. The stream and SerDes word counts catch a lost or doubled transfer there, while on AXI4-Lite only the BFM's handshake timeout would. |
| RS-FEC receive without replay | Frames that touch a codeword with a nonzero syndrome are cancelled, but the reader's rewind and corrected replay are not in the RTL, so a cancelled frame is lost even when the decoder could correct it, and a frame whose start block an error destroyed is lost without a cancel. The interface specification (RS-FEC links, Codeword buffer and replay) gives the design. Of its registers only CORRECT.BYPASS is in the RTL, where it is held and read back but has no effect because there is no rewind, and REWINDS, BEHIND and OVERRUNS read as zero. The FIFO entries are not yet 16 bytes. Of it only the codeword buffer, `dzh_fec_buf` (1,024 words in rows of four in `dzh_ram_sp`), is written, with its bound checker and the proof `fec_buf_prove` of its read point and data in `make formal`. Nothing instantiates it yet, so it is in neither build's file list. A reader was written and integrated, but it lost four blocks after the start of some frames behind a corrected codeword, left bytes outside a frame after an uncorrectable codeword and returned to the fast path 7,713 and 9,688 cycles after one rewind among 64-byte and 1,500-byte frames, against the target of 2,000, so it was not merged. The replay tests of the top level (`fec_replay_*`, 11 tests) and the model that predicts the rewind and replay are in `make test`, and ten of them fail and are listed in `dv/lists/top_fec.known`. `fec_replay_resets` passes only because nothing replays. The cancel tests and `fec_symbol_errors` set CORRECT.BYPASS, so they keep checking the cancel without a replay once it is built. Review rows 40 and 41 (Dezhou-T2T design review, Review of the RS-FEC links) are therefore open, and the plan's target of no frame lost at the MAC to a correctable codeword is not met. dzh_feed keeps 16 settle slots per line for records written to its record RAM while waiting, about 10 being the most that a 25G port can have waiting, and treats a record that finds them full as cancelled. A bound checker assertion shows that no test fills them, and no test drives that case. |
| RS-FEC details taken from secondary sources | The codeword marker pattern, the transcoding of scrambled blocks with the restored nibble, the bit order of the symbols and the marker thresholds were taken from public application notes and are stated in the interface specification (RS-FEC links). They were not checked against the text of IEEE 802.3 Clauses 91 and 108, so a link partner that follows the standard may not interoperate. The testbench's own encoder and decoder follow the same statements, and reedsolo checks only the Reed-Solomon arithmetic. |
| RS-FEC tests that fail | `fec_mode_change`, listed in `dv/lists/top_fec.known`: an abortable order whose trigger the model judges good does not leave whole when CTRL.FEC is set on a feed port in mid-frame, and the traffic does not settle. It has not been traced. With the model that holds the frames of FEC ports for their settle it ran past the 900 s limit of `make test`, so its cycle watchdog was lowered from 600,000 to 100,000 cycles, and it now ends by the watchdog before the order errors show, and still fails. `pcs_tx_fec_mode_change` now passes, since the TX mode changes only after the idle block behind the last frame is sent and both paths restart their scrambler at all ones. |
| Errored blocks at an FEC relock | In `pcs_rx_fec_align_restart`, which clears and sets CTRL.FEC 24 times while the line keeps sending codewords, ERRORED_BLOCKS rose by 23, about one per relock, although the specification counts only invalid blocks received in lock. The test does not check that counter, and the cause has not been traced. |
| RS-FEC long runs and layout | Of the 10,000-trigger runs of `dv/lists/long/top_fec_long.tests` (`make test-long`), those with a 25G FEC order port gave the figures in Measured results. The FEC feed runs and line rate with 20,000 frames per port in FEC mode have not been run. With the RS-FEC receive path dzh_pcs_rx has 53,677 cells, over the size of one layout run here, and the layouts of dzh_pcs_rx and dzh_pcs_tx in Measured results were made on the RTL of release 1.0, before FEC. The FEC block of dzh_pcs_tx, `g_port[0].u_pcs_tx.g_fec.u_fec` (`syn/synth.py --block 'dzh_pcs_tx_fec$dzh_t2t.g_port[0].u_pcs_tx.g_fec.u_fec'`, 1,215.7 ps before placement), was taken into `make pnr PNR_UNIT=g_port_0_u_pcs_tx_g_fec_u_fec` on two cores and was still in detailed route after 90 minutes, so it has no layout figure yet. |
| RX BFM start prediction | For a runt of 1 or 2 bytes that lies whole in one 25G RX word behind another frame, the SerDes BFM predicts the start beat one cycle late, because it takes any end mark in the word as the end of one frame and the start of the next. `host_slow_runt_25g` takes that cycle off the expected RX timestamp of such runts, so the correction must go when the BFM is fixed. |
| Layout of the dzh_feed line buffer block on the current RTL | A miss after four layouts of `u_feed.u_line_a` with the verdict fix of design review row 43, so the layout figures of that block in Measured results are of the RTL before the fix. Three ran on the first RTL of the fix (33,949 cells, 642.8 ps before placement): one at 40 % utilisation stopped in detailed placement with nine upsized flops that found no legal site, and two at 35 % ended global route at -22.6 ps of setup slack at WC on the `payload` to `head.valid` path through hold buffers and were stopped in detailed route. The current RTL, which gives the head's count and end from the input byte count by small compares and applies the verdicts before the head select (33,162 cells, 788.7 ps before placement, `payload` to `head.valid` 914.8 ps against 681.0 ps), met setup and hold after global route at 35 % (0.01 ps of setup slack at WC after the repair, 0.42 ps of hold). Its detailed router left 13,471 violations after the first pass and was stopped by the kernel for lack of memory at 24.3 GB with two threads during the second pass, 65 minutes into detailed route. Best figure: 0.01 ps of setup slack at WC after global route, with detailed route unfinished. A run needs a machine with more than the 24 GB of this one (Synthesis and timing, Block layouts). |
| RX clock crossings in layout | The crossings are timed by the constraints, met by 1,722.5 ps before placement in the large build and met at sign-off in the layout of the small build's dzh_pcs_rx. The large build's dzh_pcs_rx (55,811 cells with RS-FEC) has not been laid out with them, because it is over the size that one layout run takes here. The whole-design `make synth` run in Measured results times them on all six receive ports. |
| Early verdict at the top level | A feed packet whose verdict comes one cycle before its first payload beat (a 12-byte payload in a merged 25G closing beat) is tested in the feed unit testbench only (`feed_first_verdict_early`). |
| Not run | `make gate GATE_ABC=speed`, because ABC with the speed script takes many hours on the small build, so the gate-level runs use the fast mapping. Plain `make pnr` as a whole, and the layouts listed as not run under Layout of every block. |
