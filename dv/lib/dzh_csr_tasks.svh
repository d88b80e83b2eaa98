  // host register access, read data CSR_READ_LAT cycles after the request
  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data);
    csr.req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    @(posedge clk);
    csr.req <= '0;
  endtask

  task automatic csr_read(input int target, input logic [15:0] addr, output logic [31:0] data);
    csr.req <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    @(posedge clk);
    csr.req <= '0;
    @(posedge clk);
    if (csr.rdata[target] !== '0) fail($sformatf("read of %h answered a cycle early", addr));
    @(posedge clk);
    data = csr.rdata[target];
  endtask
