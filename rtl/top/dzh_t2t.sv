module dzh_t2t
  import dzh_pkg::*;
(
    input logic core_clk,
    input logic core_rst,

    // SerDes words
    input  logic [NUM_PORTS-1:0]               rx_clk,
    input  logic [NUM_PORTS-1:0]               rx_rst,
    input  logic [NUM_PORTS-1:0][SERDES_W-1:0] rx_word,
    output logic [NUM_PORTS-1:0][SERDES_W-1:0] tx_word,

    // AXI4-Lite registers
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [  CSR_AW-1:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic [  CSR_DW-1:0] s_axil_wdata,
    input  logic [CSR_DW/8-1:0] s_axil_wstrb,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic [         1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [  CSR_AW-1:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic [  CSR_DW-1:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,

    // AXI4-Stream TX injection
    input  logic               s_axis_txi_tvalid,
    output logic               s_axis_txi_tready,
    input  logic [AXIS_DW-1:0] s_axis_txi_tdata,
    input  logic [AXIS_KW-1:0] s_axis_txi_tkeep,
    input  logic               s_axis_txi_tlast,

    // AXI4-Stream slow-path frames
    output logic               m_axis_slow_tvalid,
    input  logic               m_axis_slow_tready,
    output logic [AXIS_DW-1:0] m_axis_slow_tdata,
    output logic [AXIS_KW-1:0] m_axis_slow_tkeep,
    output logic               m_axis_slow_tlast,

    // AXI4-Stream order log
    output logic               m_axis_log_tvalid,
    input  logic               m_axis_log_tready,
    output logic [AXIS_DW-1:0] m_axis_log_tdata,
    output logic [AXIS_KW-1:0] m_axis_log_tkeep,
    output logic               m_axis_log_tlast,

    // AXI4-Stream feed events
    output logic               m_axis_event_tvalid,
    input  logic               m_axis_event_tready,
    output logic [AXIS_DW-1:0] m_axis_event_tdata,
    output logic [AXIS_KW-1:0] m_axis_event_tkeep,
    output logic               m_axis_event_tlast,

    // AXI4-Stream reject records
    output logic               m_axis_reject_tvalid,
    input  logic               m_axis_reject_tready,
    output logic [AXIS_DW-1:0] m_axis_reject_tdata,
    output logic [AXIS_KW-1:0] m_axis_reject_tkeep,
    output logic               m_axis_reject_tlast
);

  // shared buses
  dzh_csr_if u_csr ();
  dzh_tbl_if u_tbl ();
  dzh_hostq_if u_hostq ();
  dzh_ts_if u_ts ();
  dzh_rxinfo_if u_rxinfo ();
  dzh_tx_if u_tx ();
  dzh_dec_if u_dec ();
  dzh_risk_if u_risk ();

  // per port and per venue links
  dzh_line_if u_line[NUM_PORTS] ();
  dzh_frame_if u_frame[NUM_PORTS] ();
  dzh_parse_if u_parse[NUM_PORTS] ();
  dzh_msg_if u_msg[NUM_VENUES] ();
  dzh_book_if u_book[NUM_VENUES] ();

  // line ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    dzh_pcs_rx #(
        .PORT(p)
    ) u_pcs_rx (
        .rx_clk (rx_clk[p]),
        .rx_rst (rx_rst[p]),
        .rx_word(rx_word[p]),
        .clk    (core_clk),
        .rst    (core_rst),
        .csr    (u_csr),
        .line   (u_line[p])
    );

    dzh_mac_rx #(
        .PORT(p)
    ) u_mac_rx (
        .clk  (core_clk),
        .rst  (core_rst),
        .csr  (u_csr),
        .line (u_line[p]),
        .frame(u_frame[p])
    );

    dzh_parse #(
        .PORT(p)
    ) u_parser (
        .clk  (core_clk),
        .rst  (core_rst),
        .csr  (u_csr),
        .tbl  (u_tbl),
        .frame(u_frame[p]),
        .parse(u_parse[p])
    );

    dzh_pcs_tx #(
        .PORT(p)
    ) u_pcs_tx (
        .clk    (core_clk),
        .rst    (core_rst),
        .csr    (u_csr),
        .tx     (u_tx),
        .tx_word(tx_word[p])
    );

    // taps for time, order and host units
    assign u_ts.rx_sof[p]        = u_line[p].beat.valid && u_line[p].beat.start;
    assign u_ts.tx_sof[p]        = u_tx.start_commit[p];
    assign u_tx.rx_link[p]       = u_line[p].link;
    assign u_rxinfo.verdict[p]   = u_parse[p].verdict;
    assign u_rxinfo.frame_end[p] = u_parse[p].frame_end;
    assign u_rxinfo.tcp[p]       = u_parse[p].tcp;
    assign u_rxinfo.link[p]      = u_parse[p].link;
    assign u_rxinfo.rx_bytes[p]  = u_frame[p].beat.ofs;
    assign u_rxinfo.settle[p]    = u_parse[p].settle;
    assign u_rxinfo.cw[p]        = u_frame[p].cw;
    assign u_hostq.slow[p]       = u_parse[p].slow;
    assign u_hostq.verdict[p]    = u_parse[p].verdict;
    assign u_hostq.settle[p]     = u_parse[p].settle;
  end

  // decision path, one pipeline per venue
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    dzh_feed #(
        .VENUE(v)
    ) u_feed (
        .clk   (core_clk),
        .rst   (core_rst),
        .csr   (u_csr),
        .tbl   (u_tbl),
        .line_a(u_parse[2*v]),
        .line_b(u_parse[2*v+1]),
        .ts    (u_ts),
        .msg   (u_msg[v]),
        .hostq (u_hostq)
    );

    dzh_book #(
        .VENUE(v)
    ) u_book_unit (
        .clk (core_clk),
        .rst (core_rst),
        .csr (u_csr),
        .tbl (u_tbl),
        .msg (u_msg[v]),
        .book(u_book[v])
    );

    dzh_trig #(
        .VENUE(v)
    ) u_trig (
        .clk (core_clk),
        .rst (core_rst),
        .csr (u_csr),
        .tbl (u_tbl),
        .msg (u_msg[v]),
        .book(u_book[v]),
        .dec (u_dec)
    );
  end

  dzh_risk u_risk_unit (
      .clk  (core_clk),
      .rst  (core_rst),
      .csr  (u_csr),
      .tbl  (u_tbl),
      .dec  (u_dec),
      .risk (u_risk),
      .hostq(u_hostq)
  );

  dzh_ord u_ord (
      .clk   (core_clk),
      .rst   (core_rst),
      .csr   (u_csr),
      .tbl   (u_tbl),
      .risk  (u_risk),
      .rxinfo(u_rxinfo),
      .tx    (u_tx),
      .hostq (u_hostq),
      .ts    (u_ts)
  );

  dzh_ts u_ts_unit (
      .clk(core_clk),
      .rst(core_rst),
      .csr(u_csr),
      .ts (u_ts)
  );

  dzh_host u_host (
      .clk                 (core_clk),
      .rst                 (core_rst),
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
      .s_axis_txi_tvalid   (s_axis_txi_tvalid),
      .s_axis_txi_tready   (s_axis_txi_tready),
      .s_axis_txi_tdata    (s_axis_txi_tdata),
      .s_axis_txi_tkeep    (s_axis_txi_tkeep),
      .s_axis_txi_tlast    (s_axis_txi_tlast),
      .m_axis_slow_tvalid  (m_axis_slow_tvalid),
      .m_axis_slow_tready  (m_axis_slow_tready),
      .m_axis_slow_tdata   (m_axis_slow_tdata),
      .m_axis_slow_tkeep   (m_axis_slow_tkeep),
      .m_axis_slow_tlast   (m_axis_slow_tlast),
      .m_axis_log_tvalid   (m_axis_log_tvalid),
      .m_axis_log_tready   (m_axis_log_tready),
      .m_axis_log_tdata    (m_axis_log_tdata),
      .m_axis_log_tkeep    (m_axis_log_tkeep),
      .m_axis_log_tlast    (m_axis_log_tlast),
      .m_axis_event_tvalid (m_axis_event_tvalid),
      .m_axis_event_tready (m_axis_event_tready),
      .m_axis_event_tdata  (m_axis_event_tdata),
      .m_axis_event_tkeep  (m_axis_event_tkeep),
      .m_axis_event_tlast  (m_axis_event_tlast),
      .m_axis_reject_tvalid(m_axis_reject_tvalid),
      .m_axis_reject_tready(m_axis_reject_tready),
      .m_axis_reject_tdata (m_axis_reject_tdata),
      .m_axis_reject_tkeep (m_axis_reject_tkeep),
      .m_axis_reject_tlast (m_axis_reject_tlast),
      .csr                 (u_csr),
      .tbl                 (u_tbl),
      .hostq               (u_hostq),
      .ts                  (u_ts)
  );

endmodule
