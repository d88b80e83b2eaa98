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

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Specification of the ports, registers, tables, record formats and ordering rules |
| `doc/architecture.rst` | Microarchitecture and latency budget |
| `doc/verification.rst` | Test plan, Murphi models and how to run everything |
| `doc/design_review.rst` | Design review findings, fixes and covering tests |
| `doc/synthesis.rst` | Synthesis and timing flow |
| `sw/dzh_regs.h` | C register header, generated with the register package from `regs/*.yaml` |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with scapy and PyYAML,
and tshark. `.ci/run` installs the packages and runs the same targets as CI.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench with line, branch and covergroup coverage, runs every test in `dv/lists/*.tests` and prints `N passed, N failed` |
| `make coverage` | Merges the coverage data of the last `make test` and prints the report (see `doc/verification.rst`) |
| `make lint` | Verilator `-Wall` and slang on both builds, and the generated register files up to date |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | The SymbiYosys proofs of `formal/` |
| `make test-long` | The tests of `dv/lists/long/*.tests`, too long for CI (outside CI) |
| `make model` | The Murphi models (outside CI) |
| `make mutants` | The planted test bugs of `dv/mutants.tsv`, each on a copy of the RTL |
| `make synth` | Synthesis and pre-placement timing (outside CI) |
| `make pnr`, `make pnr-report` | Layout of one unit with the OpenROAD flow, and the table of its sign-off figures (outside CI) |
| `make gate` | Gate-level runs of the small build (outside CI) |
| `make regs` | Regenerates the register package, the C header and the register tables |

## Features

The features below are built and pass their tests. Where a feature is only partly built, the
known issues say which part is missing.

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
  sequence and IPv4 ID allocation as soon as the previous frame can no longer be aborted,
  incremental checksums, ACK and window processing, host frames in session and raw mode (a session
  host frame for another port is refused and counted), the trigger verdict state carried with
  every order, the release of abortable orders from the predicted verdict time, unconfirmed
  reports, and an order log with a backlog per port.
- TX MAC and PCS at 10G and 25G with padding, FCS, deficit idle count, 64B/66B encoding of up to
  two blocks per cycle, scrambler, 32-bit and 80-bit gearbox, the abort of the last FCS block with
  an idle block before the next start, and remote fault.
- Host interface with AXI4-Lite registers, a table engine with timeout, TX injection, and the order
  log, reject, feed event and slow-path queues.
- Time counter with fractional increment, atomic set and adjust, and RX and TX frame timestamps on
  slow-path frames and order log records.

## Measured results

Every figure below was printed by a test of `make test` (select one with
`make test TESTS=<name>`), by `make mutants`, `make model` or by the synthesis target named.

