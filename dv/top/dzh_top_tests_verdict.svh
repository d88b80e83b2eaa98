`ifndef DZH_BUILD_SMALL
// final status of an order in the log, or -1 while it has none
function automatic int log_status(int order_id);
  foreach (u_log.records[r])
  if (u_log.records[r].size() == 16 && u_log.records[r][0] == 8'h02 &&
        int'(get_le(u_log.records[r], 4, 4)) == order_id)
    return int'(u_log.records[r][2][1:0]);
  return -1;
endfunction

task automatic verdict_hold(input int venue, input int cycles);
  reg_write(venue_addr(8'(venue), FEED_HOLD), cycles);
  model.hold[venue] = cycles;
endtask

function automatic bit left_whole(ref_order order);
  return sent_edge.exists(order.order_id) && !aborted_orders.exists(order.order_id);
endfunction

// whole with TXS_SENT for a good trigger; for a failed one an abortable order never leaves
// whole, and an immediate one is aborted on the wire or reported unconfirmed
function automatic void check_outcome(string name, ref_order order, bit good);
  int status = log_status(order.order_id);
  if (good) begin
    if (!left_whole(order) || status != TXS_SENT)
      tb_error($sformatf("%s: order %0d of a good trigger %0s, status %0d", name, order.order_id,
                         aborted_orders.exists(order.order_id) ? "aborted on the wire" :
                         sent_edge.exists(order.order_id) ? "sent whole" : "not sent", status));
  end else if (order.mode == MODE_ABORTABLE) begin
    if (left_whole(order))
      tb_error($sformatf("%s: abortable order %0d of a failed trigger left whole", name,
                         order.order_id));
    if (status != TXS_ABORTED)
      tb_error($sformatf("%s: abortable order %0d of a failed trigger has status %0d", name,
                         order.order_id, status));
  end else begin
    if (left_whole(order) && status != TXS_UNCONFIRMED)
      tb_error($sformatf("%s: immediate order %0d of a failed trigger left whole with status %0d",
                         name, order.order_id, status));
    if (aborted_orders.exists(order.order_id) && status != TXS_ABORTED)
      tb_error($sformatf("%s: immediate order %0d aborted on the wire has status %0d", name,
                         order.order_id, status));
    if (!sent_edge.exists(order.order_id))
      tb_error($sformatf("%s: immediate order %0d of a failed trigger was not sent", name,
                         order.order_id));
  end
  $display("VERDICT %s: order %0d %0s, %0s, status %0d", name, order.order_id,
           order.mode == MODE_ABORTABLE ? "abortable" : "immediate",
           aborted_orders.exists(order.order_id) ? "aborted on the wire" :
           sent_edge.exists(order.order_id) ? "sent whole" : "not sent", status);
endfunction

// Line B carries a gap's far side and 70 packets beyond it, all waiting, before line A brings
// the missing packet. The waiting packet's trades then trigger an abortable and an immediate
// order, more than 64 frames after their trigger frame ended.
task automatic test_verdict_b_lead();
  int rounds = 0;
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_ABORTABLE, 84);
  abort_session(1, 0, MODE_IMMEDIATE, 78);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);
  verdict_hold(0, 1000000);

  for (int fast = 0; fast < 2; fast++) begin
    int first_count = model.all_orders.size();
    int count;
    bytes_t body = trade_body(60, '{0, 16}, '{instr_keys[0], instr_keys[1]}, count);
    tb_frame missing = next_packet(0, 0, 1, large_filler_message(24));
    tb_frame waiting = next_packet(0, 1, count, body);
    tb_frame copies[$];
    set_rates('{0, 1, NUM_FEED_PORTS}, fast);

    send_frame(1, waiting);
    copies.push_back(copy_frame(waiting, 0));
    for (int i = 0; i < 70; i++) begin
      tb_frame frame = next_packet(0, 1, 1, large_filler_message(8 + i % 40));
      send_frame(1, frame);
      copies.push_back(copy_frame(frame, 0));
    end
    wait_sent(1, 300);
    if (model.all_orders.size() != first_count)
      tb_error("an order was triggered before line A closed the gap");

    send_frame(0, missing);
    wait_frame_done(missing);
    wait_settled(300);
    if (model.all_orders.size() != first_count + 2) begin
      tb_error($sformatf("%0s: the model predicts %0d orders, the case needs 2",
                         fast ? "25G" : "10G", model.all_orders.size() - first_count));
      continue;
    end
    $display("B_LEAD %0s: trigger frame %0d of port 1, %0d frames of the port ended before its acceptance",
             fast ? "25G" : "10G", waiting.frame_id, model.frame_ids[1] - 1 - waiting.frame_id);
    for (int i = 0; i < 2; i++)
      check_outcome(fast ? "b_lead 25G" : "b_lead 10G", model.all_orders[first_count+i], 1);

    // line A catches up with duplicates
    foreach (copies[i]) send_frame(0, copies[i]);
    wait_sent(0, 300);
    wait_settled(200);
    rounds++;
  end
  if (rounds != 2) tb_error($sformatf("%0d of 2 rounds ran", rounds));
endtask

// Fourteen orders of sessions 1 to 7 with 128-byte templates fill a 10G order port, and session
// 0's order, triggered last, waits behind them while 25G feed port 0 brings 40 short packets and
// 80 runts. The runts are needed because the 16 orders the log can hold leave the order port
// busy for only about 530 cycles, in which 64-byte frames alone end about 62 times.
localparam int QUEUE_FILL = 120;

function automatic tb_frame runt_frame();
  bytes_t d;
  repeat (36) d.push_back(8'($urandom));
  d[0] = 8'h02;
  for (int i = 1; i < 6; i++) d[i] = 8'h00;
  return make_frame(with_fcs(d));
endfunction

task automatic verdict_queue_case(input string name, input bit mode, input bit good,
                                  input bit need_old);
  int offsets[$];
  logic [31:0] keys[$];
  tb_frame fill[$];
  tb_frame trigger;
  int first_count = model.all_orders.size();
  int ended = 0;
  ref_order order;
  for (int s = 1; s < 8; s++)
  for (int k = 0; k < 2; k++) begin
    offsets.push_back(offsets.size() * 16);
    keys.push_back(instr_keys[s]);
  end
  offsets.push_back(offsets.size() * 16);
  keys.push_back(instr_keys[0]);
  rewrite_mode(0, mode);
  trigger = trade_packet(0, BODY_START + 16 * offsets.size() + 4, offsets, keys);
  if (!good) trigger = bad_fcs(trigger);
  send_frame(0, trigger);
  for (int i = 0; i < QUEUE_FILL; i++) begin
    tb_frame frame = (i % 3 == 0) ? next_packet(0, 0, 1, large_filler_message(6)) : runt_frame();
    send_frame(0, frame);
    fill.push_back(frame);
  end
  wait_sent(0, 200);
  wait_settled(400);
  repeat (200) @(posedge core_clk);

  if (model.all_orders.size() != first_count + 15) begin
    tb_error($sformatf("%s: the model predicts %0d orders, the case needs 15", name,
                       model.all_orders.size() - first_count));
    return;
  end
  order = model.all_orders[first_count+14];
  if (order.session != 0) begin
    tb_error($sformatf("%s: the last order is of session %0d", name, order.session));
    return;
  end
  if (sent_edge.exists(order.order_id)) begin
    foreach (fill[i])
    if (edge_after(fill[i].byte_time[fill[i].data.size()-1]) < sent_edge[order.order_id])
      ended++;
    $display("QUEUE %s: order %0d started after %0d frames of its trigger port ended", name,
             order.order_id, ended);
    if (need_old && ended < 65)
      tb_error($sformatf("%s: only %0d trigger port frames ended while the order waited", name,
                         ended));
  end
  check_outcome(name, order, good);
endtask

task automatic rewrite_mode(input int session, input bit mode);
  risk_session_t rs = model.risk_sess[session];
  if (rs.mode == mode) return;
  rs.mode = mode;
  prog_risk_session(session, rs);
endtask

// The runts go to the slow path, and with the default stall of its sink the slow-path buffer
// overflows, which the model does not predict.
task automatic verdict_queue_setup();
  u_slow.stall_percent = 0;
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_IMMEDIATE, 78);
  for (int s = 1; s < 8; s++) abort_session(s, 0, MODE_IMMEDIATE, 128);
  for (int s = 0; s < 8; s++) trade_rule(0, s, s, SIDE_BUY, 100);
  set_rates('{0}, 1);
  set_rates('{NUM_FEED_PORTS}, 0);
endtask

task automatic test_verdict_queue_old();
  verdict_queue_setup();
  verdict_queue_case("queue_old", MODE_IMMEDIATE, 1, 1);
endtask

task automatic test_verdict_queue_bad();
  verdict_queue_setup();
  verdict_queue_case("queue_bad immediate", MODE_IMMEDIATE, 0, 0);
  verdict_queue_case("queue_bad abortable", MODE_ABORTABLE, 0, 0);
endtask

// Both lines carry one 1,500-byte packet, B 150 ns behind A, so B's copy waits for the decoder.
// A loses lock at byte 500 and B's copy is taken cut-through. Its two trades at bytes 800 and
// 816 make two abortable orders of one session, the second queued right behind the first. B's
// copy fails its FCS in the first round and is good in the second.
task automatic test_verdict_lock_cut();
  int rounds = 0;
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_ABORTABLE, 84);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  port_impaired[0] = 1;
  for (int round = 0; round < 2; round++) begin
    bit good = (round == 1);
    int count;
    int first_count = model.all_orders.size();
    bytes_t body = trade_body(1500 - BODY_START - 4, '{800, 816}, '{instr_keys[0], instr_keys[0]},
                              count);
    tb_frame a_copy = large_feed_frame(0, venue_seq[0], count, body);
    tb_frame b_copy = large_feed_frame(1, venue_seq[0], count, body);
    realtime base = $realtime + 1us;
    string name = good ? "lock_cut, B good" : "lock_cut, B failed";
    venue_seq[0] += 64'(count);
    if (!good) b_copy = bad_fcs(b_copy);
    a_copy.lost = 1;
    a_copy.send_time = base;
    b_copy.send_time = base + 150ns;
    send_frame(0, a_copy);
    send_frame(1, b_copy);

    wait (rx_current[0] == a_copy && rx_current_pos[0] >= 500);
    rx_bad_headers[0] = 3000;
    model.rx_frame_broken(a_copy, 480);
    repeat (300) @(posedge core_clk);
    model.set_line_down(0, 0, 1);
    wait_frame_done(b_copy);
    while (rx_bad_headers[0] > 0) @(posedge core_clk);
    poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, "port 0 link after the header errors");
    model.set_line_down(0, 0, 0);
    wait_settled(300);
    repeat (200) @(posedge core_clk);

    if (model.all_orders.size() != first_count + 2) begin
      tb_error($sformatf("%s: the model predicts %0d orders, the case needs 2", name,
                         model.all_orders.size() - first_count));
      continue;
    end
    for (int i = 0; i < 2; i++) begin
      ref_order order = model.all_orders[first_count+i];
      if (order.trigger != b_copy) tb_error($sformatf("%s: order %0d is not of B's copy", name,
                                                      order.order_id));
      check_outcome(name, order, good);
    end
    if (good && left_whole(model.all_orders[first_count]) &&
        left_whole(model.all_orders[first_count+1]) &&
        sent_seq[model.all_orders[first_count+1].order_id] !=
        sent_seq[model.all_orders[first_count].order_id] + 32'(model.payload_length(model.templates[0])))
      tb_error($sformatf("%s: the second order does not follow the first in sequence", name));
    rounds++;
  end
  if (rounds != 2) tb_error($sformatf("%0d of 2 rounds ran", rounds));
endtask

// The trade is the last message of a short frame, so the trigger verdict is broadcast before the
// order's queue entry is written. Session 0 is immediate on order port 0 and session 1
// abortable on order port 1.
task automatic test_verdict_short_frames();
  int sizes[3] = '{74, 90, 124};
  int cases = 0;
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_IMMEDIATE, 78);
  abort_session(1, 1, MODE_ABORTABLE, 78);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);
  for (int fast = 0; fast < 2; fast++) begin
    set_rates('{0, NUM_FEED_PORTS, NUM_FEED_PORTS + 1}, fast);
    foreach (sizes[z])
    for (int bad = 0; bad < 2; bad++)
    for (int s = 0; s < 2; s++) begin
      int body = sizes[z] - BODY_START - 4;
      string name = $sformatf("short %0s %0d bytes %0s %0s", fast ? "25G" : "10G", sizes[z],
                              bad ? "bad" : "good", s ? "abortable" : "immediate");
      tb_frame frame = trade_packet(0, sizes[z], '{body - 16}, '{instr_keys[s]});
      ref_order order;
      int first_count = model.all_orders.size();
      if (bad) frame = bad_fcs(frame);
      send_frame(0, frame);
      wait_frame_done(frame);
      wait_settled(200);
      repeat (100) @(posedge core_clk);
      if (model.all_orders.size() != first_count + 1) begin
        tb_error($sformatf("%s: the model predicts %0d orders, the case needs 1", name,
                           model.all_orders.size() - first_count));
        continue;
      end
      order = model.all_orders[first_count];
      if (order.trigger != frame || order.session != s) begin
        tb_error($sformatf("%s: order %0d is not the case's", name, order.order_id));
        continue;
      end
      check_outcome(name, order, !bad);
      cases++;
    end
  end
  if (cases != 24) tb_error($sformatf("%0d of 24 short frame cases ran", cases));
endtask

string verdict_names[] = '{"verdict_b_lead", "verdict_queue_old", "verdict_queue_bad",
                           "verdict_lock_cut", "verdict_short_frames"};
int verdict_selected = -1;
bit verdict_done;

function automatic bit is_verdict_test(string name);
  foreach (verdict_names[i]) if (verdict_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_verdict_test(input string name);
  foreach (verdict_names[i]) if (verdict_names[i] == name) verdict_selected = i;
  wait (verdict_done);
endtask

initial begin
  wait (verdict_selected == 0);
  test_verdict_b_lead();
  verdict_done = 1;
end

initial begin
  wait (verdict_selected == 1);
  test_verdict_queue_old();
  verdict_done = 1;
end

initial begin
  wait (verdict_selected == 2);
  test_verdict_queue_bad();
  verdict_done = 1;
end

initial begin
  wait (verdict_selected == 3);
  test_verdict_lock_cut();
  verdict_done = 1;
end

initial begin
  wait (verdict_selected == 4);
  test_verdict_short_frames();
  verdict_done = 1;
end

`else

function automatic bit is_verdict_test(string name);
  return 0;
endfunction

task automatic run_verdict_test(input string name);
endtask

`endif
