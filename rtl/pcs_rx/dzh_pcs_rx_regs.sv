module dzh_pcs_rx_regs
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_pcs_rx_pkg::fec_event_t;
  import dzh_fec_pkg::SPACING_W;
  import dzh_fec_pkg::SER_W;
#(
    parameter int PORT = 0
) (
    input  logic                             clk,
    input  logic                             rst,
           dzh_csr_if.target                 csr,
    input  dzh_link_t                        link,
    input  logic             [          2:0] errored,
    input  logic             [          4:0] deleted,
    input  logic             [          1:0] lock_lost,
    input  logic                             empty,
    input  logic             [          1:0] fec_status,
    input  fec_event_t       [          1:0] fec_taken,
    output logic                             rate_25g,
    output logic             [          6:0] lock_good,
    output logic             [          4:0] lock_bad,
    output logic             [         19:0] ber_window,
    output logic             [          7:0] ber_limit,
    output logic             [          3:0] fault_count,
    output logic             [          7:0] fault_window,
    output logic                             fec,
    output logic             [SPACING_W-1:0] spacing,
    output logic             [    SER_W-1:0] ser_window,
    output logic             [    SER_W-1:0] ser_limit
);

  localparam logic [CSR_AW-1:0] BASE = port_addr(8'(PORT), PCS_RX_BLOCK);
  localparam logic [CSR_AW-1:0] FEC_BASE = fec_port_addr(8'(PORT), FEC_BLOCK);

  logic       [      31:0] errored_count;
  logic       [      31:0] deleted_count;
  logic       [      31:0] empty_count;
  logic       [      31:0] lock_lost_count;
  logic       [       2:0] errored_q;
  logic       [       4:0] deleted_q;
  logic                    empty_q;
  logic       [       1:0] lock_lost_q;
  logic                    own;
  logic                    own_fec;
  fec_event_t [       1:0] fec_taken_q;
  logic       [      31:0] codeword_count;
  logic       [      31:0] corrected_count;
  logic       [      31:0] symbol_count;
  logic       [      31:0] uncorrectable_count;
  logic       [      31:0] align_lost_count;
  logic       [      31:0] marker_error_count;
  logic                    correct_bypass;
  logic       [CSR_DW-1:0] fec_status_value;
  logic       [CSR_AW-1:0] read_addr;
  logic       [CSR_DW-1:0] read_value;
  logic       [CSR_DW-1:0] status;

  assign own = csr.req.valid && csr.req.addr[CSR_AW-1:6] == BASE[CSR_AW-1:6];
  assign own_fec = csr.req.valid && csr.req.addr[CSR_AW-1:6] == FEC_BASE[CSR_AW-1:6];

  // writes
  always_ff @(posedge clk) begin
    if (rst) begin
      rate_25g <= PCS_RX_CTRL_RESET[PCS_RX_CTRL_RATE_LSB];
      fec <= PCS_RX_CTRL_RESET[PCS_RX_CTRL_FEC_LSB];
      lock_good <= PCS_RX_LOCK_RESET[PCS_RX_LOCK_GOOD_LSB+:PCS_RX_LOCK_GOOD_W];
      lock_bad <= PCS_RX_LOCK_RESET[PCS_RX_LOCK_BAD_LSB+:PCS_RX_LOCK_BAD_W];
      ber_window   <= PCS_RX_BER_WINDOW_RESET[PCS_RX_BER_WINDOW_CYCLES_LSB+:PCS_RX_BER_WINDOW_CYCLES_W];
      ber_limit <= PCS_RX_BER_LIMIT_RESET[PCS_RX_BER_LIMIT_COUNT_LSB+:PCS_RX_BER_LIMIT_COUNT_W];
      fault_count <= PCS_RX_FAULT_RESET[PCS_RX_FAULT_COUNT_LSB+:PCS_RX_FAULT_COUNT_W];
      fault_window <= PCS_RX_FAULT_RESET[PCS_RX_FAULT_WINDOW_LSB+:PCS_RX_FAULT_WINDOW_W];
    end else if (own && csr.req.write) begin
      case (csr.req.addr[5:0])
        PCS_RX_CTRL[5:0]: begin
          rate_25g <= csr.req.wdata[PCS_RX_CTRL_RATE_LSB];
          fec      <= csr.req.wdata[PCS_RX_CTRL_FEC_LSB];
        end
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

  always_ff @(posedge clk) begin
    if (rst) begin
      spacing    <= FEC_SPACING_RESET[FEC_SPACING_CODEWORDS_LSB+:FEC_SPACING_CODEWORDS_W];
      ser_window <= FEC_SER_RESET[FEC_SER_WINDOW_LSB+:FEC_SER_WINDOW_W];
      ser_limit  <= FEC_SER_RESET[FEC_SER_LIMIT_LSB+:FEC_SER_LIMIT_W];
      correct_bypass <= FEC_CORRECT_RESET[FEC_CORRECT_BYPASS_LSB];
    end else if (own_fec && csr.req.write) begin
      case (csr.req.addr[5:0])
        FEC_SPACING[5:0]:
        spacing <= csr.req.wdata[FEC_SPACING_CODEWORDS_LSB+:FEC_SPACING_CODEWORDS_W];
        FEC_SER[5:0]: begin
          ser_window <= csr.req.wdata[FEC_SER_WINDOW_LSB+:FEC_SER_WINDOW_W];
          ser_limit  <= csr.req.wdata[FEC_SER_LIMIT_LSB+:FEC_SER_LIMIT_W];
        end
        // the reader has no rewind yet, so the bit is only held
        FEC_CORRECT[5:0]: correct_bypass <= csr.req.wdata[FEC_CORRECT_BYPASS_LSB];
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

  // the small build has no RS-FEC, so its counters stay zero
  always_ff @(posedge clk) begin
    if (rst || !HAS_25G) begin
      fec_taken_q         <= '0;
      codeword_count      <= '0;
      corrected_count     <= '0;
      symbol_count        <= '0;
      uncorrectable_count <= '0;
      align_lost_count    <= '0;
      marker_error_count  <= '0;
    end else begin
      fec_taken_q <= fec_taken;
      codeword_count <= codeword_count + 32'(fec_taken_q[0].codeword)
          + 32'(fec_taken_q[1].codeword);
      corrected_count <= corrected_count + 32'(fec_taken_q[0].corrected)
          + 32'(fec_taken_q[1].corrected);
      symbol_count <= symbol_count + 32'(fec_taken_q[0].symbols) + 32'(fec_taken_q[1].symbols);
      uncorrectable_count <= uncorrectable_count + 32'(fec_taken_q[0].uncorrectable)
          + 32'(fec_taken_q[1].uncorrectable);
      align_lost_count <= align_lost_count + 32'(fec_taken_q[0].align_lost)
          + 32'(fec_taken_q[1].align_lost);
      marker_error_count <= marker_error_count + 32'(fec_taken_q[0].marker_error)
          + 32'(fec_taken_q[1].marker_error);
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

  always_comb begin
    fec_status_value = '0;
    fec_status_value[FEC_STATUS_ALIGN_LOCK_LSB] = HAS_25G && fec_status[0];
    fec_status_value[FEC_STATUS_HI_SER_LSB] = HAS_25G && fec_status[1];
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
        PCS_RX_CTRL[5:0]: begin
          read_value[PCS_RX_CTRL_RATE_LSB] = rate_25g;
          read_value[PCS_RX_CTRL_FEC_LSB]  = fec;
        end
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
    if (read_addr[CSR_AW-1:6] == FEC_BASE[CSR_AW-1:6]) begin
      case (read_addr[5:0])
        FEC_STATUS[5:0]: read_value = fec_status_value;
        FEC_SPACING[5:0]: read_value[FEC_SPACING_CODEWORDS_LSB+:FEC_SPACING_CODEWORDS_W] = spacing;
        FEC_SER[5:0]: begin
          read_value[FEC_SER_WINDOW_LSB+:FEC_SER_WINDOW_W] = ser_window;
          read_value[FEC_SER_LIMIT_LSB+:FEC_SER_LIMIT_W]   = ser_limit;
        end
        FEC_CORRECT[5:0]: read_value[FEC_CORRECT_BYPASS_LSB] = correct_bypass;
        FEC_CODEWORDS[5:0]: read_value = codeword_count;
        FEC_CORRECTED[5:0]: read_value = corrected_count;
        FEC_CORRECTED_SYMBOLS[5:0]: read_value = symbol_count;
        FEC_UNCORRECTABLE[5:0]: read_value = uncorrectable_count;
        FEC_ALIGN_LOSSES[5:0]: read_value = align_lost_count;
        FEC_MARKER_ERRORS[5:0]: read_value = marker_error_count;
        default: ;
      endcase
    end
  end

endmodule
