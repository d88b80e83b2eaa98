module dzh_pcs_tx_enc
  import dzh_pkg::*;
  import dzh_pcs_tx_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input  logic                    clk,
    input  logic                    rst,
    /* verilator lint_off UNUSEDSIGNAL */  // first is implied by the idle state
    input  dzh_tx_beat_t            beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    ready,
    output dzh_pcs_tx_entry_t [1:0] head,
    output logic              [1:0] head_valid,
    input  logic              [1:0] pop_count
);

  localparam int QW = $clog2(QUEUE_DEPTH);
  localparam int CHUNK_BYTES = TX_LANES;
  localparam int TAIL_BYTES = CHUNK_BYTES + 8;
  localparam int COUNT_BITS = $bits(beat.count);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(CHUNK_BYTES);
  localparam logic [63:0] START_PAYLOAD = 64'hD555_5555_5555_5578;

  // beat 3 holds stream bytes 48 to 63, and padding ends at byte 60
  localparam logic [2:0] PAD_LAST_INDEX = 3'd3;
  localparam logic [COUNT_BITS-1:0] PAD_LAST_COUNT = COUNT_BITS'(12);
  localparam logic [2:0] INDEX_PAST_PAD = 3'd4;

  typedef logic [TAIL_BYTES-1:0][7:0] tail_t;

  function automatic logic [7:0] term_type(input logic [2:0] bytes);
    case (bytes)
      3'd0: return 8'h87;
      3'd1: return 8'h99;
      3'd2: return 8'hAA;
      3'd3: return 8'hB4;
      3'd4: return 8'hCC;
      3'd5: return 8'hD2;
      3'd6: return 8'hE1;
      default: return 8'hFF;
    endcase
  endfunction

  // block queue
  dzh_pcs_tx_entry_t                        queue        [QUEUE_DEPTH];
  logic              [         QW-1:0]      queue_rd;
  logic              [         QW-1:0]      queue_wr;
  logic              [           QW:0]      queue_count;
  logic                                     room_one;
  logic                                     room_two;
  logic              [            1:0]      push_count;
  dzh_pcs_tx_entry_t [            1:0]      push_entry;

  // chunk stage
  logic                                     chunk_valid;
  logic              [CHUNK_BYTES-1:0][7:0] chunk_data;
  logic              [ COUNT_BITS-1:0]      chunk_count;
  logic              [            2:0]      chunk_index;
  logic                                     chunk_final;
  logic                                     chunk_pad;
  logic                                     chunk_second;
  logic              [           31:0]      crc;
  logic                                     in_frame;
  logic              [            2:0]      beat_index;

  logic                                     take;
  logic                                     start_push;
  logic                                     chunk_push;
  logic                                     chunk_retire;

  assign room_one = queue_count <= (QW + 1)'(QUEUE_DEPTH - 1);
  assign room_two = queue_count <= (QW + 1)'(QUEUE_DEPTH - 2);

  // final chunk layout
  logic [COUNT_BITS-1:0] tail_bytes;
  logic [           1:0] data_blocks;
  logic [           1:0] fcs_block;
  logic [           2:0] term_bytes;

  assign tail_bytes = chunk_count + COUNT_BITS'(4);
  assign data_blocks = 2'(tail_bytes >> 3);
  assign fcs_block = 2'((tail_bytes - COUNT_BITS'(1)) >> 3);
  assign term_bytes = tail_bytes[2:0];

  assign chunk_push = chunk_valid && room_two;
  assign chunk_retire = chunk_push && (!chunk_final || data_blocks != 2'd2 || chunk_second);

  // beat intake
  always_comb begin
    if (rst) begin
      ready = 1'b0;
    end else if (in_frame) begin
      ready = !chunk_valid || chunk_retire;
    end else begin
      ready = !chunk_valid && room_one;
    end
  end

  assign take = beat.valid && ready;
  assign start_push = take && !in_frame;

  // running crc and fcs placement
  logic  [CHUNK_BYTES:0][31:0] crc_after;
  logic  [         31:0]       fcs;
  tail_t                       tail;

  assign crc_after[0] = crc;
  for (genvar n = 1; n <= CHUNK_BYTES; n++) begin : g_crc
    dzh_crc32_xor #(
        .BYTES(n)
    ) u_crc (
        .crc_in (crc),
        .data   ((8 * n)'(chunk_data[n-1:0])),
        .crc_out(crc_after[n])
    );
  end

  assign fcs = ~crc_after[chunk_count];
  assign tail = tail_t'({
    (8 * TAIL_BYTES)'(chunk_data) | ((8 * TAIL_BYTES)'(fcs) << (8 * chunk_count))
  });

  function automatic dzh_pcs_tx_entry_t final_entry(
      input tail_t bytes, input logic [1:0] slot, input logic [1:0] data_count,
      input logic [1:0] fcs_slot, input logic [2:0] remainder);
    dzh_pcs_tx_entry_t entry = '0;
    logic [7:0][7:0] group = bytes[8*slot+:8];
    if (slot < data_count) begin
      entry.block = {group, SYNC_DATA};
    end else begin
      entry.block = {group[6:0], term_type(remainder), SYNC_CTRL};
      entry.ends = 1'b1;
      entry.term_bytes = remainder;
    end
    entry.last_fcs = slot == fcs_slot;
    return entry;
  endfunction

  // blocks of this cycle
  always_comb begin
    push_entry = '0;
    push_count = 2'd0;
    if (start_push) begin
      push_entry[0].block = {START_PAYLOAD, SYNC_CTRL};
      push_entry[0].start = 1'b1;
      push_count = 2'd1;
    end else if (chunk_push && !chunk_final) begin
      push_entry[0].block = {chunk_data[7:0], SYNC_DATA};
      push_entry[1].block = {chunk_data[15:8], SYNC_DATA};
      push_count = 2'd2;
    end else if (chunk_push && chunk_second) begin
      push_entry[0] = final_entry(tail, 2'd2, data_blocks, fcs_block, term_bytes);
      push_count = 2'd1;
    end else if (chunk_push) begin
      push_entry[0] = final_entry(tail, 2'd0, data_blocks, fcs_block, term_bytes);
      push_entry[1] = final_entry(tail, 2'd1, data_blocks, fcs_block, term_bytes);
      push_count = (data_blocks == 2'd0) ? 2'd1 : 2'd2;
    end
  end

  // chunk register
  logic [CHUNK_BYTES-1:0][7:0] beat_data;
  logic [            2:0]      index_now;

  assign index_now = in_frame ? beat_index : 3'd0;

  always_comb begin
    for (int lane = 0; lane < CHUNK_BYTES; lane++) begin
      beat_data[lane] = (COUNT_BITS'(unsigned'(lane)) < beat.count) ? beat.data[lane] : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      chunk_valid <= 1'b0;
      chunk_second <= 1'b0;
      in_frame <= 1'b0;
      beat_index <= '0;
      crc <= '1;
    end else begin
      if (chunk_push && chunk_final && data_blocks == 2'd2 && !chunk_second) begin
        chunk_second <= 1'b1;
      end

      if (chunk_retire) begin
        chunk_valid <= 1'b0;
        chunk_second <= 1'b0;
        crc <= chunk_final ? '1 : crc_after[CHUNK_BYTES];
      end

      // pad chunks
      if (chunk_retire && chunk_pad) begin
        chunk_valid <= 1'b1;
        chunk_data  <= '0;
        chunk_index <= chunk_index + 3'd1;
        chunk_final <= chunk_index + 3'd1 == PAD_LAST_INDEX;
        chunk_count <= (chunk_index + 3'd1 == PAD_LAST_INDEX) ? PAD_LAST_COUNT : FULL_COUNT;
        chunk_pad   <= chunk_index + 3'd1 != PAD_LAST_INDEX;
      end

      if (take) begin
        chunk_valid <= 1'b1;
        chunk_data <= beat_data;
        chunk_index <= index_now;
        beat_index <= (index_now == INDEX_PAST_PAD) ? index_now : index_now + 3'd1;
        in_frame <= !beat.last;
        if (!beat.last) begin
          chunk_final <= 1'b0;
          chunk_count <= FULL_COUNT;
          chunk_pad   <= 1'b0;
        end else if (index_now == INDEX_PAST_PAD ||
                     (index_now == PAD_LAST_INDEX && beat.count >= PAD_LAST_COUNT)) begin
          chunk_final <= 1'b1;
          chunk_count <= beat.count;
          chunk_pad   <= 1'b0;
        end else if (index_now == PAD_LAST_INDEX) begin
          chunk_final <= 1'b1;
          chunk_count <= PAD_LAST_COUNT;
          chunk_pad   <= 1'b0;
        end else begin
          chunk_final <= 1'b0;
          chunk_count <= FULL_COUNT;
          chunk_pad   <= 1'b1;
        end
      end
    end
  end

  // queue
  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      queue[queue_wr] <= push_entry[0];
    end
    if (push_count == 2'd2) begin
      queue[queue_wr+QW'(1)] <= push_entry[1];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_rd <= '0;
      queue_wr <= '0;
      queue_count <= '0;
    end else begin
      queue_wr <= queue_wr + QW'(push_count);
      queue_rd <= queue_rd + QW'(pop_count);
      queue_count <= queue_count + (QW + 1)'(push_count) - (QW + 1)'(pop_count);
    end
  end

  assign head_valid[0] = queue_count != '0;
  assign head_valid[1] = queue_count > (QW + 1)'(1);
  assign head[0] = queue[queue_rd];
  assign head[1] = queue[queue_rd+QW'(1)];

endmodule
