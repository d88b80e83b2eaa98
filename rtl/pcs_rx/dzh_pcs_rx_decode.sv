module dzh_pcs_rx_decode
  import dzh_pcs_rx_pkg::*;
  import dzh_pkg::CW_LEFT_W;
(
    input  logic                                       rx_clk,
    input  logic                                       rx_rst,
    input  logic       [WORD_LANES-1:0]                lane_valid,
    input  logic       [WORD_LANES-1:0][          7:0] lane_data,
    input  logic       [WORD_LANES-1:0][          2:0] lane_index,
    input  logic       [WORD_LANES-1:0][  LANE_CW-1:0] lane_type_source,
    input  logic       [WORD_LANES-1:0]                lane_control,
    input  logic       [WORD_LANES-1:0]                lane_bad,
    input  logic                                       block_lock,
    input  logic                                       hi_ber,
    input  logic                                       lock_lost,
    input  fec_event_t                                 fec_event,
    input  logic                                       fec_lock,
    input  logic       [WORD_LANES-1:0][CW_LEFT_W-1:0] lane_block,
    input  logic       [ CW_LEFT_W-1:0]                word_left,
    input  logic                                       word_marker,
    input  logic                                       cw_check,
    input  logic                                       cw_bad,
    input  logic                                       active,
    input  logic       [   FIFO_PW-1:0]                fill,
    output logic                                       write,
    output entry_t                                     entry
);

  logic                                   in_frame;
  logic                                   pending_cut;
  logic     [           3:0]              pending_deleted;
  logic     [           7:0]              block_type;

  logic                                   forward;
  logic     [WORD_LANES-1:0][        7:0] kind;
  logic     [WORD_LANES-1:0]              error_event;
  logic     [WORD_LANES-1:0]              abort;
  logic     [WORD_LANES-1:0]              start;
  logic     [WORD_LANES-1:0]              keep;
  logic     [WORD_LANES-1:0]              finish;
  logic     [WORD_LANES-1:0]              first_start;
  logic     [WORD_LANES-1:0]              after_start;
  logic     [  WORD_LANES:0]              open;
  logic     [WORD_LANES-1:0]              emit;
  logic     [WORD_LANES-1:0][LANE_CW-1:0] slot;
  logic                                   idle;
  logic                                   full;

  // codeword stream
  logic                                   fec_open;
  logic                                   owed;
  logic                                   lost_pending;
  logic     [ CW_LEFT_W-1:0]              block_pos;
  logic                                   fec_on;
  cw_mark_t                               mark;

  function automatic logic valid_type(logic [7:0] value);
    case (value)
      TYPE_C8, TYPE_C4_O4, TYPE_C4_S4, TYPE_O0_S4, TYPE_O0_O4, TYPE_S0, TYPE_O0_C4: return 1'b1;
      TYPE_T0, TYPE_T1, TYPE_T2, TYPE_T3, TYPE_T4, TYPE_T5, TYPE_T6, TYPE_T7: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // lane of the terminate character, 8 for blocks without one
  function automatic logic [3:0] term_lane(logic [7:0] value);
    case (value)
      TYPE_T0: return 4'd0;
      TYPE_T1: return 4'd1;
      TYPE_T2: return 4'd2;
      TYPE_T3: return 4'd3;
      TYPE_T4: return 4'd4;
      TYPE_T5: return 4'd5;
      TYPE_T6: return 4'd6;
      TYPE_T7: return 4'd7;
      default: return 4'd8;
    endcase
  endfunction

  // A dropped entry breaks the codeword stream, so bytes and marks stop until the break is
  // written, and the reader can tell dzh_mac_rx.
  assign fec_on  = fec_lock && !lost_pending;
  assign forward = block_lock && !hi_ber && !(fec_lock && lost_pending);

  // block type of each lane
  always_comb begin
    for (int k = 0; k < WORD_LANES; k++) begin
      kind[k] = block_type;
      for (int m = 0; m <= k; m++) begin
        if (lane_type_source[k] == LANE_CW'(m)) begin
          kind[k] = lane_data[m];
        end
      end
    end
  end

  // each lane on its own
  always_comb begin
    for (int k = 0; k < WORD_LANES; k++) begin
      logic       used;
      logic       bad;
      logic [2:0] index;
      logic [3:0] term;
      used           = lane_valid[k] && forward;
      index          = lane_index[k];
      term           = term_lane(kind[k]);
      bad            = lane_bad[k] || (lane_control[k] && !valid_type(kind[k]));
      error_event[k] = used && bad && index == 3'd0;
      abort[k]       = 1'b0;
      start[k]       = 1'b0;
      keep[k]        = 1'b0;
      finish[k]      = 1'b0;
      if (used && !bad && !lane_control[k]) begin
        keep[k] = 1'b1;
      end else if (used && !bad) begin
        case (kind[k])
          TYPE_S0: begin
            abort[k] = index == 3'd0;
            start[k] = index == 3'd1;
            keep[k]  = index != 3'd0;
          end
          TYPE_C4_S4, TYPE_O0_S4: begin
            abort[k] = index == 3'd0;
            start[k] = index == 3'd5;
            keep[k]  = index >= 3'd5;
          end
          TYPE_C8, TYPE_C4_O4, TYPE_O0_O4, TYPE_O0_C4: begin
            abort[k] = index == 3'd0;
          end
          default: begin
            keep[k]   = index != 3'd0 && {1'b0, index} <= term;
            finish[k] = {1'b0, index} == term;
          end
        endcase
      end
    end
  end

  // frame state in front of each lane, where only the first start of a word counts
  always_comb begin
    open[0] = in_frame && forward;
    for (int k = 0; k < WORD_LANES; k++) begin
      first_start[k] = start[k];
      after_start[k] = start[k];
      for (int m = 0; m < k; m++) begin
        if (start[m]) begin
          first_start[k] = 1'b0;
          after_start[k] = 1'b1;
        end
      end
      if (first_start[k]) begin
        open[k+1] = 1'b1;
      end else if (abort[k] || finish[k]) begin
        open[k+1] = 1'b0;
      end else begin
        open[k+1] = open[k];
      end
      emit[k] = keep[k] && (open[k] || first_start[k]);
    end
  end

  // slot of each emitted byte
  always_comb begin
    for (int k = 0; k < WORD_LANES; k++) begin
      slot[k] = '0;
      for (int m = 0; m < k; m++) begin
        slot[k] = slot[k] + LANE_CW'(emit[m]);
      end
    end
  end

  always_comb begin
    logic [1:0] errored;
    entry   = '0;
    errored = '0;

    for (int k = 0; k < WORD_LANES; k++) begin
      for (int i = 0; i < WORD_LANES; i++) begin
        if (emit[k] && slot[k] == LANE_CW'(i)) begin
          entry.data[i] = lane_data[k];
        end
      end
      if (emit[k]) begin
        entry.count = slot[k] + LANE_CW'(1);
      end
      if (first_start[k]) begin
        entry.tail_start = 1'b1;
        entry.split      = slot[k];
      end
      if (lane_valid[k] && block_lock && lane_index[k] == 3'd0
          && (lane_bad[k] || (lane_control[k] && !valid_type(
              kind[k]
          )))) begin
        errored = errored + 2'd1;
      end

      // marks of the frame open in front of the lane, where a start inside
      // a frame closes it as an error
      if (open[k] && first_start[k]) begin
        entry.head_end   = 1'b1;
        entry.head_error = 1'b1;
      end
      if (open[k] && !after_start[k]) begin
        entry.head_end   = entry.head_end || abort[k] || finish[k];
        entry.head_error = entry.head_error || abort[k] || error_event[k];
      end
      if (open[k] && after_start[k] && !first_start[k]) begin
        entry.tail_end   = entry.tail_end || abort[k] || finish[k];
        entry.tail_error = entry.tail_error || abort[k] || error_event[k];
      end
    end

    if (!entry.tail_start) begin
      entry.split = entry.count;
    end

    // lock lost, hi-BER or a dropped entry inside a frame
    if (pending_cut || (in_frame && !forward)) begin
      entry.head_end = 1'b1;
      entry.head_cut = 1'b1;
    end

    entry.errored   = errored;
    entry.lock_lost = lock_lost;
    entry.deleted   = pending_deleted;
    entry.fec       = fec_event;
    entry.cw        = mark;
  end

  // codeword marks, where a check is passed on only for a codeword whose last word went out
  // after the last cut
  always_comb begin
    logic head_seen;
    logic word_seen;
    mark = '0;
    mark.head_block = block_pos;
    mark.block = block_pos;
    head_seen = 1'b0;
    word_seen = 1'b0;
    for (int k = 0; k < WORD_LANES; k++) begin
      if (emit[k] && !after_start[k]) begin
        mark.head_block = lane_block[k];
        head_seen = 1'b1;
      end else if (lane_valid[k] && !after_start[k] && !head_seen) begin
        mark.head_block = lane_block[k];
      end
      if (emit[k]) begin
        mark.block = lane_block[k];
        word_seen  = 1'b1;
      end else if (lane_valid[k] && !word_seen) begin
        mark.block = lane_block[k];
      end
    end
    if (fec_on) begin
      mark.fec    = 1'b1;
      mark.last   = word_left == '0;
      mark.check  = cw_check && owed && !pending_cut && !(in_frame && !forward);
      mark.bad    = cw_bad && mark.check;
      mark.marker = word_marker;
      mark.left   = word_left;
    end else begin
      mark.head_block = '0;
      mark.block      = '0;
      mark.lost       = fec_open || lost_pending;
    end
  end

  // write decision
  always_comb begin
    idle = entry.count == '0 && !entry.head_end && !entry.head_error && !entry.head_cut
        && !entry.tail_start && entry.errored == '0 && !entry.lock_lost && entry.fec == '0
        && !mark.last && !mark.check && !mark.lost;
    full = fill >= FIFO_PW'(FIFO_DEPTH);
    write = active && !full && !(idle && fill >= FIFO_PW'(FIFO_HIGH));
  end

  always_ff @(posedge rx_clk) begin
    for (int k = 0; k < WORD_LANES; k++) begin
      if (lane_valid[k] && lane_index[k] == 3'd0) begin
        block_type <= lane_data[k];
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    for (int k = 0; k < WORD_LANES; k++) begin
      if (lane_valid[k]) begin
        block_pos <= lane_block[k];
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst || !active) begin
      fec_open     <= 1'b0;
      owed         <= 1'b0;
      lost_pending <= 1'b0;
    end else if (write) begin
      fec_open     <= mark.fec;
      owed         <= mark.last || (owed && mark.fec && !mark.check && !entry.head_cut);
      lost_pending <= 1'b0;
    end else if (!idle && (fec_open || lost_pending)) begin
      owed         <= 1'b0;
      lost_pending <= 1'b1;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst || !active) begin
      in_frame        <= 1'b0;
      pending_cut     <= 1'b0;
      pending_deleted <= '0;
    end else if (write) begin
      in_frame        <= open[WORD_LANES];
      pending_cut     <= 1'b0;
      pending_deleted <= '0;
    end else begin
      if (pending_deleted != 4'hf) begin
        pending_deleted <= pending_deleted + 4'd1;
      end
      if (!idle) begin
        pending_cut <= pending_cut || in_frame;
        in_frame    <= 1'b0;
      end
    end
  end

endmodule
