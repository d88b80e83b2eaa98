`ifndef DZH_BUILD_SMALL
bit fec_bypass[NUM_PORTS];

function automatic longint replay_codeword_of(int port, longint chars);
  case (port)
    0: return g_port[0].u_rx.codeword_of_char(chars);
    1: return g_port[1].u_rx.codeword_of_char(chars);
    2: return g_port[2].u_rx.codeword_of_char(chars);
    3: return g_port[3].u_rx.codeword_of_char(chars);
    4: return g_port[4].u_rx.codeword_of_char(chars);
    5: return g_port[5].u_rx.codeword_of_char(chars);
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
  return -1;
endfunction

function automatic longint replay_next_codeword(int port);
  case (port)
    0: return g_port[0].u_rx.fec_next;
    1: return g_port[1].u_rx.fec_next;
    2: return g_port[2].u_rx.fec_next;
    3: return g_port[3].u_rx.fec_next;
    4: return g_port[4].u_rx.fec_next;
    5: return g_port[5].u_rx.fec_next;
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
  return -1;
endfunction

// CORRECT.BYPASS of the ports, and the model's choice between replay and loss
task automatic fec_set_bypass(input int ports[$], input bit bypass);
  foreach (ports[i]) begin
    int p = ports[i];
    reg_write(fec_port_addr(8'(p), FEC_CORRECT), {31'd0, bypass});
    fec_bypass[p] = bypass;
    model.fec_set_correct(p, fec_on[p] && !bypass);
  end
endtask

// REWINDS and OVERRUNS against the model, and BEHIND within the limit given
task automatic check_replay_counts(input int port, input string what, input longint behind_limit,
                                   input longint rewinds_before = 0);
  logic [31:0] behind;
  reg_expect(fec_port_addr(8'(port), FEC_REWINDS), 32'(model.rewinds[port] + rewinds_before),
             $sformatf("%s: REWINDS of port %0d", what, port));
  reg_expect(fec_port_addr(8'(port), FEC_OVERRUNS), 0, $sformatf("%s: OVERRUNS of port %0d", what,
                                                                  port));
  reg_read(fec_port_addr(8'(port), FEC_BEHIND), behind);
  $display("FEC_REPLAY %s port %0d: %0d rewinds, BEHIND %0d cycles, %0d frames read again, %0d lost to uncorrectable codewords, %0d cut and %0d cancelled at rewinds",
           what, port, model.rewinds[port], behind, model.replayed_frames[port],
           model.replay_lost[port], model.cut_at_rewind[port], model.cancel_at_rewind[port]);
  if (model.rewinds[port] > 0 && behind == 0)
    tb_error($sformatf("%s: port %0d rewound %0d times but BEHIND reads 0", what, port,
                       model.rewinds[port]));
  if (longint'(behind) > behind_limit)
    tb_error($sformatf("%s: BEHIND of port %0d reads %0d cycles, the limit is %0d", what, port,
                       behind, behind_limit));
endtask

// Symbol errors in the codeword that will carry the terminate of a frame now starting on the
// port. Returns the codeword, or -1 when the terminate lies in the codeword being built.
task automatic replay_hit_terminate(input tb_frame frame, input int port, input int count,
                                    input int first, output longint target);
  int guard = 0;
  longint chars;
  while (rx_current[port] != frame && guard < 100000) begin
    @(posedge core_clk);
    guard++;
  end
  chars = 8 + frame.data.size() - rx_current_pos[port];
  target = replay_codeword_of(port, chars);
  if (target < replay_next_codeword(port)) begin
    target = -1;
    return;
  end
  fec_inject(port, int'(target - replay_next_codeword(port)), count, first);
endtask

task automatic replay_trading_setup(input int ports[$]);
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % 2, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
endtask

// Line A leads with 1,500-byte trade packets that fire orders on an immediate and an abortable
// session. Parity errors in the codeword of each packet's terminate cancel a packet that the
// feed has already taken whole. The packet is read again and dropped as a duplicate, and so is
// its copy on line B, so the range stays tainted and the book keeps what the packet wrote.
task automatic test_fec_replay_leading();
  int cases;
  int ports[$] = '{0, 1};
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", cases)) cases = 6;
  set_pair_rates(1, 1);
  replay_trading_setup(ports);

  for (int n = 0; n < cases; n++) begin
    int first = 2 * (n % 4);
    longint target;
    tb_frame lead = cancel_trades(1500, '{0, 400, 900}, '{first, first + 1, (first + 4) % 8});
    tb_frame copy = copy_frame(lead, 1);
    send_frame(0, lead);
    replay_hit_terminate(lead, 0, 1 + n % 3, 514 + $urandom_range(10), target);
    if (target < 0) tb_error($sformatf("packet %0d: its terminate codeword had begun", n));
    wait_frame_done(lead);
    cancel_wait_model();
    repeat (400) @(posedge core_clk);
    send_frame(1, copy);
    wait_frame_done(copy);
    cancel_wait_model();
    wait_settled(300);
  end

  cancel_report(0, "leading");
  cancel_expect(0, VERDICT_CANCEL, cases, "leading line");
  cancel_expect(0, VERDICT_GOOD, cases, "leading line");
  if (model.rewinds[0] != cases)
    tb_error($sformatf("the model gives %0d rewinds, the case needs %0d", model.rewinds[0], cases));
  if (model.duplicates[0] != 2 * cases)
    tb_error($sformatf("the model drops %0d packets as duplicates, the case needs %0d",
                       model.duplicates[0], 2 * cases));
  if (model.tainted[0] != cases)
    tb_error($sformatf("the model taints %0d packets, the case needs %0d", model.tainted[0], cases));
  cancel_check_book(0, 8);
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "leading");
  check_replay_counts(0, "leading", 2000 * cases);
endtask

// Start blocks destroyed and made by errors, with correction on. A destroyed start is read
// again from the buffer, so its frame arrives once. A frame made out of idle is cancelled and
// is not read again. On order port 0 an ACK whose start was destroyed moves SND_UNA.
task automatic test_fec_replay_start();
  int ports[$] = '{0, NUM_FEED_PORTS};
  int order_port = NUM_FEED_PORTS;
  logic [31:0] una;
  logic [15:0] window = 16'(default_peer_wnd >> 5);
  tb_frame frame, copy, killed;
  start_up();
  void'(fec_read_spacing());
  peer_ack_enable = 0;
  set_pair_rates(1, 1);
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 0, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % 2, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  una = model.sessions[0].iss;

  // feed port: a trade whose start is destroyed arrives from the replay and fires its orders
  cancel_send_alone(0, cancel_trades(300, '{0, 100}, '{0, 1}));
  killed = cancel_trades(300, '{0, 100}, '{2, 3});
  killed.kill_start = 1;
  cancel_send_alone(0, killed);
  frame = slow_path_frame();
  frame.kill_start = 1;
  cancel_send_alone(0, frame);

  // frames made out of idle: slow-path frames, one with a bad FCS
  frame = slow_path_frame();
  frame.ghost = 1;
  cancel_send_alone(0, frame);
  frame = bad_fcs(slow_path_frame());
  frame.ghost = 1;
  cancel_send_alone(0, frame);
  cancel_send_alone(0, cancel_trades(300, '{0}, '{6}));
  cancel_wait_model();
  wait_settled(300);
  cancel_report(0, "replay start errors");
  if (model.rewinds[0] < 4)
    tb_error($sformatf("the model gives %0d rewinds on port 0, the case needs 4", model.rewinds[0]));

  // order port: an ACK made out of idle leaves SND_UNA, one whose start was destroyed moves it
  if (model.snd_nxt[0] == una) tb_error("no order of session 0 was sent before the ACKs");
  cancel_expect_una(0, una, "the orders");
  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  frame.ghost = 1;
  cancel_send_alone(order_port, frame);
  cancel_wait_model();
  cancel_expect_una(0, una, "an ACK made out of idle");
  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  frame.kill_start = 1;
  cancel_send_alone(order_port, frame);
  cancel_wait_model();
  cancel_expect_una(0, model.snd_nxt[0], "an ACK whose start was destroyed");
  cancel_report(order_port, "replay start errors");
  cancel_expect(order_port, VERDICT_GOOD, 1, "order port start errors");
  if (model.rewinds[order_port] != 2)
    tb_error($sformatf("the model gives %0d rewinds on port %0d, the case needs 2",
                       model.rewinds[order_port], order_port));
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_replay_counts(0, "start errors", 2000 * model.rewinds[0]);
  check_replay_counts(order_port, "start errors", 2000 * model.rewinds[order_port]);
endtask

// filler packets of venue 0 of the given length, numbered in order, with a copy on line B
function automatic void replay_packets(int count, int length, ref tb_frame lead[$],
                                       ref tb_frame copies[$], ref longint messages);
  for (int n = 0; n < count; n++) begin
    bytes_t body;
    int parts = 0;
    int size = length - BODY_START - 4;
    tb_frame frame;
    while (body.size() < size) begin
      int left = size - body.size();
      bytes_t fill = large_filler_message((left > 200) ? ((left - 200 < 3) ? 150 : 200) : left);
      foreach (fill[b]) body.push_back(fill[b]);
      parts++;
    end
    frame = next_packet(0, 0, parts, body);
    lead.push_back(frame);
    copies.push_back(copy_frame(frame, 1));
    messages += parts;
  end
endfunction

// the feed took every message once, with no gap and no malformed packet
task automatic replay_expect_feed(input longint messages, input string what);
  reg_expect(venue_addr(8'd0, FEED_GAPS), 0, $sformatf("%s: feed gaps", what));
  reg_expect(venue_addr(8'd0, FEED_MALFORMED), 0, $sformatf("%s: malformed packets", what));
  reg_expect(venue_addr(8'd0, FEED_MESSAGES), 32'(messages), $sformatf("%s: feed messages", what));
endtask

// Line-rate packets of +size= bytes on both lines of venue 0, and one parity error on line A
// once the stream runs. BEHIND gives the cycles from the rewind to the return to the bypass.
task automatic test_fec_replay_return();
  int size;
  int count;
  int ports[$] = '{0, 1};
  tb_frame lead[$], copies[$];
  longint messages = 0;
  logic [31:0] behind;
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("size=%d", size)) size = 64;
  count = (size <= 100) ? 800 : 60;
  set_pair_rates(1, 1);
  setup_large(8);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  replay_packets(count, size, lead, copies, messages);
  foreach (lead[i]) begin
    send_frame(0, lead[i]);
    send_frame(1, copies[i]);
  end
  wait_frame_done(lead[count/6]);
  fec_inject(0, 1, 1, 514 + $urandom_range(13));
  wait_frame_done(lead[$]);
  wait_frame_done(copies[$]);
  cancel_wait_model();
  wait_settled(2000);
  reg_read(fec_port_addr(8'd0, FEC_BEHIND), behind);
  $display("FEC_RETURN %0d-byte frames at line rate: back on the bypass %0d cycles after the rewind (target 2,000)",
           size, behind);
  replay_expect_feed(messages, "return");
  check_good_given(0);
  check_good_given(1);
  check_replay_counts(0, "return", 2000);
  check_replay_counts(1, "return", 0);
  finish_counters = 0;
endtask

// Slow-path frames on feed port 0, about three to a codeword (the slow path holds four waiting
// frames of a port), with 8 to 14 parity symbols in error in one codeword, which the decoder
// cannot correct. The replay reads its blocks as error blocks: a frame that runs into it ends
// there with VERDICT_ERROR and frames that start in it are lost.
task automatic test_fec_replay_uncorrectable();
  int cases;
  int ports[$] = '{0};
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", cases)) cases = 4;
  set_pair_rates(1, 1);
  setup_large(8);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  for (int n = 0; n < cases; n++) begin
    longint target = -1;
    for (int i = 0; i < 14; i++) begin
      tb_frame frame = slow_path_frame();
      send_frame(0, frame);
      wait_frame_done(frame);
      if (i == 2) begin
        target = replay_next_codeword(0) + 1;
        fec_inject(0, 1, $urandom_range(14, 8), 514);
      end
      repeat ($urandom_range(24, 16)) @(posedge core_clk);
    end
    while (rx_cw_checked[0] < target + 1) @(posedge core_clk);
    cancel_wait_model();
    repeat (3 * FEC_CW_CYCLES) @(posedge core_clk);
    wait_settled(300);
  end
  cancel_report(0, "uncorrectable");
  if (model.replay_lost[0] == 0) tb_error("no frame was lost to an uncorrectable codeword");
  if (model.rewinds[0] != cases)
    tb_error($sformatf("the model gives %0d rewinds, the case needs %0d", model.rewinds[0], cases));
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "uncorrectable");
  check_replay_counts(0, "uncorrectable", 2000 * cases);
endtask

// Parity errors in two or three consecutive codewords inside 1,500-byte trade packets. The first
// rewinds the reader, which then waits at each later one until it is decoded, so one rewind
// covers the run. The trades lie in the first 420 bytes, which the frame cut at the rewind has
// shown.
task automatic test_fec_replay_consecutive();
  int cases;
  int ports[$] = '{0};
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", cases)) cases = 6;
  set_pair_rates(1, 1);
  replay_trading_setup(ports);
  for (int n = 0; n < cases; n++) begin
    int run = 2 + n % 2;
    longint target;
    tb_frame frame = cancel_trades(1500, '{0, 400}, '{n % 8, (n + 3) % 8});
    send_frame(0, frame);
    replay_hit_terminate(frame, 0, 1, 514 + $urandom_range(10), target);
    if (target < 0) tb_error($sformatf("packet %0d: its terminate codeword had begun", n));
    else begin
      fec_inject(0, int'(target - 1 - replay_next_codeword(0)), 1 + $urandom_range(3), 514);
      if (run == 3) fec_inject(0, int'(target + 1 - replay_next_codeword(0)), 2, 514 + 4);
    end
    wait_frame_done(frame);
    cancel_wait_model();
    repeat (3 * FEC_CW_CYCLES) @(posedge core_clk);
    wait_settled(300);
  end
  cancel_report(0, "consecutive");
  if (model.rewinds[0] != cases)
    tb_error($sformatf("the model gives %0d rewinds, the case needs %0d", model.rewinds[0], cases));
  cancel_expect(0, VERDICT_GOOD, cases, "consecutive");
  cancel_check_book(0, 8);
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "consecutive");
  check_replay_counts(0, "consecutive", 2000 * cases);
endtask

// Slow-path frames on feed port 0, about two to a codeword, with errors in parity symbols only
// and in the marker only, alternately. Up to 8 marker bits are in error, so alignment holds and
// no marker error is counted, but the codeword's syndrome is nonzero and the reader rewinds.
task automatic test_fec_replay_marker_parity();
  int cases;
  int ports[$] = '{0};
  int markers = 0;
  longint marker_hit = -1;
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", cases)) cases = 8;
  set_pair_rates(1, 1);
  setup_large(8);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  for (int n = 0; n < cases; n++) begin
    bit marker = n % 2 == 1 && fec_next_marker() != marker_hit;
    longint target;
    if (marker) begin
      marker_hit = fec_next_marker();
      target = marker_hit;
      fec_corrupt_marker(0, 0, $urandom_range(8, 1));
      markers++;
    end else begin
      target = replay_next_codeword(0) + 1;
      fec_inject(0, 1, $urandom_range(7, 1), 514);
    end
    while (rx_cw_checked[0] < target + 1) begin
      tb_frame frame = slow_path_frame();
      send_frame(0, frame);
      wait_frame_done(frame);
      repeat ($urandom_range(40, 25)) @(posedge core_clk);
    end
    cancel_wait_model();
    repeat (50 * FEC_CW_CYCLES) @(posedge core_clk);
    wait_settled(300);
  end
  cancel_report(0, "marker and parity");
  $display("FEC_REPLAY %0d marker errors and %0d parity errors", markers, cases - markers);
  if (model.rewinds[0] != cases)
    tb_error($sformatf("the model gives %0d rewinds, the case needs %0d", model.rewinds[0], cases));
  if (model.cancel_at_rewind[0] + model.cut_at_rewind[0] == 0)
    tb_error("no frame was cancelled or cut at a rewind");
  repeat ((fec_spacing + 3) * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "marker and parity");
  check_replay_counts(0, "marker and parity", 2000 * cases);
endtask

// With CORRECT.BYPASS set a parity error in the terminate codeword loses the packet from line A,
// and line B fills the range. Once BYPASS is clear again the same error brings a replay.
task automatic test_fec_replay_bypass();
  int ports[$] = '{0, 1};
  int lead_port[$] = '{0};
  start_up();
  void'(fec_read_spacing());
  set_pair_rates(1, 1);
  replay_trading_setup(ports);
  fec_set_bypass(lead_port, 1);
  for (int n = 0; n < 4; n++) begin
    longint target;
    tb_frame lead;
    tb_frame copy;
    if (n == 2) fec_set_bypass(lead_port, 0);
    lead = cancel_trades(1500, '{0, 400, 900}, '{n, n + 1, n + 4});
    copy = copy_frame(lead, 1);
    send_frame(0, lead);
    replay_hit_terminate(lead, 0, 1, 514 + $urandom_range(10), target);
    if (target < 0) tb_error($sformatf("packet %0d: its terminate codeword had begun", n));
    wait_frame_done(lead);
    cancel_wait_model();
    repeat (400) @(posedge core_clk);
    send_frame(1, copy);
    wait_frame_done(copy);
    cancel_wait_model();
    wait_settled(300);
  end
  cancel_report(0, "bypass");
  cancel_expect(0, VERDICT_CANCEL, 4, "bypass");
  cancel_expect(0, VERDICT_GOOD, 2, "bypass");
  if (model.rewinds[0] != 2)
    tb_error($sformatf("the model gives %0d rewinds, the case needs 2", model.rewinds[0]));
  cancel_check_book(0, 8);
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "bypass");
  check_replay_counts(0, "bypass", 4000);
endtask

// Line rate on both lines of venue 0 with +size= byte packets and random correctable errors in
// the parity symbols of about one codeword in +odds=, at least 40 codewords apart. No packet may
// be lost, so the feed sees every message once and reports no gap.
task automatic test_fec_replay_line_rate();
  int size, frames, odds;
  int ports[$] = '{0, 1};
  tb_frame lead[$], copies[$];
  longint messages = 0;
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("size=%d", size)) size = 64;
  if (!$value$plusargs("frames=%d", frames)) frames = 1000;
  if (!$value$plusargs("odds=%d", odds)) odds = 4;
  set_pair_rates(1, 1);
  setup_large(8);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  foreach (ports[i]) begin
    rx_fec_random_odds[ports[i]] = odds;
    rx_fec_random_gap[ports[i]] = 40;
    rx_fec_random_most[ports[i]] = 7;
  end
  replay_packets(frames, size, lead, copies, messages);
  foreach (lead[i]) begin
    send_frame(0, lead[i]);
    send_frame(1, copies[i]);
  end
  wait_frame_done(lead[$]);
  wait_frame_done(copies[$]);
  foreach (ports[i]) rx_fec_random_odds[ports[i]] = 0;
  cancel_wait_model();
  wait_settled(2000);
  $display("FEC_LINE_RATE %0d frames of %0d bytes per line, %0d and %0d codewords with random errors",
           frames, size, rx_fec_random_hits[0], rx_fec_random_hits[1]);
  if (rx_fec_random_hits[0] == 0 || rx_fec_random_hits[1] == 0)
    tb_error("a line had no codeword in error");
  replay_expect_feed(messages, "line rate");
  foreach (ports[i]) begin
    logic [31:0] good;
    check_good_given(ports[i]);
    reg_read(port_addr(8'(ports[i]), MAC_RX_GOOD), good);
    if (longint'(good) < frames)
      tb_error($sformatf("port %0d: MAC_RX GOOD reads %0d for %0d frames sent", ports[i], good,
                         frames));
    check_fec_counts(ports[i], "line rate");
    check_replay_counts(ports[i], "line rate", 2000 * model.rewinds[ports[i]]);
  end
  finish_counters = 0;
endtask

// 1,500-byte filler packets back to back on feed port 0 with a parity error in the third
// codeword. Returns the given number of cycles after that codeword's last word. Within about 280
// cycles the reader is still waiting for the decoder result or reading the backlog, so the replay
// is in progress.
task automatic replay_mid(output tb_frame burst[$], input int delay = 20);
  longint target;
  tb_frame copies[$];
  longint messages = 0;
  replay_packets(14, 1500, burst, copies, messages);
  foreach (burst[i]) send_frame(0, burst[i]);
  wait_frame_done(burst[1]);
  target = replay_next_codeword(0) + 1;
  fec_inject(0, 1, 1 + $urandom_range(3), 514);
  while (rx_cw_checked[0] < target) @(posedge core_clk);
  repeat (delay) @(posedge core_clk);
endtask

// Once the port is back, new slow-path frames must all be taken good and the port must stay on
// the bypass.
task automatic replay_after(input string what);
  logic [31:0] good_before, good_after, behind_before, behind_after;
  rx_queue[0].delete();
  repeat (40 * FEC_CW_CYCLES) @(posedge core_clk);
  reg_read(port_addr(8'd0, MAC_RX_GOOD), good_before);
  reg_read(fec_port_addr(8'd0, FEC_BEHIND), behind_before);
  for (int i = 0; i < 6; i++) cancel_send_alone(0, slow_path_frame());
  cancel_wait_model();
  reg_read(port_addr(8'd0, MAC_RX_GOOD), good_after);
  reg_read(fec_port_addr(8'd0, FEC_BEHIND), behind_after);
  $display("FEC_REPLAY after %s: %0d of 6 new frames good, BEHIND %0d then %0d", what,
           good_after - good_before, behind_before, behind_after);
  if (good_after - good_before != 6)
    tb_error($sformatf("after %s: %0d of 6 new frames on port 0 counted good", what,
                       good_after - good_before));
  if (behind_after != behind_before)
    tb_error($sformatf("after %s: BEHIND of port 0 went from %0d to %0d on a clean line", what,
                       behind_before, behind_after));
  reg_expect(fec_port_addr(8'd0, FEC_OVERRUNS), 0, $sformatf("%s: OVERRUNS of port 0", what));
endtask

// A replay in progress on FEC feed port 0 is ended by rx_rst, by loss of alignment, by clearing
// CTRL.FEC and by core_rst. After rx_rst and core_rst an AXI4-Lite write and read are offered in
// the first cycle. After each, new frames must arrive good with the port on the bypass. The
// frames of the abandoned replay are not predicted, so the feed and MAC counters are not
// compared at the end.
task automatic test_fec_replay_resets();
  int ports[$] = '{0};
  tb_frame burst[$];
  longint fourth;
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  start_up();
  void'(fec_read_spacing());
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  port_impaired[0] = 1;
  finish_counters = 0;

  // rx_rst
  replay_mid(burst);
  rx_rst_cycles[0] = 8;
  wait (rx_rst[0] === 1'b1);
  model.fec_replay_abandon(0);
  fec_offer_after_rx_reset(0, 0, 32'hc0de0f21);
  poll(port_addr(8'd0, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 0 link after rx_rst in a replay");
  model.fec_replay_abandon(0);
  replay_after("rx_rst in a replay");

  // Four markers with more than 8 bits in error lose alignment, and a parity error in the
  // codeword before the fourth starts a replay just before lock falls.
  fourth = fec_next_marker() + 3 * longint'(fec_spacing);
  for (int k = 0; k < 4; k++) fec_corrupt_marker(0, k, 20 + $urandom_range(20));
  while (rx_cw_open[0] < fourth - 3) begin
    tb_frame frame = slow_path_frame();
    send_frame(0, frame);
    wait_frame_done(frame);
    repeat ($urandom_range(60, 25)) @(posedge core_clk);
  end
  fec_inject(0, int'(fourth - 1 - replay_next_codeword(0)), 2, 514);
  begin
    tb_frame copies[$];
    longint messages = 0;
    burst.delete();
    replay_packets(6, 1500, burst, copies, messages);
    foreach (burst[i]) send_frame(0, burst[i]);
  end
  while (rx_cw_checked[0] < fourth) @(posedge core_clk);
  model.fec_replay_abandon(0);
  poll(fec_port_addr(8'd0, FEC_STATUS), 32'h1, 32'h0, 4000, "alignment lost on port 0");
  poll(port_addr(8'd0, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 0 link after the alignment loss in a replay");
  model.fec_replay_abandon(0);
  replay_after("the alignment loss in a replay");

  // CTRL.FEC cleared and set again
  replay_mid(burst);
  set_port_mode(0, 1, 0);
  model.fec_replay_abandon(0);
  rx_queue[0].delete();
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  replay_after("CTRL.FEC cleared in a replay");

  // The decoder result of the codeword in error must be counted before core_rst clears the
  // counters, so core_rst comes 150 cycles after the codeword, in the backlog of the replay.
  replay_mid(burst, 150);
  check_tx_frames = 0;
  for (int p = 0; p < NUM_PORTS; p++) if (fec_on[p]) fec_tx_line(p, 0, fec_spacing);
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
  for (int p = 0; p < NUM_PORTS; p++) begin
    rate_25g[p] = 0;
    if (fec_on[p]) fec_rx_line(p, 0, fec_spacing);
    fec_on[p] = 0;
    fec_rebase(p);
  end
  u_axil.max_delay = 0;
  fork
    u_axil.write(HOST_SCRATCH, 32'hc0de0f22, wresp, 1);
    u_axil.read(fec_port_addr(8'd0, FEC_CORRECT), data, rresp, 1);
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
  if (data != 0) tb_error($sformatf("CORRECT of port 0 reads %0d in the first cycle after core_rst", data));
  u_axil.max_delay = 3;
  reg_expect(HOST_SCRATCH, 32'hc0de0f22, "scratch written in the first cycle after core_rst");
  reg_expect(fec_port_addr(8'd0, FEC_REWINDS), 0, "REWINDS of port 0 after core_rst");
  reg_expect(fec_port_addr(8'd0, FEC_BEHIND), 0, "BEHIND of port 0 after core_rst");
  wait_links(fec_lock_cycles() / 12);
  for (int p = 0; p < NUM_PORTS; p++) wait (tx_locked[p]);
  wait_init();
  check_tx_frames = 1;
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 0);
  port_impaired[0] = 1;
  replay_after("core_rst in a replay");
  check_fec_counts(0, "after core_rst");
endtask

string fec_replay_names[] = '{
    "fec_replay_leading",
    "fec_replay_start",
    "fec_replay_return",
    "fec_replay_uncorrectable",
    "fec_replay_consecutive",
    "fec_replay_marker_parity",
    "fec_replay_bypass",
    "fec_replay_line_rate",
    "fec_replay_resets"
};
int fec_replay_selected = -1;
bit fec_replay_done;

function automatic bit is_fec_replay_test(string name);
  foreach (fec_replay_names[i]) if (fec_replay_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_fec_replay_test(input string name);
  foreach (fec_replay_names[i]) if (fec_replay_names[i] == name) fec_replay_selected = i;
  wait (fec_replay_done);
endtask

initial begin
  wait (fec_replay_selected >= 0);
  case (fec_replay_selected)
    0: test_fec_replay_leading();
    1: test_fec_replay_start();
    2: test_fec_replay_return();
    3: test_fec_replay_uncorrectable();
    4: test_fec_replay_consecutive();
    5: test_fec_replay_marker_parity();
    6: test_fec_replay_bypass();
    7: test_fec_replay_line_rate();
    default: test_fec_replay_resets();
  endcase
  fec_replay_done = 1;
end

`else

function automatic bit is_fec_replay_test(string name);
  return 0;
endfunction

task automatic run_fec_replay_test(input string name);
endtask

`endif
