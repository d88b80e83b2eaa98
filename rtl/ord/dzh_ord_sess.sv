module dzh_ord_sess
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic clk,
    input logic rst,

    // table access
    input  dzh_tbl_req_t tbl_req,
    output dzh_tbl_rsp_t tbl_rsp,

    // sequence allocation and abort return per order port
    input logic [NUM_ORDER_PORTS-1:0]                alloc_valid,
    input logic [NUM_ORDER_PORTS-1:0][SESSION_W-1:0] alloc_session,
    input logic [NUM_ORDER_PORTS-1:0][         31:0] alloc_seq,
    input logic [NUM_ORDER_PORTS-1:0][         15:0] alloc_ipid,
    input logic [NUM_ORDER_PORTS-1:0]                return_valid,
    input logic [NUM_ORDER_PORTS-1:0][SESSION_W-1:0] return_session,
    input logic [NUM_ORDER_PORTS-1:0][         31:0] return_seq,
    input logic [NUM_ORDER_PORTS-1:0][         15:0] return_ipid,

    // segments and verdicts of the order ports
    input dzh_tcp_rx_t  rx_tcp    [NUM_ORDER_PORTS],
    input dzh_verdict_t rx_verdict[NUM_ORDER_PORTS],
    input dzh_settle_t  rx_settle [NUM_ORDER_PORTS],

    // session state
    output logic          [NUM_SESSIONS-1:0]                   enable,
    output logic          [NUM_SESSIONS-1:0][ORDER_PORT_W-1:0] order_port,
    output dzh_sess_tcp_t [NUM_SESSIONS-1:0]                   tcp,
    output logic          [NUM_SESSIONS-1:0][            15:0] ipid,

    // session down events
    output logic                 down_event,
    output logic [SESSION_W-1:0] down_session,
    output logic [         31:0] down_seq,
    output logic [          7:0] down_flags,
    input  logic                 down_taken
);

  typedef struct packed {
    logic [3:0]  wscale;
    logic [31:0] local_ip;
    logic [31:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
  } sess_cfg_t;

  sess_cfg_t [NUM_SESSIONS-1:0]       cfg;
  logic      [NUM_SESSIONS-1:0]       down_pending;
  logic      [NUM_SESSIONS-1:0][31:0] pending_seq;
  logic      [NUM_SESSIONS-1:0][ 7:0] pending_flags;

  // table access
  logic                               tbl_hit;
  logic                               tbl_hit_q;
  logic                               tbl_write;
  logic                               tbl_write_q;
  logic      [  SESSION_AW-1:0]       tbl_session;
  logic      [      TBL_DW-1:0]       tbl_wdata;
  logic      [      TBL_DW-1:0]       tbl_rdata;

  assign tbl_hit = tbl_req.valid && tbl_req.table_id == TBL_SESSION &&
      tbl_req.index < TBL_IDX_W'(NUM_SESSIONS);
  assign tbl_write = tbl_hit && tbl_req.write;
  assign tbl_session = SESSION_AW'(tbl_req.index);
  assign tbl_wdata = tbl_req.wdata;

  always_ff @(posedge clk) begin
    if (rst) begin
      tbl_hit_q   <= 1'b0;
      tbl_write_q <= 1'b0;
    end else begin
      tbl_hit_q   <= tbl_hit;
      tbl_write_q <= tbl_write;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_hit && !tbl_req.write) begin
      tbl_rdata <= '0;
      tbl_rdata[0] <= enable[tbl_session];
      tbl_rdata[3:1] <= 3'(order_port[tbl_session]);
      tbl_rdata[7:4] <= cfg[tbl_session].wscale;
      tbl_rdata[63:32] <= cfg[tbl_session].local_ip;
      tbl_rdata[95:64] <= cfg[tbl_session].remote_ip;
      tbl_rdata[111:96] <= cfg[tbl_session].local_port;
      tbl_rdata[127:112] <= cfg[tbl_session].remote_port;
      tbl_rdata[159:128] <= tcp[tbl_session].snd_nxt;
      tbl_rdata[175:160] <= ipid[tbl_session];
      tbl_rdata[207:176] <= tcp[tbl_session].peer_wnd;
      tbl_rdata[239:208] <= tcp[tbl_session].snd_una;
      tbl_rdata[240] <= tcp[tbl_session].down;
    end
  end

  logic unused;
  assign unused = ^{tbl_wdata[255:208], tbl_wdata[31:8]};

  assign tbl_rsp.ack = tbl_hit_q;
  assign tbl_rsp.rdata = (tbl_hit_q && !tbl_write_q) ? tbl_rdata : '0;

  // segment waiting for its verdict
  dzh_tcp_rx_t  [NUM_ORDER_PORTS-1:0]                   waiting;
  dzh_verdict_t [NUM_ORDER_PORTS-1:0]                   last_verdict;
  dzh_tcp_rx_t  [NUM_ORDER_PORTS-1:0]                   segment;
  logic         [NUM_ORDER_PORTS-1:0][NUM_SESSIONS-1:0] match;
  dzh_tcp_rx_t  [NUM_ORDER_PORTS-1:0]                   matched;

  for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_rx
    logic         verdict_now;
    logic         verdict_before;
    logic         verdict_waiting;
    logic         judged;
    dzh_tcp_rx_t  judged_segment;
    logic         judged_pass;
    logic         judged_later;
    logic         judged_good;
    logic         judged_wait;
    logic         park;
    logic         unpark;
    dzh_tcp_rx_t  parked_segment;
    logic         parked_good;

    // When the window is in the last beat of a short frame, as at 25G, the verdict comes with
    // the TCP fields or one cycle ahead of them, so both are matched against the new segment.
    assign verdict_now = rx_tcp[o].valid && rx_verdict[o].valid &&
        rx_verdict[o].frame_id == rx_tcp[o].frame_id;
    assign verdict_before = rx_tcp[o].valid && last_verdict[o].valid &&
        last_verdict[o].frame_id == rx_tcp[o].frame_id;
    assign verdict_waiting = waiting[o].valid && rx_verdict[o].valid &&
        rx_verdict[o].frame_id == waiting[o].frame_id;

    assign judged = verdict_now || verdict_before || verdict_waiting;
    assign judged_segment = (verdict_now || verdict_before) ? rx_tcp[o] : waiting[o];
    assign judged_pass = (!verdict_now && verdict_before) ? last_verdict[o].good :
        rx_verdict[o].good;
    assign judged_later = (!verdict_now && verdict_before) ? last_verdict[o].waiting :
        rx_verdict[o].waiting;
    assign judged_good = judged && judged_pass;
    assign judged_wait = judged_good && judged_later;

    // segments whose good verdict waits for its settle event, in frame order
    if (HAS_25G) begin : g_park
      localparam int PARK_W = $clog2(SETTLE_SEGMENTS);

      typedef struct packed {
        logic        settled;
        logic        good;
        dzh_tcp_rx_t segment;
      } parked_t;

      parked_t     [SETTLE_SEGMENTS-1:0] parked;
      logic        [SETTLE_SEGMENTS-1:0] held;
      logic        [         PARK_W-1:0] read_ptr;
      logic        [         PARK_W-1:0] write_ptr;
      logic        [           PARK_W:0] count;
      logic                              push;
      logic                              push_covered;
      logic        [     PORT_W-1:0]     line_port;

      assign line_port = PORT_W'(NUM_FEED_PORTS + o);

      // a segment with a final good verdict joins the queue behind waiting ones to stay in order
      assign push = judged_wait || (judged_good && count != '0);
      assign push_covered = settle_covers(rx_settle[o], line_port, judged_segment.frame_id);
      logic head_covered;

      // the head leaves in the cycle its settle event is seen
      assign head_covered = !parked[read_ptr].settled &&
          settle_covers(rx_settle[o], line_port, parked[read_ptr].segment.frame_id);
      assign unpark = held[read_ptr] && (parked[read_ptr].settled || head_covered);
      assign park = push;
      assign parked_segment = parked[read_ptr].segment;
      assign parked_good = head_covered ? !rx_settle[o].cancel : parked[read_ptr].good;

      always_ff @(posedge clk) begin
        if (rst) begin
          held <= '0;
          read_ptr <= '0;
          write_ptr <= '0;
          count <= '0;
        end else begin
          for (int e = 0; e < SETTLE_SEGMENTS; e++) begin
            if (held[e] && !parked[e].settled &&
                settle_covers(rx_settle[o], line_port, parked[e].segment.frame_id)) begin
              parked[e].settled <= 1'b1;
              parked[e].good <= !rx_settle[o].cancel;
            end
          end
          if (unpark) begin
            held[read_ptr] <= 1'b0;
            read_ptr <= read_ptr + PARK_W'(1);
          end
          if (push && count != (PARK_W + 1)'(SETTLE_SEGMENTS)) begin
            held[write_ptr] <= 1'b1;
            parked[write_ptr] <= '{
                settled: !judged_wait || push_covered,
                good: !judged_wait || !rx_settle[o].cancel,
                segment: judged_segment
            };
            write_ptr <= write_ptr + PARK_W'(1);
          end
          count <= count + (PARK_W + 1)'(push && count != (PARK_W + 1)'(SETTLE_SEGMENTS)) -
              (PARK_W + 1)'(unpark);
        end
      end
    end else begin : g_no_park
      assign park = 1'b0;
      assign unpark = 1'b0;
      assign parked_segment = '0;
      assign parked_good = 1'b0;

      logic unused_wait;
      assign unused_wait = ^{judged_wait, rx_settle[o]};
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        waiting[o].valid <= 1'b0;
        last_verdict[o].valid <= 1'b0;
        segment[o].valid <= 1'b0;
        matched[o].valid <= 1'b0;
        match[o] <= '0;
      end else begin
        last_verdict[o] <= rx_verdict[o];

        if (rx_tcp[o].valid) begin
          waiting[o] <= rx_tcp[o];
          waiting[o].valid <= !verdict_now && !verdict_before;
        end else if (verdict_waiting) begin
          waiting[o].valid <= 1'b0;
        end

        if (unpark) begin
          segment[o] <= parked_segment;
          segment[o].valid <= parked_good;
        end else begin
          segment[o] <= judged_segment;
          segment[o].valid <= judged_good && !park;
        end

        matched[o] <= segment[o];
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          match[o][s] <= segment[o].valid && enable[s] && order_port[s] == ORDER_PORT_W'(o) &&
              segment[o].ip_src == cfg[s].remote_ip && segment[o].ip_dst == cfg[s].local_ip &&
              segment[o].sport == cfg[s].remote_port && segment[o].dport == cfg[s].local_port;
        end
      end
    end
  end

  // sequence state
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    logic               hit;
    dzh_tcp_rx_t        seg;
    logic        [31:0] acked;
    logic        [31:0] outstanding;
    logic               load;
    logic        [31:0] load_seq;
    logic        [15:0] load_ipid;
    logic               new_ack;

    always_comb begin
      hit = 1'b0;
      seg = matched[0];
      load = 1'b0;
      load_seq = alloc_seq[0];
      load_ipid = alloc_ipid[0];
      for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
        if (match[o][s]) begin
          hit = 1'b1;
          seg = matched[o];
        end
        if (alloc_valid[o] && alloc_session[o] == SESSION_W'(s)) begin
          load = 1'b1;
          load_seq = alloc_seq[o];
          load_ipid = alloc_ipid[o];
        end
        if (return_valid[o] && return_session[o] == SESSION_W'(s)) begin
          load = 1'b1;
          load_seq = return_seq[o];
          load_ipid = return_ipid[o];
        end
      end
      acked = seg.ack - tcp[s].snd_una;
      outstanding = tcp[s].snd_nxt - tcp[s].snd_una;
      new_ack = hit && seg.flags[TCP_ACK] && acked != '0 && acked <= outstanding;
    end

    logic unused_seg;
    assign unused_seg = ^{seg.valid, seg.port, seg.frame_id, seg.ip_src, seg.ip_dst, seg.sport,
                          seg.dport, seg.payload_len};

    always_ff @(posedge clk) begin
      if (rst) begin
        enable[s] <= 1'b0;
        order_port[s] <= '0;
        tcp[s] <= '0;
        ipid[s] <= '0;
        down_pending[s] <= 1'b0;
      end else if (tbl_write && tbl_session == SESSION_AW'(s)) begin
        enable[s] <= tbl_wdata[0];
        order_port[s] <= ORDER_PORT_W'(tbl_wdata[3:1]);
        tcp[s].snd_nxt <= tbl_wdata[159:128];
        tcp[s].snd_una <= tbl_wdata[159:128];
        ipid[s] <= tbl_wdata[175:160];
        tcp[s].peer_wnd <= tbl_wdata[207:176];
        tcp[s].down <= 1'b0;
        down_pending[s] <= 1'b0;
      end else begin
        if (load) begin
          tcp[s].snd_nxt <= load_seq;
          ipid[s] <= load_ipid;
        end
        if (new_ack) begin
          tcp[s].snd_una  <= seg.ack;
          tcp[s].peer_wnd <= 32'(seg.window) << cfg[s].wscale;
        end
        if (hit && (seg.flags[TCP_RST] || seg.flags[TCP_FIN]) && !tcp[s].down) begin
          tcp[s].down <= 1'b1;
          down_pending[s] <= 1'b1;
          pending_seq[s] <= seg.seq;
          pending_flags[s] <= seg.flags;
        end else if (down_taken && down_session == SESSION_W'(s)) begin
          down_pending[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tbl_write && tbl_session == SESSION_AW'(s)) begin
        cfg[s].wscale <= tbl_wdata[7:4];
        cfg[s].local_ip <= tbl_wdata[63:32];
        cfg[s].remote_ip <= tbl_wdata[95:64];
        cfg[s].local_port <= tbl_wdata[111:96];
        cfg[s].remote_port <= tbl_wdata[127:112];
      end
    end
  end

  // down events, lowest session first
  always_comb begin
    down_event   = 1'b0;
    down_session = '0;
    for (int s = NUM_SESSIONS - 1; s >= 0; s--) begin
      if (down_pending[s]) begin
        down_event   = 1'b1;
        down_session = SESSION_W'(s);
      end
    end
  end

  assign down_seq   = pending_seq[down_session];
  assign down_flags = pending_flags[down_session];

endmodule
