module dzh_mac_rx_chk
  import dzh_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input dzh_line_beat_t  line_beat,
    input dzh_frame_beat_t frame_beat,
    input dzh_verdict_t    verdict,
    input dzh_settle_t     settle,
    input logic            in_frame
);

  logic                  closing;
  logic                  out_open;
  logic [FRAME_ID_W-1:0] out_id;

  assign closing = line_beat.valid && (line_beat.term || line_beat.cut) && (in_frame || line_beat.start);

  function automatic logic contiguous(input logic [LANES-1:0] keep);
    logic [LANES:0] low;
    low = {1'b0, keep} + {{LANES{1'b0}}, keep & ~(keep - 1'b1)};
    return (low & {1'b0, keep}) == '0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
    end else if (frame_beat.valid) begin
      out_open <= !frame_beat.last;
      out_id   <= frame_beat.frame_id;
    end
  end

  // input rules kept by the rx pcs
  a_no_restart :
  assert property (@(posedge clk) disable iff (rst) line_beat.valid && line_beat.start |-> !in_frame);

  // verdict timing
  a_verdict_after_close :
  assert property (@(posedge clk) disable iff (rst) closing |-> ##2 verdict.valid);

  a_verdict_only_after_close :
  assert property (@(posedge clk) disable iff (rst) verdict.valid |-> $past(closing, 2));

  a_verdict_consistent :
  assert property (@(posedge clk) disable iff (rst)
      verdict.valid |-> verdict.good == (verdict.reason == VERDICT_GOOD));

  // one frame per beat
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst) frame_beat.valid |-> contiguous(
      frame_beat.keep
  ));

  a_first_opens :
  assert property (@(posedge clk) disable iff (rst) frame_beat.valid |-> frame_beat.first == !out_open);

  a_same_frame :
  assert property (@(posedge clk) disable iff (rst)
      frame_beat.valid && out_open |-> frame_beat.frame_id == out_id);

  a_first_has_bytes :
  assert property (@(posedge clk) disable iff (rst) frame_beat.valid && frame_beat.first |-> frame_beat.keep != '0);

  a_empty_only_last :
  assert property (@(posedge clk) disable iff (rst) frame_beat.valid && frame_beat.keep == '0 |-> frame_beat.last);

  // waiting verdicts, each settled once in id order by a later settle event
  localparam int HELD = 64;
  localparam int HELD_W = $clog2(HELD);

  logic [FRAME_ID_W-1:0] held_id        [HELD];
  logic [    HELD_W-1:0] held_head;
  logic [      HELD_W:0] held_count;
  logic [      HELD_W:0] covered;
  logic                  settle_match;
  logic                  settle_overlap;

  function automatic logic id_inside(logic [FRAME_ID_W-1:0] id, dzh_settle_t event_in);
    return FRAME_ID_W'(id - event_in.first_id) <= FRAME_ID_W'(event_in.last_id - event_in.first_id);
  endfunction

  always_comb begin
    logic open_run;
    covered = '0;
    open_run = 1'b1;
    settle_overlap = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      if ((HELD_W + 1)'(i) < held_count) begin
        if (open_run && id_inside(held_id[HELD_W'(held_head+HELD_W'(i))], settle)) begin
          covered = covered + 1'b1;
        end else if (id_inside(held_id[HELD_W'(held_head+HELD_W'(i))], settle)) begin
          settle_overlap = 1'b1;
        end else begin
          open_run = 1'b0;
        end
      end
    end
    settle_match = covered != '0 && held_id[held_head] == settle.first_id
        && held_id[HELD_W'(held_head+HELD_W'(covered)-1'b1)] == settle.last_id;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_head  <= '0;
      held_count <= '0;
    end else begin
      logic [  HELD_W:0] count;
      logic [HELD_W-1:0] start;
      count = held_count;
      start = held_head;
      if (settle.valid) begin
        count = count - covered;
        start = start + HELD_W'(covered);
      end
      if (verdict.valid && verdict.waiting) begin
        held_id[HELD_W'(start+HELD_W'(count))] <= verdict.frame_id;
        count = count + 1'b1;
      end
      held_head  <= start;
      held_count <= count;
    end
  end

  logic fec_close;

  always_ff @(posedge clk) begin
    fec_close <= line_beat.fec && closing;
  end

  a_waiting_on_fec :
  assert property (@(posedge clk) disable iff (rst) verdict.valid && verdict.waiting |-> $past(
      fec_close
  ) && verdict.good);

  a_waiting_room :
  assert property (@(posedge clk) disable iff (rst)
      verdict.valid && verdict.waiting |-> held_count < (HELD_W + 1)'(HELD));

  a_settle_in_order :
  assert property (@(posedge clk) disable iff (rst) settle.valid |-> settle_match && !settle_overlap);

  a_settle_after_verdict :
  assert property (@(posedge clk) disable iff (rst)
      settle.valid && verdict.valid && verdict.waiting |-> !id_inside(
      verdict.frame_id, settle
  ));

endmodule
