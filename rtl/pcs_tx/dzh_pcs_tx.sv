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

  dzh_pcs_tx_pkg::dzh_pcs_tx_entry_t [         1:0] head;
  logic                              [         1:0] head_valid;
  logic                              [         1:0] pop_count;
  logic                                             rate;
  logic                                             fec;
  logic                                             fec_active;
  logic                                             fec_wanted;
  logic                                             mode_change;
  logic                                             fec_shown;
  logic                                             start_commit;
  logic                                             end_commit;
  logic                                             end_aborted;
  logic                              [         2:0] underrun;

  // base-r path
  logic                              [         1:0] gbx_head_valid;
  logic                              [         1:0] gbx_pop_count;
  logic                                             gbx_fcs_waiting;
  logic                              [SERDES_W-1:0] gbx_word;
  logic                                             gbx_start_commit;
  logic                                             gbx_end_commit;
  logic                                             gbx_end_aborted;
  logic                              [         1:0] gbx_underrun;
  logic                                             gbx_frame_pending;

  // rs-fec path
  logic                              [         1:0] fec_pop_count;
  logic                                             fec_fcs_waiting;
  logic                              [SERDES_W-1:0] fec_word;
  logic                                             fec_start_commit;
  logic                                             fec_end_commit;
  logic                                             fec_end_aborted;
  logic                              [         2:0] fec_underrun;
  logic                                             fec_idle;
  logic                                             codeword_sent;
  logic                                             marker_sent;

  dzh_pcs_tx_enc u_enc (
      .clk       (clk),
      .rst       (rst),
      .beat      (tx.beat[PORT]),
      .ready     (tx.ready[PORT]),
      .head      (head),
      .head_valid(head_valid),
      .pop_count (pop_count)
  );

  assign gbx_head_valid = fec_active ? 2'b00 : head_valid;
  assign pop_count = gbx_pop_count | fec_pop_count;

  dzh_pcs_tx_gbx u_gbx (
      .clk          (clk),
      .rst          (rst),
      .rate_25g     (HAS_25G && rate),
      .restart      (fec_active),
      .hold_start   (mode_change),
      .head         (head),
      .head_valid   (gbx_head_valid),
      .pop_count    (gbx_pop_count),
      .abort_req    (tx.abort_req[PORT]),
      .local_fault  (tx.rx_link[PORT].local_fault),
      .fcs_waiting  (gbx_fcs_waiting),
      .word         (gbx_word),
      .start_commit (gbx_start_commit),
      .end_commit   (gbx_end_commit),
      .end_aborted  (gbx_end_aborted),
      .underrun     (gbx_underrun),
      .frame_pending(gbx_frame_pending)
  );

  if (HAS_25G) begin : g_fec
    localparam int SPACING_W = dzh_fec_pkg::SPACING_W;
    localparam logic [15:0] ADDR_SPACING = fec_port_addr(8'(PORT), FEC_SPACING);
    localparam logic [SPACING_W-1:0] MIN_SPACING = SPACING_W'(4);

    logic [          1:0] fec_head_valid;
    logic [SPACING_W-1:0] spacing_written;
    logic [SPACING_W-1:0] spacing;

    // marker spacing follows writes to the rs-fec block of the port
    always_ff @(posedge clk) begin
      if (rst) begin
        spacing_written <= SPACING_W'(FEC_SPACING_RESET);
      end else if (csr.req.valid && csr.req.write && csr.req.addr == ADDR_SPACING) begin
        spacing_written <= csr.req.wdata[FEC_SPACING_CODEWORDS_LSB+:SPACING_W];
      end
    end

    assign spacing = (spacing_written < MIN_SPACING) ? MIN_SPACING : spacing_written;
    assign fec_head_valid = fec_active ? head_valid : 2'b00;

    dzh_pcs_tx_fec u_fec (
        .clk          (clk),
        .rst          (rst),
        .active       (fec_active),
        .hold_start   (mode_change),
        .spacing      (spacing),
        .head         (head),
        .head_valid   (fec_head_valid),
        .pop_count    (fec_pop_count),
        .abort_req    (tx.abort_req[PORT]),
        .local_fault  (tx.rx_link[PORT].local_fault),
        .fcs_waiting  (fec_fcs_waiting),
        .word         (fec_word),
        .start_commit (fec_start_commit),
        .end_commit   (fec_end_commit),
        .end_aborted  (fec_end_aborted),
        .underrun     (fec_underrun),
        .codeword_sent(codeword_sent),
        .marker_sent  (marker_sent),
        .idle         (fec_idle)
    );
  end else begin : g_no_fec
    assign fec_pop_count = '0;
    assign fec_fcs_waiting = 1'b0;
    assign fec_word = '0;
    assign fec_start_commit = 1'b0;
    assign fec_end_commit = 1'b0;
    assign fec_end_aborted = 1'b0;
    assign fec_underrun = '0;
    assign fec_idle = 1'b1;
    assign codeword_sent = 1'b0;
    assign marker_sent = 1'b0;
  end

  assign tx_word = fec_shown ? fec_word : gbx_word;
  assign tx.fcs_waiting[PORT] = gbx_fcs_waiting || fec_fcs_waiting;
  assign start_commit = gbx_start_commit || fec_start_commit;
  assign end_commit = gbx_end_commit || fec_end_commit;
  assign end_aborted = gbx_end_aborted || fec_end_aborted;
  assign underrun = 3'(gbx_underrun) + fec_underrun;

  assign tx.start_commit[PORT] = start_commit;
  assign tx.end_commit[PORT] = end_commit;
  assign tx.end_aborted[PORT] = end_aborted;

  // The mode changes between frames of the path that sends, once the last frame's blocks and the
  // idle block after its terminate are in the words formed. The next start block waits for the
  // change, so back-to-back frames cannot put it off. The word follows a cycle later, because
  // both paths register their words.
  assign fec_wanted = HAS_25G && rate && fec;
  assign mode_change = fec_active != fec_wanted;

  always_ff @(posedge clk) begin
    if (rst) begin
      fec_active <= 1'b0;
      fec_shown  <= 1'b0;
    end else begin
      if (mode_change && (fec_active ? fec_idle : !gbx_frame_pending)) begin
        fec_active <= fec_wanted;
      end
      fec_shown <= fec_active;
    end
  end

  // registers
  localparam logic [15:0] ADDR_RX_CTRL = port_addr(8'(PORT), PCS_RX_CTRL);
  localparam logic [15:0] ADDR_STATUS = port_addr(8'(PORT), PCS_TX_STATUS);
  localparam logic [15:0] ADDR_FRAMES = port_addr(8'(PORT), PCS_TX_FRAMES);
  localparam logic [15:0] ADDR_ABORTS = port_addr(8'(PORT), PCS_TX_ABORTS);
  localparam logic [15:0] ADDR_UNDERRUNS = port_addr(8'(PORT), PCS_TX_UNDERRUNS);
  localparam logic [15:0] ADDR_CODEWORDS = port_addr(8'(PORT), PCS_TX_FEC_CODEWORDS);
  localparam logic [15:0] ADDR_MARKERS = port_addr(8'(PORT), PCS_TX_FEC_MARKERS);

  logic [31:0] frames;
  logic [31:0] aborts;
  logic [31:0] underruns;
  logic [31:0] codewords;
  logic [31:0] markers;
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      rate <= 1'b0;
      fec <= 1'b0;
      frames <= '0;
      aborts <= '0;
      underruns <= '0;
      codewords <= '0;
      markers <= '0;
    end else begin
      // rate and mode follow writes to the rx pcs control register of the port
      if (csr.req.valid && csr.req.write && csr.req.addr == ADDR_RX_CTRL) begin
        rate <= csr.req.wdata[PCS_RX_CTRL_RATE_LSB];
        fec  <= csr.req.wdata[PCS_RX_CTRL_FEC_LSB];
      end
      frames <= frames + 32'(start_commit);
      aborts <= aborts + 32'(end_aborted);
      underruns <= underruns + 32'(underrun);
      codewords <= codewords + 32'(codeword_sent);
      markers <= markers + 32'(marker_sent);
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
      ADDR_STATUS:
      read_value = (32'(rate) << PCS_TX_STATUS_RATE_LSB) | (32'(fec) << PCS_TX_STATUS_FEC_LSB);
      ADDR_FRAMES: read_value = frames;
      ADDR_ABORTS: read_value = aborts;
      ADDR_UNDERRUNS: read_value = underruns;
      ADDR_CODEWORDS: read_value = codewords;
      ADDR_MARKERS: read_value = markers;
      default: read_value = '0;
    endcase
  end

endmodule
