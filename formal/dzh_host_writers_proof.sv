module dzh_host_writers_proof
  import dzh_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input dzh_feed_event_t event_in     [NUM_VENUES+1],
    input dzh_reject_t     reject       [  RISK_LANES],
    input logic            event_tready,
    input logic            reject_tready
);

  localparam int DEPTH = 16;
  localparam int EVENT_BANKS = 2 ** $clog2(NUM_VENUES + 1);

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  logic                              event_tvalid;
  logic [               AXIS_DW-1:0] event_tdata;
  logic [               AXIS_KW-1:0] event_tkeep;
  logic                              event_tlast;
  logic [$clog2(NUM_VENUES + 2)-1:0] event_kept;
  logic                              event_merged;
  logic [$clog2(NUM_VENUES + 2)-1:0] event_lost;
  logic                              reject_tvalid;
  logic [               AXIS_DW-1:0] reject_tdata;
  logic [               AXIS_KW-1:0] reject_tkeep;
  logic                              reject_tlast;
  logic [$clog2(RISK_LANES + 1)-1:0] reject_kept;
  logic [$clog2(RISK_LANES + 1)-1:0] reject_lost;

  dzh_host_evt #(
      .DEPTH(DEPTH)
  ) u_evt (
      .clk          (clk),
      .rst          (rst),
      .event_in     (event_in),
      .m_axis_tvalid(event_tvalid),
      .m_axis_tready(event_tready),
      .m_axis_tdata (event_tdata),
      .m_axis_tkeep (event_tkeep),
      .m_axis_tlast (event_tlast),
      .kept         (event_kept),
      .merged       (event_merged),
      .lost         (event_lost)
  );

  dzh_host_rej #(
      .DEPTH(DEPTH)
  ) u_rej (
      .clk          (clk),
      .rst          (rst),
      .reject       (reject),
      .m_axis_tvalid(reject_tvalid),
      .m_axis_tready(reject_tready),
      .m_axis_tdata (reject_tdata),
      .m_axis_tkeep (reject_tkeep),
      .m_axis_tlast (reject_tlast),
      .kept         (reject_kept),
      .lost         (reject_lost)
  );

  // the writer contract that the record queue proof assumes
  always_comb begin
    if (started && !rst) begin
      assert (int'(u_evt.write_count) + int'(u_evt.used) <= DEPTH);
      if (u_evt.merge) begin
        assert (u_evt.used >= 2);
        assert (int'(u_evt.write_count) < EVENT_BANKS);
      end
      assert (int'(u_rej.write_count) + int'(u_rej.used) <= DEPTH);
    end
  end

  // induction strengthening
  always_comb begin
    if (started && !rst) begin
      assert (int'(u_evt.used) <= DEPTH);
      assert (int'(u_rej.used) <= DEPTH);
    end
  end

endmodule
