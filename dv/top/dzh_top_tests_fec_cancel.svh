`ifndef DZH_BUILD_SMALL
function automatic void fec_corrupt_marker(int port, int marker_ahead, int bits);
  case (port)
    0: g_port[0].u_rx.corrupt_marker(marker_ahead, bits);
    1: g_port[1].u_rx.corrupt_marker(marker_ahead, bits);
    2: g_port[2].u_rx.corrupt_marker(marker_ahead, bits);
    3: g_port[3].u_rx.corrupt_marker(marker_ahead, bits);
    4: g_port[4].u_rx.corrupt_marker(marker_ahead, bits);
    5: g_port[5].u_rx.corrupt_marker(marker_ahead, bits);
    default: tb_error($sformatf("no RS-FEC line model for port %0d", port));
  endcase
endfunction

// the next codeword of port 0 to carry a marker, at or after the next one to begin
function automatic longint fec_next_marker();
  longint next = g_port[0].u_rx.fec_next;
  longint origin = g_port[0].u_rx.fec_origin;
  int spacing = g_port[0].u_rx.fec_spacing;
  return next + (spacing - (next - origin) % spacing) % spacing;
endfunction

task automatic cancel_wait_model(input int cycles = 4000);
  int guard = 0;
  while (model.fec_busy() && guard < cycles) begin
    @(posedge core_clk);
    guard++;
  end
  if (model.fec_busy()) tb_error("frames of an RS-FEC port still wait for their codewords");
endtask

task automatic cancel_check_book(input int venue, input int instruments);
  logic [255:0] entry;
  for (int i = 0; i < instruments; i++) begin
    book_t state = model.get_book(venue, i);
    tbl_read(TBL_BOOK_STATE, venue * 16384 + i, entry);
    if (entry[31:0] !== state.bid_px || entry[63:32] !== state.bid_qty ||
        entry[95:64] !== state.ask_px || entry[127:96] !== state.ask_qty ||
        entry[159:128] !== state.last_px || entry[191:160] !== state.last_qty)
      tb_error($sformatf(
               "venue %0d instrument %0d: book last %0d x %0d, expected %0d x %0d",
               venue, i, $signed(entry[159:128]), entry[191:160], state.last_px, state.last_qty));
  end
endtask

// the model's verdict counts of a port, for the log
function automatic void cancel_report(int port, string what);
  $display("FEC_CANCEL %s port %0d: %0d frames, %0d good, %0d FCS, %0d cut, %0d cancelled (%0d at the verdict, %0d settled, %0d either way)",
           what, port, model.frame_ids[port], model.verdicts[port][VERDICT_GOOD],
           model.verdicts[port][VERDICT_FCS], model.verdicts[port][VERDICT_CUT],
           model.verdicts[port][VERDICT_CANCEL], model.cancel_direct[port],
           model.cancel_settled[port], model.cancel_either[port]);
endfunction

task automatic cancel_expect(input int port, input int reason, input longint count,
                             input string what);
  if (model.verdicts[port][reason] != count)
    tb_error($sformatf("%s: the model gives %0d frames of port %0d reason %0d, the case needs %0d",
                       what, model.verdicts[port][reason], port, reason, count));
endtask

// a trade packet whose body holds trades at the given offsets, sent on a line of venue 0
function automatic tb_frame cancel_trades(int total, int offsets[$], int instruments[$]);
  logic [31:0] keys[$];
  foreach (instruments[i]) keys.push_back(instr_keys[instruments[i]]);
  return trade_packet(0, total, offsets, keys);
endfunction

// Waits until byte 150 of a long frame is on the wire, so that the codeword after the one
// being built lies inside the frame, and puts count symbol errors into it from symbol first.
task automatic cancel_inject_inside(input tb_frame frame, input int port, input int count,
                                    input int first, input int ahead = 0);
  int guard = 0;
  while (frame.byte_time.size() < 150 && guard < 20000) begin
    @(posedge core_clk);
    guard++;
  end
  if (guard >= 20000) tb_error("a frame never reached byte 150");
  fec_inject(port, ahead, count, first);
endtask

// A packet of three trades on line A of venue 0, its copy on line B once A has ended. Errors in
// a data symbol fail the FCS, errors in a parity symbol leave it good and cancel the frame. The
// copy on B is a duplicate either way, so a tainted range is never filled again.
task automatic test_fec_cancel_single();
  int cases;
  int ports[$] = '{0, 1};
  int cancelled = 0;
  int failed = 0;
  start_up();
  void'(fec_read_spacing());
  if (!$value$plusargs("frames=%d", cases)) cases = 9;
  set_pair_rates(1, 1);
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % 2, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);

  for (int n = 0; n < cases; n++) begin
    int kind = n % 3;
    int first = 2 * (n % 4);
    tb_frame lead = cancel_trades(1500, '{0, 400, 900}, '{first, first + 1, (first + 4) % 8});
    tb_frame copy = copy_frame(lead, 1);
    send_frame(0, lead);
    if (kind == 1) begin
      cancel_inject_inside(lead, 0, 1, 52 + $urandom_range(20));
      lead.corrupt = 1;
      failed++;
    end else if (kind == 2) begin
      cancel_inject_inside(lead, 0, 1, 514 + $urandom_range(13));
      cancelled++;
    end
    wait_frame_done(lead);
    repeat (40) @(posedge core_clk);
    send_frame(1, copy);
    wait_frame_done(copy);
    cancel_wait_model();
    wait_settled(300);
  end

  cancel_report(0, "single");
  cancel_expect(0, VERDICT_CANCEL, cancelled, "single");
  cancel_expect(0, VERDICT_FCS, failed, "single");
  if (model.duplicates[0] != cases)
    tb_error($sformatf("the model drops %0d copies of line B as duplicates, the case needs %0d",
                       model.duplicates[0], cases));
  if (model.tainted[0] != cancelled + failed)
    tb_error($sformatf("the model taints %0d packets, the case needs %0d", model.tainted[0],
                       cancelled + failed));
  cancel_check_book(0, 8);
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "single errors");
  check_fec_codewords(0);
endtask

// The shortest trade frames (74 bytes) back to back at the minimum gap, so that seven or eight
// end in one codeword, each trade firing an abortable order on one of eight sessions. Every
// sixteenth frame is 80 bytes long and waits until its FCS ends the last block of a codeword, so
// that its terminate block opens the next codeword.
task automatic test_fec_settle_burst();
  int frames;
  int ports[$] = '{0};
  tb_frame sent[$];
  int per_codeword[longint];
  int most = 0;
  int at_end = 0;
  start_up();
  void'(fec_read_spacing());
  void'(abort_ppm());
  if (!$value$plusargs("frames=%d", frames)) frames = 400;

  // an ACK for every order would fill the slow-path queues of both order ports
  peer_ack_enable = 0;
  set_pair_rates(1, 1);
  setup_large(8);
  for (int s = 0; s < NUM_SESSIONS; s++) setup_session(s, s % NUM_ORDER_PORTS, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);

  for (int n = 0; n < frames; n++) begin
    bit fit = n % 16 == 15;
    tb_frame frame = cancel_trades(fit ? 80 : 74, '{0}, '{n % 8});
    frame.end_codeword = fit;
    send_frame(0, frame);
    sent.push_back(frame);
  end
  wait_frame_done(sent[$]);
  cancel_wait_model();
  wait_settled(400);

  foreach (sent[i]) begin
    per_codeword[sent[i].cw_last]++;
    if (sent[i].end_codeword) begin
      if (sent[i].term_word != 0 && sent[i].term_word != 3)
        tb_error($sformatf("frame %0d: its FCS should end a codeword, but its terminate is in word %0d of codeword %0d",
                           i, sent[i].term_word, sent[i].cw_last));
      else at_end++;
    end
  end
  foreach (per_codeword[c]) if (per_codeword[c] > most) most = per_codeword[c];
  $display("FEC_SETTLE %0d frames in %0d codewords, up to %0d terminates in one codeword, %0d frames whose FCS ends a codeword, %0d orders",
           frames, per_codeword.size(), most, at_end, model.all_orders.size());
  if (most < 7) tb_error($sformatf("at most %0d frames ended in one codeword, the case needs 7", most));
  if (model.all_orders.size() != frames)
    tb_error($sformatf("the model predicts %0d orders for %0d triggers", model.all_orders.size(),
                       frames));
  cancel_expect(0, VERDICT_GOOD, frames, "burst");
endtask

// a TCP segment from the exchange to a session, with error injection marks
function automatic tb_frame cancel_peer_segment(int session, logic [31:0] ack, logic [15:0] window);
  session_t sess = model.sessions[session];
  bytes_t d;
  logic [31:0] pseudo;
  repeat (54) d.push_back(8'h00);
  for (int i = 0; i < 6; i++) begin
    d[i]   = model.templates[session].frame[6+i];
    d[6+i] = model.templates[session].frame[i];
  end
  put_be(d, 12, 2, 16'h0800);
  d[14] = 8'h45;
  put_be(d, 16, 2, 40);
  d[22] = 8'd64;
  d[23] = 8'd6;
  put_be(d, 26, 4, sess.remote_ip);
  put_be(d, 30, 4, sess.local_ip);
  put_be(d, 24, 2, 64'(~ones_sum(d, 14, 20)));
  put_be(d, 34, 2, sess.remote_port);
  put_be(d, 36, 2, sess.local_port);
  put_be(d, 38, 4, 64'($urandom));
  put_be(d, 42, 4, ack);
  d[46] = 8'h50;
  d[47] = 8'h10;
  put_be(d, 48, 2, window);
  pseudo = 32'(ones_sum(d, 26, 8)) + 32'd6 + 32'd20;
  put_be(d, 50, 2, 64'(~ones_sum(d, 34, 20, pseudo)));
  while (d.size() < 60) d.push_back(8'h00);
  return make_frame(with_fcs(d));
endfunction

// frames far enough apart that no two touch one codeword
task automatic cancel_send_alone(input int port, input tb_frame frame);
  send_frame(port, frame);
  wait_frame_done(frame);
  repeat (3 * FEC_CW_CYCLES) @(posedge core_clk);
endtask

task automatic cancel_expect_una(input int session, input logic [31:0] una, input string what);
  repeat (40) @(posedge core_clk);
  reg_expect(session_addr(8'(session), ORD_SESSION_SND_UNA), una, $sformatf(
             "SND_UNA of session %0d after %s", session, what));
endtask

// Start blocks destroyed and made by errors on FEC feed port 0 and on FEC order port 0, whose
// RX carries the exchange's ACKs. A destroyed start loses its frame, and a frame made out of
// idle is cancelled when it passes its own checks.
task automatic test_fec_start_errors();
  int ports[$] = '{0, NUM_FEED_PORTS};
  int order_port = NUM_FEED_PORTS;
  logic [31:0] una;
  logic [15:0] window = 16'(default_peer_wnd >> 5);
  int ghosts = 0;
  tb_frame frame, copy;
  start_up();
  void'(fec_read_spacing());
  peer_ack_enable = 0;
  set_pair_rates(1, 1);
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 0, MODE_ABORTABLE);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % 2, 1'(k / 4), 50);
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);
  una = model.sessions[0].iss;

  // feed port: a clean trade, then a trade whose start is destroyed, with its copy on line B
  cancel_send_alone(0, cancel_trades(300, '{0, 100}, '{0, 1}));
  frame = cancel_trades(300, '{0, 100}, '{2, 3});
  copy = copy_frame(frame, 1);
  frame.kill_start = 1;
  frame.lost = 1;
  send_frame(0, frame);
  wait_frame_done(frame);
  repeat (300) @(posedge core_clk);
  cancel_send_alone(1, copy);

  // a slow-path frame destroyed, then frames made out of idle: a trade, a slow-path frame and a
  // slow-path frame whose FCS fails
  frame = slow_path_frame();
  frame.kill_start = 1;
  frame.lost = 1;
  cancel_send_alone(0, frame);
  frame = cancel_trades(200, '{0, 60}, '{4, 5});
  copy = copy_frame(frame, 1);
  frame.ghost = 1;
  cancel_send_alone(0, frame);
  cancel_send_alone(1, copy);
  ghosts++;
  frame = slow_path_frame();
  frame.ghost = 1;
  cancel_send_alone(0, frame);
  ghosts++;
  frame = bad_fcs(slow_path_frame());
  frame.ghost = 1;
  cancel_send_alone(0, frame);
  cancel_send_alone(0, cancel_trades(300, '{0}, '{6}));
  cancel_wait_model();
  wait_settled(300);
  cancel_report(0, "start errors");
  cancel_expect(0, VERDICT_CANCEL, ghosts, "feed start errors");
  cancel_expect(0, VERDICT_FCS, 1, "feed start errors");
  if (model.frame_ids[0] != 5)
    tb_error($sformatf("the model takes %0d frames on port 0, the case needs 5", model.frame_ids[0]));

  // order port: orders to acknowledge, then ACKs that must leave SND_UNA alone
  if (model.snd_nxt[0] == una) tb_error("no order of session 0 was sent before the ACKs");
  cancel_expect_una(0, una, "the orders");
  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  frame.ghost = 1;
  cancel_send_alone(order_port, frame);
  cancel_expect_una(0, una, "an ACK made out of idle");
  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  frame.kill_start = 1;
  frame.lost = 1;
  cancel_send_alone(order_port, frame);
  cancel_expect_una(0, una, "an ACK whose start was destroyed");

  // A parity error in the codeword being built and the next one: the ACK sent now lands in
  // one of them, so its verdict waits and is then cancelled.
  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  fec_inject(order_port, -1, 1, 514 + $urandom_range(13));
  fec_inject(order_port, 0, 1, 514 + $urandom_range(13));
  cancel_send_alone(order_port, frame);
  cancel_expect_una(0, una, "an ACK in a codeword with a parity error");

  // Two clean ACKs back to back, which usually end in one codeword and so wait for one settle
  // event. The first moves SND_UNA by one order and sets the window, and the second, with the
  // same number, is then no new acknowledgement and must leave its window unused.
  frame = cancel_peer_segment(0, una + 32'(model.payload_length(model.templates[0])), window - 16'd100);
  copy = cancel_peer_segment(0, una + 32'(model.payload_length(model.templates[0])), window - 16'd200);
  send_frame(order_port, frame);
  cancel_send_alone(order_port, copy);
  $display("FEC_CANCEL two ACKs end in codewords %0d and %0d", frame.cw_last, copy.cw_last);
  cancel_expect_una(0, una + 32'(model.payload_length(model.templates[0])), "two ACKs in a row");
  reg_expect(session_addr(8'd0, ORD_SESSION_PEER_WND), 32'(window - 16'd100) << 5,
             "PEER_WND of session 0 after two ACKs in a row");

  frame = cancel_peer_segment(0, model.snd_nxt[0], window);
  cancel_send_alone(order_port, frame);
  cancel_expect_una(0, model.snd_nxt[0], "a clean ACK");
  cancel_wait_model();
  cancel_report(order_port, "start errors");
  cancel_expect(order_port, VERDICT_CANCEL, 2, "order port start errors");
  cancel_expect(order_port, VERDICT_GOOD, 3, "order port start errors");
  repeat (3 * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "start errors");
  check_fec_counts(order_port, "start errors");
endtask

// Long trade frames on FEC feed port 0, each followed at the minimum gap by a short slow-path
// frame that shares its last codeword, with errors in data symbols (correctable and not), in
// parity only, in two consecutive codewords and in the marker only.
task automatic test_fec_cancel_counters();
  int frames;
  int ports[$] = '{0};
  int corrupted = 0;
  int injected = 0;
  longint marker_hit = -1;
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
    int kind = $urandom_range(6);
    tb_frame frame = cancel_trades(1500, '{0, 700}, '{n % 8, (n + 3) % 8});
    tb_frame tail = slow_path_frame();

    // a second pattern on one marker could take it past 8 bits
    if (kind == 6 && fec_next_marker() == marker_hit) kind = 0;
    send_frame(0, frame);
    send_frame(0, tail);
    case (kind)
      1: cancel_inject_inside(frame, 0, $urandom_range(7, 1), 52);
      2: cancel_inject_inside(frame, 0, $urandom_range(16, 8), 52);
      3: cancel_inject_inside(frame, 0, $urandom_range(7, 1), 514);
      4: cancel_inject_inside(frame, 0, $urandom_range(14, 8), 514);
      5: begin
        cancel_inject_inside(frame, 0, 1, 514 + $urandom_range(13));
        fec_inject(0, 1, $urandom_range(3, 1), 514);
      end
      6: begin
        marker_hit = fec_next_marker();
        fec_corrupt_marker(0, 0, $urandom_range(8, 1));
      end
      default: ;
    endcase
    if (kind == 1 || kind == 2) begin
      frame.corrupt = 1;
      corrupted++;
    end
    if (kind != 0) injected++;
    wait_frame_done(tail);
    repeat ($urandom_range(300, 20)) @(posedge core_clk);
  end
  cancel_wait_model();
  wait_settled(300);
  cancel_report(0, "counters");
  $display("FEC_CANCEL counters: %0d of %0d long frames with errors injected, %0d of them in data symbols",
           injected, frames, corrupted);
  cancel_expect(0, VERDICT_FCS, corrupted, "counters");
  if (model.verdicts[0][VERDICT_CANCEL] == 0) tb_error("no frame was cancelled");

  // a marker error may sit in a codeword up to one marker period ahead
  repeat ((fec_spacing + 3) * FEC_CW_CYCLES + 200) @(posedge core_clk);
  check_fec_counts(0, "counters");
  check_fec_codewords(0);
endtask

// Three short frames that end in the codeword now open on port 0, with at least 20 of its words
// still to come, so that their verdicts are waiting when the test cuts the line.
task automatic cancel_waiting_frames(output tb_frame last);
  for (int tries = 0; tries < 40; tries++) begin
    tb_frame burst[3];
    int guard = 0;
    while (!(rx_cw_left[0] >= 62 && rx_cw_left[0] <= 64) && guard < 200) begin
      @(posedge core_clk);
      guard++;
    end
    burst[0] = slow_path_frame();
    burst[1] = cancel_trades(74, '{0}, '{$urandom_range(7)});
    burst[2] = slow_path_frame();
    foreach (burst[i]) send_frame(0, burst[i]);
    wait_frame_done(burst[2]);
    repeat (4) @(posedge core_clk);
    last = burst[2];
    if (burst[0].cw_first == rx_cw_open[0] && burst[2].cw_last == rx_cw_open[0] &&
        rx_cw_left[0] >= 20)
      return;
    cancel_wait_model();
    repeat (2 * FEC_CW_CYCLES) @(posedge core_clk);
  end
  tb_error("no burst of three frames fitted into one codeword");
endtask

// counters of the decoder of port 0 in the BFM, for the codewords that the DUT does not count
function automatic void cancel_counts(output longint counts[4]);
  for (int k = 0; k < 4; k++) counts[k] = fec_rx_count(0, k);
endfunction

task automatic cancel_check_align(input int losses, input int marker_errors, input string what);
  reg_expect(fec_port_addr(8'd0, FEC_CORRECTED), 32'(fec_rx_count(0, FEC_CORRECTED_I)),
             $sformatf("%s: CORRECTED of port 0", what));
  reg_expect(fec_port_addr(8'd0, FEC_CORRECTED_SYMBOLS), 32'(fec_rx_count(0, FEC_SYMBOLS_I)),
             $sformatf("%s: CORRECTED_SYMBOLS of port 0", what));
  reg_expect(fec_port_addr(8'd0, FEC_UNCORRECTABLE), 32'(fec_rx_count(0, FEC_UNCORRECTABLE_I)),
             $sformatf("%s: UNCORRECTABLE of port 0", what));
  reg_expect(fec_port_addr(8'd0, FEC_ALIGN_LOSSES), 32'(losses), $sformatf(
             "%s: ALIGN_LOSSES of port 0", what));
  reg_expect(fec_port_addr(8'd0, FEC_MARKER_ERRORS), 32'(marker_errors), $sformatf(
             "%s: MARKER_ERRORS of port 0", what));
  reg_expect(fec_port_addr(8'd0, FEC_STATUS), 32'h1, $sformatf(
             "%s: alignment lock without HI_SER on port 0", what));
endtask

// Waiting frames on FEC feed port 0 when rx_rst comes, when alignment is lost to four bad
// markers and when core_rst comes. An AXI4-Lite write and read are offered in the first cycle
// after each reset.
task automatic test_fec_cancel_reset();
  int ports[$] = '{0};
  tb_frame last;
  longint fourth;
  longint counts_before[4], counts_after[4];
  int guard = 0;
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  start_up();
  void'(fec_read_spacing());
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);
  port_impaired[0] = 1;
  cancel_send_alone(0, cancel_trades(300, '{0}, '{1}));

  // rx_rst while three verdicts wait for their codeword
  cancel_waiting_frames(last);
  rx_rst_cycles[0] = 8;
  model.fec_cut(0);
  wait (rx_rst[0] === 1'b1);
  fec_offer_after_rx_reset(0, 0, 32'hc0de0f11);
  poll(port_addr(8'd0, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 0 link after rx_rst");
  cancel_wait_model();
  cancel_report(0, "after rx_rst");
  cancel_expect(0, VERDICT_CANCEL, 3, "rx_rst");
  cancel_send_alone(0, cancel_trades(300, '{0}, '{2}));
  wait_settled(200);

  // Four markers in a row with more than 8 bits in error lose alignment. Frames go on through
  // the first three, whose codewords have nonzero syndromes, and the line is idle at the fourth.
  fourth = fec_next_marker() + 3 * longint'(fec_spacing);
  for (int k = 0; k < 4; k++) fec_corrupt_marker(0, k, 20 + $urandom_range(20));
  while (rx_cw_open[0] < fourth - 3 && guard < 200000) begin
    tb_frame frame = slow_path_frame();
    send_frame(0, frame);
    wait_frame_done(frame);
    repeat ($urandom_range(60, 10)) @(posedge core_clk);
    guard += 100;
  end
  while (rx_cw_checked[0] < fourth - 1) @(posedge core_clk);
  cancel_counts(counts_before);
  while (rx_cw_checked[0] < fourth) @(posedge core_clk);
  cancel_counts(counts_after);
  for (int k = 0; k < 4; k++) fec_base[0][k] += counts_after[k] - counts_before[k];
  model.fec_cut(0);
  poll(fec_port_addr(8'd0, FEC_STATUS), 32'h1, 32'h0, 4000, "alignment lost on port 0");
  poll(port_addr(8'd0, PCS_RX_STATUS), 32'h10, 32'h10, fec_lock_cycles() / 12,
       "port 0 link after the alignment loss");
  cancel_send_alone(0, slow_path_frame());
  cancel_send_alone(0, cancel_trades(300, '{0}, '{3}));
  cancel_wait_model();
  wait_settled(300);
  cancel_report(0, "after the alignment loss");
  cancel_check_align(1, 4, "alignment loss");
  check_counters();
  check_rejects();
  check_slow_path();
  check_events();
  check_log();

  // core_rst while three verdicts wait; the monitors leave FEC first
  cancel_waiting_frames(last);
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
    u_axil.write(HOST_SCRATCH, 32'hc0de0f12, wresp, 1);
    u_axil.read(port_addr(8'd0, MAC_RX_GOOD), data, rresp, 1);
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
  if (data != 0) tb_error($sformatf("MAC_RX GOOD of port 0 reads %0d in the first cycle after core_rst", data));
  u_axil.max_delay = 3;
  reg_expect(HOST_SCRATCH, 32'hc0de0f12, "scratch written in the first cycle after core_rst");
  wait_links(fec_lock_cycles() / 12);
  for (int p = 0; p < NUM_PORTS; p++) wait (tx_locked[p]);

  // a fresh start: no verdict, settle or slow-path frame from before the reset may appear
  wait_init();
  check_tx_frames = 1;
  set_pair_rates(1, 1);
  setup_reset_trading();
  set_modes(ports, 1, 1);
  fec_set_bypass(ports, 1);
  port_impaired[0] = 1;
  cancel_send_alone(0, slow_path_frame());
  cancel_send_alone(0, cancel_trades(300, '{0}, '{4}));
  cancel_wait_model();
  wait_settled(300);
  cancel_report(0, "after core_rst");
  cancel_expect(0, VERDICT_GOOD, 2, "core_rst");
  check_fec_counts(0, "after core_rst");
endtask

string fec_cancel_names[] = '{
    "fec_cancel_single",
    "fec_settle_burst",
    "fec_start_errors",
    "fec_cancel_counters",
    "fec_cancel_reset"
};
int fec_cancel_selected = -1;
bit fec_cancel_done;

function automatic bit is_fec_cancel_test(string name);
  foreach (fec_cancel_names[i]) if (fec_cancel_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_fec_cancel_test(input string name);
  foreach (fec_cancel_names[i]) if (fec_cancel_names[i] == name) fec_cancel_selected = i;
  wait (fec_cancel_done);
endtask

initial begin
  wait (fec_cancel_selected == 0);
  test_fec_cancel_single();
  fec_cancel_done = 1;
end

initial begin
  wait (fec_cancel_selected == 1);
  test_fec_settle_burst();
  fec_cancel_done = 1;
end

initial begin
  wait (fec_cancel_selected == 2);
  test_fec_start_errors();
  fec_cancel_done = 1;
end

initial begin
  wait (fec_cancel_selected == 3);
  test_fec_cancel_counters();
  fec_cancel_done = 1;
end

initial begin
  wait (fec_cancel_selected == 4);
  test_fec_cancel_reset();
  fec_cancel_done = 1;
end

`else

function automatic bit is_fec_cancel_test(string name);
  return 0;
endfunction

task automatic run_fec_cancel_test(input string name);
endtask

`endif
