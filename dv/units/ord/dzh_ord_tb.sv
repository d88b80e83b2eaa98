module dzh_ord_tb;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int F_SEQ = 0;
  localparam int F_ACK = 1;
  localparam int F_WINDOW = 2;
  localparam int F_IPID = 3;
  localparam int F_IP_CSUM = 4;
  localparam int F_TCP_CSUM = 5;
  localparam int F_PRICE = 6;
  localparam int F_QTY = 7;
  localparam int F_SIDE = 8;
  localparam int F_KEY = 9;
  localparam int F_TOKEN = 10;
  localparam int NUM_FIELDS = 11;
  localparam int WIDTH[NUM_FIELDS] = '{4, 4, 2, 2, 2, 2, 4, 4, 1, 4, 4};

  typedef byte unsigned bytes_t[$];

  logic   clk = 1'b0;
  logic   rst;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  dzh_csr_if u_csr ();
  dzh_tbl_if u_tbl ();
  dzh_risk_if u_risk ();
  dzh_rxinfo_if u_rxinfo ();
  dzh_tx_if u_tx ();
  dzh_hostq_if u_hostq ();
  dzh_ts_if u_ts ();

  dzh_ord u_dut (
      .clk   (clk),
      .rst   (rst),
      .csr   (u_csr),
      .tbl   (u_tbl),
      .risk  (u_risk),
      .rxinfo(u_rxinfo),
      .tx    (u_tx),
      .hostq (u_hostq),
      .ts    (u_ts)
  );

  // test knobs
  string test_name;
  int    order_count;
  int    host_count;
  int    order_rate;
  int    host_rate;
  int    abort_rate;
  int    abortable_rate;
  int    bad_rate;
  int    refuse_rate;
  int    ready_rate;
  bit    reg_changes;
  bit    do_commits;
  bit    do_acks;
  bit    do_reset;
  bit    idle_only;
  int    min_host_checked;
  int    verdict_delay;
  int    txi_gap_rate;
  bit    host_turn;
  int    host_length;
  int    hold_period;
  int    discard_rate;
  int    tail_rate;
  bit    queue_line;
  int    waiting_rate;
  int    settle_rate;
  int    cancel_rate;
  bit    wait_acks;
  int    errors = 0;

  function automatic void fail(string text);
    errors++;
    $display("%0d: ERROR %s", cycle, text);
  endfunction

  bit          generating;
  int          segment_port;
  dzh_tcp_rx_t segment;
  bit          segment_good;
  longint      segment_tcp_due;
  longint      segment_verdict_due;
  bit          segment_waiting;
  longint      segment_settle_due;
  logic [15:0] segment_first_id;
  longint      txi_first_take;

  // model state

  class session_c;
    bit           enable;
    int           order_port;
    int unsigned  local_ip;
    int unsigned  remote_ip;
    int unsigned  local_port;
    int unsigned  remote_port;
    int unsigned  wscale;
    // both buffers, and in slot 2 the template last overwritten, which frames that
    // started before its commit may still carry
    bytes_t       tmpl         [3];
    int           offs         [3] [NUM_FIELDS];
    int           length       [3];
    int           ip_ofs       [3];
    int           tcp_ofs      [3];
    byte unsigned buy_byte     [3];
    byte unsigned sell_byte    [3];
    int           active;
    longint       commit_cycle;
    int unsigned  snd_nxt;
    int unsigned  snd_una;
    int unsigned  peer_wnd;
    int unsigned  ipid;
    bit           down;
    int unsigned  ack_value    [$];
    longint       ack_from     [$];
    int unsigned  window_value [$];
    longint       window_from  [$];
    int           pending      [$];
    // orders whose frame was aborted for a pending trigger state, still holding their range
    int           resend       [$];
    int           accepted;
    int           popped;
  endclass

  class order_c;
    int              id;
    int              session;
    int              order_port;
    int              lane;
    bit              abortable;
    bit              side;
    int unsigned     price;
    int unsigned     qty;
    int unsigned     key;
    int unsigned     instr;
    int unsigned     venue;
    int              trig_port;
    int              trig_frame;
    longint unsigned rx_ts;
    longint          arrival;
    longint          start;
    longint          end_cycle;
    int unsigned     seq;
    int unsigned     ipid;
    int              bytes;
    bit              sent;
    bit              aborted;
    bit              dropped;
    bit              logged;
    longint unsigned tx_ts;
    bit              timed;
    longint          release_at;
    dzh_vstate_e     vstate_in        = VSTATE_PENDING;
    longint          last_taken;
    bit              abortable_start;
    bit              waiting;
    bit              resent;
    longint          first_start;
    longint          first_last_taken;
    longint          first_end;
    longint          kept_to          = -1;
    int              log_status       = -1;
  endclass

  class host_c;
    int     id;
    int     port;
    bit     session_mode;
    int     session;
    int     ip_ofs;
    int     tcp_ofs;
    bytes_t frame;
    int     bytes;
    longint start;
    longint end_cycle;
    longint last_taken;
    bit     refused;
    bit     wrong_port;
  endclass

  // a frame between its first beat and its end_commit in the pcs_tx stand-in
  class tx_frame_c;
    longint first_taken;
    longint start_due;
    longint due              = -1;
    longint fcs_from;
    longint earliest_commit;
    bit     end_abort;
    bit     abort_seen;
    order_c order;
    host_c  host;
  endclass

  // A waiting trigger shows a good verdict with waiting set at its due cycle, and its outcome
  // (good, or cancelled when good is clear) is known only at the settle event that covers it.
  class trigger_c;
    int     port;
    int     frame;
    bit     good;
    longint due;
    longint verdict_cycle;
    bit     done;
    bit     waiting;
    bit     shown;
    longint shown_cycle;
    longint settle_at     = -1;
  endclass

  session_c    sessions        [  NUM_SESSIONS];
  order_c      orders          [int];
  host_c       host_expected   [     NUM_PORTS] [$];
  host_c       host_frames     [             $];
  trigger_c    triggers        [NUM_FEED_PORTS] [$];
  trigger_c    trigger_by_id   [NUM_FEED_PORTS] [int];
  int          next_frame_id   [NUM_FEED_PORTS];
  int          next_order_id;
  int          next_host_id;
  int          log_outstanding;
  int          sent_orders;
  int          logged_orders;
  int          frames_seen     [     NUM_PORTS];
  int          abort_requests;
  int          status_count    [             3];
  int          host_started    [     NUM_PORTS];
  int          aborts_seen     [     NUM_PORTS];
  int unsigned last_host_seq   [     NUM_PORTS];

  // frame intervals per port for the latency checks
  longint      frame_start     [     NUM_PORTS] [$];
  longint      frame_end       [     NUM_PORTS] [$];

  // checksums

  function automatic int unsigned ones_sum(bytes_t data, int first, int last, int unsigned sum);
    for (int i = first; i < last; i += 2) begin
      int unsigned word;
      word = {data[i], (i + 1 < last) ? data[i+1] : 8'h00};
      sum += word;
    end
    return sum;
  endfunction

  function automatic int unsigned fold16(int unsigned sum);
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return sum;
  endfunction

  // IPv4 header and TCP checksums from scratch
  function automatic void fill_checksums(ref bytes_t data, input int ip_ofs, input int tcp_ofs);
    int unsigned sum;
    int ihl;
    int tcp_len;
    ihl = (data[ip_ofs] & 8'h0f) * 4;
    data[ip_ofs+10] = 0;
    data[ip_ofs+11] = 0;
    sum = fold16(ones_sum(data, ip_ofs, ip_ofs + ihl, 0));
    sum = ~sum & 32'hffff;
    data[ip_ofs+10] = sum[15:8];
    data[ip_ofs+11] = sum[7:0];
    tcp_len = data.size() - tcp_ofs;
    data[tcp_ofs+16] = 0;
    data[tcp_ofs+17] = 0;
    sum = ones_sum(data, ip_ofs + 12, ip_ofs + 20, 0);
    sum += 6 + tcp_len;
    sum = fold16(ones_sum(data, tcp_ofs, data.size(), sum));
    sum = ~sum & 32'hffff;
    data[tcp_ofs+16] = sum[15:8];
    data[tcp_ofs+17] = sum[7:0];
  endfunction

  function automatic bit checksums_ok(bytes_t data, int ip_ofs, int tcp_ofs);
    int unsigned sum;
    sum = fold16(ones_sum(data, ip_ofs, ip_ofs + (data[ip_ofs] & 8'h0f) * 4, 0));
    if (sum != 32'hffff) return 1'b0;
    sum = ones_sum(data, ip_ofs + 12, ip_ofs + 20, 0) + 6 + (data.size() - tcp_ofs);
    sum = fold16(ones_sum(data, tcp_ofs, data.size(), sum));
    return sum == 32'hffff;
  endfunction

  function automatic void put(ref bytes_t data, input int ofs, input int width,
                              input longint unsigned value);
    for (int i = 0; i < width; i++) begin
      data[ofs+i] = 8'(value >> (8 * (width - 1 - i)));
    end
  endfunction

  function automatic int unsigned reg_at(int unsigned values[$], longint from[$], longint when);
    int unsigned value;
    value = 0;
    foreach (values[i]) begin
      if (from[i] <= when) value = values[i];
    end
    return value;
  endfunction

  // expected frames

  function automatic bytes_t order_frame(order_c o, int buffer, longint start, bit kept = 1'b0);
    session_c s;
    bytes_t   data;
    s = sessions[o.session];
    data = s.tmpl[buffer];
    put(data, s.offs[buffer][F_SEQ], 4, kept ? o.seq : s.snd_nxt);
    put(data, s.offs[buffer][F_ACK], 4, reg_at(s.ack_value, s.ack_from, start));
    put(data, s.offs[buffer][F_WINDOW], 2, reg_at(s.window_value, s.window_from, start));
    put(data, s.offs[buffer][F_IPID], 2, kept ? o.ipid : s.ipid);
    put(data, s.offs[buffer][F_PRICE], 4, o.price);
    put(data, s.offs[buffer][F_QTY], 4, o.qty);
    put(data, s.offs[buffer][F_SIDE], 1, o.side ? s.sell_byte[buffer] : s.buy_byte[buffer]);
    put(data, s.offs[buffer][F_KEY], 4, o.key);
    put(data, s.offs[buffer][F_TOKEN], 4, o.id);
    fill_checksums(data, s.ip_ofs[buffer], s.tcp_ofs[buffer]);
    return data;
  endfunction

  function automatic bytes_t host_frame(host_c h, longint start);
    session_c s;
    bytes_t   data;
    data = h.frame;
    if (!h.session_mode) return data;
    s = sessions[h.session];
    put(data, h.tcp_ofs + 4, 4, s.snd_nxt);
    put(data, h.tcp_ofs + 8, 4, reg_at(s.ack_value, s.ack_from, start));
    put(data, h.tcp_ofs + 14, 2, reg_at(s.window_value, s.window_from, start));
    put(data, h.ip_ofs + 4, 2, s.ipid);
    fill_checksums(data, h.ip_ofs, h.tcp_ofs);
    return data;
  endfunction

  function automatic int payload_bytes(bytes_t data, int tcp_ofs);
    return data.size() - tcp_ofs - (data[tcp_ofs+12] >> 4) * 4;
  endfunction

  // template of a session: Ethernet, optional VLAN tag, IPv4, TCP and an order payload
  function automatic void make_template(int session, int buffer, int force_length = 0);
    session_c s;
    bytes_t data;
    int eth;
    int payload;
    int length;
    int slot[$];
    int tcp_ofs;
    s = sessions[session];
    s.tmpl[2] = s.tmpl[buffer];
    s.offs[2] = s.offs[buffer];
    s.length[2] = s.length[buffer];
    s.ip_ofs[2] = s.ip_ofs[buffer];
    s.tcp_ofs[2] = s.tcp_ofs[buffer];
    s.buy_byte[2] = s.buy_byte[buffer];
    s.sell_byte[2] = s.sell_byte[buffer];
    eth = ($urandom_range(0, 3) == 0) ? 18 : 14;
    payload = $urandom_range(23, 128 - eth - 40);
    if (force_length != 0) payload = force_length - eth - 40;
    length = eth + 40 + payload;
    data   = {};
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    put(data, 0, 6, 48'h0200_0000_0100 + session);
    put(data, 6, 6, 48'h0200_0000_0200 + session);
    if (eth == 18) begin
      put(data, 12, 2, 16'h8100);
      put(data, 14, 2, 16'(100 + session));
    end
    put(data, eth - 2, 2, 16'h0800);
    put(data, eth, 4, {8'h45, 8'h00, 16'(length - eth)});
    put(data, eth + 4, 4, 32'h0000_4000);
    put(data, eth + 8, 4, 32'h4006_0000);
    put(data, eth + 12, 4, s.local_ip);
    put(data, eth + 16, 4, s.remote_ip);
    tcp_ofs = eth + 20;
    put(data, tcp_ofs, 2, s.local_port);
    put(data, tcp_ofs + 2, 2, s.remote_port);
    put(data, tcp_ofs + 12, 4, 32'h5018_0000);
    put(data, tcp_ofs + 18, 2, 0);
    s.tmpl[buffer] = data;
    s.length[buffer] = length;
    s.ip_ofs[buffer] = eth;
    s.tcp_ofs[buffer] = tcp_ofs;
    s.offs[buffer][F_SEQ] = tcp_ofs + 4;
    s.offs[buffer][F_ACK] = tcp_ofs + 8;
    s.offs[buffer][F_WINDOW] = tcp_ofs + 14;
    s.offs[buffer][F_IPID] = eth + 4;
    s.offs[buffer][F_IP_CSUM] = eth + 10;
    s.offs[buffer][F_TCP_CSUM] = tcp_ofs + 16;

    // payload fields at shuffled, partly odd, positions
    begin
      int pos;
      int order[$];
      pos   = tcp_ofs + 20;
      order = '{F_PRICE, F_QTY, F_SIDE, F_KEY, F_TOKEN};
      order.shuffle();
      pos += $urandom_range(0, length - pos - 19);
      foreach (order[i]) begin
        s.offs[buffer][order[i]] = pos;
        pos += WIDTH[order[i]];
      end
    end
    s.buy_byte[buffer]  = "B";
    s.sell_byte[buffer] = "S";
  endfunction

  // host buses

  // Requests go through the clocking block. Verilator 5.052 commits the nonblocking assignments
  // of an inlined task in source order rather than in the order they ran, so with a plain
  // assignment the clear of one csr_write beat the request of the next call from the same line.
  // The tasks wait on posedge clk, because the clocking event fires after the processes woken by
  // that edge, and @ on it from such a process returns in the same time step.
  dzh_csr_req_t csr_drive;
  dzh_tbl_req_t tbl_drive;

  assign u_csr.req = csr_drive;
  assign u_tbl.req = tbl_drive;

  clocking host_cb @(posedge clk);
    output csr_drive;
    output tbl_drive;
  endclocking

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(u_csr.req.valid)
  );

  dzh_req_monitor #(.NAME("table")) u_tbl_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(u_tbl.req.valid)
  );

  task automatic host_align();
    if (clk !== 1'b1) @(posedge clk);
  endtask

  task automatic csr_write(logic [15:0] addr, logic [31:0] data);
    host_align();
    host_cb.csr_drive <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    u_csr_monitor.issue();
    @(posedge clk);
    host_cb.csr_drive <= '0;
  endtask

  task automatic csr_read(logic [15:0] addr, output logic [31:0] data);
    host_align();
    host_cb.csr_drive <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    u_csr_monitor.issue();
    @(posedge clk);
    host_cb.csr_drive <= '0;
    @(posedge clk);
    @(negedge clk);
    data = u_csr.rdata[CSR_T_ORD];
    @(posedge clk);
  endtask

  // the ack is sampled at the falling edge of each cycle from the request cycle on
  task automatic tbl_access(dzh_table_e table_id, int index, bit write, logic [255:0] wdata,
                            output logic [255:0] rdata);
    int waited;
    bit acked;
    host_align();
    host_cb.tbl_drive <= '{
        valid: 1'b1,
        write: write,
        table_id: table_id,
        index: 16'(index),
        wdata: wdata
    };
    u_tbl_monitor.issue();
    @(negedge clk);
    acked = u_tbl.rsp[TBL_T_ORD].ack;
    rdata = u_tbl.rsp[TBL_T_ORD].rdata;
    @(posedge clk);
    host_cb.tbl_drive <= '0;
    waited = 0;
    while (!acked) begin
      @(negedge clk);
      acked = u_tbl.rsp[TBL_T_ORD].ack;
      rdata = u_tbl.rsp[TBL_T_ORD].rdata;
      @(posedge clk);
      waited++;
      if (!acked && waited > 200) begin
        fail($sformatf("no table ack for table %0d index %0d", table_id, index));
        return;
      end
    end
  endtask

  task automatic write_session(int session);
    session_c s;
    logic [255:0] entry;
    logic [255:0] unused;
    s = sessions[session];
    entry = '0;
    entry[0] = s.enable;
    entry[3:1] = 3'(s.order_port);
    entry[7:4] = 4'(s.wscale);
    entry[63:32] = s.local_ip;
    entry[95:64] = s.remote_ip;
    entry[111:96] = 16'(s.local_port);
    entry[127:112] = 16'(s.remote_port);
    entry[159:128] = s.snd_nxt;
    entry[175:160] = 16'(s.ipid);
    entry[207:176] = s.peer_wnd;
    tbl_access(TBL_SESSION, session, 1'b1, entry, unused);
  endtask

  task automatic write_template(int session, int buffer);
    session_c s;
    logic [255:0] entry;
    logic [255:0] back;
    s = sessions[session];
    for (int row = 0; row < 4; row++) begin
      entry = '0;
      for (int k = 0; k < 32; k++) begin
        if (32 * row + k < s.length[buffer]) entry[8*k+:8] = s.tmpl[buffer][32*row+k];
      end
      tbl_access(TBL_TEMPLATE, session * 4 + row, 1'b1, entry, back);
      tbl_access(TBL_TEMPLATE, session * 4 + row, 1'b0, '0, back);
      if (back != entry)
        fail($sformatf("template row %0d of session %0d reads back wrong", row, session));
    end
    entry = '0;
    entry[7:0] = 8'(s.length[buffer]);
    entry[15:8] = 8'(s.ip_ofs[buffer]);
    entry[23:16] = 8'(s.tcp_ofs[buffer]);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      entry[24+8*f+:8] = {1'b1, 7'(s.offs[buffer][f])};
    end
    entry[119:112] = s.buy_byte[buffer];
    entry[127:120] = s.sell_byte[buffer];
    tbl_access(TBL_TEMPLATE_FMT, session, 1'b1, entry, back);
    tbl_access(TBL_TEMPLATE_FMT, session, 1'b0, '0, back);
    if (back[127:0] != entry[127:0])
      fail($sformatf("format of session %0d reads back wrong", session));
  endtask

  // commits the shadow and returns once the new template is active
  int commit_cycles_max;
  bit quiet;

  task automatic commit_template(int session, int commit_buffer);
    logic [31:0] status;
    int waited;
    longint issued;
    issued = cycle + 1;
    csr_write(session_addr(8'(session), ORD_SESSION_COMMIT), 32'h1);
    fork
      begin
        int count;
        count = 0;
        @(negedge clk);
        while (u_dut.commit_pending[session] || u_dut.commit[session]) begin
          @(negedge clk);
          count++;
        end
        if (quiet && count > commit_cycles_max) commit_cycles_max = count;
        if (quiet && count != 6 * ((sessions[session].length[commit_buffer] + 31) / 32) + 4)
          fail($sformatf(
               "commit of a %0d-byte template pending for %0d cycles",
               sessions[session].length[commit_buffer],
               count
               ));
      end
    join_none
    waited = 0;
    do begin
      csr_read(session_addr(8'(session), ORD_SESSION_STATUS), status);
      waited++;
    end while (status[0] && waited < 100);
    if (status[0]) fail($sformatf("commit of session %0d did not finish", session));
    if (!status[2]) fail($sformatf("template of session %0d not valid after commit", session));
    if (cycle - issued > 60) fail($sformatf("commit took %0d cycles", cycle - issued));
  endtask

  task automatic set_ack(int session, int unsigned value);
    sessions[session].ack_value.push_back(value);
    sessions[session].ack_from.push_back(cycle + 2);
    csr_write(session_addr(8'(session), ORD_SESSION_ACK), value);
  endtask

  task automatic set_window(int session, int unsigned value);
    sessions[session].window_value.push_back(value & 32'hffff);
    sessions[session].window_from.push_back(cycle + 2);
    csr_write(session_addr(8'(session), ORD_SESSION_WINDOW), value);
  endtask

  // pcs_tx stand-in

  bit              in_frame        [NUM_PORTS];
  bytes_t          rx_bytes        [NUM_PORTS];
  longint          first_valid     [NUM_PORTS];
  bit              saw_first       [NUM_PORTS];
  tx_frame_c       tx_open         [NUM_PORTS] [$];
  tx_frame_c       tx_ended        [NUM_PORTS] [$];
  tx_frame_c       tx_current      [NUM_PORTS];
  longint          idle_until      [NUM_PORTS];
  longint unsigned ts_now;
  bit              line_pattern;
  bit              commit_model;
  int              pending_expected[NUM_PORTS];
  bit              port_25g        [NUM_PORTS];
  bit              port_fec        [NUM_PORTS];

  // a frame can only be aborted by pcs_tx when no frame has started behind it
  function automatic bit may_abort(tx_frame_c f);
    return f.order != null && f.order.abortable_start;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_standin
    int phase;
    int fill;

    always @(posedge clk) begin
      if (rst) begin
        u_tx.ready[p] <= 1'b0;
        u_tx.start_commit[p] <= 1'b0;
        u_tx.end_commit[p] <= 1'b0;
        u_tx.end_aborted[p] <= 1'b0;
        u_tx.fcs_waiting[p] <= 1'b0;
        u_ts.tx_ts[p] <= '0;
        in_frame[p] <= 1'b0;
        saw_first[p] <= 1'b0;
        tx_open[p]  = {};
        tx_ended[p] = {};
        idle_until[p] <= 0;
        phase <= 0;
        fill <= 0;
      end else begin
        tx_frame_c head;
        // a one-beat frame can be taken in the cycle it first shows
        if (u_tx.beat[p].valid && u_tx.beat[p].first && !saw_first[p] && !in_frame[p]) begin
          saw_first[p] <= 1'b1;
          first_valid[p] = cycle;
        end

        // the last FCS block of the oldest open frame waits from fcs_from until the cycle
        // before its end_commit
        head = (tx_open[p].size() != 0) ? tx_open[p][0] : null;
        if (head != null && u_tx.fcs_waiting[p] && u_tx.abort_req[p]) head.abort_seen = 1'b1;

        // beat taken
        if (u_tx.ready[p] && u_tx.beat[p].valid) begin
          if (u_tx.beat[p].first == in_frame[p]) fail($sformatf("port %0d first flag wrong", p));
          if (!in_frame[p]) rx_bytes[p] = {};
          for (int lane = 0; lane < int'(u_tx.beat[p].count); lane++) begin
            rx_bytes[p].push_back(u_tx.beat[p].data[lane]);
          end
          if (u_tx.beat[p].first) begin
            tx_frame_c f;
            f = new();
            f.first_taken = cycle;
            // the start block of a frame never commits before the end of the frame ahead
            f.start_due = cycle + 2;
            if (tx_open[p].size() != 0 && tx_open[p][$].due >= f.start_due)
              f.start_due = tx_open[p][$].due + 1;
            if (tx_open[p].size() != 0 && tx_open[p][$].due < 0)
              fail($sformatf("port %0d first beat before the previous last beat", p));
            tx_current[p] = f;
            tx_open[p].push_back(f);
          end
          if (u_tx.beat[p].last) begin
            longint due;
            int blocks;
            int word;
            tx_frame_c f;
            f = tx_current[p];
            blocks = (((rx_bytes[p].size() < 60) ? 60 : rx_bytes[p].size()) + 11) / 8;
            word = port_25g[p] ? 80 : 32;
            f.earliest_commit = f.first_taken + 1 +
                (port_fec[p] ? fec_commit(blocks) : (66 * blocks) / word);
            due = cycle + $urandom_range(3, 9);
            if (commit_model) begin
              // commit point of pcs_tx: start block at a random even bit, and at 10G up to two
              // cycles after the first beat
              due = f.first_taken + 1 + (port_25g[p] ? 0 : $urandom_range(0, 2)) +
                  (2 * $urandom_range(0, word / 2 - 1) + 66 * blocks) / word + 1;
              // with rs-fec the group, parity and marker positions add up to 8 cycles to the
              // least wait, which half of the frames get
              if (port_fec[p])
                due = f.earliest_commit + 1 + ($urandom_range(0, 1) ? 0 : $urandom_range(0, 8));
              if (due < cycle + 3) due = cycle + 3;
            end
            // a frame behind another commits at least a few blocks after it
            if (due < f.start_due + 3) due = f.start_due + 3;
            in_frame[p]  <= 1'b0;
            saw_first[p] <= 1'b0;
            f.due = due;
            f.fcs_from = due - 1 - $urandom_range(0, 2);
            if (f.fcs_from <= cycle + 1) f.fcs_from = cycle + 1;
            if (f.fcs_from <= f.start_due) f.fcs_from = f.start_due;
            f.abort_seen = 1'b0;
            f.end_abort  = $urandom_range(0, 99) < abort_rate;
            idle_until[p] <= cycle + $urandom_range(1, 4);
            frame_done(p, rx_bytes[p], first_valid[p], f);
            if (f.order != null) f.order.last_taken = cycle;
            if (f.host != null) f.host.last_taken = cycle;
          end else begin
            in_frame[p] <= 1'b1;
          end
        end else if (in_frame[p] && u_tx.ready[p]) begin
          fail($sformatf("port %0d gap inside a frame", p));
        end

        head = (tx_open[p].size() != 0) ? tx_open[p][0] : null;
        u_tx.fcs_waiting[p] <= head != null && head.due >= 0 && cycle + 1 >= head.fcs_from &&
            cycle + 1 < head.due;

        // commits
        u_tx.start_commit[p] <= 1'b0;
        foreach (tx_open[p][i]) begin
          if (cycle + 1 == tx_open[p][i].start_due) begin
            u_tx.start_commit[p] <= 1'b1;
            u_ts.tx_ts[p] <= ts_now + 64'(p);
          end
        end
        u_tx.end_commit[p] <= head != null && cycle + 1 == head.due;
        u_tx.end_aborted[p] <= head != null && cycle + 1 == head.due &&
            ((head.end_abort && may_abort(
            head
        )) || head.abort_seen);
        if (head != null && cycle + 1 == head.due) begin
          void'(tx_open[p].pop_front());
          tx_ended[p].push_back(head);
          frame_end[p].push_back(cycle + 1);
        end

        // ready: the beat rate of the line (8 or 20 beats in 33 cycles), or random
        phase <= (phase == 32) ? 0 : phase + 1;
        if (queue_line) begin
          // a queue of eight blocks drained at the line rate, counted in 1/33 of a block, takes
          // beats back to back at the start of a frame as pcs_tx does
          int level;
          level = fill + ((u_tx.ready[p] && u_tx.beat[p].valid) ? 66 : 0);
          if (!line_held(cycle + 1)) level -= port_25g[p] ? 40 : 16;
          if (level < 0) level = 0;
          fill <= level;
          u_tx.ready[p] <= level + 66 <= 264 && cycle + 1 >= idle_until[p] &&
              !line_held(cycle + 1);
        end else if (line_pattern) begin
          int beats;
          beats = port_25g[p] ? 20 : 8;
          u_tx.ready[p] <= (phase * beats) % 33 < beats && cycle + 1 >= idle_until[p] &&
              !line_held(cycle + 1);
        end else begin
          u_tx.ready[p] <= $urandom_range(0, 99) < ready_rate && cycle + 1 >= idle_until[p] &&
              !line_held(cycle + 1);
        end
      end
    end
  end

  always @(posedge clk) ts_now <= ts_now + 3;

  // cycles in which every port is inside a frame on the line
  longint all_busy_cycles;

  always @(posedge clk) begin
    bit busy;
    busy = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) busy &= in_frame[p];
    if (!rst && busy) all_busy_cycles++;
  end

  function automatic bit line_held(longint when);
    return hold_period != 0 && when % hold_period < hold_period / 2;
  endfunction

  // end of a frame on the wire: the abort decision of the stand-in is applied at end_commit
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_end
    always @(posedge clk) begin
      if (!rst && u_tx.end_commit[p]) begin
        tx_frame_c f;
        order_c o;
        host_c h;
        f = tx_ended[p].pop_front();
        o = f.order;
        h = f.host;
        if (u_tx.end_aborted[p]) aborts_seen[p]++;
        if (o != null) begin
          trigger_c t;
          bit wanted_abort;
          bit pending_case;
          t = trigger_by_id[o.trig_port][o.trig_frame];
          wanted_abort = o.abortable_start && t.done && !t.good && t.verdict_cycle + 3 <= cycle;
          pending_case = 1'b0;
          if (o.abortable && o.abortable_start && cycle - 1 >= f.earliest_commit &&
              !(t.done && t.verdict_cycle + 2 <= f.earliest_commit)) begin
            wanted_abort = 1'b1;
            pending_case = 1'b1;
            pending_expected[p]++;
          end
          if (f.abort_seen != wanted_abort)
            fail($sformatf(
                 "order %0d abort request %0d expected %0d (verdict %0d, end %0d)",
                 o.id,
                 f.abort_seen,
                 wanted_abort,
                 t.verdict_cycle,
                 cycle
                 ));
          if (f.abort_seen) abort_requests++;
          o.end_cycle = cycle;
          o.tx_ts = u_ts.tx_ts[p];
          // a frame aborted for a pending trigger state keeps its range and is sent again once
          // the state is good
          if (u_tx.end_aborted[p] && pending_case) begin
            o.waiting = 1'b1;
            sessions[o.session].resend.push_back(o.id);
          end else if (u_tx.end_aborted[p]) begin
            o.aborted = 1'b1;
            sessions[o.session].snd_nxt -= o.bytes;
            sessions[o.session].ipid = (sessions[o.session].ipid - 1) & 32'hffff;
          end
        end
        if (h != null) begin
          if (f.abort_seen) fail($sformatf("host frame %0d abort request", h.id));
          if (u_tx.end_aborted[p]) fail($sformatf("host frame %0d aborted", h.id));
          h.end_cycle = cycle;
        end
      end
    end
  end

  // a waiting order whose trigger turned bad is dropped and returns its range
  function automatic void settle_resends(int s);
    session_c ss;
    ss = sessions[s];
    while (ss.resend.size() != 0) begin
      order_c o;
      trigger_c t;
      o = orders[ss.resend[0]];
      t = trigger_by_id[o.trig_port][o.trig_frame];
      if (!t.done || t.good) break;
      o.waiting = 1'b0;
      o.aborted = 1'b1;
      o.kept_to = t.verdict_cycle + 2;
      ss.snd_nxt -= o.bytes;
      ss.ipid = (ss.ipid - 1) & 32'hffff;
      void'(ss.resend.pop_front());
    end
  endfunction

  // match a finished frame against the session queue heads and the next host frame
  function automatic void frame_done(int port, bytes_t data, longint first, tx_frame_c f);
    bytes_t wanted;
    int matched;
    int session_hint;
    matched = 0;
    frames_seen[port]++;

    // a waiting order whose trigger turned good is sent again with its range, ahead of every
    // later frame of its session
    for (int s = 0; s < NUM_SESSIONS && port >= NUM_FEED_PORTS; s++) begin
      session_c ss;
      order_c o;
      trigger_c t;
      ss = sessions[s];
      if (ss.order_port != port - NUM_FEED_PORTS) continue;
      settle_resends(s);
      if (ss.resend.size() == 0 || matched != 0) continue;
      o = orders[ss.resend[0]];
      t = trigger_by_id[o.trig_port][o.trig_frame];
      if (!t.done || !t.good) continue;
      for (int buffer = 0; buffer < 3 && matched == 0; buffer++) begin
        if (ss.tmpl[buffer].size() == 0) continue;
        wanted = order_frame(o, buffer, first - 1, 1'b1);
        if (wanted == data) begin
          matched = 1;
          o.first_start = o.start;
          o.first_last_taken = o.last_taken;
          o.first_end = o.end_cycle;
          o.start = first - 1;
          o.waiting = 1'b0;
          o.resent = 1'b1;
          o.kept_to = o.start;
          o.abortable_start = !trigger_good_before(o, o.start);
          if (o.abortable_start) fail($sformatf("order %0d sent again before its good verdict", o.id));
          f.order = o;
          frame_start[port].push_back(o.start);
          void'(ss.resend.pop_front());
        end
      end
    end

    if (matched == 0 && host_expected[port].size() != 0) begin
      host_c h;
      h = host_expected[port][0];
      wanted = host_frame(h, first - 2);
      if (wanted == data) begin
        matched = 1;
        if (h.session_mode && sessions[h.session].resend.size() != 0)
          fail($sformatf("host frame %0d of session %0d started while order %0d waited to be sent again",
                         h.id, h.session, sessions[h.session].resend[0]));
        h.start = first - 2;
        void'(host_expected[port].pop_front());
        host_started[port]++;
        if (h.session_mode) begin
          last_host_seq[port] = sessions[h.session].snd_nxt;
          if (!checksums_ok(data, h.ip_ofs, h.tcp_ofs)) fail("host frame checksum");
          sessions[h.session].snd_nxt += h.bytes;
          sessions[h.session].ipid = (sessions[h.session].ipid + 1) & 32'hffff;
        end
        f.host = h;
        frame_start[port].push_back(h.start);
      end
    end

    session_hint = -1;
    for (int s = 0; s < NUM_SESSIONS && matched == 0; s++) begin
      session_c ss;
      ss = sessions[s];
      if (port < NUM_FEED_PORTS || ss.order_port != port - NUM_FEED_PORTS) continue;
      if (data.size() > 40 && {data[ss.tcp_ofs[ss.active]], data[ss.tcp_ofs[ss.active]+1]} ==
          16'(ss.local_port))
        session_hint = s;
      foreach (ss.pending[i]) begin
        order_c o;
        bit bad;
        o = orders[ss.pending[i]];
        bad = o.abortable && trigger_by_id[o.trig_port][o.trig_frame].done &&
            !trigger_by_id[o.trig_port][o.trig_frame].good;
        // an order released before its verdict may have started before the verdict came
        if (bad && !o.timed) begin
          o.dropped = 1'b1;
          continue;
        end
        for (int buffer = 0; buffer < 3 && matched == 0; buffer++) begin
          if (ss.tmpl[buffer].size() == 0) continue;
          wanted = order_frame(o, buffer, first - 1);
          if (wanted == data) begin
            matched = 1;
            if (!checksums_ok(data, ss.ip_ofs[buffer], ss.tcp_ofs[buffer]))
              fail("order frame checksum");
            if (ss.resend.size() != 0)
              fail($sformatf("order %0d of session %0d started while order %0d waited to be sent again",
                             o.id, s, ss.resend[0]));
            o.start = first - 1;
            o.seq   = ss.snd_nxt;
            o.ipid  = ss.ipid;
            o.bytes = payload_bytes(data, ss.tcp_ofs[buffer]);
            o.sent  = 1'b1;
            ss.snd_nxt += o.bytes;
            ss.ipid = (ss.ipid + 1) & 32'hffff;
            o.abortable_start = !trigger_good_before(o, o.start);
            f.order = o;
            sent_orders++;
            frame_start[port].push_back(o.start);
            ss.pending.delete(i);
            while (ss.pending.size() != 0 && orders[ss.pending[0]].dropped)
            void'(ss.pending.pop_front());
          end
        end
        if (matched == 0 && bad) begin
          o.dropped = 1'b1;
          continue;
        end
        break;
      end
    end

    if (matched == 0) begin
      fail($sformatf(
           "port %0d frame of %0d bytes matches nothing (session hint %0d)",
           port,
           data.size(),
           session_hint
           ));
      if (session_hint >= 0 && sessions[session_hint].pending.size() != 0) begin
        wanted = order_frame(orders[sessions[session_hint].pending[0]],
                             sessions[session_hint].active, first - 1);
        for (int i = 0; i < data.size() && i < wanted.size(); i++) begin
          if (data[i] != wanted[i])
            $display("  byte %0d: got %02x expected %02x", i, data[i], wanted[i]);
        end
      end
    end
  endfunction

  // risk stand-in

  dzh_order_t [RISK_LANES-1:0] next_lanes;
  int                          hostres_delay;
  bit                          hostres_busy;
  host_c                       hostres_frame;
  bit                          hostres_grant;
  dzh_reject_e                 hostres_reason;
  int                          wrong_port_requests;
  int                          wrong_port_frames;

  typedef struct {
    int          session;
    int          port;
    dzh_reject_e reason;
  } refusal_t;

  refusal_t refusal_events[$];

  function automatic int pick_trigger(int port);
    trigger_c t;
    // a fresh trigger frame, or the newest one still waiting for its verdict
    if (triggers[port].size() == 0 || $urandom_range(0, 2) == 0) begin
      t = new();
      t.port = port;
      t.frame = next_frame_id[port];
      next_frame_id[port] = (next_frame_id[port] + 1) & 32'hffff;
      t.good = $urandom_range(0, 99) >= bad_rate;
      if (waiting_rate != 0) t.waiting = $urandom_range(0, 99) < waiting_rate;
      t.due = cycle + $urandom_range(0, verdict_delay);
      if (triggers[port].size() != 0 && t.due <= triggers[port][$].due)
        t.due = triggers[port][$].due + 1;
      triggers[port].push_back(t);
      trigger_by_id[port][t.frame] = t;
    end
    return triggers[port][$].frame;
  endfunction

  function automatic dzh_order_t risk_order(order_c o);
    return
    '{
        valid: 1'b1,
        mode: o.abortable ? MODE_ABORTABLE : MODE_IMMEDIATE,
        order_id: o.id,
        dec: '{
            valid: 1'b1,
            venue: 1'(o.venue),
            tag: '0,
            instr: 14'(o.instr),
            rule: '0,
            session: 3'(o.session),
            side: dzh_side_e'(o.side),
            price: o.price,
            qty: o.qty,
            seq: '0,
            key: o.key,
            trig_port: 3'(o.trig_port),
            trig_frame: 16'(o.trig_frame),
            trig_vstate: o.vstate_in,
            notional: '0,
            rx_ts: o.rx_ts
        }
    }
    ;
  endfunction

  // directed orders, sent on lane 0 in the cycle after they are queued here
  order_c directed[$];

  function automatic order_c new_order(int session, bit abortable, int trig_port, int trig_frame);
    order_c   o;
    session_c ss;
    ss = sessions[session];
    o = new();
    o.id = next_order_id++;
    o.session = session;
    o.order_port = ss.order_port;
    o.lane = 0;
    o.abortable = abortable;
    o.side = 1'($urandom);
    o.price = $urandom;
    o.qty = $urandom;
    o.key = $urandom;
    o.instr = $urandom_range(0, 16383);
    o.venue = $urandom_range(0, NUM_VENUES - 1);
    o.trig_port = trig_port;
    o.trig_frame = trig_frame;
    o.rx_ts = {$urandom, $urandom};
    o.start = -1;
    o.release_at = -1;
    orders[o.id] = o;
    return o;
  endfunction

  // A directed order holds lane 0 in its cycle, so a generated order there would overwrite it.
  bit directed_lane;

  always @(posedge clk) begin
    if (rst) begin
      u_risk.order <= '0;
    end else begin
      u_risk.order <= '0;
      directed_lane = 0;
      if (directed.size() != 0) begin
        order_c o;
        o = directed.pop_front();
        o.arrival = cycle + 1;
        sessions[o.session].pending.push_back(o.id);
        sessions[o.session].accepted++;
        log_outstanding++;
        u_risk.order[0] <= risk_order(o);
        directed_lane = 1;
      end
      if (generating && next_order_id < order_count && $urandom_range(
              0, 99
          ) < order_rate && !(idle_only && log_outstanding != 0)) begin
        int lanes;
        int single_lane;
        lanes = $urandom_range(1, RISK_LANES);
        single_lane = $urandom_range(0, RISK_LANES - 1);
        for (int l = 0; l < RISK_LANES && next_order_id < order_count; l++) begin
          int s;
          order_c o;
          session_c ss;
          if (idle_only ? l != single_lane : $urandom_range(0, RISK_LANES - 1) >= lanes) continue;
          if (l == 0 && directed_lane) continue;
          s  = $urandom_range(0, NUM_SESSIONS - 1);
          ss = sessions[s];
          if (!ss.enable || ss.tmpl[ss.active].size() == 0) continue;
          if (ss.accepted - ss.popped >= 4 || log_outstanding >= LOG_ORDERS) continue;
          o = new();
          o.id = next_order_id++;
          o.session = s;
          o.order_port = ss.order_port;
          o.lane = l;
          o.abortable = $urandom_range(0, 99) < abortable_rate;
          o.side = 1'($urandom);
          o.price = $urandom;
          o.qty = $urandom;
          o.key = $urandom;
          o.instr = $urandom_range(0, 16383);
          o.venue = $urandom_range(0, NUM_VENUES - 1);
          o.trig_port = $urandom_range(0, NUM_FEED_PORTS - 1);
          o.trig_frame = pick_trigger(o.trig_port);
          o.rx_ts = {$urandom, $urandom};
          o.arrival = cycle + 1;
          o.start = -1;
          orders[o.id] = o;
          ss.pending.push_back(o.id);
          ss.accepted++;
          log_outstanding++;
          u_risk.order[l] <= risk_order(o);
        end
      end

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (u_risk.queue_pop[s]) sessions[s].popped++;
      end
    end
  end

  // window reservations of session host frames
  always @(posedge clk) begin
    if (rst) begin
      u_risk.hostres_rsp <= '0;
      hostres_busy <= 1'b0;
    end else begin
      u_risk.hostres_rsp <= '0;
      if (u_risk.hostres_req.valid) begin
        host_c h;
        h = null;
        if (hostres_busy) fail("second reservation request before the answer");
        if (reserve_queue.size() != 0) h = reserve_queue.pop_front();
        if (h == null || h.port != int'(u_risk.hostres_req.port)) begin
          fail("reservation request for no stored frame");
        end else begin
          if (int'(u_risk.hostres_req.session) != h.session) fail("reservation session wrong");
          if (int'(u_risk.hostres_req.bytes) != h.bytes)
            fail($sformatf("reservation bytes %0d expected %0d", u_risk.hostres_req.bytes, h.bytes
                 ));
          hostres_busy <= 1'b1;
          hostres_frame = h;
          hostres_delay = $urandom_range(3, 8);
          hostres_grant = $urandom_range(0, 99) >= refuse_rate;
          hostres_reason = hostres_grant ? REJ_NONE : REJ_WINDOW;

          // risk refuses a frame for another port than its session's ahead of every check
          if (int'(u_risk.hostres_req.port) !=
              NUM_FEED_PORTS + sessions[int'(u_risk.hostres_req.session)].order_port) begin
            hostres_grant  = 1'b0;
            hostres_reason = REJ_WRONG_PORT;
            wrong_port_requests++;
          end
          if ((hostres_reason == REJ_WRONG_PORT) != h.wrong_port)
            fail($sformatf("reservation of host frame %0d on port %0d", h.id, h.port));
        end
      end else if (hostres_busy) begin
        hostres_delay--;
        if (hostres_delay == 0) begin
          hostres_busy <= 1'b0;
          u_risk.hostres_rsp <= '{
              valid: 1'b1,
              granted: hostres_grant,
              reason: hostres_reason,
              port: u_risk.hostres_req.port,
              buffer: u_risk.hostres_req.buffer
          };
          if (!hostres_grant) begin
            hostres_frame.refused = 1'b1;
            if (hostres_reason == REJ_WRONG_PORT) port_refused_expected++;
            else refused_expected++;
            refusal_events.push_back('{session: hostres_frame.session, port: hostres_frame.port,
                                       reason: hostres_reason});
            foreach (host_expected[hostres_frame.port][i]) begin
              if (host_expected[hostres_frame.port][i] == hostres_frame) begin
                host_expected[hostres_frame.port].delete(i);
                break;
              end
            end
          end
        end
      end
    end
  end

  // trigger frame on a feed port as the RX path shows it, at the extremes that pcs_rx allows:
  // a block reaches rx_bytes 5 cycles after the word that completes it, and the verdict comes
  // 9 cycles after the word that completes the closing block, with the word clock 100 ppm fast
  // or slow.
  bit  rx_active  [NUM_FEED_PORTS];
  real rx_start   [NUM_FEED_PORTS];
  real rx_blocks  [NUM_FEED_PORTS];
  int  rx_length  [NUM_FEED_PORTS];
  int  rx_end_ofs [NUM_FEED_PORTS];
  int  rx_frame   [NUM_FEED_PORTS];
  bit  rx_end_sent[NUM_FEED_PORTS];
  int  rx_history [NUM_FEED_PORTS] [longint];

  // A settle event of a feed port covers every waiting verdict shown before its cycle, from the
  // oldest to the newest, and settles them all one way. It comes at random when settle_rate is
  // set, or in the cycle a trigger names.
  int settles_good;
  int settles_cancel;

  function automatic void drive_settle(int p);
    trigger_c covered[$];
    bit due_now;
    bit cancel;
    due_now = 1'b0;
    cancel = 1'b0;
    if (settle_rate != 0) begin
      due_now = $urandom_range(0, 99) < settle_rate;
      cancel  = $urandom_range(0, 99) < cancel_rate;
    end
    foreach (triggers[p][i]) begin
      trigger_c t;
      t = triggers[p][i];
      if (!t.waiting || !t.shown || t.done || t.shown_cycle > cycle) continue;
      covered.push_back(t);
      if (t.settle_at == cycle + 1) begin
        due_now = 1'b1;
        cancel  = !t.good;
      end
    end
    if (!due_now || covered.size() == 0) return;
    foreach (covered[i]) begin
      covered[i].done = 1'b1;
      covered[i].good = !cancel;
      covered[i].verdict_cycle = cycle + 1;
    end
    if (cancel) settles_cancel++;
    else settles_good++;
    u_rxinfo.settle[p] <= '{
        valid: 1'b1,
        cancel: cancel,
        port: 3'(p),
        first_id: 16'(covered[0].frame),
        last_id: 16'(covered[$].frame)
    };
  endfunction

  function automatic int rx_model_bytes(int p, longint when);
    real blocks;
    int  bytes;
    blocks = (real'(when - 5) - rx_start[p]) * rx_blocks[p];
    if (blocks < 1.0) return 0;
    bytes = 8 * ($floor(blocks) - 1);
    return (bytes > rx_length[p]) ? rx_length[p] : bytes;
  endfunction

  function automatic longint rx_model_verdict(int p);
    int closing;
    closing = rx_length[p] / 8 + 1;
    return longint'($ceil(rx_start[p] + real'(closing + 1) / rx_blocks[p])) + 9;
  endfunction

  // An rs-fec trigger frame on feed port 0 as the RS-FEC links part of the interface
  // specification lays it out: 64B/66B blocks four to a transcoded block of 257 bits, twenty
  // of those to a codeword of 66 RX words, and the codeword marker in place of the first four
  // blocks of every fec_spacing-th codeword. A byte is shown in the frame beat of the RX word that
  // holds its last bit, from 6 to 8 cycles after that word, and the frame beat that shows no new
  // byte keeps the position of the last byte seen. The settle event of the terminate's codeword
  // comes at the latest the specification allows: the cw_last beat 8 cycles after its word, the
  // cw_check beat 6 cycles later and the settle 3 cycles after that.
  bit                  rx_fec         [NUM_FEED_PORTS];
  int                  fec_spacing;
  longint              fec_beat_cycle [$];
  int                  fec_beat_first [$];
  int                  fec_beat_last  [$];
  dzh_cw_pos_t         fec_beat_pos   [$];
  longint              fec_end_cycle;
  dzh_cw_pos_t         fec_cw_history [longint];

  function automatic bit fec_marker(int codeword);
    return codeword % fec_spacing == 0;
  endfunction

  function automatic int fec_blocks(int codeword);
    return fec_marker(codeword) ? 76 : 80;
  endfunction

  // RX word, counted over all codewords, that holds the last bit of a lane of a block
  function automatic int fec_word(int codeword, int block, int lane);
    int transcoded;
    int bit_end;
    transcoded = block / 4 + (fec_marker(codeword) ? 1 : 0);
    bit_end = 257 * transcoded + 1 + 64 * (block % 4) + 8 * lane + 7;
    return 66 * codeword + bit_end / 80;
  endfunction

  function automatic void fec_advance(ref int codeword, ref int block, input int count);
    for (int k = 0; k < count; k++) begin
      block++;
      if (block == fec_blocks(codeword)) begin
        block = 0;
        codeword++;
      end
    end
  endfunction

  // lays out a frame of the given length through the FCS and returns the cycles of its waiting
  // verdict and of its settle event
  function automatic void fec_frame(int length, real ppm, int extra, bit latest,
                                    output longint verdict, output longint settle);
    int codeword;
    int block;
    int start_lane;
    int first_word;
    int last_word;
    int term_word;
    real word_cycles;
    real start;
    longint line_beat;
    fec_spacing = $urandom_range(1, 4);
    codeword = $urandom_range(0, 7);
    block = $urandom_range(0, fec_blocks(codeword) - 1);
    start_lane = $urandom_range(0, 1) ? 0 : 4;
    word_cycles = 1.0 / (1.0 + ppm);
    first_word = fec_word(codeword, block, start_lane);
    start = real'(cycle + 2);
    fec_beat_cycle = {};
    fec_beat_first = {};
    fec_beat_last = {};
    fec_beat_pos = {};
    fec_cw_history.delete();
    fec_end_cycle = -1;
    last_word = -1;
    term_word = 0;
    for (int i = 0; i < length; i++) begin
      int c;
      int b;
      int lane;
      int word;
      longint beat;
      c = codeword;
      b = block;
      fec_advance(c, b, 1 + (i + start_lane) / 8);
      lane = (i + start_lane) % 8;
      word = fec_word(c, b, lane);
      beat = longint'($floor(start + real'(word - first_word) * word_cycles + 6.0)) + 1 + extra;
      if (fec_beat_cycle.size() == 0 || beat != fec_beat_cycle[$]) begin
        fec_beat_cycle.push_back(beat);
        fec_beat_first.push_back(i);
        fec_beat_last.push_back(i);
        fec_beat_pos.push_back('0);
      end
      fec_beat_last[$] = i;
      fec_beat_pos[$] = '{fec: 1'b1, marker: fec_marker(c), block: 7'(b), left: 7'(65 - word % 66)};
      if (i == length - 1) begin
        // the terminate follows the last FCS byte in its block, or opens the next block
        if (lane == 7) begin
          fec_advance(c, b, 1);
          term_word = fec_word(c, b, 0);
        end else begin
          term_word = fec_word(c, b, lane + 1);
        end
      end
    end
    line_beat = longint'($floor(start + real'(term_word - first_word) * word_cycles + 6.0)) + extra;
    verdict = line_beat + 2;
    last_word = 66 * (term_word / 66) + 65;
    if (latest)
      line_beat = longint'($floor(start + real'(last_word - first_word) * word_cycles + 8.0)) + 6;
    else
      line_beat = longint'($floor(start + real'(last_word - first_word) * word_cycles + 6.0)) +
          extra + $urandom_range(0, 6);
    settle = line_beat + 3;
    if (settle <= verdict) settle = verdict + 1;
  endfunction

  function automatic int fec_shown(longint when);
    int shown;
    shown = -1;
    foreach (fec_beat_cycle[m]) if (fec_beat_cycle[m] <= when) shown = m;
    return shown;
  endfunction

  function automatic int fec_model_bytes(longint when);
    int m;
    m = fec_shown(when);
    if (m < 0) return 0;
    return (fec_beat_cycle[m] == when) ? fec_beat_first[m] : fec_beat_last[m] + 1;
  endfunction

  function automatic dzh_cw_pos_t fec_model_cw(longint when);
    int m;
    m = fec_shown(when);
    return (m < 0) ? '0 : fec_beat_pos[m];
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      u_rxinfo.verdict[p] <= '0;
      u_rxinfo.tcp[p] <= '0;
      u_rxinfo.frame_end[p] <= '0;
      u_rxinfo.link[p] <= '{link_up: 1'b1, block_lock: 1'b1, default: 1'b0};
      u_rxinfo.rx_bytes[p] <= '0;
      u_rxinfo.settle[p] <= '0;
      u_rxinfo.cw[p] <= '0;
    end
    for (int p = 0; p < NUM_FEED_PORTS; p++) begin
      if (!rst && rx_active[p]) begin
        int bytes;
        bytes = rx_fec[p] ? fec_model_bytes(cycle + 1) : rx_model_bytes(p, cycle + 1);
        if (rx_fec[p]) begin
          u_rxinfo.cw[p] <= fec_model_cw(cycle + 1);
          fec_cw_history[cycle+1] = fec_model_cw(cycle + 1);
          if (bytes >= 24 && !rx_end_sent[p]) fec_end_cycle = cycle + 1;
        end
        u_rxinfo.rx_bytes[p] <= OFS_W'(bytes);
        rx_history[p][cycle+1] = bytes;
        if (bytes >= 24 && !rx_end_sent[p]) begin
          rx_end_sent[p] = 1'b1;
          u_rxinfo.frame_end[p] <= '{
              valid: 1'b1,
              port: 3'(p),
              frame_id: 16'(rx_frame[p]),
              end_ofs: OFS_W'(rx_end_ofs[p])
          };
        end
      end
    end
    if (!rst) begin
      for (int p = 0; p < NUM_FEED_PORTS; p++) begin
        foreach (triggers[p][i]) begin
          if (!triggers[p][i].shown) begin
            if (cycle + 1 >= triggers[p][i].due) begin
              trigger_c t;
              t = triggers[p][i];
              t.shown = 1'b1;
              t.shown_cycle = cycle + 1;
              if (!t.waiting) begin
                t.done = 1'b1;
                t.verdict_cycle = cycle + 1;
              end
              u_rxinfo.verdict[p] <= '{
                  valid: 1'b1,
                  good: t.good || t.waiting,
                  waiting: t.waiting,
                  reason: (t.good || t.waiting) ? VERDICT_GOOD :
                      (t.frame % 3 == 0 && waiting_rate != 0) ? VERDICT_CANCEL : VERDICT_FCS,
                  port: 3'(p),
                  frame_id: 16'(t.frame),
                  length: '0
              };
            end
            break;
          end
        end
        drive_settle(p);
      end
      if (burst_tcp.exists(cycle + 1)) u_rxinfo.tcp[burst_port] <= burst_tcp[cycle+1];
      if (burst_verdict.exists(cycle + 1)) u_rxinfo.verdict[burst_port] <= burst_verdict[cycle+1];
      if (burst_settle.exists(cycle + 1)) u_rxinfo.settle[burst_port] <= burst_settle[cycle+1];
      if (cycle + 1 == segment_tcp_due) begin
        u_rxinfo.tcp[segment_port] <= segment;
      end
      if (cycle + 1 == segment_verdict_due) begin
        u_rxinfo.verdict[segment_port] <= '{
            valid: 1'b1,
            good: segment_good || segment_waiting,
            waiting: segment_waiting,
            reason: (segment_good || segment_waiting) ? VERDICT_GOOD : VERDICT_FCS,
            port: 3'(segment_port),
            frame_id: segment.frame_id,
            length: '0
        };
      end
      if (cycle + 1 == segment_settle_due) begin
        u_rxinfo.settle[segment_port] <= '{
            valid: 1'b1,
            cancel: !segment_good,
            port: 3'(segment_port),
            first_id: segment_first_id,
            last_id: segment.frame_id
        };
      end
    end
  end

  // TX injection

  logic  [63:0] txi_data                  [$];
  logic  [ 7:0] txi_keep                  [$];
  bit           txi_last                  [$];
  host_c        txi_owner                 [$];
  host_c        reserve_queue             [$];
  int           refused_expected;
  int           discards_expected;
  int           malformed_events_expected;
  int           port_refused_expected;
  int           other_port_rate;

  // beats queued against handshakes at the rising edge, and beats dropped by a reset
  longint       txi_issued;
  longint       txi_accepted;
  longint       txi_dropped;

  always @(posedge clk)
    if (!rst && u_hostq.txi_beat.tvalid === 1'b1 && u_hostq.txi_ready === 1'b1) txi_accepted++;

  always @(posedge clk) begin
    if (rst) begin
      u_hostq.txi_beat <= '0;
    end else begin
      if (u_hostq.txi_beat.tvalid && u_hostq.txi_ready) begin
        if (txi_first_take < 0) txi_first_take = cycle;
        if (u_hostq.txi_beat.tlast && txi_owner[0] != null) begin
          host_c h;
          h = txi_owner[0];
          host_frames.push_back(h);
          host_expected[h.port].push_back(h);
          if (h.session_mode) reserve_queue.push_back(h);
        end
        void'(txi_data.pop_front());
        void'(txi_keep.pop_front());
        void'(txi_last.pop_front());
        void'(txi_owner.pop_front());
      end
      // a beat offered stays until it is taken, and gaps come only between beats
      if (txi_data.size() != 0 && ((u_hostq.txi_beat.tvalid && !u_hostq.txi_ready) ||
                                   $urandom_range(
              0, 99
          ) >= txi_gap_rate)) begin
        u_hostq.txi_beat <= '{
            tvalid: 1'b1,
            tlast: txi_last[0],
            tkeep: txi_keep[0],
            tdata: txi_data[0]
        };
      end else begin
        u_hostq.txi_beat <= '0;
      end
    end
  end

  function automatic void queue_host(host_c h, bit valid_frame, bit empty_tail = 1'b0);
    logic [63:0] header;
    header = '0;
    header[2:0] = 3'(h.port);
    header[8] = h.session_mode;
    header[18:16] = 3'(h.session);
    header[31:24] = 8'(h.ip_ofs);
    header[39:32] = 8'(h.tcp_ofs);
    txi_data.push_back(header);
    txi_issued++;
    txi_keep.push_back(8'hff);
    txi_last.push_back(h.frame.size() == 0);
    txi_owner.push_back(null);
    for (int i = 0; i < h.frame.size(); i += 8) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      data = '0;
      keep = '0;
      for (int k = 0; k < 8 && i + k < h.frame.size(); k++) begin
        data[8*k+:8] = h.frame[i+k];
        keep[k] = 1'b1;
      end
      txi_data.push_back(data);
      txi_issued++;
      txi_keep.push_back(keep);
      txi_last.push_back(i + 8 >= h.frame.size() && !empty_tail);
      txi_owner.push_back((i + 8 >= h.frame.size() && valid_frame && !empty_tail) ? h : null);
    end
    // a last beat with tkeep of zero adds no byte
    if (empty_tail) begin
      txi_data.push_back('0);
      txi_issued++;
      txi_keep.push_back(8'h00);
      txi_last.push_back(1'b1);
      txi_owner.push_back(valid_frame ? h : null);
    end
  endfunction

  function automatic host_c make_host(int port, bit session_mode, int session,
                                      int force_length = 0);
    host_c h;
    session_c s;
    int length;
    h = new();
    h.id = next_host_id++;
    h.port = port;
    h.session_mode = session_mode;
    h.session = session;
    h.start = -1;
    h.end_cycle = -1;
    if (session_mode) begin
      s = sessions[session];
      h.ip_ofs = 14;
      h.tcp_ofs = 34;
      length = (force_length != 0) ? force_length : $urandom_range(54, 256);
      for (int i = 0; i < length; i++) h.frame.push_back(8'($urandom));
      put(h.frame, 0, 6, 48'h0200_0000_0100 + session);
      put(h.frame, 6, 6, 48'h0200_0000_0200 + session);
      put(h.frame, 12, 2, 16'h0800);
      put(h.frame, 14, 4, {8'h45, 8'h00, 16'(length - 14)});
      put(h.frame, 18, 4, 32'h0000_4000);
      put(h.frame, 22, 4, 32'h4006_0000);
      put(h.frame, 26, 4, s.local_ip);
      put(h.frame, 30, 4, s.remote_ip);
      put(h.frame, 34, 2, s.local_port);
      put(h.frame, 36, 2, s.remote_port);
      put(h.frame, 46, 2, 16'h5010);
      put(h.frame, 52, 2, 16'h0);
      put(h.frame, 54, 2, 16'(h.id));
      h.bytes = payload_bytes(h.frame, 34);
    end else begin
      length = (force_length != 0) ? force_length : $urandom_range(14, 256);
      for (int i = 0; i < length; i++) h.frame.push_back(8'($urandom));
      put(h.frame, 12, 2, 16'h88b5);
      if (length >= 16) put(h.frame, 14, 2, 16'(h.id));
    end
    return h;
  endfunction

  // order log

  logic [63:0] log_record  [$];
  int          log_records;
  // order ids in the order their status records left the log
  int          logged_ids  [$];

  always @(posedge clk) begin
    if (!rst && u_hostq.log_beat.tvalid) begin
      if (u_hostq.log_beat.tkeep != 8'hff) fail("log tkeep");
      log_record.push_back(u_hostq.log_beat.tdata);
      if (u_hostq.log_beat.tlast) begin
        if (log_record.size() == 7 && log_record[0][7:0] == 8'h01 &&
            log_record[5][7:0] == 8'h02) begin
          check_log(log_record);
          log_record = {};
        end else if (log_record.size() != 5 || log_record[0][7:0] != 8'h01) begin
          fail($sformatf("log record of %0d beats, type %0d", log_record.size(), log_record[0][7:0]
               ));
          log_record = {};
        end
      end
    end
  end

  function automatic void check_log(logic [63:0] rec[$]);
    order_c o;
    int id;
    int status;
    trigger_c t;
    id = int'(rec[0][63:32]);
    log_records++;
    if (!orders.exists(id)) begin
      fail($sformatf("log of unknown order %0d", id));
      return;
    end
    o = orders[id];
    settle_resends(o.session);
    if (o.waiting) fail($sformatf("order %0d logged while it waits to be sent again", id));
    if (o.logged) fail($sformatf("order %0d logged twice", id));
    o.logged = 1'b1;
    logged_orders++;
    log_outstanding--;
    t = trigger_by_id[o.trig_port][o.trig_frame];
    if (!o.sent && !o.dropped) begin
      if (o.abortable && t.done && !t.good) begin
        o.dropped = 1'b1;
        foreach (sessions[o.session].pending[i]) begin
          if (sessions[o.session].pending[i] == id) begin
            sessions[o.session].pending.delete(i);
            break;
          end
        end
      end else begin
        fail($sformatf("order %0d logged but never sent", id));
      end
    end
    status = o.dropped || o.aborted ? TXS_ABORTED : t.good ? TXS_SENT : TXS_UNCONFIRMED;
    status_count[status]++;
    o.log_status = int'(rec[5][17:16]);
    logged_ids.push_back(id);
    if (!t.done && !o.aborted && o.vstate_in != VSTATE_GOOD)
      fail($sformatf(
           "order %0d logged before the verdict of frame %0d of port %0d", id, t.frame, t.port));
    if (rec[0][10:8] != 3'(o.session) || rec[0][14:12] != 3'(NUM_FEED_PORTS + o.order_port) ||
        rec[0][16] != o.abortable || rec[0][17] != o.side || rec[0][18] != 1'(o.venue) ||
        rec[0][22:20] != 3'(o.trig_port))
      fail($sformatf("order %0d copy beat 0 %h", id, rec[0]));
    if (o.dropped ? rec[1][47:0] != '0 : rec[1] != {16'(o.bytes), 16'(o.ipid), o.seq})
      fail($sformatf("order %0d copy beat 1 %h", id, rec[1]));
    if (rec[2] != {o.qty, o.price}) fail($sformatf("order %0d copy beat 2", id));
    if (rec[3] != {2'b00, 14'(o.instr), 16'(o.trig_frame), o.key})
      fail($sformatf("order %0d copy beat 3 %h", id, rec[3]));
    if (rec[4] != o.rx_ts) fail($sformatf("order %0d copy beat 4", id));
    if (rec[5][10:8] != 3'(o.session) || rec[5][14:12] != 3'(NUM_FEED_PORTS + o.order_port) ||
        rec[5][17:16] != 2'(status))
      fail($sformatf("order %0d status %0d expected %0d", id, rec[5][17:16], status));
    if (rec[6] != (o.dropped ? 64'h0 : o.tx_ts))
      fail($sformatf("order %0d tx_ts %h expected %h", id, rec[6], o.tx_ts));
    if (o.abortable && !o.timed && o.sent && o.vstate_in != VSTATE_GOOD &&
        (!t.good || o.start < t.verdict_cycle + 2))
      fail($sformatf(
           "abortable order %0d started in %0d before its good verdict in %0d",
           id,
           o.start,
           t.verdict_cycle
           ));
  endfunction

  // events

  int down_events;
  int refused_events;
  int wrong_port_events;
  int malformed_events;

  always @(posedge clk) begin
    if (!rst && u_hostq.event_in[NUM_VENUES].valid) begin
      case (u_hostq.event_in[NUM_VENUES].kind)
        FEV_SESSION_DOWN: begin
          down_events++;
        end
        FEV_HOST_REFUSED: begin
          dzh_feed_event_t e;
          e = u_hostq.event_in[NUM_VENUES];
          if (e.count == 32'(REJ_NONE)) begin
            malformed_events++;
          end else if (refusal_events.size() == 0) begin
            fail($sformatf("refusal event with reason %0d and no refusal", e.count));
          end else begin
            refusal_t r;
            r = refusal_events.pop_front();
            if (e.count != 32'(r.reason) || int'(e.session) != r.session ||
                int'(e.first_seq[2:0]) != r.port)
              fail($sformatf(
                   "refusal event session %0d port %0d reason %0d, expected %0d %0d %0d",
                   e.session,
                   e.first_seq[2:0],
                   e.count,
                   r.session,
                   r.port,
                   r.reason
                   ));
            if (r.reason == REJ_WRONG_PORT) wrong_port_events++;
            else refused_events++;
          end
        end
        default: fail("unknown event kind");
      endcase
    end
  end

  // abortable release

  task automatic set_rate(int port, bit rate_25g);
    port_25g[port] = rate_25g;
    port_fec[port] = 1'b0;
    csr_write(port_addr(8'(port), PCS_RX_CTRL), 32'(rate_25g));
  endtask

  task automatic set_fec(int port);
    port_25g[port] = 1'b1;
    port_fec[port] = 1'b1;
    csr_write(port_addr(8'(port), PCS_RX_CTRL), 32'h3);
  endtask

  // least wait of an rs-fec port from the first beat to the block with the last fcs byte, as
  // the interface specification gives it
  function automatic int fec_commit(int blocks);
    int q = blocks / 4;
    return 3 * q + q / 5 + 1 + (blocks % 4 + 1) / 2;
  endfunction

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (waited < 5000 && (log_outstanding != 0 || directed.size() != 0)) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (log_outstanding != 0) fail("orders still outstanding before a directed case");
  endtask

  // a trigger frame of the given length through the FCS starts arriving on feed port 0
  function automatic trigger_c rx_frame_start(int length, bit good, real ppm, int trailer = 0);
    trigger_c t;
    int p;
    p = 0;
    t = new();
    t.port = p;
    t.frame = next_frame_id[p];
    next_frame_id[p] = (next_frame_id[p] + 1) & 32'hffff;
    t.good = good;
    rx_active[p] = 1'b1;
    rx_start[p] = real'(cycle + 2);
    rx_blocks[p] = (port_25g[p] ? 80.0 : 32.0) / 66.0 * (1.0 + ppm);
    rx_length[p] = length;
    rx_end_ofs[p] = length - 4 - trailer;
    rx_frame[p] = t.frame;
    rx_end_sent[p] = 1'b0;
    rx_history[p].delete();
    t.due = rx_model_verdict(p);
    triggers[p].push_back(t);
    trigger_by_id[p][t.frame] = t;
    return t;
  endfunction

  // earliest start of an abortable order by the release rule
  function automatic longint release_expected(order_c o, trigger_c t);
    session_c ss;
    longint arrival;
    int rx_bytes_seen;
    int remaining;
    int frame_bytes;
    int byte_units;
    int margin;
    int blocks;
    int commit;
    longint delay;
    ss = sessions[o.session];
    arrival = o.arrival;
    rx_bytes_seen = rx_history[t.port].exists(arrival - 1) ? rx_history[t.port][arrival-1] : 0;
    frame_bytes = ((rx_end_ofs[t.port] < 60) ? 60 : rx_end_ofs[t.port]) + 4;
    remaining = (frame_bytes > rx_bytes_seen) ? frame_bytes - rx_bytes_seen : 0;
    byte_units = port_25g[t.port] ? 66 : 165;
    margin = port_25g[t.port] ? 8 : 10;
    blocks = (((ss.length[ss.active] < 60) ? 60 : ss.length[ss.active]) + 11) / 8;
    commit = (66 * blocks) / (port_25g[NUM_FEED_PORTS+o.order_port] ? 80 : 32);
    if (port_fec[NUM_FEED_PORTS+o.order_port]) commit = fec_commit(blocks);
    delay = (longint'(byte_units) * remaining + 640 * margin + 639) / 640 - commit;
    if (delay < 2) delay = 2;
    return arrival + delay;
  endfunction

  task automatic new_template(int session, int length);
    session_c ss;
    ss = sessions[session];
    make_template(session, 1 - ss.active, length);
    write_template(session, 1 - ss.active);
    commit_template(session, 1 - ss.active);
    ss.active = 1 - ss.active;
  endtask

  // a trigger frame on feed port 1 whose good verdict has already come
  task automatic good_trigger(output trigger_c t);
    t = new();
    t.port = 1;
    t.frame = next_frame_id[1];
    next_frame_id[1] = (next_frame_id[1] + 1) & 32'hffff;
    t.good = 1'b1;
    t.due = cycle;
    triggers[1].push_back(t);
    trigger_by_id[1][t.frame] = t;
    while (!t.done) @(posedge clk);
  endtask

  task automatic wait_logged(order_c o);
    int waited;
    waited = 0;
    while (!o.logged && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!o.logged) fail($sformatf("order %0d never logged", o.id));
  endtask

  // position 0, 1, 2: the order arrives when a tenth, half or all of the trigger frame has
  // been shown; position 3: after the verdict
  task automatic release_case(bit rx_25g, bit tx_25g, int length, int position, bit good, real ppm,
                              bit second, bit tx_fec = 1'b0);
    trigger_c t;
    trigger_c behind_trigger;
    order_c o;
    order_c next;
    longint expected;
    longint fallback;
    int target;
    int session;
    wait_idle();
    session = 0;
    if (port_25g[0] != rx_25g) set_rate(0, rx_25g);
    if (tx_fec && !port_fec[NUM_FEED_PORTS+sessions[session].order_port])
      set_fec(NUM_FEED_PORTS + sessions[session].order_port);
    else if (!tx_fec && (port_25g[NUM_FEED_PORTS+sessions[session].order_port] != tx_25g ||
                         port_fec[NUM_FEED_PORTS+sessions[session].order_port]))
      set_rate(NUM_FEED_PORTS + sessions[session].order_port, tx_25g);
    repeat (4) @(posedge clk);
    if (second) good_trigger(behind_trigger);
    t = rx_frame_start(length, good, ppm);
    // an order comes at the earliest after the first payload bytes of its trigger frame
    target = (position == 0) ? ((length / 10 > 48) ? length / 10 : 48) :
        (position == 1) ? length / 2 : length;
    if (position == 3) begin
      while (!t.done) @(posedge clk);
      repeat (2) @(posedge clk);
    end else begin
      while (!rx_history[0].exists(cycle) || rx_history[0][cycle] < target) @(posedge clk);
    end
    o = new_order(session, 1'b1, 0, t.frame);
    o.timed = 1'b1;
    directed.push_back(o);
    if (second) begin
      @(posedge clk);
      next = new_order(session, 1'b0, 1, behind_trigger.frame);
      directed.push_back(next);
    end
    while (o.arrival == 0) @(posedge clk);
    wait_logged(o);
    if (second) wait_logged(next);
    rx_active[0] = 1'b0;
    release_checked++;

    // the release rule, or the verdict if it comes first
    expected = release_expected(o, t);
    fallback = t.verdict_cycle + 2;
    if (position == 3) expected = (fallback > o.arrival + 2) ? fallback : o.arrival + 2;
    else if (fallback < expected) expected = fallback;
    o.release_at = expected;
    if (good) begin
      if (!o.sent || o.aborted)
        fail($sformatf(
             "order %0d on a good trigger was not sent whole (sent %0d aborted %0d)",
             o.id,
             o.sent,
             o.aborted
             ));
      else if (o.start != expected)
        fail($sformatf(
             "order %0d (%0dG to %0dG, %0d bytes, position %0d) started %0d cycles after arrival, expected %0d",
             o.id,
             rx_25g ? 25 : 10,
             tx_25g ? 25 : 10,
             length,
             position,
             o.start - o.arrival,
             expected - o.arrival
             ));
      if (o.start - o.arrival > release_delay_max) release_delay_max = o.start - o.arrival;
    end else if (o.sent) begin
      if (o.start != expected)
        fail($sformatf(
             "order %0d on a bad trigger started %0d cycles after arrival, expected %0d",
             o.id,
             o.start - o.arrival,
             expected - o.arrival
             ));
      if (!o.aborted) fail($sformatf("order %0d on a bad trigger was not aborted", o.id));
      else bad_in_flight++;
    end else if (!o.dropped) begin
      fail($sformatf("order %0d on a bad trigger neither sent nor dropped", o.id));
    end
    if (second) begin
      if (o.sent && o.abortable_start && next.start <= o.end_cycle)
        fail($sformatf(
             "order %0d started in %0d behind abortable order %0d, which ended in %0d",
             next.id,
             next.start,
             o.id,
             o.end_cycle
             ));
      if (!next.sent || next.aborted)
        fail($sformatf("order %0d behind order %0d was not sent whole", next.id, o.id));
      else if (o.aborted && next.seq != o.seq)
        fail($sformatf(
             "order %0d took sequence %h, aborted order %0d had %h", next.id, next.seq, o.id, o.seq
             ));
      else if (o.aborted) returned_checked++;
    end
  endtask

  // earliest start of an abortable order on a trigger from an rs-fec feed port by the release
  // rule, from the rx state three cycles before its arrival, or -1 when that state gives none
  function automatic longint release_expected_fec(order_c o);
    session_c ss;
    longint seen;
    dzh_cw_pos_t pos;
    int shown;
    int frame_bytes;
    int remaining;
    int terminate;
    int in_codeword;
    int codewords;
    int blocks;
    int commit;
    longint latest;
    ss = sessions[o.session];
    seen = o.arrival - 3;
    if (fec_end_cycle < 0 || fec_end_cycle > seen || !fec_cw_history.exists(seen)) return -1;
    pos = fec_cw_history[seen];
    if (!pos.fec) return -1;
    shown = rx_history[0][seen];
    frame_bytes = ((rx_end_ofs[0] < 60) ? 60 : rx_end_ofs[0]) + 4;
    remaining = (frame_bytes > shown) ? frame_bytes - shown : 0;
    terminate = int'(pos.block) + (remaining + 7) / 8 + 1;
    in_codeword = pos.marker ? 76 : 80;
    codewords = (terminate < in_codeword) ? 0 : 1 + (terminate - in_codeword) / 76;
    latest = seen + 12 + int'(pos.left) + 66 * codewords;
    blocks = (((ss.length[ss.active] < 60) ? 60 : ss.length[ss.active]) + 11) / 8;
    commit = (66 * blocks) / (port_25g[NUM_FEED_PORTS+o.order_port] ? 80 : 32);
    if (port_fec[NUM_FEED_PORTS+o.order_port]) commit = fec_commit(blocks);
    return (latest - commit > o.arrival + 2) ? latest - commit : o.arrival + 2;
  endfunction

  // a trigger frame from an rs-fec feed port, with the order arriving when a tenth, half or all
  // of it has been shown (positions 0 to 2), after its waiting verdict (3) or after its settle
  // event (4)
  int fec_feed_checked;
  int fec_feed_untimed;
  int fec_feed_timed;

  task automatic release_case_fec(bit tx_25g, bit tx_fec, int length, int position, bit good,
                                  real ppm, bit latest, bit second);
    trigger_c t;
    trigger_c behind_trigger;
    order_c o;
    order_c next;
    longint verdict;
    longint settle;
    longint expected;
    longint fallback;
    int target;
    int session;
    int extra;
    wait_idle();
    session = 0;
    if (!port_fec[0]) set_fec(0);
    if (tx_fec && !port_fec[NUM_FEED_PORTS+sessions[session].order_port])
      set_fec(NUM_FEED_PORTS + sessions[session].order_port);
    else if (!tx_fec && (port_25g[NUM_FEED_PORTS+sessions[session].order_port] != tx_25g ||
                         port_fec[NUM_FEED_PORTS+sessions[session].order_port]))
      set_rate(NUM_FEED_PORTS + sessions[session].order_port, tx_25g);
    repeat (4) @(posedge clk);
    if (second) good_trigger(behind_trigger);
    extra = latest ? 0 : $urandom_range(0, 2);
    fec_frame(length, ppm, extra, latest, verdict, settle);
    t = new();
    t.port = 0;
    t.frame = next_frame_id[0];
    next_frame_id[0] = (next_frame_id[0] + 1) & 32'hffff;
    t.good = good;
    t.waiting = 1'b1;
    t.due = verdict;
    t.settle_at = settle;
    rx_fec[0] = 1'b1;
    rx_active[0] = 1'b1;
    rx_length[0] = length;
    rx_end_ofs[0] = length - 4;
    rx_frame[0] = t.frame;
    rx_end_sent[0] = 1'b0;
    rx_history[0].delete();
    triggers[0].push_back(t);
    trigger_by_id[0][t.frame] = t;
    target = (position == 0) ? ((length / 10 > 48) ? length / 10 : 48) :
        (position == 1) ? length / 2 : length;
    if (position == 3) begin
      while (!t.shown) @(posedge clk);
    end else if (position == 4) begin
      while (!t.done) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end else begin
      while (!rx_history[0].exists(cycle) || rx_history[0][cycle] < target) @(posedge clk);
    end
    o = new_order(session, 1'b1, 0, t.frame);
    o.timed = 1'b1;
    directed.push_back(o);
    if (second) begin
      @(posedge clk);
      next = new_order(session, 1'b0, 1, behind_trigger.frame);
      directed.push_back(next);
    end
    while (o.arrival == 0) @(posedge clk);
    wait_logged(o);
    if (second) wait_logged(next);
    rx_active[0] = 1'b0;
    rx_fec[0] = 1'b0;
    fec_feed_checked++;

    // the release rule, or the settle event if it comes first
    expected = release_expected_fec(o);
    fallback = (t.verdict_cycle + 2 > o.arrival + 2) ? t.verdict_cycle + 2 : o.arrival + 2;
    if (expected < 0) fec_feed_untimed++;
    else fec_feed_timed++;
    if (expected < 0 || fallback < expected) expected = fallback;
    o.release_at = expected;
    if (good) begin
      if (!o.sent || o.aborted)
        fail($sformatf("order %0d on a good fec trigger was not sent whole (sent %0d aborted %0d)",
                       o.id, o.sent, o.aborted));
      else if (o.start != expected)
        fail($sformatf(
             "order %0d (fec feed to %0dG%s, %0d bytes, position %0d) started %0d cycles after arrival, expected %0d (settle %0d)",
             o.id,
             tx_25g ? 25 : 10,
             tx_fec ? " fec" : "",
             length,
             position,
             o.start - o.arrival,
             expected - o.arrival,
             t.verdict_cycle - o.arrival
             ));
      if (o.start - o.arrival > release_delay_max) release_delay_max = o.start - o.arrival;
    end else if (o.sent) begin
      if (o.start != expected)
        fail($sformatf(
             "order %0d on a cancelled fec trigger started %0d cycles after arrival, expected %0d",
             o.id,
             o.start - o.arrival,
             expected - o.arrival
             ));
      if (!o.aborted) fail($sformatf("order %0d on a cancelled trigger was not aborted", o.id));
      else bad_in_flight++;
    end else if (!o.dropped) begin
      fail($sformatf("order %0d on a cancelled trigger neither sent nor dropped", o.id));
    end
    if (second) begin
      if (!next.sent || next.aborted)
        fail($sformatf("order %0d behind order %0d was not sent whole", next.id, o.id));
      else if (o.aborted && next.seq != o.seq)
        fail($sformatf(
             "order %0d took sequence %h, aborted order %0d had %h", next.id, next.seq, o.id, o.seq
             ));
      else if (o.aborted) returned_checked++;
    end
  endtask

  // every pairing with the order port, short and long frames, every order position, both
  // clock offsets, and settle events at the latest and earlier
  task automatic settle_fec_release_test();
    real ppm[2];
    int lengths[3];
    int templates[3];
    logic [31:0] value;
    ppm = '{1.0e-4, -1.0e-4};
    lengths = '{64, 333, 1500};
    templates = '{84, 101, 128};
    commit_model = 1'b1;
    for (int tx = 0; tx < 3; tx++) begin
      new_template(0, templates[tx]);
      foreach (lengths[k]) begin
        for (int position = 0; position < 5; position++) begin
          foreach (ppm[i]) begin
            release_case_fec(tx != 0, tx == 2, lengths[k], position, 1'b1, ppm[i], 1'b1, 1'b0);
            release_case_fec(tx != 0, tx == 2, lengths[k], position, 1'b1, ppm[i], 1'b0, 1'b0);
          end
        end
      end
      for (int position = 0; position < 4; position++) begin
        release_case_fec(tx != 0, tx == 2, 1500, position, 1'b0, 1.0e-4, 1'b1, 1'b1);
        release_case_fec(tx != 0, tx == 2, 64 + 40 * position, position, 1'b0, -1.0e-4, 1'b0,
                         1'b1);
      end
    end
    $display(
        "fec feed cases %0d, timed by the rule %0d, by the settle %0d, longest release delay %0d cycles, cancelled in flight %0d, ranges returned %0d",
        fec_feed_checked, fec_feed_timed, fec_feed_untimed, release_delay_max, bad_in_flight,
        returned_checked);
    for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
      csr_read(port_addr(8'(NUM_FEED_PORTS + o), ORD_PORT_PENDING_ABORTS), value);
      if (value != 0 || pending_expected[NUM_FEED_PORTS+o] != 0)
        fail($sformatf("order port %0d PENDING_ABORTS %0d, model %0d", o, value,
                       pending_expected[NUM_FEED_PORTS+o]));
    end
    if (fec_feed_timed == 0 || fec_feed_untimed == 0 || bad_in_flight == 0)
      fail("a case of the fec release was not seen");
  endtask

  // directed cases of the start rule and the trigger state

  function automatic trigger_c new_trigger(int port, bit good, longint due, bit listed = 1'b1);
    trigger_c t;
    t = new();
    t.port = port;
    t.frame = next_frame_id[port];
    next_frame_id[port] = (next_frame_id[port] + 1) & 32'hffff;
    t.good = good;
    t.due = due;
    if (listed) triggers[port].push_back(t);
    trigger_by_id[port][t.frame] = t;
    return t;
  endfunction

  task automatic wait_sent(order_c o);
    int waited;
    waited = 0;
    while (o.start < 0 && !o.dropped && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    wait_logged(o);
  endtask

  function automatic bit starts_early(longint start, longint previous_end);
    return start >= 0 && start < previous_end;
  endfunction

  int early_order_behind_host;
  int early_order_behind_order;
  int early_host_pairs         [2];
  int waited_behind_pending;

  task automatic pipeline_test();
    int port;
    int other;
    port  = NUM_FEED_PORTS;
    other = NUM_ORDER_PORTS;
    for (int round = 0; round < 12; round++) begin
      host_c h;
      order_c first;
      order_c same;
      order_c next;
      trigger_c t;

      // an immediate order that arrives while a 256-byte host frame is being sent
      wait_idle();
      h = make_host(port, round % 2 == 1, 0, 256);
      queue_host(h, 1'b1);
      while (!(u_tx.beat[port].valid && u_tx.beat[port].first)) @(posedge clk);
      repeat ($urandom_range(0, 12)) @(posedge clk);
      t = new_trigger(1, 1'b1, cycle);
      first = new_order(0, 1'b0, 1, t.frame);
      directed.push_back(first);
      wait_sent(first);
      if (first.start != (port_25g[port] ? h.last_taken : h.end_cycle) + 1 &&
          first.arrival <= (port_25g[port] ? h.last_taken : h.end_cycle))
        fail($sformatf(
             "order %0d started in %0d behind host frame %0d whose last beat went in %0d",
             first.id,
             first.start,
             h.id,
             h.last_taken
             ));
      if (starts_early(first.start, h.end_cycle)) early_order_behind_host++;

      // an order whose trigger state is good in its start cycle, then an order of its own
      // session and one of another session
      wait_idle();
      // a trigger whose state came good from risk gets no verdict here
      t = new_trigger(1, 1'b1, cycle, round % 2 == 0);
      if (round % 2 == 0) while (!t.done) @(posedge clk);
      first = new_order(0, 1'b0, 1, t.frame);
      if (round % 2 == 1) first.vstate_in = VSTATE_GOOD;
      same = new_order(0, round % 4 >= 2, 1, t.frame);
      if (round % 2 == 1) same.vstate_in = VSTATE_GOOD;
      next = new_order(other, 1'b0, 1, t.frame);
      if (round % 2 == 1) next.vstate_in = VSTATE_GOOD;
      directed.push_back(first);
      directed.push_back(same);
      directed.push_back(next);
      wait_sent(first);
      wait_sent(same);
      wait_sent(next);
      if (first.abortable_start)
        fail($sformatf("order %0d with a good trigger state was abortable", first.id));
      if (!same.abortable && same.start != (port_25g[port] ? first.last_taken : first.end_cycle) + 1)
        fail($sformatf(
             "order %0d started in %0d behind order %0d whose last beat went in %0d",
             same.id,
             same.start,
             first.id,
             first.last_taken
             ));
      if (starts_early(same.start, first.end_cycle)) early_order_behind_order++;
      collect_frames();
      if (next.start != port_free_from(port, same.start + 1))
        fail($sformatf(
             "order %0d of another session started in %0d, expected %0d (order %0d started %0d last beat %0d end %0d, order %0d end %0d)",
             next.id,
             next.start,
             port_free_from(
                 port, same.start + 1
             ),
             same.id,
             same.start,
             same.last_taken,
             same.end_cycle,
             first.id,
             first.end_cycle
             ));

      // an immediate order whose trigger verdict is still open holds back the next frame of
      // the port until its end_commit, and a bad verdict returns its range to the next frame
      // of its session
      wait_idle();
      t = new_trigger(1, round % 3 != 0, cycle + 6 + $urandom_range(0, 4));
      first = new_order(0, 1'b0, 1, t.frame);
      next = new_order(other, 1'b0, 1, t.frame);
      same = new_order(0, 1'b0, 1, t.frame);
      directed.push_back(first);
      directed.push_back(next);
      directed.push_back(same);
      wait_sent(first);
      wait_sent(next);
      wait_sent(same);
      if (!first.abortable_start)
        fail($sformatf("order %0d with an open verdict was not abortable", first.id));
      if (next.start <= first.end_cycle)
        fail($sformatf(
             "order %0d started in %0d before order %0d with an open verdict ended in %0d",
             next.id,
             next.start,
             first.id,
             first.end_cycle
             ));
      else waited_behind_pending++;
      if (first.aborted && same.seq != first.seq)
        fail($sformatf(
             "order %0d took sequence %h, aborted order %0d had %h",
             same.id,
             same.seq,
             first.id,
             first.seq
             ));

      // host frames back to back, session and raw, on an order port and on a feed port
      wait_idle();
      for (int k = 0; k < 6; k++) begin
        host_c hk;
        hk = make_host(
            (round % 3 == 2) ? 0 : port,
            (round % 3 != 2) && k % 2 == 1,
            0,
            (k % 3 == 0) ? 256 : (k % 3 == 1) ? 60 : $urandom_range(
                54, 256)
        );
        queue_host(hk, 1'b1);
      end
      while (host_pending() != 0 || txi_data.size() != 0) @(posedge clk);
      repeat (100) @(posedge clk);
    end

    // consecutive host frames of one port
    for (int i = 1; i < host_frames.size(); i++) begin
      host_c a;
      host_c b;
      a = host_frames[i-1];
      b = host_frames[i];
      if (a.port != b.port || a.start < 0 || b.start < 0) continue;
      if (starts_early(b.start, a.end_cycle)) early_host_pairs[b.session_mode]++;
    end
    $display(
        "started before the previous end_commit: order behind host %0d, order behind order %0d, raw host %0d, session host %0d; waited behind an open verdict %0d",
        early_order_behind_host, early_order_behind_order, early_host_pairs[0],
        early_host_pairs[1], waited_behind_pending);
    if (port_25g[NUM_FEED_PORTS] && (early_order_behind_host == 0 || early_order_behind_order == 0 ||
        early_host_pairs[0] == 0 || early_host_pairs[1] == 0 || waited_behind_pending == 0))
      fail("a case of the start rule was not seen");
    if (!port_25g[NUM_FEED_PORTS] && (early_order_behind_host != 0 || early_order_behind_order != 0 ||
        early_host_pairs[0] != 0 || early_host_pairs[1] != 0 || waited_behind_pending == 0))
      fail("a frame started before the previous end_commit at 10G, or no order waited behind an open verdict");
  endtask

  // an order takes the verdict of its trigger frame whether it was broadcast before its queue
  // write, in the same cycle or later, and however many verdicts of its port pass meanwhile
  int stamped_checked;
  int updated_checked;

  task automatic verdicts_test();
    for (int round = 0; round < 4; round++) begin
      for (int offset = -6; offset <= 24; offset++) begin
        trigger_c t;
        order_c o;
        bit good;
        int fport;
        wait_idle();
        good  = (offset + round) % 3 != 0;
        fport = $urandom_range(0, NUM_FEED_PORTS - 1);
        // the directed order is driven in the cycle after it is queued, the verdict in the
        // cycle after its due cycle is reached
        if (offset >= 0) begin
          t = new_trigger(fport, good, cycle + 1);
          repeat (offset) @(posedge clk);
          o = new_order((round % 2) * NUM_ORDER_PORTS, round >= 2, fport, t.frame);
          directed.push_back(o);
        end else begin
          o = new_order((round % 2) * NUM_ORDER_PORTS, round >= 2, fport, next_frame_id[fport]);
          directed.push_back(o);
          t = new_trigger(fport, good, cycle + 1 - offset);
        end
        wait_sent(o);
        if (t.verdict_cycle - o.arrival != -offset)
          fail(
              $sformatf(
              "verdict %0d cycles after the order, wanted %0d", t.verdict_cycle - o.arrival, -offset
              ));
        if (o.abortable && good) begin
          longint expected;
          expected = ((t.verdict_cycle > o.arrival) ? t.verdict_cycle : o.arrival) + 2;
          if (o.start != expected)
            fail($sformatf(
                 "abortable order %0d started in %0d, expected %0d (arrival %0d, verdict %0d)",
                 o.id,
                 o.start,
                 expected,
                 o.arrival,
                 t.verdict_cycle
                 ));
        end
        if (o.abortable && !good && o.sent)
          fail($sformatf("abortable order %0d on a bad trigger was sent", o.id));
        if (!o.abortable && !good && t.verdict_cycle <= o.arrival && !o.aborted)
          fail($sformatf("immediate order %0d on a known bad trigger was not aborted", o.id));
        if (offset >= 0) stamped_checked++;
        else updated_checked++;
      end
    end

    // more than 64 verdicts of the trigger port pass while orders wait for theirs
    for (int round = 0; round < 4; round++) begin
      trigger_c t;
      order_c immediate;
      order_c abortable;
      order_c behind;
      bit good;
      wait_idle();
      good = round != 1;
      t = new_trigger(1, good, cycle, 1'b0);
      immediate = new_order(0, 1'b0, 1, t.frame);
      abortable = new_order(NUM_ORDER_PORTS, 1'b1, 1, t.frame);
      behind = new_order(NUM_ORDER_PORTS, 1'b0, 1, t.frame);
      directed.push_back(immediate);
      directed.push_back(abortable);
      directed.push_back(behind);
      repeat (10) @(posedge clk);
      for (int k = 0; k < 70 + 30 * round; k++) void'(new_trigger(1, k % 5 != 0, cycle + 1));
      while (triggers[1][$].done == 0) @(posedge clk);
      repeat (round * 200) @(posedge clk);
      if (immediate.logged || abortable.logged || behind.logged)
        fail("an order was logged before the verdict of its trigger frame");
      t.due = cycle + 1;
      triggers[1].push_back(t);
      wait_sent(immediate);
      wait_sent(abortable);
      wait_sent(behind);
      if (immediate.aborted) fail($sformatf("order %0d aborted on an old trigger", immediate.id));
      if (good && (!abortable.sent || abortable.aborted))
        fail($sformatf("abortable order %0d on an old good trigger was not sent", abortable.id));
      if (!good && !abortable.dropped)
        fail($sformatf("abortable order %0d on an old bad trigger was not dropped", abortable.id));
      if (!behind.sent) fail($sformatf("order %0d was not sent", behind.id));
      updated_checked++;
    end
    $display("orders stamped at the queue write %0d, updated later %0d", stamped_checked,
             updated_checked);
  endtask

  int release_checked;
  int bad_in_flight;
  int returned_checked;
  longint release_delay_max;

  task automatic release_test();
    real ppm[2];
    int lengths[2];
    ppm = '{1.0e-4, -1.0e-4};
    lengths = '{64, 1500};
    commit_model = 1'b1;
    for (int rx = 0; rx < (HAS_25G ? 2 : 1); rx++) begin
      for (int tx = 0; tx < (HAS_25G ? 2 : 1); tx++) begin
        // alternate between a template whose last FCS byte ends a data block (84 bytes, so an
        // empty terminate block follows) and one whose last FCS byte is in the terminate block
        new_template(0, (2 * rx + tx) % 2 == 0 ? 84 : 101);
        foreach (lengths[k]) begin
          for (int position = 0; position < 4; position++) begin
            foreach (ppm[i]) release_case(1'(rx), 1'(tx), lengths[k], position, 1'b1, ppm[i], 1'b0);
          end
        end
      end
    end
    $display("release cases %0d, longest release delay %0d cycles", release_checked,
             release_delay_max);
  endtask

  // rs-fec order port, every remainder of the last fcs block number over four, and lengths whose
  // least wait differs from the one without fec
  task automatic release_fec_test();
    real ppm[2];
    int lengths[2];
    int templates[6];
    logic [31:0] value;
    ppm = '{1.0e-4, -1.0e-4};
    lengths = '{64, 1500};
    templates = '{84, 92, 96, 101, 117, 128};
    commit_model = 1'b1;
    for (int rx = 0; rx < 2; rx++) begin
      foreach (templates[m]) begin
        new_template(0, templates[m]);
        foreach (lengths[k]) begin
          for (int position = 0; position < 4; position++) begin
            foreach (ppm[i])
            release_case(1'(rx), 1'b1, lengths[k], position, 1'b1, ppm[i], 1'b0, 1'b1);
          end
        end
      end
    end
    $display("fec release cases %0d, longest release delay %0d cycles", release_checked,
             release_delay_max);
    for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
      csr_read(port_addr(8'(NUM_FEED_PORTS + o), ORD_PORT_PENDING_ABORTS), value);
      if (value != 0 || pending_expected[NUM_FEED_PORTS+o] != 0)
        fail($sformatf("order port %0d PENDING_ABORTS %0d, model %0d", o, value,
                       pending_expected[NUM_FEED_PORTS+o]));
    end
  endtask

  task automatic release_fec_abort_test();
    commit_model = 1'b1;
    for (int rx = 0; rx < 2; rx++) begin
      new_template(0, rx == 0 ? 84 : 101);
      for (int position = 0; position < 3; position++) begin
        release_case(1'(rx), 1'b1, 1500, position, 1'b0, 1.0e-4, 1'b1, 1'b1);
        release_case(1'(rx), 1'b1, 64, position, 1'b0, -1.0e-4, 1'b1, 1'b1);
      end
    end
    $display("fec bad triggers %0d, aborted in flight %0d, ranges returned to the next order %0d",
             release_checked, bad_in_flight, returned_checked);
    if (bad_in_flight == 0 || returned_checked == 0)
      fail("no abortable order was aborted in flight with an order behind it");
  endtask

  task automatic release_abort_test();
    commit_model = 1'b1;
    for (int rx = 0; rx < (HAS_25G ? 2 : 1); rx++) begin
      for (int tx = 0; tx < (HAS_25G ? 2 : 1); tx++) begin
        new_template(0, (2 * rx + tx) % 2 == 0 ? 84 : 101);
        for (int position = 0; position < 3; position++) begin
          release_case(1'(rx), 1'(tx), 1500, position, 1'b0, 1.0e-4, 1'b1);
          release_case(1'(rx), 1'(tx), 64, position, 1'b0, -1.0e-4, 1'b1);
        end
      end
    end
    $display("bad triggers %0d, aborted in flight %0d, ranges returned to the next order %0d",
             release_checked, bad_in_flight, returned_checked);
    if (bad_in_flight == 0 || returned_checked == 0)
      fail("no abortable order was aborted in flight with an order behind it");
  endtask

  // an abortable order waits on a long trigger frame while orders of its own session queue
  // behind it in immediate mode, and another session of the port sends at once
  task automatic release_mode_test();
    trigger_c t;
    order_c waiting;
    order_c behind;
    order_c other;
    int other_session;
    commit_model  = 1'b1;
    other_session = (NUM_ORDER_PORTS > 1) ? 2 : 1;
    for (int k = 0; k < 4; k++) begin
      bit good;
      good = k % 2 == 0;
      wait_idle();
      t = rx_frame_start(1500, good, 1.0e-4);
      while (!rx_history[0].exists(cycle) || rx_history[0][cycle] < 100) @(posedge clk);
      waiting = new_order(0, 1'b1, 0, t.frame);
      waiting.timed = 1'b1;
      directed.push_back(waiting);
      repeat (3) @(posedge clk);
      behind = new_order(0, 1'b0, 0, t.frame);
      directed.push_back(behind);
      repeat (5) @(posedge clk);
      other = new_order(other_session, 1'b0, 0, t.frame);
      directed.push_back(other);
      wait_logged(waiting);
      wait_logged(behind);
      wait_logged(other);
      rx_active[0] = 1'b0;
      if (other.start != other.arrival)
        fail($sformatf(
             "immediate order %0d of session %0d waited %0d cycles behind an abortable order",
             other.id,
             other_session,
             other.start - other.arrival
             ));
      if (!behind.sent) fail($sformatf("immediate order %0d was not sent", behind.id));
      if (good && !(waiting.sent && behind.start > waiting.start))
        fail($sformatf("order %0d did not follow abortable order %0d", behind.id, waiting.id));
      if (!good && waiting.sent && !waiting.aborted)
        fail($sformatf("abortable order %0d on a bad trigger was sent whole", waiting.id));
    end
  endtask

  // A good trigger frame carries a trailer after its IPv4 datagram, so its verdict comes long
  // after the aim of the release rule and the abortable order is aborted for its pending state.
  // While it waits, an order and a session host frame of its session queue behind it and an
  // order of another session of the port arrives. A good verdict sends the order again whole
  // with its range, a bad one drops it and gives its range to the next frame of the session.
  int resend_cases;
  int resend_sent;
  int resend_dropped;
  int resend_pending  [NUM_PORTS];

  // a kept order goes again once its trigger is good and is dropped once it is bad, and the
  // next order of its session follows with the right sequence number
  task automatic check_kept(input order_c o, input order_c same, input bit good, input int port,
                            input int verdict, inout int sent, inout int dropped);
    if (good) begin
      if (!o.resent || o.aborted)
        fail($sformatf("order %0d on a good trigger was not sent again whole", o.id));
      else begin
        sent++;
        if (o.start != port_free_from(port, verdict + 2))
          fail($sformatf("order %0d sent again in %0d, expected %0d (verdict %0d)", o.id, o.start,
                         port_free_from(port, verdict + 2), verdict));
      end
      if (!same.sent || same.start <= o.start || same.seq != o.seq + o.bytes)
        fail($sformatf("order %0d started in %0d with sequence %h behind order %0d sent again in %0d with %h",
                       same.id, same.start, same.seq, o.id, o.start, o.seq));
    end else begin
      if (!o.aborted || o.resent)
        fail($sformatf("order %0d on a bad trigger was not dropped (sent again %0d)", o.id,
                       o.resent));
      else dropped++;
      if (!same.sent || same.start < verdict + 3 || same.seq != o.seq)
        fail($sformatf("order %0d started in %0d with sequence %h after the drop of order %0d with %h (verdict %0d)",
                       same.id, same.start, same.seq, o.id, o.seq, verdict));
    end
  endtask

  task automatic resend_case(bit rx_25g, bit tx_25g, bit good, int session, bit from_fec = 1'b0);
    trigger_c t;
    trigger_c behind_trigger;
    order_c o;
    order_c same;
    order_c other;
    host_c h;
    int other_session;
    int port;
    int trailer;
    int waited;
    longint verdict;
    wait_idle();
    other_session = session + NUM_ORDER_PORTS;
    port = NUM_FEED_PORTS + sessions[session].order_port;
    if (from_fec && !port_fec[0]) set_fec(0);
    else if (!from_fec && (port_25g[0] != rx_25g || port_fec[0])) set_rate(0, rx_25g);
    if (port_25g[port] != tx_25g || port_fec[port]) set_rate(port, tx_25g);
    repeat (4) @(posedge clk);
    good_trigger(behind_trigger);

    // about 100 cycles of line time after the end of the IPv4 datagram, which on an rs-fec port
    // puts the terminate at least one codeword after the one the release aims at
    trailer = rx_25g ? 1000 : 400;
    if (from_fec) begin
      longint verdict_due;
      longint settle_due;
      fec_frame(204 + trailer, 0.0, 0, 1'b1, verdict_due, settle_due);
      t = new();
      t.port = 0;
      t.frame = next_frame_id[0];
      next_frame_id[0] = (next_frame_id[0] + 1) & 32'hffff;
      t.good = good;
      t.waiting = 1'b1;
      t.due = verdict_due;
      t.settle_at = settle_due;
      rx_fec[0] = 1'b1;
      rx_active[0] = 1'b1;
      rx_length[0] = 204 + trailer;
      rx_end_ofs[0] = 200;
      rx_frame[0] = t.frame;
      rx_end_sent[0] = 1'b0;
      rx_history[0].delete();
      triggers[0].push_back(t);
      trigger_by_id[0][t.frame] = t;
    end else begin
      t = rx_frame_start(204 + trailer, good, 0.0, trailer);
    end
    while (!rx_history[0].exists(cycle) || rx_history[0][cycle] < 100) @(posedge clk);
    o = new_order(session, 1'b1, 0, t.frame);
    o.timed = 1'b1;
    directed.push_back(o);

    // the host frame is queued once the order has started, so it cannot go ahead of it
    waited = 0;
    while (!(u_tx.beat[port].valid && u_tx.beat[port].first) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    h = make_host(port, 1'b1, session, 90);
    queue_host(h, 1'b1);
    waited = 0;
    while (!o.waiting && !o.aborted && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!o.waiting) fail($sformatf("order %0d was not aborted for its pending trigger state", o.id));
    same = new_order(session, 1'b0, 1, behind_trigger.frame);
    directed.push_back(same);
    @(posedge clk);
    other = new_order(other_session, 1'b0, 1, behind_trigger.frame);
    directed.push_back(other);
    wait_logged(o);
    wait_logged(same);
    wait_logged(other);
    waited = 0;
    while (h.end_cycle < 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    rx_active[0] = 1'b0;
    rx_fec[0] = 1'b0;
    collect_frames();
    resend_cases++;
    resend_pending[port]++;
    verdict = t.verdict_cycle;

    // the other session is not held, and the verdict came after the frame had ended
    if (other.start != other.arrival || other.start >= verdict)
      fail($sformatf("order %0d of session %0d arrived in %0d and started in %0d (verdict %0d)",
                     other.id, other_session, other.arrival, other.start, verdict));
    if ((o.resent ? o.first_end : o.end_cycle) >= verdict)
      fail($sformatf("order %0d ended in %0d, not before its verdict in %0d", o.id,
                     o.resent ? o.first_end : o.end_cycle, verdict));
    check_kept(o, same, good, port, verdict, resend_sent, resend_dropped);
    if (h.start <= same.start || h.start <= verdict)
      fail($sformatf("host frame %0d of session %0d started in %0d, order %0d in %0d, verdict %0d",
                     h.id, session, h.start, same.id, same.start, verdict));
  endtask

  task automatic resend_test();
    logic [31:0] value;
    commit_model = 1'b1;
    for (int rx = 0; rx < (HAS_25G ? 2 : 1); rx++) begin
      for (int tx = 0; tx < (HAS_25G ? 2 : 1); tx++) begin
        for (int k = 0; k < 2 * NUM_ORDER_PORTS; k++) begin
          new_template(k % NUM_ORDER_PORTS, (k + rx + tx) % 2 == 0 ? 84 : 101);
          resend_case(1'(rx), 1'(tx), k / NUM_ORDER_PORTS == 0, k % NUM_ORDER_PORTS);
        end
      end
    end
    // triggers from an rs-fec feed port, settled good or cancelled
    for (int tx = 0; tx < (HAS_25G ? 2 : 0); tx++) begin
      for (int k = 0; k < 2 * NUM_ORDER_PORTS; k++) begin
        new_template(k % NUM_ORDER_PORTS, (k + tx) % 2 == 0 ? 84 : 101);
        resend_case(1'b1, 1'(tx), k / NUM_ORDER_PORTS == 0, k % NUM_ORDER_PORTS, 1'b1);
      end
    end
    $display("pending aborts %0d, sent again %0d, dropped %0d", resend_cases, resend_sent,
             resend_dropped);
    for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++) begin
      csr_read(port_addr(8'(p), ORD_PORT_PENDING_ABORTS), value);
      if (value != 32'(resend_pending[p]))
        fail($sformatf("port %0d PENDING_ABORTS %0d after %0d cases", p, value, resend_pending[p]));
    end
    if (resend_sent == 0 || resend_dropped == 0) fail("a case of the resend was not seen");
  endtask

  // waits up to a limit for the frame of an order to pass end_commit
  task automatic wait_ended(order_c o, int limit);
    int waited;
    waited = 0;
    while (!(o.start >= 0 && o.end_cycle > o.start) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // the records of a case left the log in the given order, each with the given status
  function automatic void check_log_order(order_c list[$], int from, int status[$]);
    if (logged_ids.size() - from != list.size())
      fail($sformatf("%0d records logged in the case, expected %0d", logged_ids.size() - from,
                     list.size()));
    foreach (list[i]) begin
      if (from + i >= logged_ids.size()) break;
      if (logged_ids[from+i] != list[i].id)
        fail($sformatf("record %0d of the case is of order %0d, expected order %0d", i,
                       logged_ids[from+i], list[i].id));
      if (list[i].log_status != status[i])
        fail($sformatf("order %0d status %0d expected %0d", list[i].id, list[i].log_status,
                       status[i]));
    end
  endfunction

  // One immediate session starts orders one after another at its idle port, each as the one
  // before has passed end_commit, while every trigger verdict is held back. Risk's log room allows
  // LOG_ORDERS of them. Each must start as many cycles after its arrival as the first. The
  // verdicts then come in a shuffled order, some good and some bad, and the records must leave
  // in start order with the status of each verdict.
  int pending_checked;

  task automatic pending_starts_case(bit tx_25g, int session, int count);
    trigger_c held[$];
    order_c   list[$];
    int       status[$];
    int       port;
    int       fport;
    int       from;
    longint   delay;
    wait_idle();
    port = NUM_FEED_PORTS + sessions[session].order_port;
    if (port_25g[port] != tx_25g || port_fec[port]) set_rate(port, tx_25g);
    repeat (4) @(posedge clk);
    from  = logged_ids.size();
    fport = $urandom_range(0, NUM_FEED_PORTS - 1);
    for (int k = 0; k < count; k++) begin
      trigger_c t;
      order_c o;
      t = new_trigger(fport, k % 3 != 1, cycle, 1'b0);
      held.push_back(t);
      o = new_order(session, 1'b0, fport, t.frame);
      directed.push_back(o);
      list.push_back(o);
      wait_ended(o, 400);
      // an order left waiting would fill the session queue behind it
      if (o.start < 0) begin
        fail($sformatf("order %0d, number %0d of %0d, arrived in %0d and did not start", o.id,
                       k + 1, count, o.arrival));
        break;
      end
      repeat ($urandom_range(1, 8)) @(posedge clk);
    end
    if (logged_ids.size() != from) fail("an order was logged before its trigger verdict");

    held.shuffle();
    foreach (held[i]) begin
      held[i].due = cycle + 1;
      triggers[fport].push_back(held[i]);
    end
    foreach (list[i]) wait_logged(list[i]);

    delay = list[0].start - list[0].arrival;
    foreach (list[i]) begin
      trigger_c t;
      t = trigger_by_id[fport][list[i].trig_frame];
      if (list[i].start - list[i].arrival != delay)
        fail($sformatf(
             "order %0d, number %0d, arrived in %0d and started in %0d, %0d cycles later; the first started after %0d",
             list[i].id, i + 1, list[i].arrival, list[i].start, list[i].start - list[i].arrival,
             delay));
      if (list[i].start >= 0 && t.verdict_cycle <= list[i].start)
        fail($sformatf("the verdict of order %0d came in %0d, before its start in %0d",
                       list[i].id, t.verdict_cycle, list[i].start));
      status.push_back(t.good ? TXS_SENT : TXS_UNCONFIRMED);
    end
    check_log_order(list, from, status);
    pending_checked += list.size();
  endtask

  task automatic pending_starts_test();
    commit_model = 1'b1;
    for (int tx = 0; tx < (HAS_25G ? 2 : 1); tx++) begin
      for (int round = 0; round < 4; round++) begin
        int session;
        session = (2 * tx + round) % NUM_SESSIONS;
        if (round == 0) new_template(session, 86);
        pending_starts_case(HAS_25G && tx == 0, session, (round % 2 == 0) ? LOG_ORDERS : 12);
      end
    end
    $display("orders started with their trigger verdicts open %0d", pending_checked);
  endtask

  // An abortable order aborted for its pending trigger state keeps its hold entry, while another
  // session of its port starts orders with good states, as many as risk's log room leaves with
  // one order of the held session queued behind. None of them may wait. The verdict then sends
  // the kept order again whole ahead of the queued one, or drops it, and the records leave in
  // start order.
  int others_checked;
  int others_sent;
  int others_dropped;
  int others_pending[NUM_PORTS];

  task automatic resend_others_case(bit rx_25g, bit tx_25g, bit good, int session);
    trigger_c t;
    trigger_c behind_trigger;
    order_c   o;
    order_c   same;
    order_c   list[$];
    int       status[$];
    int       other_session;
    int       port;
    int       trailer;
    int       from;
    int       waited;
    longint   verdict;
    longint   delay;
    wait_idle();
    other_session = session + NUM_ORDER_PORTS;
    port = NUM_FEED_PORTS + sessions[session].order_port;
    if (port_25g[0] != rx_25g || port_fec[0]) set_rate(0, rx_25g);
    if (port_25g[port] != tx_25g || port_fec[port]) set_rate(port, tx_25g);
    repeat (4) @(posedge clk);
    good_trigger(behind_trigger);
    from = logged_ids.size();

    // the verdict is held back until it is given below, as a longer trailer would hold it
    trailer = rx_25g ? 1000 : 400;
    t = rx_frame_start(204 + trailer, good, 0.0, trailer);
    t.due = cycle + WATCHDOG;
    while (!rx_history[0].exists(cycle) || rx_history[0][cycle] < 100) @(posedge clk);
    o = new_order(session, 1'b1, 0, t.frame);
    o.timed = 1'b1;
    directed.push_back(o);
    list.push_back(o);
    status.push_back(good ? TXS_SENT : TXS_ABORTED);
    waited = 0;
    while (!o.waiting && !o.aborted && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!o.waiting) fail($sformatf("order %0d was not aborted for its pending trigger state", o.id));

    for (int k = 0; k < LOG_ORDERS - 2; k++) begin
      order_c x;
      x = new_order(other_session, 1'b0, 1, behind_trigger.frame);
      x.vstate_in = VSTATE_GOOD;
      directed.push_back(x);
      list.push_back(x);
      status.push_back(TXS_SENT);
      wait_ended(x, 400);
      if (x.start < 0) begin
        fail($sformatf("order %0d, number %0d of session %0d, arrived in %0d and did not start",
                       x.id, k + 1, other_session, x.arrival));
        break;
      end
      repeat ($urandom_range(1, 8)) @(posedge clk);
    end
    if (!o.waiting) fail($sformatf("order %0d no longer waited before its verdict", o.id));

    same = new_order(session, 1'b0, 1, behind_trigger.frame);
    directed.push_back(same);
    list.push_back(same);
    status.push_back(TXS_SENT);
    repeat (20) @(posedge clk);
    t.due = cycle + 1;
    foreach (list[i]) wait_logged(list[i]);
    rx_active[0] = 1'b0;
    collect_frames();
    others_checked++;
    others_pending[port]++;
    verdict = t.verdict_cycle;

    delay = list[1].start - list[1].arrival;
    for (int i = 1; i + 1 < list.size(); i++) begin
      order_c x;
      x = list[i];
      if (x.start - x.arrival != delay || x.start != port_free_from(port, x.arrival) ||
          x.start >= verdict)
        fail($sformatf(
             "order %0d, number %0d of session %0d, arrived in %0d and started in %0d, expected %0d and %0d cycles after arrival as the first (verdict %0d)",
             x.id, i, other_session, x.arrival, x.start, port_free_from(port, x.arrival),
             delay, verdict));
    end
    check_kept(o, same, good, port, verdict, others_sent, others_dropped);
    check_log_order(list, from, status);
  endtask

  task automatic resend_others_test();
    logic [31:0] value;
    commit_model = 1'b1;
    for (int rx = 0; rx < (HAS_25G ? 2 : 1); rx++) begin
      for (int tx = 0; tx < (HAS_25G ? 2 : 1); tx++) begin
        for (int k = 0; k < 2 * NUM_ORDER_PORTS; k++) begin
          new_template(k % NUM_ORDER_PORTS, (k + rx + tx) % 2 == 0 ? 84 : 101);
          resend_others_case(1'(rx), 1'(tx), k / NUM_ORDER_PORTS == 0, k % NUM_ORDER_PORTS);
        end
      end
    end
    $display("kept orders with other orders started %0d, sent again %0d, dropped %0d",
             others_checked, others_sent, others_dropped);
    for (int p = NUM_FEED_PORTS; p < NUM_PORTS; p++) begin
      csr_read(port_addr(8'(p), ORD_PORT_PENDING_ABORTS), value);
      if (value != 32'(others_pending[p]))
        fail($sformatf("port %0d PENDING_ABORTS %0d after %0d cases", p, value, others_pending[p]));
    end
    if (others_sent == 0 || others_dropped == 0) fail("a case of the kept order was not seen");
  endtask

  // stimulus

  task automatic configure();
    quiet = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_25g[p]) set_rate(p, 1'b1);
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      session_c ss;
      ss = sessions[s];
      ss.enable = 1'b1;
      ss.order_port = s % NUM_ORDER_PORTS;
      ss.local_ip = 32'h0a00_0001 + s;
      ss.remote_ip = 32'h0a00_0101 + s;
      ss.local_port = 40000 + s;
      ss.remote_port = 9000 + s;
      ss.wscale = $urandom_range(0, 7);
      ss.snd_nxt = $urandom;
      ss.snd_una = ss.snd_nxt;
      ss.peer_wnd = 65535;
      ss.ipid = $urandom_range(0, 65535);
      ss.down = 1'b0;
      ss.active = 0;
      write_session(s);
      set_ack(s, $urandom);
      set_window(s, $urandom);
      make_template(s, 1);
      write_template(s, 1);
      commit_template(s, 1);
      ss.active  = 1;
      ss.tmpl[0] = {};
    end
    quiet = 1'b0;
  endtask

  task automatic send_segment(int session, bit [7:0] flags, int unsigned ack, int window, bit good);
    session_c ss;
    ss = sessions[session];
    segment.valid = 1'b1;
    segment.port = 3'(NUM_FEED_PORTS + ss.order_port);
    segment.frame_id = 16'($urandom);
    segment.ip_src = ss.remote_ip;
    segment.ip_dst = ss.local_ip;
    segment.sport = 16'(ss.remote_port);
    segment.dport = 16'(ss.local_port);
    segment.seq = $urandom;
    segment.ack = ack;
    segment.window = 16'(window);
    segment.flags = flags;
    segment.payload_len = '0;
    segment_port = NUM_FEED_PORTS + ss.order_port;
    segment_good = good;

    // the verdict of a short frame at 25G can come one cycle ahead of its TCP fields
    segment_tcp_due = cycle + 3;
    segment_verdict_due = segment_tcp_due - 1 + longint'($urandom_range(4));
    // a waiting good verdict, settled within a few cycles (cancelled for a bad frame), and now
    // and then a range that starts at a frame without a segment
    segment_waiting = wait_acks;
    segment_settle_due = wait_acks ? segment_verdict_due + 1 + longint'($urandom_range(5)) : -1;
    segment_first_id = segment.frame_id;
    if (wait_acks && $urandom_range(0, 1)) segment_first_id -= 16'($urandom_range(1, 3));
    repeat (wait_acks ? 18 : 12) @(posedge clk);
  endtask

  // Segments of one order port back to back, each with a waiting good verdict or now and then
  // a final bad one, and one settle event for all of them. They must be applied in frame order,
  // or not at all when the settle event cancels them.
  dzh_tcp_rx_t  burst_tcp     [longint];
  dzh_verdict_t burst_verdict [longint];
  dzh_settle_t  burst_settle  [longint];
  int           burst_port;
  int           bursts_applied;
  int           bursts_cancelled;

  task automatic ack_burst(int session, int count);
    session_c ss;
    logic [15:0] first_id;
    longint at;
    longint last_verdict;
    bit cancel;
    bit bad[$];
    int unsigned acks[$];
    int windows[$];
    ss = sessions[session];
    burst_port = NUM_FEED_PORTS + ss.order_port;
    first_id = 16'($urandom);
    cancel = $urandom_range(0, 3) == 0;
    at = cycle + 3;
    last_verdict = at;
    for (int k = 0; k < count; k++) begin
      dzh_tcp_rx_t seg;
      int unsigned outstanding;
      outstanding = ss.snd_nxt - ss.snd_una;
      seg = '0;
      seg.valid = 1'b1;
      seg.port = 3'(burst_port);
      seg.frame_id = first_id + 16'(k);
      seg.ip_src = ss.remote_ip;
      seg.ip_dst = ss.local_ip;
      seg.sport = 16'(ss.remote_port);
      seg.dport = 16'(ss.local_port);
      seg.seq = $urandom;
      seg.ack = ss.snd_una + ((outstanding == 0) ? 0 : outstanding * (k + 1) / count);
      seg.window = 16'($urandom);
      seg.flags = 8'h10;
      bad.push_back(k != 0 && $urandom_range(0, 4) == 0);
      acks.push_back(seg.ack);
      windows.push_back(int'(seg.window));
      burst_tcp[at] = seg;
      burst_verdict[at+1] = '{
          valid: 1'b1,
          good: !bad[k],
          waiting: !bad[k],
          reason: bad[k] ? VERDICT_FCS : VERDICT_GOOD,
          port: 3'(burst_port),
          frame_id: seg.frame_id,
          length: '0
      };
      last_verdict = at + 1;
      at += $urandom_range(3, 5);
    end
    burst_settle[last_verdict+1+$urandom_range(0, 4)] = '{
        valid: 1'b1,
        cancel: cancel,
        port: 3'(burst_port),
        first_id: first_id,
        last_id: first_id + 16'(count - 1)
    };
    repeat (at - cycle + 16 + count) @(posedge clk);
    if (cancel) begin
      bursts_cancelled++;
    end else begin
      bursts_applied++;
      foreach (acks[k]) begin
        int unsigned acked;
        int unsigned outstanding;
        if (bad[k]) continue;
        acked = acks[k] - ss.snd_una;
        outstanding = ss.snd_nxt - ss.snd_una;
        if (acked != 0 && acked <= outstanding) begin
          ss.snd_una  = acks[k];
          ss.peer_wnd = windows[k] << ss.wscale;
        end
      end
    end
    if (u_risk.sess_tcp[session].snd_una != ss.snd_una)
      fail($sformatf("session %0d snd_una %h expected %h after a settled burst", session,
                     u_risk.sess_tcp[session].snd_una, ss.snd_una));
    if (u_risk.sess_tcp[session].peer_wnd != ss.peer_wnd)
      fail($sformatf("session %0d peer_wnd %h expected %h after a settled burst", session,
                     u_risk.sess_tcp[session].peer_wnd, ss.peer_wnd));
  endtask

  task automatic ack_test();
    for (int k = 0; k < 200; k++) begin
      int s;
      session_c ss;
      int unsigned outstanding;
      int unsigned ack;
      int window;
      bit good;
      bit accept;
      s = $urandom_range(0, NUM_SESSIONS - 1);
      ss = sessions[s];
      outstanding = ss.snd_nxt - ss.snd_una;
      case ($urandom_range(
          0, 3
      ))
        0: ack = ss.snd_una;
        1: ack = ss.snd_nxt + $urandom_range(100000, 1000000);
        default: ack = ss.snd_una + ((outstanding == 0) ? 0 : $urandom_range(1, outstanding));
      endcase
      window = $urandom_range(0, 65535);
      good   = $urandom_range(0, 9) != 0;
      accept = good && ack - ss.snd_una != 0 && ack - ss.snd_una <= outstanding;
      send_segment(s, 8'h10, ack, window, good);
      if (accept) begin
        ss.snd_una  = ack;
        ss.peer_wnd = window << ss.wscale;
      end
      if (u_risk.sess_tcp[s].snd_una != ss.snd_una)
        fail($sformatf(
             "session %0d snd_una %h expected %h", s, u_risk.sess_tcp[s].snd_una, ss.snd_una));
      if (u_risk.sess_tcp[s].peer_wnd != ss.peer_wnd)
        fail($sformatf(
             "session %0d peer_wnd %h expected %h", s, u_risk.sess_tcp[s].peer_wnd, ss.peer_wnd));
    end
    if (wait_acks) begin
      for (int k = 0; k < 40; k++) ack_burst($urandom_range(0, NUM_SESSIONS - 1), $urandom_range(2, 12));
      $display("settled bursts of segments applied %0d, cancelled %0d", bursts_applied,
               bursts_cancelled);
      if (bursts_applied == 0 || bursts_cancelled == 0) fail("a kind of segment burst was not seen");
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      send_segment(s, (s % 2) ? 8'h04 : 8'h11, sessions[s].snd_una, 100, 1'b1);
      if (!u_risk.sess_tcp[s].down) fail($sformatf("session %0d not down after RST/FIN", s));
    end
    if (down_events != NUM_SESSIONS) fail($sformatf("%0d down events", down_events));
  endtask

  task automatic host_traffic();
    for (int k = 0; k < host_count; k++) begin
      host_c h;
      int port;
      int kind;
      while (txi_data.size() > 40) @(posedge clk);
      kind = $urandom_range(0, 9);
      port = $urandom_range(0, NUM_PORTS - 1);
      if (host_turn) begin
        h = turn_host(k % NUM_PORTS);
      end else if (NUM_ORDER_PORTS > 1 && $urandom_range(0, 99) < other_port_rate) begin
        // a session frame that names the other order port asks for its reservation and is
        // refused by risk, so it is never sent
        int s;
        s = $urandom_range(0, NUM_SESSIONS - 1);
        h = make_host(NUM_FEED_PORTS + (1 - sessions[s].order_port), 1'b1, s);
        h.wrong_port = 1'b1;
        wrong_port_frames++;
        queue_host(h, 1'b1);
      end else if (kind < 5 && NUM_ORDER_PORTS > 0) begin
        int s;
        s = $urandom_range(0, NUM_SESSIONS - 1);
        h = make_host(NUM_FEED_PORTS + sessions[s].order_port, 1'b1, s);
        queue_host(h, 1'b1);
      end else if (kind < 9) begin
        h = make_host(port, 1'b0, 0);
        queue_host(h, 1'b1);
      end else begin
        // malformed: a session frame on a feed port, or an oversize raw frame
        if ($urandom_range(0, 1) == 0) begin
          h = make_host(0, 1'b1, 0);
          malformed_events_expected++;
        end else begin
          h = make_host(port, 1'b0, 0);
          for (int i = 0; i < 8; i++) h.frame.push_back(8'hee);
          while (h.frame.size() <= 256) h.frame.push_back(8'hee);
        end
        discards_expected++;
        queue_host(h, 1'b0);
      end
      repeat ($urandom_range(1, host_rate)) @(posedge clk);
    end
  endtask

  // ports in turn, each frame of host_length bytes (random when zero), some of them malformed
  function automatic host_c turn_host(int port);
    host_c h;
    if ($urandom_range(0, 99) < discard_rate) begin
      if (port < NUM_FEED_PORTS) begin
        h = make_host(port, 1'b1, 0, host_length);
        malformed_events_expected++;
      end else begin
        h = make_host(port, 1'b0, 0, host_length);
        while (h.frame.size() <= 256) h.frame.push_back(8'hee);
      end
      discards_expected++;
      queue_host(h, 1'b0);
    end else if (port >= NUM_FEED_PORTS && $urandom_range(0, 2) != 0) begin
      int choice[$];
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (NUM_FEED_PORTS + sessions[s].order_port == port) choice.push_back(s);
      end
      h = make_host(port, 1'b1, choice[$urandom_range(0, choice.size() - 1)], host_length);
      queue_host(h, 1'b1);
    end else begin
      h = make_host(port, 1'b0, 0, host_length);
      queue_host(h, 1'b1, tail_rate != 0 && h.frame.size() % 8 == 0 && h.frame.size() < 256 &&
                 $urandom_range(0, 99) < tail_rate);
    end
    return h;
  endfunction

  task automatic register_traffic();
    while (generating) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      if (reg_changes) begin
        int s;
        s = $urandom_range(0, NUM_SESSIONS - 1);
        if ($urandom_range(0, 1) == 0) set_ack(s, $urandom);
        else set_window(s, $urandom);
      end
      if (do_commits) begin
        int s;
        session_c ss;
        s  = $urandom_range(0, NUM_SESSIONS - 1);
        ss = sessions[s];
        make_template(s, 1 - ss.active);
        write_template(s, 1 - ss.active);
        commit_template(s, 1 - ss.active);
        ss.active = 1 - ss.active;
      end
    end
  endtask

  // the trigger state of an order is good in its start cycle when it came so from risk, or when
  // the good verdict came before that cycle. An order that bypasses its queue also sees a
  // verdict of its arrival cycle.
  function automatic bit trigger_good_before(order_c o, longint start);
    trigger_c t;
    if (o.vstate_in == VSTATE_GOOD) return 1'b1;
    t = trigger_by_id[o.trig_port][o.trig_frame];
    if (t == null || !t.done || !t.good) return 1'b0;
    return t.verdict_cycle < start || (t.verdict_cycle == start && start == o.arrival);
  endfunction

  // frames of a port in start order, for the start rule
  class started_c;
    longint start;
    longint last_taken;
    longint end_cycle;
    bit     abortable;
  endclass

  started_c port_frames[NUM_PORTS][$];

  function automatic void collect_frames();
    foreach (port_frames[p]) port_frames[p] = {};
    foreach (orders[id]) begin
      started_c f;
      if (!orders[id].sent) continue;
      f = new();
      f.start = orders[id].start;
      f.last_taken = orders[id].last_taken;
      f.end_cycle = orders[id].end_cycle;
      f.abortable = orders[id].abortable_start;
      port_frames[NUM_FEED_PORTS+orders[id].order_port].push_back(f);
      if (orders[id].resent) begin
        f = new();
        f.start = orders[id].first_start;
        f.last_taken = orders[id].first_last_taken;
        f.end_cycle = orders[id].first_end;
        f.abortable = 1'b1;
        port_frames[NUM_FEED_PORTS+orders[id].order_port].push_back(f);
      end
    end
    foreach (host_frames[i]) begin
      started_c f;
      if (host_frames[i].start < 0) continue;
      f = new();
      f.start = host_frames[i].start;
      f.last_taken = host_frames[i].last_taken;
      f.end_cycle = host_frames[i].end_cycle;
      f.abortable = 1'b0;
      port_frames[host_frames[i].port].push_back(f);
    end
  endfunction

  // first cycle from a given one in which a port may start a frame: the beats of the previous
  // frame are taken, an abortable previous frame has passed end_commit, and at most one frame
  // still waits for its end_commit
  function automatic longint port_free_from(int p, longint from);
    for (longint t = from; t < from + 100000; t++) begin
      started_c prev;
      int open_frames;
      prev = null;
      open_frames = 0;
      foreach (port_frames[p][i]) begin
        started_c f;
        f = port_frames[p][i];
        if (f.start >= t) continue;
        if (f.end_cycle >= t) open_frames++;
        if (prev == null || f.start > prev.start) prev = f;
      end
      if (open_frames <= 1 && (prev == null || (prev.last_taken < t &&
                               ((!prev.abortable && port_25g[p]) || prev.end_cycle < t))))
        return t;
    end
    return -1;
  endfunction

  // an earlier order of the session that may still wait for its verdict at that cycle
  function automatic bit behind_abortable(order_c o, longint when);
    foreach (orders[id]) begin
      if (orders[id].session == o.session && id < o.id && orders[id].abortable &&
          (!orders[id].sent || orders[id].start >= when))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // latency and priority checks over the recorded frame intervals
  task automatic check_timing();
    int immediate_checked;
    int host_checked;
    longint host_delay_max;
    longint host_time_max;
    collect_frames();
    immediate_checked = 0;
    host_checked = 0;
    host_delay_max = 0;
    host_time_max = 0;
    foreach (orders[id]) begin
      order_c o;
      int p;
      bit idle;
      bit ahead;
      o = orders[id];
      if (!o.sent) continue;
      p = NUM_FEED_PORTS + o.order_port;
      if (o.start < o.arrival)
        fail($sformatf("order %0d started in %0d before it arrived in %0d", id, o.start, o.arrival
             ));
      if (o.abortable) continue;
      idle = 1'b1;
      foreach (frame_start[p][i]) begin
        if (frame_start[p][i] < o.arrival && (i >= frame_end[p].size() ||
                                              frame_end[p][i] >= o.arrival))
          idle = 1'b0;
      end
      ahead = 1'b0;
      foreach (orders[other]) begin
        order_c q;
        q = orders[other];
        if (q.order_port != o.order_port || q.id == o.id) continue;
        if ((q.arrival < o.arrival || (q.arrival == o.arrival && q.lane < o.lane)) &&
            (q.start >= o.arrival || (!q.sent && !q.dropped)))
          ahead = 1'b1;
        if (q.session == o.session && q.id < o.id && (q.start >= o.arrival || !q.sent))
          ahead = 1'b1;
        // an order kept for its resend holds its session until it is sent again or dropped
        if (q.session == o.session && q.id < o.id && q.kept_to >= o.arrival) ahead = 1'b1;
      end
      // an order that finds its port busy starts as soon as the start rule lets it
      if (!ahead) begin
        longint due;
        due = port_free_from(p, o.arrival);
        if (!idle) begin
          foreach (host_frames[i]) begin
            host_c h;
            h = host_frames[i];
            if (h.port != p || h.start < 0 || h.start >= o.arrival || h.end_cycle < o.arrival)
              continue;
            host_checked++;
            if (o.start - o.arrival > host_delay_max) host_delay_max = o.start - o.arrival;
            if (h.end_cycle + 1 - h.start > host_time_max)
              host_time_max = h.end_cycle + 1 - h.start;
          end
        end else begin
          immediate_checked++;
        end
        if (o.start != due)
          fail($sformatf(
               "order %0d arrived in %0d and started in %0d, expected %0d",
               id,
               o.arrival,
               o.start,
               due
               ));
      end
    end

    // no frame starts before the start rule lets it
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (port_frames[p][i]) begin
        longint t;
        t = port_frames[p][i].start;
        if (port_free_from(p, t) != t)
          fail($sformatf("port %0d started a frame in %0d against the start rule", p, t));
      end
    end

    // a host frame never starts while an immediate order for its port waits
    foreach (host_frames[i]) begin
      host_c h;
      h = host_frames[i];
      if (h.start < 0) continue;
      foreach (orders[id]) begin
        order_c o;
        o = orders[id];
        if (o.abortable || NUM_FEED_PORTS + o.order_port != h.port) continue;
        if (o.arrival <= h.start && o.start > h.start && !behind_abortable(o, h.start))
          fail($sformatf("host frame %0d started in %0d while order %0d waited", h.id, h.start, id
               ));
      end
    end
    $display("idle-port orders checked for one-cycle start: %0d", immediate_checked);
    $display(
        "orders delayed by a host frame: %0d, longest delay %0d cycles, longest host frame %0d cycles",
        host_checked, host_delay_max, host_time_max);
    if (host_checked < min_host_checked)
      fail($sformatf("only %0d orders arrived during a host frame", host_checked));
    if (idle_only && min_host_checked == 0 && immediate_checked < order_count * 9 / 10)
      fail($sformatf("only %0d of %0d orders found an idle port", immediate_checked, order_count));
  endtask

  task automatic check_counters();
    logic [31:0] value;
    csr_read(ORD_ERRORS, value);
    if (value != 0) fail($sformatf("ERRORS %h", value));
    csr_read(ORD_LOG_ORDERS, value);
    if (value != 32'(logged_orders))
      fail($sformatf("LOG_ORDERS %0d expected %0d", value, logged_orders));
    csr_read(ORD_TXI_DISCARDS, value);
    if (value != 32'(discards_expected))
      fail($sformatf("TXI_DISCARDS %0d expected %0d", value, discards_expected));
    csr_read(ORD_REFUSED, value);
    if (value != 32'(refused_expected))
      fail($sformatf("REFUSED %0d expected %0d", value, refused_expected));
    csr_read(ORD_PORT_REFUSED, value);
    if (value != 32'(port_refused_expected))
      fail($sformatf("PORT_REFUSED %0d expected %0d", value, port_refused_expected));
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_read(port_addr(8'(p), ORD_PORT_TX_FRAMES), value);
      if (value != 32'(frames_seen[p]))
        fail($sformatf("port %0d TX_FRAMES %0d expected %0d", p, value, frames_seen[p]));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_read(port_addr(8'(p), ORD_PORT_HOST_FRAMES), value);
      if (value != 32'(host_started[p]))
        fail($sformatf("port %0d HOST_FRAMES %0d expected %0d", p, value, host_started[p]));
      csr_read(port_addr(8'(p), ORD_PORT_ABORTS), value);
      if (value != 32'(aborts_seen[p]))
        fail($sformatf("port %0d ABORTS %0d expected %0d", p, value, aborts_seen[p]));
      csr_read(port_addr(8'(p), ORD_PORT_PENDING_ABORTS), value);
      if (value != 32'(pending_expected[p]))
        fail($sformatf("port %0d PENDING_ABORTS %0d expected %0d", p, value, pending_expected[p]));
      csr_read(port_addr(8'(p), ORD_PORT_HOST_SEQ), value);
      if (value != last_host_seq[p])
        fail($sformatf("port %0d HOST_SEQ %h expected %h", p, value, last_host_seq[p]));
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      csr_read(session_addr(8'(s), ORD_SESSION_SND_NXT), value);
      if (value != sessions[s].snd_nxt)
        fail($sformatf("session %0d SND_NXT %h expected %h", s, value, sessions[s].snd_nxt));
    end
    if (!do_acks && down_events != 0) fail($sformatf("%0d unexpected down events", down_events));
    if (refused_events != refused_expected) fail("refused events");
    if (wrong_port_events != port_refused_expected)
      fail($sformatf("%0d wrong-port refusal events, expected %0d", wrong_port_events,
                     port_refused_expected));
    if (wrong_port_requests != wrong_port_frames)
      fail($sformatf("%0d reservation requests of %0d wrong-port frames", wrong_port_requests,
                     wrong_port_frames));
    if (reserve_queue.size() != 0)
      fail($sformatf("%0d session frames never asked for a reservation", reserve_queue.size()));
    if (other_port_rate != 0 && port_refused_expected < 20)
      fail($sformatf("only %0d frames for another order port refused", port_refused_expected));
    $display("host frames refused for another order port %0d, for other reasons %0d",
             port_refused_expected, refused_expected);
    if (malformed_events != malformed_events_expected) fail("malformed events");
  endtask

  // the traffic of the store tests must have reached every port together, with the drops asked for
  function automatic void check_store_traffic();
    $display("cycles with every port inside a frame %0d", all_busy_cycles);
    $write("host frames per port");
    for (int p = 0; p < NUM_PORTS; p++) $write(" %0d", host_started[p]);
    $display("");
    $display("host frames discarded %0d, refused %0d", discards_expected, refused_expected);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (host_started[p] < host_count / NUM_PORTS / 2)
        fail($sformatf("port %0d sent only %0d host frames", p, host_started[p]));
    end
    if (hold_period != 0 && all_busy_cycles < 100)
      fail($sformatf("only %0d cycles with every port inside a frame", all_busy_cycles));
    if (discard_rate != 0 && discards_expected < host_count * discard_rate / 200)
      fail($sformatf("only %0d host frames discarded", discards_expected));
    if (refuse_rate != 0 && refused_expected < 10)
      fail($sformatf("only %0d host frames refused", refused_expected));
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while (waited < 20000 && (log_outstanding != 0 || txi_data.size() != 0 ||
                              host_pending() != 0)) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (log_outstanding != 0) begin
      fail($sformatf("%0d orders never logged", log_outstanding));
      foreach (orders[id]) begin
        if (!orders[id].logged) begin
          trigger_c t;
          t = trigger_by_id[orders[id].trig_port][orders[id].trig_frame];
          $display(
              "  order %0d session %0d abortable %0d sent %0d arrival %0d trigger %0d/%0d good %0d verdict %0d",
              id, orders[id].session, orders[id].abortable, orders[id].sent, orders[id].arrival,
              t.port, t.frame, t.good, t.verdict_cycle);
        end
      end
    end
    if (host_pending() != 0) fail($sformatf("%0d host frames never sent", host_pending()));
  endtask

  function automatic int host_pending();
    int count;
    count = 0;
    for (int p = 0; p < NUM_PORTS; p++) count += host_expected[p].size();
    return count;
  endfunction

  task automatic reset_dut(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  // model state after a reset
  task automatic clear_model();
    orders.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      host_expected[p] = {};
      frame_start[p] = {};
      frame_end[p] = {};
      tx_open[p] = {};
      tx_ended[p] = {};
      frames_seen[p] = 0;
      host_started[p] = 0;
      aborts_seen[p] = 0;
      pending_expected[p] = 0;
      last_host_seq[p] = 0;
    end
    host_frames = {};
    txi_dropped += txi_data.size();
    txi_data = {};
    txi_keep = {};
    txi_last = {};
    txi_owner = {};
    log_record = {};
    logged_ids = {};
    log_outstanding = 0;
    logged_orders = 0;
    sent_orders = 0;
    discards_expected = 0;
    refused_expected = 0;
    malformed_events_expected = 0;
    port_refused_expected = 0;
    refused_events = 0;
    wrong_port_events = 0;
    wrong_port_requests = 0;
    wrong_port_frames = 0;
    refusal_events = {};
    reserve_queue = {};
    malformed_events = 0;
    down_events = 0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      sessions[s] = new();
      sessions[s].tmpl[0] = {};
      sessions[s].tmpl[1] = {};
    end
  endtask

  longint release_cycle;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    order_count = 300;
    host_count = 0;
    order_rate = 10;
    host_rate = 40;
    abort_rate = 0;
    abortable_rate = 0;
    bad_rate = 10;
    refuse_rate = 0;
    ready_rate = 100;
    line_pattern = 1'b1;
    commit_model = 1'b0;
    for (int p = 0; p < NUM_FEED_PORTS; p++) rx_active[p] = 1'b0;
    for (int p = 0; p < NUM_FEED_PORTS; p++) rx_fec[p] = 1'b0;
    fec_spacing = 1;
    for (int p = 0; p < NUM_PORTS; p++) port_25g[p] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) port_fec[p] = 1'b0;
    if (HAS_25G && $test$plusargs("rate25")) begin
      for (int p = 0; p < NUM_PORTS; p++) port_25g[p] = 1'b1;
    end
    reg_changes = 1'b0;
    do_commits = 1'b0;
    do_acks = 1'b0;
    do_reset = 1'b0;
    idle_only = 1'b0;
    min_host_checked = 0;
    other_port_rate = 0;
    verdict_delay = 40;
    txi_gap_rate = 0;
    host_turn = 1'b0;
    host_length = 0;
    hold_period = 0;
    discard_rate = 0;
    tail_rate = 0;
    queue_line = 1'b0;
    waiting_rate = 0;
    settle_rate = 0;
    cancel_rate = 0;
    wait_acks = 1'b0;
    segment_waiting = 1'b0;
    segment_settle_due = -1;
    case (test_name)
      "basic": begin
        order_count = 200;
        order_rate  = 2;
      end
      "latency": begin
        order_count = 300;
        order_rate  = 20;
        idle_only   = 1'b1;
      end
      "host_delay": begin
        order_count = 300;
        host_count = 600;
        order_rate = 5;
        host_rate = 4;
        idle_only = 1'b1;
        min_host_checked = 100;
      end
      "mixed": begin
        order_count = 1500;
        host_count = 300;
        order_rate = 20;
        host_rate = 30;
        reg_changes = 1'b1;
        line_pattern = 1'b0;
        ready_rate = 70;
        txi_gap_rate = 40;
      end
      "stress": begin
        order_count = 2000;
        host_count = 400;
        order_rate = 25;
        host_rate = 20;
        abort_rate = 20;
        abortable_rate = 30;
        bad_rate = 20;
        refuse_rate = 20;
        reg_changes = 1'b1;
        do_commits = 1'b1;
        line_pattern = 1'b0;
        ready_rate = 80;
        txi_gap_rate = 40;
      end
      "abort": begin
        order_count = 800;
        host_count = 150;
        order_rate = 15;
        abort_rate = 30;
        bad_rate = 30;
        verdict_delay = 150;
      end
      "abortable": begin
        order_count = 800;
        order_rate = 10;
        abortable_rate = 50;
        bad_rate = 30;
      end
      "refuse": begin
        order_count = 200;
        host_count  = 300;
        host_rate   = 10;
        refuse_rate = 40;
      end
      "commit": begin
        order_count = 800;
        host_count  = 100;
        order_rate  = 10;
        do_commits  = 1'b1;
      end
      "ack": begin
        order_count = 100;
        order_rate = 5;
        bad_rate = 0;
        do_acks = 1'b1;
      end
      "settle": begin
        order_count = 1500;
        host_count = 100;
        order_rate = 15;
        abort_rate = 10;
        abortable_rate = 50;
        bad_rate = 20;
        verdict_delay = 60;
        waiting_rate = 60;
        settle_rate = 4;
        cancel_rate = 35;
      end
      "ack_settle": begin
        order_count = 100;
        order_rate = 5;
        bad_rate = 0;
        waiting_rate = 60;
        settle_rate = 4;
        do_acks = 1'b1;
        wait_acks = 1'b1;
      end
      "reset": begin
        order_count = 400;
        host_count = 100;
        order_rate = 15;
        do_reset = 1'b1;
      end
      "release", "release_abort", "release_mode", "release_fec", "release_fec_abort",
          "settle_fec_release", "resend", "pending_starts", "resend_others": begin
        order_count  = 0;
        line_pattern = 1'b1;
      end
      "pipeline", "verdicts": begin
        order_count = 0;
        line_pattern = 1'b1;
        bad_rate = 0;
      end
      "store": begin
        order_count = 200;
        host_count = 1200;
        order_rate = 2;
        host_rate = 1;
        host_turn = 1'b1;
        hold_period = 1000;
        queue_line = 1'b1;
      end
      "store_mixed": begin
        order_count = 1500;
        host_count = 1500;
        order_rate = 20;
        host_rate = 3;
        abort_rate = 10;
        abortable_rate = 20;
        bad_rate = 20;
        refuse_rate = 20;
        discard_rate = 10;
        host_turn = 1'b1;
        line_pattern = 1'b0;
        ready_rate = 80;
        txi_gap_rate = 20;
        hold_period = 700;
      end
      "host_port": begin
        order_count = 300;
        host_count = 400;
        order_rate = 10;
        host_rate = 10;
        other_port_rate = 20;
      end
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $finish;
      end
    endcase

    void'($value$plusargs("orders=%d", order_count));
    void'($value$plusargs("hosts=%d", host_count));
    void'($value$plusargs("host_length=%d", host_length));
    void'($value$plusargs("hold=%d", hold_period));
    void'($value$plusargs("refuse=%d", refuse_rate));
    void'($value$plusargs("discard=%d", discard_rate));
    void'($value$plusargs("tail=%d", tail_rate));
    all_busy_cycles = 0;

    generating = 1'b0;
    next_order_id = 0;
    next_host_id = 0;
    segment_tcp_due = -1;
    segment_verdict_due = -1;
    for (int p = 0; p < NUM_FEED_PORTS; p++) next_frame_id[p] = $urandom_range(0, 65535);
    clear_model();
    csr_drive = '0;
    tbl_drive = '0;
    u_ts.now = '0;
    txi_first_take = -1;

    reset_dut(5);
    configure();

    if (do_reset) begin
      // traffic, a reset in the middle of it, and traffic from the first cycle after
      generating = 1'b1;
      fork
        host_traffic();
      join_none
      repeat (3000) @(posedge clk);
      generating = 1'b0;
      disable fork;
      rst <= 1'b1;
      repeat (3) @(posedge clk);
      clear_model();
      next_order_id = 0;
      for (int p = 0; p < NUM_FEED_PORTS; p++) triggers[p] = {};
      begin
        host_c h;
        h = make_host(0, 1'b0, 0);
        queue_host(h, 1'b1);
      end
      txi_first_take = -1;
      rst <= 1'b0;
      @(posedge clk);
      release_cycle = cycle;
      begin
        logic [31:0] value;
        csr_read(ORD_ERRORS, value);
        if (value != 0) fail("ERRORS after reset");
      end
      if (txi_first_take != release_cycle + 1)
        fail($sformatf(
             "first TX injection beat after reset taken in %0d, reset ended in %0d",
             txi_first_take,
             release_cycle
             ));
      configure();
    end

    if (test_name == "release") begin
      release_test();
    end else if (test_name == "release_abort") begin
      release_abort_test();
    end else if (test_name == "release_fec") begin
      release_fec_test();
    end else if (test_name == "release_fec_abort") begin
      release_fec_abort_test();
    end else if (test_name == "release_mode") begin
      release_mode_test();
    end else if (test_name == "settle_fec_release") begin
      settle_fec_release_test();
    end else if (test_name == "resend") begin
      resend_test();
    end else if (test_name == "pending_starts") begin
      pending_starts_test();
    end else if (test_name == "resend_others") begin
      resend_others_test();
    end else if (test_name == "pipeline") begin
      pipeline_test();
    end else if (test_name == "verdicts") begin
      verdicts_test();
    end else begin
      generating = 1'b1;
      fork
        host_traffic();
        register_traffic();
        if (do_acks) ack_test();
      join_none
      while (next_order_id < order_count) @(posedge clk);
      generating = 1'b0;
      wait fork;
    end
    drain();
    check_timing();
    check_counters();
    if (sent_orders == 0) fail("no order was sent");
    if (host_turn) check_store_traffic();
    $display("longest commit without traffic: %0d cycles", commit_cycles_max);
    $display("order frames aborted on a bad trigger verdict: %0d", abort_requests);
    $display("status records sent %0d aborted %0d unconfirmed %0d", status_count[TXS_SENT],
             status_count[TXS_ABORTED], status_count[TXS_UNCONFIRMED]);
    $display("orders %0d sent %0d logged %0d host frames %0d", next_order_id, sent_orders,
             logged_orders, host_frames.size());
    $display("txi beats issued %0d, accepted %0d, dropped at a reset %0d, still queued %0d",
             txi_issued, txi_accepted, txi_dropped, txi_data.size());
    if (txi_issued != txi_accepted + txi_dropped + txi_data.size())
      fail("TX injection beats taken differ from the beats queued");
    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
