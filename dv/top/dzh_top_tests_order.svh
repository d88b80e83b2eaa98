`ifndef DZH_BUILD_SMALL
localparam int ORDER_LENGTH = 78;

task automatic order_start();
  start_up();
  check_wire_ipid = 1;
  read_pairs("f10o10");
  set_pair_rates(pair_feed[0], pair_order[0]);
  setup_large(8);
endtask

// Cycles from the start block of one frame to that of the next, beyond the first frame's time
// on the line. A frame that can no longer be aborted lets the next one follow with the gap only.
function automatic longint start_excess(tb_frame first, tb_frame second, int length);
  return second.start_edge - first.start_edge - longint'($ceil(line_cycles(length, first.port)));
endfunction

function automatic int frame_length(tb_frame frame);
  return frame.data.size() - 4;
endfunction

// The orders of one packet, two of session 0 and then one of session 2, leave order port 0 back
// to back. In even rounds the packet is held above the expected number until line B fills the
// gap, so it is accepted after its own good verdict and its orders carry VSTATE_GOOD. In odd
// rounds it is accepted cut-through and its orders are still pending while they are sent.
task automatic test_order_good_alloc();
  int port = NUM_FEED_PORTS;
  int offsets[$] = '{0, 16, 32};
  longint good_high = -1000, pending_low = 1000, pending_high = -1000;
  int rounds = 0;
  order_start();
  abort_session(0, 0, MODE_IMMEDIATE, ORDER_LENGTH);
  abort_session(2, 0, MODE_IMMEDIATE, ORDER_LENGTH);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 2, SIDE_SELL, 100);

  for (int round = 0; round < 8; round++) begin
    bit held = round % 2 == 0;
    logic [31:0] keys[$] = '{instr_keys[0], instr_keys[0], instr_keys[1]};
    int first_count = model.all_orders.size();
    int first_new = tx_all[port].size();
    int count;
    bytes_t body = trade_body(1000 - BODY_START - 4, offsets, keys, count);
    tb_frame frame;

    if (held) begin
      tb_frame filler = large_feed_frame(1, venue_seq[0], 1, large_filler_message(20));
      frame = large_feed_frame(0, venue_seq[0] + 64'd1, count, body);
      venue_seq[0] += 64'(count + 1);
      send_frame(0, frame);
      wait_frame_done(frame);
      repeat (60) @(posedge core_clk);
      if (model.all_orders.size() != first_count || tx_all[port].size() != first_new)
        tb_error($sformatf("round %0d: the packet above the expected number was not held", round));
      send_frame(1, filler);
      wait_frame_done(filler);
    end else begin
      frame = next_packet(0, 0, count, body);
      send_frame(0, frame);
      wait_frame_done(frame);
    end
    wait_settled(300);

    if (model.all_orders.size() != first_count + 3) begin
      tb_error($sformatf("round %0d: the model predicts %0d orders, the case needs 3", round,
                         model.all_orders.size() - first_count));
      continue;
    end
    if (tx_all[port].size() != first_new + 3) begin
      tb_error($sformatf("round %0d: %0d frames on port %0d, expected 3", round,
                         tx_all[port].size() - first_new, port));
      continue;
    end
    for (int i = 1; i < 3; i++) begin
      tb_frame previous = tx_all[port][first_new+i-1];
      tb_frame current = tx_all[port][first_new+i];
      longint excess = start_excess(previous, current, ORDER_LENGTH);
      if (previous.aborted || current.aborted) tb_error($sformatf("round %0d: an order was aborted", round));
      if (held) begin
        if (excess > good_high) good_high = excess;
        if (excess > 0)
          tb_error($sformatf(
                   "round %0d: order frame %0d started %0d cycles after its line time behind an order stamped good (%s)",
                   round, i, excess, pair_name()));
      end else begin
        if (excess < pending_low) pending_low = excess;
        if (excess > pending_high) pending_high = excess;
      end
    end
    rounds++;
  end
  $display("ALLOC %s: behind an order stamped good, start block %0d cycles after the line time at most; behind a pending order %0d to %0d",
           pair_name(), good_high, pending_low, pending_high);
  if (rounds != 8) tb_error($sformatf("%0d of 8 rounds ran", rounds));
endtask

// An abortable order of session 4 is released before its trigger verdict and a second order of
// the session waits behind it. With a bad trigger the first is aborted on the wire and the second
// takes its sequence number and IPv4 ID. With a good trigger the second follows once the first
// has committed.
task automatic test_order_open_verdict();
  int port = NUM_FEED_PORTS;
  longint wait_low = 1000, wait_high = -1000;
  int rounds = 0;
  order_start();
  abort_session(4, 0, MODE_ABORTABLE, ORDER_LENGTH);
  trade_rule(0, 4, 4, SIDE_BUY, 100);
  trade_rule(1, 4, 4, SIDE_SELL, 100);

  for (int round = 0; round < 6; round++) begin
    bit bad = round % 2 == 0;
    int first_new = tx_all[port].size();
    tb_frame trigger = trade_packet(0, 1500, '{0}, '{instr_keys[4]});
    tb_frame behind = trade_packet(1, 90, '{0}, '{instr_keys[4]});
    ref_order first, second;
    tb_frame cut, next;

    // the model takes both frames in decision order
    if (bad) trigger = bad_fcs(trigger);
    trigger.lost = 1;
    behind.lost = 1;
    behind.send_time = $realtime + 300ns;
    send_frame(0, trigger);
    send_frame(2, behind);
    wait_frame_done(behind);
    wait_frame_done(trigger);
    model.rx_frame(trigger);
    model.rx_frame(behind);
    first = model.all_orders[model.all_orders.size()-2];
    second = model.all_orders[model.all_orders.size()-1];
    wait_settled(300);

    if (first.session != 4 || second.session != 4 || first.trigger != trigger) begin
      tb_error($sformatf("round %0d: the model predicts orders of sessions %0d and %0d", round,
                         first.session, second.session));
      continue;
    end
    if (tx_all[port].size() != first_new + 2) begin
      tb_error($sformatf("round %0d: %0d frames on port %0d, expected 2", round,
                         tx_all[port].size() - first_new, port));
      continue;
    end
    cut = tx_all[port][first_new];
    next = tx_all[port][first_new+1];
    if (cut.data.size() < 42 || next.data.size() < 42) begin
      tb_error($sformatf("round %0d: frames too short to compare", round));
      continue;
    end
    if (next.aborted) tb_error($sformatf("round %0d: the order behind was aborted", round));
    if (bad) begin
      if (!cut.aborted)
        tb_error($sformatf("round %0d: order %0d of a failed trigger left whole", round,
                           first.order_id));
      if (get_be(cut.data, 38, 4) != get_be(next.data, 38, 4) ||
          get_be(cut.data, 18, 2) != get_be(next.data, 18, 2))
        tb_error($sformatf(
                 "round %0d: the order behind the abort has sequence %0d and IPv4 ID %0d, the aborted frame had %0d and %0d",
                 round, get_be(next.data, 38, 4), get_be(next.data, 18, 2),
                 get_be(cut.data, 38, 4), get_be(cut.data, 18, 2)));
      if (next.idles_before < 1)
        tb_error($sformatf("round %0d: the start block follows the error block directly", round));
    end else begin
      longint excess = start_excess(cut, next, ORDER_LENGTH);
      if (cut.aborted) tb_error($sformatf("round %0d: order %0d of a good trigger was aborted", round,
                                          first.order_id));
      if (excess < wait_low) wait_low = excess;
      if (excess > wait_high) wait_high = excess;
    end
    rounds++;
  end
  $display("WAIT %s: behind an abortable order with an open verdict, start block %0d to %0d cycles after the line time",
           pair_name(), wait_low, wait_high);
  if (rounds != 6) tb_error($sformatf("%0d of 6 rounds ran", rounds));
endtask

// a raw frame of the local experimental ethertype, not TCP, so no session claims it
function automatic bytes_t make_raw_frame(int length);
  bytes_t f;
  repeat (length) f.push_back(8'($urandom));
  put_be(f, 0, 6, 48'h02_00_00_00_00_fe);
  put_be(f, 6, 6, 48'h02_00_00_00_00_fd);
  put_be(f, 12, 2, 16'h88b5);
  return f;
endfunction

// Session and raw host frames of both sessions of order port 0 are stored back to back. They
// leave in the order stored, and at 10G, where the injection stream stores the next frame while
// one is on the line, each starts right behind the one before.
task automatic test_order_host_b2b();
  int port = NUM_FEED_PORTS;
  int kinds[10] = '{0, 1, 2, 0, 1, 2, 1, 0, 2, 0};
  int lengths[10] = '{256, 230, 200, 256, 256, 210, 200, 240, 256, 200};
  bytes_t sent[$];
  longint high = -1000;
  int first_new;
  order_start();
  abort_session(0, 0, MODE_IMMEDIATE, ORDER_LENGTH);
  abort_session(2, 0, MODE_IMMEDIATE, ORDER_LENGTH);
  u_txi.stall_percent = 0;

  for (int round = 0; round < 2; round++) begin
    first_new = tx_all[port].size();
    sent.delete();
    foreach (kinds[i]) begin
      bytes_t f;
      if (kinds[i] == 1) begin
        f = make_raw_frame(lengths[i]);
        send_raw_bytes(port, f, 1);
      end else begin
        f = make_host_frame(kinds[i], lengths[i] - 54);
        send_host_bytes(kinds[i], f, 1);
      end
      sent.push_back(f);
    end
    wait_settled(400);

    if (tx_all[port].size() != first_new + 10) begin
      tb_error($sformatf("round %0d: %0d frames on port %0d, expected 10", round,
                         tx_all[port].size() - first_new, port));
      continue;
    end
    foreach (sent[i]) begin
      tb_frame frame = tx_all[port][first_new+i];
      if (frame.aborted || frame.data.size() != sent[i].size() + 4 ||
          (kinds[i] == 1 && !same_frame(frame.data, sent[i])) ||
          (kinds[i] != 1 && get_be(frame.data, 54, 4) != get_be(sent[i], 54, 4)))
        tb_error($sformatf("round %0d: frame %0d on the wire is not host frame %0d as stored", round,
                           i, i));
      if (i > 0) begin
        longint excess = start_excess(tx_all[port][first_new+i-1], frame, lengths[i-1]);
        if (excess > high) high = excess;
        if (excess > 0 && !order_25g)
          tb_error($sformatf(
                   "round %0d: host frame %0d started %0d cycles after the line time of the host frame before it",
                   round, i, excess));
      end
    end
  end
  u_txi.stall_percent = 20;
  $display("HOST_B2B %s: 20 host frames, start block %0d cycles after the line time of the frame before at most",
           pair_name(), high);
endtask

// sequence number of a frame that left a port
function automatic logic [31:0] wire_seq(int port, int index);
  return (tx_all[port][index].data.size() >= 42) ? 32'(get_be(tx_all[port][index].data, 38, 4)) : 32'd0;
endfunction

// A session host frame whose descriptor names the other order port is refused with
// REJ_WRONG_PORT and counted in PORT_REFUSED. The refusal holds the session like any other, so a
// later frame of the session for its own port is refused with the same reason until the host
// releases it, and then the frames leave in order, also behind an abortable order of a failed
// trigger that is aborted on the wire.
task automatic test_order_host_port();
  int own = NUM_FEED_PORTS;
  int other = NUM_FEED_PORTS + 1;
  int own_new, other_new;
  longint starts;
  tb_frame trigger;
  ref_order order;
  order_start();
  abort_session(0, 0, MODE_ABORTABLE, ORDER_LENGTH);
  abort_session(1, 1, MODE_IMMEDIATE, ORDER_LENGTH);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);

  // refused with both ports idle, and the session held
  own_new = tx_all[own].size();
  other_new = tx_all[other].size();
  send_host_bytes(0, make_host_frame(0, 100), 0, other);
  repeat (300) @(posedge core_clk);
  if (tx_all[own].size() != own_new || tx_all[other].size() != other_new)
    tb_error("a session host frame naming the other order port was sent");
  reg_expect(ORD_PORT_REFUSED_ADDR, 1, "host frames refused for another port");
  reg_expect(ORD_REFUSED, 0, "host frames refused for other reasons");
  reg_expect(ORD_TXI_DISCARDS, 0, "host frames discarded");
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held after the refusal");

  // the held session's next frame names its own port and is refused with the same reason
  send_host_frame(0, 100);
  send_host_frame(1, 80);
  wait_settled(300);
  if (host_sent != 1) tb_error($sformatf("%0d host frames sent, expected 1", host_sent));
  if (tx_all[own].size() != own_new)
    tb_error("a host frame of the held session was sent before the release");
  reg_expect(ORD_PORT_REFUSED_ADDR, 2, "host frames refused for another port while held");
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held after the second refusal");

  // after the release the session's frames leave in order with contiguous sequence numbers
  release_host_hold(0);
  reg_expect(RISK_HOST_HOLD, 32'h0, "sessions held after the release");
  own_new = tx_all[own].size();
  send_host_frame(0, 100);
  send_host_frame(0, 60);
  wait_settled(300);
  if (tx_all[own].size() != own_new + 2)
    tb_error($sformatf("%0d frames on port %0d after the release, expected 2",
                       tx_all[own].size() - own_new, own));
  else if (wire_seq(own, own_new + 1) != wire_seq(own, own_new) + 32'd100)
    tb_error($sformatf("the second host frame after the release has sequence %0d, the first %0d",
                       wire_seq(own, own_new + 1), wire_seq(own, own_new)));
  if (host_sent != 3) tb_error($sformatf("%0d host frames sent, expected 3", host_sent));

  // the same while the session's abortable order of a failed trigger is on the wire
  trigger = bad_fcs(trade_packet(0, 1500, '{0}, '{instr_keys[0]}));
  own_new = tx_all[own].size();
  other_new = tx_all[other].size();
  starts = tx_starts[own];
  send_frame(0, trigger);
  wait (tx_starts[own] != starts);
  send_host_bytes(0, make_host_frame(0, 60), 1, other);
  send_host_frame(0, 60, 1);
  wait_frame_done(trigger);
  wait_settled(300);
  order = last_order_of(0);
  if (order == null || order.trigger != trigger) begin
    tb_error("the model has no order of the failed trigger");
  end else if (!aborted_orders.exists(order.order_id)) begin
    tb_error($sformatf("order %0d of the failed trigger was not aborted on the wire", order.order_id));
  end
  if (tx_all[other].size() != other_new)
    tb_error("the refused host frame left on the other order port");
  if (tx_all[own].size() != own_new + 1)
    tb_error($sformatf("%0d frames on port %0d, expected the aborted order only",
                       tx_all[own].size() - own_new, own));
  reg_expect(ORD_PORT_REFUSED_ADDR, 4, "host frames refused for another port");
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held after the refusals behind the order");

  // released, the host frame takes the aborted order's sequence number
  release_host_hold(0);
  send_host_frame(0, 60);
  wait_settled(300);
  if (tx_all[own].size() != own_new + 2) begin
    tb_error($sformatf("%0d frames on port %0d, expected the aborted order and a host frame",
                       tx_all[own].size() - own_new, own));
  end else if (wire_seq(own, own_new) != wire_seq(own, own_new + 1)) begin
    tb_error($sformatf("the host frame behind the abort has sequence %0d, the aborted order had %0d",
                       wire_seq(own, own_new + 1), wire_seq(own, own_new)));
  end
  reg_expect(RISK_HOST_HOLD, 0, "sessions held at the end");
  if (host_sent != 4) tb_error($sformatf("%0d host frames sent, expected 4", host_sent));
  if (model.port_refusals != 4)
    tb_error($sformatf("the model refuses %0d frames for the port, the case needs 4", model.port_refusals));
endtask

string order_names[] = '{"order_good_alloc", "order_open_verdict", "order_host_b2b",
                         "order_host_port"};
int order_selected = -1;
bit order_done;

function automatic bit is_order_test(string name);
  foreach (order_names[i]) if (order_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_order_test(input string name);
  foreach (order_names[i]) if (order_names[i] == name) order_selected = i;
  wait (order_done);
endtask

initial begin
  wait (order_selected == 0);
  test_order_good_alloc();
  order_done = 1;
end

initial begin
  wait (order_selected == 1);
  test_order_open_verdict();
  order_done = 1;
end

initial begin
  wait (order_selected == 2);
  test_order_host_b2b();
  order_done = 1;
end

initial begin
  wait (order_selected == 3);
  test_order_host_port();
  order_done = 1;
end

`else

function automatic bit is_order_test(string name);
  return 0;
endfunction

task automatic run_order_test(input string name);
endtask

`endif
