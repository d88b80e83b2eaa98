module dzh_ord_port
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
#(
    parameter bit ORDER = 1'b0
) (
    input logic clk,
    input logic rst,

    // pcs_tx
    output dzh_tx_beat_t            tx_beat,
    input  logic                    tx_ready,
    input  logic                    tx_end_commit,
    input  logic                    tx_end_aborted,
    input  logic         [TS_W-1:0] tx_ts,
    output logic                    tx_abort_req,
    input  logic                    tx_rate_25g,
    input  logic                    tx_fec,

    // host frame buffers
    input  logic                    host_ready,
    input  logic                    host_buf,
    input  host_desc_t              host_desc,
    output logic                    host_start,
    output logic                    host_release,
    output logic                    host_release_buf,
    input  logic                    host_beat_valid,
    input  logic       [BEAT_W-1:0] host_beat_data,
    output logic                    host_beat_pop,

    // orders arriving from risk and the session queue heads of this port
    input  dzh_order_t   [        RISK_LANES-1:0] lane_order,
    input  queue_entry_t [        RISK_LANES-1:0] lane_entry,
    input  logic         [        RISK_LANES-1:0] lane_bypass,
    input  logic         [      NUM_SESSIONS-1:0] head_release,
    input  logic         [      NUM_SESSIONS-1:0] head_drop,
    input  queue_entry_t [      NUM_SESSIONS-1:0] head_entry,
    output logic                                  pop_valid,
    output logic         [         SESSION_W-1:0] pop_session,
    output logic                                  bypass_valid,
    output logic         [$clog2(RISK_LANES)-1:0] bypass_lane,

    // session state
    input  logic          [NUM_SESSIONS-1:0][31:0] snd_nxt,
    input  logic          [NUM_SESSIONS-1:0][15:0] ipid,
    input  logic          [NUM_SESSIONS-1:0][31:0] order_next,
    input  logic          [NUM_SESSIONS-1:0][31:0] ack,
    input  logic          [NUM_SESSIONS-1:0][15:0] window,
    output logic                                   alloc_valid,
    output logic          [   SESSION_W-1:0]       alloc_session,
    output logic          [            31:0]       alloc_seq,
    output logic          [            15:0]       alloc_ipid,
    output logic                                   return_valid,
    output logic          [   SESSION_W-1:0]       return_session,
    output logic          [            31:0]       return_seq,
    output logic          [            15:0]       return_ipid,
    output dzh_tx_start_t                          tx_start,

    // templates
    input  logic      [NUM_SESSIONS-1:0]             tmpl_active,
    input  tmpl_fmt_t [NUM_SESSIONS-1:0]             tmpl_fmt,
    input  logic      [NUM_SESSIONS-1:0][BEAT_W-1:0] tmpl_beat0,
    input  logic      [NUM_SESSIONS-1:0][      15:0] tmpl_ip_csum,
    input  logic      [NUM_SESSIONS-1:0][      19:0] tmpl_tcp_part,
    input  logic      [NUM_SESSIONS-1:0][      15:0] tmpl_ip_sum,
    input  logic      [NUM_SESSIONS-1:0][      15:0] tmpl_tcp_sum,
    input  logic      [NUM_SESSIONS-1:0][      15:0] tmpl_bytes,
    output logic                                     tmpl_read_en,
    output logic      [     TMPL_AW-1:0]             tmpl_read_addr,
    input  logic      [       ROW_W-1:0]             tmpl_read_data,

    // trigger verdicts
    input dzh_verdict_t [NUM_FEED_PORTS-1:0] verdict,
    input dzh_settle_t  [NUM_FEED_PORTS-1:0] settle,

    // order log
    output logic           log_ready,
    output hold_entry_t    log_entry,
    output dzh_tx_status_e log_status,
    input  logic           log_pop,

    // counters
    output logic        count_frame,
    output logic        count_host,
    output logic        count_abort,
    output logic        count_pending,
    output logic [31:0] host_seq,
    output logic        hold_overflow
);

  localparam int LANE_W = $clog2(RISK_LANES);
  localparam int HOLD_W = $clog2(LOG_HOLD);

  // frame being sent
  field_map_t                     cur_map;
  field_val_t                     cur_value;
  logic        [            15:0] cur_ip_csum;
  logic        [            19:0] cur_tcp_part;
  logic                           cur_host_buf;
  logic        [  BEAT_IDX_W-1:0] last_index;
  logic        [     COUNT_W-1:0] last_count;

  // start choice
  logic                           can_start;
  logic                           hold_room;
  logic                           start_head;
  logic                           start_lane;
  logic                           start_host;
  logic                           start_order;
  logic                           drop_head;
  logic        [   SESSION_W-1:0] head_session;
  logic        [   SESSION_W-1:0] drop_session;
  logic        [      LANE_W-1:0] lane;
  ord_entry_t                     start_entry;
  logic        [   SESSION_W-1:0] start_session;
  logic        [        HOLD_W:0] hold_count;
  logic        [      HOLD_W-1:0] hold_write;
  logic                           emitting;

  // orders whose frame was aborted for a pending trigger state, kept in the hold with their
  // range until the state is final
  logic                           pending_abort;
  logic                           start_resend;
  logic                           drop_resend;
  logic        [NUM_SESSIONS-1:0] session_held;
  logic        [    LOG_HOLD-1:0] resend_wait;
  logic                           resend_ready;
  logic                           kept_valid_q;
  logic                           kept_bad_q;
  logic        [      HOLD_W-1:0] kept_index_q;
  hold_entry_t                    kept_q;

  // frames started and not yet past end_commit, oldest first
  typedef struct packed {
    logic                 abortable;
    logic                 order;
    logic                 session_frame;
    logic [SESSION_W-1:0] session;
    logic [15:0]          bytes;
    logic [HOLD_W-1:0]    hold_index;
  } open_frame_t;

  open_frame_t       open_frame  [2];
  open_frame_t       start_frame;
  logic        [1:0] open_count;
  logic              open_pop;
  logic              beats_left;

  // the next frame may start once the beats of the previous one are taken, and behind an
  // abortable frame only after its end_commit, so that its abort is settled before the next
  // allocation. Two open frames at most keep the end_commit bookkeeping small. At 10G pcs_tx
  // still holds up to 19 cycles of line time when the last beat is taken, so an early choice
  // would make an order that arrives next wait for two host frames, and the port waits for
  // end_commit there.
  assign can_start = !beats_left && (open_count == 2'd0 ||
      (open_count == 2'd1 && !open_frame[0].abortable && tx_rate_25g));
  // Starts never look at the hold. Risk's log room bounds the orders held, and hold_overflow
  // flags a push into a full hold should that bound ever break.
  assign hold_room = 32'(hold_count) < LOG_HOLD;

  if (ORDER) begin : g_choose
    logic [NUM_SESSIONS-1:0] oldest;
    logic [NUM_SESSIONS-1:0] release_free;
    logic [NUM_SESSIONS-1:0] drop_free;
    logic [  RISK_LANES-1:0] bypass_free;

    // a session whose order waits for its resend neither sends nor drops anything behind it
    assign release_free = head_release & ~session_held;
    assign drop_free = head_drop & ~session_held;

    always_comb begin
      for (int l = 0; l < RISK_LANES; l++) begin
        bypass_free[l] = lane_bypass[l];
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          if (session_held[s] && lane_order[l].dec.session == SESSION_W'(s)) begin
            bypass_free[l] = 1'b0;
          end
        end
      end
    end

    // oldest released head, by pairwise age
    always_comb begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        oldest[s] = release_free[s];
        for (int t = 0; t < NUM_SESSIONS; t++) begin
          if (t != s && release_free[t] && !age_older(head_entry[s].age, head_entry[t].age)) begin
            oldest[s] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      head_session = '0;
      for (int s = NUM_SESSIONS - 1; s >= 0; s--) begin
        if (oldest[s]) begin
          head_session = SESSION_W'(s);
        end
      end
      drop_session = '0;
      for (int s = NUM_SESSIONS - 1; s >= 0; s--) begin
        if (drop_free[s]) begin
          drop_session = SESSION_W'(s);
        end
      end
      lane = '0;
      for (int l = RISK_LANES - 1; l >= 0; l--) begin
        if (bypass_free[l]) begin
          lane = LANE_W'(l);
        end
      end
    end

    assign start_resend = can_start && resend_ready;
    assign start_head = can_start && oldest != '0 && !resend_ready;
    assign start_lane = can_start && oldest == '0 && bypass_free != '0 && !resend_ready;
    assign drop_head = !start_head && !start_lane && !start_resend && drop_free != '0;
  end else begin : g_no_choose
    assign head_session = '0;
    assign drop_session = '0;
    assign lane = '0;
    assign start_resend = 1'b0;
    assign start_head = 1'b0;
    assign start_lane = 1'b0;
    assign drop_head = 1'b0;

    logic unused_resend;
    assign unused_resend = ^{resend_ready, lane_order};
  end

  // feed ports never hold a session frame, because txi discards one that names a feed port
  logic host_session;
  logic host_held;

  assign host_session = ORDER && host_desc.session_mode;
  assign host_held = host_session && session_held[SESSION_AW'(host_desc.session)];

  assign start_order = start_resend || start_head || start_lane;
  assign start_host = can_start && !start_order && host_ready && host_beat_valid && !host_held;
  // the host frame's session is selected whenever no order starts, so that the hold check of
  // start_host stays off the allocation path
  assign start_session = start_resend ? kept_q.session : start_head ? head_session :
      start_lane ? lane_order[lane].dec.session : host_desc.session;

  // one queue head select serves the start and the drop of a head
  assign start_entry = start_resend ? kept_q.entry :
      start_lane ? lane_entry[lane].entry : head_entry[pop_session].entry;

  assign pop_valid = start_head || drop_head;
  assign pop_session = start_head ? head_session : drop_session;
  assign bypass_valid = start_lane;
  assign bypass_lane = lane;
  assign host_start = start_host;

  // frame context
  tmpl_fmt_t start_fmt;
  field_val_t start_value;
  field_map_t start_map;
  logic [8:0] start_length;

  assign start_fmt = tmpl_fmt[start_session];

  logic unused_fmt;
  assign unused_fmt = ^{start_fmt.ip_ofs, start_fmt.tcp_ofs};

  always_comb begin
    start_value = '0;
    start_value[F_SEQ] = start_resend ? kept_q.seq : snd_nxt[start_session];
    start_value[F_ACK] = ack[start_session];
    start_value[F_WINDOW] = 32'(window[start_session]);
    start_value[F_IPID] = 32'(start_resend ? kept_q.ipid : ipid[start_session]);
    start_value[F_PRICE] = start_entry.price;
    start_value[F_QTY] = start_entry.qty;
    start_value[F_SIDE] = 32'((start_entry.side == SIDE_SELL) ? start_fmt.sell_byte :
                              start_fmt.buy_byte);
    start_value[F_KEY] = start_entry.key;
    start_value[F_TOKEN] = start_entry.order_id;
    if (start_order) begin
      start_map = start_fmt.map;
      start_length = {1'b0, start_fmt.length};
    end else begin
      start_map = host_session ? host_map(host_desc.ip_ofs, host_desc.tcp_ofs) : '0;
      start_length = host_desc.length;
    end
  end

  logic        started_any;
  logic [15:0] host_ip_csum;
  logic [19:0] host_tcp_part;
  logic [15:0] resend_ip_csum;
  logic [19:0] resend_tcp_part;

  assign started_any = start_order || start_host;

  assign open_pop = tx_end_commit && open_count != 2'd0;

  always_comb begin
    start_frame = '0;
    start_frame.abortable = start_order && start_entry.vstate != VSTATE_GOOD;
    start_frame.order = start_order;
    start_frame.session_frame = start_order || host_session;
    start_frame.session = start_session;
    start_frame.bytes = start_resend ? kept_q.bytes :
        start_order ? tmpl_bytes[start_session] : host_desc.bytes;
    start_frame.hold_index = start_resend ? kept_index_q : hold_write;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_count <= '0;
      beats_left <= 1'b0;
    end else begin
      open_count <= open_count + 2'(started_any) - 2'(open_pop);
      if (started_any) begin
        beats_left <= 1'b1;
      end else if (tx_beat.valid && tx_ready && tx_beat.last && !emitting) begin
        beats_left <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_pop) begin
      open_frame[0] <= open_frame[1];
    end
    if (started_any) begin
      open_frame[1'(open_count-2'(open_pop))] <= start_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (started_any) begin
      cur_map <= start_map;
      cur_value <= start_value;
      cur_ip_csum <= start_resend ? resend_ip_csum :
          start_order ? tmpl_ip_csum[start_session] : host_ip_csum;
      cur_tcp_part <= start_resend ? resend_tcp_part :
          start_order ? tmpl_tcp_part[start_session] : host_tcp_part;
      cur_host_buf <= host_buf;
      last_index <= BEAT_IDX_W'((start_length - 9'd1) >> LANE_IDX_W);
      last_count <= COUNT_W'(LANE_IDX_W'(start_length - 9'd1)) + COUNT_W'(1);
    end
  end

  // allocation
  // a resend keeps the range and IPv4 ID of its first start, and risk has already released
  // its pending bytes then
  assign alloc_valid   = ORDER && ((start_order && !start_resend) || (start_host && host_session));
  assign alloc_session = start_session;
  // the next values are summed from flops ahead of the start choice, so only a select
  // follows it
  logic [15:0] alloc_bytes;
  logic [31:0] host_next;

  assign alloc_bytes = start_order ? tmpl_bytes[start_session] : host_desc.bytes;
  assign host_next   = snd_nxt[host_desc.session] + 32'(host_desc.bytes);
  assign alloc_seq   = start_order ? order_next[start_session] : host_next;
  assign alloc_ipid  = ipid[start_session] + 16'd1;
  // a frame aborted for a pending trigger state keeps its range, which a bad state returns
  // later in a cycle without end_commit
  logic keep_range;

  assign keep_range = open_frame[0].abortable && pending_abort;
  assign return_valid = ORDER && ((open_pop && tx_end_aborted && open_frame[0].session_frame &&
      !keep_range) || drop_resend);
  assign return_session = drop_resend ? kept_q.session : open_frame[0].session;
  assign return_seq = drop_resend ? kept_q.seq :
      snd_nxt[open_frame[0].session] - 32'(open_frame[0].bytes);
  assign return_ipid = drop_resend ? kept_q.ipid : ipid[open_frame[0].session] - 16'd1;

  always_comb begin
    tx_start = '0;
    tx_start.valid = alloc_valid;
    tx_start.host = start_host;
    tx_start.session = alloc_session;
    tx_start.bytes = alloc_bytes;
  end

  // the IPv4 checksum and the session part of the TCP sum are formed from flops in the start
  // cycle, because the IPv4 checksum goes out in the second beat. The order fields are added
  // in the next cycle and the TCP checksum is folded in the one after, ahead of the fourth beat.
  field_map_t host_fields;
  logic [23:0] tcp_total;
  logic [15:0] tcp_csum;

  assign host_fields = host_map(host_desc.ip_ofs, host_desc.tcp_ofs);
  assign host_ip_csum = ~fold(
      24'(host_desc.ip_sum) + 24'(field_sum(host_fields[F_IPID], 2, 32'(ipid[host_desc.session])))
  );
  assign host_tcp_part = 20'(host_desc.tcp_sum) + 20'(field_sum(
      host_fields[F_SEQ], 4, snd_nxt[host_desc.session]
  )) + 20'(field_sum(
      host_fields[F_ACK], 4, ack[host_desc.session]
  )) + 20'(field_sum(
      host_fields[F_WINDOW], 2, 32'(window[host_desc.session])
  ));

  // checksum parts of a resend with the sequence number and IPv4 ID it keeps
  field_map_t resend_map;

  assign resend_map = tmpl_fmt[kept_q.session].map;
  assign resend_ip_csum = ~fold(
      24'(tmpl_ip_sum[kept_q.session]) + 24'(field_sum(resend_map[F_IPID], 2, 32'(kept_q.ipid)))
  );
  assign resend_tcp_part = 20'(tmpl_tcp_sum[kept_q.session]) + 20'(field_sum(
      resend_map[F_SEQ], 4, kept_q.seq
  )) + 20'(field_sum(
      resend_map[F_ACK], 4, ack[kept_q.session]
  )) + 20'(field_sum(
      resend_map[F_WINDOW], 2, 32'(window[kept_q.session])
  ));

  always_ff @(posedge clk) begin
    tcp_total <= 24'(cur_tcp_part) + 24'(field_sum(
        cur_map[F_PRICE], 4, cur_value[F_PRICE]
    )) + 24'(field_sum(
        cur_map[F_QTY], 4, cur_value[F_QTY]
    )) + 24'(field_sum(
        cur_map[F_SIDE], 1, cur_value[F_SIDE]
    )) + 24'(field_sum(
        cur_map[F_KEY], 4, cur_value[F_KEY]
    )) + 24'(field_sum(
        cur_map[F_TOKEN], 4, cur_value[F_TOKEN]
    ));
    tcp_csum <= ~fold(tcp_total);
  end

  // beats
  logic       [BEAT_IDX_W-1:0]      next_index;
  logic                             load;
  logic       [  TX_LANES-1:0][7:0] raw;
  logic       [  TX_LANES-1:0][7:0] patched;
  field_val_t                       beat_value;
  logic                             from_host;

  // a host beat missing from the store stalls the frame, which pcs_tx reports as an underrun
  assign load = emitting && (!tx_beat.valid || tx_ready) && (!from_host || host_beat_valid);
  assign host_beat_pop = load && from_host;

  always_comb begin
    beat_value = cur_value;
    beat_value[F_IP_CSUM] = 32'(cur_ip_csum);
    beat_value[F_TCP_CSUM] = 32'(tcp_csum);
  end

  // template rows
  logic [ROW_W-1:0] row_data;

  if (ORDER) begin : g_rows
    logic [ TMPL_ROWS-1:0][ROW_W-1:0] rows;
    logic                             row_read_valid;
    logic [           1:0]            row_read_row;
    logic [           1:0]            rows_left;
    logic [           1:0]            row_next;
    logic [SESSION_AW-1:0]            row_session;
    logic                             row_buffer;
    logic [           7:0]            length;
    assign length = start_fmt.length;

    always_comb begin
      tmpl_read_en   = 1'b0;
      tmpl_read_addr = {row_session, row_buffer, row_next};
      if (start_order) begin
        tmpl_read_en = 1'b1;
        tmpl_read_addr = {
          SESSION_AW'(start_session), tmpl_active[SESSION_AW'(start_session)], 2'd0
        };
      end else if (rows_left != '0) begin
        tmpl_read_en = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        rows_left <= '0;
        row_read_valid <= 1'b0;
      end else begin
        row_read_valid <= tmpl_read_en;
        if (start_order) begin
          rows_left <= (length > 8'd96) ? 2'd3 : (length > 8'd64) ? 2'd2 :
              (length > 8'd32) ? 2'd1 : 2'd0;
        end else if (rows_left != '0) begin
          rows_left <= rows_left - 2'd1;
        end
      end
    end

    always_ff @(posedge clk) begin
      row_read_row <= tmpl_read_addr[1:0];
      if (start_order) begin
        row_session <= SESSION_AW'(start_session);
        row_buffer <= tmpl_active[SESSION_AW'(start_session)];
        row_next <= 2'd1;
      end else if (rows_left != '0) begin
        row_next <= row_next + 2'd1;
      end
      if (row_read_valid) begin
        rows[row_read_row] <= tmpl_read_data;
      end
    end

    assign row_data = (row_read_valid && row_read_row == next_index[2:1]) ? tmpl_read_data :
        rows[next_index[2:1]];
  end else begin : g_no_rows
    assign tmpl_read_en = 1'b0;
    assign tmpl_read_addr = '0;
    assign row_data = '0;

    // feed ports send host frames only
    logic unused;
    assign unused = ^{lane_bypass, head_release, head_drop, tmpl_active, tmpl_read_data};
  end

  assign raw = from_host ? host_beat_data : row_data[BEAT_W*next_index[0]+:BEAT_W];
  if (ORDER) begin : g_patch
    assign patched = patch_beat(raw, next_index, cur_map, beat_value);
  end else begin : g_raw
    assign patched = raw;

    logic unused;
    assign unused = ^beat_value;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_beat.valid <= 1'b0;
      emitting <= 1'b0;
    end else begin
      if (start_order) begin
        tx_beat.valid <= 1'b1;
        emitting <= start_fmt.length > 8'(TX_LANES);
      end else if (start_host) begin
        emitting <= 1'b1;
        if (tx_ready) begin
          tx_beat.valid <= 1'b0;
        end
      end else if (load) begin
        tx_beat.valid <= 1'b1;
        if (next_index == last_index) begin
          emitting <= 1'b0;
        end
      end else if (tx_ready) begin
        tx_beat.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_order) begin
      tx_beat.first <= 1'b1;
      tx_beat.last <= start_fmt.length <= 8'(TX_LANES);
      tx_beat.count <= (start_fmt.length <= 8'(TX_LANES)) ? COUNT_W'(start_fmt.length) :
          COUNT_W'(TX_LANES);
      tx_beat.data <= tmpl_beat0[start_session];
      next_index <= BEAT_IDX_W'(1);
      from_host <= 1'b0;
    end else if (start_host) begin
      next_index <= '0;
      from_host  <= 1'b1;
    end else if (load) begin
      tx_beat.first <= next_index == '0;
      tx_beat.last <= next_index == last_index;
      tx_beat.count <= (next_index == last_index) ? last_count : COUNT_W'(TX_LANES);
      tx_beat.data <= patched;
      next_index <= next_index + BEAT_IDX_W'(1);
    end
  end

  assign host_release = load && from_host && next_index == last_index;
  assign host_release_buf = cur_host_buf;

  // log hold
  hold_entry_t              hold         [LOG_HOLD];
  logic        [HOLD_W-1:0] hold_read;
  logic                     hold_push;
  hold_entry_t              push_entry;
  hold_entry_t              head_hold;
  dzh_vstate_e              start_vstate;

  assign hold_push = ORDER && ((start_order && !start_resend) || drop_head);
  assign start_vstate = vstate_next(
      start_entry.vstate, start_entry.trig_port, start_entry.trig_frame, verdict, settle
  );

  always_comb begin
    logic [SESSION_W-1:0] push_session;
    push_session = drop_head ? drop_session : start_session;
    push_entry = '0;
    push_entry.entry = start_entry;
    push_entry.entry.vstate = start_vstate;
    push_entry.session = push_session;
    push_entry.bytes = tmpl_bytes[push_session];
    push_entry.dropped = drop_head;
    push_entry.ended = drop_head;
    if (!drop_head) begin
      push_entry.seq  = snd_nxt[start_session];
      push_entry.ipid = ipid[start_session];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_read  <= '0;
      hold_write <= '0;
      hold_count <= '0;
    end else begin
      if (hold_push) begin
        hold_write <= hold_write + HOLD_W'(1);
      end
      if (log_pop) begin
        hold_read <= hold_read + HOLD_W'(1);
      end
      hold_count <= hold_count + (HOLD_W + 1)'(hold_push) - (HOLD_W + 1)'(log_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < LOG_HOLD; h++) begin
      hold[h].entry.vstate <= vstate_next(hold[h].entry.vstate, hold[h].entry.trig_port,
                                          hold[h].entry.trig_frame, verdict, settle);
    end
    if (hold_push) begin
      hold[hold_write] <= push_entry;
    end
    if (open_pop && open_frame[0].order) begin
      hold[open_frame[0].hold_index].ended   <= !(tx_end_aborted && keep_range);
      hold[open_frame[0].hold_index].aborted <= tx_end_aborted;
      hold[open_frame[0].hold_index].tx_ts   <= tx_ts;
    end
    if (drop_resend) begin
      hold[kept_index_q].ended <= 1'b1;
    end
  end

  assign head_hold = hold[hold_read];

  // A kept order is sent again once its trigger state is good and dropped once it is bad. The
  // choice is registered from the hold, so a state set by a verdict in cycle V starts the resend
  // or the drop in V + 2 at the earliest, and a drop goes first. A registered choice is withdrawn
  // for one cycle after it was taken.
  logic                     final_found;
  logic                     final_bad;
  logic        [HOLD_W-1:0] final_index;
  hold_entry_t              final_entry;

  // entries are selected by constant index only, so no hold read address depends on hold data
  always_comb begin
    final_found = 1'b0;
    final_bad   = 1'b0;
    final_index = '0;
    final_entry = hold[0];
    for (int h = LOG_HOLD - 1; h >= 0; h--) begin
      if (resend_wait[h] && hold[h].entry.vstate == VSTATE_GOOD) begin
        final_found = 1'b1;
        final_index = HOLD_W'(h);
        final_entry = hold[h];
      end
    end
    for (int h = LOG_HOLD - 1; h >= 0; h--) begin
      if (resend_wait[h] && hold[h].entry.vstate == VSTATE_BAD) begin
        final_found = 1'b1;
        final_bad   = 1'b1;
        final_index = HOLD_W'(h);
        final_entry = hold[h];
      end
    end
  end

  assign resend_ready = kept_valid_q && !kept_bad_q;
  assign drop_resend  = ORDER && kept_valid_q && kept_bad_q && !tx_end_commit;

  always_ff @(posedge clk) begin
    if (rst) begin
      resend_wait  <= '0;
      session_held <= '0;
      kept_valid_q <= 1'b0;
    end else begin
      if (ORDER && open_pop && tx_end_aborted && keep_range) begin
        resend_wait[open_frame[0].hold_index] <= 1'b1;
        session_held[SESSION_AW'(open_frame[0].session)] <= 1'b1;
      end
      if (start_resend || drop_resend) begin
        resend_wait[kept_index_q] <= 1'b0;
        session_held[SESSION_AW'(kept_q.session)] <= 1'b0;
      end
      kept_valid_q <= ORDER && final_found && !start_resend && !drop_resend;
    end
  end

  always_ff @(posedge clk) begin
    kept_bad_q <= final_bad;
    kept_index_q <= final_index;
    kept_q <= final_entry;
  end

  logic unused_kept;
  assign unused_kept = ^{kept_q.ended, kept_q.dropped, kept_q.aborted, kept_q.tx_ts};

  // an abortable order frame is the newest open frame, because nothing starts behind it. It is
  // aborted once its trigger state is bad, and an abortable-mode one also when its state is
  // still pending in the cycle before the earliest commit of its last FCS block, counted from
  // the cycle its first beat was taken. pcs_tx samples the request for whichever frame has its
  // last FCS block waiting, so the request waits until any older open frame has committed.
  logic        [    PORT_W-1:0] flight_trig_port;
  logic        [FRAME_ID_W-1:0] flight_trig_frame;
  logic                         flight_open;
  logic                         flight_abortable;
  logic        [           8:0] flight_length;
  dzh_vstate_e                  flight_vstate;
  logic                         flight_oldest;
  logic                         first_taken;
  logic                         counting;
  logic        [  COMMIT_W-1:0] commit_wait;
  logic                         commit_next;
  logic                         pending_now;

  always_ff @(posedge clk) begin
    if (start_order) begin
      flight_trig_port  <= start_entry.trig_port;
      flight_trig_frame <= start_entry.trig_frame;
      flight_abortable  <= start_entry.mode == MODE_ABORTABLE;
      flight_length     <= start_length;
      flight_vstate     <= start_vstate;
    end else begin
      flight_vstate <= vstate_next(flight_vstate, flight_trig_port, flight_trig_frame, verdict,
                                   settle);
    end
  end

  assign flight_oldest = (open_count == 2'd1 && !tx_end_commit) ||
      (open_count == 2'd2 && tx_end_commit);
  assign first_taken = flight_open && tx_beat.valid && tx_beat.first && tx_ready;
  assign commit_next = counting && commit_wait == COMMIT_W'(1);
  assign pending_now = flight_open && commit_next && flight_abortable &&
      flight_vstate == VSTATE_PENDING;

  always_ff @(posedge clk) begin
    if (rst) begin
      flight_open <= 1'b0;
      counting <= 1'b0;
      pending_abort <= 1'b0;
      tx_abort_req <= 1'b0;
    end else begin
      if (started_any) begin
        flight_open <= start_frame.abortable;
      end else if (open_pop && open_count == 2'd1) begin
        flight_open <= 1'b0;
      end
      if (started_any) begin
        counting <= 1'b0;
      end else if (first_taken) begin
        counting <= 1'b1;
      end else if (commit_next) begin
        counting <= 1'b0;
      end
      if (started_any) begin
        pending_abort <= 1'b0;
      end else if (pending_now) begin
        pending_abort <= 1'b1;
      end
      tx_abort_req <= flight_open && flight_oldest &&
          (flight_vstate == VSTATE_BAD || pending_abort || pending_now);
    end
  end

  always_ff @(posedge clk) begin
    if (first_taken) begin
      commit_wait <= commit_cycles(flight_length, tx_rate_25g, tx_fec);
    end else if (counting) begin
      commit_wait <= commit_wait - COMMIT_W'(1);
    end
  end

  assign log_ready = ORDER && hold_count != '0 && head_hold.ended &&
      (head_hold.dropped || head_hold.aborted || head_hold.entry.vstate != VSTATE_PENDING);
  assign log_entry = head_hold;
  assign log_status = (head_hold.dropped || head_hold.aborted) ? TXS_ABORTED :
      (head_hold.entry.vstate == VSTATE_GOOD) ? TXS_SENT : TXS_UNCONFIRMED;

  // counters
  assign count_frame = started_any;
  assign count_host = start_host;
  assign count_abort = tx_end_commit && tx_end_aborted;
  assign count_pending = pending_now;
  assign hold_overflow = hold_push && !hold_room;

  always_ff @(posedge clk) begin
    if (rst) begin
      host_seq <= '0;
    end else if (start_host && host_session) begin
      host_seq <= snd_nxt[start_session];
    end
  end

endmodule
