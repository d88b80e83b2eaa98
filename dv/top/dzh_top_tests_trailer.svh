// Trigger frames that carry bytes after their IPv4 datagram, as a timestamping trailer does
localparam int TRAILER_MAX = 600;
localparam int TRAILER_FRAMES = 40;
localparam int TRAILER_HOST_BYTES = 40;

tb_frame trailer_sent[$];
int trailer_length[$];
bit trailer_bad[$];
int trailer_session_of[$];
int trailer_host_session[$];
tb_frame trailer_host_trigger[$];
int trailer_waits;

// one trade right after the packet header, then n random bytes before the FCS
function automatic tb_frame trailer_packet(int instrument, int price, int n);
  bytes_t body = large_trade_message(instr_keys[instrument], 32'(price), 32'd1);
  tb_frame frame = next_packet(0, 0, 1, body);
  bytes_t f = frame.data[0:frame.data.size()-5];
  repeat (n) f.push_back(8'($urandom));
  frame.data = with_fcs(f);
  return frame;
endfunction

function automatic int trailer_queued(int session);
  int count = 0;
  foreach (model.orders[session][i]) if (model.orders[session][i].trig_good) count++;
  return count;
endfunction

// every session abortable, rule and instrument k for session k
task automatic trailer_setup(input string pairs);
  start_up();
  check_wire_ipid = 1;
`ifndef DZH_BUILD_SMALL
  read_pairs(pairs);
  set_pair_rates(pair_feed[0], pair_order[0]);
`endif
  setup_large(8);
  for (int s = 0; s < NUM_SESSIONS; s++)
    abort_session(s, s % NUM_ORDER_PORTS, MODE_ABORTABLE, 78);
  for (int k = 0; k < 8; k++) trade_rule(0, k, k % NUM_SESSIONS, SIDE_BUY, 100);
  abort_waits_model = 1;
endtask

// A session is picked only while it has fewer than two orders waiting, so no session queue
// can fill. Now and then the session of the frame before is picked again.
task automatic trailer_pick(input int low, input int previous, input int inflight, output int session);
  int tries = 0;
  forever begin
    int free[$];
    for (int s = low; s < NUM_SESSIONS; s++)
      if (trailer_queued(s) + (s == inflight) < 2) free.push_back(s);
    if (free.size() > 0) begin
      session = free[$urandom_range(free.size() - 1)];
      foreach (free[i]) if (free[i] == previous && $urandom_range(2) == 0) session = previous;
      return;
    end
    @(posedge core_clk);
    if (++tries == 1) trailer_waits++;
  end
endtask

// Frames of one trade each with a trailer of 0 to TRAILER_MAX bytes at gaps of 12 to 51 bytes.
// Every host_every-th frame, if host_every is set, has the longest trailer and an order of
// session 0 or 1, and a session host frame of that session is offered once the trigger frame
// has run on for a while, so that it waits behind the order.
task automatic trailer_traffic(input int frames, input int bad_percent, input int host_every);
  int previous = -1;
  int inflight = -1;
  int low = (host_every > 0) ? 2 : 0;
  for (int f = 0; f < frames; f++) begin
    bit host = host_every > 0 && f % host_every == host_every - 1;
    int n = host ? TRAILER_MAX : $urandom_range(TRAILER_MAX);
    bit bad = !host && $urandom_range(99) < bad_percent;
    int session;
    tb_frame frame;
    if (host) session = (f / host_every) % 2;
    else trailer_pick(low, previous, inflight, session);
    frame = trailer_packet(session, 1000 + f, n);
    if (bad) frame = bad_fcs(frame);
    trailer_sent.push_back(frame);
    trailer_length.push_back(n);
    trailer_bad.push_back(bad);
    trailer_session_of.push_back(session);
    send_frame(0, frame);
    while (frame.byte_time.size() == 0) @(posedge core_clk);
    rx_ipg[0] = $urandom_range(51, 12);
    if (host) begin
      trailer_host_session.push_back(session);
      trailer_host_trigger.push_back(frame);
      fork
        begin
          automatic int s = session;
          automatic tb_frame trigger = frame;
          while (trigger.byte_time.size() < BODY_START + 200) @(posedge core_clk);
          send_host_frame(s, TRAILER_HOST_BYTES);
        end
      join_none
    end
    previous = session;
    inflight = session;
  end
  wait_frame_done(trailer_sent[trailer_sent.size()-1]);
  wait_settled(400);
  rx_ipg[0] = 12;
endtask

// the order of each frame: whole once for a good trigger, never whole for a failed one
task automatic trailer_check(input string name);
  int orders = 0, long_orders = 0, again = 0, bad_orders = 0, bad_wire = 0;
  longint resend_low = 1 << 30, resend_high = -(1 << 30);
  foreach (trailer_sent[f]) begin
    ref_order found[$];
    ref_order order;
    foreach (model.all_orders[i]) if (model.all_orders[i].trigger == trailer_sent[f])
      found.push_back(model.all_orders[i]);
    if (found.size() != 1) begin
      tb_error($sformatf("frame %0d: the model predicts %0d orders, the case needs 1", f,
                         found.size()));
      continue;
    end
    order = found[0];
    orders++;
    if (order.session != trailer_session_of[f] || order.trailer != trailer_length[f])
      tb_error($sformatf("frame %0d: order %0d of session %0d with a trailer of %0d bytes, sent for session %0d with %0d",
                         f, order.order_id, order.session, order.trailer, trailer_session_of[f],
                         trailer_length[f]));
    if (trailer_length[f] >= 100) long_orders++;
    if (trailer_bad[f]) begin
      bad_orders++;
      if (order.trig_good) tb_error($sformatf("frame %0d: the model holds a bad FCS as good", f));
      if (sent_edge.exists(order.order_id) && !aborted_orders.exists(order.order_id))
        tb_error($sformatf("frame %0d: order %0d of a failed trigger left whole", f, order.order_id));
      bad_wire += aborted_orders.exists(order.order_id);
      continue;
    end
    if (!sent_edge.exists(order.order_id) || aborted_orders.exists(order.order_id)) begin
      tb_error($sformatf("frame %0d (trailer %0d bytes): order %0d of a good trigger did not leave whole",
                         f, trailer_length[f], order.order_id));
      continue;
    end
    if (retry_edge.exists(order.order_id)) begin
      longint delay = sent_edge[order.order_id] -
          edge_after(trailer_sent[f].byte_time[trailer_sent[f].data.size()-1]);
      again++;
      if (delay < resend_low) resend_low = delay;
      if (delay > resend_high) resend_high = delay;
      if (verbose)
        $display("frame %0d trailer %0d: order %0d aborted at edge %0d, sent whole at edge %0d",
                 f, trailer_length[f], order.order_id, retry_edge[order.order_id],
                 sent_edge[order.order_id]);
    end
  end
  if (orders < 30) tb_error($sformatf("%0d orders, the test needs 30", orders));
  $display("TRAILER %s: %0d orders, %0d with 100 or more trailer bytes, %0d aborted for a pending verdict and sent again whole, %0d of failed triggers (%0d aborted on the wire), %0d frames waited for queue room",
           name, orders, long_orders, again, bad_orders, bad_wire, trailer_waits);
  if (again > 0)
    $display("TRAILER %s: whole frames sent again %0d to %0d cycles after the trigger's last byte",
             name, resend_low, resend_high);
  for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++) begin
    logic [31:0] pending;
    reg_read(port_addr(8'(p), ORD_PORT_PENDING_ABORTS), pending);
    $display("TRAILER %s: port %0d PENDING_ABORTS %0d, %0d sent again, %0d aborts of failed triggers with a trailer",
             name, p, pending, port_retries[p], port_trailer_aborts[p]);
  end
endtask

// each host frame offered behind an order leaves after that order's whole frame, next in sequence
task automatic trailer_host_check();
  int next_host[NUM_SESSIONS];
  foreach (trailer_host_trigger[r]) begin
    int s = trailer_host_session[r];
    int port = NUM_FEED_PORTS + model.sessions[s].port;
    int seen = 0;
    int order_at = -1, host_at = -1;
    ref_order order = null;
    foreach (model.all_orders[i]) if (model.all_orders[i].trigger == trailer_host_trigger[r])
      order = model.all_orders[i];
    if (order == null) begin
      tb_error($sformatf("host round %0d: the model has no order", r));
      continue;
    end
    foreach (tx_all[port][i]) begin
      tb_frame frame = tx_all[port][i];
      if (frame.aborted || find_session(frame.data, port) != s) continue;
      if (frame.data.size() == 54 + TRAILER_HOST_BYTES + 4) begin
        if (seen == next_host[s]) host_at = i;
        seen++;
      end else if (frame_order(frame) == order) order_at = i;
    end
    next_host[s]++;
    if (order_at < 0 || host_at < 0) begin
      tb_error($sformatf("host round %0d: order %0d %0s and host frame %0s on port %0d", r,
                         order.order_id, (order_at < 0) ? "not sent" : "sent",
                         (host_at < 0) ? "not sent" : "sent", port));
      continue;
    end
    if (host_at < order_at)
      tb_error($sformatf(
               "host round %0d: the host frame of session %0d left at edge %0d, before the whole frame of order %0d at edge %0d",
               r, s, tx_all[port][host_at].start_edge, order.order_id,
               tx_all[port][order_at].start_edge));
    else if (get_be(tx_all[port][host_at].data, 38, 4) !=
             32'(get_be(tx_all[port][order_at].data, 38, 4) + model.payload_length(model.templates[s])))
      tb_error($sformatf("host round %0d: host frame at sequence %0d, order %0d at %0d", r,
                         get_be(tx_all[port][host_at].data, 38, 4), order.order_id,
                         get_be(tx_all[port][order_at].data, 38, 4)));
    if (verbose || host_at < order_at)
      $display("host round %0d: order %0d whole at edge %0d, host frame at edge %0d", r,
               order.order_id, tx_all[port][order_at].start_edge, tx_all[port][host_at].start_edge);
  end
  $display("TRAILER host: %0d host frames offered behind an order", trailer_host_trigger.size());
endtask

task automatic test_trailer_release();
  trailer_setup("f10o25");
  trailer_traffic(TRAILER_FRAMES, 0, 0);
  trailer_check("release");
endtask

task automatic test_trailer_bad_fcs();
  trailer_setup("f10o10");
  trailer_traffic(TRAILER_FRAMES, 30, 0);
  trailer_check("bad FCS");
endtask

task automatic test_trailer_host_behind();
  trailer_setup("f10o25");
  trailer_traffic(TRAILER_FRAMES, 0, 4);
  trailer_check("host behind");
  trailer_host_check();
endtask

// the host variant keeps sessions 0 and 1 for its rounds, so it needs the large build's eight
`ifdef DZH_BUILD_SMALL
string trailer_names[] = '{"trailer_release", "trailer_bad_fcs"};
`else
string trailer_names[] = '{"trailer_release", "trailer_bad_fcs", "trailer_host_behind"};
`endif
int trailer_selected = -1;
bit trailer_done;

function automatic bit is_trailer_test(string name);
  foreach (trailer_names[i]) if (trailer_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_trailer_test(input string name);
  foreach (trailer_names[i]) if (trailer_names[i] == name) trailer_selected = i;
  wait (trailer_done);
endtask

initial begin
  wait (trailer_selected == 0);
  test_trailer_release();
  trailer_done = 1;
end

initial begin
  wait (trailer_selected == 1);
  test_trailer_bad_fcs();
  trailer_done = 1;
end

`ifndef DZH_BUILD_SMALL

initial begin
  wait (trailer_selected == 2);
  test_trailer_host_behind();
  trailer_done = 1;
end
`endif