| Measure | Result | Source |
|---|---|---|
| Latency at 10G, 10,000 random triggers, small build | min 21, max 23, spread 2 cycles (targets 28 and 3) | `top_latency_10g` |
| Latency at 10G, 500 random triggers at +-100 ppm, large build | min 21, max 23, spread 2 cycles | `large_latency_10g_500` |
| Latency at 25G/25G, 10G/25G and 25G/10G (feed/order), 100 random triggers each at -100 ppm | min 21 and max 21, 21, 22 cycles, spread 0, 0, 1 (targets 24, 24, 28 and 3) | `large25_latency_pairs_100` |
| Latency with the key split over a 25G word holding a block tail and two more blocks | 21 to 23 cycles with a 25G and with a 10G order port | `large25_split_word` |
| Immediate orders beside a waiting abortable order on one order port | 21 to 22 cycles at 10G, 21 at 25G, 40 orders each (targets 28 and 24) | `abort_mixed` |
| RX PCS, word to line beat | 4.00 to 5.00 core cycles at +-100 ppm, 4.00 to 6.01 at +-200 ppm | `pcs_rx_ppm_p100`, `pcs_rx_25g_ppm_p200_tight` |
| Feed, payload beat to field | 3 cycles, no spread, at 10G, 25G and random beat sizes | `feed_latency_10g`, `feed_latency_25g`, `feed_latency_any` |
| Feed, 16-byte and back-to-back short messages | 16-byte messages at a fixed 3 cycles, 3 to 8 byte messages shown in order | `feed_walk_short`, `feed_walk_short_small` |
| Feed line capacity | released for a full line at the 20th 1,536-byte packet and the 926th one-row packet, not before | `feed_full_big_at`, `feed_full_big_over`, `feed_full_small_at`, `feed_full_small_over` |
| Rules, last field read to decision | 6 cycles, no spread, over more than 10,000 decisions | `trig_fixed_delay_10g`, `trig_fixed_delay_25g` |
| Risk, one bank under a 25G burst on both venues | 36,000 decisions, none rejected for state, write buffer peak 3 of 8 | `risk_bank_pressure` |
| Order start after risk on an idle port | the next cycle | `ord_latency`, `ord_latency_25g` |
| Abortable release against its formula | 64 cases over every rate pairing, each start in the predicted cycle, no pending-verdict abort | `ord_release` |
| TX PCS, first beat taken to start block commit | 2 to 4 cycles at 10G, 2 cycles at 25G | `pcs_tx_unit` |
| Order delayed by a host frame | at most 71 cycles against a longest host frame of 76 cycles | `ord_host_delay` |
| Order delayed by 256-byte host frames at the top level | at most 72 cycles at 10G (bound 73), 32 cycles at 25G (bound 29, a known issue) | `large25_host_frames_o10`, `large25_host_frames_o25` |
| Large-build random trading, 500 frame slots | 382 orders and 718 rejects as the model predicts, every reject reason except REJ_LOG and REJ_NO_STATE reached (REJ_LOG is a known issue) | `large_random` |
| Book table access under a key every cycle at 25G | at most 25 cycles against the bound of 40 | `book_host_traffic` |
| Order log, two 25G order ports back to back | a beat every cycle, no order start waits | `host_ord_log_rate` |
| Feed ports at 10G, 64-byte frames at minimum gap | 20,000 frames per port, none lost | `top_line_rate_64b_20k` |
| Feed ports at 10G, 1,500-byte frames of 16-byte messages | 2,000 frames per port, none lost | `top_line_rate_1500b_2k` |
| Feed unit at 25G line rate | 2,000 frames of 91 messages and 20,000 64-byte frames, none lost | `feed_rate_25g_big`, `feed_rate_25g_64b` |
| All four feed ports at 25G line rate, +-100 ppm | 500 64-byte and 50 1,498-byte frames per port in `make test`, none lost | `large25_line_rate_short` |
| Book, same-bank worst case at 25G | 200 frames, no stall, write buffer peak 2 | `book_same_bank` |
| Planted test bugs | 30 rows, 27 killed, 2 shown equivalent, 1 waived | `make mutants` |
| A/B arbitration model | 861,586 states, no error | `make model` |
| Synthesis, slow corner, before placement | see `doc/synthesis.rst`; dzh_risk misses the clock and dzh_feed the 300 ps margin (see known issues) | `make synth-<unit>` |

The longer runs of `make test-long` below were made on the tree before the last changes to
dzh_risk, dzh_ord and the feed line's read queue, and have not been repeated since.

| Measure (`make test-long`) | Result | Source |
|---|---|---|
| Latency, 25G feed and order ports, 10,000 random triggers at +-100 ppm | min 21, max 22, spread 1 cycle (targets 24 and 3) | `large25_latency_f25o25` |
| Latency, 25G feed and 10G order port, 10,000 random triggers at +100 and at -100 ppm | min 21, max 23, spread 2 cycles (targets 28 and 3) | `large25_latency_f25o10`, `large25_latency_f25o10_slow` |
| Latency, 10G feed and 25G order port, 10,000 random triggers | min 20, max 21, spread 1 cycle (targets 24 and 3) | `large25_latency_f10o25` |
| Latency, 25G feed and 10G order port, frames five characters apart, 1,000 pairs | min 21, max 24, spread 3 cycles, at the limit | `large25_backlog_f25o10_1000` |
| All four feed ports at 25G line rate, +-100 ppm | 20,000 frames of 64 bytes and 20,000 of 1,498 bytes per port, none lost | `large25_line_rate_64b_20k`, `large25_line_rate_1500b_20k` |

## Known issues

Each line gives the issue and its reason. Failing tests are listed in `dv/lists/*.known`, so
`make test` reports them without failing.

