module dzh_parse
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_parse_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_frame_if.snk  frame,
          dzh_parse_if.src  parse
);

  localparam bit FEED_PORT = PORT < NUM_FEED_PORTS;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam int unsigned UDP_HEADER = 8;
  localparam int unsigned TCP_HEADER_END = 16;
  localparam int END_W = 17;

  // stage 1: header fields
  dzh_parse_fields_t fields;
  dzh_frame_beat_t   beat;

  dzh_parse_fields u_fields (
      .clk   (clk),
      .rst   (rst),
      .beat  (frame.beat),
      .fields(fields)
  );

  assign beat = fields.beat;

  // stage 2: frame state
  logic                    active;
  logic                    decided;
  dzh_action_e             action;
  logic                    slow_open;
  logic                    slow_started;
  logic                    payload_open;
  logic                    payload_done;
  logic                    end_sent;
  logic                    tcp_sent;
  logic        [SUM_W-1:0] sum_high;
  logic        [SUM_W-1:0] sum_low;
  logic                    cut_pending;
  logic        [      1:0] miss_action;
  logic                    other_drop;

  logic                    fresh;
  logic                    live;
  logic                    decided_now;
  dzh_action_e             action_now;
  logic                    slow_open_now;
  logic                    slow_started_now;
  logic                    payload_open_now;
  logic                    payload_done_now;
  logic                    end_sent_now;
  logic                    tcp_sent_now;

  assign fresh = beat.valid && beat.first;
  assign live = beat.valid && (fresh || active);
  assign decided_now = fresh ? !FEED_PORT : decided;
  assign action_now = fresh ? ACTION_HOST : action;
  assign slow_open_now = fresh || slow_open;
  assign slow_started_now = !fresh && slow_started;
  assign payload_open_now = !fresh && payload_open;
  assign payload_done_now = !fresh && payload_done;
  assign end_sent_now = !fresh && end_sent;
  assign tcp_sent_now = !fresh && tcp_sent;

  // header checksum
  logic [SUM_W-1:0] high_total;
  logic [SUM_W-1:0] low_total;
  logic [     20:0] word_sum;
  logic [     16:0] fold_once;
  logic [     15:0] fold_twice;
  logic             checksum_ok;

  assign high_total = (fresh ? '0 : sum_high) + fields.sum_high;
  assign low_total = (fresh ? '0 : sum_low) + fields.sum_low;
  assign word_sum = {high_total, 8'h00} + 21'(low_total);
  assign fold_once = {1'b0, word_sum[15:0]} + 17'(word_sum[20:16]);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);
  assign checksum_ok = fold_twice == 16'hFFFF;

  // fields that have landed
  logic [      3:0] ihl;
  logic [      5:0] header_bytes;
  logic [OFS_W-1:0] l3;
  logic [OFS_W-1:0] l4;
  logic             type_landed;
  logic             ihl_landed;
  logic             total_landed;
  logic             header_landed;
  logic             udp_landed;
  logic             tcp_landed;
  logic             is_ipv4;
  logic             lengths_ok;
  logic             fragment;
  logic [     15:0] ip_payload;
  logic [END_W-1:0] ip_end;
  logic [OFS_W-1:0] payload_start;

  assign ihl = fields.ver_ihl[3:0];
  assign header_bytes = {ihl, 2'b00};
  assign l3 = OFS_W'(fields.l3);
  assign l4 = OFS_W'(fields.l4);
  assign type_landed = fields.received >= l3;
  assign ihl_landed = fields.received > l3;
  assign total_landed = fields.received >= l3 + OFS_W'(3'd4);
  assign header_landed = total_landed && fields.l4_known && fields.received >= l4;
  assign udp_landed = header_landed && fields.received >= l4 + OFS_W'(3'd6);
  assign tcp_landed = header_landed && fields.received >= l4 + OFS_W'(TCP_HEADER_END);
  assign is_ipv4 = ihl_landed && fields.ethertype == ETHERTYPE_IPV4 && fields.ver_ihl[7:4] == 4'd4;
  assign lengths_ok = ihl >= 4'd5 && fields.total_length >= 16'(header_bytes) + 16'(UDP_HEADER);
  assign fragment = fields.fragment[13] || fields.fragment[12:0] != '0;
  assign ip_payload = fields.total_length - 16'(header_bytes);
  assign ip_end = END_W'(fields.l3) + END_W'(fields.total_length);
  assign payload_start = l4 + OFS_W'(UDP_HEADER);

  // classification
  logic        filter_hit;
  dzh_action_e filter_action;
  logic        ready;
  dzh_why_e    why;
  dzh_action_e verdict_action;
  dzh_action_e failed_action;

  dzh_parse_filter #(
      .PORT(PORT)
  ) u_filter (
      .clk       (clk),
      .rst       (rst),
      .tbl       (tbl),
      .group     (fields.ip_dst),
      .udp_port  (fields.dport),
      .hit       (filter_hit),
      .hit_action(filter_action)
  );

  assign failed_action = other_drop ? ACTION_DROP : ACTION_HOST;

  always_comb begin
    ready = 1'b1;
    why = WHY_NONE;
    verdict_action = failed_action;
    if (type_landed && fields.ethertype != ETHERTYPE_IPV4) begin
      why = WHY_NOT_IPV4;
    end else if (ihl_landed && fields.ver_ihl[7:4] != 4'd4) begin
      why = WHY_NOT_IPV4;
    end else if (total_landed && !lengths_ok) begin
      why = WHY_BAD_LENGTH;
    end else if (header_landed && !checksum_ok) begin
      why = WHY_BAD_CHECKSUM;
    end else if (header_landed && fragment) begin
      why = WHY_FRAGMENT;
    end else if (header_landed && fields.protocol != PROTOCOL_UDP) begin
      why = WHY_NOT_UDP;
    end else if (udp_landed && fields.udp_length != ip_payload) begin
      why = WHY_BAD_LENGTH;
    end else if (udp_landed && filter_hit) begin
      verdict_action = filter_action;
      why = (filter_action == ACTION_DROP) ? WHY_FILTER_DROP : WHY_NONE;
    end else if (udp_landed) begin
      verdict_action = (miss_action == 2'd0) ? ACTION_FEED :
          (miss_action == 2'd1) ? ACTION_HOST : ACTION_DROP;
      why = (miss_action == 2'd0) ? WHY_NONE : WHY_NO_MATCH;
    end else if (beat.last) begin
      why = WHY_BAD_LENGTH;
    end else begin
      ready = 1'b0;
    end
  end

  logic        decide;
  dzh_action_e action_next;

  assign decide = live && !decided_now && ready;
  assign action_next = decide ? verdict_action : action_now;

  // payload lanes
  logic [LANES-1:0] payload_keep;
  logic             reached_end;
  logic             feeding;
  logic             early_end;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [OFS_W-1:0] position;
      position = beat.ofs + OFS_W'(unsigned'(lane));
      payload_keep[lane] = beat.keep[lane] && position >= payload_start &&
          END_W'(position) < ip_end;
    end
  end

  assign reached_end = END_W'(fields.received) >= ip_end;
  assign feeding = FEED_PORT && live && (decided_now || decide) && action_next == ACTION_FEED &&
      !payload_done_now;
  assign early_end = beat.last && !reached_end;

  // outputs
  dzh_payload_beat_t                  payload;
  dzh_frame_beat_t                    slow;
  dzh_frame_end_t                     frame_end;
  dzh_tcp_rx_t                        tcp;
  logic              [FRAME_ID_W-1:0] cut_id;
  logic              [     OFS_W-1:0] cut_ofs;

  always_ff @(posedge clk) begin
    payload.first <= 1'b0;
    payload.last <= 1'b0;
    payload.cut <= 1'b0;
    payload.keep <= payload_keep;
    payload.pofs <= beat.ofs - payload_start;
    payload.port <= PORT_W'(PORT);
    payload.frame_id <= beat.frame_id;
    payload.data <= beat.data;
    if (rst) begin
      payload.valid <= 1'b0;
    end else if (cut_pending) begin
      payload.valid <= 1'b1;
      payload.last <= 1'b1;
      payload.cut <= 1'b1;
      payload.keep <= '0;
      payload.pofs <= cut_ofs;
      payload.frame_id <= cut_id;
    end else if (feeding && payload_keep != '0) begin
      payload.valid <= 1'b1;
      payload.first <= !payload_open_now;
      payload.last  <= reached_end;
    end else if (feeding && payload_open_now && early_end) begin
      payload.valid <= 1'b1;
      payload.last  <= 1'b1;
      payload.cut   <= 1'b1;
      payload.keep  <= '0;
    end else begin
      payload.valid <= 1'b0;
    end
  end

  // slow path
  logic withdraw;
  logic pass_slow;

  assign withdraw  = FEED_PORT && live && slow_open_now && decide && verdict_action != ACTION_HOST;
  assign pass_slow = live && slow_open_now && !withdraw;

  always_ff @(posedge clk) begin
    slow <= beat;
    if (rst) begin
      slow.valid <= 1'b0;
    end else if (withdraw) begin
      slow.valid <= slow_started_now;
      slow.first <= 1'b0;
      slow.last <= 1'b1;
      slow.discard <= 1'b1;
      slow.keep <= '0;
    end else begin
      slow.valid   <= pass_slow;
      slow.discard <= 1'b0;
    end
  end

  // frame end and tcp header
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_end.valid <= 1'b0;
      tcp.valid <= 1'b0;
    end else begin
      frame_end.valid <= live && total_landed && is_ipv4 && !end_sent_now;
      tcp.valid <= !FEED_PORT && live && tcp_landed && !tcp_sent_now && is_ipv4 && ihl >= 4'd5 &&
          checksum_ok && !fragment && fields.protocol == PROTOCOL_TCP;
    end
    frame_end.port <= PORT_W'(PORT);
    frame_end.frame_id <= beat.frame_id;
    frame_end.end_ofs <= OFS_W'(ip_end);
    tcp.port <= PORT_W'(PORT);
    tcp.frame_id <= beat.frame_id;
    tcp.ip_src <= fields.ip_src;
    tcp.ip_dst <= fields.ip_dst;
    tcp.sport <= fields.sport;
    tcp.dport <= fields.dport;
    tcp.seq <= fields.seq;
    tcp.ack <= fields.ack;
    tcp.window <= fields.window;
    tcp.flags <= fields.offset_flags[7:0];
    tcp.payload_len <= ip_payload - 16'({fields.offset_flags[15:12], 2'b00});
  end

  assign parse.payload = payload;
  assign parse.slow = slow;
  assign parse.frame_end = frame_end;
  assign parse.tcp = tcp;
  assign parse.verdict = frame.verdict;
  assign parse.link = frame.link;
  assign parse.settle = frame.settle;

  // frame state update
  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
      decided <= 1'b0;
      action <= ACTION_HOST;
      slow_open <= 1'b0;
      slow_started <= 1'b0;
      payload_open <= 1'b0;
      payload_done <= 1'b0;
      end_sent <= 1'b0;
      tcp_sent <= 1'b0;
      cut_pending <= 1'b0;
    end else begin
      cut_pending <= 1'b0;
      if (live) begin
        active <= !beat.last;
        decided <= decided_now || decide;
        action <= action_next;
        slow_open <= slow_open_now && !withdraw && !beat.last;
        slow_started <= slow_started_now || pass_slow;
        payload_open <= payload_open_now || (feeding && payload_keep != '0);
        payload_done <= payload_done_now || (feeding && (reached_end || early_end));
        end_sent <= end_sent_now || (total_landed && is_ipv4);
        tcp_sent <= tcp_sent_now || tcp_landed;
        sum_high <= high_total;
        sum_low <= low_total;
        cut_pending <= feeding && payload_keep != '0 && early_end;
      end
    end
    cut_id  <= beat.frame_id;
    cut_ofs <= beat.ofs - payload_start + OFS_W'(unsigned'(LANES));
  end

  // counters
  localparam int COUNT_FEED = 0;
  localparam int COUNT_HOST = 1;
  localparam int COUNT_WHY = 2;
  localparam int COUNT_BAD_FRAME = 9;
  localparam int COUNTERS = 10;
  localparam logic [15:0] ADDR_ACTION = port_addr(8'(PORT), PARSE_ACTION);

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0][31:0] counters;

  always_comb begin
    count_event = '0;
    if (FEED_PORT) begin
      count_event[COUNT_FEED] = decide && verdict_action == ACTION_FEED;
      count_event[COUNT_HOST] = decide && verdict_action == ACTION_HOST;
      if (decide && why != WHY_NONE) begin
        count_event[COUNT_WHY+int'(why)] = 1'b1;
      end
    end else begin
      count_event[COUNT_HOST] = fresh;
    end
    count_event[COUNT_BAD_FRAME] = frame.verdict.valid && !frame.verdict.good;
  end

  // registers
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;
  logic [      15:0] read_offset;

  always_ff @(posedge clk) begin
    if (rst) begin
      miss_action <= PARSE_ACTION_RESET[PARSE_ACTION_MISS_LSB+:2];
      other_drop <= PARSE_ACTION_RESET[PARSE_ACTION_OTHER_DROP_LSB];
      counters <= '0;
    end else begin
      if (csr.req.valid && csr.req.write && csr.req.addr == ADDR_ACTION) begin
        miss_action <= csr.req.wdata[PARSE_ACTION_MISS_LSB+:2];
        other_drop  <= csr.req.wdata[PARSE_ACTION_OTHER_DROP_LSB];
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (count_event[c]) begin
          counters[c] <= counters[c] + 32'd1;
        end
      end
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_PARSE+PORT])
  );

  assign read_offset = read_addr - ADDR_ACTION;

  always_comb begin
    read_value = '0;
    if (read_offset == 16'h0) begin
      read_value = (32'(miss_action) << PARSE_ACTION_MISS_LSB) |
          (32'(other_drop) << PARSE_ACTION_OTHER_DROP_LSB);
    end else if (read_offset < 16'(unsigned'(4 * (COUNTERS + 1))) && read_offset[1:0] == 2'b00) begin
      read_value = counters[read_offset[5:2]-4'd1];
    end
  end

endmodule
