module tb_parse;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  localparam int FEED = 0;
  localparam int ORDER = NUM_FEED_PORTS;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int GROUPS = 6;

  typedef enum int {
    WHY_NOT_IPV4,
    WHY_BAD_CHECKSUM,
    WHY_FRAGMENT,
    WHY_BAD_LENGTH,
    WHY_NOT_UDP,
    WHY_NO_MATCH,
    WHY_FILTER_DROP,
    WHY_NONE
  } why_e;

  typedef enum int {
    TO_FEED,
    TO_HOST,
    TO_DROP
  } action_e;

  class frame_c;
    byte unsigned bytes[$];
    int id;
    why_e why;
    action_e action;
    int l3;
    int l4;
    bit ipv4_total;
    int end_ofs;
    bit tcp;
    byte unsigned payload[$];
    bit payload_cut;
    byte unsigned got_payload[$];
    bit got_first;
    bit got_last;
    bit got_cut;
    byte unsigned got_slow[$];
    bit slow_last;
    bit slow_discard;
    int ends_seen;
    int tcp_seen;
    bit done_feed;
    bit done_order;
  endclass

  logic clk = 1'b0;
  logic rst;
  always #1 clk = ~clk;

  dzh_csr_if csr ();
  dzh_tbl_if tbl ();
  dzh_frame_if frame_feed ();
  dzh_frame_if frame_order ();
  dzh_parse_if parse_feed ();
  dzh_parse_if parse_order ();

  dzh_parse #(
      .PORT(FEED)
  ) u_feed (
      .clk  (clk),
      .rst  (rst),
      .csr  (csr),
      .tbl  (tbl),
      .frame(frame_feed),
      .parse(parse_feed)
  );

  dzh_parse #(
      .PORT(ORDER)
  ) u_order (
      .clk  (clk),
      .rst  (rst),
      .csr  (csr),
      .tbl  (tbl),
      .frame(frame_order),
      .parse(parse_order)
  );

  longint cycle = 0;
  int errors = 0;
  int next_id = 0;
  frame_c by_id[int];
  dzh_frame_beat_t history[longint];
  logic [31:0] group_addr[GROUPS];
  logic [15:0] group_port[GROUPS];
  action_e group_action[GROUPS];
  bit group_enable[GROUPS];
  action_e miss_action = TO_HOST;
  bit other_drop = 0;
  int count_feed = 0;
  int count_host = 0;
  int count_order_host = 0;
  int count_why[7];
  int tcp_expected = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // reference classification, written from the header layout
  function automatic void classify(input frame_c f);
    int n = f.bytes.size();
    int l3 = 14;
    int ihl;
    int total;
    int l4;
    int sum;
    int udp_length;
    bit matched = 0;
    int entry;
    f.why = WHY_NONE;
    f.tcp = 0;
    f.ipv4_total = 0;
    if ({f.bytes[12], f.bytes[13]} == 16'h8100 || {f.bytes[12], f.bytes[13]} == 16'h88A8) begin
      l3 = 18;
      if (n >= 18 && ({f.bytes[16], f.bytes[17]} == 16'h8100 || {f.bytes[16], f.bytes[17]} == 16'h88A8))
        l3 = 22;
    end
    f.l3 = l3;
    if (n < l3 || {f.bytes[l3-2], f.bytes[l3-1]} != 16'h0800) begin
      f.why = (n < l3) ? WHY_BAD_LENGTH : WHY_NOT_IPV4;
    end else if (n < l3 + 1) begin
      f.why = WHY_BAD_LENGTH;
    end else if (f.bytes[l3][7:4] != 4) begin
      f.why = WHY_NOT_IPV4;
    end else begin
      ihl  = f.bytes[l3][3:0];
      l4   = l3 + 4 * ihl;
      f.l4 = l4;
      if (n < l3 + 4) begin
        f.why = WHY_BAD_LENGTH;
      end else begin
        total = {f.bytes[l3+2], f.bytes[l3+3]};
        f.ipv4_total = 1;
        f.end_ofs = (l3 + total) % 16384;
        if (ihl < 5 || total < 4 * ihl + 8) f.why = WHY_BAD_LENGTH;
        else if (n < l4) f.why = WHY_BAD_LENGTH;
        else begin
          sum = 0;
          for (int i = l3; i < l4; i += 2) sum += {f.bytes[i], f.bytes[i+1]};
          while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
          if (sum != 16'hFFFF) f.why = WHY_BAD_CHECKSUM;
          else if (f.bytes[l3+6][5] || {f.bytes[l3+6][4:0], f.bytes[l3+7]} != 0)
            f.why = WHY_FRAGMENT;
          else begin
            if (f.bytes[l3+9] == 6 && n >= l4 + 16) f.tcp = 1;
            if (f.bytes[l3+9] != 17) f.why = WHY_NOT_UDP;
            else if (n < l4 + 6) f.why = WHY_BAD_LENGTH;
            else begin
              udp_length = {f.bytes[l4+4], f.bytes[l4+5]};
              if (udp_length != total - 4 * ihl) f.why = WHY_BAD_LENGTH;
            end
          end
        end
      end
    end
    if (f.why != WHY_NONE) begin
      f.action = other_drop ? TO_DROP : TO_HOST;
    end else begin
      for (int e = GROUPS - 1; e >= 0; e--) begin
        if (group_enable[e] && group_addr[e] == {f.bytes[l3+16], f.bytes[l3+17], f.bytes[l3+18], f.bytes[l3+19]} &&
            group_port[e] == {f.bytes[f.l4+2], f.bytes[f.l4+3]}) begin
          matched = 1;
          entry   = e;
        end
      end
      if (matched) begin
        f.action = group_action[entry];
        if (f.action == TO_DROP) f.why = WHY_FILTER_DROP;
      end else begin
        f.action = miss_action;
        if (miss_action != TO_FEED) f.why = WHY_NO_MATCH;
      end
    end
    f.payload.delete();
    f.payload_cut = 0;
    if (f.action == TO_FEED) begin
      int stop = l3 + {f.bytes[l3+2], f.bytes[l3+3]};
      for (int i = f.l4 + 8; i < stop && i < n; i++) f.payload.push_back(f.bytes[i]);
      f.payload_cut = n < stop && f.payload.size() != 0;
    end
  endfunction

  function automatic void put16(ref byte unsigned b[$], input int at, input int value);
    b[at]   = 8'(value >> 8);
    b[at+1] = 8'(value);
  endfunction

  function automatic frame_c make_frame();
    frame_c f = new();
    int tags = $urandom_range(0, 2);
    int l3 = 14 + 4 * tags;
    int ihl = ($urandom_range(0, 3) == 0) ? $urandom_range(6, 9) : 5;
    int l4 = l3 + 4 * ihl;
    int pick = $urandom_range(0, 99);
    int group = $urandom_range(0, GROUPS - 1);
    int protocol = 17;
    int payload = $urandom_range(0, 120);
    int transport = 8;
    int total;
    int sum;
    int length;
    for (int i = 0; i < 12; i++) f.bytes.push_back(8'($urandom));
    for (int t = 0; t < tags; t++) begin
      f.bytes.push_back(t == 0 && $urandom_range(0, 1) ? 8'h88 : 8'h81);
      f.bytes.push_back(f.bytes[f.bytes.size()-1] == 8'h88 ? 8'hA8 : 8'h00);
      f.bytes.push_back(8'($urandom));
      f.bytes.push_back(8'($urandom));
    end
    f.bytes.push_back(8'h08);
    f.bytes.push_back(8'h00);
    if (pick < 4) f.bytes[l3-1] = 8'h06;
    if (pick >= 4 && pick < 10) protocol = $urandom_range(0, 1) ? 6 : 1;
    if (protocol == 6) transport = 20;
    total = 4 * ihl + transport + payload;
    for (int i = 0; i < 4 * ihl + transport + payload; i++) f.bytes.push_back(8'($urandom));
    f.bytes[l3] = 8'(8'h40 | ihl);
    if (pick >= 10 && pick < 13) f.bytes[l3] = 8'h43;
    if (pick >= 13 && pick < 15) f.bytes[l3] = 8'h65;
    put16(f.bytes, l3 + 2, (pick >= 15 && pick < 18) ? 4 * ihl + 4 : total);
    put16(f.bytes, l3 + 6, (pick >= 18 && pick < 21) ? ($urandom_range(0, 1
          ) ? 16'h2000 : 16'h0010) : 16'h4000);
    f.bytes[l3+9] = 8'(protocol);
    put16(f.bytes, l3 + 10, 0);
    if (pick >= 30) begin
      f.bytes[l3+16] = 8'hEF;
      f.bytes[l3+17] = 8'h01;
      f.bytes[l3+18] = 8'h00;
      f.bytes[l3+19] = 8'(group);
      put16(f.bytes, l4 + 2, 20000 + group);
      if (pick >= 90) put16(f.bytes, l4 + 2, 30000);
    end
    if (protocol == 17)
      put16(f.bytes, l4 + 4, (pick >= 21 && pick < 24) ? total - 4 * ihl + 2 : total - 4 * ihl);
    sum = 0;
    for (int i = l3; i < l4; i += 2) sum += {f.bytes[i], f.bytes[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    put16(f.bytes, l3 + 10, 16'hFFFF - sum);
    if (pick >= 24 && pick < 27) f.bytes[l3+10] ^= 8'h10;
    if (pick >= 27 && pick < 30) begin
      length = $urandom_range(13, f.bytes.size() - 1);
      while (f.bytes.size() > length) void'(f.bytes.pop_back());
    end
    while (f.bytes.size() < 60) f.bytes.push_back(8'h00);
    for (int i = 0; i < 4; i++) f.bytes.push_back(8'($urandom));
    return f;
  endfunction

  // frame beats to both parsers, placed as dzh_mac_rx places them
  task automatic send(input frame_c f, input int reset_after = -1);
    int beat_number = 0;
    int position = 0;
    int lead = $urandom_range(0, 7);
    dzh_frame_beat_t beat;
    f.id = next_id;
    next_id = (next_id + 1) % 65536;
    classify(f);
    if (f.tcp) tcp_expected++;
    by_id[f.id] = f;
    while (position < f.bytes.size()) begin
      int take = $urandom_range(1, 16 - lead);
      if (take > f.bytes.size() - position) take = f.bytes.size() - position;
      beat = '0;
      beat.valid = 1'b1;
      beat.first = position == 0;
      beat.ofs = OFS_W'(position - lead);
      beat.frame_id = FRAME_ID_W'(f.id);
      for (int i = 0; i < LANES; i++) begin
        beat.data[i] = 8'($urandom);
        if (i >= lead && i < lead + take) begin
          beat.keep[i] = 1'b1;
          beat.data[i] = f.bytes[position+i-lead];
        end
      end
      position += take;
      beat.last = position == f.bytes.size() && $urandom_range(0, 1);
      drive(beat);
      beat_number++;
      if (beat_number == reset_after) begin
        rst <= 1'b1;
        drive('0);
        drive('0);
        rst <= 1'b0;
      end
      lead = 0;
      while ($urandom_range(0, 3) == 0) drive('0);
    end
    if (!beat.last) begin
      beat = '0;
      beat.valid = 1'b1;
      beat.last = 1'b1;
      beat.ofs = OFS_W'(position);
      beat.frame_id = FRAME_ID_W'(f.id);
      drive(beat);
    end
  endtask

  task automatic drive(input dzh_frame_beat_t beat);
    dzh_frame_beat_t order_beat = beat;
    beat.port = PORT_W'(FEED);
    order_beat.port = PORT_W'(ORDER);
    frame_feed.beat  <= beat;
    frame_order.beat <= order_beat;
    @(posedge clk);
  endtask

  // output checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      by_id.delete();
      history.delete();
      next_id = 0;
      foreach (group_enable[e]) group_enable[e] = 0;
      miss_action = TO_HOST;
      other_drop = 0;
      count_feed = 0;
      count_host = 0;
      count_order_host = 0;
      foreach (count_why[r]) count_why[r] = 0;
    end else begin
      dzh_payload_beat_t pay;
      dzh_frame_beat_t   slow;
      dzh_frame_beat_t   order_slow;
      history[cycle] = frame_feed.beat;
      pay = parse_feed.payload;
      slow = parse_feed.slow;
      order_slow = parse_order.slow;
      if (pay.valid) begin
        if (!by_id.exists(int'(pay.frame_id))) begin
          fail("payload beat of an unknown frame");
        end else begin
          frame_c f;
          f = by_id[int'(pay.frame_id)];
          if (f.action != TO_FEED)
            fail($sformatf("payload of a frame for %0d (why %0d)", f.action, f.why));
          if (pay.first != !f.got_first) fail("payload first");
          if (pay.port != PORT_W'(FEED)) fail("payload port");
          f.got_first = 1;
          if (pay.cut) begin
            if (pay.keep != '0 || !pay.last) fail("cut beat not empty or without last");
            f.got_cut = 1;
          end else if (!history.exists(cycle - 2) || history[cycle-2].data != pay.data) begin
            fail("payload beat is not the frame beat of two cycles before");
          end
          for (int i = 0; i < LANES; i++) begin
            if (pay.keep[i]) begin
              if (OFS_W'(pay.pofs + OFS_W'(i)) != OFS_W'(f.got_payload.size()))
                fail("payload offset");
              f.got_payload.push_back(pay.data[i]);
            end
          end
          if (pay.last) f.got_last = 1;
        end
      end
      if (slow.valid) begin
        if (!by_id.exists(int'(slow.frame_id))) begin
          fail("slow beat of an unknown frame");
        end else begin
          frame_c f;
          f = by_id[int'(slow.frame_id)];
          if (slow.discard) begin
            f.slow_discard = 1;
            if (f.action == TO_HOST) fail("host frame withdrawn");
          end
          for (int i = 0; i < LANES; i++) if (slow.keep[i]) f.got_slow.push_back(slow.data[i]);
          if (slow.last) f.slow_last = 1;
        end
      end
      if (order_slow.valid && by_id.exists(int'(order_slow.frame_id))) begin
        frame_c f;
        f = by_id[int'(order_slow.frame_id)];
        if (order_slow.discard) fail("order port frame withdrawn");
        if (order_slow.last) f.done_order = 1;
      end
      if (parse_feed.frame_end.valid) begin
        if (!by_id.exists(int'(parse_feed.frame_end.frame_id))) begin
          fail("frame end of an unknown frame");
        end else begin
          frame_c f;
          f = by_id[int'(parse_feed.frame_end.frame_id)];
          f.ends_seen++;
          if (!f.ipv4_total) fail("frame end of a frame that is not IPv4");
          if (parse_feed.frame_end.end_ofs != OFS_W'(f.end_ofs)) fail("end offset");
        end
      end
      if (parse_order.tcp.valid) begin
        if (!by_id.exists(int'(parse_order.tcp.frame_id))) begin
          fail("tcp record of an unknown frame");
        end else begin
          frame_c f;
          int l4;
          f  = by_id[int'(parse_order.tcp.frame_id)];
          l4 = f.l4;
          f.tcp_seen++;
          if (!f.tcp) fail("tcp record of a frame that is not a TCP segment");
          else begin
            if (parse_order.tcp.seq != {f.bytes[l4+4], f.bytes[l4+5], f.bytes[l4+6], f.bytes[l4+7]})
              fail("tcp seq");
            if (parse_order.tcp.ack != {f.bytes[l4+8], f.bytes[l4+9], f.bytes[l4+10], f.bytes[l4+11]})
              fail("tcp ack");
            if (parse_order.tcp.window != {f.bytes[l4+14], f.bytes[l4+15]}) fail("tcp window");
            if (parse_order.tcp.flags != f.bytes[l4+13]) fail("tcp flags");
            if (parse_order.tcp.sport != {f.bytes[l4], f.bytes[l4+1]}) fail("tcp source port");
            if (parse_order.tcp.ip_dst != {f.bytes[f.l3+16], f.bytes[f.l3+17], f.bytes[f.l3+18], f.bytes[f.l3+19]})
              fail("tcp destination");
            if (parse_order.tcp.payload_len != 16'({f.bytes[f.l3+2], f.bytes[f.l3+3]} - (l4 - f.l3) - 4 * f.bytes[l4+12][7:4]))
              fail("tcp payload length");
          end
        end
      end

      // a frame is finished once both parsers are done with it
      if (history.exists(cycle - 6) && history[cycle-6].valid && history[cycle-6].last) begin
        int id;
        id = int'(history[cycle-6].frame_id);
        if (by_id.exists(id)) begin
          frame_c f;
          f = by_id[id];
          finish_frame(f);
          by_id.delete(id);
        end
      end
      if (history.exists(cycle - 8)) history.delete(cycle - 8);
    end
  end

  function automatic void finish_frame(input frame_c f);
    if (f.action == TO_FEED) begin
      count_feed++;
      if (f.got_payload != f.payload)
        fail($sformatf(
             "payload of frame %0d: %0d bytes, expected %0d",
             f.id,
             f.got_payload.size(),
             f.payload.size()
             ));
      if (f.payload.size() != 0 && !f.got_last) fail("no last payload beat");
      if (f.got_cut != f.payload_cut)
        fail($sformatf("cut %0d, expected %0d", f.got_cut, f.payload_cut));
    end else if (f.got_payload.size() != 0) begin
      fail("payload for a frame not fed");
    end
    if (f.action == TO_HOST) begin
      count_host++;
      if (f.got_slow != f.bytes || !f.slow_last || f.slow_discard)
        fail($sformatf("slow path copy of frame %0d", f.id));
    end else if (f.got_slow.size() != 0 && !f.slow_discard) begin
      fail($sformatf("frame %0d for %0d left on the slow path", f.id, f.action));
    end
    if (f.why != WHY_NONE) count_why[f.why]++;
    if (f.ends_seen != (f.ipv4_total ? 1 : 0))
      fail($sformatf("%0d frame end records for frame %0d", f.ends_seen, f.id));
    if (f.tcp_seen != (f.tcp ? 1 : 0))
      fail($sformatf("%0d tcp records for frame %0d", f.tcp_seen, f.id));
    if (!f.done_order) fail("order port did not pass the frame to the host");
    count_order_host++;
  endfunction

  `include "dzh_csr_tasks.svh"

  dzh_tbl_req_t tbl_drive;

  assign tbl.req = tbl_drive;

  clocking tbl_cb @(posedge clk);
    output tbl_drive;
  endclocking

  dzh_req_monitor #(.NAME("table")) u_tbl_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(tbl.req.valid)
  );

  // the ack is sampled at the falling edge, and must come in the cycle after the request
  task automatic tbl_access(input bit write, input int index, input logic [255:0] data,
                            output logic [255:0] rdata);
    int wait_cycles = 0;
    if (clk !== 1'b1) @(posedge clk);
    tbl_cb.tbl_drive <= '{
        valid: 1'b1,
        write: write,
        table_id: TBL_FILTER,
        index: TBL_IDX_W'(index),
        wdata: data
    };
    u_tbl_monitor.issue();
    @(posedge clk);
    tbl_cb.tbl_drive <= '0;
    @(negedge clk);
    while (tbl.rsp[TBL_T_PARSE+index/16].ack !== 1'b1 && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 20) fail("table access not acknowledged");
    if (wait_cycles != 0) fail("table ack not in the cycle after the request");
    rdata = tbl.rsp[TBL_T_PARSE+index/16].rdata;
    @(posedge clk);
  endtask

  task automatic set_entry(input int e, input bit enable, input action_e act);
    logic [255:0] data = '0;
    logic [255:0] back;
    group_addr[e] = {8'hEF, 8'h01, 8'h00, 8'(e)};
    group_port[e] = 16'(20000 + e);
    group_action[e] = act;
    group_enable[e] = enable;
    data[0] = enable;
    data[2:1] = 2'(act);
    data[47:16] = group_addr[e];
    data[63:48] = group_port[e];
    tbl_access(1, FEED * 16 + e, data, back);
    tbl_access(0, FEED * 16 + e, '0, back);
    if (back != data) fail("filter entry does not read back");
  endtask

  task automatic run(input int count);
    for (int i = 0; i < count; i++) send(make_frame());
    drive('0);
    repeat (12) @(posedge clk);
  endtask

  initial begin
    logic [ 31:0] value;
    logic [255:0] back;
    rst = 1'b1;
    csr_drive = '0;
    tbl_drive = '0;
    frame_feed.beat = '0;
    frame_order.beat = '0;
    frame_feed.verdict = '0;
    frame_order.verdict = '0;
    frame_feed.link = '0;
    frame_order.link = '0;
    frame_feed.settle = '0;
    frame_order.settle = '0;
    frame_feed.cw = '0;
    frame_order.cw = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    for (int e = 0; e < GROUPS; e++)
    set_entry(e, e != 5, (e < 3) ? TO_FEED : (e == 3) ? TO_HOST : TO_DROP);
    tbl_access(0, ORDER * 16 + 2, '0, back);
    if (back != '0) fail("order port filter read is not zero");
    run(800);
    csr_write(port_addr(8'(FEED), PARSE_ACTION), 32'h12);
    miss_action = TO_DROP;
    other_drop  = 1;
    run(400);
    csr_write(port_addr(8'(FEED), PARSE_ACTION), 32'h0);
    miss_action = TO_FEED;
    other_drop  = 0;
    set_entry(1, 1, TO_HOST);
    run(400);
    for (int i = 0; i < 10; i++) begin
      send(make_frame(), $urandom_range(1, 4));
      send(make_frame());
    end
    drive('0);
    repeat (12) @(posedge clk);
    for (int e = 0; e < GROUPS; e++)
    set_entry(e, e != 5, (e < 3) ? TO_FEED : (e == 3) ? TO_HOST : TO_DROP);
    run(600);
    csr_read(CSR_T_PARSE + FEED, port_addr(8'(FEED), PARSE_FEED), value);
    if (value != 32'(count_feed)) fail($sformatf("FEED %0d, expected %0d", value, count_feed));
    csr_read(CSR_T_PARSE + FEED, port_addr(8'(FEED), PARSE_HOST), value);
    if (value != 32'(count_host)) fail($sformatf("HOST %0d, expected %0d", value, count_host));
    for (int r = 0; r < 7; r++) begin
      csr_read(CSR_T_PARSE + FEED, port_addr(8'(FEED), PARSE_NOT_IPV4 + 16'(4 * r)), value);
      if (value != 32'(count_why[r]))
        fail($sformatf("reason %0d counter %0d, expected %0d", r, value, count_why[r]));
      if (count_why[r] < 5) fail($sformatf("reason %0d seen only %0d times", r, count_why[r]));
    end
    csr_read(CSR_T_PARSE + ORDER, port_addr(8'(ORDER), PARSE_HOST), value);
    if (value != 32'(count_order_host)) fail("order port HOST counter");
    if (tcp_expected < 20) fail("too few TCP segments");
    if (count_feed < 100) fail("too few fed frames");
    $display("fed %0d, host %0d, reasons %p, tcp %0d", count_feed, count_host, count_why,
             tcp_expected);
    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
