module dzh_feed_arb_model_proof
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
#(
    parameter int SEQ_BITS = 8
) (
    input logic                        clk,
    input logic                        rst,
    input dzh_feed_beat_t              head_line     [2],
    input dzh_link_t                   link          [2],
    input logic           [       1:0] full,
    input logic           [       1:0] empty,
    input logic                        enable,
    input logic           [      31:0] hold,
    input logic                        commit_pending,
    input logic                        walk_take,
    input logic                        walk_done,
    input logic                        deliver,
    input logic                        finish,
    input logic                        cut
);

  localparam logic [SEQ_W-1:0] SEQ_LIMIT = SEQ_W'(1) << SEQ_BITS;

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

  // Small sequence numbers (SEQ_BITS a multiple of 8), so that no packet wraps the number space.
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      for (int b = 0; b < 8 - SEQ_BITS / 8; b++) begin
        assume (head_line[x].data[b] == '0);
      end
      assume (head_line[x].data[8] == '0);
    end
  end

  logic                        busy;
  logic           [ SEQ_W-1:0] expected;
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

  // Packet-level model of the intake and the walk. A header is taken as dzh_feed_intake takes
  // it. The walk then shows the numbers from the expected one (or from the first one after a
  // gap) one at a time, and at the end of the packet either moves the expected number to the
  // packet end or, for a cut packet, leaves it after the last number shown.
  logic [SEQ_W-1:0] first_seq;
  logic [SEQ_W-1:0] end_seq;
  logic             header_accept;
  logic             in_walk;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] packet_end;
  logic [SEQ_W-1:0] mark;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      first_seq[8*(7-b)+:8] = head.data[b];
    end
    end_seq = first_seq + SEQ_W'({head.data[8], head.data[9]});
    header_accept = !busy && !commit_pending && head.valid && accept;
  end

  assign busy = in_walk;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_walk  <= 1'b0;
      expected <= '0;
      mark     <= '0;
    end else if (header_accept) begin
      in_walk    <= 1'b1;
      packet_end <= end_seq;
      next_seq   <= accept_gap ? first_seq : expected;
      if (accept_gap) begin
        mark     <= first_seq;
        expected <= first_seq;
      end
    end else if (in_walk) begin
      if (deliver && next_seq < packet_end) begin
        next_seq <= next_seq + 1'b1;
        expected <= next_seq + 1'b1;
        mark     <= next_seq + 1'b1;
      end
      if (finish) begin
        in_walk <= 1'b0;
        if (!cut) begin
          expected <= packet_end;
          mark     <= packet_end;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      // an accepted packet brings at least one new number
      if (header_accept) begin
        assert (end_seq > expected);
        if (accept_gap) begin
          assert (first_seq > expected);
        end else begin
          assert (first_seq <= expected);
        end
      end

      // numbers are shown in increasing order, never twice and never after their gap
      if (in_walk && deliver && next_seq < packet_end) begin
        assert (next_seq >= mark);
      end
      assert (expected == mark);
      assert (expected < 2 * SEQ_LIMIT);
      if (in_walk) begin
        assert (next_seq <= packet_end);
        assert (packet_end < 2 * SEQ_LIMIT);
        assert (expected <= next_seq);
      end
    end
  end

endmodule
