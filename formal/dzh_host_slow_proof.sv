module dzh_host_slow_proof
  import dzh_pkg::*;
#(
    parameter  int ROWS   = 64,
    parameter  int FRAMES = 4,
    localparam int ROW_AW = $clog2(ROWS)
) (
    input logic                         clk,
    input logic                         rst,
    input dzh_frame_beat_t              beat,
    input dzh_verdict_t                 verdict,
    input logic                         rx_mark,
    input logic            [  TS_W-1:0] rx_ts,
    input logic                         head_done,
    input logic                         read_request,
    input logic            [ROW_AW-1:0] read_row
);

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

  logic                          head_ready;
  logic         [    ROW_AW-1:0] head_row;
  logic         [          15:0] head_length;
  logic         [FRAME_ID_W-1:0] head_frame_id;
  logic                          head_good;
  dzh_verdict_e                  head_reason;
  logic         [      TS_W-1:0] head_stamp;
  logic                          read_grant;
  logic         [         255:0] read_data;
  logic                          dropped;

  dzh_host_slow_port #(
      .ROWS  (ROWS),
      .FRAMES(FRAMES)
  ) u_port (
      .clk          (clk),
      .rst          (rst),
      .beat         (beat),
      .verdict      (verdict),
      .rx_mark      (rx_mark),
      .rx_ts        (rx_ts),
      .head_ready   (head_ready),
      .head_row     (head_row),
      .head_length  (head_length),
      .head_frame_id(head_frame_id),
      .head_good    (head_good),
      .head_reason  (head_reason),
      .head_stamp   (head_stamp),
      .head_done    (head_done),
      .read_request (read_request),
      .read_row     (read_row),
      .read_grant   (read_grant),
      .read_data    (read_data),
      .dropped      (dropped)
  );

  // the host side finishes only a frame it was offered
  always_comb begin
    if (!head_ready) begin
      assume (!head_done);
    end
  end

  // the row write queue holds two rows, and rows and frames stay within their capacity
  always_comb begin
    if (started && !rst) begin
      assert (int'(u_port.queue_count) + int'(u_port.queue_push) - int'(u_port.queue_pop) <= 2);
      assert (int'(u_port.rows_used) <= ROWS);
      assert (int'(u_port.frame_count) <= FRAMES);
    end
  end

endmodule
