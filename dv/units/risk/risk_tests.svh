bit stop_adjust;

// two decisions on one instrument, in one cycle or in consecutive cycles
task automatic pair_on_instr(int v, int index, bit same_cycle, dzh_side_e first_side,
                             dzh_side_e second_side, int unsigned qty, int session);
  longint at;
  at = free_pre_cycle(v, cycle + 4);
  add_message(v, at, index, 1, session, first_side, qty, ref_of[v][index], same_cycle ? 4 : 3);
  add_message(v, free_pre_cycle(v, at + 1), index, 1, session, second_side, qty, ref_of[v][index],
              3);
  repeat (12) @(negedge clk);
endtask

task automatic reset_instr(int v, int index);
  adjust_instr(v, pool[v][index], 1, 0, 1, 0, 0, 0);
endtask

task automatic test_same_instr();
  limit_t l;
  l = '{max_long: 100, max_short: 100, max_qty: 1000, max_notional: 100000, collar: 1000};
  pool_size = 8;
  load_tables(50, 400);
  for (int v = 0; v < NUM_VENUES; v++) set_limit(v, 0, l);
  for (int v = 0; v < NUM_VENUES; v++) model.limit[v][0] = l;
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int i = 0; i < pool_size; i++) begin
      set_instr(v, pool[v][i], 0, 0, 1000, 0);
      ref_of[v][i] = 1000;
    end
  end
  setup_sessions(1000, 0, 0, 1 << 20);
  for (int round = 0; round < 40; round++) begin
    int v;
    int i;
    v = $urandom_range(NUM_VENUES - 1);
    i = $urandom_range(pool_size - 1);
    reset_instr(v, i);
    // each buy fits the position limit alone, both do not
    pair_on_instr(v, i, round % 2 == 0, SIDE_BUY, SIDE_BUY, 60, 0);
    reset_instr(v, i);
    pair_on_instr(v, i, round % 2 == 1, SIDE_SELL, SIDE_SELL, 60, 1 % NUM_SESSIONS);
    reset_instr(v, i);
    // buy then sell keeps the position but doubles the notional
    pair_on_instr(v, i, round % 3 == 0, SIDE_BUY, SIDE_SELL, 60, 0);
  end
  msg_rate = 90;
  dist_min = 3;
  dist_max = 4;
  qty_max = 70;
  price_spread = 5;
  pool_size = 4;
  adjust_rate = 100;
  stop_adjust = 0;
  fork
    begin
      run_random(3000);
      stop_adjust = 1;
    end
    while (!stop_adjust) begin
      int v;
      int i;
      repeat (20) @(negedge clk);
      v = $urandom_range(NUM_VENUES - 1);
      i = $urandom_range(pool_size - 1);
      adjust_instr(v, pool[v][i], 1, 0, 1, 0, 0, 0);
    end
  join
  expect_seen("REJ_LONG", reason_seen[REJ_LONG]);
  expect_seen("REJ_SHORT", reason_seen[REJ_SHORT]);
  expect_seen("REJ_NOTIONAL", reason_seen[REJ_NOTIONAL]);
  expect_seen("two decisions in one cycle", same_cycle_pairs);
endtask

// both venues, one session, one cycle
task automatic test_venues_session();
  pool_size = 16;
  load_tables(1000, 1000);
  setup_sessions(1, 1, 30, 1 << 20);
  for (int round = 0; round < 60; round++) begin
    longint at;
    at = cycle + 4;
    for (int v = 0; v < NUM_VENUES; v++) begin
      for (int k = 0; k < MSG_SLOTS; k++) begin
        int i;
        i = $urandom_range(pool_size - 1);
        add_message(v, free_pre_cycle(v, at + k), i, 1, 0, dzh_side_e'($urandom_range(1)),
                    $urandom_range(20, 1), ref_of[v][i], k == 0 ? 4 : 3);
      end
    end
    repeat ($urandom_range(40, 10)) @(negedge clk);
    if (round % 10 == 9) adjust_session(0, 1, $urandom_range(4), 0);
  end
  expect_seen("REJ_TOKENS", reason_seen[REJ_TOKENS]);
  expect_seen("accepted", accepted_seen);
