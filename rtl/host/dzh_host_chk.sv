module dzh_host_chk
  import dzh_pkg::*;
#(
    parameter int LOG_ROWS = 64,
    parameter int LOG_OUT_DEPTH = 8,
    parameter int QUEUE_DEPTH = 16
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                s_axil_awvalid,
    input logic                                s_axil_awready,
    input logic      [             CSR_AW-1:0] s_axil_awaddr,
    input logic                                s_axil_wvalid,
    input logic                                s_axil_wready,
    input logic      [             CSR_DW-1:0] s_axil_wdata,
    input logic                                s_axil_bvalid,
    input logic                                s_axil_bready,
    input logic      [                    1:0] s_axil_bresp,
    input logic                                s_axil_arvalid,
    input logic                                s_axil_arready,
    input logic      [             CSR_AW-1:0] s_axil_araddr,
    input logic                                s_axil_rvalid,
    input logic                                s_axil_rready,
    input logic      [             CSR_DW-1:0] s_axil_rdata,
    input logic      [                    1:0] s_axil_rresp,
    input logic                                s_axis_txi_tvalid,
    input logic                                s_axis_txi_tready,
    input logic      [            AXIS_DW-1:0] s_axis_txi_tdata,
    input logic      [            AXIS_KW-1:0] s_axis_txi_tkeep,
    input logic                                s_axis_txi_tlast,
    input dzh_axis_t                           txi_beat,
    input logic                                txi_ready,
    input logic                                m_axis_log_tvalid,
    input logic                                m_axis_log_tready,
    input logic      [            AXIS_DW-1:0] m_axis_log_tdata,
    input logic      [            AXIS_KW-1:0] m_axis_log_tkeep,
    input logic                                m_axis_log_tlast,
    input logic                                log_credit,
    input logic                                csr_req_valid,
    input logic                                tbl_req_valid,
    input logic                                tbl_busy,
    input logic                                tbl_any_ack,
    input logic                                tbl_expired,
    input logic                                log_row_write,
    input logic      [     $clog2(LOG_ROWS):0] log_rows_used,
    input logic      [$clog2(LOG_OUT_DEPTH):0] log_out_count,
    input logic      [                    2:0] evt_write_count,
    input logic                                evt_tail_write,
    input logic      [  $clog2(QUEUE_DEPTH):0] evt_used,
    input logic                                evt_fetched,
    input logic                                evt_out_valid,
    input logic                                evt_sent,
    input logic      [                    2:0] rej_write_count,
    input logic      [  $clog2(QUEUE_DEPTH):0] rej_used,
    input logic                                rej_fetched,
    input logic                                rej_out_valid,
    input logic                                rej_sent
);

  // read by the testbench, because a failed assertion need not stop the run
  int unsigned failures = 0;

  // nothing is offered or taken during reset
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !s_axis_txi_tready && !txi_beat.tvalid &&
      !m_axis_log_tvalid && !log_credit && !tbl_req_valid && !csr_req_valid)
  else begin
    failures++;
    $error("ready or valid during reset");
  end

  // axi4-lite channels hold until the handshake
  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else begin
    failures++;
    $error("aw changed before its handshake");
  end

  assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else begin
    failures++;
    $error("w changed before its handshake");
  end

  assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else begin
    failures++;
    $error("ar changed before its handshake");
  end

  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("b changed before its handshake");
  end

  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else begin
    failures++;
    $error("r changed before its handshake");
  end

  // axi4-stream channels hold until the handshake
  assert property (@(posedge clk) disable iff (rst)
      s_axis_txi_tvalid && !s_axis_txi_tready |=> s_axis_txi_tvalid &&
      $stable(
      {s_axis_txi_tdata, s_axis_txi_tkeep, s_axis_txi_tlast}
  ))
  else begin
    failures++;
    $error("s_axis_txi changed before its handshake");
  end

  assert property (@(posedge clk) disable iff (rst)
      txi_beat.tvalid && !txi_ready |=> txi_beat.tvalid &&
      $stable(
      {txi_beat.tdata, txi_beat.tkeep, txi_beat.tlast}
  ))
  else begin
    failures++;
    $error("txi beat changed before the order unit took it");
  end

  assert property (@(posedge clk) disable iff (rst)
      m_axis_log_tvalid && !m_axis_log_tready |=> m_axis_log_tvalid &&
      $stable(
      {m_axis_log_tdata, m_axis_log_tkeep, m_axis_log_tlast}
  ))
  else begin
    failures++;
    $error("m_axis_log changed before its handshake");
  end

  // a credit follows a handshake
  assert property (@(posedge clk) disable iff (rst) log_credit |-> $past(
      m_axis_log_tvalid && m_axis_log_tready && m_axis_log_tlast
  ))
  else begin
    failures++;
    $error("log credit without a record leaving");
  end

  // one outstanding table request, held until an ack or the timeout
  assert property (@(posedge clk) disable iff (rst) tbl_req_valid |-> tbl_busy && $past(!tbl_busy))
  else begin
    failures++;
    $error("table request outside the first busy cycle");
  end

  assert property (@(posedge clk) disable iff (rst) $rose(tbl_busy) |-> tbl_req_valid)
  else begin
    failures++;
    $error("table engine busy without a request");
  end

  assert property (@(posedge clk) disable iff (rst)
      tbl_busy && !tbl_any_ack && !tbl_expired |=> tbl_busy)
  else begin
    failures++;
    $error("table engine left busy without an ack or a timeout");
  end

  // log buffer never overflows
  assert property (@(posedge clk) disable iff (rst) log_row_write |-> int'(log_rows_used) < LOG_ROWS)
  else begin
    failures++;
    $error("log buffer written while full");
  end

  assert property (@(posedge clk) disable iff (rst) int'(log_out_count) <= LOG_OUT_DEPTH)
  else begin
    failures++;
    $error("log output queue overflow");
  end

  // record queues keep the writer contract of the formal proof
  localparam int EVT_BANKS = 2 ** $clog2(NUM_VENUES + 1);

  assert property (@(posedge clk) disable iff (rst)
      int'(evt_write_count) + int'(evt_used) <= QUEUE_DEPTH)
  else begin
    failures++;
    $error("event queue written beyond its room");
  end

  assert property (@(posedge clk) disable iff (rst)
      evt_tail_write |-> evt_used >= 2 && int'(evt_write_count) < EVT_BANKS)
  else begin
    failures++;
    $error("event queue tail rewritten outside the queue");
  end

  assert property (@(posedge clk) disable iff (rst)
      int'(rej_write_count) + int'(rej_used) <= QUEUE_DEPTH)
  else begin
    failures++;
    $error("reject queue written beyond its room");
  end

  // every record written leaves once
  int unsigned evt_inflight;
  int unsigned rej_inflight;

  always_ff @(posedge clk) begin
    if (rst) begin
      evt_inflight <= 0;
      rej_inflight <= 0;
    end else begin
      evt_inflight <= evt_inflight + int'(evt_write_count) - int'(evt_sent);
      rej_inflight <= rej_inflight + int'(rej_write_count) - int'(rej_sent);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      evt_inflight == int'(evt_used) + int'(evt_fetched) + int'(evt_out_valid))
  else begin
    failures++;
    $error("event queue lost or repeated a record");
  end

  assert property (@(posedge clk) disable iff (rst)
      rej_inflight == int'(rej_used) + int'(rej_fetched) + int'(rej_out_valid))
  else begin
    failures++;
    $error("reject queue lost or repeated a record");
  end

endmodule
