module dzh_feed_arb_proof
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
#(
    parameter int SEQ_BITS   = 8,
    parameter int COUNT_BITS = 2
) (
    input logic                            clk,
    input logic                            rst,
    input dzh_feed_beat_t                  head_line     [2],
    input dzh_link_t                       link          [2],
    input logic            [          1:0] full,
    input logic            [          1:0] empty,
    input logic                            enable,
    input logic            [         31:0] hold,
    input logic                            stall,
    input logic                            commit_pending,
    input dzh_msg_type_t                   type_entry,
    input dzh_field_desc_t [NUM_SLOTS-1:0] desc,
    input dzh_verdict_t                    verdict       [2],
    input dzh_settle_t                     settle        [2]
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

  // Sequence numbers and message counts are kept small to keep the search short. Packet
  // contents, verdicts, link state, fullness and the hold are otherwise free in every cycle.
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      for (int b = 0; b < 8 - (SEQ_BITS + 7) / 8; b++) begin
        assume (head_line[x].data[b] == '0);
      end
      assume (head_line[x].data[8] == '0);
      assume (head_line[x].data[9] < 8'(1 << COUNT_BITS));
    end

    // field descriptors only steer field slots, which play no part in the numbering
    assume (desc == '0);
  end

  // arbiter, intake and walk as in dzh_feed
  logic                        busy;
  logic           [ SEQ_W-1:0] expected;
  logic                        walk_take;
  logic                        walk_done;
  logic                        sel;
  dzh_feed_beat_t              head;
  logic                        accept;
  logic                        accept_gap;
  logic           [       1:0] take_line;
  logic           [       1:0] done_line;
  logic           [       1:0] arb_duplicate;
  logic           [       1:0] arb_drop;
  logic           [       1:0] arb_short;
  logic           [       1:0] waiting;

  dzh_feed_arb u_arb (
      .clk            (clk),
      .rst            (rst),
      .head_line      (head_line),
      .link           (link),
      .full           (full),
      .empty          (empty),
      .enable         (enable),
      .hold           (hold),
      .expected       (expected),
      .busy           (busy),
      .walk_take      (walk_take),
      .walk_done      (walk_done),
      .sel            (sel),
      .head           (head),
      .accept         (accept),
      .accept_gap     (accept_gap),
      .take           (take_line),
      .done           (done_line),
      .count_duplicate(arb_duplicate),
      .count_drop     (arb_drop),
      .count_short    (arb_short),
      .waiting        (waiting)
  );

  logic                         commit;
  logic            [TYPE_W-1:0] lookup_type;
  dzh_feed_entry_t              entry;
  logic                         entry_valid;
  logic                         pop;
  logic                         walk_active;

  dzh_feed_intake u_intake (
      .clk           (clk),
      .rst           (rst),
      .head          (head),
      .take          (walk_take),
      .done          (walk_done),
      .accept        (accept),
      .accept_gap    (accept_gap),
      .commit_pending(commit_pending),
      .commit        (commit),
      .busy          (busy),
      .walk_active   (walk_active),
      .pop           (pop),
      .verdict       (verdict),
      .settle        (settle),
      .entry         (entry),
      .entry_valid   (entry_valid)
  );

  dzh_feed_walk_t  walk;
  dzh_feed_event_t gap_event;
  dzh_feed_event_t malformed_event;
  dzh_feed_event_t tainted_event;
  dzh_feed_event_t late_tainted_event[2];
  logic            count_malformed;
  logic            count_unknown;
  logic            count_message;
  logic            count_packet;

  dzh_feed_walk #(
      .VENUE(0)
  ) u_walk (
      .clk               (clk),
      .rst               (rst),
      .entry             (entry),
      .entry_valid       (entry_valid),
      .pop               (pop),
      .active            (walk_active),
      .stall             (stall),
      .lookup_type       (lookup_type),
      .type_entry        (type_entry),
      .desc              (desc),
      .verdict           (verdict),
      .settle            (settle),
      .expected_load     (1'b0),
      .expected_value    ('0),
      .expected          (expected),
      .walk              (walk),
      .gap_event         (gap_event),
      .malformed_event   (malformed_event),
      .tainted_event     (tainted_event),
      .late_tainted_event(late_tainted_event),
      .count_malformed   (count_malformed),
      .count_unknown     (count_unknown),
      .count_message     (count_message),
      .count_packet      (count_packet)
  );

  // Every number below mark has been delivered or declared a gap. A delivered message and a
  // declared gap must both start at or above it, so no number is delivered twice, none is
  // delivered after being declared a gap, and deliveries come in increasing order.
  // The walker registers the gap event, which lines it up with the first message of its packet.
  logic [SEQ_W-1:0] mark;
  logic [SEQ_W-1:0] after_gap;
  logic [SEQ_W:0] gap_end;
  logic shown;
  logic [SEQ_W-1:0] shown_seq;

  assign shown = walk.slot[1].valid;
  assign shown_seq = walk.slot[1].seq;
  assign gap_end = {1'b0, gap_event.first_seq} + (SEQ_W + 1)'(gap_event.count);
  assign after_gap = gap_event.valid ? gap_end[SEQ_W-1:0] : mark;

  always_ff @(posedge clk) begin
    if (rst) begin
      mark  <= '0;
    end else begin
      mark  <= shown ? shown_seq + 1'b1 : after_gap;
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (gap_event.valid) begin
        assert (gap_event.first_seq >= mark);
        assert (gap_event.count != '0);
        assert (!gap_end[SEQ_W]);
      end
      if (shown) begin
        assert (shown_seq >= after_gap);
      end
    end
  end

  // A settle ends the wait of every decoded packet it covers, and an owed packet without a
  // waiting verdict is left to its own verdict.
  logic [1:0][SETTLE_SLOTS-1:0] owed_due;
  logic [1:0][SETTLE_SLOTS-1:0] owed_open;

  always_ff @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < SETTLE_SLOTS; k++) begin
        owed_due[x][k] <= !rst && u_walk.owed_valid[x][k] && u_walk.owed_waiting[x][k] &&
            settle_covers(settle[x], PORT_W'(x), u_walk.owed_frame[x][k]);
        owed_open[x][k] <= !rst && u_walk.owed_valid[x][k] && !u_walk.owed_waiting[x][k] &&
            !u_walk.owed_bad[x][k] &&
            !(verdict[x].valid && verdict[x].frame_id == u_walk.owed_frame[x][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      for (int x = 0; x < 2; x++) begin
        for (int k = 0; k < SETTLE_SLOTS; k++) begin
          if (owed_due[x][k]) begin
            assert (!(u_walk.owed_valid[x][k] && u_walk.owed_waiting[x][k]));
          end
          if (owed_open[x][k]) begin
            assert (u_walk.owed_valid[x][k] && !u_walk.owed_waiting[x][k]);
            assert (!u_walk.owed_bad[x][k]);
          end
        end
      end
    end
  end

endmodule
