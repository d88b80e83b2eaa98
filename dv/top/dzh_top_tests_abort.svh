`ifdef DZH_BUILD_SMALL
// the feed helpers of the large-build tests, which the abortable cases share
logic [63:0] venue_seq[NUM_VENUES];

function automatic bytes_t large_trade_message(logic [31:0] key, logic signed [31:0] price,
                                               logic [31:0] qty);
  bytes_t m;
  repeat (16) m.push_back(8'h00);
  put_be(m, 0, 2, 16);
  m[2] = 8'd3;
  put_be(m, 3, 4, key);
  put_be(m, 7, 4, 64'(price));
  put_be(m, 11, 4, qty);
  return m;
endfunction

function automatic bytes_t large_filler_message(int length);
  bytes_t m;
  repeat (length) m.push_back(8'($urandom));
  put_be(m, 0, 2, 64'(length));
  m[2] = 8'd7;
  return m;
endfunction

function automatic tb_frame large_feed_frame(int line, logic [63:0] seq, int count, bytes_t body);
  tb_frame frame = new();
  bytes_t f;
  int ip_length = 20 + 8 + 12 + body.size();
  repeat (42) f.push_back(8'h00);
  put_be(f, 0, 6, 48'h01005e0a0101 + 48'(line));
  put_be(f, 6, 6, 48'h02005e100001);
  put_be(f, 12, 2, 16'h0800);
  f[14] = 8'h45;
  put_be(f, 16, 2, 64'(ip_length));
  put_be(f, 18, 2, 64'($urandom_range(65535)));
  f[22] = 8'd8;
  f[23] = 8'd17;
  put_be(f, 26, 4, 32'h0a010001 + 32'(line));
  put_be(f, 30, 4, 32'hef0a0101 + 32'(line));
  put_be(f, 24, 2, 64'(~ones_sum(f, 14, 20)));
  put_be(f, 34, 2, 64'(40000 + line));
  put_be(f, 36, 2, 64'(30001 + line));
  put_be(f, 38, 2, 64'(ip_length - 20));
  for (int i = 0; i < 8; i++) f.push_back(seq[8*(7-i)+:8]);
  f.push_back(8'(count >> 8));
  f.push_back(8'(count));
  f.push_back(8'h00);
  f.push_back(8'h00);
  foreach (body[i]) f.push_back(body[i]);
  while (f.size() < 60) f.push_back(8'h00);
  frame.data = with_fcs(f);
  return frame;
endfunction

function automatic tb_frame next_packet(int venue, int line, int count, bytes_t body);
  tb_frame frame = large_feed_frame(line, venue_seq[venue], count, body);
  venue_seq[venue] += 64'(count);
  return frame;
endfunction

task automatic wait_frame_done(input tb_frame frame);
  while (frame.byte_time.size() < frame.data.size()) @(posedge core_clk);
  repeat (2) @(posedge core_clk);
endtask

task automatic wait_settled(input int cycles = 200);
  int idle = 0;
  int guard = 0;
  while (idle < cycles && guard < 100000) begin
    bit busy = 0;
    @(posedge core_clk);
    guard++;
    for (int p = 0; p < NUM_PORTS; p++) if (rx_queue[p].size() > 0 || tx_frames[p].size() > 0) busy = 1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      foreach (model.orders[s][i])
      if (model.committed[s] && !(model.orders[s][i].mode == MODE_ABORTABLE &&
                                  !model.orders[s][i].trig_good))
        busy = 1;
      if (host_expect[s].size() > 0) busy = 1;
    end
    idle = busy ? 0 : idle + 1;
  end
  if (guard >= 100000) tb_error("traffic did not settle");
endtask

task automatic trade_rule(input int venue, input int index, input int session, input bit side,
                          input int qty_cap);
  rule_t rule = empty_rule();
  rule.enable = 1;
  rule.type_mask = 32'h1 << 3;
  rule.session = session;
  rule.side = side;
  rule.price_src = 1;
  rule.price_ofs = 0;
  rule.qty_src = 2;
  rule.qty = 24'(qty_cap);
  prog_rule(venue, index, rule);
endtask

task automatic set_port_rate(input int port, input bit fast);
  reg_write(port_addr(8'(port), PCS_RX_CTRL), {31'd0, fast});
  rate_25g[port] = fast;
endtask

task automatic setup_large(input int instruments);
  for (int v = 0; v < NUM_VENUES; v++) begin
    load_types(v);
    add_instruments(v, instruments);
  end
  for (int p = 0; p < NUM_FEED_PORTS; p++)
    prog_filter(p, 0, p % 2 ? 32'hef0a0102 : 32'hef0a0101, p % 2 ? 16'd30002 : 16'd30001);
  for (int v = 0; v < NUM_VENUES; v++) begin
    feed_start(v, 64'd1);
    venue_seq[v] = 64'd1;
  end
  scoreboard_on = 1;
endtask
`endif