endtask

task automatic test_host_adjust();
  pool_size = 6;
  load_tables(200, 300);
  setup_sessions(1000, 0, 0, 1 << 20);
  msg_rate = 70;
  qty_max = 40;
  adjust_rate = 100;
  host_rate = 30;
  fork
    run_random(6000);
    host_traffic(6000);
  join
  expect_seen("adjustments", adjust_seen);
  expect_seen("accepted", accepted_seen);
  expect_seen("REJ_SESSION_KILL", reason_seen[REJ_SESSION_KILL]);
endtask

task automatic test_tokens_window();
  pool_size = 32;
  load_tables(100000, 1000);
  setup_sessions(4, 1, 40, 400);
  sessions_used = 2;
  msg_rate = 60;
  host_rate = 60;
  start_rate = 20;
  ack_rate = 5;
  fork
    run_random(5000);
    begin
      repeat (2500) @(negedge clk);
      for (int s = 0; s < NUM_SESSIONS; s++) peer[s] = 150 + $urandom_range(300);
    end
  join
  expect_seen("REJ_TOKENS", reason_seen[REJ_TOKENS]);
  expect_seen("REJ_WINDOW", reason_seen[REJ_WINDOW]);
  expect_seen("granted reservations", granted_seen);
  expect_seen("refused reservations", refused_seen);
endtask

task automatic test_queue_log();
  pool_size = 32;
  load_tables(100000, 1000);
  setup_sessions(1000, 0, 0, 1 << 20);
  msg_rate = 60;
  start_rate = 3;
  sessions_used = 2;
  run_random(3000);
  sessions_used = NUM_SESSIONS;
  start_rate = 8;
  run_random(3000);
  expect_seen("REJ_QUEUE", reason_seen[REJ_QUEUE]);
  if (NUM_SESSIONS * 4 > LOG_ORDERS) expect_seen("REJ_LOG", reason_seen[REJ_LOG]);
endtask

// A session kill from host_traffic outranks a session or link fault, so a fixed window can pass
// without one reject for the fault. Keep the fault for at least the given cycles and until a
// decision is rejected for it, and fail at the bound.
task automatic hold_until_rejected(dzh_reject_e reason, int cycles, int bound);
  int earlier;
  int waited;
  earlier = reason_seen[reason];
  for (waited = 0; waited < cycles || reason_seen[reason] == earlier; waited++) begin
    if (waited == bound) begin
      fail($sformatf("no %s within %0d cycles of the fault", reason.name(), bound));
      return;
    end
    @(negedge clk);
  end
endtask

task automatic test_random();
  pool_size = POOL;
  load_tables(300, 200);
  setup_sessions(6, 1, 8, 3000);
  msg_rate = 70;
  dist_min = 3;
  dist_max = 12;
  close_rate = 3;
  miss_rate = 2;
  price_spread = 240;
  host_rate = 20;
  adjust_rate = 40;
  start_rate = 25;
  fork
    run_random(run_cycles);
    host_traffic(run_cycles);
    begin
      repeat (run_cycles / 3) @(negedge clk);
      csr_write(dzh_regs_pkg::RISK_CTRL, 1);
      repeat (30) @(negedge clk);
      csr_write(dzh_regs_pkg::RISK_CTRL, 0);
      for (int s = 0; s < NUM_SESSIONS; s++) down[s] = 1;
      hold_until_rejected(REJ_SESSION_DOWN, 60, 3000);
      for (int s = 0; s < NUM_SESSIONS; s++) down[s] = 0;
      port_up[0] = 0;
      hold_until_rejected(REJ_LINK, 60, 3000);
      port_up[0] = 1;
    end
  join
  expect_seen("accepted", accepted_seen);
  expect_seen("REJ_GLOBAL_KILL", reason_seen[REJ_GLOBAL_KILL]);
  expect_seen("REJ_SESSION_DOWN", reason_seen[REJ_SESSION_DOWN]);
  expect_seen("REJ_LINK", reason_seen[REJ_LINK]);
  expect_seen("REJ_NO_STATE", reason_seen[REJ_NO_STATE]);
  expect_seen("REJ_QTY", reason_seen[REJ_QTY]);
  expect_seen("REJ_COLLAR", reason_seen[REJ_COLLAR]);
