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
| `make test` | Builds and runs every test in `dv/lists/*.tests` and prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on both builds, and the generated register files up to date |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make test-long` | The tests of `dv/lists/long/*.tests`, too long for CI (outside CI) |
| `make model` | The Murphi models (outside CI) |
| `make mutants` | The planted test bugs of `dv/mutants.tsv`, each on a copy of the RTL |
| `make synth` | Synthesis and pre-placement timing (outside CI) |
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
  tainted ranges) and a pipelined template decoder of 32 message types with eight field
  descriptors each, at one message start per cycle.
- Book with a two-choice hash lookup into four-way buckets and duplicated state banks with write
  buffers and forwarding, host table access within 40 cycles under any traffic, and rules evaluated with a fixed six-cycle delay after the last field
  they read, two decisions per venue per cycle.
- Risk gate with every check of the specification in two cycles, up to four decisions per cycle
  chained in trigger order, per-instrument banks of two copies so no decision waits for state,
  host adjustments and host frame reservations as pipeline slots, and a session hold after a host
  frame refusal.
- Order transmission with 16-byte TX beats, per-session queues and double-buffered templates,
  sequence and IPv4 ID allocation after the previous frame's commit, incremental checksums, ACK
  and window processing, host frames in session and raw mode, the release of abortable orders
  from the predicted verdict time, unconfirmed reports, and an order log with a backlog per port.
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
| RX PCS, word to line beat | 4.00 to 5.00 core cycles at +-100 ppm, 4.00 to 6.01 at +-200 ppm | `pcs_rx_ppm_p100`, `pcs_rx_25g_ppm_p200_tight` |
| Feed, payload beat to field | 3 cycles, no spread, at 10G, 25G and random beat sizes | `feed_latency_10g`, `feed_latency_25g`, `feed_latency_any` |
| Feed, 16-byte and back-to-back short messages | 16-byte messages at a fixed 3 cycles, 3 to 8 byte messages shown in order | `feed_walk_short`, `feed_walk_short_small` |
| Feed line capacity | released for a full line at the 20th 1,536-byte packet and the 926th one-row packet, not before | `feed_full_big_at`, `feed_full_big_over`, `feed_full_small_at`, `feed_full_small_over` |
| Rules, last field read to decision | 6 cycles, no spread, over more than 10,000 decisions | `trig_fixed_delay_10g`, `trig_fixed_delay_25g` |
| Risk, one bank under a 25G burst on both venues | 36,000 decisions, none rejected for state, write buffer peak 2 of 8 | `risk_bank_pressure` |
| Order start after risk on an idle port | the next cycle | `ord_latency`, `ord_latency_25g` |
| Abortable release against its formula | 64 cases over every rate pairing, each start in the predicted cycle, no pending-verdict abort | `ord_release` |
| TX PCS, first beat taken to start block commit | 2 to 4 cycles at 10G, 2 cycles at 25G | `pcs_tx_unit` |
| Order delayed by a host frame | at most 71 cycles against a longest host frame of 76 cycles | `ord_host_delay` |
| Book table access under a key every cycle at 25G | at most 25 cycles against the bound of 40 | `book_host_traffic` |
| Order log, two 25G order ports back to back | a beat every cycle, no order start waits | `host_ord_log_rate` |
| Feed ports at 10G, 64-byte frames at minimum gap | 20,000 frames per port, none lost | `top_line_rate_64b_20k` |
| Feed ports at 10G, 1,500-byte frames of 16-byte messages | 2,000 frames per port, none lost | `top_line_rate_1500b_2k` |
| Feed unit at 25G line rate | 2,000 frames of 91 messages and 20,000 64-byte frames, none lost | `feed_rate_25g_big`, `feed_rate_25g_64b` |
| Book, same-bank worst case at 25G | 200 frames, no stall, write buffer peak 2 | `book_same_bank` |
| Planted test bugs | 30 rows, 27 killed, 2 shown equivalent, 1 waived | `make mutants` |
| A/B arbitration model | 861,586 states, no error | `make model` |
| Synthesis, slow corner, before placement | see `doc/synthesis.rst`; dzh_feed misses the clock and dzh_risk the 300 ps margin (see known issues) | `make synth-<unit>` |

## Known issues

Each line gives the issue and its reason. Failing tests are listed in `dv/lists/*.known`, so
`make test` reports them without failing.

| Issue | Reason |
|---|---|
| Large-build scoreboard | `large_random`, `large_core_reset`, `large_feed_reset`, `large_order_reset` and `large_limits` fail in the testbench. Its invariant checks walk the order log in record order and expect rising order ids, but the log takes the two order ports in turn. The wire sequence check is not reset by a core reset, and `large_random` reads 45 event records against the model's 39 for a reason not yet found. |
| `feed_ab_full` fails | With 32 KiB lines a gap is released for a full line only while packets still arrive behind it, so the last gaps of this mix each wait out the 100,000-cycle hold and the run ends on its watchdog. Its checks pass after about 2.5 million cycles. |
| dzh_feed misses the clock | Worst slack -86.3 ps before placement (`make synth-feed`) on a 49-level path from `line_b.payload` through the line's write and read side to its read queue, after three attempts in all. The pipelined walker itself has at least 389 ps on its own paths (measured with the earlier 8 KiB lines, where the unit reached 1.7 ps). |
| dzh_risk timing margin | Worst slack 113.6 ps before placement (`make synth-risk`), short of the 300 ps margin, on a 47-level path from `dec.pre` to a bank write buffer entry. |
| dzh_ord size and loop | 477,838 cells (`make synth-ord`), more than before the 16-byte datapath. `risk.tx_start` is driven through 28 levels of logic from `risk.order`, because a bypassing order starts in its arrival cycle. The unit meets the clock by 668.6 ps with the assumed port delays, and the loop through dzh_risk is not timed as a whole. |
| Old triggers | The order port keeps the verdicts of the last 64 frames of a trigger port. An abortable order triggered by a packet held longer than that is aborted. |
| 25G and abortable mode at the top level | The 25G TX path and the abortable release are tested in the unit testbenches only. No top-level test yet runs an order port at 25G, a 25G feed with the rate pairings, or abortable orders against a live RX frame. |
| Abortable release margin | The margins of 10 and 8 cycles follow the RX PCS latency figures and are checked against the unit testbench's RX model only. |
| Book host access and latency | A host table access that has waited 16 cycles holds the feed until it is served, so triggers of that venue can be delayed by about 20 cycles while host writes run. |
| Sticky host frame refusal at the top level | The session hold after a refusal is tested in the risk unit testbench only. |
| 1,500-byte line rate | `make test` runs 2,000 frames per port, and the 20,000-frame run is in `make test-long`, which has not been run. |
| Rate after core reset | A core reset returns the port rate to 10G, so a 25G port loses lock until the host sets the rate again. |
| CSR read stage | Only trig, mac_rx and pcs_rx use the shared `dzh_csr_read`. The other units keep their own two-stage read registers. |
| Order port model | The Murphi model of the order port did not finish within the five-minute limit of `make model` in its last run on a loaded machine, so its result is not claimed. |
| Not run | Code coverage, formal proofs, the gate-level run and the layout beyond the floorplan of one unit. |
