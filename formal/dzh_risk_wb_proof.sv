module dzh_risk_wb_proof
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
#(
    parameter int TOKENS   = 8,
    parameter int WB_DEPTH = 8,
    parameter int KEPT_W   = 6
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           sweep,
    input logic             [  ROW_W-1:0] sweep_row,
    input logic                           rd_en,
    input logic             [  ROW_W-1:0] rd_row,
    input logic             [INSTR_W-1:0] lookup_instr,
    input risk_commit_bus_t               commit
);

  localparam int BANK = 0;
  localparam int TOKEN_W = 5;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  logic overflow;

  dzh_risk_bank #(
      .BANK    (BANK),
      .WB_DEPTH(WB_DEPTH)
  ) u_bank (
      .clk         (clk),
      .rst         (rst),
      .sweep       (sweep),
      .sweep_row   (sweep_row),
      .rd_en       (rd_en),
      .rd_row      (rd_row),
      .rd_state    (),
      .lookup_instr(lookup_instr),
      .lookup_hit  (),
      .lookup_state(),
      .commit      (commit),
      .overflow    (overflow)
  );

  // load contract, two copy writes per cycle, a commit costs two and a read one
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
    if (refilled > TOKEN_W'(TOKENS)) begin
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

  // Instruments are limited to 2^(KEPT_W-2) per bank, twice the buffer depth, to keep the proof
  // small. The buffer compares whole indices, so only the number of distinct ones matters.
  always_comb begin
    for (int c = 0; c < COMMITS; c++) begin
      assume (commit[c].instr[INSTR_W-1:KEPT_W] == '0);
    end
  end

  // the sweep runs only before the first read or commit
  logic busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
    end else if (cost != 0) begin
      busy <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      assume (cost <= tokens);
      assume (!sweep || cost == 0);
      if (busy) begin
        assume (!sweep);
      end
    end
  end

  // Invariants over the writes each copy still lacks and the entries in use. Together they are
  // inductive: a copy not read writes one entry per cycle, a read goes to the copy with fewer
  // writes waiting, and the bucket refills by two, so waiting writes and tokens trade one for one.
  localparam int COUNT_W = $clog2(WB_DEPTH + 1) + 1;

  logic [COUNT_W-1:0] waiting  [2];
  logic [COUNT_W-1:0] occupied;
  logic [COUNT_W-1:0] behind;

  always_comb begin
    waiting[0] = '0;
    waiting[1] = '0;
    occupied   = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      waiting[0] += COUNT_W'(u_bank.pending[e][0]);
      waiting[1] += COUNT_W'(u_bank.pending[e][1]);
      occupied += COUNT_W'(|u_bank.pending[e]);
    end
    behind = waiting[0] > waiting[1] ? waiting[0] : waiting[1];
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (!overflow);
      assert (tokens >= TOKEN_W'(2) && tokens <= TOKEN_W'(TOKENS));
      assert (busy || u_bank.pending == '0);
      assert (int'(waiting[0]) + int'(waiting[1]) + int'(tokens) <= TOKENS + 2);
      assert (2 * int'(behind) + int'(tokens) <= TOKENS + 3);
      assert (int'(occupied) <= WB_DEPTH - 1);
    end
  end

endmodule
