package dzh_ref_pkg;
  import dzh_pkg::*;
  import dzh_tb_pkg::*;

  typedef struct {
    bit enable;
    int book_op;
  } msg_type_t;

  typedef struct {
    bit enable;
    bit little;
    bit is_signed;
    int width;
    int slot;
    int offset;
  } field_desc_t;

  typedef struct {
    bit          valid;
    logic [31:0] key;
    int          instr;
    int          rule;
  } hash_slot_t;

  typedef struct {
    logic signed [31:0] bid_px;
    logic [31:0]        bid_qty;
    logic signed [31:0] ask_px;
    logic [31:0]        ask_qty;
    logic signed [31:0] last_px;
    logic [31:0]        last_qty;
  } book_t;

  typedef struct {
    bit                 en;
    int                 lhs;
    int                 op;
    int                 rhs;
    logic signed [31:0] value;
  } cond_t;

  typedef struct {
    logic [31:0]        type_mask;
    bit                 enable;
    cond_t              cond[4];
    int                 session;
    bit                 side;
    int                 price_src;
    logic signed [15:0] price_ofs;
    int                 qty_src;
    logic [23:0]        qty;
  } rule_t;

  typedef struct {
    logic [31:0] max_long;
    logic [31:0] max_short;
    logic [31:0] max_qty;
    logic [63:0] max_notional;
    logic [31:0] collar;
  } limit_t;

  typedef struct {
    logic signed [31:0] position;
    logic [63:0]        notional;
    logic signed [31:0] ref_px;
    logic [7:0]         profile;
  } risk_instr_t;

  typedef struct {
    bit enable;
    bit kill;
    bit mode;
    int port;
    int order_bytes;
    int depth;
    int refill;
    int interval;
    int tokens;
  } risk_session_t;

  typedef struct {
    bit          enable;
    int          port;
    int          wscale;
    logic [31:0] local_ip;
    logic [31:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
    logic [31:0] iss;
    logic [15:0] ipid;
    logic [31:0] peer_wnd;
  } session_t;

  // template field offsets, bit 7 enable
  typedef enum int {
    TF_SEQ,
    TF_ACK,
    TF_WINDOW,
    TF_IPID,
    TF_IP_CSUM,
    TF_TCP_CSUM,
    TF_PRICE,
    TF_QTY,
    TF_SIDE,
    TF_KEY,
    TF_TOKEN,
    TF_COUNT
  } tfield_e;

  typedef struct {
    bytes_t       frame;
    int           ip_ofs;
    int           tcp_ofs;
    int           field[TF_COUNT];
    byte unsigned buy_byte;
    byte unsigned sell_byte;
  } template_t;

  // expected order, as risk accepts it
  class ref_order;
    int                 order_id;
    int                 venue;
    int                 session;
    int                 port;
    bit                 mode;
    bit                 side;
    logic signed [31:0] price;
    logic        [31:0] qty;
    logic        [63:0] seq;
    logic        [31:0] key;
    int                 instr;
    int                 rule;
    int                 trig_port;
    int                 trig_frame;
    bit                 trig_good;
    tb_frame            trigger;
    bit                 timed;
    bytes_t             frame;
    int                 payload_len;
    int                 trailer;
    int                 attempts;
  endclass

  class ref_reject;
    int          reason;
    int          venue;
    int          session;
    logic [63:0] seq;
    int          instr;
  endclass

  class ref_event;
    int          kind;
    int          venue;
    int          session;
    logic [63:0] first_seq;
    logic [31:0] count;
  endclass

  // parse outcome of a feed port frame
  typedef enum int {
    PR_FEED,
    PR_NOT_IPV4,
    PR_BAD_LENGTH,
    PR_BAD_CHECKSUM,
    PR_FRAGMENT,
    PR_NOT_UDP,
    PR_NO_MATCH,
    PR_COUNT
  } parse_reason_e;

  // RX frame as mac_rx and parse see it; frame bytes include the FCS
  typedef struct {
    int verdict;
    int reason;
    int tags;
    int l3;
    int l4;
    int payload_end;
    bit cut;
    logic [31:0] ip_src;
    logic [31:0] ip_dst;
    logic [15:0] dport;
  } rx_info_t;

  // a frame that waits in the model for the check of its codewords, with how it ended
  typedef enum int {
    RX_WHOLE,
    RX_CUT,
    RX_BROKEN,
    RX_CUT_HOST
  } rx_end_e;

  class rx_waiting;
    tb_frame frame;
    rx_end_e kind;
    int      kept;
  endclass

  function automatic logic [31:0] crc_remainder(logic [31:0] key, logic [31:0] poly);
    logic [63:0] dividend = {key, 32'd0};
    for (int i = 63; i >= 32; i--) if (dividend[i]) dividend[i-:33] ^= {1'b1, poly};
    return dividend[31:0];
  endfunction

  function automatic int hash_bucket(int table_number, logic [31:0] key);
    logic [31:0] rem = crc_remainder(key, table_number == 0 ? 32'h04c11db7 : 32'h1edc6f41);
    return int'(rem & ((32'd1 << BUCKET_AW) - 1));
  endfunction

  function automatic rx_info_t rx_parse(bytes_t data, int max_frame);
    rx_info_t info;
    int n = data.size();
    int ihl, total;
    logic [15:0] ethertype;
    info = '{default: 0};

    // verdict in the order of precedence of mac_rx
    info.l3 = 14;
    if (n >= 14 && (get_be(data, 12, 2) == 16'h8100 || get_be(data, 12, 2) == 16'h88a8)) begin
      info.tags = 1;
      info.l3   = 18;
      if (n >= 18 && (get_be(data, 16, 2) == 16'h8100 || get_be(data, 16, 2) == 16'h88a8)) begin
        info.tags = 2;
        info.l3   = 22;
      end
    end
    if (n < 64) info.verdict = VERDICT_RUNT;
    else if (n > max_frame + 4 * info.tags) info.verdict = VERDICT_OVERSIZE;
    else if (!fcs_ok(data)) info.verdict = VERDICT_FCS;
    else info.verdict = VERDICT_GOOD;

    // parse checks in order; a frame too short for a check fails with BAD_LENGTH
    info.reason = PR_BAD_LENGTH;
    if (n < info.l3) return info;
    ethertype = 16'(get_be(data, info.l3 - 2, 2));
    if (ethertype != 16'h0800) begin
      info.reason = PR_NOT_IPV4;
      return info;
    end
    if (n < info.l3 + 1) return info;
    if (data[info.l3][7:4] != 4) begin
      info.reason = PR_NOT_IPV4;
      return info;
    end
    if (n < info.l3 + 4) return info;
    ihl   = data[info.l3][3:0];
    total = int'(get_be(data, info.l3 + 2, 2));
    if (ihl < 5 || total < 4 * ihl + 8) return info;
    info.l4 = info.l3 + 4 * ihl;
    if (n < info.l4) return info;
    if (ones_sum(data, info.l3, 4 * ihl) != 16'hffff) begin
      info.reason = PR_BAD_CHECKSUM;
      return info;
    end
    if (data[info.l3+6][5] || {data[info.l3+6][4:0], data[info.l3+7]} != 0) begin
      info.reason = PR_FRAGMENT;
      return info;
    end
    if (data[info.l3+9] != 17) begin
      info.reason = PR_NOT_UDP;
      return info;
    end
    if (n < info.l4 + 6) return info;
    if (get_be(data, info.l4 + 4, 2) != total - 4 * ihl) return info;
    info.ip_src = 32'(get_be(data, info.l3 + 12, 4));
    info.ip_dst = 32'(get_be(data, info.l3 + 16, 4));
    info.dport = 16'(get_be(data, info.l4 + 2, 2));
    info.payload_end = info.l3 + total;
    if (info.payload_end > n) begin
      info.payload_end = n;
      info.cut = 1;
    end
    info.reason = PR_FEED;
    return info;
  endfunction

  function automatic logic [15:0] csum_finish(logic [15:0] sum);
    return ~sum;
  endfunction

  // First cycle from which an abortable order may start, given its arrival cycle, the trigger
  // frame's end_ofs, the trigger bytes received in the cycle before arrival, the port rates and
  // the template length.
  function automatic longint release_cycle(longint arrival, int end_ofs, int received,
                                           bit trig_fast, bit order_fast, int length);
    int blocks = (((length > 60) ? length : 60) + 11) / 8;
    int load_delay = 66 * blocks / (order_fast ? 80 : 32);
    int frame_end = ((end_ofs > 60) ? end_ofs : 60) + 4;
    int remaining = (frame_end > received) ? frame_end - received : 0;
    int byte_time = trig_fast ? 66 : 165;
    int margin = trig_fast ? 8 : 10;
    int wait_cycles = (byte_time * remaining + 640 * margin + 639) / 640 - load_delay;
    return arrival + ((wait_cycles > 2) ? wait_cycles : 2);
  endfunction

  class ref_model;
    // feed and book tables, per venue
    msg_type_t types[NUM_VENUES][NUM_TYPES];
    field_desc_t descs[NUM_VENUES][NUM_TYPES][NUM_SLOTS];
    msg_type_t active_types[NUM_VENUES][NUM_TYPES];
    field_desc_t active_descs[NUM_VENUES][NUM_TYPES][NUM_SLOTS];
    hash_slot_t buckets[NUM_VENUES][2][HASH_BUCKETS][HASH_WAYS];
    book_t book[NUM_VENUES][int];
    rule_t rules[NUM_VENUES][int];
    logic [63:0] expected[NUM_VENUES];
    bit feed_enable[NUM_VENUES];

    // filters: group address and UDP port per port
    logic [31:0] filter_group[NUM_PORTS][$];
    logic [15:0] filter_port[NUM_PORTS][$];
    int max_frame = 1518;

    // risk
    bit global_kill;
    limit_t limits[NUM_VENUES][int];
    risk_instr_t risk_instr[NUM_VENUES][int];
    risk_session_t risk_sess[NUM_SESSIONS];
    int order_id;
    bit check_rooms;
    int queue_room[NUM_SESSIONS];
    int log_room;
    bit port_down[NUM_ORDER_PORTS];
    bit session_down[NUM_SESSIONS];
    bit check_window;
    longint window_used[NUM_SESSIONS];
    bit host_held[NUM_SESSIONS];
    int held_reason[NUM_SESSIONS];
    longint refill_base[NUM_SESSIONS];
    longint refills_done[NUM_SESSIONS];

    // ord
    session_t sessions[NUM_SESSIONS];
    template_t templates[NUM_SESSIONS];
    template_t shadow[NUM_SESSIONS];
    bit committed[NUM_SESSIONS];
    logic [31:0] ack_reg[NUM_SESSIONS];
    logic [15:0] window_reg[NUM_SESSIONS];
    logic [31:0] snd_nxt[NUM_SESSIONS];
    logic [15:0] ipid[NUM_SESSIONS];

    // predictions
    ref_order orders[NUM_SESSIONS][$];
    ref_order all_orders[$];
    ref_reject rejects[$];
    ref_event events[$];
    ref_event ord_events[$];
    int decided_venue[$];
    logic [63:0] decided_seq[$];
    int decided_port[$];
    int decided_frame[$];
    int decided_instr[$];
    logic [31:0] decided_price[$];
    logic [31:0] decided_qty[$];
    longint reject_count[32];
    longint session_rejects[NUM_SESSIONS];
    longint messages[NUM_VENUES];
    longint decisions[NUM_VENUES];
    longint missing[NUM_VENUES];
    longint lookups[NUM_VENUES];
    longint misses[NUM_VENUES];
    longint packets[NUM_VENUES];
    longint duplicates[NUM_VENUES];
    longint gaps[NUM_VENUES];
    longint malformed_packets[NUM_VENUES];
    longint dropped[NUM_VENUES];
    longint tainted[NUM_VENUES];
    longint unknown[NUM_VENUES];
    int frame_ids[NUM_PORTS];
    longint verdicts[NUM_PORTS][8];
    longint parse_count[NUM_PORTS][PR_COUNT];

    function new();
      for (int v = 0; v < NUM_VENUES; v++) begin
        expected[v] = 0;
        feed_enable[v] = 0;
        hold[v] = 32226;
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        queue_room[s] = 4;
        committed[s]  = 0;
        risk_sess[s]  = '{default: 0};
        sessions[s]   = '{default: 0};
      end
      log_room = LOG_ORDERS;
      order_id = 0;
    endfunction

    // hash placement, sub-table 0 first; returns 0 when both buckets are full
    function automatic bit place_key(int venue, logic [31:0] key, int instr, int rule,
                                     output int table_number, output int bucket);
      for (int t = 0; t < 2; t++) begin
        bucket = hash_bucket(t, key);
        for (int w = 0; w < HASH_WAYS; w++) begin
          if (!buckets[venue][t][bucket][w].valid) begin
            buckets[venue][t][bucket][w] = '{valid: 1, key: key, instr: instr, rule: rule};
            table_number = t;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function automatic logic [255:0] bucket_entry(int venue, int table_number, int bucket);
      logic [255:0] entry = '0;
      for (int w = 0; w < HASH_WAYS; w++) begin
        hash_slot_t slot = buckets[venue][table_number][bucket][w];
        entry[64*w+:32] = slot.key;
        entry[64*w+32+:14] = 14'(slot.instr);
        entry[64*w+46+:10] = 10'(slot.rule);
        entry[64*w+63] = slot.valid;
      end
      return entry;
    endfunction

    function automatic bit lookup(int venue, logic [31:0] key, output int instr, output int rule);
      for (int t = 0; t < 2; t++) begin
        int bucket = hash_bucket(t, key);
        for (int w = 0; w < HASH_WAYS; w++) begin
          hash_slot_t slot = buckets[venue][t][bucket][w];
          if (slot.valid && slot.key == key) begin
            instr = slot.instr;
            rule  = slot.rule;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function automatic book_t get_book(int venue, int instr);
      if (!book[venue].exists(instr)) book[venue][instr] = '{default: 0};
      return book[venue][instr];
    endfunction

    function automatic risk_instr_t get_risk(int venue, int instr);
      if (!risk_instr[venue].exists(instr)) risk_instr[venue][instr] = '{default: 0};
      return risk_instr[venue][instr];
    endfunction

    function automatic limit_t get_limit(int venue, int profile);
      if (!limits[venue].exists(profile)) limits[venue][profile] = '{default: 0};
      return limits[venue][profile];
    endfunction

    function automatic void commit_feed(int venue);
      active_types[venue] = types[venue];
      active_descs[venue] = descs[venue];
    endfunction

    function automatic void raise_event(int kind, int venue, int session, logic [63:0] first,
                                        logic [63:0] count);
      ref_event ev = new();
      ev.kind = kind;
      ev.venue = venue;
      ev.session = session;
      ev.first_seq = first;
      ev.count = (count > 64'hffffffff) ? 32'hffffffff : 32'(count);
      events.push_back(ev);
    endfunction

    // On an RS-FEC port a frame waits until the BFM has decoded the codeword of its terminate,
    // and the frames of its port wait behind it in order. It is cancelled when its own checks
    // pass and a codeword from its start to its terminate had a nonzero syndrome, or when a cut
    // came while it waited.
    rx_waiting waiting[NUM_PORTS][$];
    longint cancel_direct[NUM_PORTS];
    longint cancel_settled[NUM_PORTS];
    longint cancel_either[NUM_PORTS];

    function automatic void hold_frame(tb_frame frame, rx_end_e kind, int kept = 0);
      rx_waiting entry = new();
      entry.frame = frame;
      entry.kind = kind;
      entry.kept = kept;
      waiting[frame.port].push_back(entry);
    endfunction

    function automatic bit fec_busy();
      foreach (waiting[p]) if (waiting[p].size() > 0) return 1;
      foreach (fec_correct[p]) if (fec_correct[p] && wire_next[p] < rx_fec_wire[p].size()) return 1;
      return 0;
    endfunction

    // loss of alignment, rx_rst, a mode change or an overflow on an RS-FEC port
    function automatic void fec_cut(int port);
      foreach (waiting[port][i]) if (waiting[port][i].kind == RX_WHOLE) waiting[port][i].frame.cut_cancel = 1;
    endfunction

    function automatic bit codeword_ready(tb_frame frame);
      return !frame.fec || frame.cw_last >= 0 && rx_cw_checked[frame.port] >= frame.cw_last;
    endfunction

    // A bad codeword two or more before the terminate's is checked before the verdict, so the
    // verdict is VERDICT_CANCEL at once. A bad terminate codeword settles a waiting verdict. The
    // codeword before it is checked within a few cycles of the terminate block, either way.
    function automatic void fec_verdict(tb_frame frame);
      longint first = (frame.cw_first >= 0) ? frame.cw_first : frame.cw_last;
      bit direct = 0;
      bit either = 0;
      bit settled = frame.cut_cancel;
      if (!frame.fec) return;
      for (longint c = first; c <= frame.cw_last; c++) begin
        if (!rx_cw_bad[frame.port].exists(c)) continue;
        if (c + 2 <= frame.cw_last || c + 1 == frame.cw_last && frame.term_word >= 12) direct = 1;
        else if (c + 1 == frame.cw_last) either = 1;
        else settled = 1;
      end
      if (!direct && !either && !settled) return;
      frame.cancel = 1;
      if (rx_parse(frame.data, max_frame).verdict != VERDICT_GOOD || frame.corrupt) return;
      if (direct) cancel_direct[frame.port]++;
      else if (either) cancel_either[frame.port]++;
      else cancel_settled[frame.port]++;
    endfunction

    function automatic void release_frames(int port);
      while (waiting[port].size() > 0) begin
        rx_waiting entry = waiting[port][0];
        if (entry.kind == RX_WHOLE && !codeword_ready(entry.frame)) break;
        void'(waiting[port].pop_front());
        case (entry.kind)
          RX_WHOLE: begin
            fec_verdict(entry.frame);
            rx_whole(entry.frame);
          end
          RX_CUT: rx_cut_now(entry.frame);
          RX_BROKEN: rx_broken_now(entry.frame, entry.kept);
          default: rx_cut_host_now(entry.frame);
        endcase
      end
    endfunction

    // Correction on an RS-FEC port. Its frames are taken from the BFM's wire list in order, each
    // once its last codeword is checked. A nonzero syndrome rewinds the reader unless the reader
    // is still behind an earlier one (within two codewords of it), which the tests keep apart
    // from the next error by far more than the return to the bypass takes.
    bit fec_correct[NUM_PORTS];
    int wire_next[NUM_PORTS];
    longint cw_applied[NUM_PORTS];
    longint last_bad[NUM_PORTS];
    longint rewinds[NUM_PORTS];
    longint replayed_frames[NUM_PORTS];
    longint replay_lost[NUM_PORTS];
    longint cut_at_rewind[NUM_PORTS];
    longint cancel_at_rewind[NUM_PORTS];
    longint frames_either[NUM_PORTS];
    localparam int REWIND_RUN = 2;

    function automatic void fec_set_correct(int port, bit on);
      fec_correct[port] = on;
      wire_next[port] = rx_fec_wire[port].size();
      cw_applied[port] = rx_cw_checked[port];
      last_bad[port] = -100;
    endfunction

    // rx_rst, loss of alignment, a mode change or core_rst in a replay: what the buffer held is
    // gone and the model follows the port again from the next frame on the wire
    function automatic void fec_replay_abandon(int port);
      wire_next[port] = rx_fec_wire[port].size();
      cw_applied[port] = rx_cw_checked[port];
      last_bad[port] = -100;
    endfunction

    // Frame bytes written to the FIFO before a rewind at the check of codeword c: those before
    // codeword c + 1 and about three RX words more. Tests keep message edges clear of this.
    function automatic int rewind_kept(tb_frame frame, longint c);
      int kept = frame.bytes_before.exists(c + 1) ? frame.bytes_before[c+1] + 24 : 16;
      return (kept < frame.data.size()) ? kept : frame.data.size() - 1;
    endfunction

    // what the fast path made of a frame when codeword c rewound the reader
    function automatic void rewind_fast_copy(tb_frame frame, longint c);
      bit known = frame.cw_last >= 0;
      bit ended = known && (frame.cw_last <= c || frame.cw_last == c + 1 && frame.term_word <= 1);
      bit unsure = known && frame.cw_last == c + 1 && frame.term_word >= 2 && frame.term_word <= 4;
      bit started = frame.cw_first <= c || frame.cw_first == c + 1 && frame.start_word <= 1;
      bit maybe = frame.cw_first == c + 1 && frame.start_word >= 2 && frame.start_word <= 4;
      int port = frame.port;
      if (frame.kill_start) return;
      if (ended || unsure) begin
        frame.fast_seen = 1;
        frame.cancel = 1;
        if (rx_parse(frame.data, max_frame).verdict == VERDICT_GOOD && !frame.corrupt) begin
          cancel_at_rewind[port]++;
          if (unsure) cancel_either[port]++;
          else cancel_settled[port]++;
        end
        rx_whole(frame);
      end else if (started || maybe) begin
        frame.fast_seen = 1;
        cut_at_rewind[port]++;
        if (maybe) frames_either[port]++;
        if (port >= NUM_FEED_PORTS) rx_cut_host_now(frame);
        else rx_broken_now(frame, rewind_kept(frame, c));
      end
    endfunction

    // the copy that the reader sends from the decoded codewords
    function automatic void replay_copy(tb_frame frame);
      tb_frame copy;
      longint lost = -1;
      for (longint k = frame.cw_first; k <= frame.cw_last; k++)
        if (lost < 0 && rx_cw_lost[frame.port].exists(k)) lost = k;
      if (frame.ghost || lost == frame.cw_first) begin
        if (!frame.ghost) replay_lost[frame.port]++;
        return;
      end
      copy = new();
      copy.data = frame.data;
      copy.port = frame.port;
      copy.fec = 1;
      copy.byte_time = frame.byte_time;
      copy.sof_cycle = frame.sof_cycle;
      copy.sof_time = frame.sof_time;
      copy.cw_first = frame.cw_first;
      copy.cw_last = frame.cw_last;
      copy.corrupt = 0;
      copy.replayed = 1;
      copy.original = frame;
      if (lost > 0) begin
        int kept = frame.bytes_before.exists(lost) ? frame.bytes_before[lost] : 0;
        copy.data = frame.data[0:kept-1];
        copy.errored = 1;
        replay_lost[frame.port]++;
      end
      if (frame.fast_seen) replayed_frames[frame.port]++;
      rx_whole(copy);
    endfunction

    // frames of a corrected port whose codewords are all checked, and the rewinds on the way
    function automatic void fec_replay_step(int port);
      tb_frame current = rx_current[port];
      while (cw_applied[port] < rx_cw_checked[port]) begin
        longint c = cw_applied[port] + 1;

        // the frame on the wire must be known before a rewind can tell its fate
        if (rx_cw_bad[port].exists(c) && c > last_bad[port] + REWIND_RUN && current != null &&
            current.fec && !(current.cw_first > c + 1 || current.cw_first < 0 && rx_cw_open[port] > c + 1))
          return;
        cw_applied[port] = c;
        if (rx_cw_bad[port].exists(c)) begin
          if (c > last_bad[port] + REWIND_RUN) begin
            rewinds[port]++;
            for (int i = wire_next[port]; i < rx_fec_wire[port].size(); i++)
              if (rx_fec_wire[port][i].cw_last >= 0 || rx_fec_wire[port][i].cw_first >= 0)
                rewind_fast_copy(rx_fec_wire[port][i], c);
          end
          last_bad[port] = c;
        end
        while (wire_next[port] < rx_fec_wire[port].size()) begin
          tb_frame frame = rx_fec_wire[port][wire_next[port]];
          bit touched_bad = 0;
          if (frame.cw_last < 0 || frame.cw_last > c) break;
          wire_next[port]++;
          for (longint k = frame.cw_first; k <= frame.cw_last; k++)
            if (rx_cw_bad[port].exists(k)) touched_bad = 1;
          if (touched_bad || frame.fast_seen || frame.kill_start || frame.ghost) replay_copy(frame);
          else if (!frame.lost) rx_whole(frame);
        end
      end
    endfunction

    // every RX frame passes here when it has ended on the wire
    function automatic void rx_frame(tb_frame frame);
      if (frame.fec && fec_correct[frame.port]) return;
      if (frame.fec || waiting[frame.port].size() > 0) hold_frame(frame, RX_WHOLE);
      else rx_whole(frame);
    endfunction

    function automatic void rx_whole(tb_frame frame);
      rx_info_t info = rx_parse(frame.data, max_frame);
      int port = frame.port;
      frame_ids[port]++;
      frame.frame_id = frame_ids[port] - 1;
      if (frame.errored && info.verdict != VERDICT_PREAMBLE) info.verdict = VERDICT_ERROR;
      if (frame.corrupt && info.verdict == VERDICT_GOOD) info.verdict = VERDICT_FCS;
      if (frame.cancel && info.verdict == VERDICT_GOOD) info.verdict = VERDICT_CANCEL;
      verdicts[port][info.verdict]++;
      if (port >= NUM_FEED_PORTS) begin
        to_host(frame, info.verdict);
        return;
      end
      if (info.reason == PR_FEED) begin
        info.reason = PR_NO_MATCH;
        foreach (filter_group[port][i])
        if (filter_group[port][i] == info.ip_dst && filter_port[port][i] == info.dport)
          info.reason = PR_FEED;
      end
      parse_count[port][info.reason]++;
      if (info.reason != PR_FEED) begin
        to_host(frame, info.verdict);
        return;
      end
      judge(port / 2, port % 2, frame, info);
    endfunction

    // frames for the slow path, in each port's order
    tb_frame slow_frames[NUM_PORTS][$];
    int slow_verdicts[NUM_PORTS][$];
    bit slow_cut[NUM_PORTS][$];

    function automatic void to_host(tb_frame frame, int verdict);
      slow_frames[frame.port].push_back(frame);
      slow_verdicts[frame.port].push_back(verdict);
      slow_cut[frame.port].push_back(0);
    endfunction

    // An order port frame closed by rx_rst or a lock loss still goes to the host. How many of
    // its bytes were through the RX FIFO depends on the cycle of the cut, so its record may hold
    // any leading part of the frame.
    function automatic void rx_frame_cut_host(tb_frame frame);
      fec_cut(frame.port);
      if (waiting[frame.port].size() > 0) hold_frame(frame, RX_CUT_HOST);
      else rx_cut_host_now(frame);
    endfunction

    function automatic void rx_cut_host_now(tb_frame frame);
      int port = frame.port;
      frame_ids[port]++;
      frame.frame_id = frame_ids[port] - 1;
      verdicts[port][VERDICT_CUT]++;
      slow_frames[port].push_back(frame);
      slow_verdicts[port].push_back(VERDICT_CUT);
      slow_cut[port].push_back(1);
    endfunction

    // A/B arbitration over the packets held in each line's buffer, head first
    tb_frame  line_frames[NUM_VENUES][2][$];
    rx_info_t line_infos [NUM_VENUES][2][$];

    // line capacity in rows of 32 bytes, hold time and line state
    localparam int LINE_ROWS = 1024;
    localparam int ADMIT_ROWS = 49;
    localparam int FULL_ROWS = 926;
    longint now;
    longint head_since[NUM_VENUES][2];
    int hold[NUM_VENUES];
    bit line_down[NUM_VENUES][2];

    // The testbench advances the model's clock every core cycle. A hold is timed from the end of
    // the waiting frame, later than the design's judgment, so tests keep other traffic away
    // from a hold expiry.
    function automatic void tick(longint cycle);
      now = cycle;
      for (int p = 0; p < NUM_PORTS; p++) if (waiting[p].size() > 0) release_frames(p);
      for (int p = 0; p < NUM_PORTS; p++) if (fec_correct[p]) fec_replay_step(p);
      for (int v = 0; v < NUM_VENUES; v++)
      for (int line = 0; line < 2; line++)
      if (line_frames[v][line].size() > 0 && now - head_since[v][line] >= longint'(hold[v]))
        service(v);
    endfunction

    function automatic void set_line_down(int venue, int line, bit down);
      line_down[venue][line] = down;
      service(venue);
    endfunction

    function automatic void judge(int venue, int line, tb_frame frame, rx_info_t info);
      if (line_rows(venue, line) > LINE_ROWS - ADMIT_ROWS) begin
        dropped[venue]++;
        return;
      end
      if (line_frames[venue][line].size() == 0) head_since[venue][line] = now;
      line_frames[venue][line].push_back(frame);
      line_infos[venue][line].push_back(info);
      service(venue);
    endfunction

    function automatic logic [63:0] head_seq(int venue, int line);
      return get_be(line_frames[venue][line][0].data, line_infos[venue][line][0].l4 + 8, 8);
    endfunction

    function automatic bit head_good(int venue, int line);
      rx_info_t info = line_infos[venue][line][0];
      return info.verdict == VERDICT_GOOD && !info.cut;
    endfunction

    function automatic int packet_rows(rx_info_t info);
      int length = info.payload_end - info.l4 - 8;
      if (length > 1536) length = 1536;
      return (length <= 32) ? 1 : (length + 31) / 32;
    endfunction

    function automatic int line_rows(int venue, int line);
      int rows = 0;
      foreach (line_infos[venue][line][i]) rows += packet_rows(line_infos[venue][line][i]);
      return rows;
    endfunction

    // outcome of a line's head: 0 waits, 1 leaves without a gap
    function automatic bit settle(int venue, int line);
      tb_frame frame = line_frames[venue][line][0];
      rx_info_t info = line_infos[venue][line][0];
      int first = info.l4 + 8;
      int last = info.payload_end;
      logic [63:0] seq, count;
      if (!feed_enable[venue] || last - first > 1536) dropped[venue]++;
      else if (last - first < 12) malformed_packets[venue]++;
      else begin
        seq   = get_be(frame.data, first, 8);
        count = get_be(frame.data, first + 8, 2);
        if (count == 0 || seq + count <= expected[venue]) duplicates[venue]++;
        else if (seq <= expected[venue]) feed_packet(venue, frame, info);
        else if (!head_good(venue, line)) dropped[venue]++;
        else return 0;
      end
      void'(line_frames[venue][line].pop_front());
      void'(line_infos[venue][line].pop_front());
      head_since[venue][line] = now;
      return 1;
    endfunction

    function automatic bit released(int venue, int line);
      int other = 1 - line;
      if (line_rows(venue, line) >= FULL_ROWS) return 1;
      if (now - head_since[venue][line] >= longint'(hold[venue])) return 1;
      if (line_frames[venue][other].size() == 0 && line_down[venue][other]) return 1;
      return line_frames[venue][other].size() > 0 && head_good(
          venue, other
      ) && head_seq(
          venue, other
      ) >= head_seq(
          venue, line
      );
    endfunction

    function automatic void service(int venue);
      bit progress = 1;
      while (progress) begin
        int pick = -1;
        progress = 0;
        for (int line = 0; line < 2; line++)
        if (line_frames[venue][line].size() > 0 && settle(venue, line)) progress = 1;
        if (progress) continue;

        // both heads wait above E: a released one is accepted after a gap, lower number first
        for (int line = 0; line < 2; line++)
        if (line_frames[venue][line].size() > 0 && released(
                venue, line
            ) && (pick < 0 || head_seq(
                venue, line
            ) < head_seq(
                venue, pick
            )))
          pick = line;
        if (pick >= 0) begin
          raise_event(FEV_GAP, venue, 0, expected[venue], head_seq(venue, pick) - expected[venue]);
          gaps[venue]++;
          expected[venue] = head_seq(venue, pick);
          progress = 1;
        end
      end
    endfunction

    // a frame closed by rx_rst: counted as cut, its shown messages tainted
    function automatic void rx_frame_cut(tb_frame frame);
      fec_cut(frame.port);
      if (waiting[frame.port].size() > 0) hold_frame(frame, RX_CUT);
      else rx_cut_now(frame);
    endfunction

    function automatic void rx_cut_now(tb_frame frame);
      rx_info_t info = rx_parse(frame.data, max_frame);
      frame_ids[frame.port]++;
      verdicts[frame.port][VERDICT_CUT]++;
      info.verdict   = VERDICT_CUT;
      frame.frame_id = frame_ids[frame.port] - 1;
    endfunction

    // a frame closed by a lock loss after its first kept bytes; it reaches the feed cut short
    function automatic void rx_frame_broken(tb_frame frame, int kept);
      fec_cut(frame.port);
      if (waiting[frame.port].size() > 0) hold_frame(frame, RX_BROKEN, kept);
      else rx_broken_now(frame, kept);
    endfunction

    function automatic void rx_broken_now(tb_frame frame, int kept);
      tb_frame  shown = new();
      rx_info_t info;
      int port = frame.port;
      shown.data = frame.data[0:kept-1];
      shown.port = port;
      shown.byte_time = frame.byte_time;
      shown.sof_cycle = frame.sof_cycle;
      info = rx_parse(shown.data, max_frame);
      frame_ids[port]++;
      shown.frame_id = frame_ids[port] - 1;
      verdicts[port][VERDICT_CUT]++;
      if (port >= NUM_FEED_PORTS) return;
      info.verdict = VERDICT_CUT;
      if (info.reason == PR_FEED) begin
        info.reason = PR_NO_MATCH;
        foreach (filter_group[port][i])
        if (filter_group[port][i] == info.ip_dst && filter_port[port][i] == info.dport)
          info.reason = PR_FEED;
      end
      parse_count[port][info.reason]++;
      if (info.reason == PR_FEED) judge(port / 2, port % 2, shown, info);
    endfunction

    function automatic void feed_packet(int venue, tb_frame frame, rx_info_t info);
      int first = info.l4 + 8;
      int last = info.payload_end;
      bit good = info.verdict == VERDICT_GOOD && !info.cut;
      logic [63:0] seq, count, start_e, shown_first;
      int pos, shown;
      bit cut_short = 0;
      bytes_t data = frame.data;

      seq   = get_be(data, first, 8);
      count = get_be(data, first + 8, 2);
      packets[venue]++;
      start_e = expected[venue];
      shown = 0;
      shown_first = 0;
      pos = first + 12;
      for (logic [63:0] i = 0; i < count; i++) begin
        logic [63:0] msg_seq = seq + i;
        int length;
        bit bad;
        // a frame cut short leaves E after the last message shown, with no event
        if (info.cut && (pos + 3 > last || pos + int'(get_be(data, pos, 2)) > last)) begin
          if (pos + 3 <= last && msg_seq >= start_e) begin
            messages[venue]++;
            if (data[pos+2] >= NUM_TYPES || !active_types[venue][data[pos+2]].enable) unknown[venue]++;
            expected[venue] = msg_seq + 1;
            if (shown == 0) shown_first = msg_seq;
            shown++;
          end
          cut_short = 1;
          break;
        end
        if (pos + 3 > last) begin
          raise_event(FEV_MALFORMED, venue, 0,
                      (msg_seq > expected[venue]) ? msg_seq : expected[venue],
                      seq + count - ((msg_seq > expected[venue]) ? msg_seq : expected[venue]));
          malformed_packets[venue]++;
          break;
        end
        length = int'(get_be(data, pos, 2));
        bad = length < 3 || pos + length > last;
        if (msg_seq >= start_e) begin
          if (shown == 0) shown_first = msg_seq;
          shown++;
          expected[venue] = msg_seq + 1;
          bad = message(venue, frame, msg_seq, data, pos, length, last) || bad;
        end else if (!bad) begin
          bad = descriptor_fault(venue, data[pos+2], length);
        end
        if (bad) begin
          logic [63:0] from = (msg_seq > start_e) ? msg_seq : start_e;
          raise_event(FEV_MALFORMED, venue, 0, from, seq + count - from);
          malformed_packets[venue]++;
          break;
        end
        pos += length;
      end
      if (!cut_short) expected[venue] = seq + count;
      if (!good && shown > 0) begin
        raise_event(FEV_TAINTED, venue, 0, shown_first, shown);
        tainted[venue]++;
      end
    endfunction

    function automatic bit descriptor_fault(int venue, byte unsigned type_byte, int length);
      if (type_byte >= NUM_TYPES || !active_types[venue][type_byte].enable) return 0;
      for (int d = 0; d < NUM_SLOTS; d++) begin
        field_desc_t desc = active_descs[venue][type_byte][d];
        if (desc.enable && desc.offset + desc.width > length) return 1;
      end
      return 0;
    endfunction

    // one shown message; returns 1 when it is malformed
    function automatic bit message(int venue, tb_frame frame, logic [63:0] msg_seq, bytes_t data,
                                   int pos, int length, int last);
      byte unsigned type_byte = data[pos+2];
      bit known = type_byte < NUM_TYPES && active_types[venue][type_byte].enable;
      bit [NUM_SLOTS-1:0] valid = '0;
      logic [63:0] field[NUM_SLOTS];
      int field_end[NUM_SLOTS];
      bit bad = length < 3 || descriptor_fault(venue, type_byte, length);
      int instr, rule_index;

      messages[venue]++;
      if (!known) begin
        unknown[venue]++;
        return length < 3;
      end

      // fields, the lower descriptor wins a slot
      if (!bad) begin
        for (int d = 0; d < NUM_SLOTS; d++) begin
          field_desc_t desc = active_descs[venue][type_byte][d];
          logic [63:0] value;
          if (!desc.enable || valid[desc.slot]) continue;
          if (pos + desc.offset + desc.width > last) continue;
          value = desc.little ? get_le(data, pos + desc.offset, desc.width) :
              get_be(data, pos + desc.offset, desc.width);
          if (desc.is_signed && desc.width < 8 && value[8*desc.width-1])
            value |= ~((64'd1 << (8 * desc.width)) - 1);
          field[desc.slot] = value;
          field_end[desc.slot] = pos + desc.offset + desc.width - 1;
          valid[desc.slot] = 1;
        end
      end
      bad = bad || pos + length > last;
      if (!valid[0]) return bad;

      lookups[venue]++;
      if (!lookup(venue, field[0][31:0], instr, rule_index)) begin
        misses[venue]++;
        return bad;
      end
      evaluate(venue, frame, msg_seq, type_byte, valid, field, field_end, instr, rule_index);

      if (!bad) update_book(venue, instr, active_types[venue][type_byte].book_op, valid, field);
      return bad;
    endfunction

    function automatic void update_book(int venue, int instr, int op, bit [NUM_SLOTS-1:0] valid,
                                        logic [63:0] field[NUM_SLOTS]);
      book_t state = get_book(venue, instr);
      case (op)
        BOOK_OP_BID: begin
          if (valid[1]) state.bid_px = field[1][31:0];
          if (valid[2]) state.bid_qty = field[2][31:0];
        end
        BOOK_OP_ASK: begin
          if (valid[1]) state.ask_px = field[1][31:0];
          if (valid[2]) state.ask_qty = field[2][31:0];
        end
        BOOK_OP_TRADE: begin
          if (valid[1]) state.last_px = field[1][31:0];
          if (valid[2]) state.last_qty = field[2][31:0];
        end
        BOOK_OP_QUOTE: begin
          if (valid[1]) state.bid_px = field[1][31:0];
          if (valid[2]) state.bid_qty = field[2][31:0];
          if (valid[3]) state.ask_px = field[3][31:0];
          if (valid[4]) state.ask_qty = field[4][31:0];
        end
        default: ;
      endcase
      book[venue][instr] = state;
    endfunction

    function automatic logic signed [63:0] operand(int code, logic [63:0] field[NUM_SLOTS],
                                                   book_t state);
      case (code)
        0, 1, 2, 3, 4, 5, 6, 7: return field[code];
        8: return 64'(state.bid_px);
        9: return {32'd0, state.bid_qty};
        10: return 64'(state.ask_px);
        11: return {32'd0, state.ask_qty};
        12: return 64'(state.last_px);
        13: return {32'd0, state.last_qty};
        default: return 0;
      endcase
    endfunction

    bit timed;

    function automatic void evaluate(int venue, tb_frame frame, logic [63:0] msg_seq,
                                     byte unsigned type_byte, bit [NUM_SLOTS-1:0] valid,
                                     logic [63:0] field[NUM_SLOTS], int field_end[NUM_SLOTS],
                                     int instr, int rule_index);
      rule_t rule;
      book_t state = get_book(venue, instr);
      bit fire = 1;
      bit reads[NUM_SLOTS];
      logic signed [63:0] price64;
      logic [63:0] qty64;
      int last_byte = field_end[0];

      timed = 0;
      if (!rules[venue].exists(rule_index)) return;
      rule = rules[venue][rule_index];
      if (!rule.enable || !rule.type_mask[type_byte[4:0]]) return;

      foreach (reads[i]) reads[i] = 0;
      reads[0] = 1;
      for (int c = 0; c < 4; c++)
      if (rule.cond[c].en && rule.cond[c].lhs < 8) reads[rule.cond[c].lhs] = 1;
      if (rule.price_src < 8) reads[rule.price_src] = 1;
      if (rule.qty_src != 0) reads[rule.qty_src] = 1;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (reads[i] && !valid[i]) begin
          missing[venue]++;
          return;
        end
        if (reads[i] && field_end[i] > last_byte) last_byte = field_end[i];
      end

      for (int c = 0; c < 4; c++) begin
        logic signed [63:0] left, right;
        bit truth;
        if (!rule.cond[c].en) continue;
        left = operand(rule.cond[c].lhs, field, state);
        if (rule.cond[c].rhs >= 1 && rule.cond[c].rhs <= 6)
          right = operand(7 + rule.cond[c].rhs, field, state) + 64'(rule.cond[c].value);
        else right = 64'(rule.cond[c].value);
        case (rule.cond[c].op)
          0: truth = left == right;
          1: truth = left != right;
          2: truth = left < right;
          3: truth = left <= right;
          4: truth = left > right;
          5: truth = left >= right;
          default: truth = 0;
        endcase
        if (!truth) fire = 0;
      end
      if (!fire) return;

      // the first decision of a frame sets the latency start
      decisions[venue]++;
      timed = frame.mark < 0;
      if (timed) frame.mark = last_byte;
      price64 = operand(rule.price_src, field, state) + 64'(rule.price_ofs);
      qty64 = (rule.qty_src == 0) ? 64'(rule.qty) :
          ((field[rule.qty_src] < 64'(rule.qty)) ? field[rule.qty_src] : 64'(rule.qty));
      decided_venue.push_back(venue);
      decided_seq.push_back(msg_seq);
      decided_port.push_back(frame.port);
      decided_frame.push_back(frame.frame_id);
      decided_instr.push_back(instr);
      decided_price.push_back(price64[31:0]);
      decided_qty.push_back(qty64[31:0]);
      risk(venue, frame, msg_seq, instr, rule_index, rule.session, rule.side, price64[31:0],
           qty64[31:0], field[0][31:0]);
    endfunction

    function automatic void reject(int reason, int venue, int session, logic [63:0] msg_seq,
                                   int instr);
      ref_reject rec = new();
      rec.reason = reason;
      rec.venue = venue;
      rec.session = session;
      rec.seq = msg_seq;
      rec.instr = instr;
      rejects.push_back(rec);
      if (verbose)
        $display(
            "model: reject %0d seq %0d instr %0d session %0d", reason, msg_seq, instr, session
        );
      reject_count[reason]++;
      if (session < NUM_SESSIONS) session_rejects[session]++;
    endfunction

    function automatic void risk(int venue, tb_frame frame, logic [63:0] msg_seq, int instr,
                                 int rule_index, int session, bit side, logic signed [31:0] price,
                                 logic [31:0] qty, logic [31:0] key);
      risk_instr_t state = get_risk(venue, instr);
      limit_t limit = get_limit(venue, state.profile);
      risk_session_t rs;
      logic signed [33:0] low, high, position_after;
      logic [63:0] notional_add;
      logic [64:0] notional_after;
      logic [31:0] magnitude;
      ref_order order;

      if (global_kill) begin
        reject(REJ_GLOBAL_KILL, venue, session, msg_seq, instr);
        return;
      end
      if (session >= NUM_SESSIONS || !risk_sess[session].enable) begin
        reject(REJ_SESSION_OFF, venue, session, msg_seq, instr);
        return;
      end
      rs = risk_sess[session];
      if (rs.kill) begin
        reject(REJ_SESSION_KILL, venue, session, msg_seq, instr);
        return;
      end
      if (session_down[session]) begin
        reject(REJ_SESSION_DOWN, venue, session, msg_seq, instr);
        return;
      end
      if (port_down[rs.port]) begin
        reject(REJ_LINK, venue, session, msg_seq, instr);
        return;
      end
      if (qty == 0 || qty > limit.max_qty) begin
        reject(REJ_QTY, venue, session, msg_seq, instr);
        return;
      end
      low  = $signed(34'(state.ref_px)) - $signed({2'b0, limit.collar});
      high = $signed(34'(state.ref_px)) + $signed({2'b0, limit.collar});
      if ($signed(34'(price)) < low || $signed(34'(price)) > high) begin
        reject(REJ_COLLAR, venue, session, msg_seq, instr);
        return;
      end
      if (side == SIDE_BUY) begin
        position_after = $signed(34'(state.position)) + $signed({2'b0, qty});
        if (position_after > $signed({2'b0, limit.max_long})) begin
          reject(REJ_LONG, venue, session, msg_seq, instr);
          return;
        end
      end else begin
        position_after = $signed(34'(state.position)) - $signed({2'b0, qty});
        if (position_after < -$signed({2'b0, limit.max_short})) begin
          reject(REJ_SHORT, venue, session, msg_seq, instr);
          return;
        end
      end
      magnitude = price[31] ? 32'(-price) : 32'(price);
      notional_add = 64'(magnitude) * 64'(qty);
      notional_after = 65'(state.notional) + 65'(notional_add);
      if (notional_after > 65'(limit.max_notional)) begin
        reject(REJ_NOTIONAL, venue, session, msg_seq, instr);
        return;
      end
      apply_refill(session);
      if (risk_sess[session].tokens == 0) begin
        reject(REJ_TOKENS, venue, session, msg_seq, instr);
        return;
      end
      if (check_window && window_used[session] + rs.order_bytes > longint'(sessions[session].peer_wnd)) begin
        reject(REJ_WINDOW, venue, session, msg_seq, instr);
        return;
      end
      if (check_rooms && queue_room[session] == 0) begin
        reject(REJ_QUEUE, venue, session, msg_seq, instr);
        return;
      end
      if (check_rooms && log_room == 0) begin
        reject(REJ_LOG, venue, session, msg_seq, instr);
        return;
      end

      // accepted
      state.position = side == SIDE_BUY ? state.position + $signed(qty) :
          state.position - $signed(qty);
      state.notional += notional_add;
      risk_instr[venue][instr] = state;
      risk_sess[session].tokens--;
      window_used[session] += rs.order_bytes;
      queue_room[session]--;
      log_room--;

      order = new();
      order.order_id = order_id++;
      order.venue = venue;
      order.session = session;
      order.port = rs.port;
      order.mode = rs.mode;
      order.side = side;
      order.price = price;
      order.qty = qty;
      order.seq = msg_seq;
      order.key = key;
      order.instr = instr;
      order.rule = rule_index;
      order.trig_port = frame.port;
      order.trig_frame = frame.frame_id;
      order.trig_good = trigger_good(frame);
      order.trailer = trailer_bytes(frame);
      order.payload_len = accepted_payload(session);
      order.trigger = frame;
      order.timed = timed;
      orders[session].push_back(order);
      if (verbose)
        $display(
            "model: order %0d frame %0d (port %0d) seq %0d key %h instr %0d rule %0d session %0d side %0d price %0d qty %0d",
            order.order_id,
            order.trig_frame,
            order.trig_port,
            msg_seq,
            key,
            instr,
            rule_index,
            session,
            side,
            price,
            qty
        );
      all_orders.push_back(order);
    endfunction

    // An order keeps its trigger's verdict however many frames its trigger port receives
    // while it waits, so only the trigger frame itself decides.
    function automatic bit trigger_good(tb_frame frame);
      return rx_parse(frame.data, max_frame).verdict == VERDICT_GOOD && !frame.corrupt &&
          !frame.cancel && !frame.errored;
    endfunction

    // bytes after the IPv4 datagram and the padding to 60 bytes, before the FCS
    function automatic int trailer_bytes(tb_frame frame);
      rx_info_t info = rx_parse(frame.data, max_frame);
      int datagram_end;
      if (info.reason != PR_FEED || info.cut) return 0;
      datagram_end = (info.payload_end > 60) ? info.payload_end : 60;
      return (frame.data.size() - 4 > datagram_end) ? frame.data.size() - 4 - datagram_end : 0;
    endfunction

    // The release rule counts on the trigger frame ending at its IPv4 length, so an abortable
    // order of a longer frame may be aborted once for a pending verdict. It keeps its sequence
    // range and IPv4 ID and is sent again whole once its trigger is good.
    function automatic bit may_retry(ref_order order);
      return order.mode == MODE_ABORTABLE && order.trailer > 0 && order.attempts == 0;
    endfunction

    // The payload length of the template committed when the order is accepted, 0 before the
    // first commit. Tests that change a template between orders compare the log with it.
    function automatic int accepted_payload(int session);
      return committed[session] ? payload_length(templates[session]) : 0;
    endfunction

    // Host frame reservations come in trigger order with the decisions around them. Any refusal
    // holds the session, and every later request of it is refused with the reason that set the
    // hold until the host releases it. A frame that names another order port than its session's
    // is refused with REJ_WRONG_PORT. Returns the reason, REJ_NONE when granted.
    int port_refusals;

    function automatic int host_request(int session, int port, int bytes);
      int reason = REJ_NONE;
      if (host_held[session]) reason = held_reason[session];
      else if (port != NUM_FEED_PORTS + risk_sess[session].port) reason = REJ_WRONG_PORT;
      else if (session_down[session]) reason = REJ_SESSION_DOWN;
      else if (port_down[risk_sess[session].port]) reason = REJ_LINK;
      else if (check_window && window_used[session] + bytes > longint'(sessions[session].peer_wnd))
        reason = REJ_WINDOW;
      if (reason == REJ_NONE) begin
        window_used[session] += bytes;
        return reason;
      end
      host_held[session] = 1;
      held_reason[session] = reason;
      if (reason == REJ_WRONG_PORT) port_refusals++;
      raise_ord_event(FEV_HOST_REFUSED, session, 64'(port), reason);
      return reason;
    endfunction

    function automatic bit host_fits(int session, int bytes);
      if (host_held[session] || session_down[session] || port_down[risk_sess[session].port]) return 0;
      return !(check_window && window_used[session] + bytes > longint'(sessions[session].peer_wnd));
    endfunction

    function automatic void host_release(int session);
      host_held[session] = 0;
    endfunction

    function automatic void raise_ord_event(int kind, int session, logic [63:0] first,
                                            logic [31:0] count);
      ref_event ev = new();
      ev.kind = kind;
      ev.venue = 0;
      ev.session = session;
      ev.first_seq = first;
      ev.count = count;
      ord_events.push_back(ev);
    endfunction

    // an RST or FIN from the exchange
    function automatic void session_closed(int session, logic [31:0] seq, logic [7:0] flags);
      session_down[session] = 1;
      raise_ord_event(FEV_SESSION_DOWN, session, 64'(seq), 32'(flags));
    endfunction

    // The refill groups of a session follow its last table write every INTERVAL + 1 cycles.
    // The testbench does not see the write's result cycle, so tests keep decisions and host
    // items well away from every refill.
    function automatic void session_written(int session, longint cycle);
      refill_base[session]  = cycle - 8;
      refills_done[session] = 0;
    endfunction

    function automatic longint next_refill(int session);
      longint period = longint'(risk_sess[session].interval) + 1;
      return refill_base[session] + period * ((now - refill_base[session]) / period + 1);
    endfunction

    function automatic void apply_refill(int session);
      risk_session_t rs = risk_sess[session];
      longint period = longint'(rs.interval) + 1;
      longint due = (now > refill_base[session]) ? (now - refill_base[session]) / period : 0;
      longint tokens = rs.tokens;
      if (due <= refills_done[session]) return;
      tokens += longint'(rs.refill) * (due - refills_done[session]);
      risk_sess[session].tokens = int'((tokens > rs.depth) ? rs.depth : tokens);
      refills_done[session] = due;
    endfunction

    function automatic void adjust_session(int session, bit tokens_set, int tokens, int released);
      apply_refill(session);
      if (tokens_set) risk_sess[session].tokens = tokens;
      window_used[session] -= released;
    endfunction

    // places of queue and log room that the orders still held take, once the rest have left
    function automatic void settle_rooms(bit log_drained);
      int held = 0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        int waiting = 0;
        foreach (orders[s][i]) if (orders[s][i].mode != MODE_ABORTABLE || orders[s][i].trig_good) waiting++;
        queue_room[s] = 4 - waiting;
        held += waiting;
      end
      if (log_drained) log_room = LOG_ORDERS - held;
    endfunction

    function automatic void adjust_instr(int venue, int instr, int pos_op,
                                         logic signed [31:0] position, int notional_op,
                                         logic [63:0] notional, bit ref_set,
                                         logic signed [31:0] ref_px, bit profile_set,
                                         logic [7:0] profile);
      risk_instr_t state = get_risk(venue, instr);
      if (pos_op == 1) state.position = position;
      else if (pos_op == 2) state.position += position;
      if (notional_op == 1) state.notional = notional;
      else if (notional_op == 2) state.notional += notional;
      if (ref_set) state.ref_px = ref_px;
      if (profile_set) state.profile = profile;
      risk_instr[venue][instr] = state;
    endfunction

    // a session table write reloads the TCP state and clears the down flag
    function automatic void session_reload(int session);
      session_down[session] = 0;
      window_used[session]  = 0;
    endfunction

    function automatic int payload_length(template_t t);
      return t.frame.size() - t.tcp_ofs - 4 * int'(t.frame[t.tcp_ofs+12][7:4]);
    endfunction

    // an order frame as ord sends it, given the allocated sequence and ID
    function automatic bytes_t order_frame(ref_order order, logic [31:0] seq, logic [15:0] id);
      template_t t = templates[order.session];
      bytes_t frame = t.frame;
      int pos;
      if (t.field[TF_SEQ][7]) put_be(frame, t.field[TF_SEQ][6:0], 4, seq);
      if (t.field[TF_ACK][7]) put_be(frame, t.field[TF_ACK][6:0], 4, ack_reg[order.session]);
      if (t.field[TF_WINDOW][7])
        put_be(frame, t.field[TF_WINDOW][6:0], 2, window_reg[order.session]);
      if (t.field[TF_IPID][7]) put_be(frame, t.field[TF_IPID][6:0], 2, id);
      if (t.field[TF_PRICE][7]) put_be(frame, t.field[TF_PRICE][6:0], 4, order.price);
      if (t.field[TF_QTY][7]) put_be(frame, t.field[TF_QTY][6:0], 4, order.qty);
      if (t.field[TF_SIDE][7])
        frame[t.field[TF_SIDE][6:0]] = order.side == SIDE_BUY ? t.buy_byte : t.sell_byte;
      if (t.field[TF_KEY][7]) put_be(frame, t.field[TF_KEY][6:0], 4, order.key);
      if (t.field[TF_TOKEN][7]) put_be(frame, t.field[TF_TOKEN][6:0], 4, order.order_id);
      fill_checksums(frame, t.ip_ofs, t.tcp_ofs, t.field[TF_IP_CSUM], t.field[TF_TCP_CSUM]);
      return frame;
    endfunction

    // RFC 1071 checksums of a frame with the fields in place
    function automatic void fill_checksums(ref bytes_t frame, input int ip_ofs, input int tcp_ofs,
                                           input int ip_field, input int tcp_field);
      logic [31:0] pseudo;
      int tcp_len = frame.size() - tcp_ofs;
      if (ip_field[7]) begin
        put_be(frame, ip_field[6:0], 2, 0);
        put_be(frame, ip_field[6:0], 2, ~ones_sum(frame, ip_ofs, tcp_ofs - ip_ofs));
      end
      if (tcp_field[7]) begin
        put_be(frame, tcp_field[6:0], 2, 0);
        pseudo = 32'(ones_sum(frame, ip_ofs + 12, 8)) + 32'd6 + 32'(tcp_len);
        put_be(frame, tcp_field[6:0], 2, ~ones_sum(frame, tcp_ofs, tcp_len, pseudo));
      end
    endfunction

    // a session host frame as ord sends it
    function automatic bytes_t host_frame(int session, bytes_t frame, int ip_ofs, int tcp_ofs,
                                          logic [31:0] seq, logic [15:0] id);
      bytes_t out = frame;
      put_be(out, tcp_ofs + 4, 4, seq);
      put_be(out, tcp_ofs + 8, 4, ack_reg[session]);
      put_be(out, tcp_ofs + 14, 2, window_reg[session]);
      put_be(out, ip_ofs + 4, 2, id);
      fill_checksums(out, ip_ofs, tcp_ofs, 32'h80 | (ip_ofs + 10), 32'h80 | (tcp_ofs + 16));
      return out;
    endfunction

  endclass

endpackage
