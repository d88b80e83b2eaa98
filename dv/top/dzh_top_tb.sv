module dzh_top_tb;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_tb_pkg::*;
  import dzh_ref_pkg::*;

  logic                               core_clk;
  logic                               core_rst;
  wire  [NUM_PORTS-1:0]               rx_clk;
  wire  [NUM_PORTS-1:0]               rx_rst;
  wire  [NUM_PORTS-1:0][SERDES_W-1:0] rx_word;
  logic [NUM_PORTS-1:0][SERDES_W-1:0] tx_word;

  logic                               s_axil_awvalid;
  logic                               s_axil_awready;
  logic [   CSR_AW-1:0]               s_axil_awaddr;
  logic [          2:0]               s_axil_awprot;
  logic                               s_axil_wvalid;
  logic                               s_axil_wready;
  logic [   CSR_DW-1:0]               s_axil_wdata;
  logic [ CSR_DW/8-1:0]               s_axil_wstrb;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready;
  logic [          1:0]               s_axil_bresp;
  logic                               s_axil_arvalid;
  logic                               s_axil_arready;
  logic [   CSR_AW-1:0]               s_axil_araddr;
  logic [          2:0]               s_axil_arprot;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready;
  logic [   CSR_DW-1:0]               s_axil_rdata;
  logic [          1:0]               s_axil_rresp;

  logic                               txi_tvalid;
  logic                               txi_tready;
  logic [  AXIS_DW-1:0]               txi_tdata;
  logic [  AXIS_KW-1:0]               txi_tkeep;
  logic                               txi_tlast;

  // master streams: slow path, order log, feed events, reject records
  localparam int STREAMS = 4;
  localparam int S_SLOW = 0;
  localparam int S_LOG = 1;
  localparam int S_EVENT = 2;
  localparam int S_REJECT = 3;
  logic [STREAMS-1:0]              m_tvalid;
  logic [STREAMS-1:0]              m_tready;
  logic [STREAMS-1:0][AXIS_DW-1:0] m_tdata;
  logic [STREAMS-1:0][AXIS_KW-1:0] m_tkeep;
  logic [STREAMS-1:0]              m_tlast;

  dzh_t2t u_dut (
      .core_clk            (core_clk),
      .core_rst            (core_rst),
      .rx_clk              (rx_clk),
      .rx_rst              (rx_rst),
      .rx_word             (rx_word),
      .tx_word             (tx_word),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axis_txi_tvalid   (txi_tvalid),
      .s_axis_txi_tready   (txi_tready),
      .s_axis_txi_tdata    (txi_tdata),
      .s_axis_txi_tkeep    (txi_tkeep),
      .s_axis_txi_tlast    (txi_tlast),
      .m_axis_slow_tvalid  (m_tvalid[S_SLOW]),
      .m_axis_slow_tready  (m_tready[S_SLOW]),
      .m_axis_slow_tdata   (m_tdata[S_SLOW]),
      .m_axis_slow_tkeep   (m_tkeep[S_SLOW]),
      .m_axis_slow_tlast   (m_tlast[S_SLOW]),
      .m_axis_log_tvalid   (m_tvalid[S_LOG]),
      .m_axis_log_tready   (m_tready[S_LOG]),
      .m_axis_log_tdata    (m_tdata[S_LOG]),
      .m_axis_log_tkeep    (m_tkeep[S_LOG]),
      .m_axis_log_tlast    (m_tlast[S_LOG]),
      .m_axis_event_tvalid (m_tvalid[S_EVENT]),
      .m_axis_event_tready (m_tready[S_EVENT]),
      .m_axis_event_tdata  (m_tdata[S_EVENT]),
      .m_axis_event_tkeep  (m_tkeep[S_EVENT]),
      .m_axis_event_tlast  (m_tlast[S_EVENT]),
      .m_axis_reject_tvalid(m_tvalid[S_REJECT]),
      .m_axis_reject_tready(m_tready[S_REJECT]),
      .m_axis_reject_tdata (m_tdata[S_REJECT]),
      .m_axis_reject_tkeep (m_tkeep[S_REJECT]),
      .m_axis_reject_tlast (m_tlast[S_REJECT])
  );

  // line side
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    dzh_serdes_rx_bfm #(
        .PORT(p)
    ) u_rx (
        .clk (rx_clk[p]),
        .rst (rx_rst[p]),
        .word(rx_word[p])
    );

    dzh_serdes_tx_mon #(
        .PORT(p)
    ) u_tx (
        .core_clk(core_clk),
        .word    (tx_word[p])
    );
  end

  for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_peer
    dzh_tcp_peer #(.PORT(NUM_FEED_PORTS + o)) u_peer (.core_clk(core_clk));
  end

  // host side
  dzh_axil_bfm u_axil (
      .clk    (core_clk),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  dzh_axis_source u_txi (
      .clk   (core_clk),
      .tvalid(txi_tvalid),
      .tready(txi_tready),
      .tdata (txi_tdata),
      .tkeep (txi_tkeep),
      .tlast (txi_tlast)
  );

  dzh_axis_sink #(
      .NAME("slow")
  ) u_slow (
      .clk   (core_clk),
      .rst   (core_rst),
      .tvalid(m_tvalid[S_SLOW]),
      .tready(m_tready[S_SLOW]),
      .tdata (m_tdata[S_SLOW]),
      .tkeep (m_tkeep[S_SLOW]),
      .tlast (m_tlast[S_SLOW])
  );

  dzh_axis_sink #(
      .NAME("log")
  ) u_log (
      .clk   (core_clk),
      .rst   (core_rst),
      .tvalid(m_tvalid[S_LOG]),
      .tready(m_tready[S_LOG]),
      .tdata (m_tdata[S_LOG]),
      .tkeep (m_tkeep[S_LOG]),
      .tlast (m_tlast[S_LOG])
  );

  dzh_axis_sink #(
      .NAME("event")
  ) u_event (
      .clk   (core_clk),
      .rst   (core_rst),
      .tvalid(m_tvalid[S_EVENT]),
      .tready(m_tready[S_EVENT]),
      .tdata (m_tdata[S_EVENT]),
      .tkeep (m_tkeep[S_EVENT]),
      .tlast (m_tlast[S_EVENT])
  );

  dzh_axis_sink #(
      .NAME("reject")
  ) u_reject (
      .clk   (core_clk),
      .rst   (core_rst),
      .tvalid(m_tvalid[S_REJECT]),
      .tready(m_tready[S_REJECT]),
      .tdata (m_tdata[S_REJECT]),
      .tkeep (m_tkeep[S_REJECT]),
      .tlast (m_tlast[S_REJECT])
  );

  // core clock and edge numbers
  initial begin
    core_clk = 0;
    forever #(CORE_HALF) core_clk = ~core_clk;
  end

  always @(posedge core_clk) begin
    edge_times[core_edge[15:0]] = $realtime;
    core_edge <= core_edge + 1;
  end

  // frames reach the model when they have ended on the wire
  always @(posedge core_clk) begin
    if (model != null) model.now = longint'(core_edge);
    while (rx_done.size() > 0) begin
      automatic tb_frame frame = rx_done.pop_front();
      if (!frame.lost && model != null) model.rx_frame(frame);
    end
    if (model != null) model.tick(longint'(core_edge));
  end

  string test_name;
  string root_dir;
  string out_dir;
  longint watchdog_cycles;
  ref_model model;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("root=%s", root_dir)) root_dir = ".";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    verbose = $test$plusargs("verbose");
    for (int p = 0; p < NUM_PORTS; p++) begin
      pcap_good[p] = pcap_create($sformatf("%s/tx_p%0d.pcap", out_dir, p));
      pcap_aborted[p] = pcap_create($sformatf("%s/tx_p%0d_aborted.pcap", out_dir, p));
    end
  end

  // cycle watchdog
  initial begin
    #1;
    repeat (watchdog_cycles) @(posedge core_clk);
    $display("watchdog expired after %0d cycles in %s", watchdog_cycles, test_name);
    $display("TEST FAILED");
    $finish;
  end

  `include "dzh_top_prog.svh"
  `include "dzh_top_env.svh"
  `include "dzh_top_tests_large.svh"
  `include "dzh_top_tests_abort.svh"
  `include "dzh_top_tests_verdict.svh"
  `include "dzh_top_tests_admit.svh"
  `include "dzh_top_tests.svh"
  `include "dzh_top_tests_25g.svh"
  `include "dzh_top_tests_restart.svh"
  `include "dzh_top_tests_flood.svh"
  `include "dzh_top_tests_hostframe.svh"
  `include "dzh_top_tests_fec.svh"
  `include "dzh_top_tests_fec_cancel.svh"
  `include "dzh_top_tests_fec_replay.svh"
  `include "dzh_top_tests_trailer.svh"
  `include "dzh_top_tests_start.svh"

endmodule
