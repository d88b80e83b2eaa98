module dzh_ord_verdict
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst,
    input  dzh_verdict_t                                        verdict    [     NUM_PORTS],
    input  dzh_frame_end_t                                      frame_end  [     NUM_PORTS],
    input  logic           [         OFS_W-1:0]                 rx_bytes   [     NUM_PORTS],
    input  logic           [NUM_FEED_PORTS-1:0]                 rate_25g,
    input  logic           [        TIME_W-1:0]                 now,
    input  logic           [    RISK_LANES-1:0][    PORT_W-1:0] query_port,
    input  logic           [    RISK_LANES-1:0][FRAME_ID_W-1:0] query_frame,
    input  dzh_vstate_e    [    RISK_LANES-1:0]                 query_state,
    output dzh_vstate_e    [    RISK_LANES-1:0]                 stamped,
    output logic                                                end_known  [NUM_FEED_PORTS],
    output logic           [    FRAME_ID_W-1:0]                 end_id     [NUM_FEED_PORTS],
    output logic           [        TIME_W-1:0]                 due        [NUM_FEED_PORTS]
);

  localparam int TAG_W = FRAME_ID_W - VERDICT_AW;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             good;
  } recent_t;

  recent_t      [VERDICT_ENTRIES-1:0] recent       [NUM_FEED_PORTS];
  dzh_verdict_t [ NUM_FEED_PORTS-1:0] feed_verdict;

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_feed
    assign feed_verdict[p] = verdict[p];
  end

  // stamp a pending order from the table, or from a verdict of this cycle
  for (genvar l = 0; l < RISK_LANES; l++) begin : g_query
    recent_t found;

    always_comb begin
      found = '0;
      for (int p = 0; p < NUM_FEED_PORTS; p++) begin
        if (query_port[l] == PORT_W'(p)) begin
          found = recent[p][query_frame[l][VERDICT_AW-1:0]];
        end
      end
    end

    always_comb begin
      stamped[l] = vstate_next(query_state[l], query_port[l], query_frame[l], feed_verdict);
      if (query_state[l] == VSTATE_PENDING && found.valid &&
          found.tag == query_frame[l][FRAME_ID_W-1:VERDICT_AW]) begin
        stamped[l] = found.good ? VSTATE_GOOD : VSTATE_BAD;
      end
    end
  end

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst) begin
        for (int e = 0; e < VERDICT_ENTRIES; e++) begin
          recent[p][e].valid <= 1'b0;
        end
      end else if (verdict[p].valid) begin
        recent[p][verdict[p].frame_id[VERDICT_AW-1:0]] <= '{
            valid: 1'b1,
            tag: verdict[p].frame_id[FRAME_ID_W-1:VERDICT_AW],
            good: verdict[p].good
        };
      end
    end

    // end of the frame in progress, from its IPv4 total length
    logic             known_next;
    logic [OFS_W-1:0] end_ofs;
    logic [OFS_W-1:0] ofs_next;
    logic [  OFS_W:0] frame_bytes;
    logic [  OFS_W:0] remaining;
    logic [OFS_W+8:0] rx_time;

    assign known_next = frame_end[p].valid || end_known[p];
    assign ofs_next   = frame_end[p].valid ? frame_end[p].end_ofs : end_ofs;

    always_ff @(posedge clk) begin
      if (rst) begin
        end_known[p] <= 1'b0;
      end else begin
        end_known[p] <= known_next;
      end
    end

    always_ff @(posedge clk) begin
      if (frame_end[p].valid) begin
        end_id[p] <= frame_end[p].frame_id;
        end_ofs   <= frame_end[p].end_ofs;
      end
    end

    // padding to 60 bytes and the FCS follow the IPv4 packet
    assign frame_bytes = (ofs_next < OFS_W'(MIN_PADDED)) ? (OFS_W + 1)'(MIN_PADDED + 4) :
        (OFS_W + 1)'(ofs_next) + (OFS_W + 1)'(4);
    assign remaining = (frame_bytes > (OFS_W + 1)'(rx_bytes[p])) ?
        frame_bytes - (OFS_W + 1)'(rx_bytes[p]) : '0;

    // latest verdict for an order that arrives in the next cycle
    assign rx_time = rate_25g[p] ?
        (OFS_W + 9)'(remaining) * (OFS_W + 9)'(BYTE_UNITS_25G) +
        (OFS_W + 9)'(RX_MARGIN_25G * CYCLE_UNITS) :
        (OFS_W + 9)'(remaining) * (OFS_W + 9)'(BYTE_UNITS_10G) +
        (OFS_W + 9)'(RX_MARGIN_10G * CYCLE_UNITS);

    always_ff @(posedge clk) begin
      due[p] <= now + TIME_W'(CYCLE_UNITS) + TIME_W'(rx_time);
    end
  end

endmodule
