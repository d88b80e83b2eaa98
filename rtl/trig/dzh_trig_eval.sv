module dzh_trig_eval
  import dzh_pkg::*;
  import dzh_trig_pkg::*;
#(
    parameter int VENUE = 0
) (
    input logic clk,
    input logic rst,

    // a message ready for evaluation, all operands present
    input logic                                          start,
    input logic            [           1:0]              delay,
    input dzh_condition_t  [           3:0]              condition,
    input dzh_action_t                                   action,
    input dzh_book_state_t                               state,
    input logic            [ NUM_SLOTS-1:0][FIELD_W-1:0] field,
    input logic            [ MSG_TAG_W-1:0]              tag,
    input logic            [   INSTR_W-1:0]              instr,
    input logic            [    RULE_W-1:0]              rule_index,
    input logic            [     SEQ_W-1:0]              seq,
    input logic            [    PORT_W-1:0]              port,
    input logic            [FRAME_ID_W-1:0]              frame_id,
    input dzh_vstate_e                                   vstate,
    input logic            [      TS_W-1:0]              rx_ts,

    output dzh_decision_t [MSG_SLOTS-1:0]                 decision,
    output dzh_dec_copy_t [MSG_SLOTS-1:0][DEC_COPIES-1:0] copy
);

  localparam int CONDITIONS = 4;
  localparam int DELAY_SLOTS = 4;

  function automatic logic signed [63:0] operand(
      logic [3:0] code, logic [NUM_SLOTS-1:0][FIELD_W-1:0] fields, dzh_book_state_t book);
    case (code)
      4'd8:    return 64'(book.bid_px);
      4'd9:    return signed'({32'd0, book.bid_qty});
      4'd10:   return 64'(book.ask_px);
      4'd11:   return signed'({32'd0, book.ask_qty});
      4'd12:   return 64'(book.last_px);
      4'd13:   return signed'({32'd0, book.last_qty});
      4'd14, 4'd15: return '0;
      default: return signed'(fields[code[2:0]]);
    endcase
  endfunction

  // operand select
  logic                                select_valid;
  logic          [           1:0]      select_delay;
  logic          [CONDITIONS-1:0]      select_enable;
  logic          [CONDITIONS-1:0][2:0] select_op;
  logic signed   [          63:0]      select_left   [CONDITIONS];
  logic signed   [          33:0]      select_base   [CONDITIONS];
  logic signed   [          31:0]      select_value  [CONDITIONS];
  logic signed   [   PRICE_W-1:0]      select_price;
  logic          [     QTY_W-1:0]      select_qty;
  logic          [   FIELD_W-1:0]      qty_value;
  dzh_decision_t                       select_record;

  // price and quantity settle here, so the next cycle holds only the product
  assign qty_value = field[action.qty_src];

  always_ff @(posedge clk) begin
    if (rst) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= start;
    end
    select_delay <= delay;
    for (int j = 0; j < CONDITIONS; j++) begin
      select_enable[j] <= condition[j].enable;
      select_op[j]     <= condition[j].op;
      select_left[j]   <= operand(condition[j].lhs, field, state);
      select_value[j]  <= condition[j].value;
      if (condition[j].rhs inside {[3'd1 : 3'd6]}) begin
        select_base[j] <= 34'(operand(OPERAND_BOOK + 4'(condition[j].rhs) - 4'd1, field, state));
      end else begin
        select_base[j] <= '0;
      end
    end
    select_price <= PRICE_W'(operand(action.price_src, field, state)) + PRICE_W'(action.price_ofs);
    if (action.qty_src != '0 && qty_value < FIELD_W'(action.qty)) begin
      select_qty <= QTY_W'(qty_value);
    end else begin
      select_qty <= QTY_W'(action.qty);
    end

    select_record             <= '0;
    select_record.valid       <= 1'b1;
    select_record.venue       <= VENUE_W'(VENUE);
    select_record.tag         <= tag;
    select_record.instr       <= instr;
    select_record.rule        <= rule_index;
    select_record.session     <= action.session;
    select_record.side        <= dzh_side_e'(action.side);
    select_record.seq         <= seq;
    select_record.key         <= field[0][KEY_W-1:0];
    select_record.trig_port   <= port;
    select_record.trig_frame  <= frame_id;
    select_record.trig_vstate <= vstate;
    select_record.rx_ts       <= rx_ts;
  end

  // compare and action
  logic signed   [          63:0] right          [CONDITIONS];
  logic          [CONDITIONS-1:0] condition_true;
  logic                           fire;
  dzh_decision_t                  record;

  always_comb begin
    for (int j = 0; j < CONDITIONS; j++) begin
      right[j] = 64'(select_base[j] + 34'(select_value[j]));
      case (dzh_compare_e'(select_op[j]))
        CMP_EQ:  condition_true[j] = select_left[j] == right[j];
        CMP_NE:  condition_true[j] = select_left[j] != right[j];
        CMP_LT:  condition_true[j] = select_left[j] < right[j];
        CMP_LE:  condition_true[j] = select_left[j] <= right[j];
        CMP_GT:  condition_true[j] = select_left[j] > right[j];
        CMP_GE:  condition_true[j] = select_left[j] >= right[j];
        default: condition_true[j] = 1'b0;
      endcase
      if (!select_enable[j]) begin
        condition_true[j] = 1'b1;
      end
    end
    fire            = select_valid && (&condition_true);

    record          = select_record;
    record.price    = select_price;
    record.qty      = select_qty;
    record.notional = notional_of(select_price, select_qty);
  end

  // delay line to a fixed distance from the last field read
  dzh_decision_t [DELAY_SLOTS-1:0][MSG_SLOTS-1:0] line_q;
  dzh_decision_t [DELAY_SLOTS-1:0][MSG_SLOTS-1:0] line_d;

  always_comb begin
    for (int i = 0; i < DELAY_SLOTS - 1; i++) begin
      line_d[i] = line_q[i+1];
    end
    line_d[DELAY_SLOTS-1] = '0;
    if (fire) begin
      if (line_d[select_delay][0].valid) begin
        line_d[select_delay][1] = record;
      end else begin
        line_d[select_delay][0] = record;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_q <= line_d;
    if (rst) begin
      for (int i = 0; i < DELAY_SLOTS; i++) begin
        for (int l = 0; l < MSG_SLOTS; l++) begin
          line_q[i][l].valid <= 1'b0;
        end
      end
    end
  end

  assign decision = line_q[0];

  // fan-out fields, one register per copy; keep stops synthesis from merging the copies
  for (genvar c = 0; c < DEC_COPIES; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      for (int l = 0; l < MSG_SLOTS; l++) begin
        copy[l][c].tag     <= line_d[0][l].tag;
        copy[l][c].instr   <= line_d[0][l].instr;
        copy[l][c].session <= line_d[0][l].session;
        copy[l][c].side    <= line_d[0][l].side;
      end
    end
  end

endmodule
