module dzh_copy_pair_proof (
    input logic       clk,
    input logic       rst,
    input logic       push,
    input logic       read_en,
    input logic [1:0] read_row,
    input logic       sweep_en
);

  localparam int ENTRIES = 4;
  localparam int ROWS = 4;
  localparam int ROW_AW = 2;
  localparam int TOKENS = 4;
  localparam int TOKEN_W = 3;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // owner buffer, a push takes the lowest entry with no copy waiting
  logic [ENTRIES-1:0][       1:0] pending;
  logic [ENTRIES-1:0][       1:0] written;
  logic [ENTRIES-1:0][ROW_AW-1:0] entry_row;
  logic [ENTRIES-1:0]             take;
  logic [ENTRIES-1:0]             in_use;

  always_comb begin
    take = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      in_use[e] = |pending[e];
      if (push && !in_use[e]) begin
        take = '0;
        take[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        pending[e] <= take[e] ? 2'b11 : pending[e] & ~written[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (take[e]) begin
        entry_row[e] <= ROW_AW'(e);
      end
    end
  end

  dzh_copy_pair #(
      .ENTRIES(ENTRIES),
      .ROWS   (ROWS),
      .WIDTH  (1)
  ) u_pair (
      .clk       (clk),
      .rst       (rst),
      .pending   (pending),
      .entry_row (entry_row),
      .entry_data('0),
      .written   (written),
      .read_en   (read_en),
      .read_row  (read_row),
      .read_data (),
      .sweep_en  (sweep_en),
      .sweep_row ('0)
  );

  // Push and read contract as a token bucket. The copies give two writes per cycle, a push
  // costs two (one per copy) and a read one, and the bucket holds TOKENS for bursts.
  logic [TOKEN_W-1:0] tokens;
  logic [TOKEN_W-1:0] cost;

  assign cost = TOKEN_W'(push) * 2 + TOKEN_W'(read_en);

  always_ff @(posedge clk) begin
    if (rst) begin
      tokens <= TOKEN_W'(TOKENS);
    end else if (tokens - cost + 2 > TOKEN_W'(TOKENS)) begin
      tokens <= TOKEN_W'(TOKENS);
    end else begin
      tokens <= tokens - cost + 2;
    end
  end

  always_comb begin
    if (started && !rst) begin
      assume (cost <= tokens);
      assume (!sweep_en || (!push && !read_en));
    end
  end

  // the sweep ends before the first push
  logic swept;

  always_ff @(posedge clk) begin
    if (rst) begin
      swept <= 1'b0;
    end else if (push || read_en) begin
      swept <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst && swept) begin
      assume (!sweep_en);
    end
  end

  // every push finds a free entry
  always_ff @(posedge clk) begin
    if (started && !rst && push) begin
      assert (!(&in_use));
    end
  end

endmodule
