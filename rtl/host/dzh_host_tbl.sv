module dzh_host_tbl
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  dzh_csr_req_t                req,
    input  logic           [CSR_AW-1:0] read_addr,
    output logic           [CSR_DW-1:0] rdata,
           dzh_tbl_if.host              tbl
);

  localparam int WORDS = TBL_DW / CSR_DW;
  localparam int TIMEOUT_W = HOST_TBL_TIMEOUT_CYCLES_W;
  localparam int SAT_W = HOST_TBL_STATUS_DROPPED_W;
  localparam logic [SAT_W-1:0] SAT_MAX = '1;

  logic [    WORDS-1:0][CSR_DW-1:0] staging;
  logic                             busy;
  logic                             error;
  logic [    SAT_W-1:0]             dropped;
  logic [    SAT_W-1:0]             timeouts;
  logic [TIMEOUT_W-1:0]             timeout;
  logic [TIMEOUT_W-1:0]             wait_count;
  logic                             request;
  logic                             cmd_write;
  logic [ TBL_ID_W-1:0]             cmd_table;
  logic [TBL_IDX_W-1:0]             cmd_index;

  logic                             csr_write;
  logic                             cmd_fire;
  logic                             any_ack;
  logic [   TBL_DW-1:0]             ack_rdata;
  logic                             expired;
  logic [    WORDS-1:0]             staging_hit;
  logic [    WORDS-1:0]             staging_read;

  assign csr_write = req.valid && req.write;
  assign cmd_fire  = csr_write && req.addr == HOST_TBL_CMD;
  assign expired   = busy && !any_ack && wait_count == timeout;

  for (genvar w = 0; w < WORDS; w++) begin : g_hit
    assign staging_hit[w]  = req.addr == HOST_TBL_DATA0 + 16'(unsigned'(4 * w));
    assign staging_read[w] = read_addr == HOST_TBL_DATA0 + 16'(unsigned'(4 * w));
  end

  // responses of the acking targets
  always_comb begin
    any_ack   = 1'b0;
    ack_rdata = '0;
    for (int t = 0; t < TBL_TARGETS; t++) begin
      any_ack = any_ack | tbl.rsp[t].ack;
      if (tbl.rsp[t].ack) begin
        ack_rdata = ack_rdata | tbl.rsp[t].rdata;
      end
    end
  end

  // engine state
  always_ff @(posedge clk) begin
    if (rst) begin
      busy     <= 1'b0;
      error    <= 1'b0;
      request  <= 1'b0;
      dropped  <= '0;
      timeouts <= '0;
      timeout  <= TIMEOUT_W'(HOST_TBL_TIMEOUT_RESET);
    end else begin
      request <= cmd_fire && !busy;

      if (cmd_fire && busy) begin
        dropped <= dropped + SAT_W'(dropped != SAT_MAX);
      end

      if (cmd_fire && !busy) begin
        busy  <= 1'b1;
        error <= 1'b0;
      end else if (busy && any_ack) begin
        busy <= 1'b0;
      end else if (expired) begin
        busy     <= 1'b0;
        error    <= 1'b1;
        timeouts <= timeouts + SAT_W'(timeouts != SAT_MAX);
      end

      if (csr_write && req.addr == HOST_TBL_TIMEOUT) begin
        timeout <= req.wdata[HOST_TBL_TIMEOUT_CYCLES_LSB+:TIMEOUT_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire && !busy) begin
      cmd_write  <= req.wdata[HOST_TBL_CMD_WRITE_LSB];
      cmd_table  <= req.wdata[HOST_TBL_CMD_TABLE_LSB+:TBL_ID_W];
      cmd_index  <= req.wdata[HOST_TBL_CMD_INDEX_LSB+:TBL_IDX_W];
      wait_count <= '0;
    end else if (busy) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // staging registers, read data wins over a host write in the same cycle
  for (genvar w = 0; w < WORDS; w++) begin : g_staging
    always_ff @(posedge clk) begin
      if (rst) begin
        staging[w] <= '0;
      end else if (busy && any_ack && !cmd_write) begin
        staging[w] <= ack_rdata[w*CSR_DW+:CSR_DW];
      end else if (csr_write && staging_hit[w]) begin
        staging[w] <= req.wdata;
      end
    end
  end

  assign tbl.req.valid = request && !rst;
  assign tbl.req.write = cmd_write;
  assign tbl.req.table_id = cmd_table;
  assign tbl.req.index = cmd_index;
  assign tbl.req.wdata = TBL_DW'(staging);

  // register read
  always_comb begin
    rdata = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (staging_read[w]) begin
        rdata = staging[w];
      end
    end
    if (read_addr == HOST_TBL_STATUS) begin
      rdata[HOST_TBL_STATUS_BUSY_LSB] = busy;
      rdata[HOST_TBL_STATUS_ERROR_LSB] = error;
      rdata[HOST_TBL_STATUS_DROPPED_LSB+:SAT_W] = dropped;
      rdata[HOST_TBL_STATUS_TIMEOUTS_LSB+:SAT_W] = timeouts;
    end
    if (read_addr == HOST_TBL_TIMEOUT) begin
      rdata[HOST_TBL_TIMEOUT_CYCLES_LSB+:TIMEOUT_W] = timeout;
    end
  end

endmodule
