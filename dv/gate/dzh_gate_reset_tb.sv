`timescale 1ps / 1fs

// Icarus cannot read dzh_pkg, so the small build's port widths are repeated here.
module dzh_gate_reset_tb;

  localparam int NUM_PORTS = 3;
  localparam int SERDES_W = 32;
  localparam int CSR_AW = 16;
  localparam int CSR_DW = 32;
  localparam int AXIS_DW = 64;
  localparam int AXIS_KW = AXIS_DW / 8;
  localparam real CORE_HALF = 1551.5;
  localparam int CORE_RESET_CYCLES = 32;
  localparam int RX_RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2000;

  reg                                        core_clk;
  reg                                        core_rst;
  reg  [         NUM_PORTS-1:0]              rx_clk;
  reg  [         NUM_PORTS-1:0]              rx_rst;
  reg  [NUM_PORTS*SERDES_W-1:0]              rx_word;
  wire [NUM_PORTS*SERDES_W-1:0]              tx_word;

  wire                                       s_axil_awready;
  wire                                       s_axil_wready;
  wire                                       s_axil_bvalid;
  wire [                   1:0]              s_axil_bresp;
  wire                                       s_axil_arready;
  wire                                       s_axil_rvalid;
  wire [            CSR_DW-1:0]              s_axil_rdata;
  wire [                   1:0]              s_axil_rresp;
  wire                                       txi_tready;

  wire [                   3:0]              m_tvalid;
  wire [                   3:0]              m_tlast;
  wire [                   3:0][AXIS_DW-1:0] m_tdata;
  wire [                   3:0][AXIS_KW-1:0] m_tkeep;

  dzh_t2t u_dut (
      .core_clk            (core_clk),
      .core_rst            (core_rst),
      .rx_clk              (rx_clk),
      .rx_rst              (rx_rst),
      .rx_word             (rx_word),
      .tx_word             (tx_word),
      .s_axil_awvalid      (1'b0),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       ({CSR_AW{1'b0}}),
      .s_axil_awprot       (3'b000),
      .s_axil_wvalid       (1'b0),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        ({CSR_DW{1'b0}}),
      .s_axil_wstrb        ({(CSR_DW / 8) {1'b0}}),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (1'b1),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (1'b0),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       ({CSR_AW{1'b0}}),
      .s_axil_arprot       (3'b000),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (1'b1),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axis_txi_tvalid   (1'b0),
      .s_axis_txi_tready   (txi_tready),
      .s_axis_txi_tdata    ({AXIS_DW{1'b0}}),
      .s_axis_txi_tkeep    ({AXIS_KW{1'b0}}),
      .s_axis_txi_tlast    (1'b0),
      .m_axis_slow_tvalid  (m_tvalid[0]),
      .m_axis_slow_tready  (1'b1),
      .m_axis_slow_tdata   (m_tdata[0]),
      .m_axis_slow_tkeep   (m_tkeep[0]),
      .m_axis_slow_tlast   (m_tlast[0]),
      .m_axis_log_tvalid   (m_tvalid[1]),
      .m_axis_log_tready   (1'b1),
      .m_axis_log_tdata    (m_tdata[1]),
      .m_axis_log_tkeep    (m_tkeep[1]),
      .m_axis_log_tlast    (m_tlast[1]),
      .m_axis_event_tvalid (m_tvalid[2]),
      .m_axis_event_tready (1'b1),
      .m_axis_event_tdata  (m_tdata[2]),
      .m_axis_event_tkeep  (m_tkeep[2]),
      .m_axis_event_tlast  (m_tlast[2]),
      .m_axis_reject_tvalid(m_tvalid[3]),
      .m_axis_reject_tready(1'b1),
      .m_axis_reject_tdata (m_tdata[3]),
      .m_axis_reject_tkeep (m_tkeep[3]),
      .m_axis_reject_tlast (m_tlast[3])
  );

  // clocks
  initial begin
    core_clk = 1'b0;
    forever #(CORE_HALF) core_clk = ~core_clk;
  end

  // each receive clock runs at its own phase, 100 ppm apart
  genvar p;
  for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
    initial begin
      rx_clk[p] = 1'b0;
      #(400.0 * p);
      forever #(CORE_HALF * (1.0 + 1.0e-4 * p)) rx_clk[p] = ~rx_clk[p];
    end

    initial begin
      rx_rst[p] = 1'b1;
      repeat (RX_RESET_CYCLES) @(posedge rx_clk[p]);
      rx_rst[p] <= 1'b0;
    end
  end

  initial begin
    rx_word = {(NUM_PORTS * SERDES_W) {1'b0}};
  end

  // the check
  integer cycle;
  integer errors;

  task automatic check_known(input [8*24-1:0] name, input bit_x);
    begin
      if (bit_x) begin
        errors = errors + 1;
        if (errors <= 40) begin
          $display("cycle %0d: %0s is unknown", cycle, name);
        end
      end
    end
  endtask

  initial begin
    errors   = 0;
    core_rst = 1'b1;
    repeat (CORE_RESET_CYCLES) @(posedge core_clk);
    core_rst <= 1'b0;

    // outputs are sampled away from the edges, as the netlist has no delays
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge core_clk);
      check_known("tx_word", ^tx_word === 1'bx);
      check_known("s_axil_awready", ^s_axil_awready === 1'bx);
      check_known("s_axil_wready", ^s_axil_wready === 1'bx);
      check_known("s_axil_bvalid", ^s_axil_bvalid === 1'bx);
      check_known("s_axil_bresp", ^s_axil_bresp === 1'bx);
      check_known("s_axil_arready", ^s_axil_arready === 1'bx);
      check_known("s_axil_rvalid", ^s_axil_rvalid === 1'bx);
      check_known("s_axil_rresp", ^s_axil_rresp === 1'bx);
      check_known("s_axis_txi_tready", ^txi_tready === 1'bx);
      check_known("m_axis_slow_tvalid", ^m_tvalid[0] === 1'bx);
      check_known("m_axis_log_tvalid", ^m_tvalid[1] === 1'bx);
      check_known("m_axis_event_tvalid", ^m_tvalid[2] === 1'bx);
      check_known("m_axis_reject_tvalid", ^m_tvalid[3] === 1'bx);
      check_known("s_axil_rdata", s_axil_rvalid === 1'b1 && ^s_axil_rdata === 1'bx);
    end

    $display("%0d unknown control outputs in %0d cycles after reset", errors, CHECK_CYCLES);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
