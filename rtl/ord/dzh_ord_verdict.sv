module dzh_ord_verdict
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst,
    input  dzh_verdict_t                                        verdict    [     NUM_PORTS],
    input  dzh_settle_t                                         settle     [     NUM_PORTS],
    input  dzh_frame_end_t                                      frame_end  [     NUM_PORTS],
    input  logic           [         OFS_W-1:0]                 rx_bytes   [     NUM_PORTS],
    input  dzh_cw_pos_t                                         cw         [     NUM_PORTS],
    input  logic           [NUM_FEED_PORTS-1:0]                 rate_25g,
    input  logic           [NUM_FEED_PORTS-1:0]                 fec,
    input  logic           [        TIME_W-1:0]                 now,
    input  logic           [    RISK_LANES-1:0][    PORT_W-1:0] query_port,
    input  logic           [    RISK_LANES-1:0][FRAME_ID_W-1:0] query_frame,
    input  dzh_vstate_e    [    RISK_LANES-1:0]                 query_state,
    output dzh_vstate_e    [    RISK_LANES-1:0]                 stamped,
    output logic                                                due_known  [NUM_FEED_PORTS],
    output logic           [    FRAME_ID_W-1:0]                 due_id     [NUM_FEED_PORTS],
    output logic           [        TIME_W-1:0]                 due        [NUM_FEED_PORTS]
);

  localparam int TAG_W = FRAME_ID_W - VERDICT_AW;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             good;
    logic             waiting;
  } recent_t;

  recent_t      [VERDICT_ENTRIES-1:0] recent       [NUM_FEED_PORTS];
  dzh_verdict_t [ NUM_FEED_PORTS-1:0] feed_verdict;
  dzh_settle_t  [ NUM_FEED_PORTS-1:0] feed_settle;

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_feed
    assign feed_verdict[p] = verdict[p];
    assign feed_settle[p]  = settle[p];
  end

  // stamp a pending order from the table, or from a verdict or settle event of this cycle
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
      stamped[l] = vstate_next(query_state[l], query_port[l], query_frame[l], feed_verdict,
                               feed_settle);
      if (query_state[l] == VSTATE_PENDING && found.valid && !found.waiting &&
          found.tag == query_frame[l][FRAME_ID_W-1:VERDICT_AW]) begin
        stamped[l] = found.good ? VSTATE_GOOD : VSTATE_BAD;
      end
    end
  end

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_port
    logic [VERDICT_AW-1:0] write_index;

    assign write_index = verdict[p].frame_id[VERDICT_AW-1:0];

    // a waiting good verdict is kept until the settle event that covers it
    always_ff @(posedge clk) begin
      if (rst) begin
        for (int e = 0; e < VERDICT_ENTRIES; e++) begin
          recent[p][e].valid <= 1'b0;
        end
      end else begin
        for (int e = 0; e < VERDICT_ENTRIES; e++) begin
          if (verdict[p].valid && write_index == VERDICT_AW'(e)) begin
            recent[p][e] <= '{
                valid: 1'b1,
                tag: verdict[p].frame_id[FRAME_ID_W-1:VERDICT_AW],
                good: verdict[p].good,
                waiting: verdict[p].good && verdict[p].waiting
            };
          end else if (recent[p][e].valid && recent[p][e].waiting &&
                       settle_covers(settle[p], PORT_W'(p), {recent[p][e].tag, VERDICT_AW'(e)})) begin
            recent[p][e].waiting <= 1'b0;
            recent[p][e].good <= !settle[p].cancel;
          end
        end
      end
    end

    // end of the frame in progress, from its IPv4 total length
    logic                  end_known;
    logic [FRAME_ID_W-1:0] end_id;
    logic                  known_next;
    logic [FRAME_ID_W-1:0] id_next;
    logic [     OFS_W-1:0] end_ofs;
    logic [     OFS_W-1:0] ofs_next;
    logic [       OFS_W:0] frame_bytes;
    logic [       OFS_W:0] remaining;
    logic [     OFS_W+8:0] rx_time;
    logic [    TIME_W-1:0] verdict_due;

    assign known_next = frame_end[p].valid || end_known;
    assign id_next    = frame_end[p].valid ? frame_end[p].frame_id : end_id;
    assign ofs_next   = frame_end[p].valid ? frame_end[p].end_ofs : end_ofs;

    always_ff @(posedge clk) begin
      if (rst) begin
        end_known <= 1'b0;
      end else begin
        end_known <= known_next;
      end
    end

    always_ff @(posedge clk) begin
      if (frame_end[p].valid) begin
        end_id  <= frame_end[p].frame_id;
        end_ofs <= frame_end[p].end_ofs;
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

    assign verdict_due = now + TIME_W'(CYCLE_UNITS) + TIME_W'(rx_time);

    // On an rs-fec port the order waits for the settle event of the codeword that holds the
    // terminate block instead, which is timed from the codeword position of the last byte seen.
    // The three stages are taken from the rx state three cycles before the order arrives.
    logic                  fec_mode;
    logic                  settle_known;
    logic [FRAME_ID_W-1:0] settle_id;
    logic [    TIME_W-1:0] settle_due;

    assign fec_mode = rate_25g[p] && fec[p];

    if (HAS_25G) begin : g_fec
      localparam int OVER_W = 12;
      localparam int LATER_W = $clog2(CW_SPAN + 2);

      // block of the terminate against the end of the current codeword
      logic [  OFS_W-3:0] ahead;
      logic [ OVER_W:0]   block_sum;
      logic [  OVER_W:0]  blocks_in;
      logic               beyond_a;
      logic [OVER_W-1:0]  over_a;
      logic [CW_LEFT_W-1:0] left_a;
      logic               known_a;
      logic [FRAME_ID_W-1:0] id_a;

      assign ahead = (OFS_W - 2)'(({1'b0, remaining} + (OFS_W + 2)'(7)) >> 3);
      assign block_sum = (OVER_W + 1)'(ahead) + (OVER_W + 1)'(cw[p].block) + (OVER_W + 1)'(1);
      assign blocks_in = cw[p].marker ? (OVER_W + 1)'(CW_BLOCKS_MARKER) :
          (OVER_W + 1)'(CW_BLOCKS);

      always_ff @(posedge clk) begin
        if (rst) begin
          known_a <= 1'b0;
        end else begin
          known_a <= known_next && cw[p].fec;
        end
        id_a <= id_next;
        left_a <= cw[p].left;
        beyond_a <= block_sum >= blocks_in;
        over_a <= OVER_W'(block_sum - blocks_in);
      end

      // codewords after the current one, and the rx words to the last word of the terminate's
      logic [CW_SPAN-1:0] past;
      logic [LATER_W-1:0] later;
      logic [LATER_W-1:0] codewords;
      logic [SETTLE_WORDS_W-1:0] words_b;
      logic                      known_b;
      logic [FRAME_ID_W-1:0]     id_b;

      always_comb begin
        later = '0;
        for (int k = 0; k < CW_SPAN; k++) begin
          past[k] = over_a >= CW_BOUNDS[k];
        end
        for (int k = 0; k < CW_SPAN; k++) begin
          if (past[k] && (k == CW_SPAN - 1 || !past[(k+1)%CW_SPAN])) begin
            later = later | LATER_W'(k + 1);
          end
        end
        codewords = beyond_a ? later + LATER_W'(1) : '0;
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          known_b <= 1'b0;
        end else begin
          known_b <= known_a;
        end
        id_b <= id_a;
        words_b <= SETTLE_WORDS_W'(left_a) + SETTLE_WORDS_W'(codewords) *
            SETTLE_WORDS_W'(CW_WORDS);
      end

      assign settle_known = known_b;
      assign settle_id = id_b;
      assign settle_due = now + (TIME_W'(words_b) << 9) + (TIME_W'(words_b) << 7) +
          TIME_W'((SETTLE_MARGIN - SETTLE_STAGES + 1) * CYCLE_UNITS);
    end else begin : g_no_fec
      assign settle_known = 1'b0;
      assign settle_id = '0;
      assign settle_due = '0;

      logic unused;
      assign unused = ^{cw[p], fec_mode};
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        due_known[p] <= 1'b0;
      end else begin
        due_known[p] <= (HAS_25G && fec_mode) ? settle_known : known_next;
      end
      due_id[p] <= (HAS_25G && fec_mode) ? settle_id : id_next;
      due[p] <= (HAS_25G && fec_mode) ? settle_due : verdict_due;
    end
  end

endmodule
