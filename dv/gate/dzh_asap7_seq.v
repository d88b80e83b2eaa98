// The ASAP7 sequential models are built from user-defined primitives, which are
// not accepted by Verilator, so the flops that synthesis uses are modelled here.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
