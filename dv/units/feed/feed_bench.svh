  localparam int VENUE = 0;
  localparam int PORT_A = 2 * VENUE;
  localparam int PORT_B = 2 * VENUE + 1;
  localparam int LATENCY = 3;
  localparam int CSR_INDEX = CSR_T_FEED + VENUE;
  localparam int TBL_INDEX = TBL_T_FEED + VENUE;

  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;
  int     max_cycles;
  int     errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  dzh_csr_if csr ();
  dzh_tbl_if tbl ();
  dzh_parse_if line_a ();
  dzh_parse_if line_b ();
  dzh_ts_if ts ();
  dzh_msg_if msg ();
  dzh_hostq_if hostq ();

  dzh_feed #(
      .VENUE(VENUE)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .csr   (csr),
      .tbl   (tbl),
      .line_a(line_a),
      .line_b(line_b),
      .ts    (ts),
      .msg   (msg),
      .hostq (hostq)
  );

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(csr.req.valid)
  );

  dzh_req_monitor #(.NAME("table")) u_tbl_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(tbl.req.valid)
  );

  function automatic void fail(string text);
    $display("ERROR @%0d: %s", cycle, text);
    errors++;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // field descriptors
  typedef struct {
    bit       en;
    bit       little;
    bit       sgn;
    bit [1:0] width;
    bit [2:0] slot;
    bit [7:0] offset;
  } desc_t;

  function automatic int width_bytes(bit [1:0] code);
    return 1 << code;
  endfunction

  function automatic logic [255:0] desc_word(desc_t d);
    logic [255:0] w;
    w = '0;
    w[0] = d.en;
    w[1] = d.little;
    w[2] = d.sgn;
    w[5:4] = d.width;
    w[10:8] = d.slot;
    w[23:16] = d.offset;
    return w;
  endfunction

  // inputs other than the payload, verdict and link
  task automatic bench_quiet();
    csr.req = '0;
    tbl.req = '0;
    ts.now = '0;
    ts.rx_ts = '0;
    ts.tx_ts = '0;
    line_a.frame_end = '0;
    line_a.tcp = '0;
    line_a.slow = '0;
    line_b.frame_end = '0;
    line_b.tcp = '0;
    line_b.slow = '0;
    line_a.settle = '0;
    line_b.settle = '0;
  endtask

  // host bus
  task automatic csr_write(logic [15:0] addr, logic [31:0] data);
    @(negedge clk);
    csr.req.valid = 1;
    csr.req.write = 1;
    csr.req.addr  = addr;
    csr.req.wdata = data;
    u_csr_monitor.issue();
    @(negedge clk);
    csr.req = '0;
  endtask

  task automatic csr_read(logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    csr.req.valid = 1;
    csr.req.write = 0;
    csr.req.addr  = addr;
    csr.req.wdata = '0;
    u_csr_monitor.issue();
    @(negedge clk);
    csr.req = '0;
    if (csr.rdata[CSR_INDEX] !== '0) fail($sformatf("read of %h answered a cycle early", addr));
    @(negedge clk);
    data = csr.rdata[CSR_INDEX];
  endtask

  task automatic tbl_access(bit write, dzh_table_e id, int index, logic [255:0] wdata,
                            output logic [255:0] rdata);
    int waited;
    @(negedge clk);
    tbl.req.valid = 1;
    tbl.req.write = write;
    tbl.req.table_id = id;
    tbl.req.index = TBL_IDX_W'(index);
    tbl.req.wdata = wdata;
    u_tbl_monitor.issue();
    @(negedge clk);
    tbl.req = '0;
    waited  = 0;
    while (!tbl.rsp[TBL_INDEX].ack) begin
      @(negedge clk);
      if (++waited > 20) begin
        fail("table access not acknowledged");
        break;
      end
    end
    rdata = tbl.rsp[TBL_INDEX].rdata;
  endtask
