module dzh_top_cov
  import dzh_pkg::*;
(
    input logic                              core_clk,
    input logic                              core_rst,
    input logic [NUM_PORTS-1:0]              rx_rst,
    input logic [          3:0]              m_tvalid,
    input logic [          3:0]              m_tready,
    input logic [          3:0][AXIS_DW-1:0] m_tdata,
    input logic [          3:0]              m_tlast
);

  localparam int S_EVENT = 2;
  localparam int S_REJECT = 3;

  typedef enum int {
    AB_DUPLICATE,
    AB_COVERS,
    AB_WAIT,
    AB_SHORT,
    AB_WAIT_BAD_FCS,
    AB_ADMIT_DROP,
    AB_RELEASE_PASSED,
    AB_RELEASE_DOWN,
    AB_RELEASE_HOLD,
    AB_RELEASE_FULL,
    AB_BOTH_WAIT,
    AB_GAP,
    AB_TAINTED
  } ab_case_e;

  typedef enum int {
    FULL_QUEUE,
    FULL_LOG
  } full_kind_e;

  typedef enum int {
    RESET_CORE,
    RESET_FEED_PORT,
    RESET_ORDER_PORT
  } reset_kind_e;

  covergroup reject_cg with function sample (dzh_reject_e reason);
    reason_cp: coverpoint reason {
      bins qty = {REJ_QTY};
      bins long_position = {REJ_LONG};
      bins short_position = {REJ_SHORT};
      bins notional = {REJ_NOTIONAL};
      bins collar = {REJ_COLLAR};
      bins tokens = {REJ_TOKENS};
      bins window = {REJ_WINDOW};
      bins queue = {REJ_QUEUE};
      bins log = {REJ_LOG};
      bins global_kill = {REJ_GLOBAL_KILL};
      bins session_kill = {REJ_SESSION_KILL};
      bins link = {REJ_LINK};
      bins session_down = {REJ_SESSION_DOWN};
      bins session_off = {REJ_SESSION_OFF};
      bins no_state = {REJ_NO_STATE};
      bins wrong_port = {REJ_WRONG_PORT};
    }
  endgroup

  covergroup ab_cg with function sample (ab_case_e kind);
    case_cp: coverpoint kind {
      bins duplicate = {AB_DUPLICATE};
      bins covers = {AB_COVERS};
      bins wait_above = {AB_WAIT};
      bins short_packet = {AB_SHORT};
      bins wait_bad_fcs = {AB_WAIT_BAD_FCS};
      bins admit_drop = {AB_ADMIT_DROP};
      bins release_passed = {AB_RELEASE_PASSED};
      bins release_down = {AB_RELEASE_DOWN};
      bins release_hold = {AB_RELEASE_HOLD};
      bins release_full = {AB_RELEASE_FULL};
      bins both_wait = {AB_BOTH_WAIT};
      bins gap_event = {AB_GAP};
      bins tainted_event = {AB_TAINTED};
    }
  endgroup

  covergroup abort_cg with function sample (int position, bit rate_25g);
    position_cp: coverpoint position {bins t[] = {[0 : 7]};}
    rate_cp: coverpoint rate_25g {bins rate_10g = {1'b0}; bins rate_25g = {1'b1};}
    position_rate: cross position_cp, rate_cp;
  endgroup

  covergroup rate_cg with function sample (bit feed_25g, bit order_25g);
    feed_cp: coverpoint feed_25g {bins feed_10g = {1'b0}; bins feed_25g = {1'b1};}
    order_cp: coverpoint order_25g {bins order_10g = {1'b0}; bins order_25g = {1'b1};}
    pairing: cross feed_cp, order_cp;
  endgroup

  covergroup full_cg with function sample (full_kind_e kind);
    kind_cp: coverpoint kind {bins session_queue = {FULL_QUEUE}; bins order_log = {FULL_LOG};}
  endgroup

  covergroup reset_cg with function sample (reset_kind_e kind);
    kind_cp: coverpoint kind {
      bins core = {RESET_CORE};
      bins feed_port = {RESET_FEED_PORT};
      bins order_port = {RESET_ORDER_PORT};
    }
  endgroup

  reject_cg reject_cov = new();
  ab_cg ab_cov = new();
  abort_cg abort_cov = new();
  rate_cg rate_cov = new();
  full_cg full_cov = new();
  reset_cg reset_cov = new();

  // reject and event records, first beat of each; a host frame refusal carries its reason in count
  logic [3:0] record_first;

  always @(posedge core_clk) begin
    if (core_rst) begin
      record_first <= '1;
    end else begin
      for (int s = S_EVENT; s <= S_REJECT; s++) begin
        if (m_tvalid[s] && m_tready[s]) begin
          record_first[s] <= m_tlast[s];
          if (record_first[s] && s == S_REJECT) reject_cov.sample(dzh_reject_e'(m_tdata[s][4:0]));
          if (record_first[s] && s == S_EVENT && m_tdata[s][3:0] == FEV_GAP) ab_cov.sample(AB_GAP);
          if (record_first[s] && s == S_EVENT && m_tdata[s][3:0] == FEV_TAINTED)
            ab_cov.sample(AB_TAINTED);
          if (record_first[s] && s == S_EVENT && m_tdata[s][3:0] == FEV_HOST_REFUSED &&
              m_tdata[s][36:32] != REJ_NONE)
            reject_cov.sample(dzh_reject_e'(m_tdata[s][36:32]));
        end
      end
    end
  end

  // line heads at the arbiter; nothing at the ports shows how a waiting packet was released
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    always @(posedge core_clk) begin
      if (!core_rst) begin
        for (int x = 0; x < 2; x++) begin
          automatic bit passed;
          automatic bit down;
          automatic dzh_link_t other_link = dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.link[1-x];
          passed = dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.header[1-x] &&
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.good[1-x] &&
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.first_seq[1-x] >=
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.first_seq[x];
          down = !(other_link.block_lock && !other_link.hi_ber && !other_link.local_fault &&
                   !other_link.in_reset) && dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.empty[1-x];

          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.count_duplicate[x])
            ab_cov.sample(AB_DUPLICATE);
          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.acceptable[x] &&
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.covers[x])
            ab_cov.sample(AB_COVERS);
          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.waiting[x]) ab_cov.sample(AB_WAIT);
          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.count_short[x]) ab_cov.sample(AB_SHORT);
          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.drop[x] &&
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.gap[x] &&
              dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.enable &&
              !dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.good[x])
            ab_cov.sample(AB_WAIT_BAD_FCS);
          if (dzh_top_tb.u_dut.g_venue[v].u_feed.drop_line[x]) ab_cov.sample(AB_ADMIT_DROP);

          if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.release_gap[x]) begin
            if (passed) ab_cov.sample(AB_RELEASE_PASSED);
            if (down) ab_cov.sample(AB_RELEASE_DOWN);
            if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.wait_cycles[x] >=
                dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.hold)
              ab_cov.sample(AB_RELEASE_HOLD);
            if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.full[x]) ab_cov.sample(AB_RELEASE_FULL);
            if (dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.header[1-x] &&
                dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.gap[1-x] &&
                !dzh_top_tb.u_dut.g_venue[v].u_feed.u_arb.drop[1-x])
              ab_cov.sample(AB_BOTH_WAIT);
          end
        end
      end
    end
  end

  // order starts and aborts on the order ports
  for (genvar p = NUM_FEED_PORTS; p < NUM_PORTS; p++) begin : g_order
    always @(posedge core_clk) begin
      if (!core_rst) begin
        if (dzh_top_tb.u_dut.u_ord.g_port[p].u_port.start_order)
          rate_cov.sample(
              dzh_top_tb.u_dut.u_ord.rate_25g[dzh_top_tb.u_dut.u_ord.g_port[p].u_port.start_entry.trig_port],
              dzh_top_tb.u_dut.u_ord.rate_25g[p]);

        // the last FCS byte lands in T0 when the frame fills its last data block
        if (dzh_top_tb.u_dut.u_ord.g_port[p].u_port.tx_end_commit &&
            dzh_top_tb.u_dut.u_ord.g_port[p].u_port.tx_end_aborted) begin
          automatic int length = int'(dzh_top_tb.u_dut.u_ord.g_port[p].u_port.flight_length);
          abort_cov.sample(((length < 60 ? 60 : length) + 4) % 8,
                           dzh_top_tb.u_dut.u_ord.rate_25g[p]);
        end
      end
    end
  end

  // full session queues and order log
  always @(posedge core_clk) begin
    if (!core_rst) begin
      if (dzh_top_tb.u_dut.u_risk_unit.u_check.u_session.log_room == '0) full_cov.sample(FULL_LOG);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (dzh_top_tb.u_dut.u_risk_unit.u_check.u_session.room[s] == '0)
          full_cov.sample(FULL_QUEUE);
      end
    end
  end

  // resets while some RX BFM sends a frame or has frames queued
  bit [NUM_PORTS-1:0] rx_open;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always @(posedge core_clk) begin
      rx_open[p] <= dzh_top_tb.g_port[p].u_rx.frame != null || dzh_tb_pkg::rx_queue[p].size() != 0;
    end

    always @(posedge rx_rst[p]) begin
      if (|rx_open) reset_cov.sample(p < NUM_FEED_PORTS ? RESET_FEED_PORT : RESET_ORDER_PORT);
    end
  end

  always @(posedge core_rst) begin
    if (|rx_open) reset_cov.sample(RESET_CORE);
  end

endmodule

bind dzh_top_tb dzh_top_cov u_cov (
    .core_clk(core_clk),
    .core_rst(core_rst),
    .rx_rst  (rx_rst),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .m_tdata (m_tdata),
    .m_tlast (m_tlast)
);
