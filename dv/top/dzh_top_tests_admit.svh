`ifndef DZH_BUILD_SMALL
// one 6-byte message per 64-byte frame, the UDP payload of 18 bytes
localparam int ADMIT_TYPE = 12;
localparam int ADMIT_KEYS = 8;
localparam int ADMIT_DECIDE_EVERY = 8;
localparam int ADMIT_FIRST_BYTE = 7 + 42;
localparam int ADMIT_LAST_BYTE = 7 + 59;

tb_frame admit_sent[NUM_FEED_PORTS][$];
tb_frame admit_by_seq[NUM_VENUES][logic [63:0]];

function automatic logic [15:0] admit_key(int venue, int index);
  return 16'h4000 + 16'(venue * 256 + index);
endfunction

// a key that misses the venue's book
function automatic logic [15:0] admit_missing_key(int venue);
  int instr, rule;
  logic [15:0] key;
  do key = 16'($urandom); while (model.lookup(venue, 32'(key), instr, rule));
  return key;
endfunction

// the type reads a 2-byte key and a 1-byte price, every message of a known key decides on the
// killed session 0
task automatic admit_setup();
  start_up();
  for (int p = 0; p < NUM_FEED_PORTS; p++) rx_ppm[p] = 100.0;
  set_pair_rates(1, 1);
  setup_session(0, 0, MODE_IMMEDIATE);
  rewrite_risk_session(0, 1, 1);
  for (int v = 0; v < NUM_VENUES; v++) begin
    rule_t rule = empty_rule();
    rule.enable = 1;
    rule.type_mask = 32'h1 << ADMIT_TYPE;
    rule.session = 0;
    rule.side = SIDE_BUY;
    rule.price_src = 1;
    rule.qty = 1;
    prog_limit(v, 0, wide_limit());
    prog_msg_type(v, ADMIT_TYPE, 1, 0);
    prog_field(v, ADMIT_TYPE, 0, '{enable: 1, little: 0, is_signed: 0, width: 2, slot: 0, offset: 3});
    prog_field(v, ADMIT_TYPE, 1, '{enable: 1, little: 0, is_signed: 0, width: 1, slot: 1, offset: 5});
    feed_commit(v);
    for (int i = 0; i < ADMIT_KEYS; i++) begin
      add_instrument(v, 32'(admit_key(v, i)), i, i);
      prog_rule(v, i, rule);
    end
  end
  for (int p = 0; p < NUM_FEED_PORTS; p++)
    prog_filter(p, 0, p % 2 ? 32'hef0a0102 : 32'hef0a0101, p % 2 ? 16'd30002 : 16'd30001);
  for (int v = 0; v < NUM_VENUES; v++) begin
    feed_start(v, 64'd1);
    venue_seq[v] = 64'd1;
  end
  scoreboard_on = 1;
  g_port[0].u_rx.keep_reads = 1;
  g_port[1].u_rx.keep_reads = 1;
  g_port[2].u_rx.keep_reads = 1;
  g_port[3].u_rx.keep_reads = 1;
endtask

// Packet i of a venue decides when i is 4 x venue modulo 8, so the decisions of the two venues
// stay frames apart. With a bad FCS on every odd packet of both venues, and line A of venue 1
// half a frame behind venue 0, the events of the venues are never closer than half a frame.
function automatic tb_frame admit_packet(int venue, int index, bit above);
  bytes_t message;
  logic [15:0] key;
  logic [63:0] seq = above ? 64'd2 + 64'(2 * index) : 64'd1 + 64'(index);
  tb_frame frame;
  if (index % ADMIT_DECIDE_EVERY == 4 * venue) key = admit_key(venue, (index / ADMIT_DECIDE_EVERY) % ADMIT_KEYS);
  else key = admit_missing_key(venue);
  repeat (6) message.push_back(8'h00);
  put_be(message, 0, 2, 6);
  message[2] = 8'(ADMIT_TYPE);
  put_be(message, 3, 2, 64'(key));
  message[5] = 8'($urandom_range(255, 1));
  frame = large_feed_frame(0, seq, 1, message);
  if (!above && index % 2 == 1) frame = bad_fcs(frame);
  if (frame.data.size() != 64) tb_error($sformatf("admit frame of %0d bytes", frame.data.size()));
  admit_by_seq[venue][seq] = frame;
  return frame;
endfunction

task automatic admit_feed(input int port, input bit above, input int count, input realtime start);
  for (int i = 0; i < count; i++) begin
    tb_frame frame = admit_packet(port / 2, i, above);
    if (i == 0) frame.send_time = start;
    while (rx_queue[port].size() >= 4) @(posedge core_clk);
    send_frame(port, frame);
    admit_sent[port].push_back(frame);
  end
endtask

function automatic longint admit_read(int port, int id, int index);
  case (port)
    0: return g_port[0].u_rx.read_cycle(id, index);
    1: return g_port[1].u_rx.read_cycle(id, index);
    2: return g_port[2].u_rx.read_cycle(id, index);
    default: return g_port[3].u_rx.read_cycle(id, index);
  endcase
endfunction

// line beat cycles, as the RX BFM predicts them, from the first to the last payload byte and
// from the last payload byte to the terminate
function automatic string admit_shape(tb_frame frame);
  longint first = admit_read(frame.port, frame.id, ADMIT_FIRST_BYTE);
  longint last = admit_read(frame.port, frame.id, ADMIT_LAST_BYTE);
  longint term = admit_read(frame.port, frame.id, -1);
  if (first < 0 || last < 0 || term < 0) return "unknown";
  return $sformatf("payload %0d, terminate %0d", last - first, term - last);
endfunction

// The first payload beat leaves dzh_parse 3 cycles after its line beat and the verdict 2 cycles
// after the line beat with the terminate, so the two reach the feed in one cycle when the
// terminate is read one cycle after the first payload byte.
function automatic bit admit_same_cycle(tb_frame frame);
  longint first = admit_read(frame.port, frame.id, ADMIT_FIRST_BYTE);
  longint term = admit_read(frame.port, frame.id, -1);
  return first >= 0 && term == first + 1;
endfunction

task automatic admit_report_shapes(input bit above);
  int hits = 0;
  for (int p = 0; p < NUM_FEED_PORTS; p += 2) begin
    int shapes[string];
    int same[2] = '{0, 0};
    foreach (admit_sent[p][i]) if (admit_same_cycle(admit_sent[p][i])) same[i%2]++;
    $display("ADMIT port %0d: first payload beat and verdict in one cycle for %0d even and %0d odd packets of %0d",
             p, same[0], same[1], admit_sent[p].size());
    hits += above ? same[0] + same[1] : same[1];
    foreach (admit_sent[p][i]) begin
      string shape = admit_shape(admit_sent[p][i]);
      if (shapes.exists(shape)) shapes[shape]++;
      else shapes[shape] = 1;
    end
    foreach (shapes[s]) $display("ADMIT port %0d: %0d frames with line beats %s", p, shapes[s], s);

    // the rare shapes frame by frame
    foreach (admit_sent[p][i]) begin
      string shape = admit_shape(admit_sent[p][i]);
      if (shapes[shape] * 100 < admit_sent[p].size())
        $display("ADMIT port %0d: packet %0d frame id %0d %0s, line beats %s", p, i,
                 admit_sent[p][i].frame_id, (i % 2 == 1) ? "odd" : "even", shape);
    end
  end
  if (hits == 0)
    tb_error($sformatf("no %0s packet had its first payload beat and its verdict in one cycle",
                       above ? "" : "bad"));
endtask

// feed events of one kind per venue, as sets, so that a missing event names its frame
task automatic admit_missing_events(input int kind);
  int seen[NUM_VENUES][logic [63:0]];
  int missing = 0;
  foreach (u_event.records[r]) begin
    logic [63:0] beat0 = get_le(u_event.records[r], 0, 8);
    if (u_event.records[r].size() == 16 && beat0[3:0] == 4'(kind))
      seen[beat0[8]][get_le(u_event.records[r], 8, 8)] = 1;
  end
  foreach (model.events[e]) begin
    ref_event expected = model.events[e];
    logic [63:0] seq = (kind == FEV_GAP) ? expected.first_seq + 64'(expected.count) : expected.first_seq;
    tb_frame frame;
    if (expected.kind != kind || seen[expected.venue].exists(expected.first_seq)) continue;
    missing++;
    if (missing > 20) continue;
    frame = admit_by_seq[expected.venue].exists(seq) ? admit_by_seq[expected.venue][seq] : null;
    if (frame == null)
      tb_error($sformatf("venue %0d: no event kind %0d at %0d", expected.venue, kind,
                         expected.first_seq));
    else
      tb_error($sformatf("venue %0d: no event kind %0d at %0d, packet %0d of port %0d frame id %0d, line beats %s",
                         expected.venue, kind, expected.first_seq, seq, frame.port,
                         frame.frame_id, admit_shape(frame)));
  end
  if (missing > 0) $display("ADMIT %0d events of kind %0d missing", missing, kind);
endtask

task automatic test_admit(input bit above);
  int frames;
  realtime start;
  realtime offset = CORE_PERIOD * line_cycles(60, 0) / 2.0;
  if (!$value$plusargs("frames=%d", frames)) frames = 8000;
  admit_setup();
  if (above)
    for (int v = 0; v < NUM_VENUES; v++) begin
      reg_write(venue_addr(8'(v), FEED_HOLD), 2);
      model.hold[v] = 2;
    end
  u_reject.stall_percent = 0;
  u_event.stall_percent = 0;
  start = $realtime + 1us;
  fork
    admit_feed(0, above, frames, start);
    admit_feed(2, above, frames, start + offset);
  join
  wait_quiet(2000);
  wait_settled(400);

  for (int p = 0; p < NUM_FEED_PORTS; p++)
    if (rx_frames_sent[p] != ((p % 2 == 0) ? frames : 0))
      tb_error($sformatf("port %0d sent %0d frames", p, rx_frames_sent[p]));
  for (int v = 0; v < NUM_VENUES; v++) begin
    longint decide = (frames + ADMIT_DECIDE_EVERY - 1 - 4 * v) / ADMIT_DECIDE_EVERY;
    if (model.packets[v] != frames)
      tb_error($sformatf("venue %0d: the model takes %0d packets of %0d", v, model.packets[v], frames));
    if (above && model.gaps[v] != frames)
      tb_error($sformatf("venue %0d: the model gives %0d gaps, the case needs %0d", v, model.gaps[v], frames));
    if (!above && model.tainted[v] != frames / 2)
      tb_error($sformatf("venue %0d: the model taints %0d packets, the case needs %0d", v,
                         model.tainted[v], frames / 2));
    if (model.decisions[v] != decide)
      tb_error($sformatf("venue %0d: the model makes %0d decisions, the case needs %0d", v,
                         model.decisions[v], decide));
  end
  admit_report_shapes(above);
  admit_missing_events(above ? FEV_GAP : FEV_TAINTED);
endtask

string admit_names[] = '{"admit_tainted", "admit_above"};
int admit_selected = -1;
bit admit_done;

function automatic bit is_admit_test(string name);
  foreach (admit_names[i]) if (admit_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_admit_test(input string name);
  foreach (admit_names[i]) if (admit_names[i] == name) admit_selected = i;
  wait (admit_done);
endtask

initial begin
  wait (admit_selected >= 0);
  test_admit(admit_selected == 1);
  admit_done = 1;
end

`else

function automatic bit is_admit_test(string name);
  return 0;
endfunction

task automatic run_admit_test(input string name);
endtask

`endif
