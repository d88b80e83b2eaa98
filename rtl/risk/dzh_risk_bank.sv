module dzh_risk_bank
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
#(
    parameter int BANK = 0,
    parameter int WB_DEPTH = 8
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           sweep,
    input  logic             [  ROW_W-1:0] sweep_row,
    input  logic                           rd_en,
    input  logic             [  ROW_W-1:0] rd_row,
    output risk_instr_t                    rd_state,
    input  logic             [INSTR_W-1:0] lookup_instr,
    output logic                           lookup_hit,
    output risk_instr_t                    lookup_state,
    input  risk_commit_bus_t               commit,
    output logic                           overflow
);

  // write buffer, an entry lives while a copy still lacks it
  logic        [WB_DEPTH-1:0][        1:0] pending;
  logic        [WB_DEPTH-1:0][INSTR_W-1:0] entry_instr;
  risk_instr_t [WB_DEPTH-1:0]              entry_state;
  logic        [WB_DEPTH-1:0]              in_use;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      in_use[e] = |pending[e];
    end
  end

  // entry taken by each commit in trigger order, on control bits only. The choice ignores
  // this cycle's drain to keep the prefetch read request off the path, so a drained entry is
  // free again one cycle later.
  logic [WB_DEPTH-1:0][         1:0] written;
  logic [WB_DEPTH-1:0]               busy;
  logic [WB_DEPTH-1:0][ INSTR_W-1:0] instr_next;
  logic [ COMMITS-1:0][WB_DEPTH-1:0] take;
  logic [WB_DEPTH-1:0]               taken;
  logic                              full_hit;

  always_comb begin
    busy = in_use;
    instr_next = entry_instr;
    take = '0;
    full_hit = 1'b0;
    for (int c = 0; c < COMMITS; c++) begin
      if (commit[c].valid && int'(commit[c].instr[1:0]) == BANK) begin
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (take[c] == '0 && busy[e] && instr_next[e] == commit[c].instr) begin
            take[c][e] = 1'b1;
          end
        end
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (take[c] == '0 && !busy[e]) begin
            take[c][e] = 1'b1;
            instr_next[e] = commit[c].instr;
          end
        end
        busy = busy | take[c];
        if (take[c] == '0) begin
          full_hit = 1'b1;
        end
      end
    end
    taken = '0;
    for (int c = 0; c < COMMITS; c++) begin
      taken = taken | take[c];
    end
  end

  // one state mux per entry, the youngest commit that took it wins
  risk_instr_t [WB_DEPTH-1:0] state_next;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      state_next[e] = entry_state[e];
      for (int c = 0; c < COMMITS; c++) begin
        if (take[c][e]) begin
          state_next[e] = commit[c].state;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int e = 0; e < WB_DEPTH; e++) begin
        pending[e] <= taken[e] ? 2'b11 : pending[e] & ~written[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_instr <= instr_next;
    entry_state <= state_next;
  end

  assign overflow = full_hit;

  // lookup for the prefetch read of the previous cycle
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_state = entry_state[0];
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (in_use[e] && entry_instr[e] == lookup_instr) begin
        lookup_hit   = 1'b1;
        lookup_state = entry_state[e];
      end
    end
  end

  // two copies
  logic [WB_DEPTH-1:0][ROW_W-1:0] entry_row;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      entry_row[e] = ROW_W'(entry_instr[e] >> 2);
    end
  end

  dzh_copy_pair #(
      .ENTRIES(WB_DEPTH),
      .ROWS   (BANK_ROWS),
      .WIDTH  ($bits(risk_instr_t))
  ) u_copies (
      .clk       (clk),
      .rst       (rst),
      .pending   (pending),
      .entry_row (entry_row),
      .entry_data(entry_state),
      .written   (written),
      .read_en   (rd_en),
      .read_row  (rd_row),
      .read_data (rd_state),
      .sweep_en  (sweep),
      .sweep_row (sweep_row)
  );

endmodule
