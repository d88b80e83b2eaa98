module dzh_pcs_tx
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                            clk,
    input  logic                            rst,
           dzh_csr_if.target                csr,
           dzh_tx_if.snk                    tx,
    output logic             [SERDES_W-1:0] tx_word
);

  dzh_pcs_tx_pkg::dzh_pcs_tx_entry_t [1:0] head;
  logic                              [1:0] head_valid;
  logic                              [1:0] pop_count;
  logic                                    rate;
  logic                                    start_commit;
  logic                                    end_commit;
  logic                                    end_aborted;
  logic                              [1:0] underrun;

  dzh_pcs_tx_enc u_enc (
      .clk       (clk),
      .rst       (rst),
      .beat      (tx.beat[PORT]),
      .ready     (tx.ready[PORT]),
      .head      (head),
      .head_valid(head_valid),
      .pop_count (pop_count)
  );

  dzh_pcs_tx_gbx u_gbx (
      .clk         (clk),
      .rst         (rst),
      .rate_25g    (HAS_25G && rate),
      .head        (head),
      .head_valid  (head_valid),
      .pop_count   (pop_count),
      .abort_req   (tx.abort_req[PORT]),
      .local_fault (tx.rx_link[PORT].local_fault),
      .fcs_waiting (tx.fcs_waiting[PORT]),
      .word        (tx_word),
      .start_commit(start_commit),
      .end_commit  (end_commit),
      .end_aborted (end_aborted),
      .underrun    (underrun)
  );

  assign tx.start_commit[PORT] = start_commit;
  assign tx.end_commit[PORT]   = end_commit;
  assign tx.end_aborted[PORT]  = end_aborted;

  // registers
  localparam logic [15:0] ADDR_RX_CTRL = port_addr(8'(PORT), PCS_RX_CTRL);
  localparam logic [15:0] ADDR_STATUS = port_addr(8'(PORT), PCS_TX_STATUS);
  localparam logic [15:0] ADDR_FRAMES = port_addr(8'(PORT), PCS_TX_FRAMES);
  localparam logic [15:0] ADDR_ABORTS = port_addr(8'(PORT), PCS_TX_ABORTS);
  localparam logic [15:0] ADDR_UNDERRUNS = port_addr(8'(PORT), PCS_TX_UNDERRUNS);

  logic [31:0] frames;
  logic [31:0] aborts;
  logic [31:0] underruns;
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      rate <= 1'b0;
      frames <= '0;
      aborts <= '0;
      underruns <= '0;
    end else begin
      // rate follows writes to the rx pcs control register of the port
      if (csr.req.valid && csr.req.write && csr.req.addr == ADDR_RX_CTRL) begin
        rate <= csr.req.wdata[PCS_RX_CTRL_RATE_LSB];
      end
      frames <= frames + 32'(start_commit);
      aborts <= aborts + 32'(end_aborted);
      underruns <= underruns + 32'(underrun);
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_PCS_TX+PORT])
  );

  always_comb begin
    case (read_addr)
      ADDR_STATUS: read_value = 32'(rate) << PCS_TX_STATUS_RATE_LSB;
      ADDR_FRAMES: read_value = frames;
      ADDR_ABORTS: read_value = aborts;
      ADDR_UNDERRUNS: read_value = underruns;
      default: read_value = '0;
    endcase
  end

endmodule