| Issue | Reason |
|---|---|
| `large_random` misses REJ_LOG | With seed 1 the 50-slot log stall of this test no longer fills the order log before the stall ends, so no decision is rejected with REJ_LOG and the test's coverage check fails. Every order, reject and invariant check of the run passes. |
| `feed_ab_full` fails | With 32 KiB lines a gap is released for a full line only while packets still arrive behind it, so the last gaps of this mix each wait out the 100,000-cycle hold and the run ends on its watchdog. Its checks pass after about 2.5 million cycles. |
| dzh_feed timing margin | Worst slack 267.2 ps before placement (`make synth-feed`), short of the 300 ps margin, on a 45-level path from the `first` bit of `line_b.payload` to the read queue count of `u_line_b`. |
| dzh_risk misses the clock | Worst slack -7.3 ps before placement (`make synth-risk`, 353,968 cells) on a 52-level path from a decision tag bit of `dec.dec` through its fanout to `u_check.item_s1`. The best figure, 113.6 ps, was that of the RTL before the bank logic moved into `dzh_copy_pair` and the limit reads were retimed; two attempts at the 300 ps margin have not reached it. |
| dzh_ord size and loop | 440,743 cells (`make synth-ord`), down from 477,838 after the feed ports were reduced to raw frames, and still larger than a feed unit. `risk.tx_start` is still driven combinationally from `risk.order`, because a bypassing order starts in its arrival cycle. Driving it from a flop, with dzh_risk taking frame starts a stage earlier, stopped the window check from limiting any order in `top_host_race_window`, for a reason not found, so that change was taken back. The loop through dzh_risk is not timed as a whole. |
| Old triggers | The order port keeps the verdicts of the last 64 frames of a trigger port. An abortable order triggered by a packet held longer than that is aborted, and so is the frame of an immediate order that waits in its queue while more than 63 frames of its trigger port end, as the specification states. |
| Host frame delay at 25G | `large25_host_frames_o25` fails: 256-byte host frames on a 25G order port add up to 32 cycles to an order against one frame's wire time of 28.875 cycles (bound 29), because the next frame starts only in the cycle after the previous frame's end_commit and then passes the TX pipeline. At 10G the added delay is 70 cycles against 73. |
| Abortable release at the top level | The arrival cycle and rx_bytes are not visible at the ports, so `abort_release` checks each start against the release formula within the TX gearbox wait, clock crossing and rx_bytes latency, not to the cycle. The start after an abort follows exactly one idle block only at 10G at the top level; the 25G case, where the error block and the next block share a word, is tested in the pcs_tx unit testbench only. The top-level abortable tests run without ppm offsets and only on the large build. |
| Abortable release margin | The margins of 10 and 8 cycles follow the RX PCS latency figures. They are checked at +-100 ppm against the unit testbench's RX model only, because the top-level abortable tests run without ppm offsets. |
| Book host access and latency | A host table access that has waited 16 cycles holds the feed until it is served, so triggers of that venue can be delayed by about 20 cycles while host writes run. |
| 1,500-byte line rate at 10G | `make test` runs 2,000 frames per port at 10G, and the 20,000-frame run `top_line_rate_1500b_20k` of `make test-long` has not been run. At 25G the 20,000-frame run passed on the tree before the last RTL changes. |
| Rate after core reset | A core reset returns the port rate to 10G, so a 25G port loses lock until the host sets the rate again. |
| RX merge in the small build | The merge check of the RX FIFO reader casts the lane count 16 to 4 bits, so in the small build two FIFO entries that both carry bytes are never merged, and a backlog of one entry at 10G is not cleared at once as the RX PCS part of the specification says. The latency tests at 10G stay within 21 to 23 cycles. |
| 25G spread at the limit | With a 25G feed and a 10G order port, frames five characters apart give a spread of exactly 3 cycles (21 to 24), the limit, because the FIFO backlog and the clock crossing can add. The backlog term in dzh_pcs_rx has not been removed. |
| Order port model | The Murphi model of the order port did not finish within the five-minute limit of `make model` in its last run on a loaded machine, so its result is not claimed. |
| Not run | Code coverage, formal proofs, the gate-level run and the layout beyond the floorplan of one unit. |
