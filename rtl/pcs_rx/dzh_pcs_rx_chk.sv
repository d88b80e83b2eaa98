module dzh_pcs_rx_chk
  import dzh_pkg::*;
  import dzh_pcs_rx_pkg::*;
(
    input logic                         rx_clk,
    input logic                         rx_rst,
    input logic                         clk,
    input logic                         rst,
    input logic                         write,
    input logic                         write_open,
    input logic           [FIFO_PW-1:0] fill,
    input logic           [FIFO_PW-1:0] write_gray,
    input logic           [FIFO_PW-1:0] read_gray,
    input logic                         read_ok,
    input logic           [FIFO_PW-1:0] avail,
    input logic           [        1:0] take,
    input dzh_line_beat_t               beat,
    input logic           [FIFO_PW-1:0] write_bin,
    input logic           [FIFO_PW-1:0] read_bin,
    input entry_t                       write_entry,
    input entry_t                       head,
    input entry_t                       next,
    input logic           [        1:0] write_state,
    input logic           [        2:0] write_timer
);

  logic open;

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b0;
    end else if (beat.valid) begin
      if (beat.start) begin
        open <= 1'b1;
      end
      if (beat.term || beat.cut) begin
        open <= 1'b0;
      end
    end
  end

  // write side
  a_no_overflow :
  assert property (@(posedge rx_clk) disable iff (rx_rst) write |-> fill < FIFO_PW'(FIFO_DEPTH));

  a_fill_range :
  assert property (@(posedge rx_clk) disable iff (rx_rst) write_open |-> fill <= FIFO_PW'(FIFO_DEPTH));

  a_write_open :
  assert property (@(posedge rx_clk) disable iff (rx_rst) write |-> write_open);

  a_write_gray :
  assert property (@(posedge rx_clk) disable iff (rx_rst) $past(
      write_open
  ) && write_open |-> $countones(
      write_gray ^ $past(write_gray)
  ) <= 1);

  // read side
  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) read_ok |-> FIFO_PW'(take) <= avail);

  a_avail_range :
  assert property (@(posedge clk) disable iff (rst) read_ok |-> avail <= FIFO_PW'(FIFO_DEPTH));

  a_no_read_when_stopped :
  assert property (@(posedge clk) disable iff (rst) !read_ok |-> take == 2'd0);

  a_read_gray :
  assert property (@(posedge clk) disable iff (rst) $past(
      read_ok
  ) && read_ok |-> $countones(
      read_gray ^ $past(read_gray)
  ) <= 1);

  // line beats
  a_count :
  assert property (@(posedge clk) disable iff (rst) beat.valid |-> beat.count <= COUNT_W'(LANES));

  a_quiet_when_invalid :
  assert property (@(posedge clk) disable iff (rst)
      !beat.valid |-> !beat.start && !beat.term && !beat.cut && !beat.error);

  a_start_outside_frame :
  assert property (@(posedge clk) disable iff (rst) beat.valid && beat.start |-> !open);

  a_bytes_inside_frame :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && beat.count != '0 |-> open || beat.start);

  a_end_inside_frame :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && (beat.term || beat.cut) |-> open || beat.start);

  a_error_inside_frame :
  assert property (@(posedge clk) disable iff (rst) beat.valid && beat.error |-> open || beat.start);

  // codeword marks, one check per last word in order and within 6 cycles of it
  localparam int CHECK_CYCLES = 6;

  logic       stream_break;
  logic [1:0] checks_owed;
  logic [2:0] check_age;

  assign stream_break = beat.valid && (beat.cut || !beat.fec);

  always_ff @(posedge clk) begin
    if (rst || stream_break) begin
      checks_owed <= '0;
      check_age   <= '0;
    end else begin
      if (beat.valid) begin
        checks_owed <= checks_owed + 2'(beat.cw_last) - 2'(beat.cw_check);
      end
      if (beat.valid && beat.cw_last) begin
        check_age <= 3'd1;
      end else if (check_age != 3'd7) begin
        check_age <= check_age + 3'd1;
      end
    end
  end

  a_marks_valid :
  assert property (@(posedge clk) disable iff (rst)
      !beat.valid |-> !beat.cw_last && !beat.cw_check && !beat.cw_bad);

  a_marks_fec :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && (beat.cw_last || beat.cw_check) |-> beat.fec && !beat.cut);

  a_bad_with_check :
  assert property (@(posedge clk) disable iff (rst) beat.valid && beat.cw_bad |-> beat.cw_check);

  a_left_last :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && beat.cw_last |-> beat.cw_left == '0);

  a_check_owed :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && beat.cw_check |-> checks_owed != '0 || beat.cw_last);

  a_check_before_next_last :
  assert property (@(posedge clk) disable iff (rst)
      beat.valid && beat.cw_last && !stream_break |-> checks_owed == '0 || beat.cw_check);

  a_check_in_time :
  assert property (@(posedge clk) disable iff (rst)
      checks_owed != '0 && check_age >= 3'(CHECK_CYCLES) |->
      beat.valid && (beat.cw_check || stream_break));

  // pointer distance and synchronizer delay, as proven on the formal model
  logic [FIFO_PW-1:0] held;
  logic [FIFO_PW-1:0] seen;

  assign held = write_bin - read_bin;
  assign seen = avail + read_bin;

  a_held_range :
  assert property (@(posedge clk) disable iff (rst) read_ok |-> held <= FIFO_PW'(FIFO_DEPTH));

  a_avail_held :
  assert property (@(posedge clk) disable iff (rst) read_ok |-> avail <= held);

  a_sync_delay :
  assert property (@(posedge clk) disable iff (rst) read_ok && $past(
      read_ok, 2
  ) |-> FIFO_PW'(write_bin - seen) <= FIFO_PW'(FIFO_DEPTH) && FIFO_PW'(seen - $past(
      write_bin, 2
  )) <= FIFO_PW'(FIFO_DEPTH));

  // entries as written, each with the last core rise by which it must be taken
  localparam logic [1:0] WRITER_HOLD = 2'd0;

  entry_t               written     [FIFO_DEPTH];
  logic   [       31:0] due         [FIFO_DEPTH];
  logic   [       31:0] session_of  [FIFO_DEPTH];
  logic   [       31:0] core_rises;
  logic   [       31:0] session;
  logic                 read_ok_q;
  logic   [FIFO_PW-1:0] ahead;
  logic   [       31:0] session_now;
  logic   [FIFO_AW-1:0] head_slot;
  logic   [FIFO_AW-1:0] next_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      core_rises <= '0;
      session    <= '0;
      read_ok_q  <= 1'b0;
    end else begin
      core_rises <= core_rises + 1;
      read_ok_q  <= read_ok;
      if (read_ok && !read_ok_q) begin
        session <= session + 1;
      end
    end
  end

  // An entry written while the reader runs is taken by core rise 2 * (entries ahead of it) + 4
  // after its write. Entries written before the reader joins are not timed.
  always_ff @(posedge rx_clk) begin
    if (write) begin
      written[write_bin[FIFO_AW-1:0]]    <= write_entry;
      due[write_bin[FIFO_AW-1:0]]        <= core_rises + 32'(ahead) * 32'd2 + 32'd4;
      session_of[write_bin[FIFO_AW-1:0]] <= read_ok ? session_now : '1;
    end
  end

  assign ahead       = write_bin - read_bin;
  assign session_now = read_ok && !read_ok_q ? session + 1 : session;
  assign head_slot   = read_bin[FIFO_AW-1:0];
  assign next_slot   = head_slot + 1'b1;

  a_entry_unchanged :
  assert property (@(posedge clk) disable iff (rst) read_ok && take != '0 |-> head == written[head_slot]);

  a_next_unchanged :
  assert property (@(posedge clk) disable iff (rst) read_ok && take == 2'd2 |-> next == written[next_slot]);

  a_entry_in_time :
  assert property (@(posedge clk) disable iff (rst)
      read_ok && take != '0 && session_of[head_slot] == session_now |-> core_rises + 1 <= due[head_slot]);

  a_next_in_time :
  assert property (@(posedge clk) disable iff (rst)
      read_ok && take == 2'd2 && session_of[next_slot] == session_now |->
      core_rises + 1 <= due[next_slot]);

  // the writer clears its pointer only once the reader has stopped
  a_restart_reader_stopped :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      write_state == WRITER_HOLD && write_timer >= 3'd5 |-> !read_ok);

endmodule
