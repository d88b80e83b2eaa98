module dzh_ts
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
(
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_ts_if.ts      ts
);

  // registers
  logic [ 7:0] incr_ns;
  logic [31:0] incr_frac;
  logic [31:0] load_lo;
  logic [31:0] load_hi;
  logic [31:0] load_frac;
  logic [31:0] rx_corr;
  logic        cmd_set;
  logic        cmd_adjust;

  logic        wr;
  logic        rd;
  assign wr = csr.req.valid && csr.req.write;
  assign rd = csr.req.valid && !csr.req.write;

  always_ff @(posedge clk) begin
    if (rst) begin
      incr_ns   <= TS_INCR_NS_RESET[7:0];
      incr_frac <= TS_INCR_FRAC_RESET;
      load_lo   <= '0;
      load_hi   <= '0;
      load_frac <= '0;
      rx_corr   <= '0;
    end else if (wr) begin
      case (csr.req.addr)
        TS_INCR_NS:   incr_ns <= csr.req.wdata[7:0];
        TS_INCR_FRAC: incr_frac <= csr.req.wdata;
        TS_LOAD_LO:   load_lo <= csr.req.wdata;
        TS_LOAD_HI:   load_hi <= csr.req.wdata;
        TS_LOAD_FRAC: load_frac <= csr.req.wdata;
        TS_RX_CORR:   rx_corr <= csr.req.wdata;
        default:      ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_set    <= 1'b0;
      cmd_adjust <= 1'b0;
    end else begin
      cmd_set    <= wr && csr.req.addr == TS_CMD && csr.req.wdata[TS_CMD_SET_LSB];
      cmd_adjust <= wr && csr.req.addr == TS_CMD && csr.req.wdata[TS_CMD_ADJUST_LSB];
    end
  end

  // time counter
  // The carry out of the low nanosecond word is applied to the high word one
  // cycle later, so no stage holds a 64-bit carry chain. The time is
  // {time_hi + carry_lo, time_lo} at every cycle.
  logic [31:0] time_frac;
  logic [31:0] time_lo;
  logic [31:0] time_hi;
  logic [ 1:0] carry_lo;
  logic [32:0] frac_sum;
  logic [33:0] lo_sum;
  logic [31:0] adjust_lo;
  logic [31:0] adjust_hi;

  assign frac_sum  = {1'b0, time_frac} + {1'b0, incr_frac};
  assign adjust_lo = cmd_adjust ? load_lo : '0;
  assign adjust_hi = cmd_adjust ? load_hi : '0;
  assign lo_sum    = {2'b0, time_lo} + {26'b0, incr_ns} + {33'b0, frac_sum[32]} + {2'b0, adjust_lo};

  always_ff @(posedge clk) begin
    if (rst) begin
      time_frac <= '0;
      time_lo   <= '0;
      time_hi   <= '0;
      carry_lo  <= '0;
    end else if (cmd_set) begin
      time_frac <= load_frac;
      time_lo   <= load_lo;
      time_hi   <= load_hi;
      carry_lo  <= '0;
    end else begin
      time_frac <= frac_sum[31:0];
      time_lo   <= lo_sum[31:0];
      time_hi   <= time_hi + {30'b0, carry_lo} + adjust_hi;
      carry_lo  <= lo_sum[33:32];
    end
  end

  logic [TS_W-1:0] now;
  logic [    31:0] now_frac;
  always_ff @(posedge clk) begin
    if (rst) begin
      now      <= '0;
      now_frac <= '0;
    end else begin
      now      <= {time_hi + {30'b0, carry_lo}, time_lo};
      now_frac <= time_frac;
    end
  end
  assign ts.now = now;

  // frame timestamps
  logic [TS_W-1:0] rx_now;
  assign rx_now = now + {{(TS_W - 32) {rx_corr[31]}}, rx_corr};

  logic [TS_W-1:0] rx_now_q;
  always_ff @(posedge clk) begin
    rx_now_q <= rx_now;
  end

  // The RX correction add is registered, so sof is delayed one cycle to stamp
  // the corrected time of its own cycle.
  logic [NUM_PORTS-1:0] rx_sof_q;
  always_ff @(posedge clk) begin
    if (rst) begin
      rx_sof_q <= '0;
    end else begin
      rx_sof_q <= ts.rx_sof;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [TS_W-1:0] rx_stamp;
    logic            rx_new;
    logic [TS_W-1:0] tx_stamp;

    always_ff @(posedge clk) begin
      if (rst) begin
        rx_stamp <= '0;
        rx_new   <= 1'b0;
        tx_stamp <= '0;
      end else begin
        rx_new <= rx_sof_q[p];
        if (rx_sof_q[p]) begin
          rx_stamp <= rx_now_q;
        end
        if (ts.tx_sof[p]) begin
          tx_stamp <= now;
        end
      end
    end

    assign ts.rx_ts[p]   = rx_stamp;
    assign ts.rx_mark[p] = rx_new;
    assign ts.tx_ts[p]   = tx_stamp;
  end

  // register reads
  // Capture all three words at the request, because TIME_LO returns the time of the request
  // cycle and the read stage decodes the address one cycle later.
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;
  logic [      31:0] snap_lo;
  logic [      31:0] snap_hi;
  logic [      31:0] snap_frac;

  always_ff @(posedge clk) begin
    if (rst) begin
      snap_lo   <= '0;
      snap_hi   <= '0;
      snap_frac <= '0;
    end else if (rd && csr.req.addr == TS_TIME_LO) begin
      snap_lo   <= now[31:0];
      snap_hi   <= now[63:32];
      snap_frac <= now_frac;
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_TS])
  );

  always_comb begin
    case (read_addr)
      TS_TIME_LO:   read_value = snap_lo;
      TS_TIME_HI:   read_value = snap_hi;
      TS_TIME_FRAC: read_value = snap_frac;
      TS_INCR_NS:   read_value = {24'b0, incr_ns};
      TS_INCR_FRAC: read_value = incr_frac;
      TS_LOAD_LO:   read_value = load_lo;
      TS_LOAD_HI:   read_value = load_hi;
      TS_LOAD_FRAC: read_value = load_frac;
      TS_RX_CORR:   read_value = rx_corr;
      default:      read_value = '0;
    endcase
  end

endmodule
