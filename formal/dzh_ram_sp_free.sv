// Stands in for dzh_ram_sp in proofs that depend only on control. Read data is free in every
// cycle, which covers whatever the RAM could hold.
module dzh_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
