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
    input logic           [FIFO_PW-1:0] read_bin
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

endmodule