endtask

// 16-byte messages back to back at 25G on instruments of one bank, every message deciding,
// on every venue at once
task automatic test_bank_pressure();
  localparam real BytesPerCycle = 25.0e9 / 8.0 / 322.265625e6;
  localparam int FrameBytes = 1538;
  localparam int FirstMessage = 62;
  localparam int Messages = 90;
  limit_t l;
  longint start;
  int frames;
  int decided;
  l = '{
      max_long: 1 << 30,
      max_short: 1 << 30,
      max_qty: 1000,
      max_notional: 64'h7fff_ffff_ffff,
      collar: 1 << 30
  };
  if (!$value$plusargs("frames=%d", frames)) frames = 200;
  pool_size = POOL;
  for (int v = 0; v < NUM_VENUES; v++) begin
    set_limit(v, 0, l);
    model.limit[v][0] = l;
    for (int i = 0; i < POOL; i++) begin
      pool[v][i]   = 4 * (i + 1);
      ref_of[v][i] = 0;
    end
  end
  setup_sessions(16'hffff, 16'hffff, 0, 1 << 20);
  start_rate = 100;
  busy_min = 1;
  busy_max = 1;
  credit_min = 1;
  credit_max = 2;
  repeat (20) @(negedge clk);

  // the key lands with its eighth byte and the rule reads either the key or the last field
  start = cycle + 10;
  decided = 0;
  for (int f = 0; f < frames; f++) begin
    for (int m = 0; m < Messages; m++) begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        longint offset;
        longint key_cycle;
        longint last_cycle;
        longint read_cycle;
        offset = longint'(f) * FrameBytes + FirstMessage + 16 * m + 7 * v;
        key_cycle = start + longint'($floor(real'(offset + 7) / BytesPerCycle));
        last_cycle = start + longint'($floor(real'(offset + 15) / BytesPerCycle));
        read_cycle = $urandom_range(1) ? last_cycle : key_cycle;
        while (key_cycle > cycle + 30) @(negedge clk);
        add_message(v, key_cycle + 3, (f * Messages + m) % POOL, 1, m % NUM_SESSIONS,
                    dzh_side_e'(m % 2), $urandom_range(10, 1), 0, int'(read_cycle - key_cycle) + 3);
        decided++;
      end
    end
  end
  repeat (40) @(negedge clk);
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int i = 0; i < POOL; i++) begin
      table_access(0, TBL_RISK_INSTR, TBL_IDX_W'((v << 14) | pool[v][i]), '0);
    end
  end
  $display("bank pressure: %0d decisions, %0d in pairs, write buffer peak %0d", decided,
           2 * same_cycle_pairs, wb_peak);
  if (reason_seen[REJ_NO_STATE] != 0)
    fail($sformatf("%0d decisions rejected with REJ_NO_STATE", reason_seen[REJ_NO_STATE]));
  expect_seen("accepted", accepted_seen);
  expect_seen("two decisions in one cycle", same_cycle_pairs);
endtask

