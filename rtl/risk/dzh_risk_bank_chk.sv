module dzh_risk_bank_chk
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
#(
    parameter int BANK = 0,
    parameter int WB_DEPTH = 8
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 sweep,
    input logic                                 rd_en,
    input risk_commit_bus_t                     commit,
    input logic             [WB_DEPTH-1:0][1:0] pending,
    input logic                                 overflow
);

  // Load contract of the risk_wb proofs on the reads and commits this bank sees. The bucket
  // never holds fewer tokens than the one of dzh_risk_chk, which also charges prefetches that miss.
  localparam int TOKENS = 8;
  localparam int TOKEN_W = 5;
  localparam int COUNT_W = $clog2(WB_DEPTH + 1) + 1;

  logic [TOKEN_W-1:0] tokens;
  logic [TOKEN_W-1:0] cost;
  logic [TOKEN_W-1:0] refilled;

  always_comb begin
    cost = TOKEN_W'(rd_en);
    for (int c = 0; c < COMMITS; c++) begin
      if (commit[c].valid && int'(commit[c].instr[1:0]) == BANK) begin
        cost = cost + 2;
      end
    end
    refilled = tokens - cost + 2;
    if (cost > tokens || refilled > TOKEN_W'(TOKENS)) begin
      refilled = TOKEN_W'(TOKENS);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tokens <= TOKEN_W'(TOKENS);
    end else begin
      tokens <= refilled;
    end
  end

  // writes each copy lacks and entries in use
  logic [COUNT_W-1:0] waiting  [2];
  logic [COUNT_W-1:0] occupied;
  logic [COUNT_W-1:0] behind;

  always_comb begin
    waiting[0] = '0;
    waiting[1] = '0;
    occupied   = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      waiting[0] += COUNT_W'(pending[e][0]);
      waiting[1] += COUNT_W'(pending[e][1]);
      occupied += COUNT_W'(|pending[e]);
    end
    behind = waiting[0] > waiting[1] ? waiting[0] : waiting[1];
  end

  a_load :
  assert property (@(posedge clk) disable iff (rst) cost <= tokens);
  a_sweep_idle :
  assert property (@(posedge clk) disable iff (rst) sweep |-> cost == '0 && pending == '0);
  a_overflow :
  assert property (@(posedge clk) disable iff (rst) !overflow);

  // invariants of the risk_wb_prove induction
  a_tokens :
  assert property (@(posedge clk) disable iff (rst)
      tokens >= TOKEN_W'(2) && tokens <= TOKEN_W'(TOKENS));
  a_waiting :
  assert property (@(posedge clk) disable iff (rst)
      int'(waiting[0]) + int'(waiting[1]) + int'(tokens) <= TOKENS + 2);
  a_behind :
  assert property (@(posedge clk) disable iff (rst) 2 * int'(behind) + int'(tokens) <= TOKENS + 3);
  a_occupied :
  assert property (@(posedge clk) disable iff (rst) int'(occupied) <= WB_DEPTH - 1);

endmodule
