package dzh_trig_pkg;
  import dzh_pkg::*;

  typedef struct packed {
    logic signed [31:0] value;
    logic [2:0]         rhs;
    logic [2:0]         op;
    logic [3:0]         lhs;
    logic               enable;
  } dzh_condition_t;

  typedef struct packed {
    logic [23:0]          qty;
    logic [SLOT_W-1:0]    qty_src;
    logic signed [15:0]   price_ofs;
    logic [3:0]           price_src;
    logic                 side;
    logic [SESSION_W-1:0] session;
  } dzh_action_t;

  // one TBL_RULE entry, bit 0 is type_mask[0]
  typedef struct packed {
    dzh_action_t          action;
    dzh_condition_t [3:0] condition;
    logic                 enable;
    logic [NUM_TYPES-1:0] type_mask;
  } dzh_rule_t;

  typedef enum logic [2:0] {
    CMP_EQ = 3'd0,
    CMP_NE = 3'd1,
    CMP_LT = 3'd2,
    CMP_LE = 3'd3,
    CMP_GT = 3'd4,
    CMP_GE = 3'd5
  } dzh_compare_e;

  // operand codes 8 to 13 name book values
  localparam logic [3:0] OPERAND_BOOK = 4'd8;

  // |price| times qty as a carry-save tree with one final adder. A negative price enters as
  // its one's complement, and the missing unit comes back as one more row of qty.
  localparam int PRODUCT_ROWS = 33;
  localparam int PRODUCT_LEVELS = 8;
  localparam int ROWS_AT[PRODUCT_LEVELS+1] = '{33, 22, 15, 10, 7, 5, 4, 3, 2};

  function automatic logic [NOTIONAL_W-1:0] notional_of(logic signed [PRICE_W-1:0] price,
                                                        logic [QTY_W-1:0] qty);
    logic [PRODUCT_ROWS-1:0][NOTIONAL_W-1:0] rows;
    logic [PRODUCT_ROWS-1:0][NOTIONAL_W-1:0] next;
    logic [PRICE_W-1:0] magnitude;
    logic [NOTIONAL_W-1:0] a;
    logic [NOTIONAL_W-1:0] b;
    logic [NOTIONAL_W-1:0] c;
    int groups;

    magnitude = $unsigned(price) ^ {PRICE_W{price[PRICE_W-1]}};
    for (int r = 0; r < QTY_W; r++) begin
      rows[r] = qty[r] ? NOTIONAL_W'(magnitude) << r : '0;
    end
    rows[QTY_W] = price[PRICE_W-1] ? NOTIONAL_W'(qty) : '0;

    // three rows to two per group
    for (int level = 0; level < PRODUCT_LEVELS; level++) begin
      groups = ROWS_AT[level] / 3;
      next   = '0;
      for (int g = 0; g < PRODUCT_ROWS / 3; g++) begin
        if (g < groups) begin
          a = rows[3*g];
          b = rows[3*g+1];
          c = rows[3*g+2];
          next[2*g] = a ^ b ^ c;
          next[2*g+1] = {
            (a[NOTIONAL_W-2:0] & b[NOTIONAL_W-2:0]) |
              (a[NOTIONAL_W-2:0] & c[NOTIONAL_W-2:0]) | (b[NOTIONAL_W-2:0] & c[NOTIONAL_W-2:0]),
            1'b0
          };
        end
      end
      for (int r = 0; r < 2; r++) begin
        if (3 * groups + r < ROWS_AT[level]) begin
          next[2*groups+r] = rows[3*groups+r];
        end
      end
      rows = next;
    end

    return rows[0] + rows[1];
  endfunction

endpackage
