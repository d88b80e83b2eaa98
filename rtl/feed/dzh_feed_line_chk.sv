module dzh_feed_line_chk
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    /* verilator lint_off UNUSEDSIGNAL */
    input dzh_verdict_t                        verdict,
    input dzh_feed_beat_t                      head,
    /* verilator lint_on UNUSEDSIGNAL */
    input dzh_settle_t                         settle,
    input dzh_feed_packet_t                    in_packet,
    input logic                                accept_new,
    input logic                                slot_take,
    input logic                                slot_full,
    input logic             [SETTLE_SLOTS-1:0] slot_valid,
    input logic             [SETTLE_SLOTS-1:0] slot_settled,
    input logic             [      PORT_W-1:0] slot_port   [SETTLE_SLOTS],
    input logic             [  FRAME_ID_W-1:0] slot_frame  [SETTLE_SLOTS]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // every waiting record in the RAM has a slot
  a_slot_room :
  assert property (!(slot_take && slot_full));

  // a settle that covers a waiting record ends its wait in the cycle it is seen
  a_head_settled :
  assert property (head.valid && head.packet.verdict_waiting |-> !settle_covers(
      settle, head.packet.port, head.packet.frame_id
  ));

  a_newest_settled :
  assert property (in_packet.verdict_waiting && !accept_new && settle_covers(
      settle, in_packet.port, in_packet.frame_id
  ) |=> !in_packet.verdict_waiting && in_packet.verdict_valid);

  for (genvar k = 0; k < SETTLE_SLOTS; k++) begin : g_slot
    a_slot_settled :
    assert property (slot_valid[k] && !slot_settled[k] && settle_covers(
        settle, slot_port[k], slot_frame[k]
    ) |=> slot_settled[k] || !slot_valid[k]);
  end

  // Only a waiting verdict is settled. The head keeps a final verdict, and takes one only from a
  // verdict or from the settle of its waiting verdict.
  dzh_feed_packet_t head_before;
  logic head_before_valid;

  always_ff @(posedge clk) begin
    head_before <= head.packet;
    head_before_valid <= !rst && head.valid;
  end

  logic same_head;
  assign same_head = head.valid && head_before_valid &&
      head.packet.frame_id == head_before.frame_id && head.packet.port == head_before.port;

  a_final_kept :
  assert property (same_head && head_before.verdict_valid |->
      head.packet.verdict_valid && head.packet.verdict_good == head_before.verdict_good);

  a_final_from_verdict :
  assert property (same_head && !head_before.verdict_valid && !head_before.verdict_waiting &&
      head.packet.verdict_valid |->
      verdict.valid && verdict.port == head.packet.port &&
      verdict.frame_id == head.packet.frame_id);

  a_final_from_settle :
  assert property (same_head && head_before.verdict_waiting && head.packet.verdict_valid |->
      settle_covers(
      settle, head.packet.port, head.packet.frame_id
  ) && head.packet.verdict_good == !settle.cancel);

endmodule
