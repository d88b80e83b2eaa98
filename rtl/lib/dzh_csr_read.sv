module dzh_csr_read
  import dzh_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  dzh_csr_req_t              req,
    output logic         [CSR_AW-1:0] read_addr,
    input  logic         [CSR_DW-1:0] read_value,
    output logic         [CSR_DW-1:0] rdata
);

  logic read_valid;

  // request stage, decoded by the unit from read_addr
  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
      read_addr  <= '0;
    end else begin
      read_valid <= req.valid && !req.write;
      read_addr  <= req.addr;
    end
  end

  // data stage, zero when no read is in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      rdata <= '0;
    end else begin
      rdata <= read_valid ? read_value : '0;
    end
  end

endmodule
