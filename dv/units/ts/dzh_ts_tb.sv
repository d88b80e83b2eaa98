module dzh_ts_tb;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  dzh_csr_if u_csr ();
  dzh_ts_if u_ts ();

  dzh_ts u_dut (
      .clk(clk),
      .rst(rst),
      .csr(u_csr),
      .ts (u_ts)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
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
    if (!finished) begin
      $display("TEST FAILED");
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] error: %s", cycle, text);
    end
  endfunction

  // stimulus, driven just after each rising edge
  dzh_csr_req_t         request;
  logic [NUM_PORTS-1:0] rx_start;
  logic [NUM_PORTS-1:0] tx_start;

  initial begin
    request  = '0;
    rx_start = '0;
    tx_start = '0;
  end

  assign u_csr.req = request;

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(u_csr.req.valid)
  );
  assign u_ts.rx_sof = rx_start;
  assign u_ts.tx_sof = tx_start;

  // reference time model
  typedef struct packed {
    logic [63:0] ns;
    logic [31:0] frac;
  } time_t;

  typedef struct packed {
    logic [7:0]  incr_ns;
    logic [31:0] incr_frac;
    logic [31:0] load_lo;
    logic [31:0] load_hi;
    logic [31:0] load_frac;
    logic [31:0] rx_corr;
  } regs_t;

  typedef struct {
    int unsigned due;
    logic [31:0] value;
  } pending_t;

  localparam regs_t REGS_RESET = '{
      incr_ns: TS_INCR_NS_RESET[7:0],
      incr_frac: TS_INCR_FRAC_RESET,
      load_lo: '0,
      load_hi: '0,
      load_frac: '0,
      rx_corr: '0
  };

  time_t                      model_time;
  regs_t                      regs_now;
  regs_t                      regs_before;
  logic [                1:0] command_now = '0;
  logic [                1:0] command_before = '0;
  bit                         valid_now = 1'b0;
  bit                         reset_next = 1'b1;
  dzh_csr_req_t               request_before = '0;
  logic [               31:0] snap_hi = '0;
  logic [               31:0] snap_frac = '0;
  pending_t                   reads[$];
  logic [  NUM_PORTS-1:0]     rx_due_now = '0;
  logic [  NUM_PORTS-1:0]     rx_due_next = '0;
  logic [NUM_PORTS-1:0][63:0] rx_expect_now;
  logic [NUM_PORTS-1:0][63:0] rx_expect_next;
  logic [  NUM_PORTS-1:0]     tx_due = '0;
  logic [NUM_PORTS-1:0][63:0] tx_expect;
  logic [NUM_PORTS-1:0][63:0] rx_held = '0;
  logic [NUM_PORTS-1:0][63:0] tx_held = '0;
  int unsigned                rx_stamps = 0;
  int unsigned                tx_stamps = 0;

  function automatic regs_t apply_write(input regs_t regs, input dzh_csr_req_t req);
    regs_t next = regs;
    if (req.valid && req.write) begin
      case (req.addr)
        TS_INCR_NS:   next.incr_ns = req.wdata[7:0];
        TS_INCR_FRAC: next.incr_frac = req.wdata;
        TS_LOAD_LO:   next.load_lo = req.wdata;
        TS_LOAD_HI:   next.load_hi = req.wdata;
        TS_LOAD_FRAC: next.load_frac = req.wdata;
        TS_RX_CORR:   next.rx_corr = req.wdata;
        default:      ;
      endcase
    end
    return next;
  endfunction

  function automatic logic [1:0] command_of(input dzh_csr_req_t req);
    if (req.valid && req.write && req.addr == TS_CMD) begin
      return {req.wdata[TS_CMD_ADJUST_LSB], req.wdata[TS_CMD_SET_LSB]};
    end
    return 2'b00;
  endfunction

  function automatic time_t advance(input time_t value, input regs_t regs);
    logic [95:0] sum;
    sum = {value.ns, value.frac} + {56'd0, regs.incr_ns, regs.incr_frac};
    return time_t'(sum);
  endfunction

  function automatic logic [31:0] register_value(input logic [15:0] addr, input regs_t regs,
                                                 input time_t value);
    case (addr)
      TS_TIME_LO:   return value.ns[31:0];
      TS_TIME_HI:   return snap_hi;
      TS_TIME_FRAC: return snap_frac;
      TS_INCR_NS:   return {24'd0, regs.incr_ns};
      TS_INCR_FRAC: return regs.incr_frac;
      TS_LOAD_LO:   return regs.load_lo;
      TS_LOAD_HI:   return regs.load_hi;
      TS_LOAD_FRAC: return regs.load_frac;
      TS_RX_CORR:   return regs.rx_corr;
      default:      return '0;
    endcase
  endfunction

  // Cycle c is evaluated at its falling edge. Registers of cycle c hold the writes requested up
  // to cycle c-1. The time is zero in a cycle that starts with the registers in reset and in the
  // cycle after it, and otherwise it is the time of cycle c-1 plus the increment held in cycle
  // c-2, unless a command held in cycle c-2 sets it or adds the offset held then. Requests and
  // starts count in any cycle whose closing edge does not reset.
  always @(negedge clk) begin
    time_t       next_time;
    logic [31:0] rdata;
    regs_t       regs_step;
    logic [1:0]  command_step;

    regs_step = regs_before;
    command_step = command_before;
    regs_before = regs_now;
    command_before = command_now;

    if (reset_next) begin
      valid_now   = 1'b0;
      model_time  = '0;
      regs_now    = REGS_RESET;
      command_now = 2'b00;
      snap_hi     = '0;
      snap_frac   = '0;
      reads.delete();
      rx_due_now  = '0;
      rx_due_next = '0;
      tx_due      = '0;
      rx_held     = '0;
      tx_held     = '0;
    end else begin
      regs_now = apply_write(regs_now, request_before);
      command_now = command_of(request_before);
      if (!valid_now) begin
        next_time = '0;
      end else if (command_step[0]) begin
        next_time = '{ns: {regs_step.load_hi, regs_step.load_lo}, frac: regs_step.load_frac};
      end else begin
        next_time = advance(model_time, regs_step);
        if (command_step[1]) begin
          next_time.ns = next_time.ns + {regs_step.load_hi, regs_step.load_lo};
        end
      end
      model_time = next_time;
      valid_now  = 1'b1;

      // read data of the request two cycles back
      rdata = u_csr.rdata[CSR_T_TS];
      if (reads.size() != 0 && reads[0].due == cycle) begin
        checks++;
        if (rdata !== reads[0].value) begin
          fail($sformatf("read data %h, expected %h", rdata, reads[0].value));
        end
        void'(reads.pop_front());
      end else if (rdata !== '0) begin
        fail($sformatf("read data %h in a cycle that answers no read", rdata));
      end

      // time and stamps
      checks++;
      if (u_ts.now !== model_time.ns) begin
        fail($sformatf("time %h, expected %h", u_ts.now, model_time.ns));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_due_now[p]) begin
          rx_held[p] = rx_expect_now[p];
          rx_stamps++;
        end
        if (tx_due[p]) begin
          tx_held[p] = tx_expect[p];
          tx_stamps++;
        end
        if (u_ts.rx_mark[p] !== rx_due_now[p]) begin
          fail($sformatf("port %0d RX mark %b, expected %b", p, u_ts.rx_mark[p], rx_due_now[p]));
        end
        if (u_ts.rx_ts[p] !== rx_held[p]) begin
          fail($sformatf("port %0d RX stamp %h, expected %h", p, u_ts.rx_ts[p], rx_held[p]));
        end
        if (u_ts.tx_ts[p] !== tx_held[p]) begin
          fail($sformatf("port %0d TX stamp %h, expected %h", p, u_ts.tx_ts[p], tx_held[p]));
        end
      end
      rx_due_now = rx_due_next;
      rx_expect_now = rx_expect_next;
    end

    // requests and starts of this cycle, taken at the next edge unless it resets
    reset_next = rst;
    request_before = request;
    rx_due_next = '0;
    tx_due = '0;
    if (!rst) begin
      if (request.valid && !request.write) begin
        reads.push_back('{due: cycle + 2, value: register_value(request.addr, regs_now,
                                                                model_time)});
        if (request.addr == TS_TIME_LO) begin
          snap_hi   = model_time.ns[63:32];
          snap_frac = model_time.frac;
        end
      end
      rx_due_next = rx_start;
      tx_due = tx_start;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_expect_next[p] = model_time.ns + {{32{regs_now.rx_corr[31]}}, regs_now.rx_corr};
        tx_expect[p] = model_time.ns;
      end
    end
  end

  // bus and start drivers
  task automatic step();
    @(posedge clk);
    #1;
    request  = '0;
    rx_start = '0;
    tx_start = '0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    request = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    u_csr_monitor.issue();
    step();
  endtask

  task automatic read(input logic [15:0] addr);
    request = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    u_csr_monitor.issue();
    step();
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic read_time();
    read(TS_TIME_LO);
    read(TS_TIME_HI);
    read(TS_TIME_FRAC);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(posedge clk);
    #1;
    request  = '0;
    rx_start = '0;
    tx_start = '0;
    rst = 1'b1;
    idle(cycles);
    rst = 1'b0;
  endtask

  // random starts on random ports for some cycles, with reads in between
  task automatic start_traffic(input int unsigned cycles, input int unsigned pct);
    repeat (cycles) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_start[p] = $urandom_range(99) < pct;
        tx_start[p] = $urandom_range(99) < pct;
      end
      if ($urandom_range(3) == 0) begin
        request = '{valid: 1'b1, write: 1'b0, addr: TS_TIME_LO, wdata: '0};
        u_csr_monitor.issue();
      end
      step();
    end
  endtask

  task automatic random_request();
    logic [15:0] addresses[10] = '{
        TS_TIME_LO,
        TS_TIME_HI,
        TS_TIME_FRAC,
        TS_INCR_NS,
        TS_INCR_FRAC,
        TS_LOAD_LO,
        TS_LOAD_HI,
        TS_LOAD_FRAC,
        TS_CMD,
        TS_RX_CORR
    };
    logic [15:0] addr = addresses[$urandom_range(9)];
    bit write_it = $urandom_range(1);
    logic [31:0] data = $urandom;
    if (addr == TS_CMD) begin
      data = $urandom_range(3);
    end
    if (addr == TS_INCR_NS) begin
      data = {$urandom_range(255), 4'($urandom)};
    end
    request = '{valid: 1'b1, write: write_it, addr: addr, wdata: data};
    u_csr_monitor.issue();
  endtask

  // tests
  task automatic test_rate();
    read_time();
    idle(50);
    read_time();
    idle(1000);
    read_time();

    // whole and fractional increments, including one that carries every cycle
    write(TS_INCR_NS, 32'h0000_0006);
    write(TS_INCR_FRAC, 32'h8000_0001);
    idle(3);
    read_time();
    idle(100);
    read_time();
    write(TS_INCR_NS, 32'hffff_ff00);
    write(TS_INCR_FRAC, 32'hffff_ffff);
    idle(20);
    read_time();
    write(TS_INCR_NS, 32'h0000_0003);
    write(TS_INCR_FRAC, TS_INCR_FRAC_RESET);
    idle(5);
    read_time();
  endtask

  task automatic test_set_adjust();
    // set just below a carry into bit 32, and let it run over
    write(TS_LOAD_HI, 32'h0000_0001);
    write(TS_LOAD_LO, 32'hffff_fff0);
    write(TS_LOAD_FRAC, 32'hf000_0000);
    write(TS_CMD, 32'h1);
    for (int k = 0; k < 12; k++) read_time();

    // negative and positive adjusts across the carry
    write(TS_LOAD_HI, 32'hffff_ffff);
    write(TS_LOAD_LO, 32'hffff_ffe0);
    write(TS_CMD, 32'h2);
    for (int k = 0; k < 4; k++) read_time();
    write(TS_LOAD_HI, 32'h0000_0000);
    write(TS_LOAD_LO, 32'h0000_0040);
    write(TS_CMD, 32'h2);
    for (int k = 0; k < 4; k++) read_time();

    // both bits, set wins
    write(TS_LOAD_HI, 32'h1234_5678);
    write(TS_LOAD_LO, 32'h9abc_def0);
    write(TS_CMD, 32'h3);
    read_time();
    read_time();

    // an adjust between the read of TIME_LO and the reads of TIME_HI and TIME_FRAC, in every
    // cycle distance, so the halves must still come from one cycle
    for (int gap = 0; gap < 4; gap++) begin
      write(TS_LOAD_HI, $urandom);
      write(TS_LOAD_LO, $urandom);
      read(TS_TIME_LO);
      idle(gap);
      write(TS_CMD, 32'h2);
      for (int k = 0; k < 4; k++) begin
        read(TS_TIME_HI);
        read(TS_TIME_FRAC);
      end
      read_time();
    end

    // a set landing between the halves
    write(TS_LOAD_HI, $urandom);
    write(TS_LOAD_LO, $urandom);
    write(TS_LOAD_FRAC, $urandom);
    read(TS_TIME_LO);
    write(TS_CMD, 32'h1);
    read(TS_TIME_HI);
    read(TS_TIME_FRAC);
    read(TS_TIME_HI);
    read_time();

    // a read of TIME_LO in every cycle around a command
    write(TS_LOAD_LO, 32'h0000_1000);
    write(TS_LOAD_HI, 32'h0);
    write(TS_CMD, 32'h2);
    for (int k = 0; k < 6; k++) read(TS_TIME_LO);
  endtask

  task automatic test_stamps();
    // corrections of both signs, starts on one port in back-to-back cycles and on all at once
    logic [31:0] corrections[4] = '{32'h0, 32'h0000_0100, 32'hffff_ff00, 32'h8000_0000};
    foreach (corrections[k]) begin
      write(TS_RX_CORR, corrections[k]);
      rx_start = '1;
      tx_start = '1;
      step();
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_start = '0;
        rx_start[p] = 1'b1;
        step();
        rx_start[p] = 1'b1;
        tx_start[p] = 1'b1;
        step();
      end
      start_traffic(200, 30);
    end

    // a start in the cycle of a correction write, of a command and of an increment change
    write(TS_LOAD_LO, 32'h0000_0500);
    write(TS_LOAD_HI, 32'h0);
    rx_start = '1;
    tx_start = '1;
    write(TS_RX_CORR, 32'h0000_0077);
    rx_start = '1;
    tx_start = '1;
    write(TS_CMD, 32'h2);
    for (int k = 0; k < 4; k++) begin
      rx_start = '1;
      tx_start = '1;
      step();
    end
    rx_start = '1;
    write(TS_INCR_FRAC, 32'hdead_beef);
    start_traffic(20, 50);
  endtask

  task automatic test_random();
    for (int k = 0; k < 20000; k++) begin
      if ($urandom_range(2) == 0) random_request();
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_start[p] = $urandom_range(9) == 0;
        tx_start[p] = $urandom_range(9) == 0;
      end
      step();
      if ($urandom_range(4999) == 0) apply_reset($urandom_range(4, 1));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    apply_reset(5);
    case (test_name)
      "rate": test_rate();
      "set_adjust": test_set_adjust();
      "stamps": test_stamps();
      "random": test_random();
      default: begin
        test_rate();
        test_set_adjust();
        test_stamps();
        apply_reset(3);
        idle(4);
        read_time();
        test_stamps();
      end
    endcase
    start_traffic(100, 20);
    idle(10);
    $display("%0d cycles checked, %0d RX and %0d TX stamps", checks, rx_stamps, tx_stamps);
    errors += u_csr_monitor.differences();
    finished = 1'b1;
    if (errors != 0 || checks < 300 || rx_stamps == 0 || tx_stamps == 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
