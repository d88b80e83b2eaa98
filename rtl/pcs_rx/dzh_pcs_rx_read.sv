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
  logic           fec_seen;
  logic           beat_valid;
  dzh_line_beat_t beat_next;
  logic           tail_pending_next;
  logic           in_frame_next;
  logic           fec_seen_next;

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
    logic               head_part;
    logic               tail_part;

    beat_next = '0;
    tail_pending_next = tail_pending;
    in_frame_next = in_frame;
    fec_seen_next = fec_seen;
    take = '0;
    errored = '0;
    deleted = '0;
    lock_lost = '0;
    empty = 1'b0;

    // view of the oldest entry
    two_part = head.tail_start
        && (head.split != '0 || head.head_end || head.head_error || head.head_cut);
    head_part = 1'b1;
    tail_part = 1'b1;
    if (tail_pending) begin
      head_part = 1'b0;
      base      = head.split;
      length    = head.count - head.split;
      start     = 1'b1;
      term      = head.tail_end;
      error     = head.tail_error;
      cut       = 1'b0;
      consume   = 1'b1;
    end else if (two_part) begin
      base      = '0;
      length    = head.split;
      start     = 1'b0;
      term      = head.head_end;
      error     = head.head_error;
      cut       = head.head_cut;
      consume   = 1'b0;
      tail_part = 1'b0;
    end else begin
      base    = '0;
      length  = head.count;
      start   = head.tail_start;
      term    = head.head_end || head.tail_end;
      error   = head.head_error || head.tail_error;
      cut     = head.head_cut;
      consume = 1'b1;
    end

    // words of two codewords never share a beat
    merge = consume && avail >= FIFO_PW'(2) && !term && !cut && !next.tail_start
        && (COUNT_W'(length) + COUNT_W'(next.count) <= COUNT_W'(LANES))
        && !head.cw.last && head.cw.fec == next.cw.fec && !next.cw.lost;

    if (!read_ok) begin
      tail_pending_next = 1'b0;
      in_frame_next     = 1'b0;
      fec_seen_next     = 1'b0;
      if (read_reset && (in_frame || fec_seen)) begin
        beat_next.valid = 1'b1;
        beat_next.cut   = in_frame;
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
      beat_next.count     = COUNT_W'(length);
      beat_next.start     = start;
      beat_next.term      = term;
      beat_next.error     = error;
      beat_next.cut       = cut;

      // codeword marks, the check on the first beat of a word and the last word on its last
      beat_next.fec       = head.cw.fec;
      beat_next.cw_last   = tail_part && head.cw.last;
      beat_next.cw_check  = head_part && head.cw.check;
      beat_next.cw_bad    = head_part && head.cw.bad;
      beat_next.cw_marker = head.cw.marker;
      beat_next.cw_block  = tail_part ? head.cw.block : head.cw.head_block;
      beat_next.cw_left   = head.cw.left;
      if (merge) begin
        beat_next.count = COUNT_W'(length) + COUNT_W'(next.count);
        beat_next.term = next.head_end;
        beat_next.error = error || next.head_error;
        beat_next.cut = next.head_cut;
        beat_next.cw_last = next.cw.last;
        beat_next.cw_check = beat_next.cw_check || next.cw.check;
        beat_next.cw_bad = beat_next.cw_bad || next.cw.bad;
        beat_next.cw_left = next.cw.left;
        if (next.count != '0) begin
          beat_next.cw_block = next.cw.block;
        end
      end
      beat_next.valid = beat_next.count != '0 || beat_next.start || beat_next.term
          || beat_next.error || beat_next.cut || beat_next.cw_last || beat_next.cw_check
          || (head_part && head.cw.lost);
      if (beat_next.valid) begin
        fec_seen_next = beat_next.fec;
      end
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

  // valid is held low through core_rst from its first cycle, before the register is reset
  assign beat.valid = beat_valid && !rst;

  always_ff @(posedge clk) begin
    beat.cw_bad    <= beat_next.cw_bad;
    beat.cw_marker <= beat_next.cw_marker;
    beat.cw_block  <= beat_next.cw_block;
    beat.cw_left   <= beat_next.cw_left;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_valid    <= 1'b0;
      beat.start    <= 1'b0;
      beat.term     <= 1'b0;
      beat.error    <= 1'b0;
      beat.cut      <= 1'b0;
      beat.count    <= '0;
      beat.fec      <= 1'b0;
      beat.cw_last  <= 1'b0;
      beat.cw_check <= 1'b0;
      tail_pending  <= 1'b0;
      in_frame      <= 1'b0;
      fec_seen      <= 1'b0;
    end else begin
      beat_valid    <= beat_next.valid;
      beat.start    <= beat_next.start;
      beat.term     <= beat_next.term;
      beat.error    <= beat_next.error;
      beat.cut      <= beat_next.cut;
      beat.count    <= beat_next.count;
      beat.fec      <= beat_next.fec;
      beat.cw_last  <= beat_next.cw_last;
      beat.cw_check <= beat_next.cw_check;
      tail_pending  <= tail_pending_next;
      in_frame      <= in_frame_next;
      fec_seen      <= fec_seen_next;
    end
  end

endmodule
