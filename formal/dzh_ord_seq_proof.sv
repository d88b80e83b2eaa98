module dzh_ord_seq_proof
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst,
    input logic                                        tx_ready,
    input logic                                        tx_end_commit,
    input logic                                        tx_end_aborted,
    input logic                                        tx_fcs_waiting,
    input logic         [        TS_W-1:0]             tx_ts,
    input logic                                        tx_rate_25g,
    input logic                                        host_ready,
    input logic                                        host_buf,
    input host_desc_t                                  host_desc,
    input logic                                        buf_write_en,
    input logic         [             5:0]             buf_write_addr,
    input logic         [            63:0]             buf_write_data,
    input dzh_order_t   [  RISK_LANES-1:0]             lane_order,
    input logic         [  RISK_LANES-1:0]             lane_bypass,
    input logic         [NUM_SESSIONS-1:0]             head_release,
    input logic         [NUM_SESSIONS-1:0]             head_drop,
    input queue_entry_t [NUM_SESSIONS-1:0]             head_entry,
    input logic         [NUM_SESSIONS-1:0][      31:0] ack,
    input logic         [NUM_SESSIONS-1:0][      15:0] window,
    input logic         [NUM_SESSIONS-1:0][      15:0] ipid,
    input logic         [NUM_SESSIONS-1:0]             tmpl_active,
    input tmpl_fmt_t    [NUM_SESSIONS-1:0]             tmpl_fmt,
    input logic         [NUM_SESSIONS-1:0][BEAT_W-1:0] tmpl_beat0,
    input logic         [NUM_SESSIONS-1:0][      15:0] tmpl_ip_csum,
    input logic         [NUM_SESSIONS-1:0][      19:0] tmpl_tcp_part,
    input logic         [NUM_SESSIONS-1:0][      15:0] tmpl_bytes,
    input logic         [       ROW_W-1:0]             tmpl_read_data,
    input logic                                        verdict_seen  [NUM_FEED_PORTS],
    input logic         [  FRAME_ID_W-1:0]             verdict_last  [NUM_FEED_PORTS],
    input logic         [     HISTORY-1:0]             verdict_good  [NUM_FEED_PORTS],
    input logic                                        log_pop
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

  dzh_ord_port #(
      .ORDER(1'b1)
  ) u_port (
      .clk             (clk),
      .rst             (rst),
      .tx_beat         (tx_beat),
      .tx_ready        (tx_ready),
      .tx_end_commit   (tx_end_commit),
      .tx_end_aborted  (tx_end_aborted),
      .tx_fcs_waiting  (tx_fcs_waiting),
      .tx_ts           (tx_ts),
      .tx_abort_req    (tx_abort_req),
      .tx_rate_25g     (tx_rate_25g),
      .host_ready      (host_ready),
      .host_buf        (host_buf),
      .host_desc       (host_desc),
      .host_start      (host_start),
      .host_release    (host_release),
      .host_release_buf(host_release_buf),
      .buf_write_en    (buf_write_en),
      .buf_write_addr  (buf_write_addr),
      .buf_write_data  (buf_write_data),
      .lane_order      (lane_order),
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
      .tmpl_bytes      (tmpl_bytes),
      .tmpl_read_en    (tmpl_read_en),
      .tmpl_read_addr  (tmpl_read_addr),
      .tmpl_read_data  (tmpl_read_data),
      .verdict_seen    (verdict_seen),
      .verdict_last    (verdict_last),
      .verdict_good    (verdict_good),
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

  // pcs_tx ends each started frame once, no earlier than the cycle after its start
  logic in_flight;
  logic starting;

  assign starting = u_port.started_any;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= 1'b0;
    end else if (starting) begin
      in_flight <= 1'b1;
    end else if (tx_end_commit) begin
      in_flight <= 1'b0;
    end
  end

  always_comb begin
    if (!in_flight) begin
      assume (!tx_end_commit);
    end
  end

  // Each session's committed frames tile its sequence space. sent_end is where the next
  // frame of the session must begin.
  logic [NUM_SESSIONS-1:0][31:0] sent_end;
  logic                          flight_alloc;
  logic [   SESSION_W-1:0]       flight_session;
  logic [            31:0]       flight_seq;
  logic [            15:0]       flight_bytes;

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_end <= '0;
      flight_alloc <= 1'b0;
    end else if (starting) begin
      flight_alloc   <= alloc_valid;
      flight_session <= alloc_session;
      flight_seq     <= u_port.start_value[F_SEQ];
      flight_bytes   <= tx_start.bytes;
    end else if (tx_end_commit && flight_alloc) begin
      flight_alloc <= 1'b0;
      if (!tx_end_aborted) begin
        sent_end[flight_session] <= flight_seq + 32'(flight_bytes);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (alloc_valid) begin
        assert (starting);
        assert (u_port.start_value[F_SEQ] == sent_end[alloc_session]);
        assert (alloc_seq == u_port.start_value[F_SEQ] + 32'(tx_start.bytes));
      end
      if (return_valid) begin
        assert (flight_alloc && tx_end_commit && tx_end_aborted);
        assert (return_session == flight_session);
        assert (return_seq == flight_seq);
      end
      if (in_flight && flight_alloc) begin
        assert (snd_nxt[flight_session] == flight_seq + 32'(flight_bytes));
      end
      // cur_kind 2 is a raw host frame
      assert (in_flight == u_port.in_progress);
      if (flight_alloc) begin
        assert (in_flight);
        assert (int'(flight_session) < NUM_SESSIONS);
        assert (2'(u_port.cur_kind) != 2'd2);
        assert (u_port.cur_session == flight_session);
        assert (u_port.cur_bytes == flight_bytes);
      end else if (in_flight) begin
        assert (2'(u_port.cur_kind) == 2'd2);
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (!(flight_alloc && flight_session == SESSION_W'(s))) begin
          assert (snd_nxt[s] == sent_end[s]);
        end else begin
          assert (flight_seq == sent_end[s]);
        end
      end
    end
  end

endmodule
