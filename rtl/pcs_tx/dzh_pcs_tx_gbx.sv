module dzh_pcs_tx_gbx
  import dzh_pkg::*;
  import dzh_pcs_tx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             rate_25g,
    input  logic                             restart,
    input  logic                             hold_start,
    input  dzh_pcs_tx_entry_t [         1:0] head,
    input  logic              [         1:0] head_valid,
    output logic              [         1:0] pop_count,
    input  logic                             abort_req,
    input  logic                             local_fault,
    output logic                             fcs_waiting,
    output logic              [SERDES_W-1:0] word,
    output logic                             start_commit,
    output logic                             end_commit,
    output logic                             end_aborted,
    output logic              [         1:0] underrun,
    output logic                             frame_pending
);

  localparam int NARROW_W = 32;
  localparam int WIDE_W = 80;
  localparam int HOLD_W = BLOCK_W;
  localparam int LOAD_W = 2 * BLOCK_W;
  localparam int EXT_W = WIDE_W + BLOCK_W;
  localparam logic [7:0] NARROW_BITS = 8'(NARROW_W);
  localparam logic [7:0] WIDE_BITS = 8'(WIDE_W);
  localparam logic [6:0] TWO_LOAD_BITS = 7'(WIDE_W - BLOCK_W);
  localparam logic [7:0] BLOCK_BITS = 8'(BLOCK_W);
  localparam logic [7:0] LOAD_BITS = 8'(LOAD_W);
  localparam logic [95:0] RESET_PATTERN = {3{32'h00FF_00FF}};

  logic              [HOLD_W-1:0] hold;
  logic              [       6:0] hold_bits;
  logic              [      57:0] scrambler;
  gap_state_t                     state;
  logic                           idle_owed;
  logic                           abort_pending;

  logic                           load_one;
  logic                           load_two;
  logic                           abort_now;
  logic              [      65:0] filler;

  // first block
  logic                           take_a;
  logic              [      65:0] block_a;
  gap_state_t                     state_a;
  logic              [      63:0] scrambled_a;

  // second block, 25g only
  dzh_pcs_tx_entry_t              next_entry;
  logic                           next_valid;
  logic                           take_b;
  logic              [      65:0] block_b;
  gap_state_t                     state_b;
  logic              [      63:0] scrambled_b;

  assign load_one = {1'b0, hold_bits} < (rate_25g ? WIDE_BITS : NARROW_BITS);
  assign load_two = rate_25g && hold_bits < TWO_LOAD_BITS;
  assign abort_now = abort_pending || abort_req;
  assign filler = local_fault ? FAULT_BLOCK : IDLE_BLOCK;
  assign fcs_waiting = !rst && ((head_valid[0] && head[0].last_fcs) ||
                                (head_valid[1] && head[1].last_fcs));

  // a start block alone in a two-load cycle goes second, because its first data block is one
  // cycle behind it
  assign take_a = load_one && head_valid[0] && (!head[0].start ||
      (!hold_start && state.gap_need == 2'd0 && (!load_two || head_valid[1])));

  always_comb begin
    if (take_a) begin
      block_a = (head[0].last_fcs && abort_now) ? ERROR_BLOCK : head[0].block;
    end else if (state.in_frame) begin
      block_a = ERROR_BLOCK;
    end else begin
      block_a = filler;
    end
  end

  assign state_a = advance(state, take_a, head[0].start, head[0].ends, head[0].term_bytes);
  assign next_entry = take_a ? head[1] : head[0];
  assign next_valid = take_a ? head_valid[1] : head_valid[0];
  assign take_b = load_two && next_valid &&
      (!next_entry.start || (!hold_start && state_a.gap_need == 2'd0));

  always_comb begin
    if (take_b) begin
      block_b = (next_entry.last_fcs && abort_now) ? ERROR_BLOCK : next_entry.block;
    end else if (state_a.in_frame) begin
      block_b = ERROR_BLOCK;
    end else begin
      block_b = filler;
    end
  end

  assign state_b = advance(
      state_a, take_b, next_entry.start, next_entry.ends, next_entry.term_bytes
  );
  assign pop_count = 2'(take_a) + 2'(take_b);
  assign frame_pending = state.in_frame || idle_owed;

  // scrambler
  assign scrambled_a = scramble(block_a[65:2], scrambler);
  assign scrambled_b = scramble(block_b[65:2], scrambled_a[63:6]);

  // Any seed works on the line, and the reset keeps tx_word known in gate-level simulation.
  always_ff @(posedge clk) begin
    if (rst || restart) begin
      scrambler <= '1;
    end else if (load_two) begin
      scrambler <= scrambled_b[63:6];
    end else if (load_one) begin
      scrambler <= scrambled_a[63:6];
    end
  end

  // bit buffer
  logic [LOAD_W-1:0] loaded;
  logic [ EXT_W-1:0] extended;
  logic [       7:0] loaded_bits;

  always_comb begin
    loaded = '0;
    loaded_bits = '0;
    if (load_one) begin
      loaded[BLOCK_W-1:0] = {scrambled_a, block_a[1:0]};
      loaded_bits = BLOCK_BITS;
    end
    if (load_two) begin
      loaded[LOAD_W-1:BLOCK_W] = {scrambled_b, block_b[1:0]};
      loaded_bits = LOAD_BITS;
    end
    extended = EXT_W'(hold) | (EXT_W'(loaded) << hold_bits);
  end

  // The buffer stays empty while the rs-fec path sends, so the first word after it starts a block.
  always_ff @(posedge clk) begin
    if (rst || restart) begin
      hold <= '0;
      hold_bits <= '0;
    end else if (rate_25g) begin
      hold <= HOLD_W'(extended >> WIDE_W);
      hold_bits <= 7'({1'b0, hold_bits} + loaded_bits - WIDE_BITS);
    end else begin
      hold <= HOLD_W'(extended >> NARROW_W);
      hold_bits <= 7'({1'b0, hold_bits} + loaded_bits - NARROW_BITS);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      word <= RESET_PATTERN[SERDES_W-1:0];
      state <= '0;
      idle_owed <= 1'b0;
      abort_pending <= 1'b0;
      start_commit <= 1'b0;
      end_commit <= 1'b0;
      end_aborted <= 1'b0;
      underrun <= '0;
    end else begin
      if (rate_25g) begin
        word <= SERDES_W'(extended[WIDE_W-1:0]);
      end else begin
        word <= SERDES_W'(extended[NARROW_W-1:0]);
      end

      start_commit <= (take_a && head[0].start) || (take_b && next_entry.start);
      end_commit <= (take_a && head[0].last_fcs) || (take_b && next_entry.last_fcs);
      end_aborted <= abort_now && ((take_a && head[0].last_fcs) || (take_b && next_entry.last_fcs));
      underrun <= 2'(load_one && !take_a && state.in_frame) +
          2'(load_two && !take_b && state_a.in_frame);

      if (fcs_waiting && abort_req) begin
        abort_pending <= 1'b1;
      end
      if ((take_a && head[0].last_fcs) || (take_b && next_entry.last_fcs)) begin
        abort_pending <= 1'b0;
      end

      if (load_two) begin
        state <= state_b;
      end else if (load_one) begin
        state <= state_a;
      end

      // idle block still to follow a terminate
      if (load_two) begin
        idle_owed <= take_b && next_entry.ends;
      end else if (load_one) begin
        idle_owed <= take_a && head[0].ends;
      end
    end
  end

endmodule
