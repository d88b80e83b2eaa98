module dzh_pcs_tx_gbx_chk (
    input logic        clk,
    input logic        rst,
    input logic        rate_25g,
    input logic [ 6:0] hold_bits,
    input logic        load_one,
    input logic        load_two,
    input logic [ 1:0] head_valid,
    input logic [ 1:0] pop_count,
    input logic [65:0] block_a,
    input logic [65:0] block_b
);

  localparam logic [65:0] ERROR_BLOCK = {{8{7'h1E}}, 8'h1E, 2'b01};
  localparam logic [9:0] START_HEAD = {8'h78, 2'b01};

  logic [7:0] loaded_bits;
  logic       last_error;

  assign loaded_bits = load_two ? 8'd132 : load_one ? 8'd66 : 8'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_error <= 1'b0;
    end else if (load_two) begin
      last_error <= block_b == ERROR_BLOCK;
    end else if (load_one) begin
      last_error <= block_a == ERROR_BLOCK;
    end
  end

  // bit buffer
  a_hold_range :
  assert property (@(posedge clk) disable iff (rst) hold_bits < 7'd66);

  a_word_filled :
  assert property (@(posedge clk) disable iff (rst)
      8'(hold_bits) + loaded_bits >= (rate_25g ? 8'd80 : 8'd32));

  a_two_loads_at_25g :
  assert property (@(posedge clk) disable iff (rst) load_two |-> rate_25g && load_one);

  // queue
  a_pop_held :
  assert property (@(posedge clk) disable iff (rst)
      pop_count <= 2'(head_valid[0]) + 2'(head_valid[1]) && pop_count <= 2'(load_one) + 2'(load_two));

  // a start right after an error block is decoded as an error by a clause 49 receiver
  a_idle_after_error_a :
  assert property (@(posedge clk) disable iff (rst)
      load_one && last_error |-> block_a[9:0] != START_HEAD);

  a_idle_after_error_b :
  assert property (@(posedge clk) disable iff (rst)
      load_two && block_a == ERROR_BLOCK |-> block_b[9:0] != START_HEAD);

endmodule
