module dzh_feed_intake
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    input  dzh_feed_beat_t               head,
    output logic                         take,
    output logic                         done,
    input  logic                         accept,
    input  logic                         accept_gap,
    input  logic                         commit_pending,
    output logic                         commit,
    output logic                         busy,
    input  logic                         walk_active,
    input  logic                         pop,
    /* verilator lint_off UNUSEDSIGNAL */  // reason and length are not needed here
    input  dzh_verdict_t                 verdict       [2],
    /* verilator lint_on UNUSEDSIGNAL */
    input  dzh_settle_t                  settle        [2],
    output dzh_feed_entry_t              entry,
    output logic                         entry_valid
);

  localparam int DEPTH = 2;

  logic in_packet;
  logic [1:0] held;
  dzh_feed_entry_t queue[DEPTH];
  logic [COLS-1:0][7:0] history;

  // Every beat of an accepted packet is taken whole while the queue has room. The walk never
  // holds bytes back in the line, so the take depends on registers and the head only.
  logic room;
  logic header_accept;
  logic taking;

  always_comb begin
    room = held != 2'(DEPTH);
    busy = in_packet || held != '0 || walk_active;
    commit = commit_pending && !busy;
    header_accept = !busy && !commit_pending && head.valid && accept;
    taking = header_accept || (in_packet && head.valid && room);
    take = taking;
    done = taking && head.eop;
  end

  // The verdict state is taken from the record when the header is accepted and kept for the
  // whole packet. A verdict that arrives later never turns a cut-through packet good.
  dzh_vstate_e packet_vstate;
  dzh_vstate_e beat_vstate;

  always_comb begin
    beat_vstate = packet_vstate;
    if (header_accept) begin
      beat_vstate = (head.packet.verdict_valid && head.packet.verdict_good) ? VSTATE_GOOD :
          VSTATE_PENDING;
    end
  end

  // beat over earlier bytes
  logic [COLS-1:0][7:0] view;
  dzh_feed_entry_t incoming;

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      logic [COL_W-1:0] distance;
      distance = COL_W'(c) - head.lo[COL_W-1:0];
      view[c]  = (TAKE_W'(distance) < head.count) ? head.data[c] : history[c];
    end
    incoming = '{
        gap: accept_gap,
        eop: head.eop,
        cut: head.cut,
        any: head.count != '0,
        lo: POS_W'(head.lo),
        hi: POS_W'(head.lo) + POS_W'(head.count),
        view: view,
        packet: head.packet,
        vstate: beat_vstate
    };
  end

  // verdicts and settle events that arrive while a beat waits
  dzh_feed_entry_t kept[DEPTH];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic line;
      line = queue[i].packet.port[0];
      kept[i] = queue[i];
      kept[i].packet = packet_verdict(queue[i].packet, verdict[line], settle[line]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_packet <= 1'b0;
      held <= '0;
      packet_vstate <= VSTATE_PENDING;
    end else begin
      held <= held + 2'(taking) - 2'(pop);
      packet_vstate <= beat_vstate;
      if (header_accept) begin
        in_packet <= !head.eop;
      end else if (taking && head.eop) begin
        in_packet <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue <= kept;
    if (pop && held == 2'd2) begin
      queue[0] <= kept[1];
    end
    if (taking && (held == '0 || (held == 2'd1 && pop))) begin
      queue[0] <= incoming;
    end
    if (taking && held == 2'd1 && !pop) begin
      queue[1] <= incoming;
    end
    if (taking) begin
      history <= view;
    end
  end

  assign entry = queue[0];
  assign entry_valid = held != '0;

endmodule