// core reset in the middle of traffic, and a table access in the first cycle after it
task automatic test_reset();
  longint released;
  pool_size = 24;
  load_tables(300, 200);
  setup_sessions(6, 1, 8, 3000);
  msg_rate  = 60;
  host_rate = 20;
  run_random(1500);
  host_rate = 0;
  repeat (3) @(negedge clk);

  rst = 1'b1;
  stepping = 0;
  sched_pre.delete();
  sched_dec.delete();
  credits_due.delete();
  for (int v = 0; v < NUM_VENUES; v++) last_dec_cycle[v] = 0;
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    queued[s] = 0;
    host_frames[s].delete();
    una[s] = nxt[s];
    nxt_next[s] = nxt[s];
  end
  reserve_out = 0;
  kill_now = 0;
  for (int v = 0; v < NUM_VENUES; v++) begin
    dec.pre[v] = '0;
    dec.dec[v] = '0;
  end
  risk.hostres_req = '0;
  risk.tx_start = '0;
  risk.queue_pop = '0;
  hostq.log_credit = 1'b0;
  for (int n = 0; n < 5; n++) begin
    @(negedge clk);
    for (int l = 0; l < RISK_LANES; l++) begin
      if (risk.order[l].valid || hostq.reject[l].valid) fail("output during reset");
    end
    if (risk.hostres_rsp.valid || tbl.rsp[TBL_T_RISK].ack) fail("answer during reset");
  end
  @(negedge clk);
  #0.1;
  rst = 1'b0;
  first_cycle = cycle;
  model = new(first_cycle);
  stepping = 1;

  // the first access waits for the sweep and sees reset state
  table_access(0, TBL_RISK_SESSION, TBL_IDX_W'(0), '0);
  released = cycle;
  if (released - first_cycle < NUM_INSTR / 4)
    fail($sformatf("table access acknowledged %0d cycles after reset", released - first_cycle));
  if (table_rdata[118:116] !== 3'(4) || table_rdata[95:0] !== '0) fail("session state after reset");
  begin
    logic [31:0] status;
    csr_read(dzh_regs_pkg::RISK_STATUS, status);
    if (status[0] !== 1'b1 || status[12:8] !== 5'(LOG_ORDERS)) fail("status after reset");
  end

  load_tables(300, 200);
  setup_sessions(6, 1, 8, 3000);
  host_rate = 20;
  run_random(3000);
  expect_seen("accepted", accepted_seen);
endtask

// host position sets on one instrument traded in every group, against tight position limits
task automatic test_host_collide();
  limit_t l;
  pool_size = 1;
  qty_max   = 12;
  load_tables(20, 300);
  l = '{max_long: 24, max_short: 24, max_qty: 1000, max_notional: 64'd1 << 40, collar: 300};
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int p = 0; p < 4; p++) begin
      set_limit(v, p, l);
      model.limit[v][p] = l;
    end
  end
  setup_sessions(1000, 0, 0, 1 << 20);
  msg_rate   = 90;
  start_rate = 60;
  fork
    run_random(run_cycles);
    begin
      longint stop;
      stop = cycle + run_cycles;
      while (cycle < stop) begin
        int v;
        repeat ($urandom_range(6, 1)) @(negedge clk);
        v = $urandom_range(NUM_VENUES - 1);
        adjust_instr(v, pool[v][0], 1, longint'($urandom_range(40)) - 20, 0, 0, 0, ref_of[v][0]);
      end
    end
  join
  expect_seen("adjustments", adjust_seen);
  expect_seen("accepted", accepted_seen);
  expect_seen("REJ_LONG", reason_seen[REJ_LONG]);
  expect_seen("REJ_SHORT", reason_seen[REJ_SHORT]);
endtask

// a refused host frame holds its session, so a shorter frame behind it cannot overtake it
task automatic reserve_frame(int s, int unsigned bytes, output bit granted,
                             output dzh_reject_e why, input int port = -1);
  if (port < 0) port = NUM_FEED_PORTS + int'(model.cfg[s].port);
  forced_req = '{
      valid: 1,
      session: SESSION_W'(s),
      port: PORT_W'(port),
      buffer: 1'(bytes % 2),
      bytes: 16'(bytes)
  };
  forced = 1;
  while (forced || reserve_out) @(negedge clk);
  granted = last_granted;
  why = last_reason;
endtask

task automatic expect_hold(logic [31:0] expected);
  logic [31:0] value;
  csr_read(dzh_regs_pkg::RISK_HOST_HOLD, value);
  if (value !== expected) fail($sformatf("HOST_HOLD %h expected %h", value, expected));
