task automatic test_main_path();
  rule_t rule = empty_rule();
  start_up();
  setup_trading(1, 1);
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
  send_pcap("main_a.pcap", 0, $realtime);
  wait_quiet(2000);
  if (model.all_orders.size() != 1)
    tb_error($sformatf("model predicts %0d orders, the case needs 1", model.all_orders.size()));
endtask

task automatic test_rx_cases();
  int fd;
  int index, length;
  string   name;
  tb_frame frames[$];
  start_up();
  setup_trading(200, 1);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'h1 << 3;
    rule.cond[0] = '{en: 1, lhs: 1, op: 3, rhs: 3, value: 0};
    rule.price_src = 10;
    rule.qty = 1;
    prog_rule(0, r, rule);
  end

  // the generator's class of each frame against the model's own parse
  fd = $fopen(case_path("rx_cases.txt"), "r");
  if (fd == 0) tb_error("cannot open rx_cases.txt");
  void'(pcap_read(case_path("rx_cases_a.pcap"), 0, frames));
  while (fd != 0 && $fscanf(
      fd, "%d %s %d", index, name, length
  ) == 3) begin
    rx_info_t info = rx_parse(frames[index].data, model.max_frame);
    bit feed = info.reason == PR_FEED && info.ip_dst == 32'hef0a0101 && info.dport == 30001;
    string seen = info.verdict == VERDICT_RUNT ? "runt" : info.verdict == VERDICT_OVERSIZE ? "oversize" :
          info.verdict == VERDICT_FCS ? "bad_fcs" : info.reason == PR_BAD_CHECKSUM ? "bad_ip_checksum" :
          info.reason == PR_FRAGMENT ? "fragment" : !feed ? "other_group" : "good";
    string wanted = (name == "vlan" || name == "vlan2" || name == "ip_options") ? "good" : name;
    if (seen != wanted)
      tb_error($sformatf("rx case %0d (%s): model classifies it as %s", index, name, seen));
  end
  if (fd != 0) $fclose(fd);

  send_pcap("rx_cases_a.pcap", 0, $realtime);
  wait_quiet(4000);
endtask

task automatic test_random();
  start_up();
  setup_trading(200, NUM_SESSIONS);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = empty_rule();
    rule.enable = $urandom_range(9) > 0;
    rule.type_mask = 32'($urandom) & 32'h7e;
    for (int j = 0; j < 4; j++) begin
      rule.cond[j].en = $urandom_range(2) == 0;
      rule.cond[j].lhs = $urandom_range(15);
      rule.cond[j].op = $urandom_range(5);
      rule.cond[j].rhs = $urandom_range(7);
      rule.cond[j].value = $urandom_range(12000) - 2000;
    end
    rule.session = $urandom_range(NUM_SESSIONS - 1);
    rule.side = $urandom_range(1);
    rule.price_src = $urandom_range(15);
    rule.price_ofs = 16'($urandom_range(200) - 100);
    rule.qty_src = $urandom_range(4);
    rule.qty = 24'($urandom_range(300) + 1);
    prog_rule(0, r, rule);
  end
  for (int i = 0; i < 200; i++) begin
    risk_instr_t state;
    state.position = $urandom_range(2000) - 1000;
    state.notional = 0;
    state.ref_px   = 10000;
    state.profile  = 8'($urandom_range(3));
    prog_risk_instr(0, i, state);
  end
  for (int profile = 1; profile < 4; profile++) begin
    limit_t limit = wide_limit();
    limit.max_long = $urandom_range(3000);
    limit.max_short = $urandom_range(3000);
    limit.max_qty = $urandom_range(400);
    limit.max_notional = 64'($urandom_range(50000000));
    limit.collar = $urandom_range(3000);
    prog_limit(0, profile, limit);
  end
  send_pcap("random_a.pcap", 0, $realtime);
  send_pcap("random_b.pcap", 1, $realtime);
  wait_quiet(5000);
endtask

task automatic test_latency();
  int triggers;
  start_up();
  setup_trading(200, 1);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'hffffff00;
    rule.cond[0] = '{en: 1, lhs: 3, op: 4, rhs: 0, value: -1000};
    rule.cond[1] = '{en: $urandom_range(1), lhs: 1, op: 5, rhs: 0, value: 0};
    rule.side = $urandom_range(1);
    rule.price_src = ($urandom_range(1) == 0) ? 1 : 10;
    rule.qty_src = ($urandom_range(1) == 0) ? 2 : 0;
    rule.qty = 4;
    prog_rule(0, r, rule);
  end
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 10000;
  send_pcap("latency_a.pcap", 0, $realtime, triggers);
  wait_quiet(3000);
  report_latency(28, 3, triggers);
endtask

