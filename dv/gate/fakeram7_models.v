// The platform models of the fakeram macros are black boxes or drive X while
// ce_in is low, so these models hold rd_out as dzh_ram_sp expects. A write
// returns the old word.
module dzh_fakeram_model #(
    parameter int WORDS = 256,
    parameter int WIDTH = 32
) (
    output reg  [        WIDTH-1:0] rd_out,
    input  wire [$clog2(WORDS)-1:0] addr_in,
    input  wire                     we_in,
    input  wire [        WIDTH-1:0] wd_in,
    input  wire                     clk,
    input  wire                     ce_in
);

  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  dzh_fakeram_model #(
      .WORDS(2048),
      .WIDTH(39)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  dzh_fakeram_model #(
      .WORDS(256),
      .WIDTH(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  dzh_fakeram_model #(
      .WORDS(256),
      .WIDTH(32)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_64x256 (
    output wire [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  dzh_fakeram_model #(
      .WORDS(64),
      .WIDTH(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