endtask

task automatic expect_frame(int s, int unsigned bytes, bit granted, dzh_reject_e why,
                            int port = -1);
  bit got;
  dzh_reject_e reason;
  reserve_frame(s, bytes, got, reason, port);
  if (got !== granted || reason !== why)
    fail($sformatf("frame of %0d bytes on session %0d port %0d: granted %0b %s, expected %0b %s",
                   bytes, s, port, got, reason.name(), granted, why.name()));
endtask

task automatic test_host_hold();
  auto_release = 0;
  start_rate = 0;
  pool_size = 8;
  load_tables(1000, 1000);
  setup_sessions(100, 0, 0, 150);
  repeat (10) @(negedge clk);

  // H1 does not fit, H2 would
  expect_frame(0, 200, 0, REJ_WINDOW);
  expect_frame(0, 100, 0, REJ_WINDOW);
  expect_hold(32'h1);
  if (NUM_SESSIONS > 1) begin
    expect_frame(1, 100, 1, REJ_NONE);
    expect_hold(32'h1);
  end

  // a held session stays held when its window opens
  peer[0] = 300;
  repeat (10) @(negedge clk);
  expect_frame(0, 100, 0, REJ_WINDOW);

  // released, H1 again and then H2
  csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'h1);
  expect_hold(32'h0);
  expect_frame(0, 200, 1, REJ_NONE);
  expect_frame(0, 100, 1, REJ_NONE);
  expect_hold(32'h0);

  // a link refusal holds with its own reason
  port_up[model.cfg[0].port] = 0;
  repeat (4) @(negedge clk);
  expect_frame(0, 10, 0, REJ_LINK);
  port_up[model.cfg[0].port] = 1;
  repeat (4) @(negedge clk);
  expect_frame(0, 10, 0, REJ_LINK);
  expect_hold(32'h1);

  // orders of a held session are still accepted
  peer[0] = 1 << 20;
  repeat (10) @(negedge clk);
  msg_rate = 50;
  sessions_used = 1;
  run_random(300);
  expect_hold(32'h1);
  csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'hff);
  expect_frame(0, 40, 1, REJ_NONE);
  expect_hold(32'h0);
  expect_seen("accepted", accepted_seen);
  expect_seen("refused reservations", refused_seen);
  expect_seen("granted reservations", granted_seen);
endtask

// a session frame for another port than its session's is refused with REJ_WRONG_PORT ahead of
// every other reason, and holds the session like any refusal
task automatic test_host_port();
  int right_port;
  int other_order_port;
  auto_release = 0;
  start_rate = 0;
  pool_size = 8;
  load_tables(1000, 1000);
  setup_sessions(100, 0, 0, 150);
  repeat (10) @(negedge clk);
  right_port = NUM_FEED_PORTS + int'(model.cfg[0].port);
  other_order_port = (NUM_ORDER_PORTS > 1) ? NUM_FEED_PORTS + 1 - int'(model.cfg[0].port) : 0;

  // refusal, hold, and a right-port frame of the held session refused with the same reason
  expect_frame(0, 100, 0, REJ_WRONG_PORT, other_order_port);
  expect_hold(32'h1);
  expect_frame(0, 100, 0, REJ_WRONG_PORT, right_port);
  expect_hold(32'h1);
  if (NUM_SESSIONS > 1) begin
    expect_frame(1, 100, 1, REJ_NONE);
    expect_hold(32'h1);
  end

  // released, then granted on its own port
  csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'h1);
  expect_hold(32'h0);
  expect_frame(0, 40, 1, REJ_NONE, right_port);
  expect_hold(32'h0);

  // a feed port, and a frame that would not fit the window either
  expect_frame(0, 200, 0, REJ_WRONG_PORT, 0);
  expect_hold(32'h1);
  csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'h1);
  expect_hold(32'h0);

  // a session held by another refusal keeps that reason for a wrong port
  expect_frame(0, 200, 0, REJ_WINDOW, right_port);
  expect_frame(0, 10, 0, REJ_WINDOW, other_order_port);
  expect_hold(32'h1);
  csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'h1);
  expect_frame(0, 10, 1, REJ_NONE, right_port);
  expect_hold(32'h0);
  expect_seen("refused reservations", refused_seen);
  expect_seen("granted reservations", granted_seen);
endtask

// prices and quantities at the ends of their ranges, with open notionals near 2^64
task automatic test_notional_extremes();
  longint prices[6] = '{-64'sd2147483648, 64'sd2147483647, -64'sd1, -64'sd2147483647, 64'sd1, 64'sd0};
  int unsigned quantities[6] = '{32'hffffffff, 32'h7fffffff, 32'h80000000, 32'h40000000, 1, 0};
  longint unsigned notionals[4] = '{64'd0, 64'h8000_0000_0000_0000, 64'hffff_fffe_0000_0000,
                                    64'hbfff_ffff_0000_0000};
  longint unsigned ceilings[4] = '{64'hffff_ffff_ffff_ffff, 64'h8000_0000_0000_0000,
                                   64'h4000_0000_8000_0000, 64'hffff_ff00_0000_0000};
  int extreme_decisions;
  pool_size = 8;
  load_tables(100, 100);
  for (int v = 0; v < NUM_VENUES; v++) begin
    for (int p = 0; p < 4; p++) begin
      limit_t l;
      l = '{max_long: 32'h7fffffff, max_short: 32'h7fffffff, max_qty: 32'hffffffff,
            max_notional: ceilings[p], collar: 32'hffffffff};
      set_limit(v, p, l);
      model.limit[v][p] = l;
    end
    for (int i = 0; i < pool_size; i++) begin
      ref_of[v][i] = 0;
      set_instr(v, pool[v][i], 0, notionals[i%4], 0, i % 4);
    end
  end
  setup_sessions(1000, 0, 0, 1 << 20);
  extreme_decisions = 0;
  for (int round = 0; round < 150; round++) begin
    int v;
    int i;
    longint at;
    v = $urandom_range(NUM_VENUES - 1);
    i = $urandom_range(pool_size - 1);
    adjust_instr(v, pool[v][i], 1, 0, 1, notionals[$urandom_range(3)] + $urandom(), 0, 0);
    at = free_pre_cycle(v, cycle + 4);
    for (int k = 0; k < 3; k++) begin
      longint price;
      int unsigned qty;
      price = prices[$urandom_range(5)];
      qty = quantities[$urandom_range(5)];
      if ($urandom_range(3) == 0) price = longint'(int'($urandom()));
      if ($urandom_range(3) == 0) qty = $urandom();
      if (price == -64'sd2147483648 && qty == 32'hffffffff) extreme_decisions++;
      add_message(v, at, i, 1, $urandom_range(sessions_used - 1), dzh_side_e'($urandom_range(1)),
                  qty, price, 3 + k % 2);
      at = free_pre_cycle(v, at + 1);
    end
    repeat (14) @(negedge clk);
  end
  repeat (20) @(negedge clk);
  expect_seen("most negative price at the largest quantity", extreme_decisions);
  expect_seen("accepted", accepted_seen);
  expect_seen("REJ_NOTIONAL", reason_seen[REJ_NOTIONAL]);
  expect_seen("REJ_LONG", reason_seen[REJ_LONG]);
endtask

task automatic run_test(string name);
  if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 6000;
  case (name)
    "risk_same_instr": test_same_instr();
    "risk_venues_session": test_venues_session();
    "risk_host_adjust": test_host_adjust();
    "risk_tokens_window": test_tokens_window();
    "risk_queue_log": test_queue_log();
    "risk_bank_pressure": test_bank_pressure();
    "risk_reset": test_reset();
    "risk_host_collide": test_host_collide();
    "risk_host_hold": test_host_hold();
    "risk_host_port": test_host_port();
    "risk_notional_extremes": test_notional_extremes();
    default: test_random();
  endcase
endtask
