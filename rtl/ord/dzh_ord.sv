module dzh_ord
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_risk_if.ord   risk,
          dzh_rxinfo_if.snk rxinfo,
          dzh_tx_if.src     tx,
          dzh_hostq_if.ord  hostq,
          dzh_ts_if.user    ts
);

  import dzh_regs_pkg::*;

  localparam int LANE_W = $clog2(RISK_LANES);

  // session registers
  logic           [   NUM_SESSIONS-1:0][            31:0] ack;
  logic           [   NUM_SESSIONS-1:0][            15:0] window;
  logic           [   NUM_SESSIONS-1:0]                   commit;

  // session state
  logic           [   NUM_SESSIONS-1:0]                   enable;
  logic           [   NUM_SESSIONS-1:0][ORDER_PORT_W-1:0] order_port;
  dzh_sess_tcp_t  [   NUM_SESSIONS-1:0]                   sess_tcp;
  logic           [   NUM_SESSIONS-1:0][            15:0] ipid;
  logic                                                   down_event;
  logic           [      SESSION_W-1:0]                   down_session;
  logic           [               31:0]                   down_seq;
  logic           [                7:0]                   down_flags;
  logic                                                   down_taken;
  dzh_tbl_rsp_t                                           sess_rsp;

  // templates
  logic           [   NUM_SESSIONS-1:0]                   tmpl_valid;
  logic           [   NUM_SESSIONS-1:0]                   tmpl_active;
  tmpl_fmt_t      [   NUM_SESSIONS-1:0]                   tmpl_fmt;
  logic           [   NUM_SESSIONS-1:0][      BEAT_W-1:0] tmpl_beat0;
  logic           [   NUM_SESSIONS-1:0][            15:0] tmpl_ip_sum;
  logic           [   NUM_SESSIONS-1:0][            15:0] tmpl_tcp_sum;
  logic           [   NUM_SESSIONS-1:0][            15:0] tmpl_ip_csum;
  logic           [   NUM_SESSIONS-1:0][            19:0] tmpl_tcp_part;
  logic           [   NUM_SESSIONS-1:0][            15:0] tmpl_bytes;
  logic           [   NUM_SESSIONS-1:0]                   commit_pending;
  logic           [   NUM_SESSIONS-1:0][             7:0] tmpl_next_length;
  logic           [NUM_ORDER_PORTS-1:0]                   tmpl_read_en;
  logic           [NUM_ORDER_PORTS-1:0][     TMPL_AW-1:0] tmpl_read_addr;
  logic           [NUM_ORDER_PORTS-1:0][       ROW_W-1:0] tmpl_read_data;
  dzh_tbl_rsp_t                                           tmpl_rsp;

  // order port interfaces
  logic           [NUM_ORDER_PORTS-1:0]                   alloc_valid;
  logic           [NUM_ORDER_PORTS-1:0][   SESSION_W-1:0] alloc_session;
  logic           [NUM_ORDER_PORTS-1:0][            31:0] alloc_seq;
  logic           [NUM_ORDER_PORTS-1:0][            15:0] alloc_ipid;
  logic           [NUM_ORDER_PORTS-1:0]                   return_valid;
  logic           [NUM_ORDER_PORTS-1:0][   SESSION_W-1:0] return_session;
  logic           [NUM_ORDER_PORTS-1:0][            31:0] return_seq;
  logic           [NUM_ORDER_PORTS-1:0][            15:0] return_ipid;
  dzh_tcp_rx_t                                            rx_tcp            [NUM_ORDER_PORTS];
  dzh_verdict_t                                           rx_verdict        [NUM_ORDER_PORTS];
  dzh_settle_t                                            rx_settle         [NUM_ORDER_PORTS];
  logic           [NUM_ORDER_PORTS-1:0][  RISK_LANES-1:0] lane_bypass;
  logic           [NUM_ORDER_PORTS-1:0][NUM_SESSIONS-1:0] head_release;
  logic           [NUM_ORDER_PORTS-1:0][NUM_SESSIONS-1:0] head_drop;
  logic           [NUM_ORDER_PORTS-1:0]                   pop_valid;
  logic           [NUM_ORDER_PORTS-1:0][   SESSION_W-1:0] pop_session;
  logic           [NUM_ORDER_PORTS-1:0]                   bypass_valid;
  logic           [NUM_ORDER_PORTS-1:0][      LANE_W-1:0] bypass_lane;
  logic           [NUM_ORDER_PORTS-1:0]                   log_ready;
  hold_entry_t    [NUM_ORDER_PORTS-1:0]                   log_entry;
  dzh_tx_status_e [NUM_ORDER_PORTS-1:0]                   log_status;
  logic           [NUM_ORDER_PORTS-1:0]                   log_pop;

  // host frame buffers
  logic           [      NUM_PORTS-1:0]                   host_ready;
  logic           [      NUM_PORTS-1:0]                   host_buf;
  host_desc_t     [      NUM_PORTS-1:0]                   host_desc;
  logic           [      NUM_PORTS-1:0]                   host_start;
  logic           [      NUM_PORTS-1:0]                   host_release;
  logic           [      NUM_PORTS-1:0]                   host_release_buf;
  logic           [      NUM_PORTS-1:0]                   buf_write_en;
  logic           [                5:0]                   buf_write_addr;
  logic           [               63:0]                   buf_write_data;
  logic                                                   buf_write_last;
  logic                                                   buf_write_empty;
  logic           [      NUM_PORTS-1:0][             1:0] buf_held;
  logic           [      NUM_PORTS-1:0][             1:0] buf_ready;
  logic           [      NUM_PORTS-1:0][             1:0] buf_drop;
  logic           [      NUM_PORTS-1:0]                   host_beat_valid;
  logic           [      NUM_PORTS-1:0][      BEAT_W-1:0] host_beat_data;
  logic           [      NUM_PORTS-1:0]                   host_beat_pop;
  logic                                                   txi_event;
  logic           [      SESSION_W-1:0]                   txi_event_session;
  logic           [         PORT_W-1:0]                   txi_event_port;
  dzh_reject_e                                            txi_event_reason;
  logic                                                   txi_event_taken;
  logic           [                1:0]                   txi_discard;
  logic                                                   txi_refuse;
  logic                                                   txi_port_refuse;

  // trigger verdicts
  dzh_verdict_t   [ NUM_FEED_PORTS-1:0]                   feed_verdict;
  dzh_settle_t    [ NUM_FEED_PORTS-1:0]                   feed_settle;
  logic           [     RISK_LANES-1:0][      PORT_W-1:0] lane_trig_port;
  logic           [     RISK_LANES-1:0][  FRAME_ID_W-1:0] lane_trig_frame;
  dzh_vstate_e    [     RISK_LANES-1:0]                   lane_trig_vstate;
  dzh_vstate_e    [     RISK_LANES-1:0]                   lane_stamped;
  logic                                                   due_known         [ NUM_FEED_PORTS];
  logic           [     FRAME_ID_W-1:0]                   due_id            [ NUM_FEED_PORTS];
  logic           [         TIME_W-1:0]                   verdict_due       [ NUM_FEED_PORTS];

  // line rate and rs-fec mode of every port, taken from writes to the control register of its
  // rx pcs
  logic           [      NUM_PORTS-1:0]                   rate_25g;
  logic           [      NUM_PORTS-1:0]                   fec;

  always_ff @(posedge clk) begin
    if (rst) begin
      rate_25g <= '0;
      fec <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (csr.req.valid && csr.req.write && csr.req.addr == port_addr(8'(p), PCS_RX_CTRL)) begin
          rate_25g[p] <= HAS_25G && csr.req.wdata[PCS_RX_CTRL_RATE_LSB];
          fec[p] <= HAS_25G && csr.req.wdata[PCS_RX_CTRL_FEC_LSB];
        end
      end
    end
  end

  // time in 1/640 cycle units
  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) begin
    if (rst) begin
      now <= '0;
    end else begin
      now <= now + TIME_W'(CYCLE_UNITS);
    end
  end

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_feed_verdict
    assign feed_verdict[p] = rxinfo.verdict[p];
    assign feed_settle[p]  = rxinfo.settle[p];
  end

  for (genvar l = 0; l < RISK_LANES; l++) begin : g_lane_trig
    assign lane_trig_port[l]   = risk.order[l].dec.trig_port;
    assign lane_trig_frame[l]  = risk.order[l].dec.trig_frame;
    assign lane_trig_vstate[l] = risk.order[l].dec.trig_vstate;
  end

  dzh_ord_verdict u_verdict (
      .clk        (clk),
      .rst        (rst),
      .verdict    (rxinfo.verdict),
      .settle     (rxinfo.settle),
      .frame_end  (rxinfo.frame_end),
      .rx_bytes   (rxinfo.rx_bytes),
      .cw         (rxinfo.cw),
      .rate_25g   (rate_25g[NUM_FEED_PORTS-1:0]),
      .fec        (fec[NUM_FEED_PORTS-1:0]),
      .now        (now),
      .query_port (lane_trig_port),
      .query_frame(lane_trig_frame),
      .query_state(lane_trig_vstate),
      .stamped    (lane_stamped),
      .due_known  (due_known),
      .due_id     (due_id),
      .due        (verdict_due)
  );

  for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_rx
    assign rx_tcp[o] = rxinfo.tcp[NUM_FEED_PORTS+o];
    assign rx_verdict[o] = rxinfo.verdict[NUM_FEED_PORTS+o];
    assign rx_settle[o] = rxinfo.settle[NUM_FEED_PORTS+o];
    assign risk.port_up[o] = rxinfo.link[NUM_FEED_PORTS+o].link_up;
  end

  dzh_ord_sess u_sess (
      .clk           (clk),
      .rst           (rst),
      .tbl_req       (tbl.req),
      .tbl_rsp       (sess_rsp),
      .alloc_valid   (alloc_valid),
      .alloc_session (alloc_session),
      .alloc_seq     (alloc_seq),
      .alloc_ipid    (alloc_ipid),
      .return_valid  (return_valid),
      .return_session(return_session),
      .return_seq    (return_seq),
      .return_ipid   (return_ipid),
      .rx_tcp        (rx_tcp),
      .rx_verdict    (rx_verdict),
      .rx_settle     (rx_settle),
      .enable        (enable),
      .order_port    (order_port),
      .tcp           (sess_tcp),
      .ipid          (ipid),
      .down_event    (down_event),
      .down_session  (down_session),
      .down_seq      (down_seq),
      .down_flags    (down_flags),
      .down_taken    (down_taken)
  );

  assign risk.sess_tcp = sess_tcp;

  logic [NUM_SESSIONS-1:0][31:0] snd_nxt_all;
  logic [NUM_SESSIONS-1:0][31:0] order_next;
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_snd_nxt
    assign snd_nxt_all[s] = sess_tcp[s].snd_nxt;
    assign order_next[s]  = sess_tcp[s].snd_nxt + 32'(tmpl_bytes[s]);
  end

  // checksum parts of the next order frame of each session, from flops only
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_csum
    field_map_t map;
    assign map = tmpl_fmt[s].map;
    assign tmpl_ip_csum[s] = ~fold(
        24'(tmpl_ip_sum[s]) + 24'(field_sum(map[F_IPID], 2, 32'(ipid[s])))
    );
    assign tmpl_tcp_part[s] = 20'(tmpl_tcp_sum[s]) + 20'(field_sum(
        map[F_SEQ], 4, snd_nxt_all[s]
    )) + 20'(field_sum(
        map[F_ACK], 4, ack[s]
    )) + 20'(field_sum(
        map[F_WINDOW], 2, 32'(window[s])
    ));
  end

  dzh_ord_tmpl u_tmpl (
      .clk           (clk),
      .rst           (rst),
      .tbl_req       (tbl.req),
      .tbl_rsp       (tmpl_rsp),
      .commit        (commit),
      .commit_pending(commit_pending),
      .read_en       (tmpl_read_en),
      .read_addr     (tmpl_read_addr),
      .read_data     (tmpl_read_data),
      .valid         (tmpl_valid),
      .active        (tmpl_active),
      .fmt           (tmpl_fmt),
      .beat0         (tmpl_beat0),
      .ip_sum        (tmpl_ip_sum),
      .tcp_sum       (tmpl_tcp_sum),
      .bytes         (tmpl_bytes),
      .next_length   (tmpl_next_length)
  );

  assign tbl.rsp[TBL_T_ORD] = '{
          ack: sess_rsp.ack || tmpl_rsp.ack,
          rdata: sess_rsp.rdata | tmpl_rsp.rdata
      };

  dzh_ord_txi u_txi (
      .clk           (clk),
      .rst           (rst),
      .txi_beat      (hostq.txi_beat),
      .txi_ready     (hostq.txi_ready),
      .session_enable(enable),
      .write_en      (buf_write_en),
      .write_addr    (buf_write_addr),
      .write_data    (buf_write_data),
      .write_last    (buf_write_last),
      .write_empty   (buf_write_empty),
      .head_ready    (host_ready),
      .head_buf      (host_buf),
      .head_desc     (host_desc),
      .head_start    (host_start),
      .release_en    (host_release),
      .release_buf   (host_release_buf),
      .buf_held      (buf_held),
      .buf_ready     (buf_ready),
      .buf_drop      (buf_drop),
      .hostres_req   (risk.hostres_req),
      .hostres_rsp   (risk.hostres_rsp),
      .event_valid   (txi_event),
      .event_session (txi_event_session),
      .event_port    (txi_event_port),
      .event_reason  (txi_event_reason),
      .event_taken   (txi_event_taken),
      .discard       (txi_discard),
      .refuse        (txi_refuse),
      .port_refuse   (txi_port_refuse)
  );

  dzh_ord_host_store u_host_store (
      .clk        (clk),
      .rst        (rst),
      .write_en   (buf_write_en),
      .write_addr (buf_write_addr),
      .write_data (buf_write_data),
      .write_last (buf_write_last),
      .write_empty(buf_write_empty),
      .head_buf   (host_buf),
      .buf_held   (buf_held),
      .buf_ready  (buf_ready),
      .buf_drop   (buf_drop),
      .release_en (host_release),
      .release_buf(host_release_buf),
      .beat_valid (host_beat_valid),
      .beat_data  (host_beat_data),
      .beat_pop   (host_beat_pop)
  );

  // arrival age, the cycle stamp above the lane number
  logic [AGE_W-3:0] stamp;

  always_ff @(posedge clk) begin
    if (rst) begin
      stamp <= '0;
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  queue_entry_t [RISK_LANES-1:0] lane_entry;
  logic [RISK_LANES-1:0][ORDER_PORT_W-1:0] lane_port;
  logic [RISK_LANES-1:0] lane_first;

  for (genvar l = 0; l < RISK_LANES; l++) begin : g_lane
    logic              timed;
    logic [TIME_W-1:0] deadline;

    // an abortable order whose trigger frame end is known gets a release deadline, on an rs-fec
    // feed port only once the codeword position of that frame has been seen
    always_comb begin
      timed = 1'b0;
      deadline = verdict_due[0];
      for (int p = 0; p < NUM_FEED_PORTS; p++) begin
        if (risk.order[l].dec.trig_port == PORT_W'(p)) begin
          timed = risk.order[l].mode == MODE_ABORTABLE && due_known[p] &&
              due_id[p] == risk.order[l].dec.trig_frame;
          deadline = verdict_due[p];
        end
      end
    end

    assign lane_port[l] = order_port[risk.order[l].dec.session];
    assign lane_entry[l] = '{
            age: {stamp, 2'(l)},
            timed: timed,
            deadline: deadline,
            entry: '{
                mode: risk.order[l].mode,
                order_id: risk.order[l].order_id,
                venue: risk.order[l].dec.venue,
                instr: risk.order[l].dec.instr,
                side: risk.order[l].dec.side,
                price: risk.order[l].dec.price,
                qty: risk.order[l].dec.qty,
                key: risk.order[l].dec.key,
                trig_port: risk.order[l].dec.trig_port,
                trig_frame: risk.order[l].dec.trig_frame,
                vstate: lane_stamped[l],
                rx_ts: risk.order[l].dec.rx_ts
            }
        };

    always_comb begin
      lane_first[l] = 1'b1;
      for (int k = 0; k < l; k++) begin
        if (risk.order[k].valid && risk.order[k].dec.session == risk.order[l].dec.session) begin
          lane_first[l] = 1'b0;
        end
      end
    end
  end

  // session queues
  logic         [NUM_SESSIONS-1:0] queue_empty;
  logic         [NUM_SESSIONS-1:0] head_valid;
  queue_entry_t [NUM_SESSIONS-1:0] head_entry;
  logic         [NUM_SESSIONS-1:0] queue_overflow;
  logic         [NUM_SESSIONS-1:0] session_pop;
  logic         [NUM_SESSIONS-1:0] session_bypass;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    logic        [RISK_LANES-1:0] push;
    dzh_vstate_e                  vstate;

    always_comb begin
      session_pop[s] = 1'b0;
      session_bypass[s] = 1'b0;
      for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
        if (pop_valid[o] && pop_session[o] == SESSION_W'(s)) begin
          session_pop[s] = 1'b1;
        end
        if (bypass_valid[o] && risk.order[bypass_lane[o]].dec.session == SESSION_W'(s)) begin
          session_bypass[s] = 1'b1;
        end
      end
      for (int l = 0; l < RISK_LANES; l++) begin
        push[l] = risk.order[l].valid && risk.order[l].dec.session == SESSION_W'(s);
        for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
          if (bypass_valid[o] && bypass_lane[o] == LANE_W'(l)) begin
            push[l] = 1'b0;
          end
        end
      end
    end

    dzh_ord_queue u_queue (
        .clk       (clk),
        .rst       (rst),
        .push      (push),
        .push_entry(lane_entry),
        .pop       (session_pop[s]),
        .verdict   (feed_verdict),
        .settle    (feed_settle),
        .head_valid(head_valid[s]),
        .head      (head_entry[s]),
        .empty     (queue_empty[s]),
        .overflow  (queue_overflow[s])
    );

    assign vstate = head_entry[s].entry.vstate;

    // release time of a timed head, checked for the next cycle with the template and rate
    // that a start in that cycle would use.
    logic [COMMIT_W-1:0] commit_wait;
    logic [  TIME_W-1:0] slack;

    assign commit_wait = commit_cycles(
        {
          1'b0, tmpl_next_length[s]
        },
        rate_25g[NUM_FEED_PORTS+32'(order_port[s])],
        fec[NUM_FEED_PORTS+32'(order_port[s])]
    );
    assign slack = now + TIME_W'(CYCLE_UNITS) + TIME_W'(commit_wait) * TIME_W'(CYCLE_UNITS) -
        head_entry[s].deadline;

    // the trigger state of a head is registered to keep it off the start path, and a pop
    // invalidates it because the next head has not been seen yet
    logic verdict_good_q;
    logic verdict_bad_q;
    logic time_ok_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        verdict_good_q <= 1'b0;
        verdict_bad_q <= 1'b0;
        time_ok_q <= 1'b0;
      end else begin
        verdict_good_q <= head_valid[s] && !session_pop[s] && vstate == VSTATE_GOOD;
        verdict_bad_q <= head_valid[s] && !session_pop[s] && vstate == VSTATE_BAD;
        time_ok_q <= head_valid[s] && !session_pop[s] && head_entry[s].timed && !slack[TIME_W-1];
      end
    end

    for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_port
      logic here;
      assign here = head_valid[s] && enable[s] && order_port[s] == ORDER_PORT_W'(o);
      assign head_release[o][s] = here && tmpl_valid[s] &&
          (head_entry[s].entry.mode == MODE_IMMEDIATE || verdict_good_q ||
           (time_ok_q && !verdict_bad_q));
      assign head_drop[o][s] = here && head_entry[s].entry.mode == MODE_ABORTABLE && verdict_bad_q;
    end

    assign risk.queue_pop[s] = session_pop[s] || session_bypass[s];
  end

  for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_bypass
    for (genvar l = 0; l < RISK_LANES; l++) begin : g_lane
      logic [SESSION_AW-1:0] session;
      assign session = SESSION_AW'(risk.order[l].dec.session);
      assign lane_bypass[o][l] = risk.order[l].valid && risk.order[l].mode == MODE_IMMEDIATE &&
          lane_first[l] && enable[session] && lane_port[l] == ORDER_PORT_W'(o) &&
          tmpl_valid[session] && queue_empty[session];
    end
  end

  // ports
  logic          [NUM_PORTS-1:0]       count_frame;
  logic          [NUM_PORTS-1:0]       count_host;
  logic          [NUM_PORTS-1:0]       count_abort;
  logic          [NUM_PORTS-1:0]       count_pending;
  logic          [NUM_PORTS-1:0][31:0] host_seq;
  logic          [NUM_PORTS-1:0]       hold_overflow;
  dzh_tx_start_t [NUM_PORTS-1:0]       port_tx_start;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam bit ORDER = p >= NUM_FEED_PORTS;
    localparam int O = ORDER ? p - NUM_FEED_PORTS : 0;

    logic                           alloc_valid_p;
    logic           [SESSION_W-1:0] alloc_session_p;
    logic           [         31:0] alloc_seq_p;
    logic           [         15:0] alloc_ipid_p;
    logic                           return_valid_p;
    logic           [SESSION_W-1:0] return_session_p;
    logic           [         31:0] return_seq_p;
    logic           [         15:0] return_ipid_p;
    logic                           pop_valid_p;
    logic           [SESSION_W-1:0] pop_session_p;
    logic                           bypass_valid_p;
    logic           [   LANE_W-1:0] bypass_lane_p;
    logic                           tmpl_read_en_p;
    logic           [  TMPL_AW-1:0] tmpl_read_addr_p;
    logic                           log_ready_p;
    hold_entry_t                    log_entry_p;
    dzh_tx_status_e                 log_status_p;

    dzh_ord_port #(
        .ORDER(ORDER)
    ) u_port (
        .clk             (clk),
        .rst             (rst),
        .tx_beat         (tx.beat[p]),
        .tx_ready        (tx.ready[p]),
        .tx_end_commit   (tx.end_commit[p]),
        .tx_end_aborted  (tx.end_aborted[p]),
        .tx_ts           (ts.tx_ts[p]),
        .tx_abort_req    (tx.abort_req[p]),
        .tx_rate_25g     (rate_25g[p]),
        .tx_fec          (fec[p]),
        .host_ready      (host_ready[p]),
        .host_buf        (host_buf[p]),
        .host_desc       (host_desc[p]),
        .host_start      (host_start[p]),
        .host_release    (host_release[p]),
        .host_release_buf(host_release_buf[p]),
        .host_beat_valid (host_beat_valid[p]),
        .host_beat_data  (host_beat_data[p]),
        .host_beat_pop   (host_beat_pop[p]),
        .lane_order      (risk.order),
        .lane_entry      (lane_entry),
        .lane_bypass     (ORDER ? lane_bypass[O] : '0),
        .head_release    (ORDER ? head_release[O] : '0),
        .head_drop       (ORDER ? head_drop[O] : '0),
        .head_entry      (head_entry),
        .pop_valid       (pop_valid_p),
        .pop_session     (pop_session_p),
        .bypass_valid    (bypass_valid_p),
        .bypass_lane     (bypass_lane_p),
        .snd_nxt         (snd_nxt_all),
        .ipid            (ipid),
        .order_next      (order_next),
        .ack             (ack),
        .window          (window),
        .alloc_valid     (alloc_valid_p),
        .alloc_session   (alloc_session_p),
        .alloc_seq       (alloc_seq_p),
        .alloc_ipid      (alloc_ipid_p),
        .return_valid    (return_valid_p),
        .return_session  (return_session_p),
        .return_seq      (return_seq_p),
        .return_ipid     (return_ipid_p),
        .tx_start        (port_tx_start[p]),
        .tmpl_active     (tmpl_active),
        .tmpl_fmt        (tmpl_fmt),
        .tmpl_beat0      (tmpl_beat0),
        .tmpl_ip_csum    (tmpl_ip_csum),
        .tmpl_tcp_part   (tmpl_tcp_part),
        .tmpl_ip_sum     (tmpl_ip_sum),
        .tmpl_tcp_sum    (tmpl_tcp_sum),
        .tmpl_bytes      (tmpl_bytes),
        .tmpl_read_en    (tmpl_read_en_p),
        .tmpl_read_addr  (tmpl_read_addr_p),
        .tmpl_read_data  (tmpl_read_data[O]),
        .verdict         (feed_verdict),
        .settle          (feed_settle),
        .log_ready       (log_ready_p),
        .log_entry       (log_entry_p),
        .log_status      (log_status_p),
        .log_pop         (ORDER ? log_pop[O] : 1'b0),
        .count_frame     (count_frame[p]),
        .count_host      (count_host[p]),
        .count_abort     (count_abort[p]),
        .count_pending   (count_pending[p]),
        .host_seq        (host_seq[p]),
        .hold_overflow   (hold_overflow[p])
    );


    if (ORDER) begin : g_order
      assign alloc_valid[O] = alloc_valid_p;
      assign alloc_session[O] = alloc_session_p;
      assign alloc_seq[O] = alloc_seq_p;
      assign alloc_ipid[O] = alloc_ipid_p;
      assign return_valid[O] = return_valid_p;
      assign return_session[O] = return_session_p;
      assign return_seq[O] = return_seq_p;
      assign return_ipid[O] = return_ipid_p;
      assign pop_valid[O] = pop_valid_p;
      assign pop_session[O] = pop_session_p;
      assign bypass_valid[O] = bypass_valid_p;
      assign bypass_lane[O] = bypass_lane_p;
      assign tmpl_read_en[O] = tmpl_read_en_p;
      assign tmpl_read_addr[O] = tmpl_read_addr_p;
      assign log_ready[O] = log_ready_p;
      assign log_entry[O] = log_entry_p;
      assign log_status[O] = log_status_p;
      assign risk.tx_start[O] = port_tx_start[p];
    end else begin : g_feed
      logic unused;
      assign unused = ^{alloc_valid_p, alloc_session_p, alloc_seq_p, alloc_ipid_p,
                        return_valid_p, return_session_p, return_seq_p, return_ipid_p,
                        pop_valid_p, pop_session_p,
                        bypass_valid_p, bypass_lane_p, tmpl_read_en_p, tmpl_read_addr_p,
                        log_ready_p, log_entry_p, log_status_p, port_tx_start[p]};
    end
  end

  // order log
  logic log_order_done;

  dzh_ord_log u_log (
      .clk       (clk),
      .rst       (rst),
      .ready     (log_ready),
      .entry     (log_entry),
      .status    (log_status),
      .pop       (log_pop),
      .log_beat  (hostq.log_beat),
      .order_done(log_order_done)
  );

  // events, session down first
  assign down_taken = down_event;
  assign txi_event_taken = txi_event && !down_event;

  always_ff @(posedge clk) begin
    if (rst) begin
      hostq.event_in[NUM_VENUES] <= '0;
    end else begin
      hostq.event_in[NUM_VENUES] <= '0;
      if (down_event) begin
        hostq.event_in[NUM_VENUES].valid <= 1'b1;
        hostq.event_in[NUM_VENUES].kind <= FEV_SESSION_DOWN;
        hostq.event_in[NUM_VENUES].session <= down_session;
        hostq.event_in[NUM_VENUES].first_seq <= SEQ_W'(down_seq);
        hostq.event_in[NUM_VENUES].count <= 32'(down_flags);
      end else if (txi_event) begin
        hostq.event_in[NUM_VENUES].valid <= 1'b1;
        hostq.event_in[NUM_VENUES].kind <= FEV_HOST_REFUSED;
        hostq.event_in[NUM_VENUES].session <= txi_event_session;
        hostq.event_in[NUM_VENUES].first_seq <= SEQ_W'(txi_event_port);
        hostq.event_in[NUM_VENUES].count <= 32'(txi_event_reason);
      end
    end
  end

  // counters
  logic [NUM_PORTS-1:0][31:0] tx_frames;
  logic [NUM_PORTS-1:0][31:0] host_frames;
  logic [NUM_PORTS-1:0][31:0] aborts;
  logic [NUM_PORTS-1:0][31:0] pending_aborts;
  logic [         31:0]       txi_discards;
  logic [         31:0]       refused;
  logic [         31:0]       port_refused;
  logic [         31:0]       log_orders;
  logic                       queue_error;
  logic                       hold_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_frames <= '0;
      host_frames <= '0;
      aborts <= '0;
      pending_aborts <= '0;
      txi_discards <= '0;
      refused <= '0;
      port_refused <= '0;
      log_orders <= '0;
      queue_error <= 1'b0;
      hold_error <= 1'b0;
    end else begin
      queue_error <= queue_error || queue_overflow != '0;
      hold_error  <= hold_error || hold_overflow != '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        tx_frames[p] <= tx_frames[p] + 32'(count_frame[p]);
        host_frames[p] <= host_frames[p] + 32'(count_host[p]);
        aborts[p] <= aborts[p] + 32'(count_abort[p]);
        pending_aborts[p] <= pending_aborts[p] + 32'(count_pending[p]);
      end
      txi_discards <= txi_discards + 32'(txi_discard);
      refused <= refused + 32'(txi_refuse);
      port_refused <= port_refused + 32'(txi_port_refuse);
      log_orders <= log_orders + 32'(log_order_done);
    end
  end

  // register writes
  logic [    CSR_AW-1:0] addr;
  logic                  in_session;
  logic [SESSION_AW-1:0] session_index;
  logic [           5:0] session_offset;

  assign addr = csr.req.addr;
  assign in_session = addr >= SESSION_BASE &&
      32'(addr) < 32'(SESSION_BASE) + NUM_SESSIONS * 32'(SESSION_STRIDE);
  assign session_index = SESSION_AW'((addr - SESSION_BASE) >> 6);
  assign session_offset = addr[5:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      ack <= '0;
      window <= '0;
      commit <= '0;
    end else begin
      commit <= '0;
      if (csr.req.valid && csr.req.write && in_session) begin
        case (6'(session_offset))
          6'(ORD_SESSION_ACK): ack[session_index] <= csr.req.wdata;
          6'(ORD_SESSION_WINDOW): window[session_index] <= csr.req.wdata[15:0];
          6'(ORD_SESSION_COMMIT): commit[session_index] <= csr.req.wdata[0];
          default: ;
        endcase
      end
    end
  end

  // register reads
  logic [    CSR_AW-1:0] read_addr;
  logic [    CSR_DW-1:0] read_value;
  logic                  read_in_session;
  logic                  read_in_port;
  logic [SESSION_AW-1:0] read_session;
  logic [    PORT_W-1:0] read_port;

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_ORD])
  );

  assign read_in_session = read_addr >= SESSION_BASE &&
      32'(read_addr) < 32'(SESSION_BASE) + NUM_SESSIONS * 32'(SESSION_STRIDE);
  assign read_in_port = read_addr >= PORT_BASE &&
      32'(read_addr) < 32'(PORT_BASE) + NUM_PORTS * 32'(PORT_STRIDE);
  assign read_session = SESSION_AW'((read_addr - SESSION_BASE) >> 6);
  assign read_port = PORT_W'((read_addr - PORT_BASE) >> 8);

  always_comb begin
    read_value = '0;
    if (read_in_session) begin
      case (6'(read_addr[5:0]))
        6'(ORD_SESSION_ACK): read_value = ack[read_session];
        6'(ORD_SESSION_WINDOW): read_value = 32'(window[read_session]);
        6'(ORD_SESSION_STATUS):
        read_value = {
          28'd0,
          sess_tcp[read_session].down,
          tmpl_valid[read_session],
          tmpl_active[read_session],
          commit_pending[read_session] || commit[read_session]
        };
        6'(ORD_SESSION_SND_NXT): read_value = sess_tcp[read_session].snd_nxt;
        6'(ORD_SESSION_SND_UNA): read_value = sess_tcp[read_session].snd_una;
        6'(ORD_SESSION_PEER_WND): read_value = sess_tcp[read_session].peer_wnd;
        default: ;
      endcase
    end else if (read_in_port) begin
      case (read_addr[7:0])
        8'(ORD_PORT_TX_FRAMES): read_value = tx_frames[read_port];
        8'(ORD_PORT_HOST_FRAMES): read_value = host_frames[read_port];
        8'(ORD_PORT_HOST_SEQ): read_value = host_seq[read_port];
        8'(ORD_PORT_ABORTS): read_value = aborts[read_port];
        8'(ORD_PORT_PENDING_ABORTS): read_value = pending_aborts[read_port];
        default: ;
      endcase
    end else begin
      case (read_addr)
        ORD_TXI_DISCARDS: read_value = txi_discards;
        ORD_REFUSED: read_value = refused;
        ORD_PORT_REFUSED: read_value = port_refused;
        ORD_LOG_ORDERS: read_value = log_orders;
        ORD_ERRORS: read_value = {30'd0, hold_error, queue_error};
        default: ;
      endcase
    end
  end

endmodule
