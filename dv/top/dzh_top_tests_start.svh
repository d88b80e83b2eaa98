`ifndef DZH_BUILD_SMALL
// type 6 recast as a signal of 20 bytes: key, price and quantity, and five bytes no rule reads
localparam int SIGNAL_TYPE = 6;
localparam int SIGNAL_LENGTH = 20;
localparam int SIGNAL_LAST = 14;

task automatic prog_signal_type(input int venue);
  prog_msg_type(venue, SIGNAL_TYPE, 1, BOOK_OP_NONE);
  prog_field(venue, SIGNAL_TYPE, 0, '{enable: 1, little: 0, is_signed: 0, width: 4, slot: 0,
                                     offset: 3});
  prog_field(venue, SIGNAL_TYPE, 1, '{enable: 1, little: 0, is_signed: 1, width: 4, slot: 1,
                                     offset: 7});
  prog_field(venue, SIGNAL_TYPE, 2, '{enable: 1, little: 0, is_signed: 0, width: 4, slot: 2,
                                     offset: 11});
  feed_commit(venue);
endtask

function automatic bytes_t signal_message(logic [31:0] key, logic signed [31:0] price,
                                          logic [31:0] qty);
  bytes_t m;
  repeat (SIGNAL_LENGTH) m.push_back(8'($urandom));
  put_be(m, 0, 2, SIGNAL_LENGTH);
  m[2] = 8'(SIGNAL_TYPE);
  put_be(m, 3, 4, key);
  put_be(m, 7, 4, 64'(price));
  put_be(m, 11, 4, qty);
  return m;
endfunction

// buy at the signal's price plus one, with the signal's quantity
task automatic signal_rule(input int venue, input int index, input int session);
  rule_t rule = empty_rule();
  rule.enable = 1;
  rule.type_mask = 32'h1 << SIGNAL_TYPE;
  rule.session = session;
  rule.side = SIDE_BUY;
  rule.price_src = 1;
  rule.price_ofs = 1;
  rule.qty_src = 2;
  rule.qty = 24'd1000;
  prog_rule(venue, index, rule);
endtask

// every feed port takes frames of up to the given length with their FCS
task automatic set_max_len(input int bytes);
  for (int p = 0; p < NUM_FEED_PORTS; p++) reg_write(port_addr(8'(p), MAC_RX_MAX_LEN), bytes);
  model.max_frame = bytes;
endtask

function automatic longint field_edge(tb_frame frame, int index);
  return edge_after(frame.byte_time[index]);
endfunction

// Many triggers in one frame. Each signal is followed by a message of type 7, which has no
// fields, so signal j ends its quantity at frame offset 68 + spacing x j. The spacing keeps the
// order port idle at every trigger: at 10G feed 140 bytes are 36 cycles, more than the 78-byte
// order needs to reach end_commit at either order port rate (about 14 cycles after its arrival
// at 25G and 29 at 10G). At 25G feed the 1,536-byte payload limit allows 9 signals of 169
// bytes, 17.4 cycles apart, which needs frames of 1,579 bytes.
task automatic test_start_many_pending();
  int frames = 3;
  int triggers, spacing, limit, ppm;
  int samples = 0;
  longint low = 1000, high = -1000;
  longint worst[$];
  start_up();
  ppm = abort_ppm();
  read_pairs("f10o25");
  set_pair_rates(pair_feed[0], pair_order[0]);
  triggers = feed_25g ? 9 : 10;
  spacing = feed_25g ? 169 : 140;
  limit = latency_limit();
  setup_large(8);
  prog_signal_type(0);
  if (feed_25g) set_max_len(1600);
  abort_session(0, 0, MODE_IMMEDIATE, 78);
  signal_rule(0, 0, 0);
  repeat (triggers) worst.push_back(0);

  for (int f = 0; f < frames; f++) begin
    bytes_t body;
    tb_frame frame;
    int first_count = model.all_orders.size();
    string line = "";
    for (int j = 0; j < triggers; j++) begin
      bytes_t signal = signal_message(instr_keys[0], 32'(5000 + 100 * f + j),
                                      32'($urandom_range(999, 1)));
      bytes_t fill = large_filler_message(spacing - SIGNAL_LENGTH);
      foreach (signal[b]) body.push_back(signal[b]);
      foreach (fill[b]) body.push_back(fill[b]);
    end
    frame = next_packet(0, 0, 2 * triggers, body);
    send_frame(0, frame);
    wait_frame_done(frame);
    wait_settled(200);

    if (model.all_orders.size() != first_count + triggers) begin
      tb_error($sformatf("frame %0d: the model predicts %0d orders, the case needs %0d", f,
                         model.all_orders.size() - first_count, triggers));
      continue;
    end
    for (int j = 0; j < triggers; j++) begin
      ref_order order = model.all_orders[first_count+j];
      int mark = BODY_START + spacing * j + SIGNAL_LAST;
      longint delay, gap;
      if (order.trigger != frame || order.session != 0 || !order.trig_good) begin
        tb_error($sformatf("frame %0d signal %0d: order %0d is not an immediate order of the good frame",
                           f, j, order.order_id));
        continue;
      end
      if (!sent_edge.exists(order.order_id) || aborted_orders.exists(order.order_id)) begin
        tb_error($sformatf("frame %0d signal %0d: order %0d did not leave whole", f, j,
                           order.order_id));
        continue;
      end
      delay = sent_edge[order.order_id] - field_edge(frame, mark);
      line = {line, $sformatf(" %0d", delay)};
      if (delay < low) low = delay;
      if (delay > high) high = delay;
      if (delay > worst[j]) worst[j] = delay;
      samples++;
      if (delay > limit)
        tb_error($sformatf(
                 "%s frame %0d: order %0d of signal %0d started %0d cycles after its field, above the target of %0d",
                 pair_name(), f, order.order_id, j, delay, limit));

      // the previous order's frame, for the record of how idle the port was
      if (j > 0 && sent_edge.exists(order.order_id - 1)) begin
        tb_frame previous = frame_started(NUM_FEED_PORTS, sent_edge[order.order_id-1]);
        gap = (previous == null) ? -1 : sent_edge[order.order_id] - previous.end_edge;
        if (verbose)
          $display("frame %0d signal %0d: start %0d cycles after the end_commit of the order before",
                   f, j, gap);
      end
    end
    $display("START %s %0d ppm frame %0d: latency of each signal's order%s", pair_name(), ppm, f,
             line);
  end

  begin
    string line = "";
    foreach (worst[j]) line = {line, $sformatf(" %0d", worst[j])};
    $display("START %s %0d ppm: worst latency by signal%s", pair_name(), ppm, line);
  end
  if (samples != frames * triggers)
    tb_error($sformatf("%0d latency samples, expected %0d", samples, frames * triggers));
  if (samples > 0)
    $display("LATENCY %s at %0d ppm, %0d signals a frame: min=%0d max=%0d spread=%0d cycles over %0d orders",
             pair_name(), ppm, triggers, low, high, high - low, samples);
endtask

// An abortable order of session 1 is aborted for its pending verdict, because its trigger frame
// carries a long trailer, and waits to be sent again. Meanwhile immediate orders of session 2 on
// the same port come from single-trade frames of venue 1, each at an idle port and with its
// verdict known before the next. The trailer is sized so that the kept order still waits when
// the last of them has started. Eleven of them keep session 2 within its queue of four, should
// its orders from the eighth on wait for the kept one.
localparam int RESEND_TRIGGERS = 11;

task automatic test_start_behind_resend(input bit bad);
  int order_port = NUM_FEED_PORTS;
  int limit, ppm, trailer, kept_length;
  int gap;
  real trigger_cycles;
  tb_frame kept;
  tb_frame triggers[$];
  ref_order kept_order, after_kept, after_other;
  int first_count, aborts_before;
  longint low = 1000, high = -1000;
  string line = "";
  logic [31:0] pending;
  start_up();
  check_wire_ipid = 1;
  abort_waits_model = 1;
  ppm = abort_ppm();
  read_pairs("f10o25");
  set_pair_rates(pair_feed[0], pair_order[0]);
  limit = latency_limit();
  setup_large(8);
  abort_session(1, 0, MODE_ABORTABLE, 78);
  abort_session(2, 0, MODE_IMMEDIATE, 78);
  trade_rule(0, 0, 1, SIDE_BUY, 100);
  trade_rule(1, 0, 2, SIDE_BUY, 100);

  // Each round is the trigger frame, 74 bytes and 20 of preamble and gap, and the wait for its
  // order to pass end_commit. The kept frame lasts the rounds and 300 cycles more.
  gap = order_25g ? 40 : 60;
  trigger_cycles = real'(RESEND_TRIGGERS) * (94.0 * 8.25 / real'(word_bits(2)) + 4.0 + real'(gap));
  kept_length = int'((trigger_cycles + 300.0) * real'(word_bits(0)) / 8.25);
  set_max_len(kept_length + 64);
  trailer = kept_length - 74;

  // the kept order's frame goes to the model once its trade is in, ahead of venue 1's frames
  first_count = model.all_orders.size();
  begin
    bytes_t f;
    kept = next_packet(0, 0, 1, large_trade_message(instr_keys[0], 32'd1000, 32'd7));
    f = kept.data[0:kept.data.size()-5];
    repeat (trailer) f.push_back(8'($urandom));
    kept.data = with_fcs(f);
    if (bad) kept = bad_fcs(kept);
    kept.lost = 1;
  end
  reg_read(port_addr(8'(order_port), ORD_PORT_PENDING_ABORTS), pending);
  aborts_before = tx_all[order_port].size();
  send_frame(0, kept);
  while (kept.byte_time.size() < BODY_START + 16) @(posedge core_clk);
  model.rx_frame(kept);
  if (model.all_orders.size() != first_count + 1) begin
    tb_error($sformatf("the model predicts %0d orders of the kept frame, the case needs 1",
                       model.all_orders.size() - first_count));
    return;
  end
  kept_order = model.all_orders[first_count];

  // the first start of the kept order, aborted on the wire
  begin
    int guard = 0;
    while (tx_all[order_port].size() == aborts_before && guard < 2000) begin
      @(posedge core_clk);
      guard++;
    end
    if (tx_all[order_port].size() == aborts_before || !tx_all[order_port][aborts_before].aborted) begin
      tb_error("the kept order did not start and abort for its pending verdict");
      return;
    end
    $display("RESEND kept order %0d aborted at edge %0d, its trigger has %0d of %0d bytes in",
             kept_order.order_id, tx_all[order_port][aborts_before].start_edge,
             kept.byte_time.size(), kept.data.size());
  end

  for (int k = 0; k < RESEND_TRIGGERS; k++) begin
    tb_frame frame = next_packet(1, 0, 1, large_trade_message(instr_keys[0], 32'(2000 + k),
                                                              32'(1 + k % 9)));
    triggers.push_back(frame);
    send_frame(2, frame);
    wait_frame_done(frame);
    repeat (gap) @(posedge core_clk);
  end
  if (rx_current[0] != kept)
    tb_error($sformatf("the kept trigger ended before the last order of session 2 was due (%0d bytes)",
                       kept.data.size()));
  wait_frame_done(kept);
  wait_settled(300);

  // session 2 at an idle port while the kept order waits
  foreach (triggers[k]) begin
    ref_order order = null;
    longint delay;
    foreach (model.all_orders[i]) if (model.all_orders[i].trigger == triggers[k])
      order = model.all_orders[i];
    if (order == null || order.session != 2) begin
      tb_error($sformatf("trigger %0d: the model has no order of session 2", k));
      continue;
    end
    if (!left_whole(order)) begin
      tb_error($sformatf("trigger %0d: order %0d did not leave whole", k, order.order_id));
      continue;
    end
    delay = sent_edge[order.order_id] - field_edge(triggers[k], BODY_START + TRADE_LAST);
    line = {line, $sformatf(" %0d", delay)};
    if (delay < low) low = delay;
    if (delay > high) high = delay;
    if (delay > limit)
      tb_error($sformatf(
               "%s: order %0d of session 2 (trigger %0d) started %0d cycles after its field while order %0d waited to be sent again, above the target of %0d",
               pair_name(), order.order_id, k, delay, kept_order.order_id, limit));
    if (!bad && left_whole(kept_order) && sent_edge[kept_order.order_id] < sent_edge[order.order_id])
      tb_error($sformatf("order %0d of session 2 (trigger %0d) left after the kept order %0d was sent again",
                         order.order_id, k, kept_order.order_id));
  end
  $display("RESEND %s %0d ppm: latency of each order of session 2%s", pair_name(), ppm, line);
  if (low <= high)
    $display("LATENCY %s behind a kept order at %0d ppm: min=%0d max=%0d spread=%0d cycles over %0d orders",
             pair_name(), ppm, low, high, high - low, triggers.size());

  // one more order of each session, behind the kept one
  begin
    tb_frame other = next_packet(1, 0, 1, large_trade_message(instr_keys[0], 32'd3000, 32'd3));
    tb_frame own = next_packet(0, 0, 1, large_trade_message(instr_keys[0], 32'd3001, 32'd4));
    send_frame(0, own);
    wait_frame_done(own);
    wait_settled(200);
    send_frame(2, other);
    wait_frame_done(other);
    wait_settled(200);
    after_kept = last_order_of(1);
    after_other = last_order_of(2);
    if (after_kept == null || after_kept.trigger != own || after_other == null ||
        after_other.trigger != other) begin
      tb_error("the model has no order for the last frame of each session");
      return;
    end
  end

  // the kept order sent again whole or dropped, and the session's next range after it
  check_outcome("kept", kept_order, !bad);
  if (!bad && !retry_edge.exists(kept_order.order_id))
    tb_error($sformatf("the kept order %0d was not aborted for its pending verdict", kept_order.order_id));
  if (!sent_seq.exists(kept_order.order_id) || !left_whole(after_kept)) begin
    tb_error("the kept order or the order after it has no sequence number on the wire");
  end else begin
    logic [31:0] next = sent_seq[kept_order.order_id] +
        (bad ? 32'd0 : 32'(model.payload_length(model.templates[1])));
    if (sent_seq[after_kept.order_id] != next)
      tb_error($sformatf("session 1 order %0d at sequence %0d after the kept order at %0d %0s, expected %0d",
                         after_kept.order_id, sent_seq[after_kept.order_id],
                         sent_seq[kept_order.order_id], bad ? "dropped" : "sent again", next));
  end
  check_outcome("after the kept order", after_kept, 1);
  check_outcome("last of session 2", after_other, 1);
  reg_expect(port_addr(8'(order_port), ORD_PORT_PENDING_ABORTS), pending + 1,
             "pending-verdict aborts of the order port");
endtask
`endif

`ifdef DZH_BUILD_SMALL
string start_names[] = '{"none"};
`else
string start_names[] = '{"start_many_pending", "start_behind_resend", "start_behind_drop"};
`endif
int start_selected = -1;
bit start_done;

function automatic bit is_start_test(string name);
`ifdef DZH_BUILD_SMALL
  return 0;
`else
  foreach (start_names[i]) if (start_names[i] == name) return 1;
  return 0;
`endif
endfunction

task automatic run_start_test(input string name);
  foreach (start_names[i]) if (start_names[i] == name) start_selected = i;
  wait (start_done);
endtask

`ifndef DZH_BUILD_SMALL
initial begin
  wait (start_selected == 0);
  test_start_many_pending();
  start_done = 1;
end

initial begin
  wait (start_selected == 1);
  test_start_behind_resend(0);
  start_done = 1;
end

initial begin
  wait (start_selected == 2);
  test_start_behind_resend(1);
  start_done = 1;
end
`endif
