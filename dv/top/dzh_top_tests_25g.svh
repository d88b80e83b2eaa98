`ifndef DZH_BUILD_SMALL
// port rate pairings from +pairs=, for example +pairs=f25o10,f10o25
bit pair_feed[$];
bit pair_order[$];
bit feed_25g;
bit order_25g;

function automatic void read_pairs(string fallback);
  string text;
  if (!$value$plusargs("pairs=%s", text)) text = fallback;
  for (int i = 0; i + 6 <= text.len(); i += 7) begin
    string item = text.substr(i, i + 5);
    string separator = (i + 6 < text.len()) ? text.substr(i + 6, i + 6) : ",";
    if (item.substr(0, 0) != "f" || item.substr(3, 3) != "o" || separator != ",") begin
      tb_error($sformatf("pairing %s in +pairs=%s is not of the form f25o10", item, text));
      break;
    end
    pair_feed.push_back(item.substr(1, 2) == "25");
    pair_order.push_back(item.substr(4, 5) == "25");
  end
  if (pair_feed.size() == 0) tb_error($sformatf("no pairing in %s", text));
endfunction

function automatic string pair_name();
  return $sformatf("feed %0dG order %0dG", feed_25g ? 25 : 10, order_25g ? 25 : 10);
endfunction

// the idle order port target depends on the order port rate only
function automatic int latency_limit();
  return order_25g ? 24 : 28;
endfunction

// Each TX monitor changes its word width a few cycles away from the DUT, so it slips and can
// decode a stray frame, always with a broken preamble, before it relocks. The scoreboard
// skips what the monitors collect while the rates change.
task automatic set_pair_rates(input bit feed_fast, input bit order_fast);
  int tries = 0;
  bit locked;
  bit scoring = check_tx_frames;
  feed_25g  = feed_fast;
  order_25g = order_fast;
  $display("rates: %s", pair_name());
  check_tx_frames = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit fast = (p < NUM_FEED_PORTS) ? feed_fast : order_fast;
    if (rate_25g[p] != fast) set_port_rate(p, fast);
  end
  wait_links(400);
  repeat (400) @(posedge core_clk);
  do begin
    locked = 1;
    for (int p = 0; p < NUM_PORTS; p++) if (!tx_locked[p]) locked = 0;
    repeat (10) @(posedge core_clk);
    tries++;
  end while (!locked && tries < 200);
  if (!locked) tb_error("a TX monitor did not lock after the rate change");
  for (int p = 0; p < NUM_PORTS; p++) begin
    string what = $sformatf("TX rate of port %0d", p);
    reg_expect(port_addr(8'(p), PCS_TX_STATUS), 32'(rate_25g[p]), what);
  end

  // before the scoreboard runs, the pcaps start again without the stray frames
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

// the LATENCY line with the pairing, checked against the limits given
function automatic void pair_latency(int limit, int spread_limit, int expected_count);
  longint low = 64'h7fffffffffffffff, high = 0;
  foreach (latency[i]) begin
    if (latency[i] < low) low = latency[i];
    if (latency[i] > high) high = latency[i];
  end
  if (latency.size() < expected_count)
    tb_error($sformatf(
             "%s: %0d latency samples, expected %0d", pair_name(), latency.size(), expected_count));
  if (latency.size() == 0) return;
  $display("LATENCY min=%0d max=%0d spread=%0d cycles, %s, %0d samples", low, high, high - low,
           pair_name(), latency.size());
  if (high > limit)
    tb_error($sformatf("%s: latency %0d cycles above the limit of %0d", pair_name(), high, limit));
  if (spread_limit >= 0 && high - low > spread_limit)
    tb_error($sformatf(
             "%s: latency spread %0d cycles above the limit of %0d",
             pair_name(),
             high - low,
             spread_limit
             ));
endfunction

// a line A feed frame under the venue's next sequence numbers
function automatic tb_frame next_renumbered(int venue, tb_frame original);
  rx_info_t info = rx_parse(original.data, model.max_frame);
  tb_frame  frame = renumber(original, venue_seq[venue]);
  venue_seq[venue] += get_be(original.data, info.l4 + 16, 2);
  return frame;
endfunction

// main path on both venues and both order ports at every pairing
task automatic test_25g_main();
  rule_t rule = empty_rule();
  tb_frame main_frames[$];
  start_up();
  read_pairs("f10o10,f10o25,f25o10,f25o25");
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_trading(8, 2);
  void'(pcap_read(case_path("main_a.pcap"), 0, main_frames));
  rule.enable = 1;
  rule.type_mask = 32'h1 << 3;
  rule.cond[0] = '{en: 1, lhs: 1, op: 4, rhs: 1, value: 0};
  rule.session = 0;
  rule.side = SIDE_BUY;
  rule.price_src = 1;
  rule.price_ofs = -2;
  rule.qty_src = 2;
  rule.qty = 5;
  prog_rule(0, 0, rule);
  for (int i = 0; i < 8; i++) trade_rule(1, i, 1, 1'(i % 2), 50);
  venue_seq[0] = 64'd1;
  venue_seq[1] = 64'd1;

  foreach (pair_feed[k]) begin
    int messages = 0;
    int per_venue[NUM_VENUES] = '{0, 0};
    int first_order = model.all_orders.size();
    int sent[NUM_ORDER_PORTS];
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);
    for (int o = 0; o < NUM_ORDER_PORTS; o++) sent[o] = port_orders_sent[NUM_FEED_PORTS+o];

    // venue 0 takes the main path frames, venue 1 trades on line A copied on line B
    foreach (main_frames[i]) begin
      tb_frame frame = next_renumbered(0, main_frames[i]);
      send_frame(0, frame);
      wait_frame_done(frame);
      repeat (100) @(posedge core_clk);
    end
    for (int n = 0; n < 8; n++) begin
      bytes_t body;
      int count = 1 + n % 3;
      tb_frame frame, copy;
      for (int m = 0; m < count; m++) begin
        bytes_t msg = large_trade_message(instr_keys[(n+m)%8], 10000 + 7 * n, 1 + (n + m) % 9);
        foreach (msg[b]) body.push_back(msg[b]);
      end
      messages += count;
      frame = next_packet(1, 0, count, body);
      send_frame(2, frame);
      wait_frame_done(frame);

      // the model decides at the frame end, so the copy must not race the original
      repeat (20) @(posedge core_clk);
      copy = large_feed_frame(1, venue_seq[1] - 64'(count), count, body);
      send_frame(3, copy);
      wait_frame_done(copy);
      repeat ($urandom_range(300, 150)) @(posedge core_clk);
    end
    wait_settled(400);

    for (int i = first_order; i < model.all_orders.size(); i++)
    per_venue[model.all_orders[i].venue]++;
    if (per_venue[0] != 1 || per_venue[1] != messages)
      tb_error($sformatf(
               "%s: model predicts %0d and %0d orders on the venues, the case needs 1 and %0d",
               pair_name(),
               per_venue[0],
               per_venue[1],
               messages
               ));
    for (int o = 0; o < NUM_ORDER_PORTS; o++)
    if (port_orders_sent[NUM_FEED_PORTS+o] == sent[o])
      tb_error($sformatf("%s: order port %0d sent no order", pair_name(), o));
    $display("%s: %0d orders on order port 0, %0d on order port 1", pair_name(),
             port_orders_sent[NUM_FEED_PORTS] - sent[0],
             port_orders_sent[NUM_FEED_PORTS+1] - sent[1]);
  end
endtask

// venue 0 alone, which the trigger pcap feeds, so that setup takes fewer table writes
task automatic setup_venue0(input int instruments, input int sessions);
  load_types(0);
  add_instruments(0, instruments);
  for (int s = 0; s < sessions; s++)
    setup_session(s, s % NUM_ORDER_PORTS, MODE_IMMEDIATE, default_peer_wnd);
  prog_filter(0, 0, 32'hef0a0101, 16'd30001);
  feed_start(0, 64'd1);
  scoreboard_on = 1;
endtask

// random triggers on feed port 0 for both order ports, RX clocks at +ppm and -ppm
tb_frame trigger_frames[$];
int trigger_next;

task automatic send_triggers(input int count);
  realtime base = $realtime;
  realtime first;
  for (int i = 0; i < count; i++) begin
    tb_frame original, frame;
    if (trigger_next >= trigger_frames.size()) trigger_next = 0;
    original = trigger_frames[trigger_next++];
    if (i == 0) first = original.send_time;
    frame = next_renumbered(0, original);
    frame.send_time = base + original.send_time - first;
    send_frame(0, frame);
  end
endtask

task automatic test_25g_latency();
  int triggers;
  int ppm;
  start_up();
  read_pairs("f25o25");
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 10000;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 100;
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

  foreach (pair_feed[k]) begin
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);
    latency.delete();
    send_triggers(triggers);
    wait_quiet(3000);
    wait_settled(200);
    pair_latency(latency_limit(), 3, triggers);
  end
endtask

// One 80-bit word holds the last byte of block A, all of block B and the first byte of block C
// when B starts on bit 2 or 4 of the word. The key, the only field the rule reads, ends on A's
// last byte, straddles A and B, or straddles B and C.
task automatic test_25g_split_word();
  int frames;
  int first_offset[6] = '{0, 0, -3, -3, -9, -9};
  int end_bit[6] = '{1, 3, 27, 29, 77, 79};
  start_up();
  read_pairs("f25o25,f25o10");
  if (!$value$plusargs("frames=%d", frames)) frames = 60;
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_venue0(8, 1);
  for (int i = 0; i < 8; i++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'h1 << 3;
    rule.session = 0;
    rule.side = 1'(i % 2);
    rule.price_src = 8;
    rule.qty = 1;
    prog_rule(0, i, rule);
    prog_book(
        0, i,
        '{bid_px: 10000 + i, bid_qty: 5, ask_px: 10010, ask_qty: 5, last_px: 0, last_qty: 0});
  end
  venue_seq[0] = 64'd1;

  foreach (pair_feed[k]) begin
    int seen[6] = '{0, 0, 0, 0, 0, 0};
    longint low[6], high[6];
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);
    if (!feed_25g) tb_error("the split word needs the feed port at 25G");
    latency.delete();
    foreach (low[v]) begin
      low[v]  = 64'h7fffffffffffffff;
      high[v] = 0;
    end

    for (int n = 0; n < frames; n++) begin
      int variant = n % 6;
      int lead = 0;
      int count = 2;
      int mark, first;
      bytes_t body, trade, tail;
      tb_frame frame;
      bit one_word = 1;
      for (int f = 0; f < n % 4; f++) begin
        bytes_t fill = large_filler_message($urandom_range(40, 3));
        foreach (fill[b]) body.push_back(fill[b]);
        lead += fill.size();
        count++;
      end
      trade = large_trade_message(instr_keys[n%8], 10000, 1);
      foreach (trade[b]) body.push_back(trade[b]);
      tail = large_filler_message(24);
      foreach (tail[b]) body.push_back(tail[b]);
      frame = next_packet(0, 0, count, body);
      mark = 54 + lead + 6;
      frame.align_byte = mark;
      frame.align_bit = end_bit[variant];
      send_frame(0, frame);
      wait_frame_done(frame);

      // the ten bytes from A's last to C's first share one word, the bytes around them do not
      first = mark + first_offset[variant];
      for (int i = first + 1; i < first + 10; i++)
      if (frame.byte_time[i] != frame.byte_time[first]) one_word = 0;
      if (frame.byte_time[first-1] == frame.byte_time[first] ||
          frame.byte_time[first+10] == frame.byte_time[first])
        one_word = 0;
      if (!one_word)
        tb_error($sformatf(
                 "frame %0d: bytes %0d to %0d around the key end %0d are not one word",
                 n,
                 first,
                 first + 9,
                 mark
                 ));

      wait_settled(60);
      if (latency.size() != n + 1) begin
        tb_error($sformatf("frame %0d: %0d latency samples, expected %0d", n, latency.size(), n + 1
                 ));
        break;
      end
      seen[variant]++;
      if (latency[n] < low[variant]) low[variant] = latency[n];
      if (latency[n] > high[variant]) high[variant] = latency[n];
      repeat ($urandom_range(120, 60)) @(posedge core_clk);
    end

    foreach (seen[v])
    if (seen[v] > 0)
      $display(
          "%s: key ending on word bit %0d, %0d triggers, latency %0d to %0d cycles",
          pair_name(),
          end_bit[v],
          seen[v],
          low[v],
          high[v]
      );
    pair_latency(latency_limit(), -1, frames);
  end
endtask

// Frame B starts five characters after frame A ends, so one 25G word can hold the end of A and
// the start of B. The reader splits that word, and every later word of B waits one cycle behind
// it, which is the backlog term of the latency budget.
task automatic test_25g_backlog();
  int frames;
  start_up();
  read_pairs("f25o10,f25o25");
  if (!$value$plusargs("frames=%d", frames)) frames = 120;
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = (p % 2 == 0) ? 100.0 : -100.0;
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_venue0(8, 1);
  for (int i = 0; i < 8; i++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'h1 << 3;
    rule.session = 0;
    rule.side = 1'(i % 2);
    rule.price_src = 8;
    rule.qty = 1;
    prog_rule(0, i, rule);
  end
  venue_seq[0] = 64'd1;
  rx_ipg[0] = 5;

  foreach (pair_feed[k]) begin
    int seen[2] = '{0, 0};
    longint low[2] = '{64'h7fffffffffffffff, 64'h7fffffffffffffff};
    longint high[2] = '{0, 0};
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);
    if (!feed_25g) tb_error("the backlog needs the feed port at 25G");
    latency.delete();

    // A's length is 3 modulo 4, so its terminate falls in lane 3 or 7 and B starts 5 later
    for (int n = 0; n < frames; n++) begin
      bytes_t body, trade;
      int count = 1;
      int shared;
      tb_frame first, second;
      first = next_packet(0, 0, 1, large_filler_message(4 * $urandom_range(40, 6) + 1));
      for (int f = 0; f < n % 3; f++) begin
        bytes_t fill = large_filler_message($urandom_range(30, 3));
        foreach (fill[b]) body.push_back(fill[b]);
        count++;
      end
      trade = large_trade_message(instr_keys[n%8], 10000, 1);
      foreach (trade[b]) body.push_back(trade[b]);
      second = next_packet(0, 0, count, body);
      send_frame(0, first);
      send_frame(0, second);
      wait_frame_done(second);
      wait_settled(60);
      if (latency.size() != n + 1) begin
        tb_error($sformatf("pair %0d: %0d latency samples, expected %0d", n, latency.size(), n + 1
                 ));
        break;
      end
      shared = first.byte_time[first.data.size()-1] == second.sof_time;
      seen[shared]++;
      if (latency[n] < low[shared]) low[shared] = latency[n];
      if (latency[n] > high[shared]) high[shared] = latency[n];
      repeat ($urandom_range(120, 60)) @(posedge core_clk);
    end

    for (int shared = 0; shared < 2; shared++)
    if (seen[shared] > 0)
      $display(
          "%s: %0d pairs %s, latency %0d to %0d cycles",
          pair_name(),
          seen[shared],
          shared ? "with A's end and B's start in one word" : "in separate words",
          low[shared],
          high[shared]
      );
    if (seen[1] == 0)
      tb_error($sformatf("%s: no pair had A's end and B's start in one word", pair_name()));
    pair_latency(latency_limit(), 3, frames);
  end
  rx_ipg[0] = 12;
endtask

// every feed port at 25G, frames back to back at the minimum gap, RX clocks at +-100 ppm
task automatic feed_port(input int port, input tb_frame pattern, input logic [63:0] first_seq,
                         input int per_packet, input int count);
  for (int i = 0; i < count; i++) begin
    tb_frame frame = renumber(pattern, first_seq + 64'(i) * 64'(per_packet));
    while (rx_queue[port].size() >= 4) @(posedge core_clk);
    send_frame(port, (port % 2 == 1) ? copy_frame(frame, 1) : frame);
  end
endtask

task automatic test_25g_line_rate();
  string names[2] = '{"line_rate_64.pcap", "line_rate_1500.pcap"};
  int counts[2];
  int frames_total = 0;
  longint messages_total = 0;
  logic [63:0] seq = 64'd1;
  logic [31:0] data;
  start_up();
  read_pairs("f25o10");
  if (!$value$plusargs("frames64=%d", counts[0])) counts[0] = 2000;
  if (!$value$plusargs("frames1500=%d", counts[1])) counts[1] = 200;
  for (int p = 0; p < NUM_FEED_PORTS; p++) rx_ppm[p] = (p % 2 == 0) ? 100.0 : -100.0;
  set_pair_rates(pair_feed[0], pair_order[0]);
  if (!feed_25g) tb_error("the line rate test needs the feed ports at 25G");
  setup_trading(200, 1);

  foreach (names[k]) begin
    tb_frame frames[$];
    int count = counts[k];
    int per_packet;
    if (count == 0) continue;
    void'(pcap_read(case_path(names[k]), 0, frames));
    per_packet = int'(get_be(frames[0].data, 42 + 8, 2));
    $display("%0d frames of %0d bytes with %0d messages on each feed port", count,
             frames[0].data.size(), per_packet);
    fork
      feed_port(0, frames[0], seq, per_packet, count);
      feed_port(1, frames[0], seq, per_packet, count);
      feed_port(2, frames[0], seq, per_packet, count);
      feed_port(3, frames[0], seq, per_packet, count);
    join
    seq += 64'(count) * 64'(per_packet);
    frames_total += count;
    messages_total += longint'(count) * per_packet;
  end
  wait_quiet(4000);

  for (int p = 0; p < NUM_FEED_PORTS; p++) begin
    if (rx_frames_sent[p] != frames_total)
      tb_error($sformatf("port %0d sent %0d frames of %0d", p, rx_frames_sent[p], frames_total));
    reg_expect(port_addr(8'(p), MAC_RX_GOOD), 32'(frames_total), $sformatf(
               "good frames on port %0d", p));
    reg_expect(port_addr(8'(p), PARSE_FEED), 32'(frames_total), $sformatf(
               "feed frames on port %0d", p));
    reg_read(port_addr(8'(p), PCS_RX_FIFO_DELETED), data);
    $display("port %0d: %0d RX words deleted", p, data);
  end
  for (int v = 0; v < NUM_VENUES; v++) begin
    if (model.packets[v] != frames_total)
      tb_error($sformatf(
               "model took %0d packets of %0d on venue %0d", model.packets[v], frames_total, v));
    reg_expect(venue_addr(8'(v), FEED_PACKETS), 32'(frames_total), $sformatf(
               "packets of venue %0d", v));
    reg_expect(venue_addr(8'(v), FEED_MESSAGES), 32'(messages_total), $sformatf(
               "messages of venue %0d", v));
    reg_expect(venue_addr(8'(v), FEED_GAPS), 0, $sformatf("gaps of venue %0d", v));
  end
endtask

// 256-byte session host frames keep order port 0 busy while triggers arrive
bit host_stop;

task automatic host_stream(input int session, input int payload_bytes);
  while (!host_stop)
    if (model.host_fits(session, payload_bytes)) begin
      send_host_frame(session, payload_bytes);
    end else begin
      @(posedge core_clk);
    end
endtask

task automatic test_25g_host_frames();
  int triggers;
  int frame_bytes = 256;
  start_up();
  check_wire_ipid = 1;
  read_pairs("f25o25,f25o10");
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 300;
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

  foreach (pair_feed[k]) begin
    int waited = 0;
    int hosts;
    longint idle_high = 0, high = 0, bound;
    real frame_cycles;
    if (k > 0) set_pair_rates(pair_feed[k], pair_order[k]);

    // the latency on an idle order port first
    latency.delete();
    send_triggers(triggers / 2);
    wait_sent(0, 300);
    wait_settled(200);
    foreach (latency[i]) if (latency[i] > idle_high) idle_high = latency[i];
    pair_latency(latency_limit(), -1, triggers / 2);

    // A host frame can never be aborted, so it may add only its time on the line, counted in
    // whole cycles because start blocks are seen on word edges.
    frame_cycles = line_cycles(frame_bytes, NUM_FEED_PORTS);
    bound = longint'($ceil(frame_cycles));

    latency.delete();
    hosts = host_sent;
    u_txi.stall_percent = 0;
    host_stop = 0;
    fork
      host_stream(2, frame_bytes - 54);
    join_none
    repeat (200) @(posedge core_clk);
    send_triggers(triggers);
    wait_sent(0, 1000);
    host_stop = 1;
    wait_settled(400);
    u_txi.stall_percent = 20;

    foreach (latency[i]) begin
      if (latency[i] > idle_high) waited++;
      if (latency[i] > high) high = latency[i];
    end
    $display(
        "HOST_DELAY added=%0d bound=%0d cycles, %s, %0d host frames of %0d bytes, frame time %0.3f cycles, %0d of %0d orders above the idle maximum of %0d",
        high - idle_high, bound, pair_name(), host_sent - hosts, frame_bytes, frame_cycles, waited,
        latency.size(), idle_high);
    pair_latency(idle_high + bound, -1, triggers);
    if (waited == 0) tb_error($sformatf("%s: no order waited behind a host frame", pair_name()));
    if (host_sent - hosts < triggers / 4)
      tb_error($sformatf("%s: only %0d host frames were sent", pair_name(), host_sent - hosts));
  end
endtask

string names_25g[] = '{
    "large25_main",
    "large25_latency",
    "large25_split_word",
    "large25_line_rate",
    "large25_host_frames",
    "large25_backlog"
};
int selected_25g = -1;
bit done_25g;

task automatic run_25g_test(input string name);
  foreach (names_25g[i]) if (names_25g[i] == name) selected_25g = i;
  if (selected_25g < 0) tb_error($sformatf("%s has no test task", name));
  else wait (done_25g);
endtask

initial begin
  wait (selected_25g == 0);
  test_25g_main();
  done_25g = 1;
end

initial begin
  wait (selected_25g == 1);
  test_25g_latency();
  done_25g = 1;
end

initial begin
  wait (selected_25g == 2);
  test_25g_split_word();
  done_25g = 1;
end

initial begin
  wait (selected_25g == 3);
  test_25g_line_rate();
  done_25g = 1;
end

initial begin
  wait (selected_25g == 4);
  test_25g_host_frames();
  done_25g = 1;
end

initial begin
  wait (selected_25g == 5);
  test_25g_backlog();
  done_25g = 1;
end

`else

task automatic run_25g_test(input string name);
  tb_error($sformatf("%s runs in the large build only", name));
endtask

`endif

`include "dzh_top_tests_order.svh"
