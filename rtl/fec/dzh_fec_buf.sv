module dzh_fec_buf #(
    parameter int ROWS = 256,
    parameter int WORD_W = 80,
    localparam int ROW_WORDS = 4,
    localparam int DEPTH = ROWS * ROW_WORDS,
    localparam int ROW_AW = $clog2(ROWS),
    // two spare bits keep the distance between the pointers unambiguous
    localparam int ADDR_W = ROW_AW + 4
) (
    input  logic                          rx_clk,
    input  logic                          rx_rst,
    input  logic                          flush,
    input  logic                          write,
    input  logic [         WORD_W-1:0]    write_word,
    output logic [         ADDR_W-1:0]    write_addr,
    input  logic                          follow,
    input  logic                          seek,
    input  logic [         ADDR_W-1:0]    seek_addr,
    input  logic [                1:0]    take,
    output logic [         ADDR_W-1:0]    read_addr,
    output logic [                1:0]    read_count,
    output logic [                1:0][WORD_W-1:0] read_word,
    output logic                          overrun
);

  localparam int ROW_W = ROW_WORDS * WORD_W;
  localparam int TAG_W = ADDR_W - 2;

  logic [ADDR_W-1:0] read_next;
  logic [ADDR_W-1:0] write_next;
  logic              row_write;
  logic [ TAG_W-1:0] write_row;
  logic [ TAG_W-1:0] read_row;

  // gather of the row being written
  logic [ROW_WORDS-2:0][WORD_W-1:0] gather;
  logic [ROW_WORDS-1:0][WORD_W-1:0] row_data;

  assign write_row = write_addr[ADDR_W-1:2];
  assign row_write = write && write_addr[1:0] == 2'd3;
  assign row_data = {write_word, gather};
  assign write_next = write ? write_addr + 1'b1 : write_addr;

  always_ff @(posedge rx_clk) begin
    if (rx_rst || flush) begin
      write_addr <= '0;
    end else begin
      write_addr <= write_next;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (write && write_addr[1:0] != 2'd3) begin
      gather[write_addr[1:0]] <= write_word;
    end
  end

  // RAM, a row write has the port before a row fetch
  logic                 ram_en;
  logic [   ROW_AW-1:0] ram_addr;
  logic [    ROW_W-1:0] ram_rdata;
  logic                 fetch;
  logic [    TAG_W-1:0] fetch_row;
  logic                 fetch_q;
  logic [    TAG_W-1:0] fetch_row_q;

  assign ram_en   = row_write || fetch;
  assign ram_addr = row_write ? write_row[ROW_AW-1:0] : fetch_row[ROW_AW-1:0];

  dzh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (rx_clk),
      .en   (ram_en),
      .we   (row_write),
      .addr (ram_addr),
      .wdata(row_data),
      .rdata(ram_rdata)
  );

  // two row slots, one per row parity, hold the row of the read point and the next
  logic [1:0]                  slot_valid;
  logic [1:0][TAG_W-1:0]       slot_row;
  logic [1:0][ROW_W-1:0]       slot_data;
  logic [1:0]                  slot_hit;
  logic [1:0][TAG_W-1:0]       want_row;
  logic [1:0]                  want_written;
  logic [1:0]                  want_busy;

  assign read_row = read_addr[ADDR_W-1:2];
  assign want_row[0] = read_row;
  assign want_row[1] = read_row + 1'b1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slot_hit[i] = slot_valid[want_row[i][0]] && slot_row[want_row[i][0]] == want_row[i];
      want_written[i] = TAG_W'(write_row - want_row[i]) != '0
          && !(TAG_W'(write_row - want_row[i]) > TAG_W'(ROWS));
      want_busy[i] = fetch_q && fetch_row_q == want_row[i];
    end
    fetch = 1'b0;
    fetch_row = want_row[0];
    if (!row_write) begin
      if (!slot_hit[0] && want_written[0] && !want_busy[0]) begin
        fetch = 1'b1;
      end else if (!slot_hit[1] && want_written[1] && !want_busy[1]) begin
        fetch = 1'b1;
        fetch_row = want_row[1];
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst || flush) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
    end
    fetch_row_q <= fetch_row;
  end

  // A completed row also fills its slot when the reader wants it, so that a reader at the
  // write point does not wait for a fetch. A slot whose row is overwritten is dropped, so no
  // stale row can match a later tag.
  always_ff @(posedge rx_clk) begin
    if (rx_rst || flush) begin
      slot_valid <= '0;
    end else begin
      if (fetch_q && !(row_write && fetch_row_q[ROW_AW-1:0] == write_row[ROW_AW-1:0])) begin
        slot_valid[fetch_row_q[0]] <= 1'b1;
        slot_row[fetch_row_q[0]]   <= fetch_row_q;
        slot_data[fetch_row_q[0]]  <= ram_rdata;
      end
      for (int p = 0; p < 2; p++) begin
        if (row_write && slot_row[p][ROW_AW-1:0] == write_row[ROW_AW-1:0]) begin
          slot_valid[p] <= 1'b0;
        end
      end
      if (row_write && (write_row == want_row[0] || write_row == want_row[1])) begin
        slot_valid[write_row[0]] <= 1'b1;
        slot_row[write_row[0]]   <= write_row;
        slot_data[write_row[0]]  <= row_data;
      end
    end
  end

  // the two words at the read point
  logic [1:0][ADDR_W-1:0] word_addr;
  logic [1:0]             word_ready;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic [TAG_W-1:0] row;
      logic [ROW_W-1:0] data;
      word_addr[i] = read_addr + ADDR_W'(i);
      row = word_addr[i][ADDR_W-1:2];
      data = slot_data[row[0]];
      word_ready[i] = 1'b0;
      read_word[i] = data[word_addr[i][1:0]*WORD_W+:WORD_W];
      if (row == write_row) begin
        word_ready[i] = word_addr[i][1:0] < write_addr[1:0];
        read_word[i]  = gather[word_addr[i][1:0] == 2'd3 ? 2'd2 : word_addr[i][1:0]];
      end else if (slot_valid[row[0]] && slot_row[row[0]] == row) begin
        word_ready[i] = 1'b1;
      end
    end
    read_count = word_ready[0] ? (word_ready[1] ? 2'd2 : 2'd1) : 2'd0;
  end

  // read point
  // A row write that would overwrite the row of the read point abandons the words behind the
  // write point, and the read point jumps past the word written.
  logic [ADDR_W-1:0] read_step;

  assign read_step = seek ? seek_addr : read_addr + ADDR_W'(take);
  assign overrun = row_write && !follow && ADDR_W'(write_addr - read_step) >= ADDR_W'(DEPTH)
      && ADDR_W'(write_addr - read_step) < ADDR_W'(2 * DEPTH);
  assign read_next = (follow || overrun) ? write_next : read_step;

  always_ff @(posedge rx_clk) begin
    if (rx_rst || flush) begin
      read_addr <= '0;
    end else begin
      read_addr <= read_next;
    end
  end

endmodule
