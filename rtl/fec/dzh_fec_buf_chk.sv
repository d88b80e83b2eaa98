module dzh_fec_buf_chk #(
    parameter int ROWS = 256,
    localparam int DEPTH = ROWS * 4,
    localparam int ROW_AW = $clog2(ROWS),
    localparam int ADDR_W = ROW_AW + 4
) (
    input logic              rx_clk,
    input logic              rx_rst,
    input logic              flush,
    input logic [ADDR_W-1:0] write_addr,
    input logic              follow,
    input logic              seek,
    input logic [ADDR_W-1:0] seek_addr,
    input logic [       1:0] take,
    input logic [ADDR_W-1:0] read_addr,
    input logic [       1:0] read_count,
    input logic              row_write,
    input logic              overrun
);

  logic [ADDR_W-1:0] lag;
  logic [ADDR_W-1:0] seek_lag;

  assign lag = write_addr - read_addr;
  assign seek_lag = write_addr - seek_addr;

  logic              row_write_q;
  logic              overrun_q;
  logic              live_q;

  always_ff @(posedge rx_clk) begin
    live_q      <= !rx_rst && !flush;
    row_write_q <= row_write;
    overrun_q   <= overrun;
  end

  always_ff @(posedge rx_clk) begin
    if (!rx_rst && !flush) begin
      // read point inside the words held, never past the write point
      a_read_behind_write : assert (lag <= ADDR_W'(DEPTH) + ADDR_W'(write_addr[1:0]));
      a_words_ready_written : assert (ADDR_W'(read_count) <= lag);
`ifndef FEC_BUF_PROOF
      // the reader's side, which the proof assumes instead
      if (!seek && !follow) begin
        a_take_ready : assert (take <= read_count);
      end
      if (seek && !follow) begin
        a_seek_held : assert (seek_lag <= ADDR_W'(DEPTH - 4));
      end
`endif
      // a row is overwritten only once the read point has left it
      if (live_q && row_write_q) begin
        a_no_overwrite_unread : assert (lag <= ADDR_W'(DEPTH));
      end
      if (live_q && overrun_q) begin
        a_overrun_jumps : assert (read_addr == write_addr);
      end
    end
  end

endmodule
