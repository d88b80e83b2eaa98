module dzh_ord_log_tb;
  import dzh_pkg::*;
  import dzh_ord_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  // a 64-byte order frame with preamble and gap is 84 bytes, 8.2 cycles of a 25G port
  localparam int FRAME_CYCLES = 8;
  localparam int RECORD_BEATS = 7;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  logic           [NUM_ORDER_PORTS-1:0] ready;
  hold_entry_t    [NUM_ORDER_PORTS-1:0] entry;
  dzh_tx_status_e [NUM_ORDER_PORTS-1:0] status;
  logic           [NUM_ORDER_PORTS-1:0] pop;
  dzh_axis_t                            log_beat;
  logic                                 order_done;

  dzh_ord_log u_dut (
      .clk       (clk),
      .rst       (rst),
      .ready     (ready),
      .entry     (entry),
      .status    (status),
      .pop       (pop),
      .log_beat  (log_beat),
      .order_done(order_done)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;
  string       test_name;
  bit          finished = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES && !finished) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  final begin
    if (!finished) $display("TEST FAILED");
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("[%0d] error: %s", cycle, text);
  endfunction

  // Order port stand-ins: each keeps a hold of LOG_HOLD orders as dzh_ord_port does, starts an
  // order as soon as its previous frame is out and risk has a reservation left, and counts a
  // start that finds the hold full as a stall.
  typedef struct {
    hold_entry_t    entry;
    dzh_tx_status_e status;
    int unsigned    ends;
  } held_t;

  held_t       hold         [NUM_ORDER_PORTS][$];
  held_t       sent         [NUM_ORDER_PORTS][$];
  int unsigned next_start   [NUM_ORDER_PORTS];
  bit          port_on      [NUM_ORDER_PORTS];
  int          reservations = LOG_ORDERS;
  int unsigned starts       [NUM_ORDER_PORTS];
  int unsigned stalls = 0;
  int unsigned refused = 0;
  int unsigned beats_out = 0;
  int unsigned orders_out = 0;
  int unsigned first_beat = 0;
  int unsigned last_beat = 0;
  bit          credit_due = 1'b0;
  logic [AXIS_DW-1:0] record_beats[$];
  int unsigned order_id = 1;
  int unsigned frame_max = FRAME_CYCLES;
  int unsigned gap_max = 0;

  function automatic hold_entry_t random_entry(input int port);
    hold_entry_t e;
    e = '0;
    e.entry.mode = dzh_mode_e'($urandom_range(1));
    e.entry.order_id = order_id++;
    e.entry.venue = VENUE_W'($urandom_range(NUM_VENUES - 1));
    e.entry.instr = INSTR_W'($urandom);
    e.entry.side = dzh_side_e'($urandom_range(1));
    e.entry.price = PRICE_W'($urandom);
    e.entry.qty = QTY_W'($urandom);
    e.entry.key = KEY_W'($urandom);
    e.entry.trig_port = PORT_W'($urandom_range(NUM_FEED_PORTS - 1));
    e.entry.trig_frame = FRAME_ID_W'($urandom);
    e.entry.rx_ts = {$urandom, $urandom};
    e.session = SESSION_W'($urandom_range(NUM_SESSIONS - 1));
    e.dropped = $urandom_range(9) == 0;
    e.seq = e.dropped ? '0 : $urandom;
    e.ipid = e.dropped ? '0 : 16'($urandom);
    e.bytes = 16'($urandom_range(64));
    e.ended = 1'b1;
    e.tx_ts = {$urandom, $urandom};
    return e;
  endfunction

  // expected beats from the record tables of the specification
  function automatic void expect_record(input int port, input held_t h,
                                        output logic [AXIS_DW-1:0] beats[RECORD_BEATS]);
    foreach (beats[b]) beats[b] = '0;
    beats[0][7:0] = 8'h01;
    beats[0][10:8] = 3'(h.entry.session);
    beats[0][14:12] = 3'(NUM_FEED_PORTS + port);
    beats[0][16] = h.entry.entry.mode;
    beats[0][17] = h.entry.entry.side;
    beats[0][18] = 1'(h.entry.entry.venue);
    beats[0][22:20] = 3'(h.entry.entry.trig_port);
    beats[0][63:32] = h.entry.entry.order_id;
    beats[1] = {h.entry.bytes, h.entry.ipid, h.entry.seq};
    beats[2] = {32'(h.entry.entry.qty), 32'(h.entry.entry.price)};
    beats[3][31:0] = 32'(h.entry.entry.key);
    beats[3][47:32] = 16'(h.entry.entry.trig_frame);
    beats[3][61:48] = 14'(h.entry.entry.instr);
    beats[4] = h.entry.entry.rx_ts;
    beats[5][7:0] = 8'h02;
    beats[5][10:8] = 3'(h.entry.session);
    beats[5][14:12] = 3'(NUM_FEED_PORTS + port);
    beats[5][17:16] = h.status;
    beats[5][63:32] = h.entry.entry.order_id;
    beats[6] = h.entry.dropped ? '0 : h.entry.tx_ts;
  endfunction

  initial begin
    ready  = '0;
    entry  = '0;
    status = '0;
  end

  always @(negedge clk) begin
    // hold heads offered to the log in this cycle, popped at the edge
    for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
      ready[p]  = 1'b0;
      entry[p]  = '0;
      status[p] = TXS_SENT;
      if (hold[p].size() != 0 && hold[p][0].ends <= cycle) begin
        ready[p]  = 1'b1;
        entry[p]  = hold[p][0].entry;
        status[p] = hold[p][0].status;
      end
    end
    if (!rst) begin
      // the log stream is drained, so a reservation comes back the cycle after the beat that
      // ends a status record
      if (credit_due) begin
        reservations++;
        credit_due = 1'b0;
      end
      if (log_beat.tvalid) begin
        if (beats_out == 0) first_beat = cycle;
        last_beat = cycle;
        beats_out++;
        record_beats.push_back(log_beat.tdata);
        if (log_beat.tkeep !== '1 ||
            log_beat.tlast !== (record_beats.size() == 5 || record_beats.size() == 7)) begin
          fail("tkeep or tlast wrong");
        end
        if (record_beats.size() == RECORD_BEATS) begin
          int port;
          logic [AXIS_DW-1:0] expected[RECORD_BEATS];
          port = int'(record_beats[0][14:12]) - NUM_FEED_PORTS;
          if (port < 0 || port >= NUM_ORDER_PORTS || sent[port].size() == 0) begin
            fail($sformatf("record for unknown port %0d", port));
          end else begin
            expect_record(port, sent[port].pop_front(), expected);
            foreach (expected[b]) begin
              if (record_beats[b] !== expected[b]) begin
                fail($sformatf("port %0d beat %0d: %h, expected %h", port, b, record_beats[b],
                               expected[b]));
              end
            end
          end
          record_beats.delete();
          orders_out++;
          credit_due = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
        if (pop[p]) begin
          if (!ready[p]) fail($sformatf("port %0d popped with nothing ready", p));
          else sent[p].push_back(hold[p].pop_front());
        end
      end
      for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
        if (port_on[p] && cycle >= next_start[p]) begin
          if (reservations == 0) begin
            refused++;
          end else if (hold[p].size() == LOG_HOLD) begin
            stalls++;
          end else begin
            held_t h;
            h.entry = random_entry(p);
            h.status = dzh_tx_status_e'($urandom_range(2));
            h.ends = cycle + $urandom_range(frame_max, FRAME_CYCLES);
            hold[p].push_back(h);
            reservations--;
            starts[p]++;
            next_start[p] = h.ends + $urandom_range(gap_max);
          end
        end
      end
    end
  end

  task automatic run(input int unsigned cycles, input bit both);
    for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
      port_on[p] = (p == 0) || both;
      next_start[p] = cycle + 1;
    end
    repeat (cycles) @(negedge clk);
    foreach (port_on[p]) port_on[p] = 1'b0;
    repeat (300) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate";
    foreach (port_on[p]) begin
      port_on[p] = 1'b0;
      starts[p]  = 0;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    // every order port starting minimum-length orders back to back
    run(20000, 1'b1);
    $display("LOG both ports: %0d orders started, %0d beats in %0d cycles, %0d refused for lack of a reservation",
             orders_out, beats_out, last_beat - first_beat + 1, refused);
    if (real'(beats_out) / real'(last_beat - first_beat + 1) < 0.99 && NUM_ORDER_PORTS > 1) begin
      fail("the log left cycles without a beat while records were waiting");
    end

    // one port alone must never be refused
    refused = 0;
    run(10000, 1'b0);
    if (refused != 0) fail($sformatf("one port alone was refused %0d times", refused));

    // frames of random length and gaps on every port
    frame_max = 40;
    gap_max = 30;
    run(20000, 1'b1);

    foreach (hold[p]) begin
      if (hold[p].size() != 0 || sent[p].size() != 0) begin
        fail($sformatf("port %0d: orders left behind", p));
      end
    end
    if (reservations != LOG_ORDERS) fail("reservations not all returned");
    if (stalls != 0) fail($sformatf("an order start waited for the log %0d times", stalls));
    $display("%0d orders logged, %0d starts waited for the log", orders_out, stalls);
    finished = 1'b1;
    if (errors == 0 && orders_out > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
