// A small buffer (8 rows of 4-bit words by default) under a free reader. The RAM is the flop model of
// dzh_ram_sp, because 128 bits stay under the macro threshold.
module dzh_fec_buf_proof #(
    parameter  int ROWS   = 8,
    parameter  int WORD_W = 4,
    localparam int DEPTH  = ROWS * 4,
    localparam int ADDR_W = $clog2(ROWS) + 4
) (
    input logic              clk,
    input logic              flush,
    input logic              write,
    input logic [WORD_W-1:0] write_word,
    input logic              follow,
    input logic              seek,
    input logic [ADDR_W-1:0] seek_addr,
    input logic [       1:0] take,
    input logic [ADDR_W-1:0] tracked_addr,
    input logic [WORD_W-1:0] tracked_word
);

  logic                          rst;
  logic                          started;
  logic [      ADDR_W-1:0]       write_addr;
  logic [      ADDR_W-1:0]       read_addr;
  logic [             1:0]       read_count;
  logic [1:0][WORD_W-1:0]        read_word;
  logic                          overrun;

  logic [ADDR_W-1:0] tracked_addr_q;
  logic [WORD_W-1:0] tracked_word_q;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    tracked_addr_q <= tracked_addr;
    tracked_word_q <= tracked_word;
  end

  assign rst = !started;

  // the tracked word and its address hold for the whole trace
  always_comb begin
    if (started) begin
      assume (tracked_addr == tracked_addr_q);
      assume (tracked_word == tracked_word_q);
    end
  end

  // the reader's side of the contract, no seek before the first word written since the flush
  logic [ADDR_W-1:0] written;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      written <= '0;
    end else if (write && written < ADDR_W'(2 * DEPTH - 1)) begin
      written <= written + 1'b1;
    end
  end

  always_comb begin
    assume (ADDR_W'(write_addr - seek_addr) <= ADDR_W'(DEPTH - 4) || !seek);
    assume (ADDR_W'(write_addr - seek_addr) <= written || !seek);
    assume (take <= read_count);
  end


  dzh_fec_buf #(
      .ROWS  (ROWS),
      .WORD_W(WORD_W)
  ) u_buf (
      .rx_clk    (clk),
      .rx_rst    (rst),
      .flush     (flush),
      .write     (write),
      .write_word(write_word),
      .write_addr(write_addr),
      .follow    (follow),
      .seek      (seek),
      .seek_addr (seek_addr),
      .take      (take),
      .read_addr (read_addr),
      .read_count(read_count),
      .read_word (read_word),
      .overrun   (overrun)
  );

  dzh_fec_buf_chk #(
      .ROWS(ROWS)
  ) u_chk (
      .rx_clk    (clk),
      .rx_rst    (rst),
      .flush     (flush),
      .write_addr(write_addr),
      .follow    (follow),
      .seek      (seek),
      .seek_addr (seek_addr),
      .take      (take),
      .read_addr (read_addr),
      .read_count(read_count),
      .row_write (u_buf.row_write),
      .overrun   (overrun)
  );

  // one tracked word: once written, and until its row is written again, a read of its address
  // returns it
  logic held;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      held <= 1'b0;
    end else if (write && write_addr == tracked_addr) begin
      held <= write_word == tracked_word;
    end else if (write && write_addr[1:0] == 2'd3
        && write_addr[ADDR_W-1:2] == ADDR_W'(tracked_addr + DEPTH) >> 2) begin
      held <= 1'b0;
    end
  end

  // invariants that make the proof inductive
  localparam int TAG_W = ADDR_W - 2;
  localparam int ROW_AW = $clog2(ROWS);

  logic [TAG_W-1:0] tracked_row;
  logic [TAG_W-1:0] write_row;
  logic [TAG_W-1:0] tracked_age;

  assign tracked_row = tracked_addr[ADDR_W-1:2];
  assign write_row = write_addr[ADDR_W-1:2];
  assign tracked_age = write_row - tracked_row;

  always_comb begin
    if (started && !rst) begin
      for (int p = 0; p < 2; p++) begin
        if (u_buf.slot_valid[p]) begin
          assert (ADDR_W'(write_addr - {u_buf.slot_row[p], 2'd3}) <= written);
          assert (TAG_W'(write_row - u_buf.slot_row[p]) >= TAG_W'(1));
          assert (TAG_W'(write_row - u_buf.slot_row[p]) <= TAG_W'(ROWS));
          assert (u_buf.slot_row[p][0] == p[0]);
        end
        if (held && u_buf.slot_valid[p] && u_buf.slot_row[p] == tracked_row) begin
          assert (u_buf.slot_data[p][tracked_addr[1:0]*WORD_W+:WORD_W] == tracked_word);
        end
      end
      assert (ADDR_W'(write_addr - read_addr) <= written);
      assert (written <= ADDR_W'(2 * DEPTH - 1));
      if (u_buf.fetch_q) begin
        assert (ADDR_W'(write_addr - {u_buf.fetch_row_q, 2'd3}) <= written);
        assert (TAG_W'(write_row - u_buf.fetch_row_q) >= TAG_W'(1));
        assert (TAG_W'(write_row - u_buf.fetch_row_q) <= TAG_W'(ROWS));
      end
      if (held) begin
        assert (ADDR_W'(write_addr - tracked_addr) <= written);
        assert (ADDR_W'(write_addr - tracked_addr) >= ADDR_W'(1));
        assert (tracked_age <= TAG_W'(ROWS));
        if (tracked_age == '0) begin
          assert (u_buf.gather[tracked_addr[1:0]] == tracked_word);
          assert (tracked_addr[1:0] != 2'd3);
        end else begin
          assert (u_buf.u_ram.g_flops.mem[tracked_row[ROW_AW-1:0]][tracked_addr[1:0]*WORD_W+:WORD_W]
              == tracked_word);
        end
        if (u_buf.fetch_q && u_buf.fetch_row_q == tracked_row) begin
          assert (u_buf.ram_rdata[tracked_addr[1:0]*WORD_W+:WORD_W] == tracked_word);
        end
      end
    end
  end

  always_comb begin
    if (started && held && read_count != 2'd0 && read_addr == tracked_addr) begin
      assert (read_word[0] == tracked_word);
    end
    if (started && held && read_count == 2'd2 && ADDR_W'(read_addr + 1'b1) == tracked_addr) begin
      assert (read_word[1] == tracked_word);
    end
  end

endmodule
