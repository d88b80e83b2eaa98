// Stands in for dzh_risk_bank in proofs that do not depend on instrument state. Every output is
// free in every cycle, which covers whatever the bank could return.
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

  (* anyseq *) risk_instr_t free_rd_state;
  (* anyseq *) logic free_lookup_hit;
  (* anyseq *) risk_instr_t free_lookup_state;
  (* anyseq *) logic free_overflow;

  assign rd_state     = free_rd_state;
  assign lookup_hit   = free_lookup_hit;
  assign lookup_state = free_lookup_state;
  assign overflow     = free_overflow;

endmodule
