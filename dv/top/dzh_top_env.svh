// feed layouts and instrument keys written by gen_cases.py
logic [31:0] instr_keys[$];
int type_length[int];

// order ports and what the scoreboard has matched
longint latency[$];
int orders_sent;
int host_sent;
bytes_t host_expect[NUM_SESSIONS][$];
int host_ip_ofs[NUM_SESSIONS][$];
int host_tcp_ofs[NUM_SESSIONS][$];
logic [31:0] sent_seq[int];
logic [15:0] sent_id[int];
longint sent_edge[int];
bit check_tx_frames = 1;
int session_port_base = 20000;
logic [31:0] default_peer_wnd = 32'd1000000;
bit scoreboard_on;

function automatic string case_path(string name);
  return {root_dir, "/dv/tests/cases/", name};
endfunction

task automatic load_types(input int venue);
  int fd = $fopen(case_path("feed_types.txt"), "r");
  string kind;
  int a, b, c, d, e, f, g;
  if (fd == 0) begin
    tb_error("cannot open feed_types.txt");
    return;
  end
  instr_keys.delete();
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind == "type") begin
      void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
      type_length[a] = d;
      prog_msg_type(venue, a, b[0], c);
    end else if (kind == "field") begin
      void'($fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g));
      prog_field(venue, a, b,
                 '{enable: 1, little: f[0], is_signed: g[0], width: e, slot: c, offset: d});
    end else if (kind == "instr") begin
      logic [31:0] key;
      void'($fscanf(fd, "%d %d", a, key));
      instr_keys.push_back(key);
    end
  end
  $fclose(fd);
  feed_commit(venue);
endtask

// an Ethernet, IPv4 and TCP order template with a 24-byte payload
function automatic template_t make_template(int session, session_t sess);
  template_t t;
  bytes_t f;
  repeat (78) f.push_back(0);
  for (int i = 0; i < 6; i++) begin
    f[i]   = (i == 0) ? 8'h02 : 8'(8'h10 + session);
    f[6+i] = (i == 0) ? 8'h02 : 8'(8'h20 + i);
  end
  put_be(f, 12, 2, 16'h0800);
  f[14] = 8'h45;
  put_be(f, 16, 2, 64);
  put_be(f, 20, 2, 16'h4000);
  f[22] = 64;
  f[23] = 6;
  put_be(f, 26, 4, sess.local_ip);
  put_be(f, 30, 4, sess.remote_ip);
  put_be(f, 34, 2, sess.local_port);
  put_be(f, 36, 2, sess.remote_port);
  f[46] = 8'h50;
  f[47] = 8'h18;
  for (int i = 54; i < 78; i++) f[i] = 8'(8'h41 + i % 26);
  t.frame = f;
  t.ip_ofs = 14;
  t.tcp_ofs = 34;
  t.field[TF_SEQ] = 8'h80 | 38;
  t.field[TF_ACK] = 8'h80 | 42;
  t.field[TF_WINDOW] = 8'h80 | 48;
  t.field[TF_IPID] = 8'h80 | 18;
  t.field[TF_IP_CSUM] = 8'h80 | 24;
  t.field[TF_TCP_CSUM] = 8'h80 | 50;
  t.field[TF_SIDE] = 8'h80 | 54;
  t.field[TF_KEY] = 8'h80 | 56;
  t.field[TF_PRICE] = 8'h80 | 60;
  t.field[TF_QTY] = 8'h80 | 64;
  t.field[TF_TOKEN] = 8'h80 | 68;
  t.buy_byte = "B";
  t.sell_byte = "S";
  return t;
endfunction

// one session on an order port with its template, risk entry and peer
task automatic setup_session(input int session, input int order_port, input bit mode,
                             input logic [31:0] peer_wnd = 32'd1000000, input int wscale = 5,
                             input int tokens = 65535, input bit commit = 1);
  session_t sess;
  template_t t;
  risk_session_t rs;
  peer_session peer = new();
  sess.enable = 1;
  sess.port = order_port;
  sess.wscale = wscale;
  sess.local_ip = 32'h0a640001 + session;
  sess.remote_ip = 32'h0a6400fe;
  sess.local_port = 16'(session_port_base + session);
  sess.remote_port = 16'd9000;
  sess.iss = $urandom;
  sess.ipid = 16'($urandom);
  sess.peer_wnd = peer_wnd;
  prog_session(session, sess);
  t = make_template(session, sess);
  prog_template(session, t);
  if (commit) commit_template(session);
  set_ack(session, $urandom, 16'(peer_wnd >> wscale));

  rs = '{default: 0};
  rs.enable = 1;
  rs.mode = mode;
  rs.port = order_port;
  rs.order_bytes = model.payload_length(t);
  rs.depth = 65535;
  rs.tokens = tokens;
  prog_risk_session(session, rs);

  peer.port = NUM_FEED_PORTS + order_port;
  peer.local_ip = sess.local_ip;
  peer.remote_ip = sess.remote_ip;
  peer.local_port = sess.local_port;
  peer.remote_port = sess.remote_port;
  peer.wscale = wscale;
  peer.next_seq = sess.iss;
  peer.right_edge = sess.iss + peer_wnd;
  peer.peer_seq = $urandom;
  peer_sessions.push_back(peer);
endtask

function automatic limit_t wide_limit();
  limit_t limit;
  limit.max_long = 32'h7fff0000;
  limit.max_short = 32'h7fff0000;
  limit.max_qty = 32'h00ffffff;
  limit.max_notional = 64'h0fffffffffffffff;
  limit.collar = 32'h7fffffff;
  return limit;
endfunction

// instruments with index i, rule i and the wide limit profile 0
task automatic add_instruments(input int venue, input int count);
  prog_limit(venue, 0, wide_limit());
  for (int i = 0; i < count && i < instr_keys.size(); i++)
    add_instrument(venue, instr_keys[i], i, i);
endtask

function automatic rule_t empty_rule();
  rule_t rule;
  rule.type_mask = 0;
  rule.enable = 0;
  for (int j = 0; j < 4; j++) rule.cond[j] = '{en: 0, lhs: 14, op: 0, rhs: 0, value: 0};
  rule.session = 0;
  rule.side = 0;
  rule.price_src = 14;
  rule.price_ofs = 0;
  rule.qty_src = 0;
  rule.qty = 1;
  return rule;
endfunction

// frames of a pcap go to the model in their port's order and then to the BFM
task automatic send_pcap(input string name, input int port, input realtime start,
                         input int limit = -1);
  tb_frame frames[$];
  if (pcap_read(case_path(name), start, frames) <= 0) begin
    tb_error($sformatf("no frames in %s", name));
    return;
  end
  foreach (frames[i]) begin
    if (limit >= 0 && i >= limit) break;
    send_frame(port, frames[i]);
  end
endtask

// order port scoreboard: each session's frames in wire order against the model
function automatic int find_session(bytes_t d, int port);
  int tcp;
  if (d.size() < 58 || get_be(d, 12, 2) != 16'h0800 || d[23] != 6) return -1;
  tcp = 14 + 4 * d[14][3:0];
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    session_t sess = model.sessions[s];
    if (sess.enable && NUM_FEED_PORTS + sess.port == port && get_be(
            d, 26, 4
        ) == sess.local_ip && get_be(
            d, 30, 4
        ) == sess.remote_ip && get_be(
            d, tcp, 2
        ) == sess.local_port && get_be(
            d, tcp + 2, 2
        ) == sess.remote_port)
      return s;
  end
  return -1;
endfunction

function automatic bit same_frame(bytes_t got, bytes_t expected);
  int padded = (expected.size() < 60) ? 60 : expected.size();
  if (got.size() != padded + 4) return 0;
  for (int i = 0; i < padded; i++)
  if (got[i] != ((i < expected.size()) ? expected[i] : 8'h00)) return 0;
  return fcs_ok(got);
endfunction

// returns 0 when the model has not yet predicted the frame
function automatic bit score_frame(tb_frame frame, bit last_try);
  int s = find_session(frame.data, frame.port);
  logic [31:0] seq;
  logic [15:0] id;
  // An FEC port frame reaches the model only once its codewords are checked, which can be after
  // an order of it was aborted on the wire, so such an abort waits for the model.
  if (frame.aborted && !last_try && s >= 0 && model.fec_busy() &&
      (model.orders[s].size() == 0 || model.orders[s][0].trig_good))
    return 0;
  if (frame.aborted && !last_try && s >= 0 && abort_waits_model && !order_known(frame, s)) return 0;
  if (frame.aborted) return score_aborted(frame, s);
  if (raw_expect[frame.port].size() > 0 && same_frame(frame.data, raw_expect[frame.port][0])) begin
    void'(raw_expect[frame.port].pop_front());
    port_host_sent[frame.port]++;
    return 1;
  end
  if (s < 0) begin
    tb_error($sformatf("port %0d: frame of no session: %s", frame.port, hex(frame.data)));
    return 1;
  end
  seq = model.snd_nxt[s];
  id  = model.ipid[s];

  // the oldest expected order of the session, skipping abortable orders of bad triggers
  while (model.orders[s].size() > 0 && model.orders[s][0].mode == MODE_ABORTABLE &&
           !model.orders[s][0].trig_good) begin
    if (same_frame(frame.data, model.order_frame(model.orders[s][0], seq, id)))
      tb_error($sformatf(
               "invariant: order %0d left with a good FCS although its abortable trigger (port %0d frame %0d) failed",
               model.orders[s][0].order_id,
               model.orders[s][0].trig_port,
               model.orders[s][0].trig_frame
               ));
    void'(model.orders[s].pop_front());
  end
  if (model.orders[s].size() > 0) begin
    ref_order order = model.orders[s][0];
    bytes_t   expected = model.order_frame(order, seq, id);
    if (same_frame(frame.data, expected)) begin
      void'(model.orders[s].pop_front());
      sent_seq[order.order_id] = seq;
      sent_id[order.order_id]  = id;
      sent_edge[order.order_id] = frame.start_edge;
      model.snd_nxt[s] += model.payload_length(model.templates[s]);
      model.ipid[s]++;
      orders_sent++;
      port_orders_sent[frame.port]++;
      if (order.timed && order.trigger.mark < order.trigger.byte_time.size()) begin
        order.trigger.mark_edge = edge_after(order.trigger.byte_time[order.trigger.mark]);
        latency.push_back(frame.start_edge - order.trigger.mark_edge);
      end
      if (verbose)
        $display(
            "order %0d sent: session %0d mark %0d mark edge %0d start edge %0d",
            order.order_id,
            s,
            order.trigger.mark,
            order.trigger.mark_edge,
            frame.start_edge
        );
      return 1;
    end
  end
  if (host_expect[s].size() > 0) begin
    bytes_t expected = model.host_frame(
        s, host_expect[s][0], host_ip_ofs[s][0], host_tcp_ofs[s][0], seq, id
    );
    if (same_frame(frame.data, expected)) begin
      void'(host_expect[s].pop_front());
      void'(host_ip_ofs[s].pop_front());
      void'(host_tcp_ofs[s].pop_front());
      model.snd_nxt[s] += expected.size() - host_tcp_ofs_len(expected);
      model.ipid[s]++;
      host_sent++;
      port_host_sent[frame.port]++;
      return 1;
    end
  end
  if (!last_try && model.orders[s].size() == 0) return 0;
  if (model.orders[s].size() > 0)
    tb_error($sformatf(
             "session %0d order %0d: sent %s, expected %s",
             s,
             model.orders[s][0].order_id,
             hex(
                 frame.data
             ),
             hex(
                 model.order_frame(model.orders[s][0], seq, id)
             )
             ));
  else tb_error($sformatf("session %0d: unexpected frame %s", s, hex(frame.data)));
  return 1;
endfunction

// An immediate order whose trigger failed may be aborted at its last FCS block. Its bytes up to
// that block must match, and its sequence range and IPv4 ID return to the session.
bit aborted_orders[int];
int port_aborted[NUM_PORTS];

function automatic bit score_aborted(tb_frame frame, int s);
  ref_order order;
  bytes_t expected;
  int compare;
  if (s < 0) begin
    tb_error($sformatf("port %0d: aborted frame of no session: %s", frame.port, hex(frame.data)));
    return 1;
  end
  // an abortable order of a failed trigger is either dropped unseen or aborted on the wire
  while (model.orders[s].size() > 1 && model.orders[s][0].mode == MODE_ABORTABLE &&
           !model.orders[s][0].trig_good && !aborted_prefix(frame, model.orders[s][0], s))
  void'(model.orders[s].pop_front());
  if (model.orders[s].size() > 0 && model.orders[s][0].trig_good &&
      model.may_retry(model.orders[s][0]) && aborted_prefix(frame, model.orders[s][0], s))
    return score_retry(frame, model.orders[s][0]);
  if (model.orders[s].size() == 0 || model.orders[s][0].trig_good) begin
    tb_error($sformatf("session %0d: aborted frame, no order with a failed trigger is due: %s", s,
                       hex(frame.data)));
    return 1;
  end
  order = model.orders[s][0];
  expected = model.order_frame(order, model.snd_nxt[s], model.ipid[s]);
  compare = frame.data.size() - 12;
  if (compare > expected.size()) compare = expected.size();
  for (int i = 0; i < compare; i++)
  if (frame.data[i] != expected[i]) begin
    tb_error($sformatf("session %0d order %0d: aborted frame %s, expected %s", s, order.order_id,
                       hex(frame.data), hex(expected)));
    break;
  end
  void'(model.orders[s].pop_front());
  if (model.may_retry(order)) note_trailer_abort(frame, order);
  aborted_orders[order.order_id] = 1;
  sent_seq[order.order_id] = model.snd_nxt[s];
  sent_id[order.order_id] = model.ipid[s];
  sent_edge[order.order_id] = frame.start_edge;
  port_aborted[frame.port]++;
  port_orders_sent[frame.port]++;
  return 1;
endfunction

// An abortable order of a trigger frame that carries bytes after its IPv4 datagram may be aborted
// once for a pending verdict. It keeps its place, sequence number and IPv4 ID, and its whole
// frame must follow. With a failed trigger its abort may have been either kind, unless it came
// before the trigger frame had ended.
bit abort_waits_model;
int port_retries[NUM_PORTS];
int port_trailer_aborts[NUM_PORTS];
int port_early_aborts[NUM_PORTS];
longint retry_edge[int];

function automatic bit score_retry(tb_frame frame, ref_order order);
  order.attempts++;
  retry_edge[order.order_id] = frame.start_edge;
  port_retries[frame.port]++;
  port_aborted[frame.port]++;
  port_orders_sent[frame.port]++;
  if (verbose)
    $display("order %0d aborted for a pending verdict: session %0d start edge %0d",
             order.order_id, order.session, frame.start_edge);
  return 1;
endfunction

function automatic void note_trailer_abort(tb_frame frame, ref_order order);
  tb_frame trigger = order.trigger;
  port_trailer_aborts[frame.port]++;
  if (trigger != null && trigger.byte_time.size() == trigger.data.size() &&
      frame.end_edge < edge_after(trigger.byte_time[trigger.data.size()-1]))
    port_early_aborts[frame.port]++;
endfunction

// an aborted frame whose token names an order the model has not yet accepted
function automatic bit order_known(tb_frame frame, int s);
  int token;
  if (!model.templates[s].field[TF_TOKEN][7]) return 1;
  token = model.templates[s].field[TF_TOKEN][6:0];
  if (frame.data.size() < token + 4) return 1;
  return int'(get_be(frame.data, token, 4)) < model.all_orders.size();
endfunction

function automatic bit aborted_prefix(tb_frame frame, ref_order order, int s);
  bytes_t expected = model.order_frame(order, model.snd_nxt[s], model.ipid[s]);
  int compare = frame.data.size() - 12;
  if (compare > expected.size()) compare = expected.size();
  for (int i = 0; i < compare; i++) if (frame.data[i] != expected[i]) return 0;
  return 1;
endfunction

// Run by every test: orders of failed triggers on the wire and in the log, frames lost to a
// start block after an error block, and aborts for want of a verdict.
task automatic check_abort_rules();
  int status[int];
  logic [31:0] pending;
  foreach (u_log.records[r])
  if (u_log.records[r].size() == 16 && u_log.records[r][0] == 8'h02)
    status[int'(get_le(u_log.records[r], 4, 4))] = int'(u_log.records[r][2][1:0]);
  for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++) begin
    foreach (tx_all[p][i]) begin
      ref_order order = frame_order(tx_all[p][i]);
      if (tx_all[p][i].aborted || order == null || order.trig_good) continue;
      if (order.mode == MODE_ABORTABLE)
        tb_error($sformatf(
                 "invariant: abortable order %0d left port %0d with a valid FCS although its trigger (port %0d frame %0d) failed",
                 order.order_id, p, order.trig_port, order.trig_frame));
      else if (!status.exists(order.order_id) || status[order.order_id] != TXS_UNCONFIRMED)
        tb_error($sformatf(
                 "invariant: immediate order %0d left whole before its failed verdict, its status is %0d, expected TXS_UNCONFIRMED",
                 order.order_id, status.exists(order.order_id) ? status[order.order_id] : -1));
    end
    foreach (tx_lost[p][i]) begin
      ref_order order = frame_order(tx_lost[p][i]);
      if (!fcs_ok(tx_lost[p][i].data)) continue;
      if (order != null && status.exists(order.order_id) && status[order.order_id] != TXS_ABORTED)
        tb_error($sformatf("port %0d: order %0d, logged with status %0d, was lost behind an error block",
                           p, order.order_id, status[order.order_id]));
      else
        tb_error($sformatf("port %0d: a frame with a valid FCS was lost behind an error block: %s",
                           p, hex(tx_lost[p][i].data)));
    end
    if (tx_c49_lost[p] > 0)
      $display("port %0d: %0d start blocks refused by the receive process", p, tx_c49_lost[p]);
    reg_read(port_addr(8'(p), ORD_PORT_PENDING_ABORTS), pending);
    if (port_trailer_aborts[p] == 0 && pending != port_retries[p])
      tb_error($sformatf("port %0d: PENDING_ABORTS reads %0d, expected %0d", p, pending,
                         port_retries[p]));
    else if (pending < port_retries[p] + port_early_aborts[p] ||
             pending > port_retries[p] + port_trailer_aborts[p])
      tb_error($sformatf(
               "port %0d: PENDING_ABORTS reads %0d, expected %0d to %0d (%0d sent again, %0d of %0d aborts of failed triggers with a trailer before the trigger ended)",
               p, pending, port_retries[p] + port_early_aborts[p],
               port_retries[p] + port_trailer_aborts[p], port_retries[p], port_early_aborts[p],
               port_trailer_aborts[p]));
  end
endtask

// the order a frame carries, found by session, length and token
function automatic ref_order frame_order(tb_frame frame);
  int s = find_session(frame.data, frame.port);
  int token, id, length;
  if (s < 0 || !model.templates[s].field[TF_TOKEN][7]) return null;
  token = model.templates[s].field[TF_TOKEN][6:0];
  length = model.templates[s].frame.size();
  if (length < 60) length = 60;
  if (frame.data.size() < token + 4 || (!frame.aborted && frame.data.size() != length + 4))
    return null;
  id = int'(get_be(frame.data, token, 4));
  if (id < 0 || id >= model.all_orders.size() || model.all_orders[id].session != s) return null;
  return model.all_orders[id];
endfunction

function automatic int host_tcp_ofs_len(bytes_t f);
  int tcp = 14 + 4 * f[14][3:0];
  return tcp + 4 * f[tcp+12][7:4];
endfunction

// An order can leave before its trigger frame has ended, and the model sees a frame only at its
// end, so a frame it cannot yet place waits. The invariant checks run on every order port frame,
// also while a test leaves the frames unscored.
task automatic scoreboard();
  longint waited[NUM_PORTS];
  forever begin
    @(posedge core_clk);
    if (core_rst) foreach (wire_started[s]) wire_started[s] = 0;
    if (model == null) continue;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (tx_frames[p].size() > 0) begin
        tb_frame frame = tx_frames[p][0];
        if (scoreboard_on && check_tx_frames) begin
          if (p < NUM_FEED_PORTS) tb_error($sformatf("feed port %0d sent a frame", p));
          else if (!score_frame(frame, waited[p] > 20000)) begin
            waited[p]++;
            break;
          end
        end
        waited[p] = 0;
        if (p >= NUM_FEED_PORTS && !frame.aborted) watch_frame(frame);
        void'(tx_frames[p].pop_front());
      end
    end
  end
endtask

initial scoreboard();

// The RX BFM predicts the start beat of the 64B/66B path. An RS-FEC port may add up to 2 cycles
// to it, and the specification fixes no more than that, so a stamp there may be that much later.
bit fec_used[NUM_PORTS];

function automatic bit rx_stamp_ok(logic [63:0] stamp, tb_frame frame);
  int late = (frame.port >= 0 && frame.port < NUM_PORTS && fec_used[frame.port]) ? 2 : 0;
  for (int d = 0; d <= late; d++) if (stamp == rx_stamp(frame.sof_cycle + d)) return 1;
  return 0;
endfunction

// order log records against the accepted orders
task automatic check_log();
  int copies[int];
  int status[int];
  foreach (u_log.records[r]) begin
    bytes_t rec = u_log.records[r];
    logic [63:0] beat[5];
    int id;
    for (int b = 0; b < 5; b++) beat[b] = (rec.size() >= 8 * b + 8) ? get_le(rec, 8 * b, 8) : 0;
    id = int'(beat[0][63:32]);
    if (rec[0] == 8'h01) begin
      ref_order order;
      if (rec.size() != 40 || id >= model.all_orders.size()) begin
        tb_error($sformatf("log copy record %0d: %0d bytes, order id %0d", r, rec.size(), id));
        continue;
      end
      order = model.all_orders[id];
      copies[id]++;
      if (beat[0][10:8] != order.session || beat[0][14:12] != NUM_FEED_PORTS + order.port ||
            beat[0][16] != order.mode || beat[0][17] != order.side || beat[0][18] != order.venue ||
            beat[0][22:20] != order.trig_port || beat[3][47:32] != 16'(order.trig_frame) ||
            beat[2][31:0] != order.price ||
            beat[2][63:32] != order.qty || beat[3][31:0] != order.key || beat[3][61:48] != order.instr ||
            beat[1][63:48] != ((order.payload_len != 0) ? order.payload_len :
                               model.payload_length(model.templates[order.session])))
        tb_error($sformatf("log copy record of order %0d: %s", id, hex(rec)));
      if (!rx_stamp_ok(beat[4], order.trigger))
        tb_error($sformatf(
                 "log copy record of order %0d: RX timestamp %0d, expected %0d (trigger start beat in cycle %0d)",
                 id,
                 beat[4],
                 rx_stamp(
                     order.trigger.sof_cycle
                 ),
                 order.trigger.sof_cycle
                 ));
      if (sent_seq.exists(id) && (beat[1][31:0] != sent_seq[id] || beat[1][47:32] != sent_id[id]))
        tb_error($sformatf(
                 "log copy record of order %0d: sequence %0d id %0d, sent %0d id %0d",
                 id,
                 beat[1][31:0],
                 beat[1][47:32],
                 sent_seq[id],
                 sent_id[id]
                 ));
    end else if (rec[0] == 8'h02) begin
      int expected_status;
      if (rec.size() != 16 || id >= model.all_orders.size()) begin
        tb_error($sformatf("log status record %0d: %0d bytes, order id %0d", r, rec.size(), id));
        continue;
      end
      status[id]++;
      if (!copies.exists(id)) tb_error($sformatf("status record of order %0d before its copy", id));
      expected_status = model.all_orders[id].trig_good ? TXS_SENT :
            ((model.all_orders[id].mode == MODE_ABORTABLE || aborted_orders.exists(id)) ?
             TXS_ABORTED : TXS_UNCONFIRMED);
      if (beat[0][17:16] != expected_status)
        tb_error($sformatf(
                 "order %0d: status %0d, expected %0d", id, beat[0][17:16], expected_status));

      // start_commit pulses with the word on tx_word, from the edge that launches it
      if (sent_edge.exists(id) && beat[1] != time_at(sent_edge[id]))
        tb_error($sformatf(
                 "log status record of order %0d: TX timestamp %0d, expected %0d (start block on tx_word from edge %0d)",
                 id,
                 beat[1],
                 time_at(
                     sent_edge[id]
                 ),
                 sent_edge[id]
                 ));
    end else begin
      tb_error($sformatf("log record %0d of type %0d", r, rec[0]));
    end
  end
  foreach (model.all_orders[i])
    if (copies[i] != 1 || status[i] != 1)
      tb_error($sformatf("order %0d: %0d copy and %0d status records", i, copies[i], status[i]));
endtask

// Event records against the model. Feed ranges and ord events come from different sources, so
// each kind of source is compared in its own order.
function automatic void compare_event(int number, bytes_t rec, ref_event expected);
  logic [63:0] beat0 = get_le(rec, 0, 8);
  logic [63:0] beat1 = get_le(rec, 8, 8);
  if (beat0[3:0] != expected.kind || beat0[8] != expected.venue ||
      beat0[11:9] != 3'(expected.session) || beat1 != expected.first_seq ||
      beat0[63:32] != expected.count)
    tb_error($sformatf(
             "event %0d: kind %0d venue %0d session %0d first %0d count %0d, expected kind %0d venue %0d session %0d first %0d count %0d",
             number,
             beat0[3:0],
             beat0[8],
             beat0[11:9],
             beat1,
             beat0[63:32],
             expected.kind,
             expected.venue,
             expected.session,
             expected.first_seq,
             expected.count
             ));
endfunction

task automatic check_events();
  int next = 0;
  int next_ord = 0;
  foreach (u_event.records[r]) begin
    bytes_t rec = u_event.records[r];
    logic [63:0] beat0 = get_le(rec, 0, 8);
    bit from_ord = beat0[3:0] == FEV_SESSION_DOWN || beat0[3:0] == FEV_HOST_REFUSED;
    if (rec.size() != 16) begin
      tb_error($sformatf("event record %0d of %0d bytes", r, rec.size()));
      continue;
    end
    if (from_ord ? next_ord >= model.ord_events.size() : next >= model.events.size()) begin
      tb_error($sformatf(
               "unexpected event kind %0d venue %0d session %0d first %0d count %0d",
               beat0[3:0],
               beat0[8],
               beat0[11:9],
               get_le(rec, 8, 8),
               beat0[63:32]
               ));
      continue;
    end
    if (from_ord) compare_event(r, rec, model.ord_events[next_ord++]);
    else compare_event(r, rec, model.events[next++]);
  end
  if (next != model.events.size())
    tb_error($sformatf("%0d feed events, expected %0d", next, model.events.size()));
  if (next_ord != model.ord_events.size())
    tb_error($sformatf("%0d session down and host refusal events, expected %0d", next_ord,
                       model.ord_events.size()));
endtask

// reject records in order, while none was lost
task automatic check_rejects();
  logic [31:0] lost;
  reg_read(HOST_REJ_LOST, lost);
  if (lost != 0) begin
    $display("%0d reject records lost, records not compared", lost);
    return;
  end
  if (u_reject.records.size() != model.rejects.size())
    tb_error($sformatf(
             "%0d reject records, expected %0d", u_reject.records.size(), model.rejects.size()));
  foreach (u_reject.records[r]) begin
    bytes_t rec = u_reject.records[r];
    logic [63:0] beat0 = get_le(rec, 0, 8);
    logic [63:0] beat2 = get_le(rec, 16, 8);
    ref_reject expected;
    if (r >= model.rejects.size()) break;
    expected = model.rejects[r];
    if (rec.size() != 32 || beat0[4:0] != expected.reason || beat0[8] != expected.venue ||
          beat0[11:9] != expected.session || beat0[45:32] != expected.instr || beat2 != expected.seq)
      tb_error($sformatf(
               "reject record %0d: reason %0d session %0d instr %0d seq %0d, expected reason %0d session %0d instr %0d seq %0d",
               r,
               beat0[4:0],
               beat0[11:9],
               beat0[45:32],
               beat2,
               expected.reason,
               expected.session,
               expected.instr,
               expected.seq
               ));
  end
endtask

// counters against the model
logic [15:0] counter_addr[$];
longint counter_value[$];
string counter_name[$];

function automatic void expect_counter(logic [15:0] addr, longint value, string name);
  counter_addr.push_back(addr);
  counter_value.push_back(value);
  counter_name.push_back(name);
endfunction

task automatic check_counters();
  for (int v = 0; v < NUM_VENUES; v++) begin
    expect_counter(venue_addr(8'(v), FEED_PACKETS), model.packets[v], "feed packets");
    expect_counter(venue_addr(8'(v), FEED_MESSAGES), model.messages[v], "feed messages");
    expect_counter(venue_addr(8'(v), FEED_UNKNOWN), model.unknown[v], "feed unknown messages");
    expect_counter(venue_addr(8'(v), FEED_DUPLICATES), model.duplicates[v], "feed duplicates");
    expect_counter(venue_addr(8'(v), FEED_GAPS), model.gaps[v], "feed gaps");
    expect_counter(venue_addr(8'(v), FEED_MALFORMED), model.malformed_packets[v], "feed malformed");
    expect_counter(venue_addr(8'(v), FEED_DROPPED), model.dropped[v], "feed dropped");
    expect_counter(venue_addr(8'(v), FEED_TAINTED), model.tainted[v], "feed tainted");
    expect_counter(venue_addr(8'(v), BOOK_LOOKUPS), model.lookups[v], "book lookups");
    expect_counter(venue_addr(8'(v), BOOK_MISSES), model.misses[v], "book misses");
    expect_counter(venue_addr(8'(v), TRIG_DECISIONS), model.decisions[v], "decisions");
    expect_counter(venue_addr(8'(v), TRIG_MISSING), model.missing[v], "rules missing a field");
  end
  for (int p = 0; p < NUM_FEED_PORTS; p++) begin
    check_good_given(p);
    expect_counter(port_addr(8'(p), MAC_RX_FCS), model.verdicts[p][VERDICT_FCS], "FCS errors");
    expect_counter(port_addr(8'(p), MAC_RX_RUNT), model.verdicts[p][VERDICT_RUNT], "runts");
    expect_counter(port_addr(8'(p), MAC_RX_OVERSIZE), model.verdicts[p][VERDICT_OVERSIZE],
                   "oversize frames");
    expect_counter(port_addr(8'(p), PARSE_FEED), model.parse_count[p][PR_FEED],
                   "frames to the feed");
    expect_counter(port_addr(8'(p), PARSE_HOST), model.frame_ids[p] - model.parse_count[p][PR_FEED],
                   "frames to the host");
    expect_counter(port_addr(8'(p), PARSE_NOT_IPV4), model.parse_count[p][PR_NOT_IPV4],
                   "frames not IPv4");
    expect_counter(port_addr(8'(p), PARSE_BAD_LENGTH), model.parse_count[p][PR_BAD_LENGTH],
                   "bad lengths");
    expect_counter(port_addr(8'(p), PARSE_BAD_CHECKSUM), model.parse_count[p][PR_BAD_CHECKSUM],
                   "bad IPv4 checksums");
    expect_counter(port_addr(8'(p), PARSE_FRAGMENT), model.parse_count[p][PR_FRAGMENT],
                   "fragments");
    expect_counter(port_addr(8'(p), PARSE_NOT_UDP), model.parse_count[p][PR_NOT_UDP],
                   "frames not UDP");
    expect_counter(port_addr(8'(p), PARSE_NO_MATCH), model.parse_count[p][PR_NO_MATCH],
                   "filter misses");
  end
  expect_counter(RISK_ACCEPTED, model.all_orders.size(), "orders accepted");
  expect_counter(RISK_ORDER_ID, model.order_id, "next order id");
  for (int reason = 1; reason <= 15; reason++)
    expect_counter(RISK_REJECTS_QTY + 16'(4 * (reason - 1)), model.reject_count[reason], $sformatf(
                   "rejects with reason %0d", reason));
  for (int s = 0; s < NUM_SESSIONS; s++)
    expect_counter(RISK_SESSION_REJECTS0 + 16'(4 * s), model.session_rejects[s], $sformatf(
                   "rejects of session %0d", s));
  check_more_counters();
  foreach (counter_addr[i]) reg_expect(counter_addr[i], 32'(counter_value[i]), counter_name[i]);
  counter_addr.delete();
  counter_value.delete();
  counter_name.delete();
endtask

// A waiting good verdict is given with reason GOOD and counted as good, in MAC_RX GOOD and as a
// verdict with good set in PARSE, also when a settle event later cancels its frame. Where the check
// of the codeword before the terminate's can come on either side of the verdict, the count lies
// in a range.
task automatic check_good_given(input int port);
  logic [31:0] good, bad;
  longint low = model.verdicts[port][VERDICT_GOOD] + model.cancel_settled[port];
  longint high = low + model.cancel_either[port];
  reg_read(port_addr(8'(port), MAC_RX_GOOD), good);
  reg_read(port_addr(8'(port), PARSE_BAD_FRAME), bad);
  if (longint'(good) < low || longint'(good) > high)
    tb_error($sformatf("port %0d: MAC_RX GOOD reads %0d, expected %0d to %0d (%0d settled good, %0d waiting and cancelled, %0d either way)",
                       port, good, low, high, model.verdicts[port][VERDICT_GOOD],
                       model.cancel_settled[port], model.cancel_either[port]));
  if (longint'(bad) + longint'(good) > model.frame_ids[port] ||
      longint'(bad) + longint'(good) < model.frame_ids[port] - model.frames_either[port])
    tb_error($sformatf("port %0d: PARSE BAD_FRAME reads %0d with %0d good, expected %0d frames (%0d of them maybe not cut at a rewind)",
                       port, bad, good, model.frame_ids[port], model.frames_either[port]));
endtask

task automatic wait_quiet(input int cycles);
  int idle = 0;
  while (idle < cycles) begin
    bit busy = 0;
    @(posedge core_clk);
    for (int p = 0; p < NUM_PORTS; p++) if (rx_queue[p].size() > 0) busy = 1;
    idle = busy ? 0 : idle + 1;
  end
endtask

// checks every order and the TX pcaps, prints the verdict and ends the run
// what finish_test checks, set by each test
bit finish_orders = 1;
bit finish_counters = 1;
bit finish_log = 1;

task automatic finish_test(input bit orders, input bit counters, input bit log);
  string command;
  int status;
  int frames = 0;
  for (int guard = 0; model.fec_busy() && guard < 20000; guard++) @(posedge core_clk);
  if (model.fec_busy()) tb_error("frames of an RS-FEC port still wait for the check of their codewords");
  if (orders) begin
    for (int s = 0; s < NUM_SESSIONS; s++)
    foreach (model.orders[s][i])
    if (!(model.orders[s][i].mode == MODE_ABORTABLE && !model.orders[s][i].trig_good))
      tb_error($sformatf("order %0d of session %0d was not sent", model.orders[s][i].order_id, s));
    for (int s = 0; s < NUM_SESSIONS; s++)
    if (host_expect[s].size() > 0)
      tb_error($sformatf("session %0d: %0d host frames not sent", s, host_expect[s].size()));
    for (int p = 0; p < NUM_PORTS; p++)
    if (raw_expect[p].size() > 0)
      tb_error($sformatf("port %0d: %0d raw host frames not sent", p, raw_expect[p].size()));
  end
  if (log) check_log();
  if (counters) begin
    check_counters();
    check_events();
    check_rejects();
    check_slow_path();
  end
  check_abortable();
  check_risk_replay();
  check_decision_order();
  check_abort_rules();
  if (u_axil.timeouts > 0)
    tb_error($sformatf("%0d AXI4-Lite handshakes timed out", u_axil.timeouts));

  // stream and line drives
  void'(u_txi.differences());
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("port %0d words generated %0d, sampled by the DUT %0d, %0d waiting", p,
             rx_words_generated[p], rx_words_driven[p], rx_words_waiting[p]);
    if (rx_word_errors[p] != 0 || rx_words_waiting[p] > 1 ||
        rx_words_generated[p] != rx_words_driven[p] + rx_words_waiting[p])
      tb_error($sformatf("port %0d: %0d words generated, %0d sampled, %0d waiting, %0d edges wrong",
                         p, rx_words_generated[p], rx_words_driven[p], rx_words_waiting[p],
                         rx_word_errors[p]));
  end

  pcap_close_all();
  command = {"python3 ", root_dir, "/dv/scripts/check_tx.py"};
  for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++)
    command = {command, $sformatf(" %s/tx_p%0d.pcap", out_dir, p)};
  command = {command, " --aborted"};
  for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++)
    command = {command, $sformatf(" %s/tx_p%0d_aborted.pcap", out_dir, p)};
  command = {command, $sformatf(" --min-frames %0d", orders_sent + host_sent)};
  if (check_wire_ipid) command = {command, " --ipid"};
  status  = $system(command);
  if (status != 0) tb_error($sformatf("check_tx.py failed with status %0d", status));

  $display("orders sent %0d, host frames sent %0d, orders accepted %0d, rejects %0d", orders_sent,
           host_sent, model.all_orders.size(), model.rejects.size());
  report_rejects();
  if (error_count == 0) $display("TEST PASSED");
  else $display("TEST FAILED (%0d errors)", error_count);
  $finish;
endtask

function automatic void report_rejects();
  string line = "";
  for (int reason = 1; reason <= 15; reason++) begin
    dzh_reject_e code = dzh_reject_e'(reason);
    if (model.reject_count[reason] != 0)
      line = {line, $sformatf(" %s=%0d", code.name(), model.reject_count[reason])};
  end
  $display("rejects by reason:%s", line);
endfunction

task automatic report_latency(input int limit, input int spread_limit, input int expected_count);
  longint low = 64'h7fffffffffffffff, high = 0;
  foreach (latency[i]) begin
    if (latency[i] < low) low = latency[i];
    if (latency[i] > high) high = latency[i];
  end
  if (latency.size() < expected_count) begin
    tb_error($sformatf("%0d latency samples, expected %0d", latency.size(), expected_count));
    if (latency.size() == 0) return;
  end
  $display("LATENCY min=%0d max=%0d spread=%0d cycles", low, high, high - low);
  if (high > limit) tb_error($sformatf("latency %0d cycles above the limit of %0d", high, limit));
  if (high - low > spread_limit)
    tb_error($sformatf("latency spread %0d cycles above the limit of %0d", high - low, spread_limit
             ));
endtask

// common setup for the order tests: one venue's feed, instruments and sessions
task automatic setup_trading(input int instruments, input int sessions,
                             input bit mode = MODE_IMMEDIATE);
  for (int v = 0; v < NUM_VENUES; v++) begin
    load_types(v);
    add_instruments(v, instruments);
  end
  for (int s = 0; s < sessions && s < NUM_SESSIONS; s++)
    setup_session(s, s % NUM_ORDER_PORTS, mode, default_peer_wnd);
  for (int p = 0; p < NUM_FEED_PORTS; p++)
    prog_filter(p, 0, p % 2 ? 32'hef0a0102 : 32'hef0a0101, p % 2 ? 16'd30002 : 16'd30001);
  for (int v = 0; v < NUM_VENUES; v++) feed_start(v, 64'd1);
  scoreboard_on = 1;
endtask

// a session host frame: the template's headers with a payload of its own
function automatic bytes_t make_host_frame(int session, int payload_bytes);
  bytes_t f = model.templates[session].frame[0:53];
  for (int i = 0; i < payload_bytes; i++) f.push_back(8'($urandom));
  put_be(f, 16, 2, f.size() - 14);
  put_be(f, 18, 2, 0);
  put_be(f, 24, 2, 0);
  put_be(f, 50, 2, 0);
  return f;
endfunction

// The model reserves the frame's bytes or refuses it, and checks the window only when the test
// asks for it. A refused frame is discarded and reported with its reason.
task automatic send_host_frame(input int session, input int payload_bytes, input bit now = 0);
  send_host_bytes(session, make_host_frame(session, payload_bytes), now);
endtask

task automatic send_host_bytes(input int session, input bytes_t f, input bit now = 0,
                               input int port = -1);
  bytes_t record;
  int reason;
  logic [63:0] header = '0;
  if (port < 0) port = NUM_FEED_PORTS + model.sessions[session].port;
  reason = model.host_request(session, port, f.size() - 54);
  header[2:0] = 3'(port);
  header[8] = 1;
  header[18:16] = 3'(session);
  header[31:24] = 8'd14;
  header[39:32] = 8'd34;
  for (int i = 0; i < 8; i++) record.push_back(header[8*i+:8]);
  foreach (f[i]) record.push_back(f[i]);
  host_frames_offered++;
  if (reason != REJ_NONE) begin
    host_frames_refused++;
  end else begin
    host_expect[session].push_back(f);
    host_ip_ofs[session].push_back(14);
    host_tcp_ofs[session].push_back(34);
  end
  u_txi.send(record, now);
endtask

// a raw host frame, sent unchanged on the port in the order stored
bytes_t raw_expect[NUM_PORTS][$];

task automatic send_raw_bytes(input int port, input bytes_t f, input bit now = 0);
  bytes_t record;
  logic [63:0] header = '0;
  header[2:0] = 3'(port);
  for (int i = 0; i < 8; i++) record.push_back(header[8*i+:8]);
  foreach (f[i]) record.push_back(f[i]);
  raw_frames_offered++;
  raw_expect[port].push_back(f);
  u_txi.send(record, now);
endtask

// rules that fire on every message of the given types
task automatic always_fire_rules(input int count, input logic [31:0] type_mask,
                                 input int session = 0);
  for (int r = 0; r < count; r++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = type_mask;
    rule.session = session;
    rule.side = r % 2;
    rule.price_src = 8;
    rule.price_ofs = 16'(r);
    rule.qty = 24'(1 + r % 7);
    prog_rule(0, r, rule);
  end
endtask

// a feed frame of line A with fresh sequence numbers and FCS
function automatic tb_frame renumber(tb_frame original, logic [63:0] seq);
  tb_frame  frame = new();
  rx_info_t info = rx_parse(original.data, model.max_frame);
  bytes_t   data = original.data[0:original.data.size()-5];
  put_be(data, info.l4 + 8, 8, seq);
  put_be(data, info.l4 + 6, 2, 0);
  frame.data = with_fcs(data);
  return frame;
endfunction

// feed frames built in the testbench: line 0 is A and line 1 is B
function automatic bytes_t trade_message(logic [31:0] key, logic signed [31:0] price,
                                         logic [31:0] qty);
  bytes_t m;
  repeat (16) m.push_back(8'($urandom));
  put_be(m, 0, 2, 16);
  m[2] = 8'd3;
  put_be(m, 3, 4, key);
  put_be(m, 7, 4, price);
  put_be(m, 11, 4, qty);
  return m;
endfunction

// a message of type 7, which no table enables, of any length
function automatic bytes_t filler_message(int length);
  bytes_t m;
  repeat (length) m.push_back(8'($urandom));
  put_be(m, 0, 2, length);
  m[2] = 8'd7;
  return m;
endfunction

function automatic tb_frame feed_frame(int line, logic [63:0] seq, bytes_t messages[$]);
  tb_frame frame = new();
  bytes_t  f;
  int      count = messages.size();
  int      payload = 12;
  for (int i = 0; i < messages.size(); i++) payload += messages[i].size();
  repeat (42) f.push_back(0);
  f[0] = 8'h01;
  f[1] = 8'h00;
  f[2] = 8'h5e;
  f[3] = 8'h0a;
  f[4] = 8'h01;
  f[5] = 8'(line + 1);
  put_be(f, 6, 6, 48'h02005e100001);
  put_be(f, 12, 2, 16'h0800);
  f[14] = 8'h45;
  put_be(f, 16, 2, 28 + payload);
  put_be(f, 18, 2, 16'($urandom));
  f[22] = 8;
  f[23] = 17;
  put_be(f, 26, 4, 32'h0a010001 + line);
  put_be(f, 30, 4, 32'hef0a0101 + line);
  put_be(f, 24, 2, ~ones_sum(f, 14, 20));
  put_be(f, 34, 2, 40000 + line);
  put_be(f, 36, 2, 30001 + line);
  put_be(f, 38, 2, 8 + payload);
  repeat (12) f.push_back(0);
  put_be(f, 42, 8, seq);
  put_be(f, 50, 2, count);
  for (int i = 0; i < messages.size(); i++)
    for (int j = 0; j < messages[i].size(); j++) f.push_back(messages[i][j]);
  while (f.size() < 60) f.push_back(0);
  frame.data = with_fcs(f);
  return frame;
endfunction

// the same frame with a bad FCS
function automatic tb_frame bad_fcs(tb_frame good);
  tb_frame frame = new();
  frame.data = good.data;
  frame.data[frame.data.size()-1] ^= 8'h01;
  return frame;
endfunction

// a copy of a frame, for the other line or a second send
function automatic tb_frame copy_frame(tb_frame original, int line);
  tb_frame frame = new();
  bytes_t  f = original.data[0:original.data.size()-5];
  f[5] = 8'(line + 1);
  put_be(f, 26, 4, 32'h0a010001 + line);
  put_be(f, 30, 4, 32'hef0a0101 + line);
  put_be(f, 24, 2, 0);
  put_be(f, 24, 2, ~ones_sum(f, 14, 20));
  put_be(f, 34, 2, 40000 + line);
  put_be(f, 36, 2, 30001 + line);
  frame.data = with_fcs(f);
  return frame;
endfunction

// time on the line of a frame of the given length without FCS, with its preamble and gap
function automatic real line_cycles(int length, int port);
  int blocks = (((length > 60) ? length : 60) + 24 + 7) / 8;
  return real'(66 * blocks) / real'(word_bits(port));
endfunction

task automatic wait_sent(input int port, input int cycles = 0);
  while (rx_queue[port].size() > 0 || rx_current[port] != null) @(posedge core_clk);
  repeat (cycles) @(posedge core_clk);
endtask

// session sequence numbers and IPv4 IDs on the wire, from the frames alone
logic [31:0] wire_next[NUM_SESSIONS];
logic [15:0] wire_id_next[NUM_SESSIONS];
bit wire_started[NUM_SESSIONS];
bit check_wire_ipid;

function automatic void check_wire_seq(int session, tb_frame frame);
  int tcp = 14 + 4 * frame.data[14][3:0];
  int length = int'(get_be(frame.data, 16, 2)) + 14 - tcp - 4 * frame.data[tcp+12][7:4];
  logic [31:0] seq = 32'(get_be(frame.data, tcp + 4, 4));
  if (wire_started[session] && seq != wire_next[session])
    tb_error($sformatf(
             "invariant: session %0d frame starts at sequence %0d, the previous frame ended at %0d: %s",
             session,
             seq,
             wire_next[session],
             hex(
                 frame.data
             )
             ));
  if (check_wire_ipid && wire_started[session] && 16'(get_be(frame.data, 18, 2)) != wire_id_next[session])
    tb_error($sformatf(
             "invariant: session %0d frame has IPv4 ID %0d, the previous frame had %0d: %s",
             session, get_be(frame.data, 18, 2), wire_id_next[session] - 16'd1, hex(frame.data)));
  wire_started[session] = 1;
  wire_next[session] = seq + 32'(length);
  wire_id_next[session] = 16'(get_be(frame.data, 18, 2)) + 16'd1;
endfunction

// order frames that left with a good FCS, by session, token and key
int left_session[$];
int left_token[$];
logic [31:0] left_key[$];

function automatic void watch_frame(tb_frame frame);
  int s = find_session(frame.data, frame.port);
  template_t t;
  int length;
  if (s < 0) return;
  check_wire_seq(s, frame);
  t = model.templates[s];
  if (!fcs_ok(frame.data) || t.frame.size() == 0 || !t.field[TF_TOKEN][7] || !t.field[TF_KEY][7])
    return;
  length = (t.frame.size() < 60) ? 64 : t.frame.size() + 4;
  if (frame.data.size() != length) return;
  left_session.push_back(s);
  left_token.push_back(int'(get_be(frame.data, t.field[TF_TOKEN][6:0], 4)));
  left_key.push_back(32'(get_be(frame.data, t.field[TF_KEY][6:0], 4)));
endfunction

// The model knows every trigger verdict once the test has ended, so the frames are checked then.
function automatic void check_abortable();
  foreach (left_token[i]) begin
    ref_order order;
    if (left_token[i] < 0 || left_token[i] >= model.all_orders.size()) continue;
    order = model.all_orders[left_token[i]];
    if (order.mode == MODE_ABORTABLE && !order.trig_good && order.session == left_session[i] &&
        order.key == left_key[i])
      tb_error($sformatf(
               "invariant: order %0d left with a good FCS although its abortable trigger (port %0d frame %0d) failed",
               order.order_id,
               order.trig_port,
               order.trig_frame
               ));
  end
endfunction

// host writes of instrument risk state and limit profiles, each placed after the orders accepted
// before it
int risk_item_key[$];
int risk_item_after[$];
bit risk_item_limit[$];
logic [255:0] risk_item_entry[$];

task automatic note_risk_item(input int key, input logic [255:0] entry, input bit limit = 0);
  logic [31:0] next_id;
  reg_read(RISK_ORDER_ID, next_id);
  risk_item_key.push_back(key);
  risk_item_after.push_back(int'(next_id));
  risk_item_limit.push_back(limit);
  risk_item_entry.push_back(entry);
endtask

function automatic void apply_risk_item(ref risk_instr_t state[int], ref limit_t limits[int],
                                        ref bit touched[int], input int item);
  int k = risk_item_key[item];
  logic [255:0] entry = risk_item_entry[item];
  if (risk_item_limit[item]) begin
    limits[k] = '{max_long: entry[31:0], max_short: entry[63:32], max_qty: entry[95:64],
                  max_notional: entry[159:96], collar: entry[191:160]};
    return;
  end
  touched[k] = 1;
  if (!state.exists(k)) state[k] = '{default: 0};
  if (entry[137:136] == 1) state[k].position = entry[31:0];
  else if (entry[137:136] == 2) state[k].position += $signed(entry[31:0]);
  if (entry[139:138] == 1) state[k].notional = entry[95:32];
  else if (entry[139:138] == 2) state[k].notional += entry[95:32];
  if (entry[140]) state[k].ref_px = entry[127:96];
  if (entry[141]) state[k].profile = entry[135:128];
endfunction

// copy records of the log by order id, which is trigger order
function automatic void log_copies(ref bytes_t copies[int]);
  foreach (u_log.records[r])
  if (u_log.records[r].size() == 40 && u_log.records[r][0] == 8'h01)
    copies[int'(get_le(u_log.records[r], 4, 4))] = u_log.records[r];
endfunction

// Risk state must equal the accepted orders and the host writes applied one at a time in trigger
// order, each order within the limits the running state allows. The orders come from the log.
task automatic check_risk_replay();
  risk_instr_t state[int];
  limit_t limits[int];
  bit touched[int];
  bytes_t copies[int];
  int item = 0;
  log_copies(copies);
  foreach (copies[id]) begin
    bytes_t rec = copies[id];
    logic [63:0] beat0 = get_le(rec, 0, 8);
    logic [63:0] beat2 = get_le(rec, 16, 8);
    logic [63:0] beat3 = get_le(rec, 24, 8);
    int venue = int'(beat0[18]);
    int instr = int'(beat3[61:48]);
    int k = venue * 16384 + instr;
    bit side = beat0[17];
    logic signed [31:0] price = beat2[31:0];
    logic [31:0] qty = beat2[63:32];
    logic [31:0] magnitude;
    logic signed [33:0] position;
    logic [64:0] notional;
    limit_t limit;
    while (item < risk_item_key.size() && risk_item_after[item] <= id) begin
      apply_risk_item(state, limits, touched, item);
      item++;
    end
    if (!state.exists(k)) state[k] = '{default: 0};
    if (limits.exists(venue * 256 + state[k].profile)) limit = limits[venue*256+state[k].profile];
    else limit = '{default: 0};
    position = (side == SIDE_BUY) ? $signed(34'(state[k].position)) + $signed({2'b0, qty}) :
        $signed(34'(state[k].position)) - $signed({2'b0, qty});
    magnitude = price[31] ? 32'(-price) : 32'(price);
    notional = 65'(state[k].notional) + 65'(64'(magnitude) * 64'(qty));
    if ((side == SIDE_BUY && position > $signed({2'b0, limit.max_long})) ||
        (side != SIDE_BUY && position < -$signed({2'b0, limit.max_short})) ||
        notional > 65'(limit.max_notional) || qty == 0 || qty > limit.max_qty ||
        $signed(34'(price)) < $signed(34'(state[k].ref_px)) - $signed({2'b0, limit.collar}) ||
        $signed(34'(price)) > $signed(34'(state[k].ref_px)) + $signed({2'b0, limit.collar}))
      tb_error($sformatf(
               "invariant: order %0d (venue %0d instrument %0d, side %0d, price %0d, qty %0d) breaks its limits when applied after the orders before it",
               id,
               venue,
               instr,
               side,
               price,
               qty
               ));
    state[k].position = 32'(position);
    state[k].notional = notional[63:0];
    touched[k] = 1;
  end
  for (; item < risk_item_key.size(); item++) apply_risk_item(state, limits, touched, item);
  foreach (touched[k]) begin
    logic [255:0] entry;
    int v = k / 16384;
    int i = k % 16384;
    tbl_read(TBL_RISK_INSTR, k, entry);
    if ($signed(entry[31:0]) != state[k].position || entry[95:32] != state[k].notional)
      tb_error($sformatf(
               "invariant: instrument %0d of venue %0d holds position %0d notional %0d, the accepted orders give %0d and %0d",
               i,
               v,
               $signed(
                   entry[31:0]
               ),
               entry[95:32],
               state[k].position,
               state[k].notional
               ));
  end
endtask

// Each decided message of a venue is decided once, in increasing order and never inside a
// reported gap. Reject records carry the number. Orders carry none, so each logged order takes
// the lowest unused decision that the model saw with its venue, trigger frame, instrument, price
// and quantity. Where the model follows every frame, each of its decisions must be seen.
bit decisions_exact = 1;

function automatic string decision_key(int venue, int port, int frame, int instr,
                                       logic [31:0] price, logic [31:0] qty);
  return $sformatf("%0d/%0d/%0d/%0d/%0d/%0d", venue, port, frame & 16'hffff, instr, price, qty);
endfunction

task automatic check_decision_order();
  logic [63:0] last_order[NUM_VENUES];
  logic [63:0] last_reject[NUM_VENUES];
  bit seen_order[NUM_VENUES];
  bit seen_reject[NUM_VENUES];
  int decided[logic [64:0]];
  int candidates[string][$];
  bit known[logic [64:0]];
  bytes_t copies[int];
  logic [63:0] gap_first[$], gap_count[$];
  int gap_venue[$];
  logic [31:0] lost;
  foreach (u_event.records[r]) begin
    logic [63:0] beat0, beat1;
    if (u_event.records[r].size() != 16) continue;
    beat0 = get_le(u_event.records[r], 0, 8);
    beat1 = get_le(u_event.records[r], 8, 8);
    if (beat0[3:0] != FEV_GAP) continue;
    gap_venue.push_back(int'(beat0[8]));
    gap_first.push_back(beat1);
    gap_count.push_back(64'(beat0[63:32]));
  end
  foreach (model.decided_seq[d]) begin
    candidates[decision_key(
        model.decided_venue[d], model.decided_port[d], model.decided_frame[d],
        model.decided_instr[d], model.decided_price[d], model.decided_qty[d]
    )].push_back(d);
    known[{1'(model.decided_venue[d]), model.decided_seq[d]}] = 1;
  end

  log_copies(copies);
  foreach (copies[id]) begin
    logic [63:0] beat0 = get_le(copies[id], 0, 8);
    logic [63:0] beat2 = get_le(copies[id], 16, 8);
    logic [63:0] beat3 = get_le(copies[id], 24, 8);
    int venue = int'(beat0[18]);
    string key = decision_key(venue, int'(beat0[22:20]), int'(beat3[47:32]), int'(beat3[61:48]),
                              beat2[31:0], beat2[63:32]);
    logic [63:0] seq;
    if (!candidates.exists(key) || candidates[key].size() == 0) begin
      tb_error($sformatf(
               "invariant: order %0d (venue %0d port %0d frame %0d instrument %0d) matches no message that reached decision",
               id, venue, beat0[22:20], beat3[47:32], beat3[61:48]));
      continue;
    end
    seq = model.decided_seq[candidates[key].pop_front()];
    if (seen_order[venue] && seq <= last_order[venue])
      tb_error($sformatf("invariant: order %0d decided message %0d of venue %0d after message %0d",
                         id, seq, venue, last_order[venue]));
    if (decided.exists({1'(venue), seq}))
      tb_error($sformatf("invariant: message %0d of venue %0d decided twice (order %0d)", seq,
                         venue, id));
    decided[{1'(venue), seq}]++;
    seen_order[venue] = 1;
    last_order[venue] = seq;
  end
  foreach (u_reject.records[r]) begin
    logic [63:0] beat0, seq;
    int venue;
    if (u_reject.records[r].size() != 32) continue;
    beat0 = get_le(u_reject.records[r], 0, 8);
    seq = get_le(u_reject.records[r], 16, 8);
    venue = int'(beat0[8]);
    if (seen_reject[venue] && seq <= last_reject[venue])
      tb_error($sformatf("invariant: reject record %0d decided message %0d of venue %0d after message %0d",
                         r, seq, venue, last_reject[venue]));
    if (decided.exists({1'(venue), seq}))
      tb_error($sformatf("invariant: message %0d of venue %0d decided twice (reject record %0d)",
                         seq, venue, r));
    else if (!known.exists({1'(venue), seq}))
      tb_error($sformatf("invariant: reject record %0d decided message %0d of venue %0d, which the feed never delivered to decision",
                         r, seq, venue));
    decided[{1'(venue), seq}]++;
    seen_reject[venue] = 1;
    last_reject[venue] = seq;
  end
  foreach (decided[key])
    foreach (gap_first[g])
      if (key[64] == 1'(gap_venue[g]) && key[63:0] >= gap_first[g] &&
          key[63:0] - gap_first[g] < gap_count[g])
        tb_error($sformatf(
                 "invariant: message %0d of venue %0d decided and reported in the gap %0d to %0d",
                 key[63:0],
                 gap_venue[g],
                 gap_first[g],
                 gap_first[g] + gap_count[g] - 1
                 ));

  // every decision once, while no reject record was lost
  reg_read(HOST_REJ_LOST, lost);
  if (decisions_exact && lost == 0)
    foreach (known[key])
      if (!decided.exists(key))
        tb_error($sformatf("invariant: message %0d of venue %0d reached decision in the model but no order or reject record carries it",
                           key[63:0], key[64]));
endtask

// clears what the scoreboard keeps of the traffic before a core reset
function automatic void restart_scoreboard();
  foreach (wire_started[s]) wire_started[s] = 0;
  risk_item_key.delete();
  risk_item_after.delete();
  risk_item_limit.delete();
  risk_item_entry.delete();
  left_session.delete();
  left_token.delete();
  left_key.delete();
  u_log.records.delete();
  u_slow.records.delete();
  u_event.records.delete();
  u_reject.records.delete();
  orders_sent = 0;
  host_sent = 0;
  host_frames_offered = 0;
  host_frames_refused = 0;
  raw_frames_offered = 0;
  foreach (port_orders_sent[p]) port_orders_sent[p] = 0;
  foreach (port_host_sent[p]) port_host_sent[p] = 0;
  foreach (port_aborted[p]) port_aborted[p] = 0;
  foreach (port_retries[p]) port_retries[p] = 0;
  foreach (port_trailer_aborts[p]) port_trailer_aborts[p] = 0;
  foreach (port_early_aborts[p]) port_early_aborts[p] = 0;
  retry_edge.delete();
  foreach (raw_expect[p]) raw_expect[p].delete();
  aborted_orders.delete();
  sent_seq.delete();
  sent_id.delete();
  sent_edge.delete();
  latency.delete();
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    host_expect[s].delete();
    host_ip_ofs[s].delete();
    host_tcp_ofs[s].delete();
  end
endfunction

// ord PORT_REFUSED, the register after ERRORS
localparam logic [15:0] ORD_PORT_REFUSED_ADDR = ORD_ERRORS + 16'h4;

// counts of the host queues, order ports and line fronts
int host_frames_offered;
int host_frames_refused;
int raw_frames_offered;
int port_orders_sent[NUM_PORTS];
int port_host_sent[NUM_PORTS];
bit port_impaired[NUM_PORTS];

task automatic check_more_counters();
  int slow_total = 0;
  for (int v = 0; v < NUM_VENUES; v++)
    expect_counter(venue_addr(8'(v), FEED_EVENTS_LOST), 0, "feed events lost");
  for (int p = 0; p < NUM_FEED_PORTS; p++) begin
    expect_counter(port_addr(8'(p), MAC_RX_PREAMBLE), model.verdicts[p][VERDICT_PREAMBLE],
                   "preamble errors");
    expect_counter(port_addr(8'(p), MAC_RX_ERROR), model.verdicts[p][VERDICT_ERROR],
                   "frames with an error");
    expect_counter(port_addr(8'(p), MAC_RX_CUT), model.verdicts[p][VERDICT_CUT], "frames cut");
    expect_counter(port_addr(8'(p), PARSE_FILTER_DROP), 0, "frames dropped by a filter action");
    if (!port_impaired[p]) begin
      expect_counter(port_addr(8'(p), PCS_RX_LOCK_LOSSES), 0, "lock losses");
      expect_counter(port_addr(8'(p), PCS_RX_ERRORED_BLOCKS), 0, "errored blocks");
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    slow_total += model.slow_frames[p].size();
    expect_counter(port_addr(8'(p), PCS_TX_FRAMES), port_orders_sent[p] + port_host_sent[p],
                   "frames sent");
    expect_counter(port_addr(8'(p), PCS_TX_ABORTS), port_aborted[p], "frames aborted");
    expect_counter(port_addr(8'(p), PCS_TX_UNDERRUNS), 0, "underruns");
  end
  for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
    int p = NUM_FEED_PORTS + o;
    expect_counter(port_addr(8'(p), ORD_PORT_TX_FRAMES), port_orders_sent[p] + port_host_sent[p],
                   "order port frames");
    expect_counter(port_addr(8'(p), ORD_PORT_HOST_FRAMES), port_host_sent[p], "order port host frames");
    expect_counter(port_addr(8'(p), ORD_PORT_ABORTS), port_aborted[p], "order port aborts");
  end
  expect_counter(HOST_TXI_FRAMES, host_frames_offered + raw_frames_offered,
                 "host frames passed to ord");
  expect_counter(ORD_TXI_DISCARDS, 0, "host frames discarded");
  expect_counter(ORD_PORT_REFUSED_ADDR, model.port_refusals, "host frames refused for another port");
  expect_counter(ORD_REFUSED, host_frames_refused - model.port_refusals, "host frames refused");
  expect_counter(RISK_GRANTED, host_frames_offered - host_frames_refused,
                 "host frame reservations");
  expect_counter(RISK_REFUSED, host_frames_refused, "host frame refusals");
  expect_counter(ORD_LOG_ORDERS, model.all_orders.size(), "orders logged");
  expect_counter(HOST_LOG_RECORDS, 2 * model.all_orders.size(), "log records");
  expect_counter(HOST_EVT_RECORDS, model.events.size() + model.ord_events.size(), "event records");
  expect_counter(HOST_EVT_MERGED, 0, "events merged");
  expect_counter(HOST_EVT_LOST, 0, "events lost");
  expect_counter(HOST_REJ_RECORDS, model.rejects.size(), "reject records");
  expect_counter(HOST_REJ_LOST, 0, "reject records lost");
  expect_counter(HOST_SLOW_FRAMES, slow_total, "slow-path frames");
  expect_counter(HOST_SLOW_DROPPED, 0, "slow-path frames dropped");
endtask

// slow-path records against the model's frames for the host, port by port
task automatic check_slow_path();
  int next[NUM_PORTS];
  foreach (u_slow.records[r]) begin
    bytes_t rec = u_slow.records[r];
    logic [63:0] beat0;
    int port, length;
    tb_frame expected;
    int verdict;
    bit cut;
    bit same;
    if (rec.size() < 16) begin
      tb_error($sformatf("slow-path record %0d of %0d bytes", r, rec.size()));
      continue;
    end
    beat0 = get_le(rec, 0, 8);
    port = int'(beat0[2:0]);
    length = int'(beat0[31:16]);
    if (port >= NUM_PORTS || next[port] >= model.slow_frames[port].size()) begin
      tb_error($sformatf("unexpected slow-path frame of port %0d: %s", port, hex(rec)));
      continue;
    end
    expected = model.slow_frames[port][next[port]];
    verdict = model.slow_verdicts[port][next[port]];
    cut = model.slow_cut[port][next[port]];
    next[port]++;
    same = (cut ? length <= expected.data.size() : length == expected.data.size()) &&
        rec.size() == 16 + length &&
        beat0[11:8] == 4'(verdict) && beat0[15] == (verdict == VERDICT_GOOD) &&
        beat0[47:32] == 16'(expected.frame_id);
    for (int i = 0; same && i < length; i++) if (rec[16+i] != expected.data[i]) same = 0;
    if (same && !rx_stamp_ok(get_le(rec, 8, 8), expected))
      tb_error($sformatf(
               "slow-path frame %0d of port %0d: RX timestamp %0d, expected %0d (start beat in cycle %0d)",
               next[port] - 1,
               port,
               get_le(
                   rec, 8, 8
               ),
               rx_stamp(
                   expected.sof_cycle
               ),
               expected.sof_cycle
               ));
    if (!same)
      tb_error($sformatf(
               "slow-path frame %0d of port %0d: %s, expected frame %0d verdict %0d: %s",
               next[port] - 1,
               port,
               hex(
                   rec
               ),
               expected.frame_id,
               verdict,
               hex(
                   expected.data
               )
               ));
  end
  for (int p = 0; p < NUM_PORTS; p++)
    if (next[p] != model.slow_frames[p].size())
      tb_error($sformatf("port %0d: %0d slow-path frames, expected %0d", p, next[p],
                         model.slow_frames[p].size()));
endtask
