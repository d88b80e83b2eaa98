module dzh_feed_chk
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
#(
    parameter int VENUE = 0
) (
    input logic                                               clk,
    input logic                                               rst,
    input dzh_msg_t                                           msg,
    input dzh_feed_event_t                                    gap_event,
    input dzh_feed_event_t                                    malformed_event,
    input logic                                               expected_load,
    input logic            [     SEQ_W-1:0]                   expected_value,
    input logic                                               flush_collision,
    input logic                                               verdict_lost,
    input logic            [           1:0]                   payload_overlap,
    input logic            [           1:0]                   record_starved,
    input dzh_settle_t                                        settle         [2],
    input logic            [           1:0][SETTLE_SLOTS-1:0] owed_valid,
    input logic            [           1:0][SETTLE_SLOTS-1:0] owed_waiting,
    input logic            [FRAME_ID_W-1:0]                   owed_frame     [2][SETTLE_SLOTS]
);

  // one start and one key per cycle
  assert property (@(posedge clk) disable iff (rst) !(msg[0].valid && msg[0].start));
  assert property (@(posedge clk) disable iff (rst) msg[1].valid |-> msg[1].start);
  assert property (@(posedge clk) disable iff (rst)
      !(msg[0].valid && msg[0].field_valid[0] && msg[1].valid && msg[1].field_valid[0]));
  assert property (@(posedge clk) disable iff (rst) (msg[0].field_valid != '0) |-> msg[0].valid);
  assert property (@(posedge clk) disable iff (rst) (msg[1].field_valid != '0) |-> msg[1].valid);
  assert property (@(posedge clk) disable iff (rst)
      (msg[1].valid && msg[1].malformed) |-> msg[1].last);
  assert property (@(posedge clk) disable iff (rst)
      (msg[0].valid && msg[0].malformed) |-> msg[0].last);

  // line buffer and verdict bookkeeping
  assert property (@(posedge clk) disable iff (rst) !flush_collision);
  assert property (@(posedge clk) disable iff (rst) !verdict_lost);
  assert property (@(posedge clk) disable iff (rst) payload_overlap == '0);
  for (genvar x = 0; x < 2; x++) begin : g_line
    assert property (@(posedge clk) disable iff (rst) record_starved[x] [* 4] |-> 1'b0);
  end

  // a settle ends the wait of every owed packet it covers in the cycle it is seen
  for (genvar x = 0; x < 2; x++) begin : g_owed_line
    for (genvar k = 0; k < SETTLE_SLOTS; k++) begin : g_owed
      a_owed_settled :
      assert property (@(posedge clk) disable iff (rst)
          owed_valid[x][k] && owed_waiting[x][k] &&
          settle_covers(
          settle[x], PORT_W'(2 * VENUE + x), owed_frame[x][k]
      ) |=> !(owed_valid[x][k] && owed_waiting[x][k]));
    end
  end

  // sequence numbers, with range events moved to the cycle their messages are shown
  dzh_feed_event_t gap_d1;
  dzh_feed_event_t gap_d2;
  dzh_feed_event_t bad_d1;
  dzh_feed_event_t bad_d2;
  logic load_d1;
  logic load_d2;
  logic [SEQ_W-1:0] value_d1;
  logic [SEQ_W-1:0] value_d2;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] expect_now;
  logic [SEQ_W-1:0] after_start;

  always_comb begin
    expect_now  = gap_d2.valid ? gap_d2.first_seq + SEQ_W'(gap_d2.count) : next_seq;
    after_start = msg[1].valid ? msg[1].seq + 1'b1 : expect_now;
  end

  assert property (@(posedge clk) disable iff (rst) msg[1].valid |-> msg[1].seq == expect_now);
  assert property (@(posedge clk) disable iff (rst) gap_d2.valid |-> gap_d2.first_seq == next_seq);
  assert property (@(posedge clk) disable iff (rst)
      bad_d2.valid |->
      (bad_d2.first_seq == after_start || bad_d2.first_seq + 1'b1 == after_start));

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_d1   <= '0;
      gap_d2   <= '0;
      bad_d1   <= '0;
      bad_d2   <= '0;
      load_d1  <= 1'b0;
      load_d2  <= 1'b0;
      next_seq <= '0;
    end else begin
      gap_d1   <= gap_event;
      gap_d2   <= gap_d1;
      bad_d1   <= malformed_event;
      bad_d2   <= bad_d1;
      load_d1  <= expected_load;
      load_d2  <= load_d1;
      value_d1 <= expected_value;
      value_d2 <= value_d1;
      if (load_d2) begin
        next_seq <= value_d2;
      end else if (bad_d2.valid) begin
        next_seq <= bad_d2.first_seq + SEQ_W'(bad_d2.count);
      end else begin
        next_seq <= after_start;
      end
    end
  end

  // numbers leave in increasing order and never after their own gap
  logic [SEQ_W-1:0] mark;
  logic [SEQ_W-1:0] mark_after_gap;

  assign mark_after_gap = gap_d2.valid ? gap_d2.first_seq + SEQ_W'(gap_d2.count) : mark;

  always_ff @(posedge clk) begin
    if (rst) begin
      mark <= '0;
    end else if (load_d2) begin
      mark <= value_d2;
    end else if (msg[1].valid) begin
      mark <= msg[1].seq + 1'b1;
    end else begin
      mark <= mark_after_gap;
    end
  end

  a_gap_above_mark :
  assert property (@(posedge clk) disable iff (rst)
      gap_d2.valid && !load_d2 |-> gap_d2.first_seq >= mark && gap_d2.count != '0);

  a_message_above_mark :
  assert property (@(posedge clk) disable iff (rst)
      msg[1].valid && !load_d2 |-> msg[1].seq >= mark_after_gap);

endmodule
