module dzh_pcs_rx_read
  import dzh_pkg::*;
  import dzh_pcs_rx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         read_ok,
    input  logic                         read_reset,
    input  logic           [FIFO_PW-1:0] avail,
    // the RS-FEC events of the entries taken are counted in dzh_pcs_rx
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                       head,
    /* verilator lint_on UNUSEDSIGNAL */
    // a newer entry is merged only when it starts no frame, so its tail fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t                       next,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [        1:0] take,
    output dzh_line_beat_t               beat,
    output logic           [        2:0] errored,
    output logic           [        4:0] deleted,
    output logic           [        1:0] lock_lost,
    output logic                         empty
);

  logic           tail_pending;
  logic           in_frame;
  dzh_line_beat_t beat_next;
  logic           tail_pending_next;
  logic           in_frame_next;

  always_comb begin
    logic [LANE_CW-1:0] base;
    logic [LANE_CW-1:0] length;
    logic               start;
    logic               term;
    logic               error;
    logic               cut;
    logic               consume;
    logic               merge;
    logic               two_part;

    beat_next = '0;
    tail_pending_next = tail_pending;
    in_frame_next = in_frame;
    take = '0;
    errored = '0;
    deleted = '0;
    lock_lost = '0;
    empty = 1'b0;

    // view of the oldest entry
    two_part = head.tail_start
        && (head.split != '0 || head.head_end || head.head_error || head.head_cut);
    if (tail_pending) begin
      base    = head.split;
      length  = head.count - head.split;
      start   = 1'b1;
      term    = head.tail_end;
      error   = head.tail_error;
      cut     = 1'b0;
      consume = 1'b1;
    end else if (two_part) begin
      base    = '0;
      length  = head.split;
      start   = 1'b0;
      term    = head.head_end;
      error   = head.head_error;
      cut     = head.head_cut;
      consume = 1'b0;
    end else begin
      base    = '0;
      length  = head.count;
      start   = head.tail_start;
      term    = head.head_end || head.tail_end;
      error   = head.head_error || head.tail_error;
      cut     = head.head_cut;
      consume = 1'b1;
    end

    merge = consume && avail >= FIFO_PW'(2) && !term && !cut && !next.tail_start
        && (COUNT_W'(length) + COUNT_W'(next.count) <= COUNT_W'(LANES));

    if (!read_ok) begin
      tail_pending_next = 1'b0;
      in_frame_next     = 1'b0;
      if (read_reset && in_frame) begin
        beat_next.valid = 1'b1;
        beat_next.cut   = 1'b1;
      end
    end else if (avail == '0) begin
      empty = in_frame;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        for (int k = 0; k < WORD_LANES; k++) begin
          if (i < int'(length) && k == int'(base) + i) begin
            beat_next.data[i] = head.data[k];
          end
          if (merge && i == int'(length) + k) begin
            beat_next.data[i] = next.data[k];
          end
        end
      end
      beat_next.count = COUNT_W'(length);
      beat_next.start = start;
      beat_next.term  = term;
      beat_next.error = error;
      beat_next.cut   = cut;
      if (merge) begin
        beat_next.count = COUNT_W'(length) + COUNT_W'(next.count);
        beat_next.term  = next.head_end;
        beat_next.error = error || next.head_error;
        beat_next.cut   = next.head_cut;
      end
      beat_next.valid = beat_next.count != '0 || beat_next.start || beat_next.term
          || beat_next.error || beat_next.cut;
      empty = in_frame && !beat_next.valid;

      if (beat_next.start) begin
        in_frame_next = 1'b1;
      end
      if (beat_next.term || beat_next.cut) begin
        in_frame_next = 1'b0;
      end
      tail_pending_next = !consume;
      take = {1'b0, consume} + {1'b0, merge};

      // events of the front end, counted once per entry
      if (consume) begin
        errored   = {1'b0, head.errored};
        deleted   = {1'b0, head.deleted};
        lock_lost = {1'b0, head.lock_lost};
      end
      if (merge) begin
        errored   = errored + {1'b0, next.errored};
        deleted   = deleted + {1'b0, next.deleted};
        lock_lost = lock_lost + {1'b0, next.lock_lost};
      end
    end
  end

  always_ff @(posedge clk) begin
    beat.data <= beat_next.data;
  end

  assign beat.fec       = 1'b0;
  assign beat.cw_last   = 1'b0;
  assign beat.cw_check  = 1'b0;
  assign beat.cw_bad    = 1'b0;
  assign beat.cw_marker = 1'b0;
  assign beat.cw_block  = '0;
  assign beat.cw_left   = '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat.valid   <= 1'b0;
      beat.start   <= 1'b0;
      beat.term    <= 1'b0;
      beat.error   <= 1'b0;
      beat.cut     <= 1'b0;
      beat.count   <= '0;
      tail_pending <= 1'b0;
      in_frame     <= 1'b0;
    end else begin
      beat.valid   <= beat_next.valid;
      beat.start   <= beat_next.start;
      beat.term    <= beat_next.term;
      beat.error   <= beat_next.error;
      beat.cut     <= beat_next.cut;
      beat.count   <= beat_next.count;
      tail_pending <= tail_pending_next;
      in_frame     <= in_frame_next;
    end
  end

endmodule
