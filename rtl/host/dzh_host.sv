module dzh_host
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst,
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic             [  CSR_AW-1:0] s_axil_awaddr,
    input  logic             [         2:0] s_axil_awprot,
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    input  logic             [  CSR_DW-1:0] s_axil_wdata,
    input  logic             [CSR_DW/8-1:0] s_axil_wstrb,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    output logic             [         1:0] s_axil_bresp,
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    input  logic             [  CSR_AW-1:0] s_axil_araddr,
    input  logic             [         2:0] s_axil_arprot,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    output logic             [  CSR_DW-1:0] s_axil_rdata,
    output logic             [         1:0] s_axil_rresp,
    input  logic                            s_axis_txi_tvalid,
    output logic                            s_axis_txi_tready,
    input  logic             [ AXIS_DW-1:0] s_axis_txi_tdata,
    input  logic             [ AXIS_KW-1:0] s_axis_txi_tkeep,
    input  logic                            s_axis_txi_tlast,
    output logic                            m_axis_slow_tvalid,
    input  logic                            m_axis_slow_tready,
    output logic             [ AXIS_DW-1:0] m_axis_slow_tdata,
    output logic             [ AXIS_KW-1:0] m_axis_slow_tkeep,
    output logic                            m_axis_slow_tlast,
    output logic                            m_axis_log_tvalid,
    input  logic                            m_axis_log_tready,
    output logic             [ AXIS_DW-1:0] m_axis_log_tdata,
    output logic             [ AXIS_KW-1:0] m_axis_log_tkeep,
    output logic                            m_axis_log_tlast,
    output logic                            m_axis_event_tvalid,
    input  logic                            m_axis_event_tready,
    output logic             [ AXIS_DW-1:0] m_axis_event_tdata,
    output logic             [ AXIS_KW-1:0] m_axis_event_tkeep,
    output logic                            m_axis_event_tlast,
    output logic                            m_axis_reject_tvalid,
    input  logic                            m_axis_reject_tready,
    output logic             [ AXIS_DW-1:0] m_axis_reject_tdata,
    output logic             [ AXIS_KW-1:0] m_axis_reject_tkeep,
    output logic                            m_axis_reject_tlast,
           dzh_csr_if.host                  csr,
           dzh_tbl_if.host                  tbl,
           dzh_hostq_if.host                hostq,
           dzh_ts_if.user                   ts
);
  logic [                CSR_DW-1:0] bus_rdata;
  logic                              unused;
  logic [                CSR_DW-1:0] local_rdata;
  logic [                CSR_AW-1:0] read_addr;
  logic [                CSR_DW-1:0] local_value;
  logic [                CSR_DW-1:0] table_rdata;
  logic [                CSR_DW-1:0] scratch;
  logic [                CSR_DW-1:0] log_records;
  logic [                CSR_DW-1:0] log_credits;
  logic [                CSR_DW-1:0] txi_frames;
  logic [                CSR_DW-1:0] rej_records;
  logic [                CSR_DW-1:0] rej_lost;
  logic [                CSR_DW-1:0] evt_records;
  logic [                CSR_DW-1:0] evt_merged;
  logic [                CSR_DW-1:0] evt_lost;
  logic [                CSR_DW-1:0] slow_frames;
  logic [                CSR_DW-1:0] slow_dropped;
  logic                              slow_frame_done;
  logic [ $clog2(NUM_PORTS + 1)-1:0] slow_drop_count;
  logic [$clog2(RISK_LANES + 1)-1:0] rej_kept_count;
  logic [$clog2(RISK_LANES + 1)-1:0] rej_lost_count;
  logic [$clog2(NUM_VENUES + 2)-1:0] evt_kept_count;
  logic                              evt_merged_pulse;
  logic [$clog2(NUM_VENUES + 2)-1:0] evt_lost_count;
  logic                              log_record_done;
  logic                              txi_frame_done;
  logic                              reg_write;

  // register bus
  dzh_host_axil u_axil (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr[CSR_AW-1:2]),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr[CSR_AW-1:2]),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .req           (csr.req),
      .bus_rdata     (bus_rdata),
      .local_rdata   (local_rdata)
  );

  always_comb begin
    bus_rdata = '0;
    for (int t = 0; t < CSR_TARGETS; t++) begin
      bus_rdata = bus_rdata | csr.rdata[t];
    end
  end

  // table engine
  dzh_host_tbl u_tbl (
      .clk      (clk),
      .rst      (rst),
      .req      (csr.req),
      .read_addr(read_addr),
      .rdata    (table_rdata),
      .tbl      (tbl)
  );

  // own registers
  assign reg_write = csr.req.valid && csr.req.write;

  always_ff @(posedge clk) begin
    if (rst) begin
      scratch      <= HOST_SCRATCH_RESET;
      log_records  <= '0;
      log_credits  <= '0;
      txi_frames   <= '0;
      rej_records  <= '0;
      rej_lost     <= '0;
      evt_records  <= '0;
      evt_merged   <= '0;
      evt_lost     <= '0;
      slow_frames  <= '0;
      slow_dropped <= '0;
    end else begin
      if (reg_write && csr.req.addr == HOST_SCRATCH) begin
        scratch <= csr.req.wdata;
      end
      log_records <= log_records + CSR_DW'(log_record_done);
      log_credits <= log_credits + CSR_DW'(hostq.log_credit);
      txi_frames  <= txi_frames + CSR_DW'(txi_frame_done);
      rej_records <= rej_records + CSR_DW'(rej_kept_count);
      rej_lost    <= rej_lost + CSR_DW'(rej_lost_count);
      evt_records <= evt_records + CSR_DW'(evt_kept_count);
      evt_merged  <= evt_merged + CSR_DW'(evt_merged_pulse);
      evt_lost    <= evt_lost + CSR_DW'(evt_lost_count);
      slow_frames <= slow_frames + CSR_DW'(slow_frame_done);
      slow_dropped <= slow_dropped + CSR_DW'(slow_drop_count);
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(local_value),
      .rdata     (local_rdata)
  );

  always_comb begin
    local_value = table_rdata;
    case (read_addr)
      HOST_ID: local_value = HOST_ID_RESET;
      HOST_VERSION: local_value = HOST_VERSION_RESET;
      HOST_BUILD: begin
        local_value = '0;
        local_value[HOST_BUILD_VENUES_LSB+:HOST_BUILD_VENUES_W] = HOST_BUILD_VENUES_W'(NUM_VENUES);
        local_value[HOST_BUILD_ORDER_PORTS_LSB+:HOST_BUILD_ORDER_PORTS_W] =
            HOST_BUILD_ORDER_PORTS_W'(NUM_ORDER_PORTS);
        local_value[HOST_BUILD_SESSIONS_LSB+:HOST_BUILD_SESSIONS_W] =
            HOST_BUILD_SESSIONS_W'(NUM_SESSIONS);
        local_value[HOST_BUILD_RATE_25G_LSB] = HAS_25G;
      end
      HOST_SCRATCH: local_value = scratch;
      HOST_LOG_RECORDS: local_value = log_records;
      HOST_LOG_CREDITS: local_value = log_credits;
      HOST_TXI_FRAMES: local_value = txi_frames;
      HOST_REJ_RECORDS: local_value = rej_records;
      HOST_REJ_LOST: local_value = rej_lost;
      HOST_EVT_RECORDS: local_value = evt_records;
      HOST_EVT_MERGED: local_value = evt_merged;
      HOST_EVT_LOST: local_value = evt_lost;
      HOST_SLOW_FRAMES: local_value = slow_frames;
      HOST_SLOW_DROPPED: local_value = slow_dropped;
      default: ;
    endcase
  end

  // tx injection
  dzh_host_txi u_txi (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tvalid(s_axis_txi_tvalid),
      .s_axis_tready(s_axis_txi_tready),
      .s_axis_tdata (s_axis_txi_tdata),
      .s_axis_tkeep (s_axis_txi_tkeep),
      .s_axis_tlast (s_axis_txi_tlast),
      .beat         (hostq.txi_beat),
      .ready        (hostq.txi_ready),
      .frame_done   (txi_frame_done)
  );

  // order log
  dzh_host_log u_log (
      .clk          (clk),
      .rst          (rst),
      .log_beat     (hostq.log_beat),
      .m_axis_tvalid(m_axis_log_tvalid),
      .m_axis_tready(m_axis_log_tready),
      .m_axis_tdata (m_axis_log_tdata),
      .m_axis_tkeep (m_axis_log_tkeep),
      .m_axis_tlast (m_axis_log_tlast),
      .credit       (hostq.log_credit),
      .record_done  (log_record_done)
  );

  // reject records
  dzh_host_rej u_rej (
      .clk          (clk),
      .rst          (rst),
      .reject       (hostq.reject),
      .m_axis_tvalid(m_axis_reject_tvalid),
      .m_axis_tready(m_axis_reject_tready),
      .m_axis_tdata (m_axis_reject_tdata),
      .m_axis_tkeep (m_axis_reject_tkeep),
      .m_axis_tlast (m_axis_reject_tlast),
      .kept         (rej_kept_count),
      .lost         (rej_lost_count)
  );

  // feed events
  dzh_host_evt u_evt (
      .clk          (clk),
      .rst          (rst),
      .event_in     (hostq.event_in),
      .m_axis_tvalid(m_axis_event_tvalid),
      .m_axis_tready(m_axis_event_tready),
      .m_axis_tdata (m_axis_event_tdata),
      .m_axis_tkeep (m_axis_event_tkeep),
      .m_axis_tlast (m_axis_event_tlast),
      .kept         (evt_kept_count),
      .merged       (evt_merged_pulse),
      .lost         (evt_lost_count)
  );

  // slow path
  dzh_host_slow u_slow (
      .clk          (clk),
      .rst          (rst),
      .slow         (hostq.slow),
      .verdict      (hostq.verdict),
      .settle       (hostq.settle),
      .rx_mark      (ts.rx_mark),
      .rx_ts        (ts.rx_ts),
      .m_axis_tvalid(m_axis_slow_tvalid),
      .m_axis_tready(m_axis_slow_tready),
      .m_axis_tdata (m_axis_slow_tdata),
      .m_axis_tkeep (m_axis_slow_tkeep),
      .m_axis_tlast (m_axis_slow_tlast),
      .frame_done   (slow_frame_done),
      .drop_count   (slow_drop_count)
  );

  // protection, strobes and low address bits are ignored
  assign unused = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, s_axil_awaddr[1:0],
                    s_axil_araddr[1:0], ts.now, ts.tx_ts};

endmodule
