`ifndef DZH_BUILD_SMALL
// feed frames built in place, trades of message type 3
logic [63:0] venue_seq[NUM_VENUES];
int large_instruments = 64;
int trade_qty_cap[NUM_VENUES][int];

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

// type 5 reads its key last, type 6 first, type 7 is disabled
function automatic bytes_t late_key_message(logic [31:0] key);
  bytes_t m;
  repeat (20) m.push_back(8'($urandom));
  put_be(m, 0, 2, 20);
  m[2] = 8'd5;
  for (int i = 0; i < 4; i++) m[16+i] = key[8*i+:8];
  return m;
endfunction

function automatic bytes_t early_key_message(logic [31:0] key);
  bytes_t m;
  repeat (16) m.push_back(8'($urandom));
  put_be(m, 0, 2, 16);
  m[2] = 8'd6;
  put_be(m, 3, 4, key);
  return m;
endfunction

function automatic bytes_t large_filler_message(int length);
  bytes_t m;
  repeat (length) m.push_back(8'($urandom));
  put_be(m, 0, 2, 64'(length));
  m[2] = 8'd7;
  return m;
endfunction

// Ethernet, IPv4 and UDP to the group of a line, with the FCS
function automatic tb_frame large_feed_frame(int line, logic [63:0] seq, int count, bytes_t body);
  tb_frame frame = new();
  bytes_t f;
  int ip_length = 20 + 8 + 12 + body.size();
  repeat (42) f.push_back(8'h00);
  f[0] = 8'h01;
  f[2] = 8'h5e;
  f[3] = 8'h0a;
  f[4] = 8'h01;
  f[5] = 8'(8'h01 + line);
  f[6] = 8'h02;
  f[8] = 8'h5e;
  f[9] = 8'h10;
  f[11] = 8'h01;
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

function automatic int frame_cycles(tb_frame frame, int port);
  return (frame.data.size() + 24) / (rate_25g[port] ? 10 : 4) + 4;
endfunction

// a packet of the venue's next numbers on one line
function automatic tb_frame next_packet(int venue, int line, int count, bytes_t body);
  tb_frame frame = large_feed_frame(line, venue_seq[venue], count, body);
  venue_seq[venue] += 64'(count);
  return frame;
endfunction

task automatic wait_frame_done(input tb_frame frame);
  while (frame.byte_time.size() < frame.data.size()) @(posedge core_clk);
  repeat (2) @(posedge core_clk);
endtask

// every feed frame taken, every predicted order and host frame sent
task automatic wait_settled(input int cycles = 200);
  int idle = 0;
  int guard = 0;
  while (idle < cycles && guard < 100000) begin
    bit busy = 0;
    @(posedge core_clk);
    guard++;
    for (int p = 0; p < NUM_PORTS; p++) if (rx_queue[p].size() > 0 || tx_frames[p].size() > 0) busy = 1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      // orders of a session without a template stay in its queue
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

// risk programming with the model
task automatic adjust_tokens(input int session, input int tokens);
  logic [255:0] entry = '0;
  entry[15:0] = 16'(tokens);
  entry[16] = 1'b1;
  tbl_write(TBL_RISK_ADJUST, 32'h8000 | session, entry);
  model.adjust_session(session, 1, tokens, 0);
endtask

task automatic adjust_instrument(input int venue, input int instr, input int pos_op,
                                 input logic signed [31:0] position, input int notional_op,
                                 input logic [63:0] notional, input bit ref_set,
                                 input logic signed [31:0] ref_px, input bit profile_set,
                                 input logic [7:0] profile);
  logic [255:0] entry = '0;
  entry[31:0] = position;
  entry[95:32] = notional;
  entry[127:96] = ref_px;
  entry[135:128] = profile;
  entry[137:136] = 2'(pos_op);
  entry[139:138] = 2'(notional_op);
  entry[140] = ref_set;
  entry[141] = profile_set;
  tbl_write(TBL_RISK_ADJUST, venue * 16384 + instr, entry);
  note_risk_item(venue * 16384 + instr, entry);
  model.adjust_instr(venue, instr, pos_op, position, notional_op, notional, ref_set, ref_px,
                     profile_set, profile);
endtask

task automatic set_kill(input bit kill);
  reg_write(RISK_CTRL, {31'd0, kill});
  model.global_kill = kill;
endtask

task automatic rewrite_risk_session(input int session, input bit enable, input bit kill);
  risk_session_t rs = model.risk_sess[session];
  rs.enable = enable;
  rs.kill = kill;
  prog_risk_session(session, rs);
endtask

// a rule per instrument that fires on every trade and takes its price and quantity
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

// both venues with the trade types, instruments, filters and the scoreboard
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

// risk state read back against the model
task automatic check_risk_state(input int instruments);
  logic [255:0] entry;
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < instruments; i++) begin
    risk_instr_t state = model.get_risk(v, i);
    tbl_read(TBL_RISK_INSTR, v * 16384 + i, entry);
    if (entry[31:0] !== state.position || entry[95:32] !== state.notional ||
        entry[127:96] !== state.ref_px || entry[135:128] !== state.profile)
      tb_error($sformatf(
               "venue %0d instrument %0d: position %0d notional %0d ref %0d profile %0d, expected %0d %0d %0d %0d",
               v,
               i,
               $signed(entry[31:0]),
               entry[95:32],
               $signed(entry[127:96]),
               entry[135:128],
               state.position,
               state.notional,
               state.ref_px,
               state.profile
               ));
  end
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    risk_session_t rs;
    avoid_refills(100);
    model.apply_refill(s);
    rs = model.risk_sess[s];
    tbl_read(TBL_RISK_SESSION, s, entry);
    if (entry[0] !== rs.enable || entry[1] !== rs.kill || entry[2] !== rs.mode ||
        entry[4] !== 1'(rs.port) || entry[27:16] !== 12'(rs.order_bytes) ||
        entry[47:32] !== 16'(rs.depth) || entry[95:80] !== 16'(rs.tokens) ||
        entry[115:96] !== 20'd0 || entry[118:116] !== 3'd4)
      tb_error($sformatf(
               "risk session %0d: entry %h, expected enable %0d kill %0d mode %0d port %0d bytes %0d depth %0d tokens %0d, nothing pending, queue room 4",
               s,
               entry[127:0],
               rs.enable,
               rs.kill,
               rs.mode,
               rs.port,
               rs.order_bytes,
               rs.depth,
               rs.tokens
               ));
  end
endtask

// an RST from the exchange closes the session on its order port
task automatic send_peer_reset(input int session);
  session_t sess = model.sessions[session];
  bytes_t d;
  logic [31:0] pseudo;
  logic [31:0] peer_seq = $urandom;
  tb_frame frame;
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
  put_be(d, 38, 4, 64'(peer_seq));
  put_be(d, 42, 4, model.snd_nxt[session]);
  d[46] = 8'h50;
  d[47] = 8'h04;
  pseudo = 32'(ones_sum(d, 26, 8)) + 32'd6 + 32'd20;
  put_be(d, 50, 2, 64'(~ones_sum(d, 34, 20, pseudo)));
  while (d.size() < 60) d.push_back(8'h00);
  frame = make_frame(with_fcs(d));
  send_frame(NUM_FEED_PORTS + sess.port, frame);
  wait_frame_done(frame);
  repeat (20) @(posedge core_clk);
  model.session_closed(session, peer_seq, 8'h04);
endtask

// the host writes the session entry again, going on from the last sequence number sent
task automatic reopen_session(input int session);
  session_t sess = model.sessions[session];
  sess.iss = model.snd_nxt[session];
  prog_session(session, sess);
  model.session_reload(session);
  foreach (peer_sessions[i])
  if (peer_sessions[i].local_port == sess.local_port &&
        peer_sessions[i].local_ip == sess.local_ip) begin
    peer_sessions[i].next_seq   = sess.iss;
    peer_sessions[i].right_edge = sess.iss + sess.peer_wnd;
  end
endtask

task automatic cover_rejects(input int reasons[$]);
  foreach (reasons[i])
  if (model.reject_count[reasons[i]] == 0)
    tb_error($sformatf("no decision was rejected with reason %0d", reasons[i]));
endtask

// The refill groups of the bucket sessions are known only to within a few cycles, so nothing that
// reads or changes tokens is placed within the margin of one.
task automatic avoid_refills(input int window);
  bit near = 1;
  while (near) begin
    near = 0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      longint next = model.next_refill(s);
      longint period = longint'(model.risk_sess[s].interval) + 1;
      if (model.risk_sess[s].refill != 0 &&
          (next - model.now < longint'(window) || model.now - (next - period) < 24))
        near = 1;
    end
    if (near) repeat (8) @(posedge core_clk);
  end
endtask

// Order port o loses its link until order_port_up, so its sessions are rejected with REJ_LINK.
// The reset is held until then, because a link that came back on its own while the model still
// counts it down would turn a predicted REJ_LINK into a later check.
task automatic order_port_down(input int o);
  int port = NUM_FEED_PORTS + o;
  rx_rst_cycles[port] = 1000000;
  wait (rx_rst[port] === 1'b1);
  repeat (50) @(posedge core_clk);
  model.port_down[o] = 1;
  port_impaired[port] = 1;
endtask

task automatic order_port_up(input int o);
  int port = NUM_FEED_PORTS + o;
  rx_rst_cycles[port] = 0;
  wait (rx_rst[port] === 1'b0);
  poll(port_addr(8'(port), PCS_RX_STATUS), 32'h10, 32'h10, 400, "order port link after rx_rst");
  repeat (20) @(posedge core_clk);
  model.port_down[o] = 0;
endtask

task automatic release_host_hold(input int session);
  reg_write(RISK_HOST_RELEASE, 32'h1 << session);
  model.host_release(session);
endtask

function automatic limit_t random_limit();
  limit_t limit = wide_limit();
  limit.max_long = $urandom_range(800, 50);
  limit.max_short = $urandom_range(800, 50);
  limit.max_qty = $urandom_range(300, 40);
  limit.max_notional = 64'($urandom_range(5000000, 500000));
  limit.collar = $urandom_range(3000, 100);
  return limit;
endfunction

// Random trading on both venues. Frames of the two venues alternate with room between them,
// so the model's frame-end order is the trigger order. Host actions come between frames, and
// before each frame the queue and log room of the model are set to what the orders still held
// take.
localparam int BLOCKED_SESSION = 4;

task automatic test_large_random();
  int slots;
  int host_actions = 0;
  int frames_sent = 0;
  int gap_packets = 0;
  int undo_slot = -1;
  int undo_action, undo_session;
  int commit_slot, stall_slot;
  bit log_stalled = 0;
  bit hold_down;
  int bucket_sessions[2] = '{1, 6};
  int rule_session[NUM_VENUES][$];
  int forced_actions[$];
  start_up();
  if (!$value$plusargs("slots=%d", slots)) slots = 500;
  commit_slot = slots / 5;
  stall_slot = 2 * slots / 3;
  peer_ack_enable = 0;
  model.check_window = 1;
  model.check_rooms = 1;
  setup_large(large_instruments);

  // Sessions of both modes on both ports, some with small windows, few tokens or a refilling
  // bucket. One session has no committed template, so its orders stay queued until it has one.
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    int window = (s % 4 == 3) ? 24 * $urandom_range(20, 8) + $urandom_range(23) : 1000000;
    int tokens = (s % 3 == 1) ? $urandom_range(60, 10) : 65535;
    setup_session(s, s % NUM_ORDER_PORTS, (s / 2) % 2 ? MODE_ABORTABLE : MODE_IMMEDIATE,
                  window, 5, tokens, s != BLOCKED_SESSION);
  end
  foreach (bucket_sessions[i]) begin
    int s = bucket_sessions[i];
    risk_session_t rs = model.risk_sess[s];
    rs.depth = $urandom_range(6, 2);
    rs.tokens = rs.depth;
    rs.refill = $urandom_range(2, 1);
    rs.interval = $urandom_range(2500, 1200);
    prog_risk_session(s, rs);
  end

  // limit profiles, instrument state and one rule per instrument
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int profile = 1; profile < 4; profile++) prog_limit(v, profile, random_limit());
    for (int i = 0; i < large_instruments; i++) begin
      risk_instr_t state;
      int session;
      state.position = $urandom_range(600) - 300;
      state.notional = 64'($urandom_range(1000000));
      state.ref_px = 10000;
      state.profile = 8'($urandom_range(3));
      prog_risk_instr(v, i, state);
      session = $urandom_range(NUM_SESSIONS - 1);
      trade_rule(v, i, session, 1'($urandom_range(1)), $urandom_range(500, 1));
      rule_session[v].push_back(session);
    end

    // instrument 0 buys at its long limit and instrument 1 sells at its short limit
    begin
      limit_t limit = wide_limit();
      risk_instr_t state = '{position: 100, notional: 0, ref_px: 10000, profile: 4};
      limit.max_long = 100;
      limit.max_short = 100;
      limit.max_qty = 300;
      prog_limit(v, 4, limit);
      prog_risk_instr(v, 0, state);
      state.position = -100;
      prog_risk_instr(v, 1, state);
      trade_rule(v, 0, 0, SIDE_BUY, 500);
      trade_rule(v, 1, 2, SIDE_SELL, 500);
      rule_session[v][0] = 0;
      rule_session[v][1] = 2;
    end
  end

  // session 5 starts disabled
  rewrite_risk_session(5, 0, 0);
  undo_slot = 40;
  undo_action = 6;
  undo_session = 5;

  for (int slot = 0; slot < slots; slot++) begin
    int venue = slot % NUM_VENUES;
    int kind = $urandom_range(99);
    int forced = 0;
    if (slot == slots / 5) forced_actions.push_back(8);
    if (slot == slots / 4) forced_actions.push_back(4);
    if (slot == slots / 2) forced_actions.push_back(5);
    if (slot == 3 * slots / 4) forced_actions.push_back(7);

    // kill switches, disabled sessions, closed sessions and a lost link last a few frames
    // While no decision has been rejected with REJ_SESSION_DOWN, a session closed by the
    // exchange stays down for up to 20 further slots, because a short closure can pass without
    // a trade for it.
    // A killed session is held the same way until a decision has been rejected with
    // REJ_SESSION_KILL.
    hold_down = (undo_action == 7 && model.reject_count[REJ_SESSION_DOWN] == 0 ||
                 undo_action == 5 && model.reject_count[REJ_SESSION_KILL] == 0) &&
        slot < undo_slot + 20;
    if (undo_slot >= 0 && slot >= undo_slot && !hold_down) begin
      wait_settled(20);
      avoid_refills(300);
      case (undo_action)
        4: set_kill(0);
        5: rewrite_risk_session(undo_session, model.risk_sess[undo_session].enable, 0);
        6: rewrite_risk_session(undo_session, 1, model.risk_sess[undo_session].kill);
        8: order_port_up(undo_session);
        default: reopen_session(undo_session);
      endcase
      undo_slot = -1;
      repeat (40) @(posedge core_clk);
    end

    // the blocked session gets its template, and later the log stream stalls for a while
    // The trigger of a queued order must still be among the last 64 verdicts of its port when
    // the order starts, or the order is aborted on the wire.
    if (slot == commit_slot) begin
      wait_settled(20);
      foreach (model.orders[BLOCKED_SESSION][i]) begin
        ref_order order = model.orders[BLOCKED_SESSION][i];
        if (model.frame_ids[order.trig_port] - 1 - order.trig_frame > 60)
          tb_error($sformatf("order %0d waited for its template past the verdict history",
                             order.order_id));
      end
      model.templates[BLOCKED_SESSION] = model.shadow[BLOCKED_SESSION];
      commit_template(BLOCKED_SESSION);
      wait_settled(100);
    end
    if (slot == stall_slot) begin
      wait_settled(100);
      repeat (200) @(posedge core_clk);
      model.settle_rooms(1);
      u_log.stall_percent = 100;
      log_stalled = 1;
    end
    // keep the stall until the log has refused a few decisions, because how soon the 16
    // reservations run out depends on how many sessions still pass the other checks
    if (log_stalled && (model.reject_count[REJ_LOG] >= 4 || slot == stall_slot + 150)) begin
      u_log.stall_percent = 30;
      log_stalled = 0;
      repeat (400) @(posedge core_clk);
    end

    // host actions between frames
    if (undo_slot < 0 && forced_actions.size() > 0) forced = forced_actions.pop_front();
    if (kind < 10 || forced != 0) begin
      int s = $urandom_range(NUM_SESSIONS - 1);
      int action = (forced != 0) ? forced : $urandom_range(8);
      if (action >= 4 && undo_slot >= 0) action = 0;
      if (slot < commit_slot && s == BLOCKED_SESSION && (action <= 1 || action == 7))
        s = BLOCKED_SESSION + 1;
      if (action == 8) s = $urandom_range(NUM_ORDER_PORTS - 1);
      if (action >= 4) begin
        undo_slot = slot + ((forced != 0) ? 10 : $urandom_range(6, 2));
        undo_action = action;
        undo_session = s;
      end
      wait_settled(20);
      avoid_refills(300);
      host_actions++;
      case (action)
        0, 1: begin
          if (model.host_held[s] && $urandom_range(1)) release_host_hold(s);
          send_host_frame(s, $urandom_range(180, 1));
        end
        2: adjust_tokens(s, $urandom_range(30));
        3:
        if ($urandom_range(3) == 0) begin
          prog_limit(venue, $urandom_range(3, 1), random_limit());
        end else begin
          adjust_instrument(
              venue, $urandom_range(large_instruments - 1), $urandom_range(2),
              $urandom_range(800) - 400, $urandom_range(2), 64'($urandom_range(500000)),
              1'($urandom_range(1)), 10000 + $urandom_range(400) - 200, 1'($urandom_range(1)),
              8'($urandom_range(3)));
        end
        4: set_kill(1);
        5: rewrite_risk_session(s, model.risk_sess[s].enable, 1);
        6: rewrite_risk_session(s, 0, model.risk_sess[s].kill);
        7: send_peer_reset(s);
        default: begin
          undo_slot = slot + 12;
          order_port_down(s);
        end
      endcase
      repeat (40) @(posedge core_clk);
      continue;
    end

    // one to four trades, sometimes after a gap that line B closes
    begin
      bytes_t body;
      int count = $urandom_range(4, 1);
      tb_frame frame, copy;
      int down_instr = -1;
      int candidates[$];

      // a trade for the closed or killed session until it has seen a reject
      if (undo_slot >= 0 && (undo_action == 7 && model.session_down[undo_session] &&
                             model.reject_count[REJ_SESSION_DOWN] == 0 ||
                             undo_action == 5 && model.risk_sess[undo_session].kill &&
                             model.reject_count[REJ_SESSION_KILL] == 0)) begin
        candidates = rule_session[venue].find_index(x) with (x == undo_session);
        if (candidates.size() > 0) down_instr = candidates[$urandom_range(candidates.size() - 1)];
      end

      for (int m = 0; m < count; m++) begin
        int instr = (m == 0 && down_instr >= 0) ? down_instr :
            $urandom_range(large_instruments - 1);
        logic [31:0] qty = $urandom_range(19) == 0 ? 0 :
            $urandom_range(9) == 0 ? $urandom_range(600, 200) : $urandom_range(60, 1);
        logic signed [31:0] price = $urandom_range(9) == 0 ? 10000 + $urandom_range(7000) - 3500 :
            10000 + $urandom_range(400) - 200;
        bytes_t msg = large_trade_message(instr_keys[instr], price, qty);
        foreach (msg[b]) body.push_back(msg[b]);
      end
      if (kind < 18) begin
        venue_seq[venue] += 64'($urandom_range(5, 1));
        gap_packets++;
      end
      model.settle_rooms(!log_stalled);
      avoid_refills(kind < 18 ? 300 : 160);
      frame = next_packet(venue, 0, count, body);
      send_frame(2 * venue, frame);
      frames_sent++;
      if (kind < 18) begin
        wait_frame_done(frame);
        repeat (20) @(posedge core_clk);
        copy = large_feed_frame(1, venue_seq[venue] - 64'(count), count, body);
        send_frame(2 * venue + 1, copy);
        wait_frame_done(copy);
      end else begin
        wait_frame_done(frame);
      end
      repeat ($urandom_range(260, 200)) @(posedge core_clk);
    end
  end

  wait_settled(500);
  peer_ack_enable = 1;
  if (undo_slot >= 0 && undo_action == 8) order_port_up(undo_session);
  for (int s = 0; s < NUM_SESSIONS; s++)
    if (model.session_down[s]) reopen_session(s);
  if (model.global_kill) set_kill(0);
  check_risk_state(large_instruments);
  cover_rejects('{REJ_GLOBAL_KILL, REJ_SESSION_OFF, REJ_SESSION_KILL, REJ_SESSION_DOWN, REJ_LINK,
                  REJ_QTY, REJ_COLLAR, REJ_LONG, REJ_SHORT, REJ_NOTIONAL, REJ_TOKENS, REJ_WINDOW,
                  REJ_QUEUE, REJ_LOG});
  if (host_frames_refused == 0) tb_error("no host frame was refused");
  if (model.gaps[0] == 0 || model.gaps[1] == 0) tb_error("a venue saw no gap");
  $display("%0d feed frames, %0d gap packets, %0d host actions, %0d host frames refused",
           frames_sent, gap_packets, host_actions, host_frames_refused);
endtask

// pairs of decisions on one instrument, only the first fits MAX_LONG
task automatic same_instrument_pairs(input int venue, input int port, input int first,
                                     input int pairs, ref int spacing[3]);
  for (int k = 0; k < pairs; k++) begin
    int instr = first + k;
    bytes_t body;
    bytes_t late = late_key_message(instr_keys[instr]);
    bytes_t early = early_key_message(instr_keys[instr]);
    int lead = 0;
    int count = 2;
    int late_end, early_end;
    longint late_edge, early_edge;
    tb_frame frame;
    for (int f = 0; f < k % 3; f++) begin
      bytes_t fill = large_filler_message(3 + (k + f) % 8);
      foreach (fill[b]) body.push_back(fill[b]);
      lead += fill.size();
      count++;
    end
    foreach (late[b]) body.push_back(late[b]);
    foreach (early[b]) body.push_back(early[b]);
    late_end = 54 + lead + 19;
    early_end = 54 + lead + 20 + 6;
    frame = next_packet(venue, port % 2, count, body);
    send_frame(port, frame);
    wait_frame_done(frame);
    late_edge  = edge_after(frame.byte_time[late_end]);
    early_edge = edge_after(frame.byte_time[early_end]);
    spacing[(early_edge - late_edge > 2) ? 2 : early_edge - late_edge]++;
    repeat (150) @(posedge core_clk);
  end
endtask

task automatic test_large_same_instrument();
  limit_t limit = wide_limit();
  int spacing_10g[3] = '{0, 0, 0};
  int spacing_25g[3] = '{0, 0, 0};
  int pairs = 24;
  start_up();
  setup_large(2 * pairs);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_ABORTABLE);
  limit.max_long = 15;
  for (int v = 0; v < NUM_VENUES; v++) begin
    prog_limit(v, 1, limit);
    for (int i = 0; i < 2 * pairs; i++) begin
      risk_instr_t state = '{default: 0};
      rule_t rule = empty_rule();
      state.profile = 1;
      prog_risk_instr(v, i, state);
      rule.enable = 1;
      rule.type_mask = (32'h1 << 5) | (32'h1 << 6);
      rule.session = i % 2;
      rule.price_src = 8;
      rule.qty = 10;
      prog_rule(v, i, rule);
      prog_book(
          v, i,
          '{bid_px: 1000 + i, bid_qty: 5, ask_px: 1010, ask_qty: 5, last_px: 0, last_qty: 0});
    end
  end

  // venue 0 at 10G, venue 1 on a 25G feed port where both keys can share one word
  set_port_rate(2, 1);
  wait_links();
  same_instrument_pairs(0, 0, 0, pairs, spacing_10g);
  same_instrument_pairs(1, 2, pairs, pairs, spacing_25g);
  wait_settled(300);
  $display("10G pairs by decision spacing: same cycle %0d, next cycle %0d, later %0d",
           spacing_10g[0], spacing_10g[1], spacing_10g[2]);
  $display("25G pairs by decision spacing: same cycle %0d, next cycle %0d, later %0d",
           spacing_25g[0], spacing_25g[1], spacing_25g[2]);
  if (spacing_10g[1] == 0) tb_error("no 10G pair in consecutive cycles");
  if (spacing_25g[0] == 0) tb_error("no 25G pair in one cycle");
  if (model.reject_count[REJ_LONG] != 2 * pairs)
    tb_error($sformatf(
             "model predicts %0d REJ_LONG, the case needs %0d",
             model.reject_count[REJ_LONG],
             2 * pairs
             ));
  check_risk_state(2 * pairs);
endtask

// phase of each port's rx_clk within the core period
realtime rx_phase[NUM_PORTS];

task automatic measure_phases();
  for (int p = 0; p < NUM_PORTS; p++) begin
    @(posedge core_clk);
    @(posedge rx_clk[p]);
    rx_phase[p] = $realtime - edge_times[16'(core_edge-1)];
  end
endtask

function automatic realtime phase_distance(int a, int b);
  realtime d = rx_phase[a] - rx_phase[b];
  if (d < 0) d = -d;
  return (d > CORE_HALF) ? CORE_PERIOD - d : d;
endfunction

// Two venues decide on one session with one token left. The frames skip the model until both
// have ended, then reach it in decision order with venue 0 first in a tie.
task automatic test_large_two_venues();
  int pairs;
  int port0 = 0, port1 = 2;
  int outcome[3] = '{0, 0, 0};
  start_up();
  if (!$value$plusargs("pairs=%d", pairs)) pairs = 40;
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_IMMEDIATE, 1000000, 5, 0);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < 8; i++) trade_rule(v, i, 1, SIDE_BUY, 100);

  // the closest pair of lines, so both see the same clock crossing
  measure_phases();
  for (int a = 0; a < 2; a++)
  for (int b = 2; b < 4; b++) if (phase_distance(a, b) < phase_distance(port0, port1)) begin
    port0 = a;
    port1 = b;
  end
  $display("ports %0d and %0d, rx_clk phases %0.0f and %0.0f ps", port0, port1, rx_phase[port0],
           rx_phase[port1]);

  for (int k = 0; k < pairs; k++) begin
    int instr = k % 8;
    bytes_t body = large_trade_message(instr_keys[instr], 10000 + k, 1 + k % 5);
    tb_frame first, second;
    longint edge0, edge1;
    int index = 54 + 14;
    adjust_tokens(1, 1);
    repeat (20) @(posedge core_clk);
    first = next_packet(0, port0 % 2, 1, body);
    second = next_packet(1, port1 % 2, 1, body);
    first.lost = 1;
    second.lost = 1;
    second.send_time = $realtime + real'($urandom_range(2 * 3103));
    send_frame(port0, first);
    send_frame(port1, second);
    wait_frame_done(first);
    wait_frame_done(second);
    edge0 = edge_after(first.byte_time[index]);
    edge1 = edge_after(second.byte_time[index]);
    outcome[(edge1 > edge0) ? 0 : (edge1 == edge0) ? 1 : 2]++;
    if (edge0 <= edge1) begin
      model.rx_frame(first);
      model.rx_frame(second);
    end else begin
      model.rx_frame(second);
      model.rx_frame(first);
    end
    wait_settled(100);
  end
  $display("venue 1 trigger later %0d, same cycle %0d, earlier %0d", outcome[0], outcome[1],
           outcome[2]);
  if (outcome[1] == 0) tb_error("no pair decided in one cycle");
  if (model.reject_count[REJ_TOKENS] != pairs)
    tb_error($sformatf("model predicts %0d REJ_TOKENS for %0d pairs", model.reject_count[REJ_TOKENS],
                       pairs));
  check_risk_state(8);
endtask

// a few trades on the chosen venues in turn, until stopped
bit burst_stop;
tb_frame burst_last;

task automatic trade_burst(input int frames, input int instruments, input int venues = 3);
  burst_stop = 0;
  for (int n = 0; n < frames && !burst_stop; n++) begin
    int venue = (venues == 3) ? n % NUM_VENUES : venues - 1;
    bytes_t body;
    int count = $urandom_range(3, 1);
    tb_frame frame;
    for (int m = 0; m < count; m++) begin
      bytes_t msg = large_trade_message(instr_keys[$urandom_range(instruments - 1)],
                                  10000 + $urandom_range(100), $urandom_range(20, 1));
      foreach (msg[b]) body.push_back(msg[b]);
    end
    frame = next_packet(venue, 0, count, body);
    send_frame(2 * venue, frame);
    burst_last = frame;
    wait_frame_done(frame);
    repeat ($urandom_range(200, 150)) @(posedge core_clk);
  end
endtask

task automatic setup_reset_trading();
  setup_large(16);
  for (int s = 0; s < NUM_SESSIONS; s++)
    setup_session(s, s % NUM_ORDER_PORTS, s % 4 == 3 ? MODE_ABORTABLE : MODE_IMMEDIATE);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < 16; i++) trade_rule(v, i, i % NUM_SESSIONS, 1'(i / 8), 50);
endtask

// a feed frame of one trade on a line of a venue, numbered by the test
function automatic tb_frame single_trade(int venue, int line, int instr);
  return next_packet(venue, line, 1,
                     large_trade_message(instr_keys[instr], 10000 + $urandom_range(50),
                                         $urandom_range(9, 1)));
endfunction

// The handshakes of an AXI4-Lite write and read and the first beat of a host frame offered in
// the cycle before edge release_edge must all happen at that edge.
task automatic check_first_edge(input longint release_edge, input logic [1:0] wresp,
                                input logic [1:0] rresp, input string what);
  if (u_axil.aw_edge != release_edge || u_axil.w_edge != release_edge ||
      u_axil.ar_edge != release_edge || u_txi.first_edge != release_edge)
    tb_error($sformatf(
             "%s: first cycle after the reset is edge %0d, AW taken at %0d, W %0d, AR %0d, TX injection %0d",
             what,
             release_edge,
             u_axil.aw_edge,
             u_axil.w_edge,
             u_axil.ar_edge,
             u_txi.first_edge
             ));
  if (wresp != 0 || rresp != 0)
    tb_error($sformatf("%s: bresp %0d rresp %0d after the reset", what, wresp, rresp));
endtask

// a frame that no parse stage takes, so it goes to the slow path
function automatic tb_frame slow_path_frame();
  bytes_t d;
  repeat (60) d.push_back(8'($urandom));
  put_be(d, 0, 6, 48'h0200000000fe);
  put_be(d, 6, 6, 48'h020000000001);
  put_be(d, 12, 2, 16'h88b5);
  return make_frame(with_fcs(d));
endfunction

// After an rx_rst, an AXI4-Lite write, a read of the port's status (no link yet), a session host
// frame and a frame on every line port are offered in the first core cycle after the reset ends.
// Line A of each venue gets a trade and line B a slow-path frame, because a copy sent at the same
// time would race line A to the decision. The frame on the reset port reaches it before lock and
// is lost, and there a slow-path frame replaces the trade so that the venue's expected number
// stays where the test restarts it.
task automatic offer_after_rx_reset(input int port, input int session, input logic [31:0] scratch);
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  tb_frame frames[NUM_PORTS];
  for (int v = 0; v < NUM_VENUES; v++) begin
    frames[2*v] = (port / 2 == v) ? slow_path_frame() : single_trade(v, 0, $urandom_range(15));
    frames[2*v+1] = slow_path_frame();
  end
  for (int o = 0; o < NUM_ORDER_PORTS; o++) frames[NUM_FEED_PORTS+o] = slow_path_frame();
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

// core_rst alone while both venues trade; every interface is offered in the first cycle after it
task automatic test_large_core_reset();
  logic [1:0] wresp, rresp;
  logic [31:0] data;
  longint release_edge;
  bytes_t record, raw;
  logic [63:0] header = '0;
  tb_frame offered[NUM_PORTS];
  start_up();
  setup_reset_trading();
  fork
    trade_burst(40, 16);
  join_none
  repeat (1500) @(posedge core_clk);

  // the reset comes while the last frame is on the wire and its orders may be leaving
  while (burst_last == null || burst_last.byte_time.size() == 0 ||
         burst_last.byte_time.size() + 20 > burst_last.data.size())
    @(posedge core_clk);
  burst_stop = 1;
  check_tx_frames = 0;
  core_rst <= 1;
  repeat (30) @(posedge core_clk);

  // The block forgets everything, and so does the scoreboard. Frames on the wire at the reset
  // are discarded by the RX FIFOs.
  for (int p = 0; p < NUM_PORTS; p++) begin
    rx_queue[p].delete();
    tx_frames[p].delete();
    if (rx_current[p] != null) rx_current[p].lost = 1;
  end
  peer_sessions.delete();
  session_port_base += 100;
  model = new();
  restart_scoreboard();

  // A raw host frame on feed port 0, a write, a read and a frame on every line port, all offered
  // while core_rst is high. The line frames start before the RX FIFOs have restarted, so they are
  // dropped whole, and the frames sent a little later go to the slow path because every table is
  // cleared.
  repeat (60) raw.push_back(8'($urandom));
  header[2:0] = 3'd0;
  for (int i = 0; i < 8; i++) record.push_back(header[8*i+:8]);
  foreach (raw[i]) record.push_back(raw[i]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    offered[p] = slow_path_frame();
    offered[p].lost = 1;
  end
  u_txi.stall_percent = 0;
  u_axil.max_delay = 0;
  fork
    u_axil.write(HOST_SCRATCH, 32'hc0de0002, wresp, 1);
    u_axil.read(HOST_ID, data, rresp, 1);
    u_txi.send(record, 1);
    begin
      @(posedge core_clk);
      core_rst <= 0;
      @(posedge core_clk);
      release_edge = longint'(core_edge);
      time_reset(release_edge);
      for (int p = 0; p < NUM_PORTS; p++) begin
        offered[p].send_time = $realtime;
        send_frame(p, offered[p]);
      end
    end
  join
  check_first_edge(release_edge, wresp, rresp, "core_rst");
  reg_expect(HOST_SCRATCH, 32'hc0de0002, "scratch written in the first cycle after reset");
  u_txi.stall_percent = 20;
  u_axil.max_delay = 3;
  raw_frames_offered = 1;
  port_host_sent[0] = 1;
  repeat (100) @(posedge core_clk);
  for (int p = 0; p < NUM_PORTS; p++) send_frame(p, slow_path_frame());

  // The TX monitor relocks only after 64 blocks, so it misses the first raw frame. The port's
  // frame counter shows it left, and a second raw frame is checked on the wire.
  repeat (400) @(posedge core_clk);
  reg_expect(port_addr(0, PCS_TX_FRAMES), 1, "frames sent on feed port 0 after reset");
  raw.delete();
  repeat (60) raw.push_back(8'($urandom));
  record = record[0:7];
  foreach (raw[i]) record.push_back(raw[i]);
  tx_peer[0].delete();
  u_txi.send(record);
  raw_frames_offered++;
  port_host_sent[0]++;
  repeat (200) @(posedge core_clk);
  if (tx_peer[0].size() != 1 || !same_frame(tx_peer[0][0].data, raw))
    tb_error($sformatf("feed port 0 sent %0d frames, expected the second raw host frame",
                       tx_peer[0].size()));
  for (int p = 0; p < NUM_PORTS; p++) tx_frames[p].delete();
  for (int p = 0; p < NUM_PORTS; p++)
    reg_expect(port_addr(8'(p), PCS_RX_STATUS), 32'h1, "lock kept through core_rst", 32'h1);

  // a fresh start with both venues
  wait_init();
  check_tx_frames = 1;
  setup_reset_trading();
  trade_burst(30, 16);
  wait_settled(300);
  check_risk_state(16);
endtask

// rx_rst of a feed port while both venues trade, with every interface offered as it ends
task automatic test_large_feed_reset();
  tb_frame long_frame;
  bytes_t body;
  logic [31:0] cuts;
  start_up();
  setup_reset_trading();
  trade_burst(10, 16);

  // venue 1 line A is reset in the middle of a long frame of disabled messages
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
  offer_after_rx_reset(2, 0, 32'hc0de0003);
  poll(port_addr(2, PCS_RX_STATUS), 32'h10, 32'h10, 300, "port 2 link after rx_rst");
  wait_settled(200);

  // the host restarts venue 1 after the cut packet and the lost frame
  feed_start(1, venue_seq[1]);
  trade_burst(20, 16);
  wait_settled(300);
  reg_read(port_addr(2, MAC_RX_CUT), cuts);
  if (cuts != 1) tb_error($sformatf("%0d frames cut on port 2, expected 1", cuts));
  check_risk_state(16);

  // The cut packet shows a number of messages that depends on when the reset lands, so feed
  // counters and events are not compared. Slow-path frames and reject records are.
  check_rejects();
  check_slow_path();
  finish_counters = 0;
endtask

// rx_rst of order port 1 takes its link down, so its sessions are rejected with REJ_LINK
task automatic test_large_order_reset();
  int port = NUM_FEED_PORTS + 1;
  start_up();
  setup_reset_trading();
  trade_burst(10, 16);
  wait_settled(100);

  rx_rst_cycles[port] = 4000;
  wait (rx_rst[port] === 1'b1);
  repeat (50) @(posedge core_clk);
  model.port_down[1] = 1;
  port_impaired[port] = 1;
  trade_burst(12, 16);
  wait_settled(100);
  offer_after_rx_reset(port, 0, 32'hc0de0004);
  poll(port_addr(8'(port), PCS_RX_STATUS), 32'h10, 32'h10, 300, "order port 1 link after rx_rst");
  repeat (20) @(posedge core_clk);
  model.port_down[1] = 0;
  trade_burst(12, 16);
  wait_settled(300);
  if (model.reject_count[REJ_LINK] == 0) tb_error("no decision was rejected with REJ_LINK");
  check_risk_state(16);
endtask

// One trade on each venue at nearly the same time. The frames skip the model
// until both have ended and then reach it in decision order, venue 0 first in a tie. Returns 0
// when venue 1 decided later, 1 in the same cycle and 2 earlier.
task automatic venue_pair(input int instr0, input int instr1, input int port0, input int port1,
                          output int outcome);
  tb_frame first = next_packet(0, port0 % 2, 1,
                               large_trade_message(instr_keys[instr0], 10000, 1 + instr0 % 5));
  tb_frame second = next_packet(1, port1 % 2, 1,
                                large_trade_message(instr_keys[instr1], 10000, 1 + instr1 % 5));
  longint edge0, edge1;
  int index = 54 + 14;
  first.lost = 1;
  second.lost = 1;
  second.send_time = $realtime + real'($urandom_range(2 * 3103));
  send_frame(port0, first);
  send_frame(port1, second);
  wait_frame_done(first);
  wait_frame_done(second);
  edge0 = edge_after(first.byte_time[index]);
  edge1 = edge_after(second.byte_time[index]);
  outcome = (edge1 > edge0) ? 0 : (edge1 == edge0) ? 1 : 2;
  if (edge0 <= edge1) begin
    model.rx_frame(first);
    model.rx_frame(second);
  end else begin
    model.rx_frame(second);
    model.rx_frame(first);
  end
endtask

// a line of each venue, the pair whose rx_clk phases are closest
task automatic closest_lines(output int port0, output int port1);
  measure_phases();
  port0 = 0;
  port1 = 2;
  for (int a = 0; a < 2; a++)
  for (int b = 2; b < 4; b++)
  if (phase_distance(a, b) < phase_distance(port0, port1)) begin
    port0 = a;
    port1 = b;
  end
endtask

// The token bucket, the send window and the kill switch are reached while both venues trigger on
// the same sessions. Session 0 refills 2 tokens every 400 cycles up to 3, session 1 has a window
// of nine orders and no acknowledgement, and the kill switch is set between two pairs.
task automatic test_large_limits();
  risk_session_t rs;
  int rounds = 80;
  int window_orders = 9;
  int port0, port1;
  int outcome[3] = '{0, 0, 0};
  int result;
  start_up();
  peer_ack_enable = 0;
  model.check_window = 1;
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE);
  setup_session(1, 1, MODE_ABORTABLE, 24 * window_orders + 10, 0);
  rs = model.risk_sess[0];
  rs.depth = 3;
  rs.refill = 2;
  rs.interval = 399;
  rs.tokens = 3;
  prog_risk_session(0, rs);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < 8; i++) trade_rule(v, i, i % 2, SIDE_BUY, 1 + i % 5);
  closest_lines(port0, port1);

  // both venues on the bucket session in even rounds and on the window session in odd ones
  for (int n = 0; n < rounds; n++) begin
    avoid_refills(200);
    venue_pair((2 * n + n % 2) % 8, (2 * n + 2 + n % 2) % 8, port0, port1, result);
    outcome[result]++;
    repeat ($urandom_range(60, 20)) @(posedge core_clk);
  end
  wait_settled(200);

  // the kill switch comes between two pairs and is cleared four pairs later
  rs = model.risk_sess[0];
  rs.depth = 65535;
  rs.refill = 0;
  rs.tokens = 65535;
  prog_risk_session(0, rs);
  for (int n = 0; n < 24; n++) begin
    if (n == 10) set_kill(1);
    if (n == 14) set_kill(0);
    venue_pair((2 * n) % 8, (2 * n + 4) % 8, port0, port1, result);
    outcome[result]++;
    repeat (30) @(posedge core_clk);
  end
  wait_settled(300);
  $display("venue 1 trigger later %0d, same cycle %0d, earlier %0d", outcome[0], outcome[1],
           outcome[2]);
  if (outcome[1] == 0) tb_error("no pair decided in one cycle");
  cover_rejects('{REJ_TOKENS, REJ_WINDOW, REJ_GLOBAL_KILL});
  if (model.risk_sess[1].tokens != 65535 - window_orders)
    tb_error($sformatf("the window session took %0d orders, its window fits %0d",
                       65535 - model.risk_sess[1].tokens, window_orders));
  check_risk_state(8);
endtask

// The host writes H1 (200 bytes) and then H2 (100 bytes) for a session with 150 bytes of peer
// window, 24 of them taken by an order. H1 is refused, and H2, which would fit, is refused while
// the hold stands. Once the exchange has opened its window the host releases the session and
// sends H1 and H2 again, and both leave in that order.
task automatic send_peer_ack(input int session, input logic [31:0] ack, input logic [15:0] window);
  session_t sess = model.sessions[session];
  bytes_t d;
  logic [31:0] pseudo;
  tb_frame frame;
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
  frame = make_frame(with_fcs(d));
  send_frame(NUM_FEED_PORTS + sess.port, frame);
  wait_frame_done(frame);
  repeat (20) @(posedge core_clk);
endtask

task automatic test_large_host_refusal();
  bytes_t first, second;
  logic [31:0] ack;
  int window = 1000;
  start_up();
  peer_ack_enable = 0;
  model.check_window = 1;
  setup_large(8);
  setup_session(0, 0, MODE_IMMEDIATE, 150, 0);
  setup_session(1, 1, MODE_IMMEDIATE, 150, 0);
  for (int v = 0; v < NUM_VENUES; v++)
  for (int i = 0; i < 8; i++) trade_rule(v, i, i % 2, SIDE_BUY, 5);

  // an order takes 24 bytes of the window of session 0
  send_frame(0, single_trade(0, 0, 0));
  wait_settled(100);

  // H1 does not fit and holds the session, so H2 is refused for the same reason
  first = make_host_frame(0, 200);
  second = make_host_frame(0, 100);
  send_host_bytes(0, first);
  repeat (300) @(posedge core_clk);
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held after H1");
  send_host_bytes(0, second);
  repeat (300) @(posedge core_clk);
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held after H2");
  if (host_frames_refused != 2)
    tb_error($sformatf("the model refuses %0d host frames, the case needs 2", host_frames_refused));

  // the other session is not held, and decisions of the held one are checked as usual
  send_host_frame(1, 100);
  send_frame(2, single_trade(1, 0, 2));
  wait_settled(200);
  reg_expect(RISK_HOST_HOLD, 32'h1, "sessions held before the release");

  // the exchange acknowledges both orders and opens its window, then the host releases
  ack = model.snd_nxt[0];
  send_peer_ack(0, ack, 16'(window));
  model.window_used[0] -= longint'(ack - model.sessions[0].iss);
  model.sessions[0].peer_wnd = window;
  foreach (peer_sessions[i])
  if (peer_sessions[i].local_port == model.sessions[0].local_port)
    peer_sessions[i].right_edge = ack + window;
  release_host_hold(0);
  reg_expect(RISK_HOST_HOLD, 32'h0, "sessions held after the release");
  send_host_bytes(0, first);
  send_host_bytes(0, second);
  wait_settled(300);
  reg_expect(RISK_HOST_HOLD, 32'h0, "sessions held after H1 and H2 were sent again");
  if (host_sent != 3) tb_error($sformatf("%0d host frames sent, expected 3", host_sent));
  check_risk_state(8);
endtask

// latency of the large build at 10G, feed and order RX clocks at +-100 ppm
task automatic test_large_latency();
  int triggers;
  start_up();
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = (p % 2 == 0) ? 100.0 : -100.0;
  setup_trading(200, 2);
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
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 10000;
  send_pcap("latency_a.pcap", 0, $realtime, triggers);
  wait_quiet(3000);
  report_latency(28, 3, triggers);
endtask

// One process per test keeps each generated coroutine small enough for the C++ compiler.
string large_names[] = '{"large_random", "large_same_instrument", "large_two_venues",
                         "large_core_reset", "large_feed_reset", "large_order_reset",
                         "large_limits", "large_latency_10g", "large_host_refusal"};
int large_selected = -1;
bit large_done;

function automatic bit is_large_test(string name);
  foreach (large_names[i]) if (large_names[i] == name) return 1;
  return is_verdict_test(name);
endfunction

task automatic run_large_test(input string name);
  if (is_verdict_test(name)) begin
    run_verdict_test(name);
    return;
  end
  foreach (large_names[i]) if (large_names[i] == name) large_selected = i;
  wait (large_done);
endtask

initial begin
  wait (large_selected == 0);
  test_large_random();
  large_done = 1;
end

initial begin
  wait (large_selected == 1);
  test_large_same_instrument();
  large_done = 1;
end

initial begin
  wait (large_selected == 2);
  test_large_two_venues();
  large_done = 1;
end

initial begin
  wait (large_selected == 3);
  test_large_core_reset();
  large_done = 1;
end

initial begin
  wait (large_selected == 4);
  test_large_feed_reset();
  large_done = 1;
end

initial begin
  wait (large_selected == 5);
  test_large_order_reset();
  large_done = 1;
end

initial begin
  wait (large_selected == 6);
  test_large_limits();
  large_done = 1;
end

initial begin
  wait (large_selected == 7);
  test_large_latency();
  large_done = 1;
end

initial begin
  wait (large_selected == 8);
  test_large_host_refusal();
  large_done = 1;
end

`else

// the small build has one venue and one order port, so it runs none of these
function automatic bit is_large_test(string name);
  return 0;
endfunction

task automatic run_large_test(input string name);
endtask

`endif
