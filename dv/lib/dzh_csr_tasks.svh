  // host register access, read data CSR_READ_LAT cycles after the request

  // Requests go through the clocking block. Verilator 5.052 commits the nonblocking assignments
  // of an inlined task in source order rather than in the order they ran, so with a plain
  // assignment the clear of one csr_write beat the request of the next call from the same line.
  // The tasks wait on posedge clk, because the clocking event fires after the processes woken by
  // that edge, and @ on it from such a process returns in the same time step.
  dzh_csr_req_t csr_drive;

  assign csr.req = csr_drive;

  clocking csr_cb @(posedge clk);
    output csr_drive;
  endclocking

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(csr.req.valid)
  );

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data);
    if (clk !== 1'b1) @(posedge clk);
    csr_cb.csr_drive <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    u_csr_monitor.issue();
    @(posedge clk);
    csr_cb.csr_drive <= '0;
  endtask

  task automatic csr_read(input int target, input logic [15:0] addr, output logic [31:0] data);
    if (clk !== 1'b1) @(posedge clk);
    csr_cb.csr_drive <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    u_csr_monitor.issue();
    @(posedge clk);
    csr_cb.csr_drive <= '0;
    @(negedge clk);
    if (csr.rdata[target] !== '0) fail($sformatf("read of %h answered a cycle early", addr));
    @(negedge clk);
    data = csr.rdata[target];
    @(posedge clk);
  endtask
