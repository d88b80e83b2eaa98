`ifndef DZH_BUILD_SMALL
// reject flood on both venues at 25G
localparam int FLOOD_MESSAGES = 90;
localparam int FLOOD_PERIOD = 48;
localparam int FLOOD_LAG = 3;
localparam int FLOOD_PROBE_INSTR = 6;

int flood_probes;
int flood_gaps[NUM_VENUES];

// Venue 1 runs its pattern 12 packets later, so the gaps of the two venues never meet in one
// window and the event queue takes them in the order the model sees them.
function automatic int flood_phase(int venue, int index);
  return (index + 12 * venue) % FLOOD_PERIOD;
endfunction

function automatic bit flood_lost_both(int venue, int index);
  return flood_phase(venue, index) == 8;
endfunction

function automatic bit flood_lost_a(int venue, int index);
  return flood_phase(venue, index) == 32;
endfunction

// probes sit 20 packets after a loss, well after the waiting packets have drained
function automatic bit flood_probe(int venue, int index);
  return flood_phase(venue, index) == 4 || flood_phase(venue, index) == 28;
endfunction

function automatic tb_frame flood_packet(int venue, int index);
  bytes_t body;
  logic [63:0] seq = 64'd1 + 64'(index) * FLOOD_MESSAGES;
  for (int m = 0; m < FLOOD_MESSAGES; m++) begin
    int instr = (m == 0 && flood_probe(venue, index)) ? FLOOD_PROBE_INSTR : m % 6;
    bytes_t message = large_trade_message(instr_keys[instr], 32'sd1000 + m, 32'(1 + m % 4));
    foreach (message[i]) body.push_back(message[i]);
  end
  return large_feed_frame(0, seq, FLOOD_MESSAGES, body);
endfunction

// Line A sends packet i in slot i and line B in slot i + FLOOD_LAG, so after every loss on A the
// packets behind it wait in line A's buffer until B catches up, and then drain.
task automatic flood_send(input int first, input int count);
  realtime slot = (line_cycles(FLOOD_MESSAGES * 16 + 54, 0) + 3.0) * CORE_PERIOD;
  realtime base = $realtime + 1us;
  for (int i = first; i < first + count; i++)
  for (int v = 0; v < NUM_VENUES; v++) begin
    tb_frame frame = flood_packet(v, i);
    tb_frame copy = copy_frame(frame, 1);
    frame.send_time = base + (i - first) * slot;
    copy.send_time = base + (i - first + FLOOD_LAG) * slot;
    if (flood_lost_both(v, i)) flood_gaps[v]++;
    if (flood_probe(v, i)) flood_probes++;
    if (!flood_lost_both(v, i) && !flood_lost_a(v, i)) send_frame(2 * v, frame);
    if (!flood_lost_both(v, i)) send_frame(2 * v + 1, copy);
  end
endtask

// kept reject records of each venue, in order, against the model's rejects of that venue
task automatic flood_check_records();
  int next[NUM_VENUES] = '{0, 0};
  ref_reject venue_rejects[NUM_VENUES][$];
  foreach (model.rejects[i]) venue_rejects[model.rejects[i].venue].push_back(model.rejects[i]);
  foreach (u_reject.records[r]) begin
    bytes_t rec = u_reject.records[r];
    logic [63:0] beat0 = get_le(rec, 0, 8);
    logic [63:0] seq = get_le(rec, 16, 8);
    int venue = int'(beat0[8]);
    bit found = 0;
    if (rec.size() != 32) begin
      tb_error($sformatf("reject record %0d of %0d bytes", r, rec.size()));
      continue;
    end
    while (!found && next[venue] < venue_rejects[venue].size()) begin
      ref_reject expected = venue_rejects[venue][next[venue]++];
      found = beat0[4:0] == 5'(expected.reason) && beat0[11:9] == 3'(expected.session) &&
          beat0[45:32] == 14'(expected.instr) && seq == expected.seq;
    end
    if (!found)
      tb_error($sformatf(
               "reject record %0d (reason %0d venue %0d session %0d instrument %0d seq %0d) is not among the model's later rejects of its venue",
               r, beat0[4:0], venue, beat0[11:9], beat0[45:32], seq));
  end
endtask

task automatic flood_counters();
  logic [31:0] records, lost;
  longint total = 0;
  for (int v = 0; v < NUM_VENUES; v++) begin
    expect_counter(venue_addr(8'(v), FEED_PACKETS), model.packets[v], "feed packets");
    expect_counter(venue_addr(8'(v), FEED_MESSAGES), model.messages[v], "feed messages");
    expect_counter(venue_addr(8'(v), FEED_DUPLICATES), model.duplicates[v], "feed duplicates");
    expect_counter(venue_addr(8'(v), FEED_GAPS), model.gaps[v], "feed gaps");
    expect_counter(venue_addr(8'(v), FEED_DROPPED), 0, "feed dropped");
    expect_counter(venue_addr(8'(v), FEED_TAINTED), model.tainted[v], "feed tainted");
    expect_counter(venue_addr(8'(v), FEED_MALFORMED), model.malformed_packets[v], "feed malformed");
    expect_counter(venue_addr(8'(v), FEED_EVENTS_LOST), 0, "feed events lost");
    expect_counter(venue_addr(8'(v), BOOK_LOOKUPS), model.lookups[v], "book lookups");
    expect_counter(venue_addr(8'(v), TRIG_DECISIONS), model.decisions[v], "decisions");
  end
  for (int p = 0; p < NUM_FEED_PORTS; p++) begin
    expect_counter(port_addr(8'(p), MAC_RX_GOOD), model.verdicts[p][VERDICT_GOOD], "good frames");
    expect_counter(port_addr(8'(p), MAC_RX_GOOD), rx_frames_sent[p], "frames sent on the port");
    expect_counter(port_addr(8'(p), PARSE_FEED), model.parse_count[p][PR_FEED], "frames to the feed");
  end
  for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
    int p = NUM_FEED_PORTS + o;
    expect_counter(port_addr(8'(p), PCS_TX_FRAMES), port_orders_sent[p], "frames sent");
    expect_counter(port_addr(8'(p), PCS_TX_UNDERRUNS), 0, "underruns");
  end
  expect_counter(RISK_ACCEPTED, model.all_orders.size(), "orders accepted");
  expect_counter(RISK_ORDER_ID, model.order_id, "next order id");
  for (int reason = 1; reason <= 15; reason++)
    expect_counter(RISK_REJECTS_QTY + 16'(4 * (reason - 1)), model.reject_count[reason], $sformatf(
                   "rejects with reason %0d", reason));
  for (int s = 0; s < NUM_SESSIONS; s++)
    expect_counter(RISK_SESSION_REJECTS0 + 16'(4 * s), model.session_rejects[s], $sformatf(
                   "rejects of session %0d", s));
  expect_counter(ORD_LOG_ORDERS, model.all_orders.size(), "orders logged");
  expect_counter(HOST_LOG_RECORDS, 2 * model.all_orders.size(), "log records");
  expect_counter(HOST_EVT_RECORDS, model.events.size() + model.ord_events.size(), "event records");
  expect_counter(HOST_EVT_MERGED, 0, "events merged");
  expect_counter(HOST_EVT_LOST, 0, "events lost");
  expect_counter(HOST_REJ_RECORDS, u_reject.records.size(), "reject records against those read");
  foreach (counter_addr[i]) reg_expect(counter_addr[i], 32'(counter_value[i]), counter_name[i]);
  counter_addr.delete();
  counter_value.delete();
  counter_name.delete();

  // every reject is either kept or counted lost
  reg_read(HOST_REJ_RECORDS, records);
  reg_read(HOST_REJ_LOST, lost);
  for (int reason = 1; reason <= 15; reason++) total += model.reject_count[reason];
  if (total != model.rejects.size())
    tb_error($sformatf("model counts %0d rejects by reason and holds %0d", total, model.rejects.size()));
  if (longint'(records) + longint'(lost) != model.rejects.size())
    tb_error($sformatf("REJ_RECORDS %0d + REJ_LOST %0d, expected %0d rejects", records, lost,
                       model.rejects.size()));
  $display("reject records %0d read, %0d lost, %0d rejects", records, lost, model.rejects.size());
endtask

task automatic test_large_reject_flood();
  risk_session_t rs;
  logic [31:0] kept, lost_first, lost;
  int packets;
  longint start_edge, flood_cycles;
  int wait_cycles = 0;
  if (!$value$plusargs("packets=%d", packets)) packets = 96;
  start_up();
  for (int p = 0; p < NUM_FEED_PORTS; p++) rx_ppm[p] = (p % 2 == 0) ? 100.0 : -100.0;
  set_pair_rates(1, 1);
  setup_large(8);

  // session 0 has an empty bucket and no refill, session 1 is killed, 2 and 3 take the probes
  setup_session(0, 0, MODE_IMMEDIATE, default_peer_wnd, 5, 0);
  setup_session(1, 1, MODE_IMMEDIATE);
  setup_session(2, 0, MODE_IMMEDIATE);
  setup_session(3, 1, MODE_IMMEDIATE);
  rewrite_risk_session(1, 1, 1);
  rs = model.risk_sess[0];
  if (rs.tokens != 0 || rs.refill != 0) tb_error("session 0 does not start with an empty bucket");
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int i = 0; i < 6; i++) trade_rule(v, i, i < 4 ? 0 : 1, SIDE_BUY, 5);
    trade_rule(v, FLOOD_PROBE_INSTR, 2 + v, SIDE_BUY, 5);
  end

  // with the reject stream stalled from empty the queue keeps exactly 18 records
  u_reject.stall_percent = 100;
  start_edge = longint'(core_edge);
  flood_send(0, 16);
  wait_settled(300);
  reg_read(HOST_REJ_RECORDS, kept);
  reg_read(HOST_REJ_LOST, lost_first);
  $display("stalled: %0d rejects, %0d kept, %0d lost", model.rejects.size(), kept, lost_first);
  if (u_reject.records.size() != 0) tb_error("reject records left a stalled stream");
  if (kept != 18) tb_error($sformatf("%0d reject records kept behind a stalled stream, expected 18", kept));
  if (longint'(kept) + longint'(lost_first) != model.rejects.size())
    tb_error($sformatf("%0d kept and %0d lost of %0d rejects", kept, lost_first, model.rejects.size()));
  u_reject.stall_percent = 30;
  while (u_reject.records.size() < 18 && wait_cycles < 1000) begin
    @(posedge core_clk);
    wait_cycles++;
  end
  repeat (200) @(posedge core_clk);
  if (u_reject.records.size() != 18)
    tb_error($sformatf("%0d reject records read after the stall, expected 18", u_reject.records.size()));

  // the flood with the stream draining at its own pace
  start_edge = longint'(core_edge);
  flood_send(16, packets);
  wait_settled(300);
  flood_cycles = longint'(core_edge) - start_edge;
  reg_read(HOST_REJ_LOST, lost);
  if (lost <= lost_first) tb_error("the flood lost no reject record, so the queue never filled");
  $display("flood: %0d packets per venue, %0d rejects over %0d cycles, %0d probes, gaps %0d and %0d",
           16 + packets, model.rejects.size(), flood_cycles, flood_probes, flood_gaps[0],
           flood_gaps[1]);
  for (int v = 0; v < NUM_VENUES; v++)
    if (model.gaps[v] != flood_gaps[v])
      tb_error($sformatf("venue %0d: the model declares %0d gaps, the pattern holds %0d", v,
                         model.gaps[v], flood_gaps[v]));
  if (model.reject_count[REJ_TOKENS] == 0 || model.reject_count[REJ_SESSION_KILL] == 0)
    tb_error("the flood did not reach both reject reasons");

  flood_check_records();
  flood_counters();
  check_events();
  check_slow_path();
  pair_latency(latency_limit(), 3, flood_probes);
  check_risk_state(8);
  finish_counters = 0;
endtask

bit flood_selected;
bit flood_done;

task automatic run_flood_test();
  flood_selected = 1;
  wait (flood_done);
endtask

initial begin
  wait (flood_selected);
  test_large_reject_flood();
  flood_done = 1;
end

`else

task automatic run_flood_test();
  tb_error("large_reject_flood runs in the large build only");
endtask

`endif