// the trade rules read key, price and qty, so the last byte read is qty's last
localparam int TRADE_LAST = 14;
localparam int BODY_START = 54;

// a session like setup_session's, with its template padded to the given length
task automatic abort_session(input int session, input int order_port, input bit mode,
                             input int length);
  session_t sess;
  template_t t;
  risk_session_t rs;
  peer_session peer = new();
  sess.enable = 1;
  sess.port = order_port;
  sess.wscale = 5;
  sess.local_ip = 32'h0a640001 + session;
  sess.remote_ip = 32'h0a6400fe;
  sess.local_port = 16'(session_port_base + session);
  sess.remote_port = 16'd9000;
  sess.iss = $urandom;
  sess.ipid = 16'($urandom);
  sess.peer_wnd = default_peer_wnd;
  prog_session(session, sess);
  t = make_template(session, sess);
  while (t.frame.size() < length) t.frame.push_back(8'(8'h61 + t.frame.size() % 26));
  put_be(t.frame, 16, 2, 64'(length - 14));
  prog_template(session, t);
  commit_template(session);
  set_ack(session, $urandom, 16'(default_peer_wnd >> 5));

  rs = '{default: 0};
  rs.enable = 1;
  rs.mode = mode;
  rs.port = order_port;
  rs.order_bytes = model.payload_length(t);
  rs.depth = 65535;
  rs.tokens = 65535;
  prog_risk_session(session, rs);

  peer.port = NUM_FEED_PORTS + order_port;
  peer.local_ip = sess.local_ip;
  peer.remote_ip = sess.remote_ip;
  peer.local_port = sess.local_port;
  peer.remote_port = sess.remote_port;
  peer.wscale = 5;
  peer.next_seq = sess.iss;
  peer.right_edge = sess.iss + default_peer_wnd;
  peer.peer_seq = $urandom;
  peer_sessions.push_back(peer);
endtask

// trades of the given keys at the given body offsets, fillers around them
function automatic bytes_t trade_body(int size, int offsets[$], logic [31:0] keys[$],
                                      output int count);
  bytes_t body;
  count = 0;
  foreach (offsets[i]) begin
    bytes_t trade = large_trade_message(keys[i], 32'(1000 + i), 32'(1 + i));
    if (offsets[i] > body.size()) begin
      bytes_t fill = large_filler_message(offsets[i] - body.size());
      foreach (fill[b]) body.push_back(fill[b]);
      count++;
    end
    foreach (trade[b]) body.push_back(trade[b]);
    count++;
  end
  if (size > body.size()) begin
    bytes_t fill = large_filler_message(size - body.size());
    foreach (fill[b]) body.push_back(fill[b]);
    count++;
  end
  return body;
endfunction

// a packet of the venue whose frame is total bytes long with its FCS
function automatic tb_frame trade_packet(int venue, int total, int offsets[$], logic [31:0] keys[$]);
  int count;
  bytes_t body = trade_body(total - BODY_START - 4, offsets, keys, count);
  return next_packet(venue, 0, count, body);
endfunction

// ports whose rate changes lose lock on both sides until the new rate is seen
task automatic set_rates(input int ports[$], input bit fast);
  bit changed = 0;
  foreach (ports[i])
  if (rate_25g[ports[i]] != fast) begin
    set_port_rate(ports[i], fast);
    port_impaired[ports[i]] = 1;
    changed = 1;
  end
  if (!changed) return;
  repeat (300) @(posedge core_clk);
  wait_links(400);
  foreach (ports[i]) if (ports[i] >= NUM_FEED_PORTS) wait (tx_locked[ports[i]]);
  repeat (100) @(posedge core_clk);
endtask

function automatic longint mark_edge_of(tb_frame frame, int offset);
  return edge_after(frame.byte_time[BODY_START+offset+TRADE_LAST]);
endfunction

// trigger bytes whose block has been completed by the RX word of edge e
function automatic int bytes_by(tb_frame frame, longint e);
  realtime limit = edge_times[16'(e)];
  int count = 0;
  while (count < frame.byte_time.size() && frame.byte_time[count] < limit) count++;
  return (count == frame.data.size()) ? count : count / 8 * 8;
endfunction

function automatic ref_order last_order_of(int session);
  for (int i = model.all_orders.size() - 1; i >= 0; i--)
    if (model.all_orders[i].session == session) return model.all_orders[i];
  return null;
endfunction

function automatic int last_block(int length);
  return (((length > 60) ? length : 60) + 11) / 8;
endfunction

// every RX clock at the +ppm= offset, 0 when not given
function automatic int abort_ppm();
  int ppm = 0;
  if ($value$plusargs("ppm=%d", ppm))
    for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = real'(ppm);
  return ppm;
endfunction

function automatic void order_ports(ref int ports[$]);
  for (int o = 0; o < NUM_ORDER_PORTS; o++) ports.push_back(NUM_FEED_PORTS + o);
endfunction

function automatic tb_frame frame_started(int port, longint start_edge);
  foreach (tx_all[port][i]) if (tx_all[port][i].start_edge == start_edge) return tx_all[port][i];
  return null;
endfunction

// a new template length for a session, with the order bytes that risk holds for it
task automatic abort_template(input int session, input int length);
  template_t t = make_template(session, model.sessions[session]);
  risk_session_t rs = model.risk_sess[session];
  while (t.frame.size() < length) t.frame.push_back(8'(8'h61 + t.frame.size() % 26));
  put_be(t.frame, 16, 2, 64'(length - 14));
  prog_template(session, t);
  commit_template(session);
  rs.order_bytes = model.payload_length(t);
  prog_risk_session(session, rs);
endtask

// Behind an immediate frame, whose trigger is still pending, the next frame of the port waits
// for its end_commit, starts in the cycle after it and reaches the wire a few cycles later.
localparam int SHARED_PORT_WAIT = 8;

// Release delay against the order port formula. Session 0 is immediate on order port 0 and
// session 1 abortable with an 84-byte template on the last order port. Each trigger frame
// carries a trade for session 0 right before one for session 1, so the immediate order's start
// gives the arrival cycle of the abortable one within the TX gearbox wait. With one order port
// the abortable order may also wait for the immediate frame and the end_commit behind it.
task automatic test_abort_release();
  int sizes[2] = '{122, 1500};
  int cases = 0;
  int aborted = 0;
  int pairings = (SERDES_W >= 80) ? 4 : 1;
  int ppm;
  start_up();
  ppm = abort_ppm();
  setup_large(8);
  abort_session(0, 0, MODE_IMMEDIATE, 78);
  abort_session(1, NUM_ORDER_PORTS - 1, MODE_ABORTABLE, 84);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);

  for (int pairing = 0; pairing < pairings; pairing++) begin
    bit trig_fast = pairing[1];
    bit order_fast = pairing[0];
    int wait_low = 3;
    int wait_high = order_fast ? 3 : 5;
    longint offset_low = 1000, offset_high = -1000;
    longint margin_low = 100000;
    int order_port = NUM_FEED_PORTS + NUM_ORDER_PORTS - 1;
    int ports[$];
    set_rates('{0}, trig_fast);
    order_ports(ports);
    set_rates(ports, order_fast);
    foreach (sizes[z])
    for (int position = 0; position < 3; position++)
    for (int bad = 0; bad < 2; bad++) begin
      int body = sizes[z] - BODY_START - 4;
      int first = (position == 0) ? 0 : (position == 1) ? body / 2 - 16 : body - 32;
      tb_frame frame = trade_packet(0, sizes[z], '{first, first + 16},
                                    '{instr_keys[0], instr_keys[1]});
      ref_order immediate, abortable;
      longint arrival_low, arrival_high, start_low, start_high, w_low, w_high, middle;
      longint delta;
      int end_ofs = 14 + int'(get_be(frame.data, 16, 2));
      if (bad) frame = bad_fcs(frame);
      send_frame(0, frame);
      wait_frame_done(frame);
      wait_settled(150);
      immediate = last_order_of(0);
      abortable = last_order_of(1);
      if (immediate == null || abortable == null || immediate.trigger != frame ||
          abortable.trigger != frame) begin
        tb_error($sformatf("pairing %0d size %0d position %0d: the model has no order pair",
                           pairing, sizes[z], position));
        continue;
      end
      if (bad) begin
        // At a 10G order port the release comes well ahead of the verdict, so the order must
        // be aborted on the wire. At 25G the two fall within a few cycles and either is right.
        if (!order_fast && sizes[z] == 1500 && position < 2 &&
            !aborted_orders.exists(abortable.order_id))
          tb_error($sformatf(
                   "pairing %0d position %0d: abortable order %0d of a failed 1,500-byte trigger was not aborted on the wire",
                   pairing, position, abortable.order_id));
        aborted += aborted_orders.exists(abortable.order_id);
        continue;
      end
      if (!sent_edge.exists(immediate.order_id) || !sent_edge.exists(abortable.order_id)) begin
        tb_error($sformatf("pairing %0d size %0d position %0d: orders %0d and %0d not both sent",
                           pairing, sizes[z], position, immediate.order_id, abortable.order_id));
        continue;
      end

      // arrival from the immediate order, rx_bytes at least 5 cycles behind the word
      delta = mark_edge_of(frame, first + 16) - mark_edge_of(frame, first);
      arrival_low = sent_edge[immediate.order_id] - wait_high + delta;
      arrival_high = sent_edge[immediate.order_id] - wait_low + delta;
      start_low = 64'h7fffffffffffffff;
      start_high = 0;
      for (longint a = arrival_low; a <= arrival_high; a++) begin
        longint s = release_cycle(a, end_ofs, bytes_by(frame, a - 6), trig_fast, order_fast, 84);
        if (s < start_low) start_low = s;
        if (s > start_high) start_high = s;
      end

      // one cycle for the clock crossing each way, and up to two more of rx_bytes latency
      w_low = start_low + wait_low - 1;
      w_high = start_high + wait_high + 3;
      if (NUM_ORDER_PORTS == 1) begin
        longint behind = sent_edge[immediate.order_id] +
            longint'($ceil(line_cycles(78, order_port))) + SHARED_PORT_WAIT;
        if (behind > w_high) w_high = behind;
      end
      begin
        tb_frame sent = frame_started(order_port, sent_edge[abortable.order_id]);
        longint margin;
        if (sent == null || sent.aborted) begin
          tb_error($sformatf("pairing %0d size %0d position %0d: order %0d of a good trigger is not whole on the wire",
                             pairing, sizes[z], position, abortable.order_id));
        end else begin
          margin = sent.end_edge - edge_after(frame.byte_time[frame.data.size()-1]);
          if (margin < margin_low) margin_low = margin;
        end
      end
      middle = (start_low + start_high) / 2 + (wait_low + wait_high) / 2;
      cases++;
      if (sent_edge[abortable.order_id] - middle < offset_low)
        offset_low = sent_edge[abortable.order_id] - middle;
      if (sent_edge[abortable.order_id] - middle > offset_high)
        offset_high = sent_edge[abortable.order_id] - middle;
      if (verbose || sent_edge[abortable.order_id] < w_low || sent_edge[abortable.order_id] > w_high)
        $display(
            "release: pairing %0d size %0d position %0d: start edge %0d, formula gives %0d to %0d (arrival %0d to %0d, trigger end at edge %0d)",
            pairing, sizes[z], position, sent_edge[abortable.order_id], w_low, w_high,
            arrival_low, arrival_high, edge_after(frame.byte_time[frame.data.size()-1]));
      if (sent_edge[abortable.order_id] < w_low || sent_edge[abortable.order_id] > w_high)
        tb_error($sformatf(
                 "pairing %0d (trigger %0s, order %0s) size %0d position %0d: abortable order %0d started at edge %0d, the release formula allows %0d to %0d",
                 pairing, trig_fast ? "25G" : "10G", order_fast ? "25G" : "10G", sizes[z],
                 position, abortable.order_id, sent_edge[abortable.order_id], w_low, w_high));
    end
    $display("RELEASE trigger %0s order %0s at %0d ppm: start minus formula midpoint %0d to %0d cycles",
             trig_fast ? "25G" : "10G", order_fast ? "25G" : "10G", ppm, offset_low, offset_high);
    $display("MARGIN trigger %0s order %0s at %0d ppm: last FCS block on the wire at least %0d cycles after the trigger's last byte",
             trig_fast ? "25G" : "10G", order_fast ? "25G" : "10G", ppm, margin_low);
  end
  if (cases != 6 * pairings)
    tb_error($sformatf("%0d release cases measured, expected %0d", cases, 6 * pairings));
  $display("%0d good cases measured, %0d abortable orders of failed triggers aborted on the wire",
           cases, aborted);
endtask

// A failed trigger's abortable order is aborted at its last FCS block while a second order of
// the same session waits behind it. Template lengths 84 to 87 and 80 to 83 put the last FCS
// byte in a data block (T0 follows) and in terminate blocks T1 to T7. The small build has two
// sessions, so each case commits the length it needs to one of them, and the second trigger
// comes on line B above the expected number, so it is decided once the first packet has ended.
task automatic test_abort_gearbox();
  int lengths[8] = '{84, 85, 86, 87, 80, 81, 82, 83};
  int done = 0;
  int rates = (SERDES_W >= 80) ? 2 : 1;
  int ppm;
  start_up();
  ppm = abort_ppm();
  setup_large(8);
  for (int k = 0; k < NUM_SESSIONS && k < 8; k++)
    abort_session(k, k % NUM_ORDER_PORTS, MODE_ABORTABLE, lengths[k]);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int k = 0; k < 8; k++) trade_rule(v, k, k % NUM_SESSIONS, SIDE_BUY, 100);

  for (int fast = 0; fast < rates; fast++) begin
    int ports[$];
    order_ports(ports);
    for (int v = 0; v < NUM_VENUES; v++) ports.push_back(2 * v);
    set_rates(ports, fast);
    for (int k = 0; k < 8; k++) begin
      int session = k % NUM_SESSIONS;
      int port = NUM_FEED_PORTS + session % NUM_ORDER_PORTS;
      int first_new = tx_all[port].size();
      longint lost_before = tx_c49_lost[port];
      int n = last_block(lengths[k]);
      tb_frame failed, behind;
      ref_order first, second;
      tb_frame cut, whole;
      if (NUM_SESSIONS < 8) abort_template(session, lengths[k]);
      failed = bad_fcs(trade_packet(0, 1500, '{0}, '{instr_keys[k]}));

      if (NUM_VENUES > 1) begin
        // the model takes both frames in decision order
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
      end else begin
        int count;
        bytes_t body = trade_body(74 - BODY_START - 4, '{0}, '{instr_keys[k]}, count);
        behind = large_feed_frame(1, venue_seq[0], count, body);
        venue_seq[0] += 64'(count);
        behind.send_time = $realtime + 300ns;
        send_frame(0, failed);
        send_frame(1, behind);
        wait_frame_done(behind);
        wait_frame_done(failed);
      end
      wait_settled(200);
      first = model.all_orders[model.all_orders.size()-2];
      second = model.all_orders[model.all_orders.size()-1];

      if (first.session != session || second.session != session) begin
        tb_error($sformatf("length %0d: the model predicts orders of sessions %0d and %0d",
                           lengths[k], first.session, second.session));
        continue;
      end
      if (tx_all[port].size() != first_new + 2) begin
        tb_error($sformatf("length %0d at %0s: %0d frames on port %0d, expected 2", lengths[k],
                           fast ? "25G" : "10G", tx_all[port].size() - first_new, port));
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
      $display("ABORT %0s length %0d at %0d ppm: error block at block %0d, %0d cycles after the trigger's last byte, closed by %0s, %0d idle blocks before the next start",
               fast ? "25G" : "10G", lengths[k], ppm, cut.error_block,
               cut.end_edge - edge_after(failed.byte_time[failed.data.size()-1]),
               (cut.term_bytes == 0) ? "a T0 block" : "an idle block", whole.idles_before);
      if (tx_c49_lost[port] != lost_before)
        tb_error($sformatf("length %0d: a start block followed an error block on port %0d",
                           lengths[k], port));
      done++;
    end
  end
  if (done != 8 * rates) tb_error($sformatf("%0d of %0d abort cases ran", done, 8 * rates));
endtask

// An abortable order of session 0 waits for its release while immediate orders of session 1
// leave the same order port. Their latency is held to the target.
task automatic test_abort_mixed();
  int offsets[6] = '{0, 200, 400, 600, 800, 1000};
  int rates = (SERDES_W >= 80) ? 2 : 1;
  int ppm;
  start_up();
  ppm = abort_ppm();
  setup_large(8);
  abort_session(0, 0, MODE_ABORTABLE, 78);
  abort_session(1, 0, MODE_IMMEDIATE, 78);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);
  for (int fast = 0; fast < rates; fast++) begin
    longint low = 1000, high = -1000;
    int samples = 0;
    int target = fast ? 24 : 28;
    set_rates('{0, NUM_FEED_PORTS}, fast);
    for (int f = 0; f < 8; f++) begin
      int first_count = model.all_orders.size();
      tb_frame frame = trade_packet(0, 1500, '{offsets[0], offsets[1], offsets[2], offsets[3],
                                               offsets[4], offsets[5]},
                                    '{instr_keys[0], instr_keys[1], instr_keys[1], instr_keys[1],
                                      instr_keys[1], instr_keys[1]});
      send_frame(0, frame);
      wait_frame_done(frame);
      wait_settled(200);
      if (model.all_orders.size() != first_count + 6) begin
        tb_error($sformatf("frame %0d: the model predicts %0d orders, the case needs 6", f,
                           model.all_orders.size() - first_count));
        continue;
      end
      for (int i = 1; i < 6; i++) begin
        ref_order order = model.all_orders[first_count+i];
        longint delay;
        if (order.session != 1 || !sent_edge.exists(order.order_id)) begin
          tb_error($sformatf("frame %0d: immediate order %0d not sent", f, order.order_id));
          continue;
        end
        delay = sent_edge[order.order_id] - mark_edge_of(frame, offsets[i]);
        if (delay < low) low = delay;
        if (delay > high) high = delay;
        samples++;
      end
      if (sent_edge.exists(model.all_orders[first_count].order_id) &&
          sent_edge[model.all_orders[first_count].order_id] <
          sent_edge[model.all_orders[first_count+5].order_id])
        tb_error($sformatf("frame %0d: the abortable order left before the immediate ones", f));
    end
    $display("LATENCY %0s beside a waiting abortable order at %0d ppm: min=%0d max=%0d spread=%0d cycles over %0d orders",
             fast ? "25G" : "10G", ppm, low, high, high - low, samples);
    if (samples != 40) tb_error($sformatf("%0d latency samples, expected 40", samples));
    if (high > target)
      tb_error($sformatf("immediate latency %0d cycles above the target of %0d", high, target));
    if (high - low > 3) tb_error($sformatf("immediate latency spread %0d cycles above 3", high - low));
  end
endtask

`ifndef DZH_BUILD_SMALL
// a TBL_RISK_SESSION write with another mode, staged ahead so that only the command is late
task automatic stage_mode(input int session, input bit mode);
  risk_session_t rs = model.risk_sess[session];
  logic [255:0] entry = '0;
  entry[0] = rs.enable;
  entry[1] = rs.kill;
  entry[2] = mode;
  entry[4] = 1'(rs.port);
  entry[27:16] = 12'(rs.order_bytes);
  entry[47:32] = 16'(rs.depth);
  entry[63:48] = 16'(rs.refill);
  entry[79:64] = 16'(rs.interval);
  entry[95:80] = 16'(rs.tokens);
  for (int i = 0; i < 8; i++) reg_write(HOST_TBL_DATA0 + 16'(4 * i), entry[32*i+:32]);
endtask

task automatic issue_staged(input int table_id, input int index);
  reg_write(HOST_TBL_CMD, {16'(index), 7'd0, 1'b1, 2'd0, 6'(table_id)});
  poll(HOST_TBL_STATUS, 32'h1, 32'h0, 100, "staged table write");
endtask

// The host flips a session's mode between two triggers of one failed frame. The first order
// keeps the mode it was accepted with.
task automatic test_abort_mode_switch();
  int rounds = 0;
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_ABORTABLE, 78);
  abort_session(1, 1, MODE_IMMEDIATE, 78);
  trade_rule(0, 0, 0, SIDE_BUY, 100);
  trade_rule(0, 1, 1, SIDE_BUY, 100);
  for (int fast = 0; fast < 2; fast++) begin
    set_rates('{0, NUM_FEED_PORTS, NUM_FEED_PORTS + 1}, fast);
    for (int s = 0; s < 2; s++) begin
      bit old_mode = model.risk_sess[s].mode;
      tb_frame frame = bad_fcs(trade_packet(0, 1500, '{0, 1280}, '{instr_keys[s], instr_keys[s]}));
      ref_order first, second;
      int first_count = model.all_orders.size();
      stage_mode(s, !old_mode);
      send_frame(0, frame);
      wait (rx_current[0] == frame && rx_current_pos[0] >= 400);
      issue_staged(TBL_RISK_SESSION, s);
      if (rx_current[0] != frame || rx_current_pos[0] > BODY_START + 1280)
        tb_error($sformatf("session %0d: the mode changed after the second trigger", s));
      wait_frame_done(frame);
      if (model.all_orders.size() != first_count + 2) begin
        tb_error($sformatf("session %0d: the model predicts %0d orders, the case needs 2", s,
                           model.all_orders.size() - first_count));
        continue;
      end
      first = model.all_orders[first_count];
      second = model.all_orders[first_count+1];
      second.mode = !old_mode;
      model.risk_sess[s].mode = !old_mode;
      wait_settled(300);
      if (first.mode != old_mode) tb_error("the model changed the first order's mode");
      if (old_mode == MODE_IMMEDIATE && !sent_edge.exists(first.order_id))
        tb_error($sformatf("immediate order %0d was not sent", first.order_id));
      if (old_mode == MODE_ABORTABLE && sent_edge.exists(first.order_id) &&
          !aborted_orders.exists(first.order_id))
        tb_error($sformatf("abortable order %0d left whole", first.order_id));
      rounds++;
    end
  end
  if (rounds != 4) tb_error($sformatf("%0d of 4 mode switch rounds ran", rounds));
endtask

// A trigger frame cut by a lock loss or by rx_rst after its order is under way. The immediate
// order leaves whole or aborted and the abortable one, still waiting, is dropped. Session 2's
// 128-byte template is released about 19 cycles before the trigger ends at 10G, so rx_rst can
// cut the trigger while that order is on the wire, and the order must then be aborted there.
task automatic test_abort_cut();
  int kinds = 0;
  int cut_reset[5] = '{0, 0, 1, 1, 1};
  int cut_session[5] = '{0, 1, 0, 1, 2};
  start_up();
  setup_large(8);
  abort_session(0, 0, MODE_IMMEDIATE, 78);
  abort_session(1, 1, MODE_ABORTABLE, 78);
  abort_session(2, 1, MODE_ABORTABLE, 128);
  for (int k = 0; k < 3; k++) trade_rule(0, k, k, SIDE_BUY, 100);
  port_impaired[0] = 1;
  for (int c = 0; c < 5; c++) begin
    int s = cut_session[c];
    bit reset = cut_reset[c][0];
    tb_frame frame = trade_packet(0, 1500, '{0}, '{instr_keys[s]});
    int order_port = NUM_FEED_PORTS + model.risk_sess[s].port;
    longint starts = tx_starts[order_port];
    int first_count = model.all_orders.size();
    ref_order order;
    frame.lost = 1;
    send_frame(0, frame);

    // on the wire for sessions 0 and 2, queued for session 1
    if (s != 1) wait (tx_starts[order_port] != starts);
    else wait (rx_current[0] == frame && rx_current_pos[0] >= 300);
    if (rx_current[0] != frame) begin
      tb_error($sformatf("cut case %0d: the trigger frame ended before the cut", c));
      continue;
    end
    model.rx_frame_broken(frame, rx_current_pos[0] - 8);
    if (reset) rx_rst_cycles[0] = 8;
    else rx_bad_headers[0] = 120;
    repeat (400) @(posedge core_clk);
    poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, "port 0 link after the cut");
    wait_settled(200);
    if (model.all_orders.size() != first_count + 1) begin
      tb_error($sformatf("%0s: the model predicts %0d orders, the case needs 1",
                         reset ? "rx_rst" : "lock loss", model.all_orders.size() - first_count));
      continue;
    end
    order = model.all_orders[first_count];
    if (order.trig_good) tb_error("the model holds the cut trigger as good");
    if (s == 0 && !sent_edge.exists(order.order_id))
      tb_error($sformatf("immediate order %0d did not leave", order.order_id));
    if (s == 1 && sent_edge.exists(order.order_id))
      tb_error($sformatf("abortable order %0d of a cut trigger reached the wire", order.order_id));
    if (s == 2 && !aborted_orders.exists(order.order_id))
      tb_error($sformatf("abortable order %0d on the wire was not aborted after rx_rst",
                         order.order_id));
    $display("CUT %0s session %0d: order %0d %0s", reset ? "rx_rst" : "lock loss", s,
             order.order_id, aborted_orders.exists(order.order_id) ? "aborted on the wire" :
             sent_edge.exists(order.order_id) ? "sent whole" : "dropped");
    kinds++;
  end
  if (kinds != 5) tb_error($sformatf("%0d of 5 cut cases ran", kinds));
endtask

// A hand-made block stream on the TX word of feed port 0 shows that the monitor's receive
// process loses a frame whose start block follows an error block directly.
logic [SERDES_W-1:0] synthetic_word;
logic [57:0] synthetic_scrambler;
bit synthetic_bits[$];

function automatic void synthetic_block(logic [1:0] sync, logic [63:0] payload);
  synthetic_bits.push_back(sync[0]);
  synthetic_bits.push_back(sync[1]);
  for (int i = 0; i < 64; i++) begin
    bit scrambled = payload[i] ^ synthetic_scrambler[38] ^ synthetic_scrambler[57];
    synthetic_scrambler = {synthetic_scrambler[56:0], scrambled};
    synthetic_bits.push_back(scrambled);
  end
endfunction

function automatic void synthetic_idles(int count);
  repeat (count) synthetic_block(SYNC_CTRL, 64'h1e);
endfunction

// start, data and terminate blocks, or an error block in place of block error_at
function automatic void synthetic_frame(bytes_t data, int error_at = -1);
  byte unsigned types[8] = '{8'h87, 8'h99, 8'haa, 8'hb4, 8'hcc, 8'hd2, 8'he1, 8'hff};
  logic [63:0] error_payload = 64'h1e;
  int full = data.size() / 8;
  int rest = data.size() % 8;
  for (int j = 0; j < 8; j++) error_payload[8+7*j+:7] = 7'h1e;
  synthetic_block(SYNC_CTRL, 64'hd555555555555578);
  for (int b = 0; b < full; b++) begin
    logic [63:0] payload;
    if (b + 1 == error_at) begin
      synthetic_block(SYNC_CTRL, error_payload);
      return;
    end
    for (int j = 0; j < 8; j++) payload[8*j+:8] = data[8*b+j];
    synthetic_block(SYNC_DATA, payload);
  end
  if (full + 1 == error_at) begin
    synthetic_block(SYNC_CTRL, error_payload);
    return;
  end
  begin
    logic [63:0] payload = 64'(types[rest]);
    for (int j = 0; j < rest; j++) payload[8*(j+1)+:8] = data[8*full+j];
    synthetic_block(SYNC_CTRL, payload);
  end
endfunction

function automatic bit same_bytes(bytes_t a, bytes_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

task automatic test_abort_monitor();
  bytes_t body;
  bytes_t data;
  int first_new;
  longint lost_before;
  start_up();
  for (int i = 0; i < 61; i++) body.push_back(8'($urandom));
  data = with_fcs(body);
  synthetic_scrambler = 58'h2aaaaaaaaaaaaab;
  synthetic_idles(400);
  synthetic_frame(data);
  synthetic_idles(2);
  synthetic_frame(data, 4);
  synthetic_idles(1);
  synthetic_frame(data);
  synthetic_idles(2);
  synthetic_frame(data, 4);
  synthetic_frame(data);
  synthetic_idles(20);

  first_new = tx_all[0].size();
  lost_before = tx_c49_lost[0];
  @(posedge core_clk);
  force tx_word[0] = synthetic_word;
  while (synthetic_bits.size() >= 32) begin
    logic [31:0] bits;
    for (int i = 0; i < 32; i++) bits[i] = synthetic_bits.pop_front();
    synthetic_word <= SERDES_W'(bits);
    @(posedge core_clk);
  end
  repeat (4) @(posedge core_clk);
  release tx_word[0];
  $display("monitor: %0d frames closed, %0d lost behind an error block", tx_all[0].size() - first_new,
           tx_c49_lost[0] - lost_before);

  if (tx_all[0].size() != first_new + 4) begin
    tb_error($sformatf("monitor closed %0d frames of the hand-made stream, expected 4",
                       tx_all[0].size() - first_new));
  end else begin
    tb_frame good = tx_all[0][first_new];
    tb_frame cut = tx_all[0][first_new+1];
    tb_frame after = tx_all[0][first_new+2];
    tb_frame merged = tx_all[0][first_new+3];
    if (good.aborted || !same_bytes(good.data, data) || good.term_bytes != data.size() % 8)
      tb_error("monitor: the first frame was not taken whole");
    if (!cut.aborted || cut.error_block != 4 || cut.data.size() != 24)
      tb_error($sformatf("monitor: aborted frame with the error at block %0d after %0d bytes",
                         cut.error_block, cut.data.size()));
    if (after.aborted || !same_bytes(after.data, data) || after.idles_before != 1)
      tb_error("monitor: the frame after one idle block was not taken whole");
    if (!merged.aborted) tb_error("monitor: the frame cut by the error block was not aborted");
  end
  if (tx_c49_lost[0] != lost_before + 1 || tx_lost[0].size() == 0 ||
      !same_bytes(tx_lost[0][tx_lost[0].size()-1].data, data))
    tb_error($sformatf("monitor: %0d frames lost behind an error block, expected 1 with the frame's bytes",
                       tx_c49_lost[0] - lost_before));
endtask

`endif

// one process per test keeps each generated coroutine small
`ifdef DZH_BUILD_SMALL
string abort_names[] = '{"abort_release", "abort_gearbox", "abort_mixed"};
`else
string abort_names[] = '{"abort_release", "abort_gearbox", "abort_mixed", "abort_mode_switch",
                         "abort_cut", "abort_monitor"};
`endif
int abort_selected = -1;
bit abort_done;

function automatic bit is_abort_test(string name);
  foreach (abort_names[i]) if (abort_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_abort_test(input string name);
  foreach (abort_names[i]) if (abort_names[i] == name) abort_selected = i;
  wait (abort_done);
endtask

initial begin
  wait (abort_selected == 0);
  test_abort_release();
  abort_done = 1;
end

initial begin
  wait (abort_selected == 1);
  test_abort_gearbox();
  abort_done = 1;
end

initial begin
  wait (abort_selected == 2);
  test_abort_mixed();
  abort_done = 1;
end
`ifndef DZH_BUILD_SMALL

initial begin
  wait (abort_selected == 3);
  test_abort_mode_switch();
  abort_done = 1;
end

initial begin
  wait (abort_selected == 4);
  test_abort_cut();
  abort_done = 1;
end

initial begin
  wait (abort_selected == 5);
  test_abort_monitor();
  abort_done = 1;
end
`endif
