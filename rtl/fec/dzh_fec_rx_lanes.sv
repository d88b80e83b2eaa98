module dzh_fec_rx_lanes
  import dzh_pcs_rx_pkg::*;
  import dzh_fec_pkg::*;
  import dzh_pkg::CW_LEFT_W;
#(
    parameter int OFFSET_W = 9
) (
    input  logic                                   rx_clk,
    input  logic                                   rx_rst,
    input  logic [    2*WORD_W-1:0]                window,
    input  logic                                   known,
    input  logic                                   load,
    input  logic [    OFFSET_W-1:0]                load_offset,
    input  logic [   SPACING_W-1:0]                spacing,
    output logic [  WORD_LANES-1:0]                lane_valid,
    output logic [  WORD_LANES-1:0][          7:0] lane_data,
    output logic [  WORD_LANES-1:0][          2:0] lane_index,
    output logic [  WORD_LANES-1:0][  LANE_CW-1:0] lane_type_source,
    output logic [  WORD_LANES-1:0]                lane_control,
    output logic [  WORD_LANES-1:0]                lane_bad,
    output logic [WORD_HEADERS-1:0]                header_valid,
    output logic [WORD_HEADERS-1:0]                header_bad,
    output logic [  WORD_LANES-1:0][CW_LEFT_W-1:0] lane_block,
    output logic [   CW_LEFT_W-1:0]                word_left,
    output logic                                   word_marker
);

  localparam int END_W = 7;
  localparam int SIGNED_W = 11;
  localparam int BLOCK_INDEX_W = 6;
  localparam int WORD_COUNT_W = $clog2(CW_WORDS);
  localparam int BLOCK_REGION_W = CW_LEFT_W - 2;

  typedef struct packed {
    logic       bytes;
    logic       control;
    logic       bad;
    logic [1:0] first;
    logic [3:0] data;
  } kind_t;

  // header of a transcoded block: bit 0, then one flag per block with 1 for data
  function automatic kind_t decode_head(logic [XBLOCK_HEAD_W-1:0] head, logic bytes);
    kind_t kind;
    kind.bytes   = bytes;
    kind.control = !head[0];
    kind.data    = head[0] ? 4'hf : head[4:1];
    kind.bad     = !head[0] && head[4:1] == 4'hf;
    kind.first   = 2'd0;
    for (int j = 3; j >= 0; j--) begin
      if (!head[0] && !head[1+j]) begin
        kind.first = 2'(j);
      end
    end
    return kind;
  endfunction

  // position in the codeword of the word in this stage
  logic [REGION_W-1:0] region;
  logic [OFFSET_W-1:0] offset;
  logic [SPACING_W-1:0] codeword;
  kind_t kind_q;

  logic [OFFSET_W:0] region_len;
  logic [OFFSET_W:0] rest;
  logic last;
  logic [SPACING_W-1:0] next_codeword;
  logic current_bytes;
  logic next_bytes;
  logic early;
  logic head_seen;
  logic a_bytes;
  logic b_bytes;
  logic signed [SIGNED_W-1:0] b_start;
  logic [END_W:0] head_index;
  kind_t kind_b;

  always_comb begin
    region_len = (region == REGION_W'(REGION_PARITY)) ? (OFFSET_W + 1)'(PARITY_BITS)
        : (OFFSET_W + 1)'(XBLOCK_W);
    rest = region_len - {1'b0, offset};
    last = region == REGION_W'(REGION_PARITY);
    next_codeword = (codeword + 1'b1 >= spacing) ? '0 : codeword + 1'b1;
    current_bytes = !last && !(region == '0 && codeword == '0);
    next_bytes = last ? next_codeword != '0 : region + 1'b1 != REGION_W'(REGION_PARITY);

    // the header of a region is read in the word that holds its bit 4
    early = offset <= OFFSET_W'(XBLOCK_HEAD_W - 1);
    if (early) begin
      head_seen = 1'b1;
      a_bytes   = 1'b0;
      b_bytes   = current_bytes;
      b_start   = -SIGNED_W'(offset);
    end else begin
      head_seen = rest <= (OFFSET_W + 1)'(WORD_W - XBLOCK_HEAD_W);
      a_bytes   = kind_q.bytes;
      b_bytes   = next_bytes && head_seen;
      b_start   = SIGNED_W'(rest);
    end
    head_index = head_seen ? (END_W + 1)'(b_start + SIGNED_W'(WORD_W)) : '0;
    kind_b = decode_head(window[head_index+:XBLOCK_HEAD_W], b_bytes);
  end

  // bytes end at bit 8k + 8 of their transcoded block, or 8k + 12 for the data blocks in front of
  // the first control block, whose type keeps four bits only
  logic [WORD_LANES-1:0] valid_next;
  logic [WORD_LANES-1:0][END_W-1:0] pos_next;
  logic [WORD_LANES-1:0][2:0] index_next;
  logic [WORD_LANES-1:0] control_next;
  logic [WORD_LANES-1:0] type_next;
  logic [WORD_LANES-1:0] bad_next;
  logic [WORD_LANES-1:0][CW_LEFT_W-1:0] block_next;
  logic [BLOCK_REGION_W-1:0] region_a;
  logic [BLOCK_REGION_W-1:0] region_b;

  // 64B/66B block of each lane within its codeword, counted from the first block after the marker
  always_comb begin
    region_a = BLOCK_REGION_W'(region) - BLOCK_REGION_W'(codeword == '0);
    if (early) begin
      region_b = region_a;
    end else if (last) begin
      region_b = '0;
    end else begin
      region_b = BLOCK_REGION_W'(region) + 1'b1 - BLOCK_REGION_W'(codeword == '0);
    end
  end

  always_comb begin
    logic [BLOCK_INDEX_W-1:0] k_data;
    logic [BLOCK_INDEX_W-1:0] k_prefix;
    logic [BLOCK_INDEX_W-1:0] k_first;
    logic [BLOCK_INDEX_W-1:0] c_a;
    logic [BLOCK_INDEX_W-1:0] c_b;
    logic signed [SIGNED_W-1:0] prefix_a;
    logic signed [SIGNED_W-1:0] base_a;
    logic [LANE_CW-1:0] count_a;

    k_data = BLOCK_INDEX_W'((offset - 1'b1) >> 3);
    k_prefix = BLOCK_INDEX_W'((offset - OFFSET_W'(5)) >> 3);
    c_a = kind_q.control ? {1'b0, kind_q.first, 3'd0} : '0;
    if (k_prefix < c_a) begin
      k_first  = k_prefix;
      prefix_a = SIGNED_W'(c_a) - SIGNED_W'(k_prefix);
    end else begin
      k_first  = k_data;
      prefix_a = '0;
    end
    base_a = SIGNED_W'({k_first, 3'd0}) + SIGNED_W'(8) - SIGNED_W'(offset);
    c_b = kind_b.control ? {1'b0, kind_b.first, 3'd0} : '0;

    count_a = '0;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      logic signed [SIGNED_W-1:0] pos_a;
      logic signed [SIGNED_W-1:0] k_b;
      logic signed [SIGNED_W-1:0] pos_b;
      logic [BLOCK_INDEX_W-1:0] k;
      logic use_a;
      logic use_b;
      kind_t kind;

      pos_a = base_a + SIGNED_W'(8 * lane) + ((SIGNED_W'(lane) < prefix_a) ? SIGNED_W'(4) : '0);
      use_a = a_bytes && 32'(k_first) + lane <= 31 && pos_a <= SIGNED_W'(WORD_W - 1);
      if (use_a) begin
        count_a = count_a + 1'b1;
      end

      k_b   = SIGNED_W'(lane) - SIGNED_W'(count_a);
      pos_b = b_start + SIGNED_W'(8) + (k_b <<< 3) + ((k_b < SIGNED_W'(c_b)) ? SIGNED_W'(4) : '0);
      use_b = !use_a && b_bytes && k_b >= 0 && pos_b <= SIGNED_W'(WORD_W - 1);

      if (use_a) begin
        k = k_first + BLOCK_INDEX_W'(lane);
        kind = kind_q;
        pos_next[lane] = END_W'(pos_a);
        block_next[lane] = {region_a, k[4:3]};
      end else begin
        k = BLOCK_INDEX_W'(k_b);
        kind = kind_b;
        pos_next[lane] = END_W'(pos_b);
        block_next[lane] = {region_b, k[4:3]};
      end
      valid_next[lane]   = known && (use_a || use_b);
      index_next[lane]   = k[2:0];
      control_next[lane] = kind.control && !kind.data[k[4:3]];
      type_next[lane]    = kind.control && k == {1'b0, kind.first, 3'd0};
      bad_next[lane]     = kind.bad && kind.bytes;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      region   <= '0;
      offset   <= '0;
      codeword <= '0;
      kind_q   <= '0;
    end else if (load) begin
      region   <= '0;
      offset   <= load_offset;
      codeword <= '0;
      kind_q   <= '0;
    end else begin
      if (rest <= (OFFSET_W + 1)'(WORD_W)) begin
        offset <= OFFSET_W'((OFFSET_W + 1)'(WORD_W) - rest);
        region <= last ? '0 : region + 1'b1;
        if (last) begin
          codeword <= next_codeword;
        end
      end else begin
        offset <= offset + OFFSET_W'(WORD_W);
      end
      if (head_seen) begin
        kind_q <= kind_b;
      end
    end
  end

  // RX word within its codeword, a word belonging to the codeword that holds its last bit
  // The search match lands three words after the word that holds codeword bit 0.
  logic [WORD_COUNT_W-1:0] word_count;
  logic word_next;
  logic word_marker_next;

  assign word_next = last && rest < (OFFSET_W + 1)'(WORD_W);
  assign word_marker_next = word_next ? next_codeword == '0 : codeword == '0;

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      word_count <= '0;
    end else if (load) begin
      word_count <= WORD_COUNT_W'(3);
    end else if (word_count == WORD_COUNT_W'(CW_WORDS - 1)) begin
      word_count <= '0;
    end else begin
      word_count <= word_count + 1'b1;
    end
  end

  // select and descramble
  logic [2*WORD_W-1:0] window_q;
  logic [WORD_LANES-1:0][CW_LEFT_W-1:0] block_q;
  logic [CW_LEFT_W-1:0] left_q;
  logic marker_q;
  logic [WORD_LANES-1:0] valid_q;
  logic [WORD_LANES-1:0][END_W-1:0] pos_q;
  logic [WORD_LANES-1:0][2:0] index_q;
  logic [WORD_LANES-1:0] control_q;
  logic [WORD_LANES-1:0] type_q;
  logic [WORD_LANES-1:0] bad_q;

  always_ff @(posedge rx_clk) begin
    window_q  <= window;
    pos_q     <= pos_next;
    index_q   <= index_next;
    control_q <= control_next;
    type_q    <= type_next;
    bad_q     <= bad_next;
    block_q   <= block_next;
    left_q    <= CW_LEFT_W'(CW_WORDS - 1) - CW_LEFT_W'(word_count);
    marker_q  <= word_marker_next;
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_next;
    end
  end

  logic [HISTORY_W-1:0] history;
  logic [HISTORY_W-1:0] history_next;
  logic [WORD_LANES*8+HISTORY_W-1:0] stream;
  logic [WORD_LANES-1:0][7:0] scrambled;
  logic [WORD_LANES-1:0][7:0] clear;
  logic [WORD_LANES-1:0][LANE_CW-1:0] type_source_next;
  logic [WORD_HEADERS-1:0] header_valid_next;
  logic [WORD_HEADERS-1:0] header_bad_next;

  always_comb begin
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      logic [7:0] slice;
      slice = window_q[(END_W+1)'(pos_q[lane])+(END_W+1)'(WORD_W-7)+:8];
      scrambled[lane] = type_q[lane] ? {4'd0, slice[7:4]} : slice;
    end
  end

  // The missing type nibble is restored from the descrambled first nibble and scrambled again in
  // place, so the later lanes and the history see the bits that were sent.
  always_comb begin
    logic [3:0] high;
    stream = {scrambled, history};
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      for (int b = 0; b < 4; b++) begin
        clear[lane][b] = stream[HISTORY_W+8*lane+b] ^ stream[HISTORY_W+8*lane+b-39]
            ^ stream[HISTORY_W+8*lane+b-58];
      end
      high = type_high(clear[lane][3:0]);
      if (type_q[lane]) begin
        for (int b = 4; b < 8; b++) begin
          stream[HISTORY_W+8*lane+b] = high[b-4] ^ stream[HISTORY_W+8*lane+b-39]
              ^ stream[HISTORY_W+8*lane+b-58];
        end
      end
      for (int b = 4; b < 8; b++) begin
        clear[lane][b] = stream[HISTORY_W+8*lane+b] ^ stream[HISTORY_W+8*lane+b-39]
            ^ stream[HISTORY_W+8*lane+b-58];
      end
    end
    history_next = history;
    for (int n = 1; n <= WORD_LANES; n++) begin
      if (valid_q[n-1]) begin
        history_next = stream[8*n+:HISTORY_W];
      end
    end
  end

  // lane that holds the block type of each lane, WORD_LANES for an earlier word
  always_comb begin
    logic found;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      type_source_next[lane] = LANE_CW'(WORD_LANES);
      for (int m = 0; m <= lane; m++) begin
        if (index_q[m] == 3'd0) begin
          type_source_next[lane] = LANE_CW'(m);
        end
      end
    end
    found = 1'b0;
    header_valid_next = '0;
    header_bad_next = '0;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      if (valid_q[lane] && index_q[lane] == 3'd0) begin
        if (!found) begin
          header_valid_next[0] = 1'b1;
          header_bad_next[0]   = bad_q[lane];
          found                = 1'b1;
        end else begin
          header_valid_next[1] = 1'b1;
          header_bad_next[1]   = bad_q[lane];
        end
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    history          <= history_next;
    lane_data        <= clear;
    lane_index       <= index_q;
    lane_type_source <= type_source_next;
    lane_control     <= control_q;
    lane_bad         <= bad_q;
    header_bad       <= header_bad_next;
    lane_block       <= block_q;
    word_left        <= left_q;
    word_marker      <= marker_q;
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      lane_valid   <= '0;
      header_valid <= '0;
    end else begin
      lane_valid   <= valid_q;
      header_valid <= header_valid_next;
    end
  end

endmodule
