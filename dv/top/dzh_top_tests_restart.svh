// A cut of line A in mid-frame by a lock loss or by rx_rst. The trade at the head of the cut
// packet is shown and its order is handled as for a bad FCS, the filler that the cut lands in
// is tainted, and B's copy is a duplicate. While A is down, a packet that waits on B is released
// at once with a gap. After relock A's copies are duplicates and both lines trade again.
task automatic restart_cut(input bit reset, inout logic [63:0] seq);
  tb_frame broken;
  tb_frame later[$];
  realtime base;
  longint gaps_before = model.gaps[0];
  longint tainted_before = model.tainted[0];
  int decided, orders_before, rejects_before, orders_after;
  logic [31:0] losses_before, errored_before, losses, errored;
  string kind = reset ? "rx_rst" : "lock loss";
  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses_before);
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored_before);

  // A leads B by 10 us
  base = $realtime + 2us;
  for (int i = 0; i < 20; i++) begin
    tb_frame frame = ab_packet(0, seq, 2, (i % 4 == 1) ? 1 : 0);
    tb_frame copy = copy_frame(frame, 1);
    seq += frame_count(frame);
    frame.send_time = base + i * 1us;
    copy.send_time = base + 10us + i * 1us;
    send_frame(0, frame);
    send_frame(1, copy);
  end
  wait_sent(0, 200);

  // a known trade and a 1,440-byte filler, cut inside the filler
  broken = ab_packet(0, seq, 1, 1, 1440);
  seq += frame_count(broken);
  broken.lost = 1;
  send_frame(0, broken);
  wait (rx_current[0] == broken && rx_current_pos[0] >= 500);

  // The cut is held until B has sent what it has, so A is still down when B's packets are
  // judged. A line that came back by itself would turn the predicted release into a wait.
  if (reset) rx_rst_cycles[0] = 1000000;
  else rx_bad_headers[0] = 1000000;
  orders_before = model.all_orders.size();
  rejects_before = model.rejects.size();
  model.rx_frame_broken(broken, 480);
  decided = model.all_orders.size() - orders_before + model.rejects.size() - rejects_before;
  if (decided != 1)
    tb_error($sformatf("%s: the model decides %0d times on the cut packet, the case needs 1", kind,
                       decided));
  else if (model.all_orders.size() > orders_before && model.all_orders[orders_before].trig_good)
    tb_error($sformatf("%s: the model holds the cut trigger as good", kind));
  send_frame(1, copy_frame(broken, 1));
  repeat (300) @(posedge core_clk);
  model.set_line_down(0, 0, 1);

  // B alone while A is down; the packet after the lost one is released at once
  for (int i = 0; i < 8; i++) begin
    tb_frame frame = ab_packet(1, seq, 2, (i % 3 == 0) ? 1 : 0);
    seq += frame_count(frame);
    if (i != 3) send_frame(1, frame);
    later.push_back(copy_frame(frame, 0));
  end
  wait_sent(1, 200);
  if (reset) begin
    rx_rst_cycles[0] = 0;
    wait (rx_rst[0] === 1'b0);
  end else begin
    rx_bad_headers[0] = 0;
  end
  poll(port_addr(0, PCS_RX_STATUS), 32'h10, 32'h10, 2000, $sformatf("port 0 link after the %s", kind));
  model.set_line_down(0, 0, 0);

  // A relocked: its copies are duplicates, including the one reported as a gap
  orders_after = model.all_orders.size();
  foreach (later[i]) send_frame(0, later[i]);
  wait_sent(0, 500);
  base = $realtime + 1us;
  for (int i = 0; i < 10; i++) begin
    tb_frame frame = ab_packet(0, seq, 2, (i % 3 == 0) ? 1 : 0);
    tb_frame copy = copy_frame(frame, 1);
    seq += frame_count(frame);
    frame.send_time = base + i * 1us;
    copy.send_time = base + 5us + i * 1us;
    send_frame(0, frame);
    send_frame(1, copy);
  end
  wait_sent(1, 3000);

  // rx_rst is not a lock loss, and a hunting front end counts no errored block
  reg_read(port_addr(0, PCS_RX_LOCK_LOSSES), losses);
  reg_read(port_addr(0, PCS_RX_ERRORED_BLOCKS), errored);
  losses -= losses_before;
  errored -= errored_before;
  if (losses != (reset ? 0 : 1))
    tb_error($sformatf("%s: port 0 counted %0d lock losses, expected %0d", kind, losses,
                       reset ? 0 : 1));
  if (reset ? errored != 0 : (errored < 15 || errored > 31))
    tb_error($sformatf("%s: port 0 counted %0d errored blocks, expected %s", kind, errored,
                       reset ? "0" : "15 to 31"));
  if (model.gaps[0] - gaps_before != 1)
    tb_error($sformatf("%s: model reports %0d gaps, the case needs 1", kind,
                       model.gaps[0] - gaps_before));
  if (model.tainted[0] - tainted_before != 1)
    tb_error($sformatf("%s: model reports %0d tainted packets, the case needs 1", kind,
                       model.tainted[0] - tainted_before));
  if (model.all_orders.size() == orders_after)
    tb_error($sformatf("%s: no order after relock", kind));
  $display("RESTART %s at %0d ppm: %0d orders after relock, %0d lock losses, %0d errored blocks",
           kind, int'(rx_ppm[0]), model.all_orders.size() - orders_after, losses, errored);
endtask

task automatic test_restart_cut();
  logic [63:0] seq = 1;
  logic [31:0] cuts;
  int ppm = 0;
  void'($value$plusargs("ppm=%d", ppm));
  for (int p = 0; p < NUM_PORTS; p++) rx_ppm[p] = real'(ppm);
  start_up();
`ifndef DZH_BUILD_SMALL
  read_pairs("f10o10");
  set_pair_rates(pair_feed[0], pair_order[0]);
`endif
  setup_trading(200, 1);
  always_fire_rules(200, 32'h1 << 3);
  port_impaired[0] = 1;
  restart_cut(0, seq);
  restart_cut(1, seq);
  reg_read(port_addr(0, MAC_RX_CUT), cuts);
  if (cuts != 2) tb_error($sformatf("%0d frames cut on port 0, expected 2", cuts));
endtask

string restart_names[] = '{"restart_cut"};
int restart_selected = -1;
bit restart_done;

function automatic bit is_restart_test(string name);
  foreach (restart_names[i]) if (restart_names[i] == name) return 1;
  return 0;
endfunction

task automatic run_restart_test(input string name);
  foreach (restart_names[i]) if (restart_names[i] == name) restart_selected = i;
  wait (restart_done);
endtask

initial begin
  wait (restart_selected == 0);
  test_restart_cut();
  restart_done = 1;
end
