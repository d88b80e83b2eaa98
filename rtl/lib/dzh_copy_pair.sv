module dzh_copy_pair #(
    parameter int ENTRIES = 8,
    parameter int ROWS = 1024,
    parameter int WIDTH = 32,
    localparam int ROW_AW = $clog2(ROWS)
) (
    input logic clk,
    input logic rst,

    // write buffer as the owner holds it
    input  logic [ENTRIES-1:0][       1:0] pending,
    input  logic [ENTRIES-1:0][ROW_AW-1:0] entry_row,
    input  logic [ENTRIES-1:0][ WIDTH-1:0] entry_data,
    output logic [ENTRIES-1:0][       1:0] written,

    // read, data of the copy read in the next cycle
    input  logic              read_en,
    input  logic [ROW_AW-1:0] read_row,
    output logic [ WIDTH-1:0] read_data,

    input logic              sweep_en,
    input logic [ROW_AW-1:0] sweep_row
);

  localparam int COUNT_W = $clog2(ENTRIES + 1);

  // read steering, to the copy with fewer writes waiting
  logic [COUNT_W-1:0] waiting   [2];
  logic               read_copy;
  logic               tie_copy;

  always_comb begin
    waiting[0] = '0;
    waiting[1] = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      waiting[0] += COUNT_W'(pending[e][0]);
      waiting[1] += COUNT_W'(pending[e][1]);
    end
    if (waiting[0] == waiting[1]) begin
      read_copy = tie_copy;
    end else begin
      read_copy = waiting[1] < waiting[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tie_copy <= 1'b0;
    end else if (read_en) begin
      tie_copy <= !read_copy;
    end
  end

  // drain, each copy writes its lowest waiting entry when not read
  logic [1:0][ENTRIES-1:0] drain;
  logic [1:0]              drain_any;
  logic [1:0][ ROW_AW-1:0] drain_row;
  logic [1:0][  WIDTH-1:0] drain_data;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      drain[c] = '0;
      drain_row[c] = '0;
      drain_data[c] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (pending[e][c]) begin
          drain[c] = '0;
          drain[c][e] = 1'b1;
          drain_row[c] = entry_row[e];
          drain_data[c] = entry_data[e];
        end
      end
      drain_any[c] = |drain[c] && !(read_en && read_copy == c[0]) && !sweep_en;
      for (int e = 0; e < ENTRIES; e++) begin
        written[e][c] = drain_any[c] && drain[c][e];
      end
    end
  end

  // two copies with the same contents
  logic [      1:0]             ram_en;
  logic [      1:0]             ram_we;
  logic [      1:0][ROW_AW-1:0] ram_addr;
  logic [      1:0][ WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0]             ram_rdata   [2];
  logic                         read_copy_q;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (sweep_en) begin
        ram_en[c]    = 1'b1;
        ram_we[c]    = 1'b1;
        ram_addr[c]  = sweep_row;
        ram_wdata[c] = '0;
      end else if (read_en && read_copy == c[0]) begin
        ram_en[c]    = 1'b1;
        ram_we[c]    = 1'b0;
        ram_addr[c]  = read_row;
        ram_wdata[c] = '0;
      end else begin
        ram_en[c]    = drain_any[c];
        ram_we[c]    = 1'b1;
        ram_addr[c]  = drain_row[c];
        ram_wdata[c] = drain_data[c];
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    dzh_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[c]),
        .we   (ram_we[c]),
        .addr (ram_addr[c]),
        .wdata(ram_wdata[c]),
        .rdata(ram_rdata[c])
    );
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_copy_q <= read_copy;
    end
  end

  // an entry leaves the buffer only when both copies hold it, so a read that
  // misses the buffer finds the latest data in either copy
  assign read_data = read_copy_q ? ram_rdata[1] : ram_rdata[0];

endmodule
