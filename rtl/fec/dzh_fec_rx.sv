module dzh_fec_rx
  import dzh_pcs_rx_pkg::*;
  import dzh_fec_pkg::*;
  import dzh_pkg::CW_LEFT_W;
(
    input  logic                                         rx_clk,
    input  logic                                         rx_rst,
    input  logic       [      WORD_W-1:0]                rx_word,
    input  logic                                         enable,
    input  logic                                         restart,
    input  logic       [   SPACING_W-1:0]                spacing,
    input  logic       [       SER_W-1:0]                ser_window,
    input  logic       [       SER_W-1:0]                ser_limit,
    output logic       [  WORD_LANES-1:0]                lane_valid,
    output logic       [  WORD_LANES-1:0][          7:0] lane_data,
    output logic       [  WORD_LANES-1:0][          2:0] lane_index,
    output logic       [  WORD_LANES-1:0][  LANE_CW-1:0] lane_type_source,
    output logic       [  WORD_LANES-1:0]                lane_control,
    output logic       [  WORD_LANES-1:0]                lane_bad,
    output logic       [WORD_HEADERS-1:0]                header_valid,
    output logic       [WORD_HEADERS-1:0]                header_bad,
    output logic       [  WORD_LANES-1:0][CW_LEFT_W-1:0] lane_block,
    output logic       [   CW_LEFT_W-1:0]                word_left,
    output logic                                         word_marker,
    output logic                                         cw_check,
    output logic                                         cw_bad,
    output logic                                         align_lock,
    output logic                                         hi_ser,
    output fec_event_t                                   events
);

  localparam int SHIFT_W = 7;
  localparam int OFFSET_W = 9;
  localparam int ERROR_W = 9;

  typedef enum logic [1:0] {
    A_SEARCH,
    A_FIRST,
    A_LOCK
  } align_state_e;

  align_state_e                 state;
  logic         [   WORD_W-1:0] word_q;
  logic         [   WORD_W-1:0] prev_q;
  logic         [ 2*WORD_W-1:0] window;
  logic         [SPACING_W-1:0] spacing_used;
  logic                         known;

  assign window = {word_q, prev_q};
  assign known = state != A_SEARCH;
  assign spacing_used = spacing < SPACING_W'(SPACING_MIN) ? SPACING_W'(SPACING_MIN) : spacing;

  always_ff @(posedge rx_clk) begin
    word_q <= rx_word;
    prev_q <= word_q;
  end

  // marker search at every bit of the older word
  logic               hit;
  logic [SHIFT_W-1:0] hit_pos;
  logic               hit_q;
  logic [SHIFT_W-1:0] hit_pos_q;
  logic               load;

  always_comb begin
    hit     = 1'b0;
    hit_pos = '0;
    for (int p = WORD_W - 1; p >= 0; p--) begin
      if (window[p+:MARKER_SEARCH_W] == MARKER[MARKER_SEARCH_W-1:0]) begin
        hit     = 1'b1;
        hit_pos = SHIFT_W'(p);
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    hit_pos_q <= hit_pos;
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst || restart || !enable) begin
      hit_q <= 1'b0;
    end else begin
      hit_q <= hit && state == A_SEARCH;
    end
  end

  assign load = state == A_SEARCH && hit_q;

  // codeword-aligned words for the marker check and the syndrome
  logic [  SHIFT_W-1:0] shift;
  logic [CW_WORD_W-1:0] aligned_word;
  logic [SPACING_W-1:0] aligned_codeword;
  logic [   WORD_W-1:0] slice_q;
  logic                 slice_valid_q;
  logic                 slice_first_q;
  logic                 slice_last_q;
  logic                 slice_marker_q;
  logic [          1:0] slice_part_q;

  // The marker found in window n starts codeword bit 0 at bit hit_pos of the older word, so the
  // window after the load cycle holds aligned word 2.
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      shift            <= '0;
      aligned_word     <= '0;
      aligned_codeword <= '0;
    end else if (load) begin
      shift            <= hit_pos_q;
      aligned_word     <= CW_WORD_W'(2);
      aligned_codeword <= '0;
    end else if (aligned_word == CW_WORD_W'(CW_WORDS - 1)) begin
      aligned_word <= '0;
      aligned_codeword <= (aligned_codeword + 1'b1 >= spacing_used) ? '0 : aligned_codeword + 1'b1;
    end else begin
      aligned_word <= aligned_word + 1'b1;
    end
  end

  always_ff @(posedge rx_clk) begin
    slice_q        <= window[{1'b0, shift}+:WORD_W];
    slice_first_q  <= aligned_word == '0;
    slice_last_q   <= aligned_word == CW_WORD_W'(CW_WORDS - 1);
    slice_marker_q <= aligned_codeword == '0 && aligned_word <= CW_WORD_W'(3);
    slice_part_q   <= aligned_word[1:0];
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      slice_valid_q <= 1'b0;
    end else begin
      slice_valid_q <= known;
    end
  end

  // marker check, at most MARKER_BAD_BITS of its 257 bits wrong
  // The marker that the search found is not checked, because the load lands after its first words.
  logic [ WORD_W-1:0] mismatch_q;
  logic               check_valid_q;
  logic               check_open;
  logic               check_first_q;
  logic               check_last_q;
  logic [ERROR_W-1:0] marker_bits;
  logic               decision_valid;
  logic               decision_good;

  always_ff @(posedge rx_clk) begin
    logic [WORD_W-1:0] expected;
    logic [WORD_W-1:0] mask;
    mask = '1;
    case (slice_part_q)
      2'd0: expected = MARKER[WORD_W-1:0];
      2'd1: expected = MARKER[2*WORD_W-1:WORD_W];
      2'd2: expected = MARKER[3*WORD_W-1:2*WORD_W];
      default: begin
        expected = WORD_W'(MARKER[XBLOCK_W-1:3*WORD_W]);
        mask     = WORD_W'({(XBLOCK_W - 3 * WORD_W) {1'b1}});
      end
    endcase
    mismatch_q    <= (slice_q ^ expected) & mask;
    check_first_q <= slice_part_q == 2'd0;
    check_last_q  <= slice_part_q == 2'd3;
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst || !known) begin
      check_valid_q  <= 1'b0;
      check_open     <= 1'b0;
      decision_valid <= 1'b0;
      decision_good  <= 1'b0;
      marker_bits    <= '0;
    end else begin
      logic [ERROR_W-1:0] total;
      check_valid_q <= slice_valid_q && slice_marker_q;
      total = check_first_q ? '0 : marker_bits;
      total = total + ERROR_W'($countones(mismatch_q));
      decision_valid <= check_valid_q && check_last_q && check_open;
      decision_good  <= total <= ERROR_W'(MARKER_BAD_BITS);
      if (check_valid_q) begin
        marker_bits <= total;
        check_open  <= !check_last_q && (check_open || check_first_q);
      end
    end
  end

  // alignment lock
  logic [1:0] bad_run;
  logic       marker_error;
  logic       align_lost;

  always_ff @(posedge rx_clk) begin
    if (rx_rst || restart || !enable) begin
      state        <= A_SEARCH;
      bad_run      <= '0;
      marker_error <= 1'b0;
      align_lost   <= 1'b0;
    end else begin
      marker_error <= 1'b0;
      align_lost   <= 1'b0;
      case (state)
        A_SEARCH: begin
          bad_run <= '0;
          if (hit_q) begin
            state <= A_FIRST;
          end
        end
        A_FIRST: begin
          if (decision_valid) begin
            state <= decision_good ? A_LOCK : A_SEARCH;
          end
        end
        default: begin
          if (decision_valid && decision_good) begin
            bad_run <= '0;
          end else if (decision_valid) begin
            marker_error <= 1'b1;
            bad_run      <= bad_run + 1'b1;
            if (bad_run == 2'(MARKER_BAD_RUN - 1)) begin
              state      <= A_SEARCH;
              align_lost <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  assign align_lock = state == A_LOCK;

  // reverse transcoder
  dzh_fec_rx_lanes #(
      .OFFSET_W(OFFSET_W)
  ) u_lanes (
      .rx_clk          (rx_clk),
      .rx_rst          (rx_rst),
      .window          (window),
      .known           (known),
      .load            (load),
      .load_offset     (OFFSET_W'(3 * WORD_W) - OFFSET_W'(hit_pos_q)),
      .spacing         (spacing_used),
      .lane_valid      (lane_valid),
      .lane_data       (lane_data),
      .lane_index      (lane_index),
      .lane_type_source(lane_type_source),
      .lane_control    (lane_control),
      .lane_bad        (lane_bad),
      .header_valid    (header_valid),
      .header_bad      (header_bad),
      .lane_block      (lane_block),
      .word_left       (word_left),
      .word_marker     (word_marker)
  );

  // syndrome and decoder
  logic                                        done;
  gf_t  [PARITY_SYMBOLS-1:0]                   syndrome;
  logic                                        counted;
  logic                                        request;
  gf_t  [PARITY_SYMBOLS-1:0]                   request_syndrome;
  logic                                        result_valid;
  logic                                        result_uncorrectable;
  logic [               3:0]                   result_count;
  // the corrections are not applied to the data, which has already been forwarded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         T_MAX-1:0][SYMBOL_IDX_W-1:0] result_position;
  gf_t  [         T_MAX-1:0]                   result_value;
  /* verilator lint_on UNUSEDSIGNAL */

  dzh_fec_rx_syndrome u_syndrome (
      .rx_clk    (rx_clk),
      .rx_rst    (rx_rst),
      .word_valid(slice_valid_q && known),
      .word_first(slice_first_q),
      .word_last (slice_last_q),
      .word      (slice_q),
      .done      (done),
      .syndrome  (syndrome)
  );

  assign counted = done && align_lock;

  // syndrome result, three words behind the codeword's last word at the lane outputs
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      cw_check <= 1'b0;
    end else begin
      cw_check <= done;
    end
    cw_bad <= syndrome != '0;
  end

  always_ff @(posedge rx_clk) begin
    request_syndrome <= syndrome;
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      request <= 1'b0;
    end else begin
      request <= counted && syndrome != '0;
    end
  end

  dzh_fec_dec u_dec (
      .clk                 (rx_clk),
      .rst                 (rx_rst),
      .syndrome_valid      (request),
      .syndrome            (request_syndrome),
      .result_valid        (result_valid),
      .result_uncorrectable(result_uncorrectable),
      .result_count        (result_count),
      .result_position     (result_position),
      .result_value        (result_value)
  );

  // high symbol error ratio over windows of codewords
  localparam int SER_COUNT_W = SER_W + 1;

  logic [      SER_W-1:0] ser_codewords;
  logic [SER_COUNT_W-1:0] ser_count;

  always_ff @(posedge rx_clk) begin
    if (rx_rst || !align_lock) begin
      hi_ser        <= 1'b0;
      ser_codewords <= '0;
      ser_count     <= '0;
    end else begin
      logic [SER_COUNT_W:0] sum;
      sum = {1'b0, ser_count};
      if (result_valid && result_uncorrectable) begin
        sum = sum + (SER_COUNT_W + 1)'(8);
      end else if (result_valid) begin
        sum = sum + (SER_COUNT_W + 1)'(result_count);
      end
      if (sum[SER_COUNT_W]) begin
        sum = {1'b0, {SER_COUNT_W{1'b1}}};
      end

      if (sum > (SER_COUNT_W + 1)'(ser_limit)) begin
        hi_ser <= 1'b1;
      end

      // window end
      if (counted && ser_codewords + 1'b1 >= ser_window) begin
        ser_codewords <= '0;
        ser_count     <= '0;
        if (sum <= (SER_COUNT_W + 1)'(ser_limit)) begin
          hi_ser <= 1'b0;
        end
      end else begin
        if (counted) begin
          ser_codewords <= ser_codewords + 1'b1;
        end
        ser_count <= sum[SER_COUNT_W-1:0];
      end
    end
  end

  // events, counted on clk through the FIFO entries
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      events <= '0;
    end else begin
      events.codeword      <= counted;
      events.corrected     <= result_valid && !result_uncorrectable;
      events.uncorrectable <= result_valid && result_uncorrectable;
      events.symbols       <= '0;
      if (result_valid && !result_uncorrectable) begin
        events.symbols <= result_count > 4'd7 ? 3'd7 : result_count[2:0];
      end
      events.align_lost   <= align_lost;
      events.marker_error <= marker_error;
    end
  end

endmodule
