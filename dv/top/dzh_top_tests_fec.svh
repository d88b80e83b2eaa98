`ifndef DZH_BUILD_SMALL
// marker spacing of every RS-FEC port, from +spacing=
int fec_spacing = 1024;
bit fec_on[NUM_PORTS];

// decoder counts of each BFM at the last core_rst, which clears the registers
longint fec_base[NUM_PORTS][4];

localparam int FEC_CW_CYCLES = 66;
localparam int FEC_CODEWORDS_I = 0;
localparam int FEC_CORRECTED_I = 1;
localparam int FEC_SYMBOLS_I = 2;
localparam int FEC_UNCORRECTABLE_I = 3;

// The BFMs and monitors are instances of a generate loop, so each port is named in turn.
task automatic fec_rx_line(input int port, input bit on, input int spacing);
  case (port)
    0: g_port[0].u_rx.set_fec(on, spacing);
    1: g_port[1].u_rx.set_fec(on, spacing);
    2: g_port[2].u_rx.set_fec(on, spacing);
    3: g_port[3].u_rx.set_fec(on, spacing);
    4: g_port[4].u_rx.set_fec(on, spacing);
    5: g_port[5].u_rx.set_fec(on, spacing);
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
endtask

task automatic fec_tx_line(input int port, input bit on, input int spacing);
  case (port)
    0: g_port[0].u_tx.set_fec(on, spacing);
    1: g_port[1].u_tx.set_fec(on, spacing);
    2: g_port[2].u_tx.set_fec(on, spacing);
    3: g_port[3].u_tx.set_fec(on, spacing);
    4: g_port[4].u_tx.set_fec(on, spacing);
    5: g_port[5].u_tx.set_fec(on, spacing);
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
endtask

function automatic void fec_inject(int port, int codeword_ahead, int count, int first = -1);
  case (port)
    0: g_port[0].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    1: g_port[1].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    2: g_port[2].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    3: g_port[3].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    4: g_port[4].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    5: g_port[5].u_rx.inject_symbol_errors(codeword_ahead, count, first);
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
endfunction

// CODEWORDS, CORRECTED, CORRECTED_SYMBOLS and UNCORRECTABLE as the BFM's decoder counts them
function automatic longint fec_rx_count(int port, int which);
  longint counts[4];
  case (port)
    0: counts = '{g_port[0].u_rx.fec_codewords, g_port[0].u_rx.fec_corrected,
                  g_port[0].u_rx.fec_corrected_symbols, g_port[0].u_rx.fec_uncorrectable};
    1: counts = '{g_port[1].u_rx.fec_codewords, g_port[1].u_rx.fec_corrected,
                  g_port[1].u_rx.fec_corrected_symbols, g_port[1].u_rx.fec_uncorrectable};
    2: counts = '{g_port[2].u_rx.fec_codewords, g_port[2].u_rx.fec_corrected,
                  g_port[2].u_rx.fec_corrected_symbols, g_port[2].u_rx.fec_uncorrectable};
    3: counts = '{g_port[3].u_rx.fec_codewords, g_port[3].u_rx.fec_corrected,
                  g_port[3].u_rx.fec_corrected_symbols, g_port[3].u_rx.fec_uncorrectable};
    4: counts = '{g_port[4].u_rx.fec_codewords, g_port[4].u_rx.fec_corrected,
                  g_port[4].u_rx.fec_corrected_symbols, g_port[4].u_rx.fec_uncorrectable};
    5: counts = '{g_port[5].u_rx.fec_codewords, g_port[5].u_rx.fec_corrected,
                  g_port[5].u_rx.fec_corrected_symbols, g_port[5].u_rx.fec_uncorrectable};
    default: counts = '{0, 0, 0, 0};
  endcase
  return counts[which] - fec_base[port][which];
endfunction

// codewords (0) and markers (1) that the TX monitor has seen
function automatic longint fec_tx_count(int port, int which);
  longint counts[2];
  case (port)
    0: counts = '{g_port[0].u_tx.fec_codewords, g_port[0].u_tx.fec_markers};
    1: counts = '{g_port[1].u_tx.fec_codewords, g_port[1].u_tx.fec_markers};
    2: counts = '{g_port[2].u_tx.fec_codewords, g_port[2].u_tx.fec_markers};
    3: counts = '{g_port[3].u_tx.fec_codewords, g_port[3].u_tx.fec_markers};
    4: counts = '{g_port[4].u_tx.fec_codewords, g_port[4].u_tx.fec_markers};
    5: counts = '{g_port[5].u_tx.fec_codewords, g_port[5].u_tx.fec_markers};
    default: counts = '{0, 0};
  endcase
  return counts[which];
endfunction

function automatic void fec_rebase(int port);
  for (int k = 0; k < 4; k++) fec_base[port][k] = fec_rx_count(port, k) + fec_base[port][k];
endfunction

function automatic int fec_read_spacing();
  if (!$value$plusargs("spacing=%d", fec_spacing)) fec_spacing = 1024;
  return fec_spacing;
endfunction

// cycles in which alignment can be gained: a marker to find and a second one to confirm it
function automatic int fec_lock_cycles();
  return 3 * fec_spacing * FEC_CW_CYCLES + 2000;
endfunction

// RATE and FEC of a port in the DUT, its BFM and its monitor. SPACING is written first, so the
// search started by the CTRL write expects the markers where the BFM puts them. The monitor
// changes mode before the write, because an aligned monitor fails on the first word that is no
// codeword, and the BFM after it, because the 64B/66B path counts errored blocks while it
// holds lock and the FEC path counts marker errors.
task automatic set_port_mode(input int port, input bit fast, input bit fec);
  bit on = fast && fec;
  bit changed = on != fec_on[port];
  reg_write(fec_port_addr(8'(port), FEC_SPACING), 32'(fec_spacing));
  if (changed) fec_tx_line(port, on, fec_spacing);
  reg_write(port_addr(8'(port), PCS_RX_CTRL), {30'd0, fec, fast});
  rate_25g[port] = fast;
  if (changed) fec_rx_line(port, on, fec_spacing);
  fec_on[port] = on;
  if (on) fec_used[port] = 1;
endtask

// Every monitor of a changed port slips while the mode changes and may take a stray frame, so
// scoring stops until all have locked again, as for a rate change.
task automatic set_modes(input int ports[$], input bit fast, input bit fec);
  bit scoring = check_tx_frames;
  bit changed = 0;
  int tries = 0;
  bit locked;
  check_tx_frames = 0;
  foreach (ports[i]) begin
    int p = ports[i];
    if (rate_25g[p] != fast || fec_on[p] != (fast && fec)) begin
      set_port_mode(p, fast, fec);
      changed = 1;
    end
  end
  if (changed) begin
    repeat (400) @(posedge core_clk);
    foreach (ports[i])
    poll(port_addr(8'(ports[i]), PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
         $sformatf("port %0d link after the mode change", ports[i]));
    do begin
      locked = 1;
      foreach (ports[i]) if (!tx_locked[ports[i]]) locked = 0;
      repeat (10) @(posedge core_clk);
      tries++;
    end while (!locked && tries < fec_lock_cycles() / 10);
    if (!locked) tb_error("a TX monitor did not lock after the mode change");
  end
  foreach (ports[i]) begin
    int p = ports[i];
    reg_expect(port_addr(8'(p), PCS_TX_STATUS), {30'd0, fec, fast}, $sformatf(
               "TX mode of port %0d", p));
    if (fec_on[p])
      reg_expect(fec_port_addr(8'(p), FEC_STATUS), 32'h1, $sformatf(
                 "alignment lock without HI_SER on port %0d", p));
  end
  if (!scoreboard_on) begin
    pcap_close_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pcap_good[p] = pcap_create($sformatf("%s/tx_p%0d.pcap", out_dir, p));
      pcap_aborted[p] = pcap_create($sformatf("%s/tx_p%0d_aborted.pcap", out_dir, p));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_frames[p].delete();
    tx_peer[p].delete();
  end
  check_tx_frames = scoring;
endtask

// CODEWORDS must step with the codewords the BFM sends once lock holds. The register and the
// BFM are read a few cycles apart, so the two steps may differ by one codeword.
task automatic check_fec_codewords(input int port);
  logic [31:0] first, last;
  longint sent_first, sent_last, counted;
  sent_first = fec_rx_count(port, FEC_CODEWORDS_I);
  reg_read(fec_port_addr(8'(port), FEC_CODEWORDS), first);
  repeat (20 * FEC_CW_CYCLES) @(posedge core_clk);
  sent_last = fec_rx_count(port, FEC_CODEWORDS_I);
  reg_read(fec_port_addr(8'(port), FEC_CODEWORDS), last);
  counted = longint'(last - first);
  if (counted < sent_last - sent_first - 1 || counted > sent_last - sent_first + 1)
    tb_error($sformatf("port %0d: CODEWORDS stepped by %0d while the BFM sent %0d codewords",
                       port, counted, sent_last - sent_first));
endtask

// FEC_CODEWORDS and FEC_MARKERS of the TX side against the codewords the monitor takes
task automatic check_fec_tx(input int port);
  logic [31:0] codewords[2], markers[2];
  longint seen_codewords[2], seen_markers[2];
  for (int k = 0; k < 2; k++) begin
    if (k == 1) repeat (4 * fec_spacing * FEC_CW_CYCLES) @(posedge core_clk);
    seen_codewords[k] = fec_tx_count(port, 0);
    seen_markers[k] = fec_tx_count(port, 1);
    reg_read(port_addr(8'(port), PCS_TX_FEC_CODEWORDS), codewords[k]);
    reg_read(port_addr(8'(port), PCS_TX_FEC_MARKERS), markers[k]);
  end
  if (longint'(codewords[1] - codewords[0]) > seen_codewords[1] - seen_codewords[0] + 1 ||
      longint'(codewords[1] - codewords[0]) < seen_codewords[1] - seen_codewords[0] - 1)
    tb_error($sformatf("port %0d: FEC_CODEWORDS stepped by %0d, the monitor took %0d codewords",
                       port, codewords[1] - codewords[0], seen_codewords[1] - seen_codewords[0]));
  if (longint'(markers[1] - markers[0]) > seen_markers[1] - seen_markers[0] + 1 ||
      longint'(markers[1] - markers[0]) < seen_markers[1] - seen_markers[0] - 1)
    tb_error($sformatf("port %0d: FEC_MARKERS stepped by %0d, the monitor saw %0d markers", port,
                       markers[1] - markers[0], seen_markers[1] - seen_markers[0]));
  if (seen_markers[1] - seen_markers[0] < 3)
    tb_error($sformatf("port %0d: the monitor saw %0d markers in 4 marker periods", port,
                       seen_markers[1] - seen_markers[0]));
endtask

// decoder counts against the BFM's decoder, and a link that never lost alignment
task automatic check_fec_counts(input int port, input string what);
  reg_expect(fec_port_addr(8'(port), FEC_CORRECTED), 32'(fec_rx_count(port, FEC_CORRECTED_I)),
             $sformatf("%s: CORRECTED of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_CORRECTED_SYMBOLS),
             32'(fec_rx_count(port, FEC_SYMBOLS_I)), $sformatf(
             "%s: CORRECTED_SYMBOLS of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_UNCORRECTABLE),
             32'(fec_rx_count(port, FEC_UNCORRECTABLE_I)), $sformatf(
             "%s: UNCORRECTABLE of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_ALIGN_LOSSES), 0, $sformatf(
             "%s: ALIGN_LOSSES of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_MARKER_ERRORS), 0, $sformatf(
             "%s: MARKER_ERRORS of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_STATUS), 32'h1, $sformatf(
             "%s: alignment lock without HI_SER on port %0d", what, port));
  $display("FEC %s port %0d: %0d codewords sent, %0d corrected with %0d symbols, %0d uncorrectable",
           what, port, fec_rx_count(port, FEC_CODEWORDS_I), fec_rx_count(port, FEC_CORRECTED_I),
           fec_rx_count(port, FEC_SYMBOLS_I), fec_rx_count(port, FEC_UNCORRECTABLE_I));
endtask

function automatic void latency_range(output longint low, output longint high);
  low  = 64'h7fffffffffffffff;
  high = 0;
  foreach (latency[i]) begin
    if (latency[i] < low) low = latency[i];
    if (latency[i] > high) high = latency[i];
  end
endfunction

// Triggers on feed port 0 for both order ports, first with FEC off and then with it on the
// ports that +fec= names: feed (port 0) or order (both order ports). The same pairing without
// FEC gives the reference for an FEC feed port.
task automatic test_fec_latency();
  int triggers;
  int ppm;
  int plain;
  string where;
  bit feed_side;
  int ports[$];
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("fec=%s", where)) where = "feed";
  feed_side = (where == "feed");
  if (!feed_side && where != "order") tb_error($sformatf("+fec=%s names no side", where));
  read_pairs(feed_side ? "f25o25,f25o10" : "f25o25,f10o25");
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 200;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 100;
  if (!$value$plusargs("plain=%d", plain)) plain = 1;
  if (feed_side && !plain) tb_error("an FEC feed port is measured against the pairing without FEC");
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = real'((p % 2 == 0) ? ppm : -ppm);
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_venue0(200, 2);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'hffffff00;
    rule.cond[0] = '{en: 1, lhs: 3, op: 4, rhs: 0, value: -1000};
    rule.cond[1] = '{en: $urandom_range(1), lhs: 1, op: 5, rhs: 0, value: 0};
    rule.session = r % 2;
    rule.side = $urandom_range(1);
    rule.price_src = ($urandom_range(1) == 0) ? 1 : 10;
    rule.qty_src = ($urandom_range(1) == 0) ? 2 : 0;
    rule.qty = 4;
    prog_rule(0, r, rule);
  end
  void'(pcap_read(case_path("latency_a.pcap"), 0, trigger_frames));
  venue_seq[0] = 64'd1;
  if (feed_side) ports.push_back(0);
  else order_ports(ports);

  foreach (pair_feed[k]) begin
    longint plain_low = 0, plain_high = 0, low, high;
    int limit, spread_limit;
    if (k > 0) begin
      set_modes(ports, 1, 0);
      set_pair_rates(pair_feed[k], pair_order[k]);
    end
    if (feed_side ? !feed_25g : !order_25g)
      tb_error($sformatf("%s: the RS-FEC side must run at 25G", pair_name()));

    // the pairing without FEC, which an order-side run may leave out
    if (plain) begin
      latency.delete();
      send_triggers(triggers);
      wait_quiet(3000);
      wait_settled(200);
      latency_range(plain_low, plain_high);
      pair_latency(latency_limit(), 3, triggers);
    end

    set_modes(ports, 1, 1);
    latency.delete();
    send_triggers(triggers);
    wait_quiet(3000);
    wait_settled(200);
    latency_range(low, high);
    limit = feed_side ? latency_limit() + 2 : 30;
    spread_limit = feed_side ? 3 : 7;
    if (plain)
      $display("FEC_LATENCY %s, FEC on the %s side, SPACING %0d: min=%0d max=%0d spread=%0d cycles, without FEC min=%0d max=%0d spread=%0d, %0d samples",
               pair_name(), where, fec_spacing, low, high, high - low, plain_low, plain_high,
               plain_high - plain_low, latency.size());
    else
      $display("FEC_LATENCY %s, FEC on the %s side, SPACING %0d: min=%0d max=%0d spread=%0d cycles, %0d samples",
               pair_name(), where, fec_spacing, low, high, high - low, latency.size());
    pair_latency(limit, spread_limit, triggers);
    if (feed_side && latency.size() > 0 && high > plain_high + 2)
      tb_error($sformatf("%s: latency %0d cycles with an FEC feed port, %0d without",
                         pair_name(), high, plain_high));
    foreach (ports[i]) begin
      check_fec_counts(ports[i], pair_name());
      check_fec_codewords(ports[i]);
    end
  end
endtask

// Orders and session host frames on FEC order port 0, whose RX carries the exchange's ACKs in
// FEC mode too. The idle port is held to the FEC order port target first.
task automatic test_fec_order_traffic();
  int triggers;
  int ports[$];
  start_up();
  void'(fec_read_spacing());
  check_wire_ipid = 1;
  read_pairs("f25o25,f10o25");
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 200;
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_venue0(200, 1);
  setup_session(2, 0, MODE_IMMEDIATE);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'hffffff00;
    rule.cond[0] = '{en: 1, lhs: 3, op: 4, rhs: 0, value: -1000};
    rule.session = 0;
    rule.side = $urandom_range(1);
    rule.price_src = 1;
    rule.qty_src = 2;
    rule.qty = 4;
    prog_rule(0, r, rule);
  end
  void'(pcap_read(case_path("latency_a.pcap"), 0, trigger_frames));
  venue_seq[0] = 64'd1;
  order_ports(ports);

  foreach (pair_feed[k]) begin
    int hosts;
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);
    if (!order_25g) tb_error($sformatf("%s: the FEC order port must run at 25G", pair_name()));
    set_modes(ports, 1, 1);

    latency.delete();
    send_triggers(triggers);
    wait_quiet(3000);
    wait_settled(200);
    pair_latency(30, 7, triggers);

    // host frames of session 2 keep the port busy while the triggers of session 0 arrive
    latency.delete();
    hosts = host_sent;
    host_stop = 0;
    fork
      host_stream(2, 256 - 54);
    join_none
    repeat (200) @(posedge core_clk);
    send_triggers(triggers / 2);
    wait_sent(0, 1000);
    host_stop = 1;
    wait_settled(400);
    $display("%s: %0d session host frames among %0d orders on FEC order port 0", pair_name(),
             host_sent - hosts, latency.size());
    if (host_sent - hosts < triggers / 8)
      tb_error($sformatf("%s: only %0d host frames were sent", pair_name(), host_sent - hosts));

    // every byte sent has been acknowledged through the FEC RX of the order port
    repeat (400) @(posedge core_clk);
    foreach (model.snd_nxt[s])
    if (s == 0 || s == 2)
      reg_expect(session_addr(8'(s), ORD_SESSION_SND_UNA), model.snd_nxt[s], $sformatf(
                 "%s: SND_UNA of session %0d after the ACKs", pair_name(), s));
    foreach (ports[i]) begin
      check_fec_counts(ports[i], pair_name());
      check_fec_codewords(ports[i]);
      check_fec_tx(ports[i]);
    end
    set_modes(ports, 1, 0);
  end
endtask

// The abortable case of the last FCS block on an FEC order port. A failed trigger's order is
// aborted while its last FCS block waits for the rest of its transcoded group, with a second
// order of the same session, triggered on venue 1, queued behind. Lengths 84 to 87 and 80 to 83
// put the last FCS byte in a data block (T0 follows) and in terminate blocks T1 to T7.
task automatic test_fec_abort_group();
  int lengths[8] = '{84, 85, 86, 87, 80, 81, 82, 83};
  int done = 0;
  int ports[$];
  int feeds[$] = '{0, 2};
  start_up();
  void'(fec_read_spacing());
  void'(abort_ppm());
  setup_large(8);
  for (int k = 0; k < 8; k++) abort_session(k, k % NUM_ORDER_PORTS, MODE_ABORTABLE, lengths[k]);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int k = 0; k < 8; k++) trade_rule(v, k, k, SIDE_BUY, 100);
  set_rates(feeds, 1);
  order_ports(ports);
  set_rates(ports, 1);
  set_modes(ports, 1, 1);

  for (int k = 0; k < 8; k++) begin
    int port = NUM_FEED_PORTS + k % NUM_ORDER_PORTS;
    int first_new = tx_all[port].size();
    longint lost_before = tx_c49_lost[port];
    int n = last_block(lengths[k]);
    tb_frame failed, behind, cut, whole;
    ref_order first, second;
    failed = bad_fcs(trade_packet(0, 1500, '{0}, '{instr_keys[k]}));
    behind = trade_packet(1, 74, '{0}, '{instr_keys[k]});
    failed.lost = 1;
    behind.lost = 1;
    behind.send_time = $realtime + 300ns;
    send_frame(0, failed);
    send_frame(2, behind);
    wait_frame_done(behind);
    wait_frame_done(failed);
    model.rx_frame(failed);
    model.rx_frame(behind);
    wait_settled(200);
    first = model.all_orders[model.all_orders.size()-2];
    second = model.all_orders[model.all_orders.size()-1];
    if (first.session != k || second.session != k) begin
      tb_error($sformatf("length %0d: the model predicts orders of sessions %0d and %0d",
                         lengths[k], first.session, second.session));
      continue;
    end
    if (tx_all[port].size() != first_new + 2) begin
      tb_error($sformatf("length %0d: %0d frames on FEC port %0d, expected 2", lengths[k],
                         tx_all[port].size() - first_new, port));
      continue;
    end
    cut = tx_all[port][first_new];
    whole = tx_all[port][first_new+1];
    if (!aborted_orders.exists(first.order_id) || !cut.aborted)
      tb_error($sformatf("length %0d: order %0d of the failed trigger was not aborted on the wire",
                         lengths[k], first.order_id));
    if (cut.error_block != n || cut.data.size() != 8 * (n - 1))
      tb_error($sformatf(
               "length %0d: error block at block %0d after %0d bytes, expected block %0d after %0d bytes",
               lengths[k], cut.error_block, cut.data.size(), n, 8 * (n - 1)));
    if (cut.term_bytes != (((lengths[k] + 4) % 8 == 0) ? 0 : -1))
      tb_error($sformatf("length %0d: aborted frame closed by a terminate with %0d bytes",
                         lengths[k], cut.term_bytes));
    if (whole.aborted || whole.idles_before < 1)
      tb_error($sformatf(
               "length %0d: the frame behind the abort is %0s with %0d idle blocks before its start",
               lengths[k], whole.aborted ? "aborted" : "whole", whole.idles_before));
    if (cut.data.size() >= 42 && whole.data.size() >= 42 &&
        get_be(cut.data, 38, 4) != get_be(whole.data, 38, 4))
      tb_error($sformatf("length %0d: the frame behind starts at sequence %0d, the aborted one had %0d",
                         lengths[k], get_be(whole.data, 38, 4), get_be(cut.data, 38, 4)));
    if (tx_c49_lost[port] != lost_before)
      tb_error($sformatf("length %0d: a start block followed an error block on port %0d",
                         lengths[k], port));
    $display("FEC_ABORT length %0d T%0d: error block at block %0d, %0d cycles after the trigger's last byte, closed by %0s, %0d idle blocks before the next start",
             lengths[k], (lengths[k] + 4) % 8, cut.error_block,
             cut.end_edge - edge_after(failed.byte_time[failed.data.size()-1]),
             (cut.term_bytes == 0) ? "a T0 block" : "an idle block", whole.idles_before);
    done++;
  end
  if (done != 8) tb_error($sformatf("%0d of 8 abort cases ran", done));
  foreach (ports[i]) begin
    reg_expect(port_addr(8'(ports[i]), ORD_PORT_PENDING_ABORTS), 0, $sformatf(
               "PENDING_ABORTS of port %0d", ports[i]));
    check_fec_tx(ports[i]);
  end
endtask

// Raw host frames back to back on every port, all at 25G with FEC and a small SPACING, so that
// frames run across the marker slot and the parity of many codewords.
task automatic test_fec_host_marker();
  int frames;
  int runs;
  int port = -1;
  bit chained = 0;
  int ports[$];
  int ppm;
  string what;
  ppm = hostframe_ppm();
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", frames)) frames = 200;
  if (!$value$plusargs("runs=%d", runs)) runs = 16;
  set_pair_rates(1, 1);
  for (int p = 0; p < NUM_PORTS; p++) ports.push_back(p);
  set_modes(ports, 1, 1);
  what = $sformatf("FEC SPACING %0d at %0d ppm", fec_spacing, ppm);
  u_txi.stall_percent = 0;
  hostframe_start(1);
  for (int p = 0; p < NUM_PORTS; p++) hostframe_plan(p, frames, runs);

  forever begin
    int length;
    if (!chained) port = hostframe_pick();
    if (port < 0) break;
    length = hostframe_length[port].pop_front();
    void'(hostframe_session[port].pop_front());
    chained = hostframe_chain[port].pop_front();
    hostframe_offer_raw(port, length);
  end
  for (int p = 0; p < NUM_PORTS; p++)
  for (int r = 0; r < 32 && hostframe_full_stalls[p] == 0; r++) begin
    for (int k = 0; k < 3; k++) hostframe_offer_raw(p, $urandom_range(40, 1));
    repeat (200) @(posedge core_clk);
  end
  hostframe_drained(200);
  hostframe_watch = 0;
  u_txi.stall_percent = 20;

  hostframe_report(what);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (hostframe_checked[p] != hostframe_offered[p])
      tb_error($sformatf("port %0d: %0d frames on the wire, %0d offered", p, hostframe_checked[p],
                         hostframe_offered[p]));
    if (hostframe_full_stalls[p] == 0)
      tb_error($sformatf("port %0d never had both buffers full, so the frames never ran at line rate",
                         p));
    if (tx_lost[p].size() != 0 || tx_c49_lost[p] != 0)
      tb_error($sformatf("port %0d: %0d frames lost behind an error block", p, tx_lost[p].size()));
    check_fec_tx(p);
    check_fec_counts(p, what);
  end
endtask

// Symbol errors in the codewords of trigger frames on FEC feed port 0. Errors in the data
// symbols of the codeword after the current one leave the frame's FCS bad, and the model takes
// it as a bad FCS, so orders and rejects must be those of a bad FCS without FEC. Errors in the
// parity symbols touch no byte, and the frame stays good.
task automatic test_fec_symbol_errors();
  int frames;
  int ports[$] = '{0};
  int corrupted = 0;
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", frames)) frames = 24;
  set_pair_rates(1, 1);
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % 2, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);

  for (int n = 0; n < frames; n++) begin
    bit parity_only = (n % 4 == 3);
    int count = parity_only ? 1 + (n / 4) % 14 : 1 + (n - n / 4) % 16;
    int guard = 0;
    tb_frame frame = trade_packet(0, 1500, '{0}, '{instr_keys[n%8]});
    send_frame(0, frame);

    // Byte 150 is on the wire, so the next codeword lies inside the frame. Symbols 52 on lie in
    // the payload of its third transcoded block, clear of every transcoded header.
    while (frame.byte_time.size() < 150 && guard < 20000) begin
      @(posedge core_clk);
      guard++;
    end
    if (guard >= 20000) tb_error($sformatf("frame %0d never reached byte 150", n));
    fec_inject(0, 0, count, parity_only ? 514 : 52);
    if (!parity_only) begin
      frame.corrupt = 1;
      corrupted++;
    end
    wait_frame_done(frame);
    wait_settled(300);
  end
  $display("FEC_ERRORS %0d frames, %0d with data symbols in error", frames, corrupted);
  if (model.verdicts[0][VERDICT_FCS] != corrupted)
    tb_error($sformatf("model counts %0d FCS errors on port 0, the case needs %0d",
                       model.verdicts[0][VERDICT_FCS], corrupted));
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "symbol errors");
  if (fec_rx_count(0, FEC_CORRECTED_I) + fec_rx_count(0, FEC_UNCORRECTABLE_I) != frames)
    tb_error($sformatf("the BFM decoded %0d codewords in error, %0d were corrupted",
                       fec_rx_count(0, FEC_CORRECTED_I) + fec_rx_count(0, FEC_UNCORRECTABLE_I),
                       frames));
  check_fec_codewords(0);
endtask

// A CTRL.FEC write on feed port 2 while a long frame of venue 1 arrives there cuts that frame,
// both ways. Trades on both venues go on before and after each change.
task automatic fec_change_in_frame(input bit fec);
  tb_frame long_frame;
  bytes_t body;
  bit scoring;
  int guard = 0;
  for (int m = 0; m < 90; m++) begin
    bytes_t fill = large_filler_message(16);
    foreach (fill[b]) body.push_back(fill[b]);
  end
  long_frame = next_packet(1, 0, 90, body);
  long_frame.lost = 1;
  send_frame(2, long_frame);
  fork
    trade_burst(4, 16, 1);
  join_none
  while (long_frame.byte_time.size() < 400) @(posedge core_clk);
  model.rx_frame_cut(long_frame);
  scoring = check_tx_frames;
  check_tx_frames = 0;
  set_port_mode(2, 1, fec);
  burst_stop = 1;
  wait_frame_done(long_frame);
  poll(port_addr(8'd2, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 2 link after the FEC change");
  while (!tx_locked[2] && guard < fec_lock_cycles()) begin
    @(posedge core_clk);
    guard++;
  end
  if (!tx_locked[2]) tb_error("the TX monitor of port 2 did not lock after the FEC change");
  tx_frames[2].delete();
  tx_peer[2].delete();
  check_tx_frames = scoring;
  reg_expect(port_addr(8'd2, PCS_TX_STATUS), {30'd0, fec, 1'b1}, "TX mode of port 2");
  wait_settled(200);
  feed_start(1, venue_seq[1]);
endtask

task automatic test_fec_mode_change();
  logic [31:0] cuts;
  int ports[$] = '{2};
  start_up();
  void'(fec_read_spacing());
  setup_reset_trading();
  set_modes(ports, 1, 0);
  trade_burst(10, 16);
  wait_settled(100);

  fec_change_in_frame(1);
  trade_burst(20, 16);
  wait_settled(300);
  check_fec_counts(2, "after FEC on");
  check_fec_codewords(2);

  fec_change_in_frame(0);
  trade_burst(20, 16);
  wait_settled(300);
  reg_read(port_addr(2, MAC_RX_CUT), cuts);
  if (cuts != 2) tb_error($sformatf("%0d frames cut on port 2, expected 2", cuts));
  reg_expect(fec_port_addr(8'd2, FEC_STATUS), 0, "no alignment lock with FEC off");
  reg_expect(fec_port_addr(8'd2, FEC_ALIGN_LOSSES), 0, "ALIGN_LOSSES after the mode changes");
  check_risk_state(16);

  // the cut packets show a number of messages that depends on where the write lands
  check_rejects();
  check_slow_path();
  finish_counters = 0;
endtask

// After an rx_rst, a write, a read of the port's status, a session host frame and a frame on
// every line port in the first cycle after the reset. Only venue 0 gets a trade, because the FEC
// path of port 2 delays venue 1 by a cycle that the model does not know, and two trades on one
// session in nearly the same cycle would then be applied in either order.
task automatic fec_offer_after_rx_reset(input int port, input int session,
                                        input logic [31:0] scratch);
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  tb_frame frames[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++)
    frames[p] = (p == 0 && port != 0) ? single_trade(0, 0, $urandom_range(15)) : slow_path_frame();
  frames[port].lost = 1;
  u_txi.stall_percent = 0;
  u_axil.max_delay = 0;
  wait (rx_rst[port] === 1'b0);
  @(posedge core_clk);
  release_edge = longint'(core_edge) + 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    frames[p].send_time = $realtime;
    send_frame(p, frames[p]);
  end
  fork
    u_axil.write(HOST_SCRATCH, scratch, wresp, 1);
    u_axil.read(port_addr(8'(port), PCS_RX_STATUS), data, rresp, 1);
    send_host_frame(session, 40, 1);
  join
  check_first_edge(release_edge, wresp, rresp, $sformatf("rx_rst of port %0d", port));
  if (data[4]) tb_error($sformatf("port %0d reports link in the first cycle after rx_rst", port));
  reg_expect(HOST_SCRATCH, scratch, "scratch written in the first cycle after rx_rst");
  u_txi.stall_percent = 20;
  u_axil.max_delay = 3;
  for (int p = 0; p < NUM_PORTS; p++) if (p != port) wait_frame_done(frames[p]);
endtask

// rx_rst of FEC feed port 2 in a long frame and of FEC order port 0 while both venues trade
task automatic test_fec_rx_reset();
  tb_frame long_frame;
  bytes_t body;
  logic [31:0] cuts;
  int ports[$] = '{2, NUM_FEED_PORTS};
  int port = NUM_FEED_PORTS;
  start_up();
  void'(fec_read_spacing());
  setup_reset_trading();
  set_modes(ports, 1, 1);
  trade_burst(10, 16);

  for (int m = 0; m < 90; m++) begin
    bytes_t fill = large_filler_message(16);
    foreach (fill[b]) body.push_back(fill[b]);
  end
  long_frame = next_packet(1, 0, 90, body);
  send_frame(2, long_frame);
  fork
    trade_burst(4, 16, 1);
  join_none
  while (long_frame.byte_time.size() < 400) @(posedge core_clk);
  rx_rst_cycles[2] = 8;
  wait (rx_rst[2] === 1'b1);
  model.rx_frame_cut(long_frame);
  burst_stop = 1;
  fec_offer_after_rx_reset(2, 0, 32'hc0de0f01);
  poll(port_addr(2, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 2 link after rx_rst");
  wait_settled(200);
  feed_start(1, venue_seq[1]);
  trade_burst(20, 16);
  wait_settled(300);
  reg_read(port_addr(2, MAC_RX_CUT), cuts);
  if (cuts != 1) tb_error($sformatf("%0d frames cut on port 2, expected 1", cuts));
  check_fec_counts(2, "after rx_rst");

  // order port 0 down, so its sessions are rejected with REJ_LINK until alignment is back
  rx_rst_cycles[port] = 4000;
  wait (rx_rst[port] === 1'b1);
  repeat (50) @(posedge core_clk);
  model.port_down[0] = 1;
  port_impaired[port] = 1;
  trade_burst(12, 16);
  wait_settled(100);
  fec_offer_after_rx_reset(port, 1, 32'hc0de0f02);
  poll(port_addr(8'(port), PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "order port 0 link after rx_rst");
  repeat (20) @(posedge core_clk);
  model.port_down[0] = 0;
  trade_burst(12, 16);
  wait_settled(300);
  if (model.reject_count[REJ_LINK] == 0) tb_error("no decision was rejected with REJ_LINK");
  check_fec_counts(port, "after rx_rst");
  check_fec_tx(port);
  check_risk_state(16);
  check_rejects();
  check_slow_path();
  finish_counters = 0;
endtask

// core_rst while FEC ports trade. CTRL returns to 10G without FEC and the FEC counters and
// SPACING to their reset values. A write and a read are offered in the cycle before release.
task automatic test_fec_core_reset();
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  int ports[$] = '{0, 2, NUM_FEED_PORTS, NUM_FEED_PORTS + 1};
  start_up();
  void'(fec_read_spacing());
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  fork
    trade_burst(40, 16);
  join_none
  repeat (1500) @(posedge core_clk);
  while (burst_last == null || burst_last.byte_time.size() == 0 ||
         burst_last.byte_time.size() + 20 > burst_last.data.size())
    @(posedge core_clk);
  burst_stop = 1;
  check_tx_frames = 0;

  // the monitors leave FEC first, since the TX words carry the reset pattern from the next edge
  foreach (ports[i]) fec_tx_line(ports[i], 0, fec_spacing);
  core_rst <= 1;
  repeat (30) @(posedge core_clk);

  for (int p = 0; p < NUM_PORTS; p++) begin
    rx_queue[p].delete();
    tx_frames[p].delete();
    if (rx_current[p] != null) rx_current[p].lost = 1;
  end
  peer_sessions.delete();
  session_port_base += 100;
  model = new();
  restart_scoreboard();

  // the line side follows the DUT back to 10G without FEC
  for (int p = 0; p < NUM_PORTS; p++) begin
    rate_25g[p] = 0;
    if (fec_on[p]) fec_rx_line(p, 0, fec_spacing);
    fec_on[p] = 0;
    fec_rebase(p);
  end
  u_axil.max_delay = 0;
  fork
    u_axil.write(HOST_SCRATCH, 32'hc0de0f03, wresp, 1);
    u_axil.read(fec_port_addr(8'd0, FEC_SPACING), data, rresp, 1);
    begin
      @(posedge core_clk);
      core_rst <= 0;
      @(posedge core_clk);
      release_edge = longint'(core_edge);
      time_reset(release_edge);
    end
  join
  if (u_axil.aw_edge != release_edge || u_axil.w_edge != release_edge ||
      u_axil.ar_edge != release_edge)
    tb_error($sformatf("core_rst: first cycle after the reset is edge %0d, AW taken at %0d, W %0d, AR %0d",
                       release_edge, u_axil.aw_edge, u_axil.w_edge, u_axil.ar_edge));
  if (wresp != 0 || rresp != 0)
    tb_error($sformatf("core_rst: bresp %0d rresp %0d after the reset", wresp, rresp));
  if (data != FEC_SPACING_RESET)
    tb_error($sformatf("SPACING read 0x%08h in the first cycle after core_rst", data));
  u_axil.max_delay = 3;
  reg_expect(HOST_SCRATCH, 32'hc0de0f03, "scratch written in the first cycle after core_rst");
  foreach (ports[i]) begin
    int p = ports[i];
    reg_expect(port_addr(8'(p), PCS_RX_CTRL), 0, $sformatf("CTRL of port %0d after core_rst", p));
    reg_expect(port_addr(8'(p), PCS_TX_STATUS), 0, $sformatf("TX mode of port %0d after core_rst",
                                                             p));
    reg_expect(fec_port_addr(8'(p), FEC_STATUS), 0, $sformatf("FEC STATUS of port %0d", p));
    for (int a = FEC_CODEWORDS; a <= FEC_MARKER_ERRORS; a += 4)
      reg_expect(fec_port_addr(8'(p), 16'(a)), 0, $sformatf(
                 "FEC counter 0x%02h of port %0d after core_rst", a, p));
    reg_expect(port_addr(8'(p), PCS_TX_FEC_CODEWORDS), 0, $sformatf(
               "FEC_CODEWORDS of port %0d after core_rst", p));
    reg_expect(port_addr(8'(p), PCS_TX_FEC_MARKERS), 0, $sformatf(
               "FEC_MARKERS of port %0d after core_rst", p));
  end
  wait_links(fec_lock_cycles() / 12);
  for (int p = 0; p < NUM_PORTS; p++) wait (tx_locked[p]);

  // a fresh start with FEC set again
  wait_init();
  check_tx_frames = 1;
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  trade_burst(30, 16);
  wait_settled(300);
  foreach (ports[i]) check_fec_counts(ports[i], "after core_rst");
  check_risk_state(16);
endtask

// one process per test keeps each generated coroutine small
string fec_names[] = '{
    "fec_latency",
    "fec_order_traffic",
    "fec_abort_group",
    "fec_host_marker",
    "fec_symbol_errors",
    "fec_mode_change",
    "fec_rx_reset",
    "fec_core_reset"
};
int fec_selected = -1;
bit fec_done;

function automatic bit is_fec_test(string name);
  foreach (fec_names[i]) if (fec_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_fec_test(input string name);
  foreach (fec_names[i]) if (fec_names[i] == name) fec_selected = i;
  wait (fec_done);
endtask

initial begin
  wait (fec_selected == 0);
  test_fec_latency();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 1);
  test_fec_order_traffic();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 2);
  test_fec_abort_group();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 3);
  test_fec_host_marker();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 4);
  test_fec_symbol_errors();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 5);
  test_fec_mode_change();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 6);
  test_fec_rx_reset();
  fec_done = 1;
end

initial begin
  wait (fec_selected == 7);
  test_fec_core_reset();
  fec_done = 1;
end

`else

function automatic bit is_fec_test(string name);
  return name.len() > 4 && name.substr(0, 3) == "fec_";
endfunction

task automatic run_fec_test(input string name);
  tb_error($sformatf("%s runs in the large build only, which has RS-FEC", name));
endtask

`endif
