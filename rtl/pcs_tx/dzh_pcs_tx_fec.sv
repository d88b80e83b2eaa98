module dzh_pcs_tx_fec
  import dzh_pcs_tx_pkg::*;
  import dzh_fec_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              active,
    input  logic                              hold_start,
    input  logic              [SPACING_W-1:0] spacing,
    input  dzh_pcs_tx_entry_t [          1:0] head,
    input  logic              [          1:0] head_valid,
    output logic              [          1:0] pop_count,
    input  logic                              abort_req,
    input  logic                              local_fault,
    output logic                              fcs_waiting,
    output logic              [   WORD_W-1:0] word,
    output logic                              start_commit,
    output logic                              end_commit,
    output logic                              end_aborted,
    output logic              [          2:0] underrun,
    output logic                              codeword_sent,
    output logic                              marker_sent,
    output logic                              idle
);

  localparam int GROUP = 4;
  localparam int HOLD_W = XBLOCK_W - 1;
  localparam int EXT_W = WORD_W + HOLD_W;
  localparam int BITS_W = 9;
  localparam int LAST_MESSAGE_SLOT = CW_WORDS - 3;
  localparam logic [CW_WORD_W-1:0] PARITY_SLOT = CW_WORD_W'(CW_WORDS - 2);
  localparam logic [CW_WORD_W-1:0] LAST_SLOT = CW_WORD_W'(CW_WORDS - 1);
  localparam logic [BITS_W-1:0] WORD_BITS = BITS_W'(WORD_W);
  localparam logic [BITS_W-1:0] XBLOCK_BITS = BITS_W'(XBLOCK_W);

  // cycles from a slot to the next slot that takes a group, at most 3, for a next codeword
  // without and with a marker
  typedef logic [CW_WORDS-1:0][1:0][1:0] room_table_t;

  function automatic room_table_t room_table();
    room_table_t table_out;
    for (int slot = 0; slot < CW_WORDS; slot++) begin
      for (int marker_next = 0; marker_next < 2; marker_next++) begin
        int next;
        next = CW_WORDS + (marker_next != 0 ? XBLOCK_W / WORD_W : 0);
        for (int b = CW_XBLOCKS - 1; b > 0; b--) begin
          if ((XBLOCK_W * b) / WORD_W > slot) begin
            next = (XBLOCK_W * b) / WORD_W;
          end
        end
        table_out[slot][marker_next] = 2'((next - slot > 3) ? 3 : next - slot);
      end
    end
    return table_out;
  endfunction

  localparam room_table_t ROOM = room_table();

  function automatic logic [XBLOCK_W-1:0] transcode(input logic [GROUP-1:0][BLOCK_W-1:0] blocks);
    logic [GROUP-1:0] data;
    for (int k = 0; k < GROUP; k++) begin
      data[k] = blocks[k][1:0] == SYNC_DATA;
    end
    if (data[0] == 1'b0) begin
      return {
        blocks[3][65:2],
        blocks[2][65:2],
        blocks[1][65:2],
        blocks[0][65:10],
        blocks[0][5:2],
        data,
        1'b0
      };
    end else if (data[1] == 1'b0) begin
      return {
        blocks[3][65:2],
        blocks[2][65:2],
        blocks[1][65:10],
        blocks[1][5:2],
        blocks[0][65:2],
        data,
        1'b0
      };
    end else if (data[2] == 1'b0) begin
      return {
        blocks[3][65:2],
        blocks[2][65:10],
        blocks[2][5:2],
        blocks[1][65:2],
        blocks[0][65:2],
        data,
        1'b0
      };
    end else if (data[3] == 1'b0) begin
      return {
        blocks[3][65:10],
        blocks[3][5:2],
        blocks[2][65:2],
        blocks[1][65:2],
        blocks[0][65:2],
        data,
        1'b0
      };
    end
    return {blocks[3][65:2], blocks[2][65:2], blocks[1][65:2], blocks[0][65:2], 1'b1};
  endfunction

  logic clear;

  assign clear = rst || !active;

  // codeword slots
  logic [CW_WORD_W-1:0] slot;
  logic [SPACING_W-1:0] codeword_count;
  logic                 marker;
  logic                 marker_next;
  logic [   BITS_W-1:0] hold_bits;
  logic [   HOLD_W-1:0] hold;
  logic                 message_slot;
  logic                 sending;
  logic                 marker_sending;
  logic [          1:0] room;

  assign marker = codeword_count == '0;
  assign marker_next = codeword_count + SPACING_W'(1) >= spacing;
  assign message_slot = slot <= CW_WORD_W'(LAST_MESSAGE_SLOT);
  assign sending = message_slot && hold_bits < WORD_BITS && !(slot == '0 && marker);
  assign marker_sending = slot == '0 && marker;
  assign room = ROOM[slot][marker_next];

  // group collection
  dzh_pcs_tx_entry_t [GROUP-1:0] group;
  logic              [GROUP-1:0] filler;
  logic              [      2:0] filled;
  gap_state_t                    gap;
  logic                          abort_pending;
  logic                          abort_now;

  logic                          take_a;
  logic                          take_b;
  logic              [      2:0] start_pos;
  logic              [      2:0] lead_pos;
  logic              [      2:0] pos_a;
  logic              [      2:0] filled_a;
  gap_state_t                    gap_a;
  gap_state_t                    gap_b;

  // A start block goes only where the rest of its group can still arrive before the group is
  // sent. Its data blocks come two a cycle from the cycle after it, and the slot that sends the
  // group takes no blocks.
  always_comb begin
    case (room)
      2'd1: lead_pos = 3'd3;
      2'd2: lead_pos = 3'd1;
      default: lead_pos = 3'd0;
    endcase
    start_pos = filled + 3'(gap.gap_need);
    if (lead_pos > start_pos) begin
      start_pos = lead_pos;
    end
  end

  always_comb begin
    take_a = 1'b0;
    pos_a  = filled;
    gap_a  = gap;
    if (!sending && head_valid[0]) begin
      if (head[0].start) begin
        take_a = !hold_start && start_pos < 3'(GROUP);
        pos_a = start_pos;
        gap_a.in_frame = 1'b1;
        gap_a.gap_need = 2'd0;
        if (start_pos > filled + 3'(gap.gap_need)) begin
          gap_a.deficit = 2'd0;
        end
      end else begin
        take_a = filled < 3'(GROUP);
        gap_a  = advance(gap, 1'b1, 1'b0, head[0].ends, head[0].term_bytes);
      end
    end
    if (!take_a) begin
      gap_a = gap;
    end
    filled_a = take_a ? pos_a + 3'd1 : filled;
    take_b = take_a && head_valid[1] && !head[1].start && filled_a < 3'(GROUP);
    gap_b = take_b ? advance(gap_a, 1'b1, 1'b0, head[1].ends, head[1].term_bytes) : gap_a;
  end

  assign pop_count = 2'(take_a) + 2'(take_b);

  // last fcs block and start block in the group
  logic [GROUP-1:0] held;
  logic             group_fcs;
  logic             group_start;

  always_comb begin
    group_fcs   = 1'b0;
    group_start = 1'b0;
    for (int k = 0; k < GROUP; k++) begin
      held[k] = 3'(k) < filled && !filler[k];
      group_fcs |= held[k] && group[k].last_fcs;
      group_start |= held[k] && group[k].start;
    end
  end

  // Frame bits still in the buffer, counted from the newest transcoded block that carries a block
  // of a frame or the idle block after a terminate. The mode may change only once they are sent.
  logic              idle_owed;
  logic              frame_group;
  logic [BITS_W-1:0] frame_bits;
  logic              frame_sent;

  assign frame_group = sending && (filled != '0 || gap.in_frame || idle_owed);
  assign frame_sent = frame_bits == '0 || slot == PARITY_SLOT ||
      (message_slot && frame_bits <= WORD_BITS);
  assign idle = filled == '0 && !gap.in_frame && !take_a && !idle_owed && frame_sent;

  assign fcs_waiting = active && !rst && ((head_valid[0] && head[0].last_fcs) ||
                                          (head_valid[1] && head[1].last_fcs) || group_fcs);
  assign abort_now = abort_pending || abort_req;

  // blocks of the group sent in this slot, fillers after the last block taken
  logic       [  GROUP-1:0][BLOCK_W-1:0] blocks;
  logic       [  GROUP-1:0][       63:0] scrambled;
  logic       [  GROUP-1:0][BLOCK_W-1:0] sent;
  logic       [BLOCK_W-1:0]              filler_block;
  gap_state_t                            gap_sent;
  logic       [        2:0]              missing;

  assign filler_block = local_fault ? FAULT_BLOCK : IDLE_BLOCK;

  always_comb begin
    gap_sent = gap;
    for (int k = 0; k < GROUP; k++) begin
      if (held[k]) begin
        blocks[k] = (group[k].last_fcs && abort_now) ? ERROR_BLOCK : group[k].block;
      end else if (3'(k) < filled || !gap.in_frame) begin
        blocks[k] = filler_block;
      end else begin
        blocks[k] = ERROR_BLOCK;
      end
      if (3'(k) >= filled) begin
        gap_sent = advance(gap_sent, 1'b0, 1'b0, 1'b0, 3'd0);
      end
    end
    missing = gap.in_frame ? 3'(GROUP) - filled : 3'd0;
  end

  logic [57:0] scrambler;

  for (genvar k = 0; k < GROUP; k++) begin : g_scramble
    if (k == 0) begin : g_first
      assign scrambled[k] = scramble(blocks[k][65:2], scrambler);
    end else begin : g_next
      assign scrambled[k] = scramble(blocks[k][65:2], scrambled[k-1][63:6]);
    end
    assign sent[k] = {scrambled[k], blocks[k][1:0]};
  end

  // first payload bit of the start block within the transcoded block
  logic [BITS_W-1:0] start_bit;
  logic [BITS_W-1:0] start_at;
  logic [       1:0] start_word;

  always_comb begin
    logic control_before;
    control_before = 1'b0;
    start_bit = '0;
    for (int k = 0; k < GROUP; k++) begin
      if (held[k] && group[k].start) begin
        start_bit = BITS_W'(64 * k + (control_before ? 1 : 5));
      end
      control_before |= sent[k][1:0] != SYNC_DATA;
    end
    start_at = hold_bits + start_bit;
    if (start_at >= 3 * WORD_BITS) begin
      start_word = 2'd3;
    end else if (start_at >= 2 * WORD_BITS) begin
      start_word = 2'd2;
    end else if (start_at >= WORD_BITS) begin
      start_word = 2'd1;
    end else begin
      start_word = 2'd0;
    end
  end

  // bit buffer
  logic [XBLOCK_W-1:0] xblock;
  logic [   EXT_W-1:0] extended;

  assign xblock = marker_sending ? MARKER : transcode(sent);
  assign extended = EXT_W'(hold) | ((sending || marker_sending) ? EXT_W'(xblock) << hold_bits : '0);

  // parity
  logic [6*SYMBOL_W-1:0] parity_head;
  logic [    WORD_W-1:0] parity_rest;

  dzh_pcs_tx_rs u_rs (
      .clk         (clk),
      .rst         (clear),
      .slot        (slot),
      .word_sent   (word),
      .message_tail(hold[2*SYMBOL_W-1:0]),
      .parity_head (parity_head),
      .parity_rest (parity_rest)
  );

  logic [2:0] start_pipe;

  always_ff @(posedge clk) begin
    if (clear) begin
      slot <= '0;
      codeword_count <= '0;
      hold <= '0;
      hold_bits <= '0;
      word <= '0;
      scrambler <= '1;
      filled <= '0;
      filler <= '0;
      gap <= '0;
      abort_pending <= 1'b0;
      idle_owed <= 1'b0;
      frame_bits <= '0;
      start_pipe <= '0;
      start_commit <= 1'b0;
      end_commit <= 1'b0;
      end_aborted <= 1'b0;
      underrun <= '0;
      codeword_sent <= 1'b0;
      marker_sent <= 1'b0;
    end else begin
      slot <= (slot == LAST_SLOT) ? '0 : slot + CW_WORD_W'(1);
      if (slot == LAST_SLOT) begin
        codeword_count <= marker_next ? '0 : codeword_count + SPACING_W'(1);
      end
      codeword_sent <= slot == LAST_SLOT;
      marker_sent   <= slot == LAST_SLOT && marker;

      if (message_slot) begin
        word <= extended[WORD_W-1:0];
        hold <= HOLD_W'(extended >> WORD_W);
        hold_bits <= hold_bits + (sending || marker_sending ? XBLOCK_BITS : '0) - WORD_BITS;
      end else if (slot == PARITY_SLOT) begin
        word <= {parity_head, hold[2*SYMBOL_W-1:0]};
        hold <= '0;
        hold_bits <= '0;
      end else begin
        word <= parity_rest;
      end

      if (frame_group) begin
        frame_bits <= hold_bits + XBLOCK_BITS - WORD_BITS;
      end else if (frame_sent) begin
        frame_bits <= '0;
      end else begin
        frame_bits <= frame_bits - WORD_BITS;
      end

      // group taken into this slot's transcoded block
      if (sending) begin
        idle_owed <= held[GROUP-1] && group[GROUP-1].ends;
        scrambler <= scrambled[GROUP-1][63:6];
        filled <= '0;
        filler <= '0;
        gap <= gap_sent;
      end else begin
        if (take_a) begin
          group[pos_a] <= head[0];
          for (int k = 0; k < GROUP; k++) begin
            if (3'(k) >= filled && 3'(k) < pos_a) begin
              filler[k] <= 1'b1;
            end
          end
        end
        if (take_b) begin
          group[filled_a] <= head[1];
        end
        filled <= take_b ? filled_a + 3'd1 : filled_a;
        gap <= gap_b;
      end

      start_commit <= (sending && group_start && start_word == 2'd0) || start_pipe[0];
      start_pipe <= (start_pipe >> 1) |
          ((sending && group_start && start_word != 2'd0) ? 3'(1) << (start_word - 2'd1) : '0);
      end_commit <= sending && group_fcs;
      end_aborted <= sending && group_fcs && abort_now;
      underrun <= sending ? missing : '0;

      if (fcs_waiting && abort_req) begin
        abort_pending <= 1'b1;
      end
      if (sending && group_fcs) begin
        abort_pending <= 1'b0;
      end
    end
  end

endmodule
