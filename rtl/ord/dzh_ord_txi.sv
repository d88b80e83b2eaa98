module dzh_ord_txi
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic clk,
    input logic rst,

    // injection stream
    input  dzh_axis_t txi_beat,
    output logic      txi_ready,

    // session configuration for the frame checks
    input logic [NUM_SESSIONS-1:0] session_enable,

    // buffer writes, one port at a time
    output logic [NUM_PORTS-1:0] write_en,
    output logic [          5:0] write_addr,
    output logic [         63:0] write_data,
    output logic                 write_last,
    output logic                 write_empty,

    // head buffer of each port
    output logic       [NUM_PORTS-1:0] head_ready,
    output logic       [NUM_PORTS-1:0] head_buf,
    output host_desc_t [NUM_PORTS-1:0] head_desc,
    input  logic       [NUM_PORTS-1:0] head_start,
    input  logic       [NUM_PORTS-1:0] release_en,
    input  logic       [NUM_PORTS-1:0] release_buf,

    // buffer states for the host store
    output logic [NUM_PORTS-1:0][1:0] buf_held,
    output logic [NUM_PORTS-1:0][1:0] buf_ready,
    output logic [NUM_PORTS-1:0][1:0] buf_drop,

    // window reservations
    output dzh_hostres_req_t hostres_req,
    input  dzh_hostres_rsp_t hostres_rsp,

    // refused and malformed session frames
    output logic                        event_valid,
    output logic        [SESSION_W-1:0] event_session,
    output logic        [   PORT_W-1:0] event_port,
    output dzh_reject_e                 event_reason,
    input  logic                        event_taken,

    output logic [1:0] discard,
    output logic       refuse,
    output logic       port_refuse
);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_GRANT,
    BUF_READY,
    BUF_SEND
  } buf_state_e;

  buf_state_e [NUM_PORTS-1:0][1:0] state;
  host_desc_t [NUM_PORTS-1:0][1:0] desc;
  logic       [NUM_PORTS-1:0]      older;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head
    assign head_ready[p] = state[p][older[p]] == BUF_READY;
    assign head_buf[p]   = older[p];
    assign head_desc[p]  = desc[p][older[p]];
    for (genvar b = 0; b < 2; b++) begin : g_state
      assign buf_held[p][b]  = state[p][b] == BUF_FILL || state[p][b] == BUF_GRANT;
      assign buf_ready[p][b] = state[p][b] == BUF_READY || state[p][b] == BUF_SEND;
    end
  end

  // intake
  typedef enum logic [1:0] {
    IN_HEADER,
    IN_BODY,
    IN_DROP
  } in_state_e;

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic                 buffer;
    logic                 session_mode;
    logic [SESSION_W-1:0] session;
    logic [7:0]           ip_ofs;
    logic [7:0]           tcp_ofs;
  } frame_ctx_t;

  in_state_e               in_state;
  frame_ctx_t              ctx;
  logic       [       5:0] beat_index;
  logic                    too_long;
  logic       [PORT_W-1:0] header_port;
  logic                    header_port_ok;
  logic                    free_buf;
  logic                    has_free;
  logic                    take;

  assign header_port = txi_beat.tdata[PORT_W-1:0];
  assign header_port_ok = header_port < PORT_W'(NUM_PORTS);

  always_comb begin
    has_free = 1'b0;
    free_buf = 1'b0;
    if (header_port_ok) begin
      if (state[header_port][0] == BUF_FREE) begin
        has_free = 1'b1;
      end else if (state[header_port][1] == BUF_FREE) begin
        has_free = 1'b1;
        free_buf = 1'b1;
      end
    end
  end

  always_comb begin
    txi_ready = 1'b0;
    if (!rst) begin
      if (in_state != IN_HEADER) begin
        txi_ready = 1'b1;
      end else if (txi_beat.tvalid) begin
        txi_ready = !header_port_ok || has_free;
      end
    end
  end

  assign take = txi_beat.tvalid && txi_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_state <= IN_HEADER;
    end else if (take) begin
      case (in_state)
        IN_HEADER: begin
          if (txi_beat.tlast) begin
            in_state <= IN_HEADER;
          end else begin
            in_state <= header_port_ok ? IN_BODY : IN_DROP;
          end
        end
        default: begin
          if (txi_beat.tlast) begin
            in_state <= IN_HEADER;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take && in_state == IN_HEADER) begin
      ctx.port <= header_port;
      ctx.buffer <= free_buf;
      ctx.session_mode <= txi_beat.tdata[8];
      ctx.session <= txi_beat.tdata[16+:SESSION_W];
      ctx.ip_ofs <= txi_beat.tdata[31:24];
      ctx.tcp_ofs <= txi_beat.tdata[39:32];
      beat_index <= '0;
      too_long <= 1'b0;
    end else if (take) begin
      beat_index <= beat_index + 6'd1;
      if (beat_index >= 6'(HOST_WORDS)) begin
        too_long <= 1'b1;
      end
    end
  end

  always_comb begin
    write_en   = '0;
    write_addr = {ctx.buffer, beat_index[4:0]};
    write_data = txi_beat.tdata;
    write_last = txi_beat.tlast;
    write_empty = txi_beat.tkeep == '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_en[p] = take && in_state == IN_BODY && beat_index < 6'(HOST_WORDS) &&
          ctx.port == PORT_W'(p);
    end
  end

  // register the beat, then add its bytes to the checksum sums
  logic                             stage_valid;
  logic                             stage_first;
  logic                             stage_last;
  logic       [WORD_BYTES-1:0][7:0] stage_data;
  logic       [WORD_BYTES-1:0]      stage_keep;
  logic       [           4:0]      stage_index;
  logic                             stage_too_long;
  logic       [           8:0]      stage_length;
  frame_ctx_t                       stage_ctx;
  logic                             header_only;
  beat_sums_t                       sums;
  logic       [          15:0]      ip_hi;
  logic       [          15:0]      ip_lo;
  logic       [          15:0]      tcp_hi;
  logic       [          15:0]      tcp_lo;
  logic       [           3:0]      data_offset;

  function automatic logic [3:0] ones(logic [WORD_BYTES-1:0] keep);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      count += 4'(keep[lane]);
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
      header_only <= 1'b0;
    end else begin
      stage_valid <= take && in_state == IN_BODY;
      header_only <= take && in_state == IN_HEADER && txi_beat.tlast && header_port_ok;
    end
  end

  always_ff @(posedge clk) begin
    stage_first <= beat_index == '0;
    stage_last <= txi_beat.tlast;
    stage_data <= txi_beat.tdata;
    stage_keep <= txi_beat.tkeep;
    stage_index <= beat_index[4:0];
    stage_too_long <= too_long || beat_index >= 6'(HOST_WORDS);
    stage_length <= {beat_index[5:0], 3'b000} + 9'(ones(txi_beat.tkeep));
    stage_ctx <= ctx;
    if (take && in_state == IN_HEADER) begin
      stage_ctx.port <= header_port;
      stage_ctx.buffer <= free_buf;
      stage_ctx.session_mode <= txi_beat.tdata[8];
      stage_ctx.session <= txi_beat.tdata[16+:SESSION_W];
    end
  end

  assign sums = word_sums(
      stage_data,
      stage_keep,
      stage_index,
      host_map(
          stage_ctx.ip_ofs, stage_ctx.tcp_ofs
      ),
      stage_ctx.ip_ofs,
      stage_ctx.tcp_ofs,
      9'(HOST_BYTES)
  );

  // frame totals
  logic             total_valid;
  frame_ctx_t       total_ctx;
  logic       [8:0] total_length;
  logic             total_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= (stage_valid && stage_last) || header_only;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      ip_hi  <= (stage_first ? 16'd0 : ip_hi) + 16'(sums.ip_hi);
      ip_lo  <= (stage_first ? 16'd0 : ip_lo) + 16'(sums.ip_lo);
      tcp_hi <= (stage_first ? 16'd0 : tcp_hi) + 16'(sums.tcp_hi);
      tcp_lo <= (stage_first ? 16'd0 : tcp_lo) + 16'(sums.tcp_lo);
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        if ({1'b0, stage_index, 3'(lane)} == 9'(stage_ctx.tcp_ofs) + 9'd12) begin
          data_offset <= stage_data[lane][7:4];
        end
      end
      total_length <= stage_length;
      total_bad <= stage_too_long || (stage_first && stage_length == '0);
      total_ctx <= stage_ctx;
    end else if (header_only) begin
      total_length <= '0;
      total_bad <= 1'b1;
      total_ctx <= stage_ctx;
    end
  end

  // checks and folded sums
  logic              final_valid;
  frame_ctx_t        final_ctx;
  logic       [ 8:0] final_length;
  logic              final_ok;
  logic       [23:0] final_ip;
  logic       [23:0] final_tcp;
  logic       [15:0] final_bytes;
  logic              session_ok;

  always_comb begin
    session_ok = 32'(total_ctx.port) >= NUM_FEED_PORTS &&
        32'(total_ctx.session) < NUM_SESSIONS &&
        session_enable[SESSION_AW'(total_ctx.session)] &&
        !total_ctx.ip_ofs[0] && total_ctx.ip_ofs >= 8'd14 && !total_ctx.tcp_ofs[0] &&
        9'(total_ctx.tcp_ofs) >= 9'(total_ctx.ip_ofs) + 9'd20 &&
        total_length >= 9'(total_ctx.tcp_ofs) + 9'd20;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= total_valid;
    end
  end

  always_ff @(posedge clk) begin
    final_ctx <= total_ctx;
    final_length <= total_length;
    final_ok <= !total_bad && total_length <= 9'(HOST_BYTES) &&
        (!total_ctx.session_mode || session_ok);
    final_ip <= {ip_hi, 8'h00} + 24'(ip_lo);
    final_tcp <= {tcp_hi, 8'h00} + 24'(tcp_lo) + 24'd6 + 24'(total_length - 9'(total_ctx.tcp_ofs));
    final_bytes <= 16'(total_length) - 16'(total_ctx.tcp_ofs) - {10'd0, data_offset, 2'b00};
  end

  // grant requests in the order frames were stored
  localparam int GQ_DEPTH = 2 * NUM_PORTS;
  localparam int GQ_W = $clog2(GQ_DEPTH);

  logic [GQ_DEPTH-1:0][PORT_W:0] grant_queue;
  logic [    GQ_W-1:0]           gq_read;
  logic [    GQ_W-1:0]           gq_write;
  logic [      GQ_W:0]           gq_count;
  logic                          gq_push;
  logic                          gq_pop;
  logic                          outstanding;
  logic [  PORT_W-1:0]           req_port;
  logic                          req_buf;

  assign gq_push = final_valid && final_ok && final_ctx.session_mode;
  assign gq_pop  = gq_count != '0 && !outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      gq_read <= '0;
      gq_write <= '0;
      gq_count <= '0;
      outstanding <= 1'b0;
    end else begin
      if (gq_push) begin
        gq_write <= (32'(gq_write) == GQ_DEPTH - 1) ? '0 : gq_write + GQ_W'(1);
      end
      if (gq_pop) begin
        gq_read <= (32'(gq_read) == GQ_DEPTH - 1) ? '0 : gq_read + GQ_W'(1);
        outstanding <= 1'b1;
      end else if (hostres_rsp.valid) begin
        outstanding <= 1'b0;
      end
      gq_count <= gq_count + (GQ_W + 1)'(gq_push) - (GQ_W + 1)'(gq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (gq_push) begin
      grant_queue[gq_write] <= {final_ctx.port, final_ctx.buffer};
    end
    if (gq_pop) begin
      {req_port, req_buf} <= grant_queue[gq_read];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hostres_req <= '0;
    end else begin
      hostres_req.valid <= gq_pop;
      hostres_req.port <= grant_queue[gq_read][PORT_W:1];
      hostres_req.buffer <= grant_queue[gq_read][0];
      hostres_req.session <= desc[grant_queue[gq_read][PORT_W:1]][grant_queue[gq_read][0]].session;
      hostres_req.bytes <= desc[grant_queue[gq_read][PORT_W:1]][grant_queue[gq_read][0]].bytes;
    end
  end

  // buffer states
  logic refused_answer;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= '{default: '{default: BUF_FREE}};
      older <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int b = 0; b < 2; b++) begin
          if (take && in_state == IN_HEADER && header_port_ok && header_port == PORT_W'(p) &&
              free_buf == 1'(b)) begin
            state[p][b] <= BUF_FILL;
            if (state[p][1-b] == BUF_FREE) begin
              older[p] <= 1'(b);
            end
          end
          if (final_valid && final_ctx.port == PORT_W'(p) && final_ctx.buffer == 1'(b)) begin
            if (!final_ok) begin
              state[p][b] <= BUF_FREE;
              older[p] <= !1'(b);
            end else begin
              state[p][b] <= final_ctx.session_mode ? BUF_GRANT : BUF_READY;
            end
          end
          if (hostres_rsp.valid && outstanding && req_port == PORT_W'(p) && req_buf == 1'(b)) begin
            if (hostres_rsp.granted) begin
              state[p][b] <= BUF_READY;
            end else begin
              state[p][b] <= BUF_FREE;
              older[p] <= !1'(b);
            end
          end
          if (head_start[p] && older[p] == 1'(b)) begin
            state[p][b] <= BUF_SEND;
          end
          if (release_en[p] && release_buf[p] == 1'(b)) begin
            state[p][b] <= BUF_FREE;
            older[p] <= !1'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid && final_ok) begin
      desc[final_ctx.port][final_ctx.buffer] <= '{
          session_mode: final_ctx.session_mode,
          session: final_ctx.session,
          length: final_length,
          ip_ofs: final_ctx.ip_ofs,
          tcp_ofs: final_ctx.tcp_ofs,
          ip_sum: fold(final_ip),
          tcp_sum: fold(final_tcp),
          bytes: final_bytes
      };
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < 2; b++) begin
        buf_drop[p][b] = (final_valid && !final_ok && final_ctx.port == PORT_W'(p) &&
                          final_ctx.buffer == 1'(b)) ||
            (refused_answer && req_port == PORT_W'(p) && req_buf == 1'(b));
      end
    end
  end

  assign discard = 2'(final_valid && !final_ok) +
      2'(take && txi_beat.tlast && (in_state == IN_DROP || (in_state == IN_HEADER && !header_port_ok)));
  logic unused;
  assign unused = ^{hostres_rsp.port, hostres_rsp.buffer};

  // risk refuses a session frame for another order port, and it is counted apart
  assign refused_answer = hostres_rsp.valid && outstanding && !hostres_rsp.granted;
  assign refuse = refused_answer && hostres_rsp.reason != REJ_WRONG_PORT;
  assign port_refuse = refused_answer && hostres_rsp.reason == REJ_WRONG_PORT;

  // events
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [PORT_W-1:0]    port;
    dzh_reject_e          reason;
  } event_t;

  event_t [3:0] events;
  logic   [1:0] ev_read;
  logic   [1:0] ev_write;
  logic   [2:0] ev_count;
  logic         ev_malformed;
  logic         ev_refused;
  event_t       malformed_event;
  event_t       refused_event;

  assign ev_malformed = final_valid && !final_ok && final_ctx.session_mode;
  assign ev_refused = refused_answer;
  assign malformed_event = '{session: final_ctx.session, port: final_ctx.port, reason: REJ_NONE};
  assign refused_event = '{
          session: desc[req_port][req_buf].session,
          port: req_port,
          reason: hostres_rsp.reason
      };

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_read  <= '0;
      ev_write <= '0;
      ev_count <= '0;
    end else begin
      ev_write <= ev_write + 2'(ev_malformed) + 2'(ev_refused);
      ev_read  <= ev_read + 2'(event_taken);
      ev_count <= ev_count + 3'(ev_malformed) + 3'(ev_refused) - 3'(event_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (ev_malformed) begin
      events[ev_write] <= malformed_event;
    end
    if (ev_refused) begin
      events[ev_write+2'(ev_malformed)] <= refused_event;
    end
  end

  assign event_valid = ev_count != '0;
  assign event_session = events[ev_read].session;
  assign event_port = events[ev_read].port;
  assign event_reason = events[ev_read].reason;

endmodule