// register sweep over every register of the build listed in regs/*.yaml
task automatic test_reg_sweep();
  string list = {out_dir, "/regs.txt"};
  string kind, access, reset_text, block, name;
  int fd, addr, status;
  logic [31:0] mask, value, pattern, data;
  logic [1:0] resp;
  logic [31:0] build_value;
  int reads = 0;

  finish_orders = 0;
  finish_counters = 0;
  finish_log = 0;
  model = new();
  core_rst <= 1;
  for (int p = 0; p < NUM_PORTS; p++) rx_rst_cycles[p] = 16;
  repeat (32) @(posedge core_clk);
  core_rst <= 0;
  repeat (4) @(posedge core_clk);

  status = $system(
      {
        "python3 ",
        root_dir,
        "/dv/scripts/reg_list.py ",
        NUM_VENUES == 1 ? "small" : "large",
        " ",
        list
      }
  );
  fd = $fopen(list, "r");
  if (status != 0 || fd == 0) begin
    tb_error("register list not made");
    return;
  end

  // fixed read and write latency with no stalls
  u_axil.max_delay = 0;
  reg_read(HOST_ID, data);
  if (u_axil.r_edge - u_axil.ar_edge != 5)
    tb_error($sformatf(
             "read took %0d cycles from AR to R, expected 5", u_axil.r_edge - u_axil.ar_edge));
  reg_write(HOST_SCRATCH, 32'h5a5a0001);
  if (u_axil.b_edge - u_axil.aw_edge != 2)
    tb_error($sformatf(
             "write took %0d cycles from AW to B, expected 2", u_axil.b_edge - u_axil.aw_edge));
  reg_write(HOST_SCRATCH, 0);
  u_axil.max_delay = 3;

  build_value = 32'(NUM_VENUES) | (32'(NUM_ORDER_PORTS) << 4) | (32'(NUM_SESSIONS) << 8) |
        (HAS_25G ? 32'h10000 : 32'h0);
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind == "hole") begin
      void'($fscanf(fd, "%d %s", addr, block));
      reg_expect(16'(addr), 0, $sformatf("empty offset of %s", block));
      reg_write(16'(addr), 32'hffffffff, block == "host" ? 2'b10 : 2'b00);
      reg_expect(16'(addr), 0, $sformatf("empty offset of %s after a write", block));
      continue;
    end
    void'($fscanf(fd, "%d %s %s %d %s %s", addr, access, reset_text, mask, block, name));
    reads++;
    reg_read(16'(addr), value);

    // reset values
    if (name == "host.build") begin
      if (value !== build_value)
        tb_error($sformatf("BUILD reads %h, expected %h", value, build_value));
    end else if (reset_text != "-") begin
      logic [31:0] reset_value = reset_text.atoi();
      if (access != "wo" && (value & mask) !== (reset_value & mask))
        tb_error($sformatf("%s: reset value %h, expected %h", name, value & mask, reset_value & mask
                 ));
    end else if (access == "rw" && (value & mask) !== 0) begin
      tb_error($sformatf("%s: reset value %h, expected 0", name, value & mask));
    end
    if (access == "wo" && value !== 0)
      tb_error($sformatf("%s: write-only register reads %h", name, value));

    // read-write bits hold what is written; staged registers are left out
    if (access == "rw" && name.substr(
            name.len() - 11, name.len() - 1
        ) != "expected_lo" && name.substr(
            name.len() - 11, name.len() - 1
        ) != "expected_hi") begin
      for (int k = 0; k < 3; k++) begin
        pattern = (k == 0) ? ~value : (k == 1) ? 32'ha5a5a5a5 : $urandom;
        reg_write(16'(addr), pattern);
        reg_expect(16'(addr), pattern, $sformatf("%s after writing %h", name, pattern), mask);
      end
      reg_write(16'(addr), value);
      reg_expect(16'(addr), value, $sformatf("%s restored", name), mask);
    end

    // writes to read-only registers change nothing
    if (access == "ro") begin
      reg_write(16'(addr), ~value, block == "host" ? 2'b10 : 2'b00);
      if (name == "host.id" || name == "host.version" || name == "host.build")
        reg_expect(16'(addr), value, $sformatf("%s after a write", name));
    end
  end
  $fclose(fd);

  // sessions above the build's count have no registers
  for (int s = NUM_SESSIONS; s < 8; s++) begin
    reg_write(session_addr(8'(s), ORD_SESSION_ACK), 32'hffffffff);
    reg_expect(session_addr(8'(s), ORD_SESSION_ACK), 0, $sformatf("ACK of missing session %0d", s));
  end
  $display("%0d registers swept", reads);
  if (reads < 100) tb_error("too few registers in the list");
  finish_orders = 0;
  finish_counters = 0;
  finish_log = 0;
endtask

// two triggers on one instrument a cycle or two apart, only one fits MAX_LONG
task automatic test_same_instrument();
  limit_t limit = wide_limit();
  start_up();
  setup_trading(12, 1);
  limit.max_long = 15;
  prog_limit(0, 1, limit);
  for (int i = 0; i < 12; i++) begin
    risk_instr_t state = '{default: 0};
    rule_t rule = empty_rule();
    state.profile = 1;
    prog_risk_instr(0, i, state);
    rule.enable = 1;
    rule.type_mask = (32'h1 << 5) | (32'h1 << 6);
    rule.price_src = 8;
    rule.qty = 10;
    prog_rule(0, i, rule);
    prog_book(
        0, i,
        '{bid_px: 1000 + i, bid_qty: 5, ask_px: 1010, ask_qty: 5, last_px: 0, last_qty: 0});
  end
  send_pcap("hazard_a.pcap", 0, $realtime);
  wait_quiet(3000);
  if (model.reject_count[REJ_LONG] != 12)
    tb_error($sformatf(
             "model predicts %0d REJ_LONG, the case needs 12", model.reject_count[REJ_LONG]));
endtask

// session host frames and orders share one sequence space while the peer acknowledges
task automatic test_seq_continuity();
  start_up();
  peer_window_min  = 3000;
  peer_window_max  = 9000;
  peer_ack_delay   = 60;
  default_peer_wnd = 8000;
  setup_trading(200, NUM_SESSIONS);
  always_fire_rules(200, 32'hffffff00);
  for (int r = 0; r < 200; r++) begin
    rule_t rule = model.rules[0][r];
    rule.session = r % NUM_SESSIONS;
    prog_rule(0, r, rule);
  end
  fork
    send_pcap("latency_a.pcap", 0, $realtime, 400);
    for (int i = 0; i < 60; i++) begin
      repeat ($urandom_range(400, 50)) @(posedge core_clk);
      send_host_frame($urandom_range(NUM_SESSIONS - 1), $urandom_range(180, 1));
    end
  join
  wait_quiet(4000);
endtask

// a host frame racing orders against a small peer window; the peer checks the window
task automatic test_host_race();
  logic [31:0] accepted, window_rejects, decisions;
  start_up();
  peer_window_min = 60;
  peer_window_max = 200;
  peer_ack_delay  = 150;
  setup_trading(200, 1);
  setup_session(0, 0, MODE_IMMEDIATE, 120, 0);
  peer_sessions.delete(0);
  always_fire_rules(200, 32'hffffff00);
  check_tx_frames = 0;
  fork
    send_pcap("latency_a.pcap", 0, $realtime, 300);
    for (int i = 0; i < 40; i++) begin
      repeat ($urandom_range(300, 20)) @(posedge core_clk);
      send_host_frame(0, $urandom_range(90, 10));
    end
  join
  wait_quiet(6000);
  host_expect[0].delete();
  reg_read(RISK_ACCEPTED, accepted);
  reg_read(RISK_REJECTS_WINDOW, window_rejects);
  reg_read(venue_addr(0, TRIG_DECISIONS), decisions);
  if (decisions != model.decisions[0])
    tb_error($sformatf("%0d decisions, expected %0d", decisions, model.decisions[0]));
  if (accepted + window_rejects != decisions)
    tb_error(
        $sformatf(
        "%0d accepted and %0d window rejects for %0d decisions", accepted, window_rejects, decisions
        ));
  if (window_rejects == 0)
    tb_error("the window never limited an order, so the race was not exercised");
  if (peer_sessions[0].segments == 0) tb_error("no segment reached the peer");
  $display("peer saw %0d segments, %0d window rejects", peer_sessions[0].segments, window_rejects);
  finish_orders = 0;
  finish_counters = 0;
  finish_log = 0;
endtask

// core_rst alone in mid-traffic, with an AXI4-Lite write offered in its last cycle
task automatic test_core_reset();
  logic [1:0] resp;
  logic [31:0] data;
  longint release_edge;
  bytes_t raw, raw_record;
  logic [63:0] raw_header = '0;
  start_up();
  setup_trading(200, 1);
  always_fire_rules(200, 32'hffffff00);
  send_pcap("latency_a.pcap", 0, $realtime, 200);
  repeat (3000) @(posedge core_clk);

  // reset in mid-traffic; the write is offered while core_rst is still high
  check_tx_frames = 0;
  core_rst <= 1;
  repeat (2) @(posedge core_clk);
  for (int i = 0; i < 30; i++) begin
    @(posedge core_clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready || txi_tready || s_axil_bvalid || s_axil_rvalid ||
          m_tvalid != 0)
      tb_error("a ready or valid output is high during core_rst");
    for (int p = 0; p < NUM_PORTS; p++)
    if (tx_word[p][31:0] !== 32'h00ff00ff)
      tb_error($sformatf("port %0d sends %h during core_rst", p, tx_word[p]));
  end
  // a write, a read and a raw host frame all offered in the last reset cycle
  for (int i = 0; i < 60; i++) raw.push_back(8'($urandom));
  put_be(raw, 0, 6, 48'h0200000000fe);
  put_be(raw, 6, 6, 48'h020000000001);
  put_be(raw, 12, 2, 16'h88b5);
  raw_header[2:0] = 3'(NUM_FEED_PORTS);
  for (int i = 0; i < 8; i++) raw_record.push_back(raw_header[8*i+:8]);
  foreach (raw[i]) raw_record.push_back(raw[i]);
  fork
    begin
      u_axil.write(HOST_SCRATCH, 32'hc0de0001, resp, 1);
    end
    begin
      u_axil.read(HOST_ID, data, resp, 1);
    end
    begin
      u_txi.send(raw_record, 1);
    end
    begin
      @(posedge core_clk);
      core_rst <= 0;
      @(posedge core_clk);
      release_edge = longint'(core_edge);
      time_reset(release_edge);
    end
  join
  if (u_axil.aw_edge != release_edge || u_axil.w_edge != release_edge)
    tb_error($sformatf(
             "write taken at edges %0d and %0d, the first edge after reset is %0d",
             u_axil.aw_edge,
             u_axil.w_edge,
             release_edge
             ));
  if (u_axil.ar_edge != release_edge)
    tb_error($sformatf("read taken at edge %0d, the first edge after reset is %0d", u_axil.ar_edge,
                       release_edge));
  if (u_txi.first_edge != release_edge)
    tb_error($sformatf("host frame beat taken at edge %0d, the first edge after reset is %0d",
                       u_txi.first_edge, release_edge));
  reg_expect(HOST_SCRATCH, 32'hc0de0001, "scratch written in the first cycle after reset");

  // the RX fronts stayed locked, and the block works again once programmed anew
  for (int p = 0; p < NUM_PORTS; p++) rx_queue[p].delete();
  repeat (200) @(posedge core_clk);
  for (int p = 0; p < NUM_PORTS; p++)
    reg_expect(port_addr(8'(p), PCS_RX_STATUS), 32'h1, "lock kept", 32'h1);
  for (int p = 0; p < NUM_PORTS; p++) tx_frames[p].delete();
  peer_sessions.delete();
  session_port_base += 100;
  model = new();
  restart_scoreboard();

  // the raw frame sent after the reset is the first of its port
  raw_frames_offered = 1;
  port_host_sent[NUM_FEED_PORTS] = 1;
  wait_init();
  check_tx_frames = 1;
  setup_trading(200, 1);
  always_fire_rules(200, 32'hffffff00);
  send_pcap("latency_a.pcap", 0, $realtime, 50);
  wait_quiet(3000);
endtask

// rx_rst of one feed port cuts the frame in progress; the first frame after relock is taken
task automatic test_rx_reset();
  tb_frame frames[$];
  tb_frame long_frame, lost, first;
  logic [63:0] next_seq;
  logic [31:0] data, cuts;
  start_up();
  setup_trading(200, 1);
  always_fire_rules(200, 32'hffffff00);
  send_pcap("latency_a.pcap", 0, $realtime, 20);
  wait_quiet(500);

  // a long frame of trades that no rule reads, reset while it is on the wire
  void'(pcap_read(case_path("line_rate_1500.pcap"), 0, frames));
  long_frame = renumber(frames[0], model.expected[0]);
  long_frame.port = 0;
  send_frame(0, long_frame);
  wait (g_port[0].u_rx.frame == long_frame);
  repeat (100) @(posedge core_clk);
  rx_rst_cycles[0] = 8;
  wait (rx_rst[0] === 1'b1);
  model.rx_frame_cut(long_frame);
  model.expected[0] = get_be(long_frame.data, 50 - 8, 8) + get_be(long_frame.data, 50, 2);

  // a trigger offered at release reaches the wire before lock and is lost
  frames.delete();
  void'(pcap_read(case_path("latency_a.pcap"), 0, frames));
  lost = renumber(frames[30], model.expected[0]);
  lost.lost = 1;
  send_frame(0, lost);
  wait (rx_rst[0] === 1'b0);
  @(posedge core_clk);
  reg_read(port_addr(0, PCS_RX_STATUS), data);
  if (data[0]) tb_error("port 0 reports block lock right after rx_rst");
  poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 200, "port 0 link after rx_rst");

  // E after a cut packet is after its last message shown, so the host sets it
  feed_start(0, model.expected[0]);
  next_seq = model.expected[0];
  for (int i = 31; i < 41; i++) begin
    first = renumber(frames[i], next_seq);
    next_seq += get_be(first.data, 50, 2);
    send_frame(0, first);
  end
  wait_quiet(3000);
  reg_read(port_addr(0, MAC_RX_CUT), cuts);
  if (cuts != 1) tb_error($sformatf("%0d frames cut on port 0, expected 1", cuts));
  finish_orders = 1;
  finish_counters = 0;
  finish_log = 1;
endtask

// every feed port at line rate, minimum gap, rx_clk at +-100 ppm
task automatic test_line_rate(input string name);
  tb_frame frames[$];
  int count;
  int per_packet;
  logic [31:0] data;
  if (!$value$plusargs("frames=%d", count)) count = 2000;
  start_up();
  setup_trading(200, 1);
  for (int p = 0; p < NUM_FEED_PORTS; p++) rx_ppm[p] = (p % 2 == 0) ? 100.0 : -100.0;
  void'(pcap_read(case_path(name), 0, frames));
  per_packet = int'(get_be(frames[0].data, 42 + 8, 2));
  for (int i = 0; i < count; i++) begin
    for (int p = 0; p < NUM_FEED_PORTS; p++) begin
      tb_frame frame = renumber(frames[0], 64'd1 + 64'(i) * 64'(per_packet));
      send_frame(p, (p % 2 == 1) ? copy_frame(frame, 1) : frame);
    end
  end
  wait_quiet(4000);
  for (int p = 0; p < NUM_FEED_PORTS; p++) begin
    if (rx_frames_sent[p] < count)
      tb_error($sformatf("port %0d sent %0d frames", p, rx_frames_sent[p]));
    reg_expect(port_addr(8'(p), MAC_RX_GOOD), 32'(count), $sformatf("good frames on port %0d", p));
  end
  if (model.packets[0] != count)
    tb_error($sformatf("model took %0d packets of %0d", model.packets[0], count));
endtask

// A/B tests: trades on known keys fire orders, the others miss the book
function automatic logic [31:0] missing_key();
  int instr, rule;
  logic [31:0] key;
  do key = $urandom; while (model.lookup(0, key, instr, rule));
  return key;
endfunction

function automatic tb_frame ab_packet(input int line, input logic [63:0] seq, input int trades,
                                      input int known, input int payload = 0);
  bytes_t messages[$];
  int length = 12;
  for (int i = 0; i < trades; i++) begin
    logic [31:0] key = (i < known) ? instr_keys[$urandom_range(199)] : missing_key();
    messages.push_back(trade_message(key, 32'($urandom_range(11000, 9000)), $urandom_range(9, 1)));
    length += 16;
  end
  if (payload > length) messages.push_back(filler_message(payload - length));
  return feed_frame(line, seq, messages);
endfunction

task automatic ab_setup();
  start_up();
  setup_trading(200, 1);
  always_fire_rules(200, 32'h1 << 3);
endtask

task automatic set_hold(input int cycles);
  reg_write(venue_addr(0, FEED_HOLD), cycles);
  model.hold[0] = cycles;
endtask

function automatic logic [63:0] frame_count(tb_frame frame);
  return get_be(frame.data, 50, 2);
endfunction

// the leader carries every packet first, the other line copies it a fixed lag later; the
// leader loses some packets and spoils others, and the roles swap after a quiet spell
task automatic test_ab_lead();
  logic [63:0] seq = 1;
  realtime spacing = 500ns;
  realtime lag = 20us;
  int count = 200;
  ab_setup();
  for (int phase = 0; phase < 2; phase++) begin
    int leader = (phase == 0) ? 1 : 0;
    realtime base = $realtime + 2us;
    for (int i = 0; i < count; i++) begin
      tb_frame lead_copy, lag_copy;
      tb_frame frame = ab_packet(0, seq, $urandom_range(3, 1), (i % 10 == 3) ? 1 : 0);
      int fate = $urandom_range(99);
      lead_copy = (leader == 0) ? frame : copy_frame(frame, 1);
      lag_copy = (leader == 0) ? copy_frame(frame, 1) : frame;
      seq += frame_count(frame);
      lead_copy.send_time = base + i * spacing;
      lag_copy.send_time = base + lag + i * spacing;
      // the leader loses 6 % and spoils 3 %, the lagging line loses 2 % others
      if (fate >= 6) send_frame(leader, (fate >= 8 && fate < 11) ? bad_fcs(lead_copy) : lead_copy);
      if (fate < 6 || fate >= 8) send_frame(1 - leader, lag_copy);
    end
    wait_sent(0, 3000);
    wait_sent(1, 3000);
  end
  if (model.gaps[0] != 0) tb_error($sformatf("model reports %0d gaps, the case has none", model.gaps[0]));
  if (model.tainted[0] == 0) tb_error("no spoiled packet was accepted, so the case missed it");
endtask

// line A leads and line B copies 20 us later; with HOLD at 3,000 cycles a packet lost on A
// leaves a gap before B can fill it, and with HOLD at 20,000 cycles B fills it
task automatic test_ab_hold();
  logic [63:0] seq = 1;
  realtime spacing = 1us;
  realtime lag = 20us;
  longint gaps_short;
  ab_setup();
  for (int phase = 0; phase < 2; phase++) begin
    realtime base = $realtime + 2us;
    set_hold(phase == 0 ? 3000 : 20000);
    for (int i = 0; i < 60; i++) begin
      tb_frame frame = ab_packet(0, seq, $urandom_range(3, 1), (i % 5 == 2) ? 1 : 0);
      tb_frame copy = copy_frame(frame, 1);
      seq += frame_count(frame);
      frame.send_time = base + i * spacing;
      copy.send_time = base + lag + i * spacing;
      // every tenth packet is lost on A, and one packet is lost on both lines
      if (i % 10 != 5) send_frame(0, frame);
      if (i != 45) send_frame(1, copy);
    end
    wait_sent(0, 3000);
    wait_sent(1, 3000);
    if (phase == 0) gaps_short = model.gaps[0];
  end
  if (gaps_short != 6 || model.gaps[0] != 7)
    tb_error($sformatf("model reports %0d and %0d gaps, the case needs 6 and 7", gaps_short,
                       model.gaps[0] - gaps_short));
endtask

// line B waits above E while it fills: at the lead bound it is still held when A brings the
// missing packet, one packet beyond the bound releases it with a gap
task automatic test_ab_lead_bound();
  logic [63:0] seq = 1;
  longint gaps_before;
  int held[4] = '{19, 20, 925, 926};
  ab_setup();
  set_hold(1000000);
  for (int p = 0; p < 2; p++) begin
    reg_write(port_addr(8'(p), MAC_RX_MAX_LEN), 1600);
  end
  model.max_frame = 1600;
  for (int run = 0; run < 4; run++) begin
    bit full = run < 2;
    tb_frame missing = ab_packet(0, seq, 1, 1, full ? 1536 : 0);
    tb_frame copies[$];
    seq += frame_count(missing);
    for (int i = 0; i < held[run]; i++) begin
      tb_frame frame = ab_packet(1, seq, 1, (full || i % 25 == 0) ? 1 : 0, full ? 1536 : 0);
      seq += frame_count(frame);
      send_frame(1, frame);
      if (i < 3) copies.push_back(copy_frame(frame, 0));
    end
    gaps_before = model.gaps[0];
    wait_sent(1, 1000);
    send_frame(0, missing);
    foreach (copies[i]) send_frame(0, copies[i]);
    wait_sent(0, 2000);
    if (model.gaps[0] - gaps_before != ((run % 2 == 1) ? 1 : 0))
      tb_error($sformatf("run %0d: model reports %0d gaps", run, model.gaps[0] - gaps_before));
  end
endtask

// lock loss on line A inside a long packet, then B supplies the rest; while A has no lock, a
// packet that waits on B is released at once
task automatic test_ab_lock_loss();
  logic [63:0] seq = 1;
  tb_frame broken;
  tb_frame later[$];
  realtime base;
  logic [31:0] losses, errored;
  ab_setup();

  // A leads by 10 us
  base = $realtime + 2us;
  for (int i = 0; i < 20; i++) begin
    tb_frame frame = ab_packet(0, seq, 2, (i % 4 == 1) ? 1 : 0);
    tb_frame copy = copy_frame(frame, 1);
    seq += frame_count(frame);
    frame.send_time = base + i * 1us;
    copy.send_time = base + 10us + i * 1us;
    send_frame(0, frame);
    send_frame(1, copy);
  end
  wait_sent(0, 200);

  // a trade and a 1,400-byte filler; lock falls in the filler, so the trade and the filler are
  // shown, the filler is left open and the cut packet is tainted
  broken = ab_packet(0, seq, 1, 1, 1440);
  seq += frame_count(broken);
  broken.lost = 1;
  port_impaired[0] = 1;
  send_frame(0, broken);
  wait (rx_current[0] == broken && rx_current_pos[0] >= 500);
  rx_bad_headers[0] = 3000;
  model.rx_frame_broken(broken, 480);
  send_frame(1, copy_frame(broken, 1));
  repeat (300) @(posedge core_clk);
  model.set_line_down(0, 0, 1);

  // B alone while A hunts; the packet after a lost one is released at once
  for (int i = 0; i < 8; i++) begin
    tb_frame frame = ab_packet(1, seq, 2, (i % 3 == 0) ? 1 : 0);
    seq += frame_count(frame);
    if (i != 3) send_frame(1, frame);
    later.push_back(copy_frame(frame, 0));
  end
  wait_sent(1, 200);
  while (rx_bad_headers[0] > 0) @(posedge core_clk);
  poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, "port 0 link after the header errors");
  model.set_line_down(0, 0, 0);

  // A relocked: its copies are duplicates, including the one reported as a gap
  foreach (later[i]) send_frame(0, later[i]);
  wait_sent(0, 500);
  base = $realtime + 1us;
  for (int i = 0; i < 10; i++) begin
    tb_frame frame = ab_packet(0, seq, 2, (i % 3 == 0) ? 1 : 0);
    tb_frame copy = copy_frame(frame, 1);
    seq += frame_count(frame);
    frame.send_time = base + i * 1us;
    copy.send_time = base + 5us + i * 1us;
    send_frame(0, frame);
    send_frame(1, copy);
  end
  wait_sent(1, 3000);

  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses);
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored);
  if (losses != 1) tb_error($sformatf("port 0 counted %0d lock losses, expected 1", losses));
  if (errored < 15 || errored > 31)
    tb_error($sformatf("port 0 counted %0d errored blocks, expected 15 to 31", errored));
  if (model.gaps[0] != 1) tb_error($sformatf("model reports %0d gaps, the case needs 1", model.gaps[0]));
  if (model.tainted[0] != 1)
    tb_error($sformatf("model reports %0d tainted packets, the case needs 1", model.tainted[0]));
endtask

// bit errors in frames and idles with rx_clk at +-100 ppm, then a gearbox slip on port 0
task automatic test_line_errors();
  logic [63:0] seq = 1;
  logic [31:0] losses, errored;
  int flipped = 0;
  ab_setup();
  rx_ppm[0] = 100.0;
  rx_ppm[1] = -100.0;
  port_impaired[0] = 1;
  port_impaired[1] = 1;
  for (int p = 0; p < 2; p++) begin
    rx_idle_flips[p] = 40;
    rx_idle_flip_odds[p] = 60;
  end
  for (int phase = 0; phase < 2; phase++) begin
    realtime base = $realtime + 2us;
    tb_frame sent[$];
    for (int i = 0; i < 150; i++) begin
      int trades = $urandom_range(2, 1);
      tb_frame frame = ab_packet(1, seq, trades, (i % 6 == 1) ? 1 : 0, 12 + 16 * trades + 200);
      tb_frame copy = copy_frame(frame, 0);
      int filler = 54 + 16 * trades;
      seq += frame_count(frame);
      frame.send_time = base + i * 400ns;
      copy.send_time = base + 10us + i * 400ns;
      // the flips land in the filler body, whose bytes no table reads
      if ($urandom_range(6) == 0) begin
        frame.flip_first = filler + 3;
        frame.flip_last = filler + 199;
      end
      if ($urandom_range(6) == 0) begin
        copy.flip_first = filler + 3;
        copy.flip_last = filler + 199;
      end
      send_frame(1, frame);
      send_frame(0, copy);
      sent.push_back(frame);
      sent.push_back(copy);
    end
    wait_sent(0, 2000);
    wait_sent(1, 2000);
    foreach (sent[i]) if (sent[i].flip_last >= 0 && !sent[i].corrupt)
      tb_error("a frame error was not placed");
    foreach (sent[i]) flipped += sent[i].corrupt;

    // a slip of one bit on port 0 in a quiet spell; lock must come back
    if (phase == 0) begin
      rx_idle_flips[0] = 0;
      rx_slip[0] = 1;
      repeat (2000) @(posedge core_clk);
      poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, "port 0 link after a slip");
      reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses);
      if (losses != 1) tb_error($sformatf("port 0 counted %0d lock losses after a slip", losses));
      rx_idle_flips[0] = 20;
    end
  end

  reg_read(port_addr(1, PCS_RX_ERRORED_BLOCKS), errored);
  if (errored != rx_idle_flipped[1])
    tb_error($sformatf("port 1 counted %0d errored blocks, %0d idle blocks were spoiled", errored,
                       rx_idle_flipped[1]));
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored);
  if (errored < rx_idle_flipped[0] + 15 || errored > rx_idle_flipped[0] + 31)
    tb_error($sformatf("port 0 counted %0d errored blocks, expected %0d spoiled idles and 15 to 31 after the slip",
                       errored, rx_idle_flipped[0]));
  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses);
  if (losses != 1) tb_error($sformatf("port 0 counted %0d lock losses, expected 1", losses));
  reg_read(port_addr(1, PCS_RX_LOCK_LOSSES), losses);
  if (losses != 0) tb_error($sformatf("port 1 counted %0d lock losses, expected 0", losses));
  $display("%0d frames and %0d idle blocks spoiled", flipped, rx_idle_flipped[0] + rx_idle_flipped[1]);
  if (flipped < 20) tb_error("too few frames were spoiled");
endtask

// a feed frame of line A sent to a group no filter holds, so it goes to the slow path
function automatic tb_frame host_bound_frame(logic [63:0] seq);
  tb_frame frame = ab_packet(0, seq, 1, 0);
  bytes_t  f = frame.data[0:frame.data.size()-5];
  put_be(f, 30, 4, 32'hef630001);
  put_be(f, 24, 2, 0);
  put_be(f, 24, 2, ~ones_sum(f, 14, 20));
  frame.data = with_fcs(f);
  return frame;
endfunction

// TIME_LO read in request cycle r returns T(r), and TIME_HI the bits captured with it
task automatic check_time_read();
  logic [31:0] low, high;
  logic [63:0] expected;
  reg_read(TS_TIME_LO, low);
  expected = time_at(u_axil.ar_edge + 1);
  reg_read(TS_TIME_HI, high);
  if ({high, low} != expected)
    tb_error($sformatf("TIME_HI:TIME_LO read %0d, expected %0d", {high, low}, expected));
endtask

// stamps of orders and slow-path frames through increment changes, a set, an adjust and RX_CORR
task automatic test_timestamps();
  logic [63:0] seq = 1;
  ab_setup();
  for (int phase = 0; phase < 5; phase++) begin
    realtime base = $realtime + 1us;
    case (phase)
      1: begin
        time_write(TS_INCR_NS, 2);
        time_write(TS_INCR_FRAC, 32'h9abcdef0);
        time_write(TS_RX_CORR, 32'hffffffdb);
      end
      2: begin
        time_write(TS_LOAD_HI, 32'h00001234);
        time_write(TS_LOAD_LO, 32'h89abcdef);
        time_write(TS_LOAD_FRAC, 32'h00000005);
        time_write(TS_CMD, 32'h1);
      end
      3: begin
        time_write(TS_LOAD_HI, 32'hffffffff);
        time_write(TS_LOAD_LO, 32'hfffffc18);
        time_write(TS_CMD, 32'h2);
        time_write(TS_RX_CORR, 32'd250);
      end
      4: begin
        time_write(TS_INCR_NS, 3);
        time_write(TS_INCR_FRAC, 32'h1a6031a6);
        time_write(TS_LOAD_HI, 32'h0);
        time_write(TS_LOAD_LO, 32'd77);
        time_write(TS_CMD, 32'h3);
      end
      default: ;
    endcase
    check_time_read();
    for (int i = 0; i < 12; i++) begin
      tb_frame frame = ab_packet(0, seq, 1, (i % 2 == 0) ? 1 : 0);
      tb_frame other = host_bound_frame(0);
      seq += frame_count(frame);
      frame.send_time = base + i * 700ns;
      other.send_time = base + i * 700ns + 350ns;
      send_frame(0, frame);
      send_frame(0, other);
    end
    wait_sent(0, 1500);
    check_time_read();
  end
endtask

initial begin
  core_rst = 1;
  @(posedge core_clk);
  case (test_name)
    "main_path": test_main_path();
    "rx_cases": test_rx_cases();
    "random": test_random();
    "ab_lead": test_ab_lead();
    "ab_hold": test_ab_hold();
    "ab_lead_bound": test_ab_lead_bound();
    "ab_lock_loss": test_ab_lock_loss();
    "line_errors": test_line_errors();
    "timestamps": test_timestamps();
    "latency": test_latency();
    "reg_sweep": test_reg_sweep();
    "same_instrument": test_same_instrument();
    "seq_continuity": test_seq_continuity();
    "host_race": test_host_race();
    "core_reset": test_core_reset();
    "large25_main", "large25_latency", "large25_split_word", "large25_line_rate",
    "large25_host_frames", "large25_backlog":
    run_25g_test(test_name);
    "rx_reset": test_rx_reset();
    "line_rate_64": test_line_rate("line_rate_64.pcap");
    "line_rate_1500": test_line_rate("line_rate_1500.pcap");
    "large_reject_flood": run_flood_test();
    default: if (is_large_test(test_name)) run_large_test(test_name);
    else if (is_abort_test(test_name)) run_abort_test(test_name);
    else if (is_order_test(test_name)) run_order_test(test_name);
    else if (is_restart_test(test_name)) run_restart_test(test_name);
    else if (is_hostframe_test(test_name)) run_hostframe_test(test_name);
    else if (is_fec_test(test_name)) run_fec_test(test_name);
    else if (is_fec_cancel_test(test_name)) run_fec_cancel_test(test_name);
    else if (is_fec_replay_test(test_name)) run_fec_replay_test(test_name);
    else if (is_trailer_test(test_name)) run_trailer_test(test_name);
    else if (is_start_test(test_name)) run_start_test(test_name);
    else if (is_admit_test(test_name)) run_admit_test(test_name); else begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
  endcase
  finish_test(finish_orders, finish_counters, finish_log);
end
