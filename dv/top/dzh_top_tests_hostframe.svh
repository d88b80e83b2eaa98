`ifndef DZH_BUILD_SMALL
// lengths that end on a 64-byte boundary or one byte past it
int hostframe_edges[7] = '{64, 65, 128, 129, 192, 193, 256};

// what each port still has to offer: length, session (-1 for a raw frame) and whether the next
// frame goes to the same port
int hostframe_length[NUM_PORTS][$];
int hostframe_session[NUM_PORTS][$];
bit hostframe_chain[NUM_PORTS][$];

int hostframe_offered[NUM_PORTS];
longint hostframe_bytes[NUM_PORTS];
int hostframe_base[NUM_PORTS];
int hostframe_next[NUM_PORTS];
int hostframe_checked[NUM_PORTS];
bit hostframe_scoring;
bit hostframe_raw_only;

// At least two lengths in five lie on the edges and the rest are spread from the lowest length
// up to 256. Runs of three frames of at most 40 bytes are placed among them, because only such
// frames reach the port faster than a 25G line sends them, so only they fill both buffers there.
function automatic void hostframe_plan(int port, int frames, int runs, int lowest = 1,
                                       int session_a = -1, int session_b = -1,
                                       int raw_percent = 100, int wrong_session = -1,
                                       int wrong_percent = 0);
  hostframe_length[port].delete();
  hostframe_session[port].delete();
  hostframe_chain[port].delete();
  for (int i = 0; i < frames; i++) begin
    int length = (i % 5 < 2) ? hostframe_edges[$urandom_range(6)] : $urandom_range(256, 1);
    int session = -1;
    int draw = $urandom_range(99);
    if (draw < wrong_percent) session = wrong_session;
    else if (draw >= raw_percent) session = $urandom_range(1) ? session_a : session_b;
    if (session >= 0 && length < lowest) length = $urandom_range(256, lowest);
    hostframe_length[port].push_back(length);
    hostframe_session[port].push_back(session);
    hostframe_chain[port].push_back(0);
  end
  for (int r = 0; r < runs; r++) begin
    int at = $urandom_range(hostframe_length[port].size());
    for (int k = 0; k < 3; k++) begin
      hostframe_length[port].insert(at + k, $urandom_range(40, 1));
      hostframe_session[port].insert(at + k, -1);
      hostframe_chain[port].insert(at + k, k < 2);
    end
  end
endfunction

// a raw frame tagged with its port and number, of the local experimental ethertype where it is
// long enough, so that no dissector or TCP check claims it
function automatic bytes_t hostframe_raw(int port, int number, int length);
  bytes_t f;
  repeat (length) f.push_back(8'($urandom));
  if (length >= 14) begin
    put_be(f, 0, 6, 48'h02_00_00_00_00_fe);
    put_be(f, 6, 6, 48'h02_00_00_00_01_00 + 48'(port));
    put_be(f, 12, 2, 16'h88b5);
  end else if (length == 13) begin
    f[12] = 8'h88;
  end
  if (length >= 18) put_be(f, 14, 4, {8'(port), 24'(number)});
  return f;
endfunction

// the port with work left and the fewest frames waiting, ties at random
function automatic int hostframe_pick();
  int best = -1;
  int best_load = 0;
  int ties = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int load;
    if (hostframe_length[p].size() == 0) continue;
    load = hostframe_offered[p] - (tx_all[p].size() - hostframe_base[p]);
    if (best < 0 || load < best_load) begin
      best = p;
      best_load = load;
      ties = 1;
    end else if (load == best_load) begin
      ties++;
      if ($urandom_range(ties - 1) == 0) best = p;
    end
  end
  return best;
endfunction

// raw frames in the order offered, padded to 60 bytes, with a good FCS
function automatic void hostframe_raw_seen(tb_frame frame);
  int p = frame.port;
  if (frame.aborted)
    tb_error($sformatf("port %0d: frame %0d aborted on the wire: %s", p, hostframe_checked[p],
                       hex(frame.data)));
  if (raw_expect[p].size() == 0) begin
    tb_error($sformatf("port %0d: frame %0d is beyond the %0d raw frames offered: %s", p,
                       hostframe_checked[p], hostframe_offered[p], hex(frame.data)));
    return;
  end
  if (!same_frame(frame.data, raw_expect[p][0]))
    tb_error($sformatf("port %0d: frame %0d on the wire is %s, expected the %0d-byte raw frame %s",
                       p, hostframe_checked[p], hex(frame.data), raw_expect[p][0].size(),
                       hex(raw_expect[p][0])));
  void'(raw_expect[p].pop_front());
  port_host_sent[p]++;
  hostframe_checked[p]++;
endfunction

// Each port's frames are taken in wire order from the first frame after the rate change. Order
// port frames of the mixed test go through the order scoreboard, which waits for the model.
task automatic hostframe_scorer();
  longint waited[NUM_PORTS];
  forever begin
    @(posedge core_clk);
    if (!hostframe_scoring) continue;
    for (int p = 0; p < NUM_PORTS; p++)
      while (hostframe_next[p] < tx_all[p].size()) begin
        tb_frame frame = tx_all[p][hostframe_next[p]];
        if (hostframe_raw_only || p < NUM_FEED_PORTS) begin
          hostframe_raw_seen(frame);
        end else if (!score_frame(frame, waited[p] > 20000)) begin
          waited[p]++;
          break;
        end else begin
          hostframe_checked[p]++;
        end
        waited[p] = 0;
        hostframe_next[p]++;
      end
  end
endtask

initial hostframe_scorer();

// Stalls of the injection stream. The slice ahead of ord holds two beats, so while it refuses a
// beat its head is the older of the last two beats taken. Ord stalls only at a header whose port
// has no free buffer, so that head must be a header, and its port had both buffers full.
bit hostframe_watch;
bit hostframe_header_next = 1;
bit hostframe_taken_header[2];
logic [2:0] hostframe_taken_port[2];
longint hostframe_full_stalls[NUM_PORTS];
longint hostframe_data_stalls;
longint hostframe_stall_cycles;
longint hostframe_sending[NUM_PORTS+1];

always @(posedge core_clk) begin
  if (core_rst) begin
    hostframe_header_next = 1;
  end else begin
    if (hostframe_watch) begin
      automatic int open = 0;
      for (int p = 0; p < NUM_PORTS; p++) if (tx_open[p]) open++;
      hostframe_sending[open]++;
      if (txi_tvalid && !txi_tready) begin
        hostframe_stall_cycles++;
        if (hostframe_taken_header[0]) hostframe_full_stalls[hostframe_taken_port[0]]++;
        else hostframe_data_stalls++;
      end
    end
    if (txi_tvalid && txi_tready) begin
      hostframe_taken_header[0] = hostframe_taken_header[1];
      hostframe_taken_port[0] = hostframe_taken_port[1];
      hostframe_taken_header[1] = hostframe_header_next;
      hostframe_taken_port[1] = txi_tdata[2:0];
      hostframe_header_next = txi_tlast;
    end
  end
end

// scoring from the frames after the rate change
function automatic void hostframe_start(bit raw_only);
  for (int p = 0; p < NUM_PORTS; p++) begin
    hostframe_base[p] = tx_all[p].size();
    hostframe_next[p] = tx_all[p].size();
    hostframe_checked[p] = 0;
    hostframe_offered[p] = 0;
    hostframe_bytes[p] = 0;
    hostframe_full_stalls[p] = 0;
  end
  foreach (hostframe_sending[k]) hostframe_sending[k] = 0;
  hostframe_data_stalls = 0;
  hostframe_stall_cycles = 0;
  hostframe_raw_only = raw_only;
  check_tx_frames = 0;
  hostframe_scoring = 1;
  hostframe_watch = 1;
endfunction

task automatic hostframe_drained(input int cycles);
  int guard = 0;
  bit busy = 1;
  while (busy && guard < 200000) begin
    busy = 0;
    @(posedge core_clk);
    guard++;
    for (int p = 0; p < NUM_PORTS; p++)
      if (raw_expect[p].size() > 0 || hostframe_next[p] < tx_all[p].size()) busy = 1;
    for (int s = 0; s < NUM_SESSIONS; s++) if (host_expect[s].size() > 0) busy = 1;
  end
  if (busy) tb_error("host frames still waiting for the wire");
  repeat (cycles) @(posedge core_clk);
endtask

function automatic void hostframe_report(string what);
  string line = "";
  longint total = 0;
  foreach (hostframe_sending[k]) begin
    line = {line, $sformatf(" %0d:%0d", k, hostframe_sending[k])};
    total += hostframe_sending[k];
  end
  for (int p = 0; p < NUM_PORTS; p++)
    $display("HOSTFRAMES %s port %0d: %0d frames, %0d bytes offered, %0d frames checked on the wire, %0d stall cycles with both buffers full",
             what, p, hostframe_offered[p], hostframe_bytes[p], hostframe_checked[p],
             hostframe_full_stalls[p]);
  $display("HOSTFRAMES %s: ports sending at once, cycles:%s of %0d; injection stalled %0d cycles",
           what, line, total, hostframe_stall_cycles);
  if (hostframe_data_stalls != 0)
    tb_error($sformatf("the injection stream stalled %0d cycles with a data beat at the head of the slice",
                       hostframe_data_stalls));
endfunction

// every RX clock at the +ppm= offset, 0 when not given
function automatic int hostframe_ppm();
  int ppm = 0;
  void'($value$plusargs("ppm=%d", ppm));
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = real'(ppm);
  return ppm;
endfunction

// one raw frame from a port's plan
task automatic hostframe_offer_raw(input int port, input int length);
  bytes_t f = hostframe_raw(port, hostframe_offered[port], length);
  hostframe_offered[port]++;
  hostframe_bytes[port] += length;
  send_raw_bytes(port, f, 1);
endtask

// Raw frames on every port, back to back on the stream at full rate.
task automatic test_hostframe_all_ports();
  int frames;
  int runs;
  int port = -1;
  bit chained = 0;
  int ppm;
  string what;
  ppm = hostframe_ppm();
  start_up();
  read_pairs("f25o25");
  if (!$value$plusargs("frames=%d", frames)) frames = 400;
  if (!$value$plusargs("runs=%d", runs)) runs = 16;
  set_pair_rates(pair_feed[0], pair_order[0]);
  what = $sformatf("%s at %0d ppm", pair_name(), ppm);
  u_txi.stall_percent = 0;
  hostframe_start(1);
  for (int p = 0; p < NUM_PORTS; p++) hostframe_plan(p, frames, runs);

  forever begin
    int length;
    if (!chained) port = hostframe_pick();
    if (port < 0) break;
    length = hostframe_length[port].pop_front();
    void'(hostframe_session[port].pop_front());
    chained = hostframe_chain[port].pop_front();
    hostframe_offer_raw(port, length);
  end

  // Whether the planned runs fill both buffers of a port depends on what the other ports have
  // in flight, so a port that missed is given further runs of three short frames on its own.
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 0; r < 32 && hostframe_full_stalls[p] == 0; r++) begin
      for (int k = 0; k < 3; k++) hostframe_offer_raw(p, $urandom_range(40, 1));
      repeat (200) @(posedge core_clk);
    end
  hostframe_drained(200);
  hostframe_watch = 0;
  u_txi.stall_percent = 20;

  hostframe_report(what);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (hostframe_checked[p] != hostframe_offered[p])
      tb_error($sformatf("port %0d: %0d frames on the wire, %0d offered", p, hostframe_checked[p],
                         hostframe_offered[p]));
    if (hostframe_offered[p] < frames)
      tb_error($sformatf("port %0d: %0d frames offered, the case needs %0d", p,
                         hostframe_offered[p], frames));
    if (hostframe_full_stalls[p] == 0)
      tb_error($sformatf("port %0d never had both buffers full, so the case missed its aim", p));
    if (tx_lost[p].size() != 0 || tx_c49_lost[p] != 0)
      tb_error($sformatf("port %0d: %0d frames lost behind an error block", p, tx_lost[p].size()));
  end
endtask

// session host frames, with their holds and releases
localparam int HOSTFRAME_WINDOW = 700;
bytes_t hostframe_refused[NUM_SESSIONS][$];
logic [31:0] hostframe_acked[NUM_SESSIONS];
int hostframe_held_items[NUM_SESSIONS];
int hostframe_releases;
bit hostframe_diverged;
int hostframe_acks;
int hostframe_reasons[int];

function automatic logic [31:0] hostframe_holds();
  logic [31:0] holds = '0;
  for (int s = 0; s < NUM_SESSIONS; s++) holds[s] = model.host_held[s];
  return holds;
endfunction

// the first refusal event that differs from the model's, to tell which request went astray
function automatic void hostframe_refusal_diff();
  int next = 0;
  foreach (u_event.records[r]) begin
    logic [63:0] beat0 = get_le(u_event.records[r], 0, 8);
    logic [63:0] beat1 = get_le(u_event.records[r], 8, 8);
    ref_event expected;
    if (beat0[3:0] != FEV_HOST_REFUSED) continue;
    while (next < model.ord_events.size() && model.ord_events[next].kind != FEV_HOST_REFUSED) next++;
    if (next >= model.ord_events.size()) begin
      $display("refusal of session %0d port %0d reason %0d has no refusal of the model", beat0[11:9],
               beat1[2:0], beat0[63:32]);
      return;
    end
    expected = model.ord_events[next++];
    if (beat0[11:9] != 3'(expected.session) || beat1 != expected.first_seq ||
        beat0[63:32] != expected.count) begin
      $display("refusal of session %0d port %0d reason %0d, the model refuses session %0d port %0d reason %0d",
               beat0[11:9], beat1[2:0], beat0[63:32], expected.session, expected.first_seq,
               expected.count);
      return;
    end
  end
endfunction

task automatic hostframe_check_holds(input string what);
  logic [31:0] holds;
  reg_read(RISK_HOST_HOLD, holds);
  if (holds != hostframe_holds()) begin
    tb_error($sformatf("sessions held %s: RISK_HOST_HOLD reads %h, the model holds %h", what, holds,
                       hostframe_holds()));
    hostframe_refusal_diff();
    hostframe_diverged = 1;
  end
endtask

task automatic hostframe_offer_session(input int port, input int session, input int length,
                                       input bytes_t f, input bit keep);
  int refused = host_frames_refused;
  send_host_bytes(session, f, 1, port);
  if (verbose)
    $display("host frame of session %0d on port %0d, %0d bytes: %s, window %0d used", session, port,
             f.size() - 54, (host_frames_refused != refused) ? "refused" : "granted",
             model.window_used[session]);
  hostframe_offered[port]++;
  hostframe_bytes[port] += length;
  if (host_frames_refused != refused) begin
    hostframe_reasons[model.held_reason[session]]++;
    if (keep) hostframe_refused[session].push_back(f);
  end
endtask

// every reservation answered, so that a release cannot meet a request
task automatic hostframe_answered();
  logic [31:0] granted, refused;
  for (int i = 0; i < 1000; i++) begin
    reg_read(RISK_GRANTED, granted);
    reg_read(RISK_REFUSED, refused);
    if (granted + refused == 32'(host_frames_offered)) return;
    repeat (16) @(posedge core_clk);
  end
  tb_error($sformatf("%0d of %0d session host frames answered", granted + refused,
                     host_frames_offered));
endtask

// the acknowledgement must be taken as SND_UNA with the new peer window
task automatic hostframe_check_ack(input int session, input logic [31:0] ack);
  logic [31:0] una, window, good;
  int port = NUM_FEED_PORTS + model.sessions[session].port;
  reg_read(session_addr(8'(session), ORD_SESSION_SND_UNA), una);
  reg_read(session_addr(8'(session), ORD_SESSION_PEER_WND), window);
  if (una != ack || window != HOSTFRAME_WINDOW) begin
    reg_read(port_addr(8'(port), MAC_RX_GOOD), good);
    tb_error($sformatf(
             "session %0d: SND_UNA %0d and PEER_WND %0d after an acknowledgement of %0d with window %0d on port %0d (%s), MAC_RX GOOD %0d of %0d",
             session, una, window, ack, HOSTFRAME_WINDOW, port, pair_name(), good,
             model.verdicts[port][VERDICT_GOOD]));
    hostframe_diverged = 1;
  end
endtask

// The exchange acknowledges every byte sent and opens the window again. The frames granted before
// must have left first, because the acknowledgement names the model's next sequence number.
task automatic hostframe_ack(input int session);
  logic [31:0] ack;
  int guard = 0;
  while (host_expect[session].size() > 0 && guard < 20000) begin
    @(posedge core_clk);
    guard++;
  end
  ack = model.snd_nxt[session];
  if (ack == hostframe_acked[session]) return;
  send_peer_ack(session, ack, 16'(HOSTFRAME_WINDOW));
  hostframe_check_ack(session, ack);
  model.window_used[session] -= longint'(ack - hostframe_acked[session]);
  hostframe_acked[session] = ack;
  foreach (peer_sessions[i])
    if (peer_sessions[i].local_port == model.sessions[session].local_port)
      peer_sessions[i].right_edge = ack + HOSTFRAME_WINDOW;
  hostframe_acks++;
  if (verbose) $display("session %0d acknowledged up to %0d", session, ack);
endtask

// release a held session and send its refused frames again on its own port
task automatic hostframe_release(input int session);
  bytes_t again[$];
  int port = NUM_FEED_PORTS + model.sessions[session].port;
  hostframe_answered();
  hostframe_check_holds("before a release");
  if (model.held_reason[session] == REJ_WINDOW) hostframe_ack(session);
  release_host_hold(session);
  hostframe_check_holds("after a release");
  if (verbose) $display("session %0d released", session);
  hostframe_releases++;
  hostframe_held_items[session] = 0;
  again = hostframe_refused[session];
  hostframe_refused[session].delete();
  foreach (again[i]) hostframe_offer_session(port, session, again[i].size(), again[i], 0);
endtask

// Session host frames on both order ports, refused for the window, the hold or the wrong port,
// raw frames on the feed ports and a few on the order ports, and orders of triggers on both
// venues, all at once. Sessions 0 and 1 take orders and host frames, 4 and 5 orders only, and 2
// and 3 host frames only, with a window of 700 bytes that the test acknowledges itself.
task automatic test_hostframe_mixed();
  int frames;
  int packets;
  int port = -1;
  bit chained = 0;
  int order_sessions[4] = '{0, 1, 4, 5};
  int orders_before;
  int ppm;
  string what;
  ppm = hostframe_ppm();
  start_up();
  check_wire_ipid = 1;
  read_pairs("f25o25");
  if (!$value$plusargs("frames=%d", frames)) frames = 150;
  if (!$value$plusargs("packets=%d", packets)) packets = 120;
  set_pair_rates(pair_feed[0], pair_order[0]);
  what = $sformatf("%s at %0d ppm", pair_name(), ppm);
  peer_ack_enable = 0;
  model.check_window = 1;
  setup_large(8);
  for (int s = 0; s < 6; s++) begin
    if (s == 2 || s == 3) setup_session(s, s % NUM_ORDER_PORTS, MODE_IMMEDIATE, HOSTFRAME_WINDOW, 0);
    else setup_session(s, s % NUM_ORDER_PORTS, MODE_IMMEDIATE);
    hostframe_acked[s] = model.sessions[s].iss;
  end
  for (int v = 0; v < NUM_VENUES; v++)
    for (int i = 0; i < 8; i++) trade_rule(v, i, order_sessions[i % 4], 1'(i / 4), 20);

  u_txi.stall_percent = 5;
  hostframe_start(0);
  for (int p = 0; p < NUM_FEED_PORTS; p++) hostframe_plan(p, frames, 4);
  for (int o = 0; o < NUM_ORDER_PORTS; o++)
    hostframe_plan(NUM_FEED_PORTS + o, frames, 0, 55, o, o + 2, 10, 1 - o, 3);
  orders_before = model.all_orders.size();

  fork
    trade_burst(packets, 8);
    begin
      forever begin
        int length, session;
        if (!chained) begin
          for (int s = 0; s < 4; s++)
            if (model.host_held[s] && hostframe_held_items[s]++ >= 4 + $urandom_range(6))
              hostframe_release(s);
          port = hostframe_pick();
        end
        if (port < 0 || hostframe_diverged) break;
        length = hostframe_length[port].pop_front();
        session = hostframe_session[port].pop_front();
        chained = hostframe_chain[port].pop_front();
        if (session < 0) hostframe_offer_raw(port, length);
        else hostframe_offer_session(port, session, length, make_host_frame(session, length - 54), 1);
      end
      if (hostframe_diverged) burst_stop = 1;
    end
  join

  // Once the design has left the model, every later grant is in doubt, so the test ends there
  // with the errors it has.
  if (hostframe_diverged) begin
    finish_orders = 0;
    finish_counters = 0;
    hostframe_watch = 0;
    hostframe_report(what);
    return;
  end
  wait_settled(400);
  hostframe_drained(200);
  hostframe_answered();
  hostframe_check_holds("at the end");
  hostframe_watch = 0;
  u_txi.stall_percent = 20;

  hostframe_report(what);
  $display("HOSTFRAMES %s: %0d orders, %0d session frames sent, %0d refused (%0d REJ_WINDOW, %0d REJ_WRONG_PORT), %0d releases, %0d acknowledgements",
           what, model.all_orders.size() - orders_before, host_sent, host_frames_refused,
           hostframe_reasons.exists(REJ_WINDOW) ? hostframe_reasons[REJ_WINDOW] : 0,
           hostframe_reasons.exists(REJ_WRONG_PORT) ? hostframe_reasons[REJ_WRONG_PORT] : 0,
           hostframe_releases, hostframe_acks);
  for (int p = 0; p < NUM_PORTS; p++)
    if (tx_lost[p].size() != 0 || tx_c49_lost[p] != 0)
      tb_error($sformatf("port %0d: %0d frames lost behind an error block", p, tx_lost[p].size()));
  if (!hostframe_reasons.exists(REJ_WINDOW) || !hostframe_reasons.exists(REJ_WRONG_PORT) ||
      hostframe_releases == 0 || hostframe_acks == 0 || model.all_orders.size() - orders_before < packets)
    tb_error("the case needs window and wrong-port refusals, releases, acknowledgements and an order per packet");
endtask

// Slow-path frames on order port 0 at 25G, each with a runt five characters behind it. Every
// frame is 3 modulo 4 bytes long, so its terminate falls in lane 3 or 7 and the runt starts
// exactly five characters later. A runt of one or two bytes can then lie whole in the RX word
// after the frame's last word and close in the beat after the frame's last beat, and every other
// frame ends 3 bytes past a 32-byte row, so that its last beat can queue two rows. Runts of three
// to five bytes start in the frame's last word at some word phases.
function automatic tb_frame slow_runt_frame(int number, int length);
  bytes_t d;
  repeat (length - 4) d.push_back(8'($urandom));
  put_be(d, 0, 6, 48'h02_00_00_00_00_fe);
  put_be(d, 6, 6, 48'h02_00_00_00_02_00 + 48'(number[15:0]));
  put_be(d, 12, 2, 16'h88b5);
  put_be(d, 14, 4, 32'(number));
  return make_frame(with_fcs(d));
endfunction

function automatic tb_frame slow_runt(int length);
  bytes_t d;
  repeat (length) d.push_back(8'($urandom));
  return make_frame(d);
endfunction

task automatic test_host_slow_runt();
  int pairs;
  int port = NUM_FEED_PORTS;
  int whole = 0;
  int whole_edges = 0;
  int shared = 0;
  int records = 0;
  start_up();
  if (!$value$plusargs("frames=%d", pairs)) pairs = 300;
  set_pair_rates(0, 1);
  rx_ipg[port] = 5;
  u_slow.stall_percent = 10;

  for (int n = 0; n < pairs; n++) begin
    int rows = $urandom_range(8, 2);
    int tail = (n % 2 == 0) ? 3 : 4 * $urandom_range(7, 0) + 3;
    tb_frame first = slow_runt_frame(n, 32 * rows + tail);
    tb_frame second = slow_runt((n % 3 == 2) ? $urandom_range(5, 3) : $urandom_range(2, 1));
    realtime word = CORE_PERIOD * (1.0 - rx_ppm[port] * 1.0e-6);
    realtime first_end, second_start, second_end;
    int guard = 0;
    send_frame(port, first);
    send_frame(port, second);
    wait_frame_done(second);
    while (second.sof_cycle < 0 && guard < 20) begin
      @(posedge core_clk);
      guard++;
    end
    first_end = first.byte_time[first.data.size()-1];
    second_start = second.sof_time;
    second_end = second.byte_time[second.data.size()-1];

    // The RX BFM takes an entry with a start and an end for the end of one frame and the start
    // of the next, and so places the start beat of a runt that lies whole in one word a cycle
    // after the read of that entry. The RX PCS reads such an entry in one beat, so the
    // runt's RX stamp is predicted from that read.
    if (second_start == second_end && second_start != first_end) begin
      second.sof_cycle--;
      whole++;
      if (second_start - first_end < 1.5 * word && tail == 3) whole_edges++;
    end
    if (second_start == first_end) shared++;

    if (verbose)
      $display("pair %0d: A %0d bytes, runt %0d bytes, runt start beat %0d, A last byte %0t, runt start %0t, runt last byte %0t",
               n, first.data.size(), second.data.size(), second.sof_cycle, first_end,
               second_start, second_end);

    // both records out before the next pair, so the port's four-frame queue never fills
    records += 2;
    guard = 0;
    while (u_slow.records.size() < records && guard < 2000) begin
      @(posedge core_clk);
      guard++;
    end
    if (u_slow.records.size() != records ||
        u_slow.records.size() != model.slow_frames[port].size()) begin
      tb_error($sformatf("pair %0d: %0d slow-path records, the model has %0d frames for port %0d",
                         n, u_slow.records.size(), model.slow_frames[port].size(), port));
      break;
    end
    repeat ($urandom_range(40, 4)) @(posedge core_clk);
  end
  wait_quiet(400);
  rx_ipg[port] = 12;
  u_slow.stall_percent = 30;

  $display("SLOWRUNT %0d pairs, %0d runts whole in one word, %0d of them in the word after A's last with A 3 bytes past a row, %0d runts starting in A's last word",
           pairs, whole, whole_edges, shared);
  if (whole_edges < pairs / 50)
    tb_error($sformatf("%0d runts lay whole in the word after A's last with A 3 bytes past a row, the case needs %0d",
                       whole_edges, pairs / 50));
endtask

string hostframe_names[] = '{"host_frames_all_ports", "host_frames_mixed", "host_slow_runt_25g"};
int hostframe_selected = -1;
bit hostframe_done;

function automatic bit is_hostframe_test(string name);
  foreach (hostframe_names[i]) if (hostframe_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_hostframe_test(input string name);
  foreach (hostframe_names[i]) if (hostframe_names[i] == name) hostframe_selected = i;
  wait (hostframe_done);
endtask

initial begin
  wait (hostframe_selected == 0);
  test_hostframe_all_ports();
  hostframe_done = 1;
end

initial begin
  wait (hostframe_selected == 1);
  test_hostframe_mixed();
  hostframe_done = 1;
end

initial begin
  wait (hostframe_selected == 2);
  test_host_slow_runt();
  hostframe_done = 1;
end

`else

function automatic bit is_hostframe_test(string name);
  return 0;
endfunction

task automatic run_hostframe_test(input string name);
endtask

`endif
