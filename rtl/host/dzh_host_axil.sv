module dzh_host_axil
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic         [CSR_AW-1:2] s_axil_awaddr,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic         [CSR_DW-1:0] s_axil_wdata,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic         [       1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic         [CSR_AW-1:2] s_axil_araddr,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic         [CSR_DW-1:0] s_axil_rdata,
    output logic         [       1:0] s_axil_rresp,
    output dzh_csr_req_t              req,
    input  logic         [CSR_DW-1:0] bus_rdata,
    input  logic         [CSR_DW-1:0] local_rdata
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int READ_STAGES = CSR_READ_LAT;

  // host block offsets that accept a write
  function automatic logic write_refused(logic [CSR_AW-1:0] addr);
    logic writable;
    writable = addr == HOST_SCRATCH || addr == HOST_TBL_CMD || addr == HOST_TBL_TIMEOUT ||
        (addr >= HOST_TBL_DATA0 && addr <= HOST_TBL_DATA7);
    return addr < HOST_BLOCK + 16'h0100 && !writable;
  endfunction

  logic                           aw_full;
  logic         [     CSR_AW-1:0] aw_addr;
  logic                           w_full;
  logic         [     CSR_DW-1:0] w_data;
  logic                           b_pending;
  logic                           ar_full;
  logic         [     CSR_AW-1:0] ar_addr;
  logic                           r_issued;
  logic                           r_pending;
  dzh_csr_req_t                   request;
  logic         [     CSR_DW-1:0] r_data;

  logic                           aw_fire;
  logic                           w_fire;
  logic                           b_fire;
  logic                           ar_fire;
  logic                           r_fire;
  logic                           issue_write;
  logic                           issue_read;

  logic         [READ_STAGES-1:0] read_stage;

  assign s_axil_awready = !rst && !aw_full;
  assign s_axil_wready = !rst && !w_full;
  assign s_axil_arready = !rst && !ar_full;
  assign s_axil_bvalid = !rst && b_pending;
  assign s_axil_rvalid = !rst && r_pending;
  assign s_axil_rdata = r_data;
  assign s_axil_rresp = RESP_OKAY;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  // writes win the issue slot
  assign issue_write = aw_full && w_full && !b_pending;
  assign issue_read = ar_full && !r_issued && !issue_write;

  // write channel
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_full   <= 1'b0;
      w_full    <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full <= 1'b1;
      end else if (b_fire) begin
        aw_full <= 1'b0;
      end
      if (w_fire) begin
        w_full <= 1'b1;
      end else if (b_fire) begin
        w_full <= 1'b0;
      end
      if (issue_write) begin
        b_pending <= 1'b1;
      end else if (b_fire) begin
        b_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr <= {s_axil_awaddr, 2'b00};
    end
    if (w_fire) begin
      w_data <= s_axil_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      s_axil_bresp <= RESP_OKAY;
    end else if (issue_write) begin
      s_axil_bresp <= write_refused(aw_addr) ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // read channel
  always_ff @(posedge clk) begin
    if (rst) begin
      ar_full   <= 1'b0;
      r_issued  <= 1'b0;
      r_pending <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_full <= 1'b1;
      end else if (r_fire) begin
        ar_full <= 1'b0;
      end
      if (issue_read) begin
        r_issued <= 1'b1;
      end else if (r_fire) begin
        r_issued <= 1'b0;
      end
      if (read_stage[READ_STAGES-1]) begin
        r_pending <= 1'b1;
      end else if (r_fire) begin
        r_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_addr <= {s_axil_araddr, 2'b00};
    end
    if (read_stage[READ_STAGES-1]) begin
      r_data <= bus_rdata | local_rdata;
    end
  end

  // csr request
  always_ff @(posedge clk) begin
    if (rst) begin
      request.valid <= 1'b0;
    end else begin
      request.valid <= (issue_write && !write_refused(aw_addr)) || issue_read;
    end
  end

  always_ff @(posedge clk) begin
    request.write <= issue_write;
    request.addr  <= issue_write ? aw_addr : ar_addr;
    request.wdata <= w_data;
  end

  always_comb begin
    req = request;
    req.valid = request.valid && !rst;
  end

  // read data alignment with the targets
  always_ff @(posedge clk) begin
    if (rst) begin
      read_stage <= '0;
    end else begin
      read_stage <= {read_stage[READ_STAGES-2:0], req.valid && !req.write};
    end
  end

endmodule
