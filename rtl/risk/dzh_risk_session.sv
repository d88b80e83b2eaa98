module dzh_risk_session
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst,
    /* verilator lint_off UNUSEDSIGNAL */  // only the session fields of host items
    input  risk_host_t                                                     host_enter,
    input  risk_host_t                                                     host,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NUM_SESSIONS-1:0][          2:0]            accepted,
    input  logic           [                2:0]                           accepted_total,
    input  dzh_sess_tcp_t  [   NUM_SESSIONS-1:0]                           sess_tcp,
    input  dzh_tx_start_t  [NUM_ORDER_PORTS-1:0]                           tx_start,
    input  logic           [   NUM_SESSIONS-1:0]                           queue_pop,
    input  logic           [NUM_ORDER_PORTS-1:0]                           port_up,
    input  logic                                                           log_credit,
    output risk_sess_cfg_t [   NUM_SESSIONS-1:0]                           cfg_now,
    output logic           [   NUM_SESSIONS-1:0]                           down_now,
    output logic           [   NUM_SESSIONS-1:0]                           link_now,
    output logic           [   NUM_SESSIONS-1:0][  TOKEN_W-1:0]            tokens_now,
    output logic           [   NUM_SESSIONS-1:0][          2:0]            room_now,
    output logic           [   NUM_SESSIONS-1:0][   PEND_W-1:0]            pending_now,
    output logic           [   NUM_SESSIONS-1:0][QUEUE_DEPTH:1][WIN_W-1:0] limit_now,
    output logic           [          LOG_W-1:0]                           log_room,
    output logic                                                           grant,
    output dzh_reject_e                                                    refuse_reason,
    input  logic           [   NUM_SESSIONS-1:0]                           hold_release,
    output logic           [   NUM_SESSIONS-1:0]                           hold,
    input  logic           [      SESSION_W-1:0]                           read_session,
    output logic           [         TBL_DW-1:0]                           read_data
);

  localparam int MULTS = QUEUE_DEPTH + 1;
  localparam logic signed [33:0] ROOM_MAX = 34'sd2 ** (WIN_W - 2) - 1;

  risk_sess_cfg_t [NUM_SESSIONS-1:0] cfg;
  logic [NUM_SESSIONS-1:0][TOKEN_W-1:0] tokens;
  logic [NUM_SESSIONS-1:0][15:0] tick;
  logic [NUM_SESSIONS-1:0][2:0] room;
  logic [NUM_SESSIONS-1:0][PEND_W-1:0] pending;
  logic [NUM_SESSIONS-1:0][MULTS-1:0][PEND_W-1:0] multiple;

  // session of each host item
  logic enter_hit[NUM_SESSIONS];
  logic host_hit[NUM_SESSIONS];

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_hit
    assign enter_hit[s] = int'(host_enter.session) == s;
    assign host_hit[s]  = int'(host.session) == s;
  end

  // multiples of the order size
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_mult
    for (genvar m = 0; m < MULTS; m++) begin : g_m
      always_ff @(posedge clk) begin
        multiple[s][m] <= PEND_W'(cfg_now[s].order_bytes) * PEND_W'(unsigned'(m));
      end
    end
  end

  // window room from ord's state
  logic [NUM_SESSIONS-1:0][31:0] una_q;
  logic [NUM_SESSIONS-1:0][31:0] nxt_q;
  logic [NUM_SESSIONS-1:0][31:0] peer_q;
  logic [NUM_SESSIONS-1:0][31:0] peer_q2;
  logic [NUM_SESSIONS-1:0][31:0] flight;
  logic [NUM_SESSIONS-1:0][WIN_W-1:0] room_bytes;
  logic [NUM_SESSIONS-1:0][QUEUE_DEPTH:1][WIN_W-1:0] limit_plain;
  logic [QUEUE_DEPTH:0][WIN_W-1:0] limit_host;
  logic [SESSION_W-1:0] limit_host_session;
  logic limit_host_valid;

  // bytes in flight first, then what the peer still takes, one add per stage
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic signed [33:0] wide;
      una_q[s]   <= sess_tcp[s].snd_una;
      nxt_q[s]   <= sess_tcp[s].snd_nxt;
      peer_q[s]  <= sess_tcp[s].peer_wnd;
      flight[s]  <= nxt_q[s] - una_q[s];
      peer_q2[s] <= peer_q[s];
      wide = $signed({2'b00, peer_q2[s]}) - $signed({2'b00, flight[s]});
      if (wide > ROOM_MAX) begin
        room_bytes[s] <= $unsigned(WIN_W'(ROOM_MAX));
      end else if (wide < -ROOM_MAX) begin
        room_bytes[s] <= $unsigned(WIN_W'(-ROOM_MAX));
      end else begin
        room_bytes[s] <= $unsigned(WIN_W'(wide));
      end
    end
  end

  // thresholds on pending bytes for the next group
  always_ff @(posedge clk) begin
    logic [WIN_W-1:0] host_bytes;
    logic [SESSION_IW-1:0] hs;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int m = 1; m <= QUEUE_DEPTH; m++) begin
        limit_plain[s][m] <= room_bytes[s] - WIN_W'(multiple[s][m]);
      end
    end
    hs = host_enter.session[SESSION_IW-1:0];
    host_bytes = '0;
    if (host_enter.kind == HOST_RESERVE) begin
      host_bytes = WIN_W'(host_enter.bytes);
    end else if (host_enter.kind == HOST_ADJUST) begin
      host_bytes = '0 - WIN_W'(host_enter.data[51:32]);
    end
    for (int m = 0; m <= QUEUE_DEPTH; m++) begin
      limit_host[m] <= room_bytes[hs] - WIN_W'(multiple[hs][m]) - host_bytes;
    end
    limit_host_session <= host_enter.session;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      limit_host_valid <= 1'b0;
    end else begin
      limit_host_valid <= host_enter.kind == HOST_RESERVE || host_enter.kind == HOST_ADJUST;
    end
  end

  // frame starts, delayed to line up with snd_nxt in the thresholds
  dzh_tx_start_t [NUM_ORDER_PORTS-1:0] start_q1;
  dzh_tx_start_t [NUM_ORDER_PORTS-1:0] start_q2;
  dzh_tx_start_t [NUM_ORDER_PORTS-1:0] start_q3;
  logic [NUM_SESSIONS-1:0][PEND_W-1:0] change_plain;
  logic [NUM_SESSIONS-1:0][PEND_W-1:0] change_host;
  logic [NUM_SESSIONS-1:0] pop_q;
  logic credit_q;
  logic [NUM_ORDER_PORTS-1:0] up_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
        start_q1[p].valid <= 1'b0;
        start_q2[p].valid <= 1'b0;
        start_q3[p].valid <= 1'b0;
      end
      pop_q    <= '0;
      credit_q <= 1'b0;
      up_q     <= '0;
      down_now <= '1;
    end else begin
      start_q1 <= tx_start;
      start_q2 <= start_q1;
      start_q3 <= start_q2;
      pop_q    <= queue_pop;
      credit_q <= log_credit;
      up_q     <= port_up;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        down_now[s] <= sess_tcp[s].down;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic [PEND_W-1:0] leaving;
      logic [PEND_W-1:0] released;
      leaving = '0;
      for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
        if (start_q3[p].valid && int'(start_q3[p].session) == s) begin
          leaving = leaving + (start_q3[p].host ? PEND_W'(start_q3[p].bytes)
                                                : PEND_W'(cfg_now[s].order_bytes));
        end
      end
      released = (host_enter.kind == HOST_ADJUST && enter_hit[s]) ?
          host_enter.data[32+:PEND_W] : '0;
      change_plain[s] <= -leaving - released;
      change_host[s]  <= -leaving - released + PEND_W'(host_enter.bytes);
    end
  end

  // order port of a reservation, compared a stage early so that the grant sees one flop
  logic port_wrong;

  always_ff @(posedge clk) begin
    logic [SESSION_IW-1:0] es;
    es = host_enter.session[SESSION_IW-1:0];
    port_wrong <= 32'(host_enter.port) != NUM_FEED_PORTS + 32'(cfg_now[es].port);
  end

  // host item of this group, ahead of its decisions
  logic host_window_ok;
  dzh_reject_e [NUM_SESSIONS-1:0] hold_reason;

  always_comb begin
    logic [SESSION_IW-1:0] hs;
    hs = host.session[SESSION_IW-1:0];
    host_window_ok = $signed(WIN_W'(pending[hs])) <= $signed(limit_host[0]);
    grant = 1'b0;
    refuse_reason = REJ_NONE;
    if (host.kind == HOST_RESERVE) begin
      if (hold[hs]) begin
        refuse_reason = hold_reason[hs];
      end else if (port_wrong) begin
        refuse_reason = REJ_WRONG_PORT;
      end else if (down_now[hs]) begin
        refuse_reason = REJ_SESSION_DOWN;
      end else if (!link_now[hs]) begin
        refuse_reason = REJ_LINK;
      end else if (!host_window_ok) begin
        refuse_reason = REJ_WINDOW;
      end else begin
        grant = 1'b1;
      end
    end
  end

  // a refused host frame holds its session until the host releases it, so that a later
  // frame of the session cannot overtake the refused one
  always_ff @(posedge clk) begin
    if (rst) begin
      hold <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (host.kind == HOST_RESERVE && host_hit[s] && !grant) begin
          hold[s] <= 1'b1;
        end else if (hold_release[s]) begin
          hold[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (host.kind == HOST_RESERVE && host_hit[s] && !hold[s]) begin
        hold_reason[s] <= refuse_reason;
      end
    end
  end

  risk_sess_cfg_t cfg_written;

  always_comb begin
    cfg_written.enable      = host.data[0];
    cfg_written.kill        = host.data[1];
    cfg_written.mode        = dzh_mode_e'(host.data[2]);
    cfg_written.port        = host.data[4];
    cfg_written.order_bytes = host.data[27:16];
    cfg_written.depth       = host.data[47:32];
    cfg_written.refill      = host.data[63:48];
    cfg_written.interval    = host.data[79:64];
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic host_window;
      cfg_now[s] = cfg[s];
      tokens_now[s] = tokens[s];
      if (host.kind == HOST_SESSION && host_hit[s]) begin
        cfg_now[s] = cfg_written;
        tokens_now[s] = host.data[80+:TOKEN_W];
      end else if (host.kind == HOST_ADJUST && host_hit[s] && host.data[16]) begin
        tokens_now[s] = host.data[0+:TOKEN_W];
      end
      link_now[s] = int'(cfg_now[s].port) < NUM_ORDER_PORTS ? up_q[cfg_now[s].port] : 1'b0;
      room_now[s] = room[s];
      pending_now[s] = pending[s];
      host_window = limit_host_valid && int'(limit_host_session) == s
          && (host.kind == HOST_ADJUST || grant);
      for (int m = 1; m <= QUEUE_DEPTH; m++) begin
        limit_now[s][m] = host_window ? limit_host[m] : limit_plain[s][m];
      end
    end
  end

  // next state for every count of orders accepted in the group, selected once the count is
  // known at the end of the chain
  logic [NUM_SESSIONS-1:0][MULTS-1:0][PEND_W-1:0] pending_next;
  logic [NUM_SESSIONS-1:0][MULTS-1:0][TOKEN_W-1:0] tokens_next;
  logic [NUM_SESSIONS-1:0][MULTS-1:0][2:0] room_next;
  logic [NUM_SESSIONS-1:0] refill_now;
  logic [RISK_LANES:0][LOG_W-1:0] log_room_next;

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic [PEND_W-1:0] change;
      change = (host.kind == HOST_RESERVE && grant && host_hit[s]) ? change_host[s]
                                                                   : change_plain[s];
      refill_now[s] = tick[s] == cfg[s].interval;
      for (int n = 0; n < MULTS; n++) begin
        logic [TOKEN_W:0] refilled;
        pending_next[s][n] = pending[s] + change + multiple[s][n];
        room_next[s][n] = room[s] - 3'(unsigned'(n)) + 3'(pop_q[s]);
        refilled = {1'b0, tokens_now[s]} - (TOKEN_W + 1)'(unsigned'(n))
            + (TOKEN_W + 1)'(refill_now[s] ? cfg[s].refill : '0);
        tokens_next[s][n] = refilled[TOKEN_W-1:0];
        if (host.kind == HOST_SESSION && host_hit[s]) begin
          tokens_next[s][n] = tokens_now[s] - TOKEN_W'(unsigned'(n));
        end else if (refill_now[s] && refilled > {1'b0, cfg[s].depth}) begin
          tokens_next[s][n] = cfg[s].depth;
        end
      end
    end
    for (int n = 0; n <= RISK_LANES; n++) begin
      log_room_next[n] = log_room - LOG_W'(unsigned'(n)) + LOG_W'(credit_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        cfg[s]     <= '0;
        tokens[s]  <= '0;
        tick[s]    <= '0;
        room[s]    <= 3'(QUEUE_DEPTH);
        pending[s] <= '0;
      end
      log_room <= LOG_W'(LOG_ORDERS);
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        cfg[s]     <= cfg_now[s];
        pending[s] <= pending_next[s][accepted[s]];
        room[s]    <= room_next[s][accepted[s]];
        tokens[s]  <= tokens_next[s][accepted[s]];
        if ((host.kind == HOST_SESSION && host_hit[s]) || refill_now[s]) begin
          tick[s] <= '0;
        end else begin
          tick[s] <= tick[s] + 1'b1;
        end
      end
      log_room <= log_room_next[accepted_total];
    end
  end

  // table read
  always_comb begin
    read_data = '0;
    read_data[0] = cfg[read_session].enable;
    read_data[1] = cfg[read_session].kill;
    read_data[2] = cfg[read_session].mode;
    read_data[4] = cfg[read_session].port;
    read_data[27:16] = cfg[read_session].order_bytes;
    read_data[47:32] = cfg[read_session].depth;
    read_data[63:48] = cfg[read_session].refill;
    read_data[79:64] = cfg[read_session].interval;
    read_data[95:80] = tokens[read_session];
    read_data[115:96] = pending[read_session];
    read_data[118:116] = room[read_session];
  end

endmodule
