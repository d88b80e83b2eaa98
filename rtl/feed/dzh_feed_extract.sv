module dzh_feed_extract
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input  logic           clk,
    input  logic           rst,
    input  dzh_feed_walk_t walk,
    output dzh_msg_t       msg
);

  function automatic logic [FIELD_W-1:0] field_value(logic [COLS-1:0][7:0] view,
                                                     logic [COL_W-1:0] column, logic [1:0] width,
                                                     logic little_endian, logic signed_value);
    logic [7:0][7:0] gathered;
    logic [FIELD_W-1:0] big;
    logic [FIELD_W-1:0] little;
    logic [FIELD_W-1:0] value;
    logic sign;

    // the eight bytes ending at the last field byte, first byte most significant
    for (int i = 0; i < 8; i++) begin
      logic [COL_W-1:0] back;
      back = COL_W'(7 - i);
      gathered[7-i] = view[column-back];
    end
    big = 64'(gathered);
    for (int i = 0; i < 8; i++) begin
      little[8*i+:8] = gathered[7-i];
    end

    case (width)
      2'd0: value = little_endian ? FIELD_W'(little[63:56]) : FIELD_W'(big[7:0]);
      2'd1: value = little_endian ? FIELD_W'(little[63:48]) : FIELD_W'(big[15:0]);
      2'd2: value = little_endian ? FIELD_W'(little[63:32]) : FIELD_W'(big[31:0]);
      default: value = little_endian ? little : big;
    endcase

    case (width)
      2'd0: sign = value[7];
      2'd1: sign = value[15];
      2'd2: sign = value[31];
      default: sign = value[63];
    endcase
    if (signed_value && sign) begin
      case (width)
        2'd0: value[63:8] = '1;
        2'd1: value[63:16] = '1;
        2'd2: value[63:32] = '1;
        default: ;
      endcase
    end
    return value;
  endfunction

  dzh_msg_t msg_next;

  always_comb begin
    for (int k = 0; k < MSG_SLOTS; k++) begin
      msg_next[k].valid = walk.slot[k].valid;
      msg_next[k].start = walk.slot[k].start;
      msg_next[k].last = walk.slot[k].last;
      msg_next[k].known = walk.slot[k].known;
      msg_next[k].malformed = walk.slot[k].malformed;
      msg_next[k].tag = walk.slot[k].tag;
      msg_next[k].type_index = walk.slot[k].type_index;
      msg_next[k].book_op = walk.slot[k].book_op;
      msg_next[k].seq = walk.slot[k].seq;
      msg_next[k].port = walk.slot[k].port;
      msg_next[k].frame_id = walk.slot[k].frame_id;
      msg_next[k].vstate = walk.slot[k].vstate;
      msg_next[k].rx_ts = walk.slot[k].rx_ts;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        msg_next[k].field_valid[j] = walk.slot[k].valid && walk.slot[k].field[j].land;
        msg_next[k].field[j] = field_value(
          walk.view,
          walk.slot[k].field[j].column,
          walk.slot[k].field[j].width,
          walk.slot[k].field[j].little,
          walk.slot[k].field[j].signed_value
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    msg <= msg_next;
    if (rst) begin
      for (int k = 0; k < MSG_SLOTS; k++) begin
        msg[k].valid <= 1'b0;
        msg[k].field_valid <= '0;
      end
    end
  end

endmodule
