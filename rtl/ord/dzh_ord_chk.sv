module dzh_ord_chk
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input dzh_tx_beat_t        tx_beat,
    input logic                tx_ready,
    input logic                tx_end_commit,
    input logic                tx_abort_req,
    input logic                count_frame,
    input logic                alloc_valid,
    input logic                pop_valid,
    input logic                bypass_valid,
    input logic                hold_overflow,
    input logic                start_alloc,
    input logic         [31:0] start_seq,
    input logic         [15:0] start_bytes,
    input logic         [31:0] alloc_seq,
    input logic                return_valid,
    input logic         [31:0] return_seq,
    input logic                tx_end_aborted,

    // orders kept after an abort for a pending trigger state
    input logic                        keep_range,
    input logic                        start_resend,
    input logic                        drop_resend,
    input logic [    NUM_SESSIONS-1:0] session_held,
    input logic [       SESSION_W-1:0] alloc_session,
    input logic [$clog2(LOG_HOLD)-1:0] open_hold_index,
    input logic [$clog2(LOG_HOLD)-1:0] kept_index,

    // release of abortable orders and their trigger state
    input logic                                    start_order,
    input logic                                    start_head,
    input ord_entry_t                              start_entry,
    input logic                                    start_timed,
    input logic         [        TIME_W-1:0]       start_deadline,
    input logic         [               8:0]       start_length,
    input logic                                    tx_rate_25g,
    input logic                                    tx_fec,
    input logic                                    started_any,
    input logic                                    flight_open,
    input dzh_vstate_e                             flight_vstate,
    input logic         [        PORT_W-1:0]       flight_trig_port,
    input logic         [    FRAME_ID_W-1:0]       flight_trig_frame,
    input logic                                    count_pending,
    input dzh_verdict_t [NUM_FEED_PORTS-1:0]       verdict,
    input dzh_settle_t  [NUM_FEED_PORTS-1:0]       settle
);

  logic       in_frame;
  logic [1:0] open;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      open <= '0;
    end else begin
      if (tx_beat.valid && tx_ready) begin
        in_frame <= !tx_beat.last;
      end
      open <= open + 2'(count_frame) - 2'(tx_end_commit && open != '0);
    end
  end

  // beat protocol
  no_gap :
  assert property (@(posedge clk) disable iff (rst) in_frame && tx_ready |-> tx_beat.valid);

  held :
  assert property (@(posedge clk) disable iff (rst)
    tx_beat.valid && !tx_ready |=> tx_beat.valid && $stable(
      tx_beat.data
  ) && $stable(
      tx_beat.first
  ) && $stable(
      tx_beat.last
  ) && $stable(
      tx_beat.count
  ));

  first_only_at_start :
  assert property (@(posedge clk) disable iff (rst) tx_beat.valid && in_frame |-> !tx_beat.first);

  count_full :
  assert property (@(posedge clk) disable iff (rst)
    tx_beat.valid && !tx_beat.last |-> tx_beat.count == COUNT_W'(TX_LANES));

  count_range :
  assert property (@(posedge clk) disable iff (rst)
    tx_beat.valid |-> tx_beat.count != '0 && tx_beat.count <= COUNT_W'(TX_LANES));

  // at most two frames wait for end_commit, and an abort request is never made while an
  // older frame's last block may still be waiting
  two_open :
  assert property (@(posedge clk) disable iff (rst) count_frame |-> open <= 2'd1);

  abort_oldest :
  assert property (@(posedge clk) disable iff (rst) tx_abort_req |-> open <= 2'd1);

  alloc_at_start :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> count_frame);

  // a queue head leaves, or an arriving order bypasses, but never both
  one_queue_action :
  assert property (@(posedge clk) disable iff (rst) !(pop_valid && bypass_valid));

  no_hold_overflow :
  assert property (@(posedge clk) disable iff (rst) !hold_overflow);

  // an allocation covers exactly its frame, and an abort returns exactly the range of the
  // oldest frame still waiting for end_commit
  logic [1:0][31:0] flight_seq;
  logic [1:0]       flight_alloc;
  logic             flight_pop;
  logic [1:0]       flight_slot;

  assign flight_pop  = tx_end_commit && open != '0;
  assign flight_slot = open - 2'(flight_pop);

  always_ff @(posedge clk) begin
    if (rst) begin
      flight_alloc <= '0;
    end else begin
      if (flight_pop) begin
        flight_seq[0]   <= flight_seq[1];
        flight_alloc[0] <= flight_alloc[1];
      end
      if (count_frame) begin
        flight_seq[flight_slot[0]]   <= start_seq;
        flight_alloc[flight_slot[0]] <= start_alloc;
      end
    end
  end

  a_alloc_covers_frame :
  assert property (@(posedge clk) disable iff (rst)
      start_alloc |-> alloc_valid && alloc_seq == start_seq + 32'(start_bytes));

  a_return_whole_range :
  assert property (@(posedge clk) disable iff (rst)
      return_valid && !drop_resend |-> open != '0 && flight_alloc[0] && tx_end_commit &&
      tx_end_aborted && !keep_range && return_seq == flight_seq[0]);

  // A frame aborted for a pending trigger state keeps its range until it is sent again with it,
  // or until a bad state returns it. Its session allocates nothing meanwhile.
  logic [LOG_HOLD-1:0][31:0] kept_seq;

  always_ff @(posedge clk) begin
    if (tx_end_commit && tx_end_aborted && keep_range && open != '0) begin
      kept_seq[open_hold_index] <= flight_seq[0];
    end
  end

  a_keep_no_return :
  assert property (@(posedge clk) disable iff (rst)
      tx_end_commit && tx_end_aborted && keep_range |-> !return_valid && flight_alloc[0]);

  a_resend_kept_range :
  assert property (@(posedge clk) disable iff (rst)
      start_resend |-> !alloc_valid && start_seq == kept_seq[kept_index] &&
      start_entry.vstate == VSTATE_GOOD);

  a_drop_returns_kept :
  assert property (@(posedge clk) disable iff (rst)
      drop_resend |-> return_valid && return_seq == kept_seq[kept_index] && !tx_end_commit);

  a_held_no_alloc :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> !session_held[SESSION_AW'(alloc_session)]);

  // An abortable order that starts with its trigger state pending was released by the rule, with
  // a deadline no later than the cycle before the earliest commit of its last FCS block, so its
  // verdict or settle event, due by the deadline, still aborts it. The time base advances as the
  // one of dzh_ord does, and the port mode is the one the release check saw.
  logic [TIME_W-1:0] now;
  logic              rate_seen;
  logic              fec_seen;
  logic [TIME_W-1:0] margin;

  always_ff @(posedge clk) begin
    if (rst) begin
      now <= '0;
    end else begin
      now <= now + TIME_W'(CYCLE_UNITS);
    end
    rate_seen <= tx_rate_25g;
    fec_seen  <= tx_fec;
  end

  assign margin = now + TIME_W'(commit_cycles(start_length, rate_seen, fec_seen)) *
      TIME_W'(CYCLE_UNITS) - start_deadline;

  a_release_timed :
  assert property (@(posedge clk) disable iff (rst)
      start_order && start_entry.mode == MODE_ABORTABLE && start_entry.vstate == VSTATE_PENDING
      |-> start_head && start_timed && !margin[TIME_W-1]);

  // a frame whose trigger was settled good, or got a final good verdict, before the commit check
  // is never counted as a pending abort
  logic        good_seen;
  dzh_settle_t own_settle;
  logic        good_now;

  always_comb begin
    own_settle = '0;
    good_now   = 1'b0;
    for (int p = 0; p < NUM_FEED_PORTS; p++) begin
      if (flight_trig_port == PORT_W'(p)) begin
        own_settle = settle[p];
        good_now = verdict[p].valid && verdict[p].good && !verdict[p].waiting &&
            verdict[p].frame_id == flight_trig_frame;
      end
    end
    good_now = good_now || (settle_covers(own_settle, flight_trig_port, flight_trig_frame) &&
        !own_settle.cancel);
  end

  always_ff @(posedge clk) begin
    if (rst || started_any) begin
      good_seen <= 1'b0;
    end else if (flight_open && flight_vstate == VSTATE_PENDING && good_now) begin
      good_seen <= 1'b1;
    end
  end

  a_settled_good_kept :
  assert property (@(posedge clk) disable iff (rst) good_seen |-> !count_pending);

  a_settled_good_state :
  assert property (@(posedge clk) disable iff (rst)
      good_seen |-> flight_vstate == VSTATE_GOOD);

endmodule
