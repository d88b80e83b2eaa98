module dzh_ord_seq_proof
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          tx_ready,
    input logic                                          tx_end_commit,
    input logic                                          tx_end_aborted,
    input logic         [          TS_W-1:0]             tx_ts,
    input logic                                          tx_rate_25g,
    input logic                                          tx_fec,
    input logic                                          host_ready,
    input logic                                          host_buf,
    input host_desc_t                                    host_desc,
    input logic                                          host_beat_valid,
    input logic         [        BEAT_W-1:0]             host_beat_data,
    input dzh_order_t   [    RISK_LANES-1:0]             lane_order,
    input queue_entry_t [    RISK_LANES-1:0]             lane_entry,
    input logic         [    RISK_LANES-1:0]             lane_bypass,
    input logic         [  NUM_SESSIONS-1:0]             head_release,
    input logic         [  NUM_SESSIONS-1:0]             head_drop,
    input queue_entry_t [  NUM_SESSIONS-1:0]             head_entry,
    input logic         [  NUM_SESSIONS-1:0][      31:0] ack,
    input logic         [  NUM_SESSIONS-1:0][      15:0] window,
    input logic         [  NUM_SESSIONS-1:0][      15:0] ipid,
    input logic         [  NUM_SESSIONS-1:0]             tmpl_active,
    input tmpl_fmt_t    [  NUM_SESSIONS-1:0]             tmpl_fmt,
    input logic         [  NUM_SESSIONS-1:0][BEAT_W-1:0] tmpl_beat0,
    input logic         [  NUM_SESSIONS-1:0][      15:0] tmpl_ip_csum,
    input logic         [  NUM_SESSIONS-1:0][      19:0] tmpl_tcp_part,
    input logic         [  NUM_SESSIONS-1:0][      15:0] tmpl_ip_sum,
    input logic         [  NUM_SESSIONS-1:0][      15:0] tmpl_tcp_sum,
    input logic         [  NUM_SESSIONS-1:0][      15:0] tmpl_bytes,
    input logic         [         ROW_W-1:0]             tmpl_read_data,
    input dzh_verdict_t [NUM_FEED_PORTS-1:0]             verdict,
    input dzh_settle_t  [NUM_FEED_PORTS-1:0]             settle,
    input logic                                          log_pop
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

  // dzh_ord_txi passes session frames of existing sessions only, and risk names existing ones
  always_comb begin
    if (host_desc.session_mode) begin
      assume (int'(host_desc.session) < NUM_SESSIONS);
    end
    for (int l = 0; l < RISK_LANES; l++) begin
      assume (int'(lane_order[l].dec.session) < NUM_SESSIONS);
    end
  end

  // session send pointers, loaded as dzh_ord_sess loads them from one port, a return after an
  // allocation
  logic [NUM_SESSIONS-1:0][31:0] snd_nxt;
  logic [NUM_SESSIONS-1:0][31:0] order_next;

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      order_next[s] = snd_nxt[s] + 32'(tmpl_bytes[s]);
    end
  end

  dzh_tx_beat_t                            tx_beat;
  logic                                    tx_abort_req;
  logic                                    host_start;
  logic                                    host_release;
  logic                                    host_release_buf;
  logic                                    pop_valid;
  logic           [         SESSION_W-1:0] pop_session;
  logic                                    bypass_valid;
  logic           [$clog2(RISK_LANES)-1:0] bypass_lane;
  logic                                    alloc_valid;
  logic           [         SESSION_W-1:0] alloc_session;
  logic           [                  31:0] alloc_seq;
  logic           [                  15:0] alloc_ipid;
  logic                                    return_valid;
  logic           [         SESSION_W-1:0] return_session;
  logic           [                  31:0] return_seq;
  logic           [                  15:0] return_ipid;
  dzh_tx_start_t                           tx_start;
  logic                                    tmpl_read_en;
  logic           [           TMPL_AW-1:0] tmpl_read_addr;
  logic                                    log_ready;
  hold_entry_t                             log_entry;
  dzh_tx_status_e                          log_status;
  logic                                    count_frame;
  logic                                    count_host;
  logic                                    count_abort;
  logic                                    count_pending;
  logic           [                  31:0] host_seq;
  logic                                    hold_overflow;
  logic                                    host_beat_pop;

  dzh_ord_port #(
      .ORDER(1'b1)
  ) u_port (
      .clk             (clk),
      .rst             (rst),
      .tx_beat         (tx_beat),
      .tx_ready        (tx_ready),
      .tx_end_commit   (tx_end_commit),
      .tx_end_aborted  (tx_end_aborted),
      .tx_ts           (tx_ts),
      .tx_abort_req    (tx_abort_req),
      .tx_rate_25g     (tx_rate_25g),
      .tx_fec          (tx_fec),
      .host_ready      (host_ready),
      .host_buf        (host_buf),
      .host_desc       (host_desc),
      .host_start      (host_start),
      .host_release    (host_release),
      .host_release_buf(host_release_buf),
      .host_beat_valid (host_beat_valid),
      .host_beat_data  (host_beat_data),
      .host_beat_pop   (host_beat_pop),
      .lane_order      (lane_order),
      .lane_entry      (lane_entry),
      .lane_bypass     (lane_bypass),
      .head_release    (head_release),
      .head_drop       (head_drop),
      .head_entry      (head_entry),
      .pop_valid       (pop_valid),
      .pop_session     (pop_session),
      .bypass_valid    (bypass_valid),
      .bypass_lane     (bypass_lane),
      .snd_nxt         (snd_nxt),
      .ipid            (ipid),
      .order_next      (order_next),
      .ack             (ack),
      .window          (window),
      .alloc_valid     (alloc_valid),
      .alloc_session   (alloc_session),
      .alloc_seq       (alloc_seq),
      .alloc_ipid      (alloc_ipid),
      .return_valid    (return_valid),
      .return_session  (return_session),
      .return_seq      (return_seq),
      .return_ipid     (return_ipid),
      .tx_start        (tx_start),
      .tmpl_active     (tmpl_active),
      .tmpl_fmt        (tmpl_fmt),
      .tmpl_beat0      (tmpl_beat0),
      .tmpl_ip_csum    (tmpl_ip_csum),
      .tmpl_tcp_part   (tmpl_tcp_part),
      .tmpl_ip_sum     (tmpl_ip_sum),
      .tmpl_tcp_sum    (tmpl_tcp_sum),
      .tmpl_bytes      (tmpl_bytes),
      .tmpl_read_en    (tmpl_read_en),
      .tmpl_read_addr  (tmpl_read_addr),
      .tmpl_read_data  (tmpl_read_data),
      .verdict         (verdict),
      .settle          (settle),
      .log_ready       (log_ready),
      .log_entry       (log_entry),
      .log_status      (log_status),
      .log_pop         (log_pop),
      .count_frame     (count_frame),
      .count_host      (count_host),
      .count_abort     (count_abort),
      .count_pending   (count_pending),
      .host_seq        (host_seq),
      .hold_overflow   (hold_overflow)
  );

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (rst) begin
        snd_nxt[s] <= '0;
      end else if (return_valid && return_session == SESSION_W'(s)) begin
        snd_nxt[s] <= return_seq;
      end else if (alloc_valid && alloc_session == SESSION_W'(s)) begin
        snd_nxt[s] <= alloc_seq;
      end
    end
  end

  // risk's log room keeps every order port from starting or dropping an order into a full hold
  always_comb begin
    assume (!hold_overflow);
  end

  // the log takes an order only once it has ended, a wider rule than the ready of the port
  always_comb begin
    assume (!log_pop || (u_port.hold_count != '0 && u_port.head_hold.ended));
  end

  // hold entries between the log read pointer and the write pointer
  localparam int HOLD_W = $clog2(LOG_HOLD);

  logic [LOG_HOLD-1:0] held_slot;

  always_comb begin
    for (int h = 0; h < LOG_HOLD; h++) begin
      held_slot[h] = (HOLD_W + 1)'(HOLD_W'(HOLD_W'(h) - u_port.hold_read)) < u_port.hold_count;
    end
  end

  // frames started and not yet past end_commit, oldest first
  typedef struct packed {
    logic                 session_frame;
    logic                 abortable;
    logic [SESSION_W-1:0] session;
    logic [31:0]          seq;
    logic [15:0]          bytes;
  } frame_t;

  frame_t      [1:0] frame;
  frame_t            new_frame;
  logic        [1:0] open_count;
  logic              starting;
  logic              ending;
  logic              order_start;
  logic              resend;
  logic              drop;
  logic              keep;
  dzh_vstate_e       start_vstate;

  // ranges kept by orders aborted for a pending trigger state, one per session at most
  logic        [NUM_SESSIONS-1:0]       kept;
  logic        [NUM_SESSIONS-1:0][31:0] kept_seq;
  logic        [NUM_SESSIONS-1:0][15:0] kept_bytes;
  logic        [NUM_SESSIONS-1:0][HOLD_W-1:0] kept_slot;

  assign starting = count_frame;
  assign order_start = count_frame && !count_host;
  assign ending = tx_end_commit && open_count != 2'd0;
  assign resend = u_port.start_resend;
  assign drop = u_port.drop_resend;
  assign start_vstate = resend ? u_port.kept_q.entry.vstate :
      bypass_valid ? lane_entry[bypass_lane].entry.vstate : head_entry[pop_session].entry.vstate;

  always_comb begin
    new_frame = '0;
    new_frame.session_frame = order_start || (count_host && host_desc.session_mode);
    new_frame.abortable = order_start && start_vstate != VSTATE_GOOD;
    new_frame.session = alloc_session;
    new_frame.seq = u_port.start_value[F_SEQ];
    new_frame.bytes = resend ? kept_bytes[alloc_session] : tx_start.bytes;
  end

  // pcs_tx ends the open frames in start order, each no earlier than the cycle after its start
  always_comb begin
    if (open_count == 2'd0) begin
      assume (!tx_end_commit);
    end
  end

  // pcs_tx aborts a frame only if abort_req was asserted since the previous end_commit. The
  // request is not tied to fcs_waiting here, which only widens the environment.
  logic abort_seen;

  always_ff @(posedge clk) begin
    if (rst || tx_end_commit) begin
      abort_seen <= 1'b0;
    end else if (tx_abort_req) begin
      abort_seen <= 1'b1;
    end
  end

  always_comb begin
    if (tx_end_commit && tx_end_aborted) begin
      assume (abort_seen || tx_abort_req);
    end
  end

  assign keep = ending && tx_end_aborted && frame[0].abortable && u_port.pending_abort;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (rst) begin
        kept[s] <= 1'b0;
      end else if (keep && frame[0].session == SESSION_W'(s)) begin
        kept[s] <= 1'b1;
        kept_seq[s] <= frame[0].seq;
        kept_bytes[s] <= frame[0].bytes;
        kept_slot[s] <= u_port.open_frame[0].hold_index;
      end else if ((resend && alloc_session == SESSION_W'(s)) ||
                   (drop && return_session == SESSION_W'(s))) begin
        kept[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + 2'(starting) - 2'(ending);
      if (ending) begin
        frame[0] <= frame[1];
      end
      if (starting) begin
        frame[1'(open_count-2'(ending))] <= new_frame;
      end
    end
  end

  // sent_end is where the next committed frame of each session must begin, and next_seq is
  // where the next allocation must begin, behind any open frame of the session
  logic [NUM_SESSIONS-1:0][31:0] sent_end;
  logic [NUM_SESSIONS-1:0][31:0] next_seq;
  logic [            31:0]       second_seq;

  always_comb begin
    next_seq = sent_end;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (kept[s]) begin
        next_seq[s] = kept_seq[s] + 32'(kept_bytes[s]);
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < open_count && frame[i].session_frame) begin
        next_seq[frame[i].session] = frame[i].seq + 32'(frame[i].bytes);
      end
    end
    second_seq = (frame[0].session_frame && frame[0].session == frame[1].session) ?
        frame[0].seq + 32'(frame[0].bytes) : sent_end[frame[1].session];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_end <= '0;
    end else if (ending && frame[0].session_frame && !tx_end_aborted) begin
      sent_end[frame[0].session] <= frame[0].seq + 32'(frame[0].bytes);
    end
  end

  // sequence checks
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (alloc_valid == (starting && new_frame.session_frame && !resend));
      if (alloc_valid) begin
        assert (!kept[alloc_session]);
        assert (new_frame.seq == next_seq[alloc_session]);
        assert (alloc_seq == new_frame.seq + 32'(new_frame.bytes));
        assert (!return_valid || (drop && return_session != alloc_session));
      end
      if (resend) begin
        assert (starting && kept[alloc_session]);
        assert (new_frame.seq == kept_seq[alloc_session]);
        assert (!new_frame.abortable);
      end
      if (ending && frame[0].session_frame && !tx_end_aborted) begin
        assert (frame[0].seq == sent_end[frame[0].session]);
      end
      assert (return_valid == ((ending && tx_end_aborted && frame[0].session_frame && !keep) ||
                               drop));
      if (return_valid && !drop) begin
        assert (return_session == frame[0].session);
        assert (return_seq == frame[0].seq);
      end
      if (drop) begin
        assert (!ending && kept[return_session]);
        assert (return_seq == kept_seq[return_session]);
      end
    end
  end

  // induction support
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (open_count != 2'd3);
      assert (open_count == u_port.open_count);
      if (open_count == 2'd2) begin
        assert (!frame[0].abortable);
        if (frame[1].session_frame) begin
          assert (frame[1].seq == second_seq);
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < open_count) begin
          assert (u_port.open_frame[i].session_frame == frame[i].session_frame);
          assert (u_port.open_frame[i].abortable == frame[i].abortable);
          assert (u_port.open_frame[i].order || !frame[i].abortable);
          assert (frame[i].session_frame || !u_port.open_frame[i].order);
          if (frame[i].session_frame) begin
            assert (int'(frame[i].session) < NUM_SESSIONS);
            assert (u_port.open_frame[i].session == frame[i].session);
            assert (u_port.open_frame[i].bytes == frame[i].bytes);
          end
        end
      end
      if (open_count != 2'd0 && frame[0].session_frame) begin
        assert (frame[0].seq == sent_end[frame[0].session]);
      end
      assert (u_port.flight_open == (open_count != 2'd0 && frame[1'(open_count-2'd1)].abortable));
      if (tx_abort_req || abort_seen) begin
        assert (open_count != 2'd0 && frame[0].abortable);
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        assert (snd_nxt[s] == next_seq[s]);
        assert (u_port.session_held[s] == kept[s]);
        if (kept[s]) begin
          assert (sent_end[s] == kept_seq[s]);
          for (int i = 0; i < 2; i++) begin
            if (2'(i) < open_count && frame[i].session_frame) begin
              assert (frame[i].session != SESSION_W'(s));
            end
          end
        end
      end

      assert (32'(u_port.hold_count) <= LOG_HOLD);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (kept[s]) begin
          assert (u_port.resend_wait[kept_slot[s]]);
          assert (u_port.hold[kept_slot[s]].session == SESSION_W'(s));
        end
      end
      assert (u_port.hold_write == HOLD_W'(32'(u_port.hold_read) + 32'(u_port.hold_count)));

      // a kept order sits in its own hold entry, which the log cannot take before it ends
      for (int h = 0; h < LOG_HOLD; h++) begin
        if (u_port.resend_wait[h]) begin
          assert (held_slot[h] && !u_port.hold[h].ended);
          assert (int'(u_port.hold[h].session) < NUM_SESSIONS);
          assert (kept[u_port.hold[h].session]);
          assert (kept_slot[u_port.hold[h].session] == HOLD_W'(h));
          assert (u_port.hold[h].seq == kept_seq[u_port.hold[h].session]);
          assert (u_port.hold[h].bytes == kept_bytes[u_port.hold[h].session]);
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < open_count && u_port.open_frame[i].order) begin
          assert (held_slot[u_port.open_frame[i].hold_index]);
          assert (!u_port.hold[u_port.open_frame[i].hold_index].ended);
          assert (!u_port.resend_wait[u_port.open_frame[i].hold_index]);
          assert (u_port.hold[u_port.open_frame[i].hold_index].seq == frame[i].seq);
          assert (u_port.hold[u_port.open_frame[i].hold_index].session == frame[i].session);
          assert (u_port.hold[u_port.open_frame[i].hold_index].bytes == frame[i].bytes);
        end
      end
      if (open_count == 2'd2 && u_port.open_frame[0].order && u_port.open_frame[1].order) begin
        assert (u_port.open_frame[0].hold_index != u_port.open_frame[1].hold_index);
      end
      if (u_port.kept_valid_q) begin
        assert (u_port.resend_wait[u_port.kept_index_q]);
        assert (u_port.kept_q.session == u_port.hold[u_port.kept_index_q].session);
        assert (u_port.kept_q.seq == u_port.hold[u_port.kept_index_q].seq);
        assert (u_port.kept_q.bytes == u_port.hold[u_port.kept_index_q].bytes);
        if (!u_port.kept_bad_q) begin
          assert (u_port.kept_q.entry.vstate == VSTATE_GOOD);
        end
      end
    end
  end

endmodule
