module dzh_pcs_rx
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_pcs_rx_pkg::*;
  import dzh_fec_pkg::SPACING_W;
  import dzh_fec_pkg::SER_W;
#(
    parameter int PORT = 0
) (
    input logic                            rx_clk,
    input logic                            rx_rst,
    input logic             [SERDES_W-1:0] rx_word,
    input logic                            clk,
    input logic                            rst,
          dzh_csr_if.target                csr,
          dzh_line_if.src                  line
);

  localparam int CONFIG_W = 1 + 7 + 5 + 20 + 8 + 4 + 8 + 1 + SPACING_W + 2 * SER_W;

  // registers on clk
  logic                                             rate_25g;
  logic           [             6:0]                lock_good;
  logic           [             4:0]                lock_bad;
  logic           [            19:0]                ber_window;
  logic           [             7:0]                ber_limit;
  logic           [             3:0]                fault_count;
  logic           [             7:0]                fault_window;
  logic                                             fec;
  logic           [   SPACING_W-1:0]                spacing;
  logic           [       SER_W-1:0]                ser_window;
  logic           [       SER_W-1:0]                ser_limit;

  // the same on rx_clk
  logic                                             rx_rate_25g;
  logic                                             rx_rate_q;
  logic           [             6:0]                rx_lock_good;
  logic           [             4:0]                rx_lock_bad;
  logic           [            19:0]                rx_ber_window;
  logic           [             7:0]                rx_ber_limit;
  logic           [             3:0]                rx_fault_count;
  logic           [             7:0]                rx_fault_window;
  logic                                             rx_fec;
  logic                                             rx_fec_q;
  logic           [   SPACING_W-1:0]                rx_spacing;
  logic           [       SER_W-1:0]                rx_ser_window;
  logic           [       SER_W-1:0]                rx_ser_limit;
  logic                                             fec_mode;
  logic                                             restart;

  // gearbox and block lock
  logic           [  WORD_LANES-1:0]                gearbox_valid;
  logic           [  WORD_LANES-1:0][          7:0] gearbox_data;
  logic           [  WORD_LANES-1:0][          2:0] gearbox_index;
  logic           [  WORD_LANES-1:0][  LANE_CW-1:0] gearbox_type_source;
  logic           [  WORD_LANES-1:0]                gearbox_control;
  logic           [  WORD_LANES-1:0]                gearbox_bad;
  logic           [WORD_HEADERS-1:0]                gearbox_header_valid;
  logic           [WORD_HEADERS-1:0]                gearbox_header_bad;
  logic                                             block_lock;
  logic                                             lock_lost;
  logic                                             hi_ber;

  // RS-FEC
  logic           [  WORD_LANES-1:0]                fec_valid;
  logic           [  WORD_LANES-1:0][          7:0] fec_data;
  logic           [  WORD_LANES-1:0][          2:0] fec_index;
  logic           [  WORD_LANES-1:0][  LANE_CW-1:0] fec_type_source;
  logic           [  WORD_LANES-1:0]                fec_control;
  logic           [  WORD_LANES-1:0]                fec_bad;
  logic           [WORD_HEADERS-1:0]                fec_header_valid;
  logic           [WORD_HEADERS-1:0]                fec_header_bad;
  logic           [  WORD_LANES-1:0][CW_LEFT_W-1:0] fec_block;
  logic           [   CW_LEFT_W-1:0]                fec_left;
  logic                                             fec_marker;
  logic                                             fec_cw_check;
  logic                                             fec_cw_bad;
  logic                                             fec_lock;
  logic                                             align_lock;
  logic                                             hi_ser;
  fec_event_t                                       fec_events;
  logic           [             1:0]                fec_status_core;
  fec_event_t     [             1:0]                fec_taken;

  // front end, from the gearbox or the RS-FEC path
  logic           [  WORD_LANES-1:0]                lane_valid;
  logic           [  WORD_LANES-1:0][          7:0] lane_data;
  logic           [  WORD_LANES-1:0][          2:0] lane_index;
  logic           [  WORD_LANES-1:0][  LANE_CW-1:0] lane_type_source;
  logic           [  WORD_LANES-1:0]                lane_control;
  logic           [  WORD_LANES-1:0]                lane_bad;
  logic           [WORD_HEADERS-1:0]                header_valid;
  logic           [WORD_HEADERS-1:0]                header_bad;
  logic                                             slip;
  logic                                             link_lock;
  logic                                             link_lost;
  logic                                             link_hi;
  logic                                             received_local;
  logic                                             received_remote;
  logic           [             3:0]                rx_status;

  // fifo
  logic                                             write;
  entry_t                                           write_entry;
  logic                                             write_open;
  logic           [     FIFO_PW-1:0]                fill;
  // the pointers are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [     FIFO_PW-1:0]                write_gray;
  logic           [     FIFO_PW-1:0]                read_gray;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [             1:0]                take;
  logic                                             read_ok;
  logic                                             read_reset;
  logic           [     FIFO_PW-1:0]                avail;
  entry_t                                           head;
  entry_t                                           next;

  // core side
  dzh_line_beat_t                                   beat;
  logic           [             3:0]                status_core;
  dzh_link_t                                        link;
  logic           [             2:0]                errored;
  logic           [             4:0]                deleted;
  logic           [             1:0]                lock_lost_events;
  logic                                             empty;

  dzh_sync_bits #(
      .WIDTH(CONFIG_W),
      .RESET_VALUE({
        PCS_RX_CTRL_RESET[PCS_RX_CTRL_RATE_LSB],
        PCS_RX_LOCK_RESET[PCS_RX_LOCK_GOOD_LSB+:PCS_RX_LOCK_GOOD_W],
        PCS_RX_LOCK_RESET[PCS_RX_LOCK_BAD_LSB+:PCS_RX_LOCK_BAD_W],
        PCS_RX_BER_WINDOW_RESET[PCS_RX_BER_WINDOW_CYCLES_LSB+:PCS_RX_BER_WINDOW_CYCLES_W],
        PCS_RX_BER_LIMIT_RESET[PCS_RX_BER_LIMIT_COUNT_LSB+:PCS_RX_BER_LIMIT_COUNT_W],
        PCS_RX_FAULT_RESET[PCS_RX_FAULT_COUNT_LSB+:PCS_RX_FAULT_COUNT_W],
        PCS_RX_FAULT_RESET[PCS_RX_FAULT_WINDOW_LSB+:PCS_RX_FAULT_WINDOW_W],
        PCS_RX_CTRL_RESET[PCS_RX_CTRL_FEC_LSB],
        FEC_SPACING_RESET[FEC_SPACING_CODEWORDS_LSB+:FEC_SPACING_CODEWORDS_W],
        FEC_SER_RESET[FEC_SER_WINDOW_LSB+:FEC_SER_WINDOW_W],
        FEC_SER_RESET[FEC_SER_LIMIT_LSB+:FEC_SER_LIMIT_W]
      })
  ) u_sync_config (
      .clk(rx_clk),
      .rst(rx_rst),
      .d({
        rate_25g,
        lock_good,
        lock_bad,
        ber_window,
        ber_limit,
        fault_count,
        fault_window,
        fec,
        spacing,
        ser_window,
        ser_limit
      }),
      .q({
        rx_rate_25g,
        rx_lock_good,
        rx_lock_bad,
        rx_ber_window,
        rx_ber_limit,
        rx_fault_count,
        rx_fault_window,
        rx_fec,
        rx_spacing,
        rx_ser_window,
        rx_ser_limit
      })
  );

  // a change of rate or mode restarts block lock and alignment
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      rx_rate_q <= 1'b0;
      rx_fec_q  <= 1'b0;
    end else begin
      rx_rate_q <= rx_rate_25g;
      rx_fec_q  <= rx_fec;
    end
  end

  assign restart  = HAS_25G && (rx_rate_q != rx_rate_25g || rx_fec_q != rx_fec);
  assign fec_mode = HAS_25G && rx_rate_25g && rx_fec;

  dzh_pcs_rx_gearbox u_gearbox (
      .rx_clk          (rx_clk),
      .rx_rst          (rx_rst),
      .rx_word         (rx_word),
      .rate_25g        (rx_rate_25g),
      .slip            (slip),
      .lane_valid      (gearbox_valid),
      .lane_data       (gearbox_data),
      .lane_index      (gearbox_index),
      .lane_type_source(gearbox_type_source),
      .lane_control    (gearbox_control),
      .lane_bad        (gearbox_bad),
      .header_valid    (gearbox_header_valid),
      .header_bad      (gearbox_header_bad)
  );

  dzh_pcs_rx_lock u_lock (
      .rx_clk      (rx_clk),
      .rx_rst      (rx_rst),
      .restart     (restart),
      .header_valid(header_valid),
      .header_bad  (header_bad),
      .good_limit  (rx_lock_good),
      .bad_limit   (rx_lock_bad),
      .block_lock  (block_lock),
      .slip        (slip),
      .lock_lost   (lock_lost)
  );

  dzh_pcs_rx_ber u_ber (
      .rx_clk      (rx_clk),
      .rx_rst      (rx_rst),
      .block_lock  (block_lock),
      .header_valid(header_valid),
      .header_bad  (header_bad),
      .window      (rx_ber_window),
      .limit       (rx_ber_limit),
      .hi_ber      (hi_ber)
  );

  generate
    if (HAS_25G) begin : g_fec
      dzh_fec_rx u_fec (
          .rx_clk          (rx_clk),
          .rx_rst          (rx_rst),
          .rx_word         (rx_word),
          .enable          (fec_mode),
          .restart         (restart),
          .spacing         (rx_spacing),
          .ser_window      (rx_ser_window),
          .ser_limit       (rx_ser_limit),
          .lane_valid      (fec_valid),
          .lane_data       (fec_data),
          .lane_index      (fec_index),
          .lane_type_source(fec_type_source),
          .lane_control    (fec_control),
          .lane_bad        (fec_bad),
          .header_valid    (fec_header_valid),
          .header_bad      (fec_header_bad),
          .lane_block      (fec_block),
          .word_left       (fec_left),
          .word_marker     (fec_marker),
          .cw_check        (fec_cw_check),
          .cw_bad          (fec_cw_bad),
          .align_lock      (align_lock),
          .hi_ser          (hi_ser),
          .events          (fec_events)
      );
    end else begin : g_no_fec
      logic unused_config;
      assign unused_config    = ^{rx_spacing, rx_ser_window, rx_ser_limit};
      assign fec_valid        = '0;
      assign fec_data         = '0;
      assign fec_index        = '0;
      assign fec_type_source  = '0;
      assign fec_control      = '0;
      assign fec_bad          = '0;
      assign fec_header_valid = '0;
      assign fec_header_bad   = '0;
      assign fec_block        = '0;
      assign fec_left         = '0;
      assign fec_marker       = 1'b0;
      assign fec_cw_check     = 1'b0;
      assign fec_cw_bad       = 1'b0;
      assign align_lock       = 1'b0;
      assign hi_ser           = 1'b0;
      assign fec_events       = '0;
    end
  endgenerate

  // mode multiplexer
  always_comb begin
    if (fec_mode) begin
      lane_valid       = fec_valid;
      lane_data        = fec_data;
      lane_index       = fec_index;
      lane_type_source = fec_type_source;
      lane_control     = fec_control;
      lane_bad         = fec_bad;
      header_valid     = fec_header_valid;
      header_bad       = fec_header_bad;
      link_lock        = align_lock;
      link_hi          = hi_ser;
      link_lost        = 1'b0;
    end else begin
      lane_valid       = gearbox_valid;
      lane_data        = gearbox_data;
      lane_index       = gearbox_index;
      lane_type_source = gearbox_type_source;
      lane_control     = gearbox_control;
      lane_bad         = gearbox_bad;
      header_valid     = gearbox_header_valid;
      header_bad       = gearbox_header_bad;
      link_lock        = block_lock;
      link_hi          = hi_ber;
      link_lost        = lock_lost;
    end

    // the lanes switch with the mode, while block lock and hi-BER only clear at
    // the next edge, so hold the old path's state off for the restart cycle
    if (restart) begin
      link_lock = 1'b0;
      link_hi   = 1'b0;
      link_lost = 1'b0;
    end
  end

  assign fec_lock = fec_mode && link_lock;

  dzh_pcs_rx_fault u_fault (
      .rx_clk      (rx_clk),
      .rx_rst      (rx_rst),
      .block_lock  (link_lock),
      .lane_valid  (lane_valid),
      .lane_data   (lane_data),
      .lane_index  (lane_index),
      .lane_control(lane_control),
      .lane_bad    (lane_bad),
      .run_limit   (rx_fault_count),
      .window      (rx_fault_window),
      .local_fault (received_local),
      .remote_fault(received_remote)
  );

  dzh_pcs_rx_decode u_decode (
      .rx_clk          (rx_clk),
      .rx_rst          (rx_rst),
      .lane_valid      (lane_valid),
      .lane_data       (lane_data),
      .lane_index      (lane_index),
      .lane_type_source(lane_type_source),
      .lane_control    (lane_control),
      .lane_bad        (lane_bad),
      .block_lock      (link_lock),
      .hi_ber          (link_hi),
      .lock_lost       (link_lost),
      .fec_event       (fec_events),
      .fec_lock        (fec_lock),
      .lane_block      (fec_block),
      .word_left       (fec_left),
      .word_marker     (fec_marker),
      .cw_check        (fec_cw_check),
      .cw_bad          (fec_cw_bad),
      .active          (write_open),
      .fill            (fill),
      .write           (write),
      .entry           (write_entry)
  );

  dzh_pcs_rx_fifo u_fifo (
      .rx_clk     (rx_clk),
      .rx_rst     (rx_rst),
      .write      (write),
      .write_entry(write_entry),
      .write_open (write_open),
      .fill       (fill),
      .write_gray (write_gray),
      .clk        (clk),
      .rst        (rst),
      .take       (take),
      .read_ok    (read_ok),
      .read_reset (read_reset),
      .avail      (avail),
      .head       (head),
      .next       (next),
      .read_gray  (read_gray)
  );

  dzh_pcs_rx_read u_read (
      .clk       (clk),
      .rst       (rst),
      .read_ok   (read_ok),
      .read_reset(read_reset),
      .avail     (avail),
      .head      (head),
      .next      (next),
      .take      (take),
      .beat      (beat),
      .errored   (errored),
      .deleted   (deleted),
      .lock_lost (lock_lost_events),
      .empty     (empty)
  );

  // link state
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      rx_status <= 4'b0100;
    end else begin
      rx_status <= {received_remote, received_local || !link_lock || link_hi, link_hi, link_lock};
    end
  end

  dzh_sync_bits #(
      .WIDTH(4)
  ) u_sync_status (
      .clk(clk),
      .rst(rst),
      .d  (rx_status),
      .q  (status_core)
  );

  dzh_sync_bits #(
      .WIDTH(2)
  ) u_sync_fec_status (
      .clk(clk),
      .rst(rst),
      .d  ({hi_ser, align_lock}),
      .q  (fec_status_core)
  );

  // events of the entries the reader takes
  assign fec_taken[0] = take != 2'd0 ? head.fec : '0;
  assign fec_taken[1] = take == 2'd2 ? next.fec : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      link <= '0;
      link.in_reset <= 1'b1;
    end else begin
      link.block_lock <= status_core[0];
      link.hi_ber <= status_core[1];
      link.local_fault <= status_core[2];
      link.remote_fault <= status_core[3];
      link.link_up      <= status_core[0] && !status_core[1] && !status_core[2] && !status_core[3]
          && read_ok;
      link.in_reset <= !read_ok;
    end
  end

  dzh_pcs_rx_regs #(
      .PORT(PORT)
  ) u_regs (
      .clk         (clk),
      .rst         (rst),
      .csr         (csr),
      .link        (link),
      .errored     (errored),
      .deleted     (deleted),
      .lock_lost   (lock_lost_events),
      .empty       (empty),
      .fec_status  (fec_status_core),
      .fec_taken   (fec_taken),
      .rate_25g    (rate_25g),
      .lock_good   (lock_good),
      .lock_bad    (lock_bad),
      .ber_window  (ber_window),
      .ber_limit   (ber_limit),
      .fault_count (fault_count),
      .fault_window(fault_window),
      .fec         (fec),
      .spacing     (spacing),
      .ser_window  (ser_window),
      .ser_limit   (ser_limit)
  );

  assign line.beat = beat;
  assign line.link = link;

endmodule
