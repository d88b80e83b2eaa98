// A cut of line A in mid-frame by a lock loss or by rx_rst. The trade at the head of the cut
// packet is shown and its order is handled as for a bad FCS, the filler that the cut lands in
// is tainted, and B's copy is a duplicate. While A is down, a packet that waits on B is released
// at once with a gap. After relock A's copies are duplicates and both lines trade again.
task automatic restart_cut(input bit reset, inout logic [63:0] seq);
  tb_frame broken;
  tb_frame later[$];
  realtime base;
  longint gaps_before = model.gaps[0];
  longint tainted_before = model.tainted[0];
  int decided, orders_before, rejects_before, orders_after;
  logic [31:0] losses_before, errored_before, losses, errored;
  string kind = reset ? "rx_rst" : "lock loss";
  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses_before);
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored_before);

  // A leads B by 10 us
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

  // a known trade and a 1,440-byte filler, cut inside the filler
  broken = ab_packet(0, seq, 1, 1, 1440);
  seq += frame_count(broken);
  broken.lost = 1;
  send_frame(0, broken);
  wait (rx_current[0] == broken && rx_current_pos[0] >= 500);

  // The cut is held until B has sent what it has, so A is still down when B's packets are
  // judged. A line that came back by itself would turn the predicted release into a wait.
  if (reset) rx_rst_cycles[0] = 1000000;
  else rx_bad_headers[0] = 1000000;
  orders_before = model.all_orders.size();
  rejects_before = model.rejects.size();
  model.rx_frame_broken(broken, 480);
  decided = model.all_orders.size() - orders_before + model.rejects.size() - rejects_before;
  if (decided != 1)
    tb_error($sformatf("%s: the model decides %0d times on the cut packet, the case needs 1", kind,
                       decided));
  else if (model.all_orders.size() > orders_before && model.all_orders[orders_before].trig_good)
    tb_error($sformatf("%s: the model holds the cut trigger as good", kind));
  send_frame(1, copy_frame(broken, 1));
  repeat (300) @(posedge core_clk);
  model.set_line_down(0, 0, 1);

  // B alone while A is down; the packet after the lost one is released at once
  for (int i = 0; i < 8; i++) begin
    tb_frame frame = ab_packet(1, seq, 2, (i % 3 == 0) ? 1 : 0);
    seq += frame_count(frame);
    if (i != 3) send_frame(1, frame);
    later.push_back(copy_frame(frame, 0));
  end
  wait_sent(1, 200);
  if (reset) begin
    rx_rst_cycles[0] = 0;
    wait (rx_rst[0] === 1'b0);
  end else begin
    rx_bad_headers[0] = 0;
  end
  poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, $sformatf("port 0 link after the %s", kind));
  model.set_line_down(0, 0, 0);

  // A relocked: its copies are duplicates, including the one reported as a gap
  orders_after = model.all_orders.size();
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

  // rx_rst is not a lock loss, and a hunting front end counts no errored block
  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses);
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored);
  losses -= losses_before;
  errored -= errored_before;
  if (losses != (reset ? 0 : 1))
    tb_error($sformatf("%s: port 0 counted %0d lock losses, expected %0d", kind, losses,
                       reset ? 0 : 1));
  if (reset ? errored != 0 : (errored < 15 || errored > 31))
    tb_error($sformatf("%s: port 0 counted %0d errored blocks, expected %s", kind, errored,
                       reset ? "0" : "15 to 31"));
  if (model.gaps[0] - gaps_before != 1)
    tb_error($sformatf("%s: model reports %0d gaps, the case needs 1", kind,
                       model.gaps[0] - gaps_before));
  if (model.tainted[0] - tainted_before != 1)
    tb_error($sformatf("%s: model reports %0d tainted packets, the case needs 1", kind,
                       model.tainted[0] - tainted_before));
  if (model.all_orders.size() == orders_after)
    tb_error($sformatf("%s: no order after relock", kind));
  $display("RESTART %s at %0d ppm: %0d orders after relock, %0d lock losses, %0d errored blocks",
           kind, int'(rx_ppm[0]), model.all_orders.size() - orders_after, losses, errored);
endtask

task automatic test_restart_cut();
  logic [63:0] seq = 1;
  logic [31:0] cuts;
  int ppm = 0;
  void'($value$plusargs("ppm=%d", ppm));
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = real'(ppm);
  start_up();
`ifndef DZH_BUILD_SMALL
  read_pairs("f10o10");
  set_pair_rates(pair_feed[0], pair_order[0]);
`endif
  setup_trading(200, 1);
  always_fire_rules(200, 32'h1 << 3);
  port_impaired[0] = 1;
  restart_cut(0, seq);
  restart_cut(1, seq);
  reg_read(port_addr(0, MAC_RX_CUT), cuts);
  if (cuts != 2) tb_error($sformatf("%0d frames cut on port 0, expected 2", cuts));
endtask

`ifndef DZH_BUILD_SMALL
// a pure ACK of the exchange for a session
function automatic tb_frame ack_segment(int session, logic [31:0] ack, logic [15:0] window);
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
  put_be(d, 18, 2, 64'($urandom_range(65535)));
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

// SND_UNA of each session as the exchange has acknowledged it
logic [31:0] acked[NUM_SESSIONS];

// An ACK that the order port took moves SND_UNA and sets the peer window (WSCALE 0), in the model
// and in the peer's right edge.
function automatic void ack_taken(int session, logic [31:0] ack, logic [15:0] window);
  model.window_used[session] -= longint'(ack - acked[session]);
  acked[session] = ack;
  model.sessions[session].peer_wnd = 32'(window);
  foreach (peer_sessions[i])
  if (peer_sessions[i].local_port == model.sessions[session].local_port &&
      peer_sessions[i].local_ip == model.sessions[session].local_ip)
    peer_sessions[i].right_edge = ack + 32'(window);
endfunction

task automatic send_ack(input int session, input logic [15:0] window);
  logic [31:0] ack = model.snd_nxt[session];
  tb_frame frame;
  if (ack == acked[session]) return;
  frame = ack_segment(session, ack, window);
  send_frame(NUM_FEED_PORTS + model.sessions[session].port, frame);
  wait_frame_done(frame);
  repeat (20) @(posedge core_clk);
  ack_taken(session, ack, window);
endtask

// one trade per instrument given, in one packet of line A of venue 0
function automatic tb_frame trades_of(int instrs[$]);
  bytes_t body;
  foreach (instrs[i]) begin
    bytes_t m = large_trade_message(instr_keys[instrs[i]], 10000 + $urandom_range(50),
                                    $urandom_range(5, 1));
    foreach (m[b]) body.push_back(m[b]);
  end
  return next_packet(0, 0, instrs.size(), body);
endfunction

// rx_rst of order port 0 in the middle of an ACK from the exchange, while orders of its two
// sessions are on the wire and queued. The cut ACK must not be applied, so session 0 keeps the
// SND_UNA and the tight window of the ACK before it, and the model predicts its window rejects
// after the restart. Sessions 0 and 2 use order port 0 and session 1 order port 1.
task automatic test_order_ack_reset();
  int port = NUM_FEED_PORTS;
  int owner[3] = '{0, 2, 1};
  int order_bytes;
  int window_rejects, in_flight, orders_before;
  logic [31:0] cut_una;
  tb_frame packet, cut_ack;
  start_up();
  peer_ack_enable = 0;
  model.check_window = 1;
  check_wire_ipid = 1;
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE, 4000, 0);
  setup_session(1, 1, MODE_IMMEDIATE, 4000, 0);
  setup_session(2, 0, MODE_IMMEDIATE, 4000, 0);
  for (int s = 0; s < NUM_SESSIONS; s++) acked[s] = model.sessions[s].iss;
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < 8; i++) trade_rule(v, i, owner[i%3], SIDE_BUY, 5);
  order_bytes = model.risk_sess[0].order_bytes;

  // ACKs of sessions 0 and 2 arrive while their orders leave; the window is far from full
  for (int n = 0; n < 12; n++) begin
    longint starts = tx_starts[port];
    packet = trades_of('{0, 1, 3, 4});
    send_frame(0, packet);
    wait (tx_starts[port] != starts);
    send_ack(0, 16'd4000);
    send_ack(2, 16'd4000);
    wait_frame_done(packet);
  end
  wait_settled(200);

  // everything of session 0 acknowledged, with room for three orders
  send_ack(0, 16'(3 * order_bytes + 10));
  send_ack(2, 16'd4000);
  wait_settled(100);

  // Six orders, two of session 0 first. Once the first has left, an ACK of it with a wide window
  // is cut by rx_rst while the rest are on the wire or queued.
  cut_una = acked[0];
  packet = trades_of('{0, 3, 1, 4, 7, 1});
  send_frame(0, packet);
  while (model.snd_nxt[0] == cut_una) @(posedge core_clk);
  cut_ack = ack_segment(0, model.snd_nxt[0], 16'd4000);
  cut_ack.lost = 1;
  cut_ack.send_time = $realtime;
  send_frame(port, cut_ack);
  wait (rx_current[port] == cut_ack && rx_current_pos[port] >= 40);
  in_flight = model.orders[0].size() + model.orders[2].size();
  rx_rst_cycles[port] = 1000000;
  wait (rx_rst[port] === 1'b1);
  model.rx_frame_cut_host(cut_ack);
  port_impaired[port] = 1;
  if (in_flight == 0) tb_error("no order of order port 0 was in flight at its rx_rst");

  // a decision for the port that is down is rejected for the link, the other port's is taken
  repeat (50) @(posedge core_clk);
  model.port_down[0] = 1;
  packet = trades_of('{6, 2});
  send_frame(0, packet);
  wait_frame_done(packet);
  repeat (100) @(posedge core_clk);
  rx_rst_cycles[port] = 0;
  wait (rx_rst[port] === 1'b0);
  poll(port_addr(8'(port), PCS_RX_STATUS), 32'h10, 32'h10, 400, "order port 0 link after rx_rst");
  repeat (20) @(posedge core_clk);
  model.port_down[0] = 0;
  wait_settled(200);

  // one more order of session 0 fits the window of the last ACK taken, the next two do not
  window_rejects = model.reject_count[REJ_WINDOW];
  orders_before = model.all_orders.size();
  for (int k = 0; k < 3; k++) begin
    packet = trades_of('{0});
    send_frame(0, packet);
    wait_frame_done(packet);
    wait_settled(100);
  end
  if (model.reject_count[REJ_WINDOW] - window_rejects != 2 ||
      model.all_orders.size() - orders_before != 1)
    tb_error($sformatf(
             "after the restart the model takes %0d orders and rejects %0d for the window, the case needs 1 and 2",
             model.all_orders.size() - orders_before, model.reject_count[REJ_WINDOW] - window_rejects));

  // an ACK after relock opens the window and both sessions go on in sequence
  send_ack(0, 16'd4000);
  for (int n = 0; n < 4; n++) begin
    packet = trades_of('{0, 1, 2});
    send_frame(0, packet);
    wait_frame_done(packet);
    repeat (100) @(posedge core_clk);
  end
  wait_settled(300);
  if (acked[0] == cut_una) tb_error("no ACK of session 0 was taken after the restart");
  if (model.reject_count[REJ_LINK] != 1)
    tb_error($sformatf("%0d decisions rejected for the link, the case needs 1",
                       model.reject_count[REJ_LINK]));
  $display("ACK_RESET: %0d orders of order port 0 in flight at rx_rst, %0d window rejects after it",
           in_flight, model.reject_count[REJ_WINDOW] - window_rejects);
  check_risk_state(8);
endtask
`endif

string restart_names[] = '{"restart_cut", "order_ack_reset"};
int restart_selected = -1;
bit restart_done;

function automatic bit is_restart_test(string name);
  foreach (restart_names[i]) if (restart_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_restart_test(input string name);
  foreach (restart_names[i]) if (restart_names[i] == name) restart_selected = i;
`ifdef DZH_BUILD_SMALL
  if (restart_selected == 1) begin
    tb_error($sformatf("%s runs in the large build only", name));
    return;
  end
`endif
  wait (restart_done);
endtask

initial begin
  wait (restart_selected == 0);
  test_restart_cut();
  restart_done = 1;
end
`ifndef DZH_BUILD_SMALL

initial begin
  wait (restart_selected == 1);
  test_order_ack_reset();
  restart_done = 1;
end
`endif
