module dzh_pcs_rx_regs
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                    clk,
    input  logic                    rst,
           dzh_csr_if.target        csr,
    input  dzh_link_t               link,
    input  logic             [ 2:0] errored,
    input  logic             [ 4:0] deleted,
    input  logic             [ 1:0] lock_lost,
    input  logic                    empty,
    output logic                    rate_25g,
    output logic             [ 6:0] lock_good,
    output logic             [ 4:0] lock_bad,
    output logic             [19:0] ber_window,
    output logic             [ 7:0] ber_limit,
    output logic             [ 3:0] fault_count,
    output logic             [ 7:0] fault_window
);

  localparam logic [CSR_AW-1:0] BASE = port_addr(8'(PORT), PCS_RX_BLOCK);

  logic [      31:0] errored_count;
  logic [      31:0] deleted_count;
  logic [      31:0] empty_count;
  logic [      31:0] lock_lost_count;
  logic [       2:0] errored_q;
  logic [       4:0] deleted_q;
  logic              empty_q;
  logic [       1:0] lock_lost_q;
  logic              own;
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;
  logic [CSR_DW-1:0] status;

  assign own = csr.req.valid && csr.req.addr[CSR_AW-1:6] == BASE[CSR_AW-1:6];

  // writes
  always_ff @(posedge clk) begin
    if (rst) begin
      rate_25g <= PCS_RX_CTRL_RESET[PCS_RX_CTRL_RATE_LSB];
      lock_good <= PCS_RX_LOCK_RESET[PCS_RX_LOCK_GOOD_LSB+:PCS_RX_LOCK_GOOD_W];
      lock_bad <= PCS_RX_LOCK_RESET[PCS_RX_LOCK_BAD_LSB+:PCS_RX_LOCK_BAD_W];
      ber_window   <= PCS_RX_BER_WINDOW_RESET[PCS_RX_BER_WINDOW_CYCLES_LSB+:PCS_RX_BER_WINDOW_CYCLES_W];
      ber_limit <= PCS_RX_BER_LIMIT_RESET[PCS_RX_BER_LIMIT_COUNT_LSB+:PCS_RX_BER_LIMIT_COUNT_W];
      fault_count <= PCS_RX_FAULT_RESET[PCS_RX_FAULT_COUNT_LSB+:PCS_RX_FAULT_COUNT_W];
      fault_window <= PCS_RX_FAULT_RESET[PCS_RX_FAULT_WINDOW_LSB+:PCS_RX_FAULT_WINDOW_W];
    end else if (own && csr.req.write) begin
      case (csr.req.addr[5:0])
        PCS_RX_CTRL[5:0]: rate_25g <= csr.req.wdata[PCS_RX_CTRL_RATE_LSB];
        PCS_RX_LOCK[5:0]: begin
          lock_good <= csr.req.wdata[PCS_RX_LOCK_GOOD_LSB+:PCS_RX_LOCK_GOOD_W];
          lock_bad  <= csr.req.wdata[PCS_RX_LOCK_BAD_LSB+:PCS_RX_LOCK_BAD_W];
        end
        PCS_RX_BER_WINDOW[5:0]:
        ber_window <= csr.req.wdata[PCS_RX_BER_WINDOW_CYCLES_LSB+:PCS_RX_BER_WINDOW_CYCLES_W];
        PCS_RX_BER_LIMIT[5:0]:
        ber_limit <= csr.req.wdata[PCS_RX_BER_LIMIT_COUNT_LSB+:PCS_RX_BER_LIMIT_COUNT_W];
        PCS_RX_FAULT[5:0]: begin
          fault_count  <= csr.req.wdata[PCS_RX_FAULT_COUNT_LSB+:PCS_RX_FAULT_COUNT_W];
          fault_window <= csr.req.wdata[PCS_RX_FAULT_WINDOW_LSB+:PCS_RX_FAULT_WINDOW_W];
        end
        default: ;
      endcase
    end
  end

  // counters, one cycle behind the reader to keep the adds out of its path
  always_ff @(posedge clk) begin
    if (rst) begin
      errored_q       <= '0;
      deleted_q       <= '0;
      empty_q         <= 1'b0;
      lock_lost_q     <= '0;
      errored_count   <= '0;
      deleted_count   <= '0;
      empty_count     <= '0;
      lock_lost_count <= '0;
    end else begin
      errored_q       <= errored;
      deleted_q       <= deleted;
      empty_q         <= empty;
      lock_lost_q     <= lock_lost;
      errored_count   <= errored_count + 32'(errored_q);
      deleted_count   <= deleted_count + 32'(deleted_q);
      empty_count     <= empty_count + 32'(empty_q);
      lock_lost_count <= lock_lost_count + 32'(lock_lost_q);
    end
  end

  always_comb begin
    status = '0;
    status[PCS_RX_STATUS_BLOCK_LOCK_LSB] = link.block_lock;
    status[PCS_RX_STATUS_HI_BER_LSB] = link.hi_ber;
    status[PCS_RX_STATUS_LOCAL_FAULT_LSB] = link.local_fault;
    status[PCS_RX_STATUS_REMOTE_FAULT_LSB] = link.remote_fault;
    status[PCS_RX_STATUS_LINK_UP_LSB] = link.link_up;
    status[PCS_RX_STATUS_IN_RESET_LSB] = link.in_reset;
  end

  // reads, two cycles after the request
  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_PCS_RX+PORT])
  );

  always_comb begin
    read_value = '0;
    if (read_addr[CSR_AW-1:6] == BASE[CSR_AW-1:6]) begin
      case (read_addr[5:0])
        PCS_RX_CTRL[5:0]: read_value[PCS_RX_CTRL_RATE_LSB] = rate_25g;
        PCS_RX_LOCK[5:0]: begin
          read_value[PCS_RX_LOCK_GOOD_LSB+:PCS_RX_LOCK_GOOD_W] = lock_good;
          read_value[PCS_RX_LOCK_BAD_LSB+:PCS_RX_LOCK_BAD_W]   = lock_bad;
        end
        PCS_RX_BER_WINDOW[5:0]:
        read_value[PCS_RX_BER_WINDOW_CYCLES_LSB+:PCS_RX_BER_WINDOW_CYCLES_W] = ber_window;
        PCS_RX_BER_LIMIT[5:0]:
        read_value[PCS_RX_BER_LIMIT_COUNT_LSB+:PCS_RX_BER_LIMIT_COUNT_W] = ber_limit;
        PCS_RX_FAULT[5:0]: begin
          read_value[PCS_RX_FAULT_COUNT_LSB+:PCS_RX_FAULT_COUNT_W]   = fault_count;
          read_value[PCS_RX_FAULT_WINDOW_LSB+:PCS_RX_FAULT_WINDOW_W] = fault_window;
        end
        PCS_RX_STATUS[5:0]: read_value = status;
        PCS_RX_ERRORED_BLOCKS[5:0]: read_value = errored_count;
        PCS_RX_FIFO_DELETED[5:0]: read_value = deleted_count;
        PCS_RX_FIFO_EMPTY[5:0]: read_value = empty_count;
        PCS_RX_LOCK_LOSSES[5:0]: read_value = lock_lost_count;
        default: ;
      endcase
    end
  end

endmodule
