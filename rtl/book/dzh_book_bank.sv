module dzh_book_bank
  import dzh_pkg::*;
#(
    parameter int ENTRIES = 8,
    localparam int ROWS = NUM_INSTR / 4,
    localparam int ROW_AW = $clog2(ROWS),
    localparam int COUNT_BITS = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    // read, data in the next cycle
    input  logic                         read_en,
    input  logic            [ROW_AW-1:0] read_row,
    output dzh_book_state_t              read_data,

    // update into the write buffer
    input logic                         push_en,
    input logic            [ROW_AW-1:0] push_row,
    input dzh_book_state_t              push_data,

    input logic              sweep_en,
    input logic [ROW_AW-1:0] sweep_row,

    output logic [COUNT_BITS-1:0] occupancy
);

  // write buffer, an entry lives while a copy still lacks it
  logic            [ENTRIES-1:0][       1:0] pending;
  logic            [ENTRIES-1:0][ROW_AW-1:0] entry_row;
  dzh_book_state_t [ENTRIES-1:0]             entry_data;
  logic            [ENTRIES-1:0][       1:0] written;

  logic            [ENTRIES-1:0]             in_use;
  logic            [ENTRIES-1:0]             push_match;
  logic            [ENTRIES-1:0]             push_free;
  logic            [ENTRIES-1:0]             push_write;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      in_use[e] = |pending[e];
      push_match[e] = in_use[e] && entry_row[e] == push_row;
    end
  end

  // merge into a matching entry, otherwise take the lowest free one
  always_comb begin
    push_free = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!in_use[e]) begin
        push_free = '0;
        push_free[e] = 1'b1;
      end
    end
    push_write = '0;
    if (push_en) begin
      push_write = (|push_match) ? push_match : push_free;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (push_write[e]) begin
          pending[e] <= 2'b11;
        end else begin
          for (int c = 0; c < 2; c++) begin
            if (written[e][c]) begin
              pending[e][c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (push_write[e]) begin
        entry_row[e]  <= push_row;
        entry_data[e] <= push_data;
      end
    end
  end

  always_comb begin
    occupancy = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      occupancy += COUNT_BITS'(in_use[e]);
    end
  end

  // two copies, the buffer wins over their read data
  dzh_book_state_t              copy_data;
  logic            [ROW_AW-1:0] read_row_q;

  dzh_copy_pair #(
      .ENTRIES(ENTRIES),
      .ROWS   (ROWS),
      .WIDTH  ($bits(dzh_book_state_t))
  ) u_copies (
      .clk       (clk),
      .rst       (rst),
      .pending   (pending),
      .entry_row (entry_row),
      .entry_data(entry_data),
      .written   (written),
      .read_en   (read_en),
      .read_row  (read_row),
      .read_data (copy_data),
      .sweep_en  (sweep_en),
      .sweep_row (sweep_row)
  );

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_row_q <= read_row;
    end
  end

  always_comb begin
    read_data = copy_data;
    for (int e = 0; e < ENTRIES; e++) begin
      if (in_use[e] && entry_row[e] == read_row_q) begin
        read_data = entry_data[e];
      end
    end
  end

endmodule
