module tb_feed;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  `include "feed_bench.svh"

  // test options
  string test_name;
  string mode;
  string frame_size;
  string carry_mode;
  int hold_cycles;
  int packets;
  int stall_percent;
  bit verbose;
  int seed;
  int verdict_delay = 0;
  int settle_percent = 0;

  // reference model state
  desc_t active_desc[32][8];
  desc_t shadow_desc[32][8];
  bit active_type_en[32];
  bit [2:0] active_type_op[32];
  bit shadow_type_en[32];
  bit [2:0] shadow_type_op[32];

  typedef struct {
    longint unsigned seq;
    int              tag;
    int              type_index;
    bit              known;
    bit              malformed;
    int              op;
    bit [7:0]        fmask;
    logic [63:0]     field[8];
    int              field_ofs[8];
    int              type_ofs;
    int              frame_id;
    int              port;
    logic [63:0]     rx_ts;
    int              other_frame_id;
    logic [63:0]     other_rx_ts;
    int              vstate;
  } exp_msg_t;

  typedef struct {
    int              kind;
    longint unsigned first;
    longint unsigned count;
  } exp_event_t;

  exp_msg_t exp_msgs[$];
  exp_event_t exp_events[$];

  longint unsigned model_expected;
  bit model_enable;
  int model_tag;
  int model_count[string];

  class packet;
    byte unsigned data[$];
    bit good;
    bit cut;
    int frame_id;
    logic [63:0] rx_ts;
    // stamp its messages must carry, or -1 where the case does not fix it
    int vstate = -1;
    // 1 for a waiting verdict settled good, 2 for one cancelled, 0 for a final verdict
    int settle_fate = 0;
  endclass

  function automatic logic [63:0] model_field(packet p, int first, desc_t d);
    logic [63:0] value;
    int w;
    w = width_bytes(d.width);
    value = '0;
    for (int i = 0; i < w; i++) begin
      if (d.little) value[8*i+:8] = p.data[first+i];
      else value = {value[55:0], p.data[first+i]};
    end
    if (d.sgn && value[8*w-1] && w < 8) begin
      value = value | ~((64'd1 << (8 * w)) - 1);
    end
    return value;
  endfunction

  function automatic void add_event(int kind, longint unsigned first, longint unsigned count);
    exp_event_t e;
    e.kind  = kind;
    e.first = first;
    e.count = (count > 64'hffff_ffff) ? 64'hffff_ffff : count;
    exp_events.push_back(e);
  endfunction

  function automatic void bump(string name);
    if (!model_count.exists(name)) model_count[name] = 0;
    model_count[name]++;
  endfunction

  // independent decoder: judges a line A packet and predicts its messages and events
  function automatic void model_packet(packet p);
    longint unsigned seq;
    longint unsigned first_shown;
    int count;
    int skip;
    int pos;
    int shown;
    int len;
    bit cut_short;
    cut_short = 0;
    len = p.data.size();
    if (len < 12) begin
      bump("malformed");
      return;
    end
    seq = 0;
    for (int i = 0; i < 8; i++) seq = {seq[55:0], p.data[i]};
    count = {p.data[8], p.data[9]};
    if (verbose)
      $display(
          "model frame %0d seq %0d count %0d len %0d good %0d cut %0d expected %0d",
          p.frame_id,
          seq,
          count,
          len,
          p.good,
          p.cut,
          model_expected
      );
    if (!model_enable) begin
      bump("dropped");
      return;
    end
    if (count == 0 || seq + count <= model_expected) begin
      bump("duplicates");
      return;
    end
    if (seq <= model_expected) begin
      skip = int'(model_expected - seq);
    end else if (p.good) begin
      add_event(FEV_GAP, model_expected, seq - model_expected);
      bump("gaps");
      model_expected = seq;
      skip = 0;
    end else begin
      bump("dropped");
      return;
    end
    bump("packets");
    first_shown = seq + skip;
    shown = 0;
    pos = 12;
    for (int i = 0; i < count; i++) begin
      int mlen;
      int type_byte;
      bit known;
      bit bad;
      bit show;
      exp_msg_t m;
      if (pos + 3 > len) begin
        if (p.cut) begin
          cut_short = 1;
        end else begin
          add_event(FEV_MALFORMED, seq + ((i > skip) ? i : skip), count - ((i > skip) ? i : skip));
          bump("malformed");
          bump("accepted_malformed");
        end
        break;
      end
      mlen = {p.data[pos], p.data[pos+1]};
      type_byte = p.data[pos+2];
      known = type_byte < 32 && active_type_en[type_byte];
      bad = mlen < 3;
      if (known) begin
        for (int d = 0; d < 8; d++) begin
          if (active_desc[type_byte][d].en && active_desc[type_byte][d].offset + width_bytes(
                  active_desc[type_byte][d].width
              ) > mlen)
            bad = 1;
        end
      end
      show = i >= skip;
      m = '{default: '0};
      m.seq = seq + i;
      m.tag = model_tag;
      m.type_index = type_byte % 32;
      m.known = known;
      m.malformed = bad || (pos + mlen > len);
      m.op = known ? active_type_op[type_byte] : 0;
      m.type_ofs = pos + 2;
      m.frame_id = p.frame_id;
      m.port = PORT_A;
      m.rx_ts = p.rx_ts;
      m.other_frame_id = -1;
      m.vstate = p.vstate;
      if (known && !bad) begin
        for (int j = 0; j < 8; j++) begin
          bit taken;
          taken = 0;
          for (int d = 0; d < 8; d++) begin
            desc_t dd;
            dd = active_desc[type_byte][d];
            if (dd.en && dd.slot == j && !taken) begin
              int last;
              taken = 1;
              last  = pos + dd.offset + width_bytes(dd.width) - 1;
              if (last < len) begin
                m.fmask[j] = 1;
                m.field[j] = model_field(p, pos + dd.offset, dd);
                m.field_ofs[j] = last;
              end
            end
          end
        end
      end
      if (show) begin
        exp_msgs.push_back(m);
        model_tag = (model_tag + 1) % 16;
        shown++;
        bump("messages");
        if (!known) bump("unknown");
        model_expected = seq + i + 1;
      end
      if (m.malformed) begin
        // a cut frame leaves the rest of its range to the other line
        if (p.cut && !bad) begin
          cut_short = 1;
        end else begin
          add_event(FEV_MALFORMED, seq + ((i > skip) ? i : skip), count - ((i > skip) ? i : skip));
          bump("malformed");
          bump("accepted_malformed");
        end
        break;
      end
      pos += mlen;
    end
    if (!cut_short) model_expected = seq + count;
    if (!p.good && shown > 0) begin
      add_event(FEV_TAINTED, first_shown, shown);
      bump("tainted");
    end
  endfunction

  // line drivers
  typedef struct {
    dzh_payload_beat_t payload;
    dzh_verdict_t      verdict;
    dzh_settle_t       settle;
    bit                ts_set;
    logic [63:0]       ts_value;
  } drive_t;

  drive_t drive_a[$];
  drive_t drive_b[$];
  longint byte_cycle[longint];
  longint good_verdict_cycle[int];

  // frames whose verdict waits, by port and frame id
  bit waiting_frames[int];

  function automatic void note_drive(drive_t e);
    // a verdict can come a cycle before the only beat of its payload
    if (e.payload.valid && e.payload.first &&
        !(good_verdict_cycle.exists(int'(e.payload.frame_id)) &&
          good_verdict_cycle[int'(e.payload.frame_id)] == cycle - 1))
      good_verdict_cycle.delete(int'(e.payload.frame_id));
    if (e.verdict.valid && e.verdict.good && !e.verdict.waiting)
      good_verdict_cycle[int'(e.verdict.frame_id)] = cycle;
    if (e.verdict.valid && e.verdict.good && e.verdict.waiting)
      waiting_frames[(int'(e.verdict.port)<<16)|int'(e.verdict.frame_id)] = 1;
    if (e.settle.valid) begin
      int keys[$];
      foreach (waiting_frames[k]) keys.push_back(k);
      foreach (keys[i]) begin
        int id;
        id = keys[i] & 16'hffff;
        if ((keys[i] >> 16) == int'(e.settle.port) &&
            16'(id - int'(e.settle.first_id)) <= 16'(e.settle.last_id - e.settle.first_id)) begin
          if (!e.settle.cancel) good_verdict_cycle[id] = cycle;
          waiting_frames.delete(keys[i]);
        end
      end
    end
  endfunction

  // Settle events of the waiting verdicts of each port. Waiting frames of one fate form a run,
  // which one event settles when the next packet of the port starts, so the event always comes
  // after the verdicts it covers. The ranges of a port follow each other, and the frames with a
  // final verdict between runs lie inside them.
  int settle_run[2][$];
  bit settle_run_cancel[2];
  bit settle_started[2];
  logic [15:0] settle_last[2];
  int settle_events[2] = '{0, 0};
  int settle_run_max;
  int settle_close_percent;

  // waiting records that went through the record RAM of line A
  int settle_ram_writes = 0;
  int settle_ram_reads = 0;

  always @(posedge clk) begin
    if (!rst && u_dut.u_line_a.slot_take) settle_ram_writes++;
    if (!rst && u_dut.u_line_a.record_inflight &&
        u_dut.u_line_a.record_ram_rdata.packet.verdict_waiting)
      settle_ram_reads++;
  end

  function automatic dzh_settle_t settle_close(int port);
    dzh_settle_t settle;
    int line;
    line = port - PORT_A;
    settle = '0;
    settle.valid = 1;
    settle.cancel = settle_run_cancel[line];
    settle.port = PORT_W'(port);
    settle.first_id = settle_started[line] ? settle_last[line] + 1'b1 : 16'(settle_run[line][0]);
    settle.last_id = 16'(settle_run[line][$]);
    settle_started[line] = 1;
    settle_last[line] = settle.last_id;
    settle_run[line].delete();
    settle_events[settle.cancel]++;
    return settle;
  endfunction

  task automatic settle_flush();
    drive_t e;
    e = idle_entry();
    if (settle_run[0].size() != 0) begin
      e.settle = settle_close(PORT_A);
      drive_a.push_back(e);
    end
  endtask

  function automatic int beat_bytes();
    int r;
    r = $urandom_range(0, 99);
    if (mode == "line10") return 4;
    if (mode == "line25") return 10;
    if (mode == "10g") return (r < 85) ? $urandom_range(3, 4) : $urandom_range(5, 8);
    if (mode == "25g") return (r < 85) ? $urandom_range(9, 10) : $urandom_range(11, 16);
    return $urandom_range(1, 16);
  endfunction

  function automatic drive_t idle_entry();
    drive_t e;
    e.payload  = '0;
    e.verdict  = '0;
    e.settle   = '0;
    e.ts_set   = 0;
    e.ts_value = '0;
    return e;
  endfunction

  task automatic schedule(ref drive_t q[$], input packet p, input int port, input int idle_percent);
    drive_t e;
    int ofs;
    int len;
    bit first;
    len = p.data.size();

    e = idle_entry();
    e.ts_set = 1;
    e.ts_value = p.rx_ts;
    if (settle_run[port-PORT_A].size() != 0 &&
        ((p.settle_fate != 0 && (p.settle_fate == 2) != settle_run_cancel[port-PORT_A]) ||
         settle_run[port-PORT_A].size() >= settle_run_max ||
         $urandom_range(0, 99) < settle_close_percent)) begin
      e.settle = settle_close(port);
    end
    q.push_back(e);
    repeat (frame_size != "" ? 2 : $urandom_range(4, 8)) q.push_back(idle_entry());

    ofs   = 0;
    first = 1;
    while (first || ofs < len) begin
      int lane;
      int n;
      lane = first ? $urandom_range(0, 15) : 0;
      n = beat_bytes();
      if (n > 16 - lane) n = 16 - lane;
      if (n > len - ofs) n = len - ofs;
      if (!first && $urandom_range(0, 99) < idle_percent) q.push_back(idle_entry());
      e = idle_entry();
      e.payload.valid = 1;
      e.payload.first = first;
      e.payload.last = (ofs + n == len) && !p.cut;
      e.payload.port = PORT_W'(port);
      e.payload.frame_id = FRAME_ID_W'(p.frame_id);
      e.payload.pofs = OFS_W'(ofs - lane);
      for (int i = 0; i < n; i++) begin
        e.payload.keep[lane+i] = 1;
        e.payload.data[lane+i] = p.data[ofs+i];
      end
      q.push_back(e);
      ofs += n;
      first = 0;
    end
    if (p.cut) begin
      e = idle_entry();
      e.payload.valid = 1;
      e.payload.last = 1;
      e.payload.cut = 1;
      e.payload.port = PORT_W'(port);
      e.payload.frame_id = FRAME_ID_W'(p.frame_id);
      e.payload.pofs = OFS_W'(len);
      q.push_back(e);
    end

    repeat (frame_size != "" ? 1 : $urandom_range(1, 3)) q.push_back(idle_entry());
    repeat (verdict_delay) q.push_back(idle_entry());
    e = idle_entry();
    e.verdict.valid = 1;
    e.verdict.good = p.good || p.settle_fate != 0;
    e.verdict.waiting = p.settle_fate != 0;
    e.verdict.reason = e.verdict.good ? VERDICT_GOOD : VERDICT_FCS;
    e.verdict.port = PORT_W'(port);
    e.verdict.frame_id = FRAME_ID_W'(p.frame_id);
    q.push_back(e);
    if (p.settle_fate != 0) begin
      settle_run[port-PORT_A].push_back(p.frame_id);
      settle_run_cancel[port-PORT_A] = p.settle_fate == 2;
    end
    repeat (2) q.push_back(idle_entry());
  endtask

  always @(negedge clk) begin
    drive_t e;
    if (rst) begin
      line_a.payload <= '0;
      line_a.verdict <= '0;
      line_a.settle  <= '0;
      line_b.payload <= '0;
      line_b.verdict <= '0;
      line_b.settle  <= '0;
    end else begin
      e = (drive_a.size() != 0) ? drive_a.pop_front() : idle_entry();
      note_drive(e);
      line_a.payload <= e.payload;
      line_a.verdict <= e.verdict;
      line_a.settle  <= e.settle;
      if (e.ts_set) ts.rx_ts[PORT_A] <= e.ts_value;
      if (e.payload.valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (e.payload.keep[l]) begin
            byte_cycle[(longint'(e.payload.frame_id)<<16)|longint'(14'(e.payload.pofs+l))] = cycle;
          end
        end
      end
      e = (drive_b.size() != 0) ? drive_b.pop_front() : idle_entry();
      note_drive(e);
      if (e.payload.valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (e.payload.keep[l]) begin
            byte_cycle[(longint'(e.payload.frame_id)<<16)|longint'(14'(e.payload.pofs+l))] = cycle;
          end
        end
      end
      line_b.payload <= e.payload;
      line_b.verdict <= e.verdict;
      line_b.settle  <= e.settle;
      if (e.ts_set) ts.rx_ts[PORT_B] <= e.ts_value;
    end
  end

  // book back-pressure
  int stall_left = 0;
  always @(negedge clk) begin
    if (rst || stall_percent == 0) begin
      msg.stall <= 1'b0;
    end else begin
      if (stall_left == 0 && $urandom_range(0, 99) < stall_percent)
        stall_left = $urandom_range(1, 4);
      msg.stall <= stall_left != 0;
      if (stall_left != 0) stall_left--;
    end
  end

  // message monitor
  bit open_valid = 0;
  exp_msg_t open_msg;
  longint open_cycle[8];
  longint open_start_cycle;

  function automatic longint expected_cycle(exp_msg_t m, int ofs);
    longint key;
    key = (longint'(m.frame_id % 65536) << 16) | longint'(ofs);
    if (!byte_cycle.exists(key)) return -1;
    return byte_cycle[key] + LATENCY;
  endfunction

  longint latency_min = 1000;
  longint latency_max = 0;

  function automatic void check_timing(string what, longint got, longint want);
    if (want >= 0) begin
      if (got - want + LATENCY < latency_min) latency_min = got - want + LATENCY;
      if (got - want + LATENCY > latency_max) latency_max = got - want + LATENCY;
    end
    if (want < 0) begin
      fail($sformatf("%s: no drive time recorded", what));
    end else if (test_name == "latency" && got != want) begin
      fail($sformatf("%s: shown in cycle %0d, fixed latency gives %0d", what, got, want));
    end else if (got < want) begin
      fail($sformatf("%s: shown in cycle %0d, before cycle %0d", what, got, want));
    end
  endfunction

  int vstate_good_count = 0;
  int vstate_pending_count = 0;

  function automatic void close_message();
    exp_msg_t e;
    open_valid = 0;
    if (exp_msgs.size() == 0) begin
      fail($sformatf("unexpected message seq %0d", open_msg.seq));
      return;
    end
    e = exp_msgs.pop_front();
    if (e.other_frame_id >= 0 && open_msg.frame_id == e.other_frame_id) begin
      e.frame_id = e.other_frame_id;
      e.port = PORT_B;
      e.rx_ts = e.other_rx_ts;
    end
    if (open_msg.seq != e.seq || open_msg.tag != e.tag || open_msg.type_index != e.type_index ||
        open_msg.known != e.known || open_msg.malformed != e.malformed || open_msg.op != e.op ||
        open_msg.frame_id != e.frame_id || open_msg.port != e.port || open_msg.rx_ts != e.rx_ts ||
        open_msg.fmask != e.fmask) begin
      fail($sformatf(
           "message got seq %0d tag %0d type %0d known %0d bad %0d op %0d frame %0d mask %b, expected seq %0d tag %0d type %0d known %0d bad %0d op %0d frame %0d mask %b",
           open_msg.seq,
           open_msg.tag,
           open_msg.type_index,
           open_msg.known,
           open_msg.malformed,
           open_msg.op,
           open_msg.frame_id,
           open_msg.fmask,
           e.seq,
           e.tag,
           e.type_index,
           e.known,
           e.malformed,
           e.op,
           e.frame_id,
           e.fmask
           ));
      return;
    end
    check_timing($sformatf("start of seq %0d", e.seq), open_start_cycle, expected_cycle(
                 e, e.type_ofs));

    // verdict state
    if (open_msg.vstate == VSTATE_GOOD) begin
      if (!good_verdict_cycle.exists(open_msg.frame_id) ||
          good_verdict_cycle[open_msg.frame_id] >= open_start_cycle) begin
        fail($sformatf("seq %0d stamped good before a good verdict of frame %0d", e.seq,
                       open_msg.frame_id));
      end
    end else if (open_msg.vstate != VSTATE_PENDING) begin
      fail($sformatf("seq %0d stamped with state %0d", e.seq, open_msg.vstate));
    end
    if (e.vstate >= 0 && open_msg.vstate != e.vstate) begin
      fail($sformatf("seq %0d stamped %0d, expected %0d", e.seq, open_msg.vstate, e.vstate));
    end
    if (open_msg.vstate == VSTATE_GOOD) vstate_good_count++;
    else vstate_pending_count++;
    for (int j = 0; j < 8; j++) begin
      if (e.fmask[j]) begin
        if (open_msg.field[j] !== e.field[j]) begin
          fail($sformatf(
               "seq %0d slot %0d value %h, expected %h", e.seq, j, open_msg.field[j], e.field[j]));
        end
        check_timing($sformatf("seq %0d slot %0d", e.seq, j), open_cycle[j], expected_cycle(
                     e, (e.field_ofs[j] > e.type_ofs) ? e.field_ofs[j] : e.type_ofs));
      end
    end
  endfunction

  function automatic void take_fields(dzh_msg_slot_t s);
    for (int j = 0; j < 8; j++) begin
      if (s.field_valid[j]) begin
        if (open_msg.fmask[j]) fail($sformatf("seq %0d slot %0d shown twice", open_msg.seq, j));
        open_msg.fmask[j] = 1;
        open_msg.field[j] = s.field[j];
        open_cycle[j] = cycle;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst) begin
      open_valid = 0;
    end else begin
      if (msg.msg[0].valid) begin
        if (!open_valid) fail("slot 0 shows no open message");
        else if (msg.msg[0].seq != open_msg.seq) fail("slot 0 shows another message");
        else begin
          take_fields(msg.msg[0]);
          if (msg.msg[0].malformed) open_msg.malformed = 1;
          if (msg.msg[0].last) close_message();
        end
      end
      if (msg.msg[1].valid) begin
        if (open_valid)
          fail($sformatf("message seq %0d still open at the next start", open_msg.seq));
        open_valid = 1;
        open_msg = '{default: '0};
        open_msg.seq = msg.msg[1].seq;
        open_msg.tag = msg.msg[1].tag;
        open_msg.type_index = msg.msg[1].type_index;
        open_msg.known = msg.msg[1].known;
        open_msg.malformed = msg.msg[1].malformed;
        open_msg.op = msg.msg[1].book_op;
        open_msg.frame_id = msg.msg[1].frame_id;
        open_msg.port = msg.msg[1].port;
        open_msg.rx_ts = msg.msg[1].rx_ts;
        open_msg.vstate = int'(msg.msg[1].vstate);
        open_start_cycle = cycle;
        take_fields(msg.msg[1]);
        if (msg.msg[1].last) close_message();
      end
    end
  end

  // event monitor
  always @(negedge clk) begin
    dzh_feed_event_t ev;
    ev = hostq.event_in[VENUE];
    if (!rst && ev.valid) begin
      if (verbose)
        $display("@%0d event kind %0d first %0d count %0d", cycle, ev.kind, ev.first_seq, ev.count);
      // a cancel settles a packet long after later packets raised their events
      if (settle_percent != 0) begin
        int found;
        found = -1;
        foreach (exp_events[i]) begin
          if (found < 0 && int'(ev.kind) == exp_events[i].kind &&
              ev.first_seq == exp_events[i].first && 64'(ev.count) == exp_events[i].count)
            found = i;
        end
        if (found < 0 || ev.venue != VENUE_W'(VENUE) || ev.session != '0)
          fail($sformatf(
               "unexpected event kind %0d first %0d count %0d", ev.kind, ev.first_seq, ev.count));
        else exp_events.delete(found);
      end else if (exp_events.size() == 0) begin
        fail($sformatf(
             "unexpected event kind %0d first %0d count %0d", ev.kind, ev.first_seq, ev.count));
      end else begin
        exp_event_t e;
        e = exp_events.pop_front();
        if (int'(ev.kind) != e.kind || ev.first_seq != e.first || 64'(ev.count) != e.count ||
            ev.venue != VENUE_W'(VENUE) || ev.session != '0) begin
          fail($sformatf(
               "event kind %0d first %0d count %0d, expected kind %0d first %0d count %0d",
               ev.kind,
               ev.first_seq,
               ev.count,
               e.kind,
               e.first,
               e.count
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (verbose && !rst && u_dut.head.valid) begin
      $display(
          "@%0d head frame %0d lo %0d count %0d eop %0d take %0d done %0d q %0d src %0d%0d rd_row %0d wr_row %0d stall %0d data %h",
          cycle, u_dut.head.packet.frame_id, u_dut.head.lo, u_dut.head.count, u_dut.head.eop,
          u_dut.walk_take, u_dut.walk_done, u_dut.u_line_a.queue_count, u_dut.u_line_a.from_queue,
          u_dut.u_line_a.from_write, u_dut.u_line_a.rd_row, u_dut.u_line_a.write_row, msg.stall,
          u_dut.head.data);
    end
  end

  always @(posedge clk) begin
    if (verbose && !rst && (u_dut.arb_drop != 0 || u_dut.drop_line != 0)) begin
      $display("@%0d drop arb %b line %b head frame %0d/%0d cut %b", cycle, u_dut.arb_drop,
               u_dut.drop_line, u_dut.head_line[0].packet.frame_id,
               u_dut.head_line[1].packet.frame_id, {u_dut.head_line[1].cut, u_dut.head_line[0].cut
               });
    end
  end

  task automatic write_tables();
    logic [255:0] rdata;
    for (int t = 0; t < 32; t++) begin
      logic [255:0] w;
      w = '0;
      w[0] = shadow_type_en[t];
      w[6:4] = shadow_type_op[t];
      tbl_access(1, TBL_MSG_TYPE, VENUE * 32 + t, w, rdata);
      for (int d = 0; d < 8; d++) begin
        tbl_access(1, TBL_FIELD_DESC, VENUE * 256 + t * 8 + d, desc_word(shadow_desc[t][d]), rdata);
      end
    end
  endtask

  task automatic commit_tables();
    logic [31:0] status;
    int polls;
    csr_write(venue_addr(8'(VENUE), FEED_COMMIT), 32'h1);
    polls = 0;
    do begin
      csr_read(venue_addr(8'(VENUE), FEED_STATUS), status);
      polls++;
    end while (status[FEED_STATUS_COMMIT_PENDING_LSB] && polls < 50);
    if (status[FEED_STATUS_COMMIT_PENDING_LSB]) fail("commit never made");
    active_desc = shadow_desc;
    active_type_en = shadow_type_en;
    active_type_op = shadow_type_op;
  endtask

  task automatic set_expected(longint unsigned value);
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value[31:0]);
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_HI), value[63:32]);
    model_expected = value;
  endtask

  // stimulus
  function automatic void random_templates(bit fixed_key, int span);
    for (int t = 0; t < 32; t++) begin
      shadow_type_en[t] = $urandom_range(0, 9) < 8;
      shadow_type_op[t] = 3'($urandom_range(0, 5));
      for (int d = 0; d < 8; d++) begin
        desc_t x;
        x.en = $urandom_range(0, 9) < 6;
        x.little = $urandom_range(0, 1);
        x.sgn = $urandom_range(0, 1);
        x.width = 2'($urandom_range(0, 3));
        x.slot = 3'($urandom_range(0, 7));
        x.offset = 8'($urandom_range(0, 24));
        if (fixed_key) begin
          // key at offset 3, other fields inside the first span bytes
          if (d == 0) begin
            x.en = 1;
            x.slot = 0;
            x.width = (span < 8) ? 2'd1 : 2'd2;
            x.offset = 3;
          end else begin
            if (x.slot == 0) x.slot = 1;
            if (width_bytes(x.width) > span) x.width = 2'd0;
            x.offset = 8'($urandom_range(0, span - width_bytes(x.width)));
          end
        end
        shadow_desc[t][d] = x;
      end
    end
  endfunction

  function automatic int needed_length(int type_byte);
    int need;
    need = 3;
    if (type_byte < 32 && active_type_en[type_byte]) begin
      for (int d = 0; d < 8; d++) begin
        if (active_desc[type_byte][d].en && active_desc[type_byte][d].offset + width_bytes(
                active_desc[type_byte][d].width
            ) > need)
          need = active_desc[type_byte][d].offset + width_bytes(active_desc[type_byte][d].width);
      end
    end
    return need;
  endfunction

  int frame_counter = 1;
  int bad_percent;
  int malformed_percent;
  int min_length;

  function automatic int packet_count();
    if (frame_size == "big") return 91;
    if (frame_size == "small") return 1;
    return $urandom_range(1, 8);
  endfunction

  // packet header, sequence number and message count
  function automatic packet new_packet(longint unsigned seq, int count);
    packet p;
    p = new();
    p.good = 1;
    p.cut = 0;
    p.frame_id = frame_counter;
    frame_counter = (frame_counter + 1) % 65536;
    p.rx_ts = {$urandom(), $urandom()};
    for (int i = 7; i >= 0; i--) p.data.push_back(seq[8*i+:8]);
    p.data.push_back(count[15:8]);
    p.data.push_back(count[7:0]);
    p.data.push_back($urandom());
    p.data.push_back($urandom());
    return p;
  endfunction

  function automatic packet make_packet(longint unsigned seq, int count);
    packet p;
    p = new_packet(seq, count);
    for (int i = 0; i < count; i++) begin
      int type_byte;
      int mlen;
      int r;
      r = $urandom_range(0, 99);
      type_byte = (r < 90) ? $urandom_range(0, 31) : $urandom_range(32, 255);
      mlen = needed_length(type_byte);
      if (mlen < min_length) mlen = min_length;
      mlen += $urandom_range(0, 12);
      if (frame_size == "big") mlen = 16;
      if (frame_size == "small") mlen = 6;
      if ($urandom_range(0, 999) < malformed_percent * 10) begin
        mlen = (needed_length(type_byte) > 3 && $urandom_range(0, 1)) ?
            $urandom_range(3, needed_length(type_byte) - 1) : $urandom_range(0, 2);
      end
      p.data.push_back(mlen[15:8]);
      p.data.push_back(mlen[7:0]);
      p.data.push_back(type_byte[7:0]);
      for (int b = 3; b < mlen; b++) p.data.push_back($urandom());
    end
    if (frame_size == "" && $urandom_range(0, 3) == 0) begin
      repeat ($urandom_range(1, 5)) p.data.push_back($urandom());
    end
    return p;
  endfunction

  task automatic send_a(packet p);
    model_packet(p);
    schedule(drive_a, p, PORT_A, (test_name == "latency") ? 0 : 10);
  endtask

  task automatic send_b();
    packet p;
    p = make_packet(64'($urandom()), $urandom_range(1, 4));
    schedule(drive_b, p, PORT_B, 10);
    bump("dropped");
  endtask

  task automatic wait_drained(int quiet);
    int idle;
    idle = 0;
    while (idle < quiet) begin
      @(negedge clk);
      if (drive_a.size() == 0 && drive_b.size() == 0 && !open_valid) idle++;
      else idle = 0;
    end
  endtask

  task automatic random_traffic(int total);
    longint unsigned next;
    next = model_expected;
    for (int n = 0; n < total; n++) begin
      packet p;
      int count;
      int r;
      longint unsigned seq;
      count = packet_count();
      r = (test_name == "latency") ? 0 : $urandom_range(0, 99);
      if (r < 60) seq = next;
      else if (r < 70) seq = next - $urandom_range(1, 12);
      else if (r < 80) seq = next + $urandom_range(1, 6);
      else if (r < 88) seq = next - count - $urandom_range(0, 8);
      else seq = next + $urandom_range(0, 2);
      p = make_packet(seq, count);
      p.good = $urandom_range(0, 99) >= bad_percent;
      if (!p.good && $urandom_range(0, 3) == 0 && p.data.size() > 4) begin
        p.cut = 1;
        repeat ($urandom_range(1, p.data.size() - 1)) void'(p.data.pop_back());
      end else if ($urandom_range(0, 99) < malformed_percent && p.data.size() > 14) begin
        repeat ($urandom_range(1, 10)) void'(p.data.pop_back());
      end else if (malformed_percent != 0 && $urandom_range(0, 199) == 0) begin
        p.data.delete();
      end
      if (p.good && $urandom_range(0, 99) < settle_percent) begin
        p.settle_fate = ($urandom_range(0, 99) < 35) ? 2 : 1;
        p.good = p.settle_fate == 1;
      end
      send_a(p);
      if (seq + count > next) next = seq + count;

      // keep the drive queues short so that template changes meet idle lines
      while (drive_a.size() > 200) @(negedge clk);
    end
    settle_flush();
  endtask

  // both lines carry one logical stream, and each packet goes on A, B, both or neither. B is
  // shifted by a lag that changes sign between phases, and a copy on one line keeps the other
  // line idle for the same cycles so that the lag holds.
  task automatic ab_traffic(int total);
    longint unsigned seq;
    int lag;
    int frames_sent;
    bit prev_on_a;
    bit prev_on_b;
    bit prev_cut;
    prev_cut = 0;
    prev_on_a = 1;
    prev_on_b = 1;
    seq = model_expected;
    frames_sent = 0;
    lag = 0;
    for (int n = 0; n < total; n++) begin
      packet p;
      packet q;
      drive_t entries[$];
      int carry;
      int count;
      bit on_a;
      bit on_b;

      if (n % 20 == 0) begin
        int new_lag;
        new_lag = (n + 20 >= total) ? 0 : $urandom_range(0, 300) - 150;
        while (lag < new_lag) begin
          drive_b.push_back(idle_entry());
          lag++;
        end
        while (lag > new_lag) begin
          drive_a.push_back(idle_entry());
          lag--;
        end
      end

      count = packet_count();
      p = make_packet(seq, count);
      q = new();
      q.data = p.data;
      q.good = 1;
      q.cut = 0;
      q.frame_id = frame_counter;
      frame_counter = (frame_counter + 1) % 65536;
      q.rx_ts = {$urandom(), $urandom()};

      carry = $urandom_range(0, 99);
      if (carry_mode == "a") begin
        on_a = (n + 3 >= total) || carry < 90;
        on_b = 0;
      end else begin
        on_a = (n + 3 >= total) || carry < 80 || (carry >= 90 && carry < 95);
        on_b = (n + 3 >= total) || carry < 70 || (carry >= 80 && carry < 90);
      end

      // a bad copy is only certain to be judged against its own number when its line also
      // carried the packet before it, whole
      if (on_a != on_b && (on_a ? prev_on_a : prev_on_b) && !prev_cut && $urandom_range(
              0, 99
          ) < bad_percent) begin
        p.good = 0;
        q.good = 0;
        if ($urandom_range(0, 1)) begin
          p.cut = 1;
          q.cut = 1;
          repeat ($urandom_range(1, p.data.size() - 1)) void'(p.data.pop_back());
          q.data = p.data;
        end
      end
      prev_on_a = on_a;
      prev_on_b = on_b;
      prev_cut  = p.cut;

      entries.delete();
      schedule(entries, p, PORT_A, 10);
      foreach (entries[i]) begin
        drive_t e;
        e = entries[i];
        drive_a.push_back(on_a ? e : idle_entry());
        if (on_b) begin
          if (e.ts_set) e.ts_value = q.rx_ts;
          if (e.payload.valid) begin
            e.payload.port = PORT_W'(PORT_B);
            e.payload.frame_id = FRAME_ID_W'(q.frame_id);
          end
          if (e.verdict.valid) begin
            e.verdict.good = q.good;
            e.verdict.port = PORT_W'(PORT_B);
            e.verdict.frame_id = FRAME_ID_W'(q.frame_id);
          end
          drive_b.push_back(e);
        end else begin
          drive_b.push_back(idle_entry());
        end
      end
      frames_sent += int'(on_a) + int'(on_b);

      if (on_a || on_b) begin
        int first_new;
        first_new = exp_msgs.size();
        model_packet(on_a ? p : q);
        for (int i = first_new; i < exp_msgs.size(); i++) begin
          if (on_a && on_b) begin
            exp_msgs[i].other_frame_id = q.frame_id;
            exp_msgs[i].other_rx_ts = q.rx_ts;
          end else if (on_b) begin
            exp_msgs[i].port = PORT_B;
          end
        end
      end
      seq += count;
      while (drive_a.size() > 400 || drive_b.size() > 400) @(negedge clk);
    end
    model_count["frames"] = frames_sent;
  endtask

  task automatic run_ab_test();
    logic [31:0] value;
    int judged;
    int accepted_malformed;
    random_templates(0, 16);
    write_tables();
    commit_tables();
    set_expected({$urandom_range(0, 3), $urandom()} << 16);
    csr_write(venue_addr(8'(VENUE), FEED_HOLD), hold_cycles);
    line_a.link = '{block_lock: 1, link_up: 1, default: 0};
    line_b.link = '{
        block_lock: !$test$plusargs("b_down"),
        link_up: !$test$plusargs("b_down"),
        remote_fault: 1,
        default: 0
    };
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h1);
    model_enable = 1;
    ab_traffic(packets);

    // every gap still held near the end waits out its own hold, so drain until both lines are
    // empty rather than for one hold
    wait_drained(100);
    while (u_dut.empty_line != 2'b11) @(negedge clk);
    wait_drained(200);

    if (exp_msgs.size() != 0) fail($sformatf("%0d messages never shown", exp_msgs.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events never raised", exp_events.size()));

    // which copy wins is timing, so only totals are exact. An accepted packet that ends on a
    // malformed message counts in both PACKETS and MALFORMED.
    judged = 0;
    foreach (names_judged[i]) begin
      csr_read(venue_addr(8'(VENUE), names_judged[i]), value);
      judged += value;
    end
    accepted_malformed = model_count.exists("accepted_malformed") ?
        model_count["accepted_malformed"] : 0;
    if (judged != model_count["frames"] + accepted_malformed)
      fail($sformatf("%0d frames judged, %0d sent and %0d of them counted again as malformed",
                     judged, model_count["frames"], accepted_malformed));
    csr_read(venue_addr(8'(VENUE), FEED_GAPS), value);
    if (value != 32'(model_count.exists("gaps") ? model_count["gaps"] : 0))
      fail($sformatf("GAPS %0d", value));
    csr_read(venue_addr(8'(VENUE), FEED_DROPPED), value);
    if (value != 0) fail($sformatf("DROPPED %0d, no packet may be lost", value));
    csr_read(venue_addr(8'(VENUE), FEED_MESSAGES), value);
    if (value != 32'(model_count["messages"]))
      fail($sformatf("MESSAGES %0d, expected %0d", value, model_count["messages"]));
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != model_expected[31:0])
      fail($sformatf("EXPECTED_LO %h, model %h", value, model_expected[31:0]));
    $display("frames %0d messages %0d gaps %0d", model_count["frames"], model_count["messages"],
             model_count.exists("gaps") ? model_count["gaps"] : 0);
  endtask

  logic [15:0] names_judged[4] = '{FEED_PACKETS, FEED_DUPLICATES, FEED_DROPPED, FEED_MALFORMED};

  task automatic check_counters();
    logic [31:0] value;
    string names[9] = '{
        "duplicates",
        "gaps",
        "malformed",
        "unknown",
        "dropped",
        "tainted",
        "events_lost",
        "messages",
        "packets"
    };
    logic [15:0] offsets[9] = '{
        FEED_DUPLICATES,
        FEED_GAPS,
        FEED_MALFORMED,
        FEED_UNKNOWN,
        FEED_DROPPED,
        FEED_TAINTED,
        FEED_EVENTS_LOST,
        FEED_MESSAGES,
        FEED_PACKETS
    };
    for (int i = 0; i < 9; i++) begin
      int want;
      want = model_count.exists(names[i]) ? model_count[names[i]] : 0;
      csr_read(venue_addr(8'(VENUE), offsets[i]), value);
      if (value != 32'(want))
        fail($sformatf("counter %s is %0d, expected %0d", names[i], value, want));
      else $display("counter %-12s %0d", names[i], value);
    end
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != model_expected[31:0])
      fail($sformatf("EXPECTED_LO %h, model %h", value, model_expected[31:0]));
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_HI), value);
    if (value != model_expected[63:32])
      fail($sformatf("EXPECTED_HI %h, model %h", value, model_expected[63:32]));
  endtask

  task automatic run_traffic_test();
    bit fixed;
    int span;
    fixed = test_name == "latency";
    span  = (frame_size == "small") ? 6 : 16;
    random_templates(fixed, span);
    write_tables();
    commit_tables();
    set_expected({$urandom_range(0, 3), $urandom()} << 16);
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h1);
    model_enable = 1;

    random_traffic(packets / 2);

    if ($test$plusargs("reset_mid")) begin
      reset_in_traffic();
      write_tables();
      commit_tables();
      set_expected({$urandom_range(0, 3), $urandom()} << 16);
      csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h1);
      model_enable = 1;
      random_traffic(packets / 4);
    end

    // new shadow templates written under traffic, committed once the lines are idle
    random_templates(fixed, span);
    write_tables();
    wait_drained(40);
    commit_tables();
    random_traffic(packets - packets / 2);
    wait_drained(100);

    if (exp_msgs.size() != 0) fail($sformatf("%0d messages never shown", exp_msgs.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events never raised", exp_events.size()));
    check_counters();
    if (settle_percent != 0) begin
      $display("settle events: %0d good, %0d cancelled, %0d frames still waiting",
               settle_events[0], settle_events[1], waiting_frames.size());
      $display("waiting records through the record RAM: %0d written, %0d read back",
               settle_ram_writes, settle_ram_reads);
      if (settle_events[0] == 0 || settle_events[1] == 0 || waiting_frames.size() != 0)
        fail("settle events of both kinds must be driven and settle every waiting frame");
    end
  endtask

  // reset while bytes are in the line buffers and messages in the pipeline, then check that
  // the unit answers in the first cycle after reset and starts clean
  task automatic reset_in_traffic();
    logic [31:0] value;
    repeat ($urandom_range(20, 200)) @(negedge clk);
    rst = 1;
    drive_a.delete();
    drive_b.delete();
    repeat (3) @(negedge clk);
    exp_msgs.delete();
    exp_events.delete();
    model_count.delete();
    open_valid = 0;
    model_expected = 0;
    model_enable = 0;
    model_tag = 0;
    for (int t = 0; t < 32; t++) begin
      active_type_en[t] = 0;
      shadow_type_en[t] = 0;
      for (int d = 0; d < 8; d++) begin
        active_desc[t][d].en = 0;
        shadow_desc[t][d].en = 0;
      end
    end
    rst = 0;
    csr.req.valid = 1;
    csr.req.write = 0;
    csr.req.addr = venue_addr(8'(VENUE), FEED_DUPLICATES);
    u_csr_monitor.issue();
    @(negedge clk);
    csr.req = '0;
    @(negedge clk);
    if (csr.rdata[CSR_INDEX] != 0) fail("DUPLICATES not cleared by reset");
    check_counters();
    csr_read(venue_addr(8'(VENUE), FEED_CTRL), value);
    if (value != 0) fail("CTRL not cleared by reset");
    random_templates(test_name == "latency", 16);
  endtask

  task automatic run_register_test();
    logic [31:0] value;
    logic [255:0] rdata;
    desc_t d;

    // reset values
    csr_read(venue_addr(8'(VENUE), FEED_CTRL), value);
    if (value != 0) fail("CTRL not zero after reset");
    csr_read(venue_addr(8'(VENUE), FEED_STATUS), value);
    if (value != 0) fail("STATUS not zero after reset");
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != 0) fail("EXPECTED_LO not zero after reset");
    csr_read(venue_addr(8'(VENUE), FEED_DUPLICATES), value);
    if (value != 0) fail("DUPLICATES not zero after reset");

    // control and unmapped offsets
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'hffff_ffff);
    csr_read(venue_addr(8'(VENUE), FEED_CTRL), value);
    if (value != 32'h1) fail($sformatf("CTRL reads %h", value));
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h0);
    csr_read(venue_addr(8'(VENUE), FEED_CTRL), value);
    if (value != 32'h0) fail($sformatf("CTRL reads %h after clear", value));
    csr_read(venue_addr(8'(VENUE), 16'h0018), value);
    if (value != 0) fail("unmapped offset 0x18 reads non-zero");
    csr_read(venue_addr(8'(VENUE), 16'h007c), value);
    if (value != 0) fail("unmapped offset 0x7c reads non-zero");
    csr_read(venue_addr(8'(VENUE + 1), FEED_CTRL) ^ 16'h0080, value);
    if (value != 0) fail("another block's address answered");

    // expected number loads whole on the high write, and a low read snapshots the high half
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_LO), 32'h89ab_cdef);
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != 0) fail("EXPECTED_LO changed before the high write");
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_HI), 32'h0123_4567);
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != 32'h89ab_cdef) fail($sformatf("EXPECTED_LO reads %h", value));
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_HI), value);
    if (value != 32'h0123_4567) fail($sformatf("EXPECTED_HI reads %h", value));

    // table entries read back from the shadow with unnamed bits clear
    d = '{en: 1, little: 1, sgn: 0, width: 2'd3, slot: 3'd5, offset: 8'd77};
    tbl_access(1, TBL_FIELD_DESC, VENUE * 256 + 9 * 8 + 6, desc_word(d) | (256'hf << 100), rdata);
    tbl_access(0, TBL_FIELD_DESC, VENUE * 256 + 9 * 8 + 6, '0, rdata);
    if (rdata != desc_word(d)) fail($sformatf("descriptor reads back %h", rdata[31:0]));
    tbl_access(1, TBL_MSG_TYPE, VENUE * 32 + 17, 256'h31, rdata);
    tbl_access(0, TBL_MSG_TYPE, VENUE * 32 + 17, '0, rdata);
    if (rdata != 256'h31) fail($sformatf("type entry reads back %h", rdata[31:0]));

    // commit completes on an idle line
    csr_write(venue_addr(8'(VENUE), FEED_COMMIT), 32'h1);
    csr_read(venue_addr(8'(VENUE), FEED_STATUS), value);
    if (value[FEED_STATUS_COMMIT_PENDING_LSB]) fail("commit still pending on an idle venue");

    // a table index of another venue is not acknowledged here
    @(negedge clk);
    tbl.req.valid = 1;
    tbl.req.write = 0;
    tbl.req.table_id = TBL_MSG_TYPE;
    tbl.req.index = TBL_IDX_W'((VENUE + 1) * 32);
    u_tbl_monitor.issue();
    @(negedge clk);
    tbl.req = '0;
    repeat (3) begin
      if (tbl.rsp[TBL_INDEX].ack) fail("another venue's index was acknowledged");
      @(negedge clk);
    end

    // access in the first cycle after reset
    @(negedge clk);
    rst = 1;
    repeat (3) @(negedge clk);
    rst = 0;
    csr.req.valid = 1;
    csr.req.write = 0;
    csr.req.addr = venue_addr(8'(VENUE), FEED_EXPECTED_LO);
    u_csr_monitor.issue();
    @(negedge clk);
    csr.req = '0;
    @(negedge clk);
    if (csr.rdata[CSR_INDEX] != 0) fail("EXPECTED_LO not cleared by reset");
    csr_read(venue_addr(8'(VENUE), FEED_CTRL), value);
    if (value != 0) fail("CTRL not cleared by reset");
  endtask

  // directed arbitration cases

  function automatic packet sized_packet(longint unsigned seq, int count, int length);
    packet p;
    p = new_packet(seq, count);
    for (int i = 0; i < count; i++) begin
      int type_byte;
      type_byte = $urandom_range(32, 255);
      p.data.push_back(length[15:8]);
      p.data.push_back(length[7:0]);
      p.data.push_back(type_byte[7:0]);
      for (int b = 3; b < length; b++) p.data.push_back($urandom());
    end
    return p;
  endfunction

  function automatic packet copy_packet(packet p);
    packet q;
    q = new();
    q.data = p.data;
    q.good = p.good;
    q.cut = p.cut;
    q.frame_id = frame_counter;
    frame_counter = (frame_counter + 1) % 65536;
    q.rx_ts = {$urandom(), $urandom()};
    return q;
  endfunction

  function automatic packet full_packet(longint unsigned seq);
    return sized_packet(seq, 127, 12);
  endfunction

  function automatic packet small_packet(longint unsigned seq);
    return sized_packet(seq, 1, 6);
  endfunction

  function automatic packet big_packet(longint unsigned seq);
    return sized_packet(seq, 91, 16);
  endfunction

  task automatic line_send(int line, packet p);
    drive_t entries[$];
    schedule(entries, p, (line == 0) ? PORT_A : PORT_B, 0);
    foreach (entries[i]) begin
      if (line == 0) drive_a.push_back(entries[i]);
      else drive_b.push_back(entries[i]);
    end
  endtask

  task automatic line_idle(int line, int cycles);
    repeat (cycles) begin
      if (line == 0) drive_a.push_back(idle_entry());
      else drive_b.push_back(idle_entry());
    end
  endtask

  // the model judges packets in the order given here, which each case makes certain by timing
  task automatic expect_packet(int line, packet p);
    int first_new;
    first_new = exp_msgs.size();
    model_packet(p);
    for (int i = first_new; i < exp_msgs.size(); i++) begin
      exp_msgs[i].port = (line == 0) ? PORT_A : PORT_B;
    end
  endtask

  task automatic set_link(int line, bit up);
    if (line == 0) line_a.link = '{block_lock: up, link_up: up, default: 0};
    else line_b.link = '{block_lock: up, link_up: up, default: 0};
  endtask

  task automatic wait_status(int bit_index, int limit);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      csr_read(venue_addr(8'(VENUE), FEED_STATUS), status);
      polls++;
    end while (!status[bit_index] && polls < limit);
    if (!status[bit_index]) fail($sformatf("STATUS bit %0d never set", bit_index));
  endtask

  task automatic read_counter(logic [15:0] offset, output logic [31:0] value);
    csr_read(venue_addr(8'(VENUE), offset), value);
  endtask

  // each case lists its steps first, so that the long model and driver tasks have one call site
  typedef enum {
    STEP_SEND,
    STEP_EXPECT,
    STEP_IDLE,
    STEP_DUPLICATE,
    STEP_WAITING,
    STEP_LINK,
    STEP_DRAIN,
    STEP_NO_GAP,
    STEP_VERDICT_DELAY,
    STEP_ONE_BEAT,
    STEP_SETTLE,
    STEP_SETTLE_ON_BEAT
  } step_e;

  typedef struct {
    step_e kind;
    int    line;
    packet p;
    int    value;
  } step_t;

  step_t steps[$];

  function automatic void step(step_e kind, int line = 0, packet p = null, int value = 0);
    step_t s;
    s.kind = kind;
    s.line = line;
    s.p = p;
    s.value = value;
    steps.push_back(s);
  endfunction

  function automatic void send_expect(int line, packet p);
    step(STEP_SEND, line, p);
    step(STEP_EXPECT, line, p);
  endfunction

  `include "feed_first_beat.svh"

  task automatic run_steps();
    foreach (steps[i]) begin
      case (steps[i].kind)
        STEP_SEND: line_send(steps[i].line, steps[i].p);
        STEP_EXPECT: expect_packet(steps[i].line, steps[i].p);
        STEP_IDLE: line_idle(steps[i].line, steps[i].value);
        STEP_DUPLICATE: bump("duplicates");
        STEP_WAITING: wait_status(FEED_STATUS_WAITING_A_LSB, 200);
        STEP_LINK: set_link(steps[i].line, steps[i].value != 0);
        STEP_DRAIN: wait_drained(steps[i].value);
        STEP_VERDICT_DELAY: verdict_delay = steps[i].value;
        STEP_ONE_BEAT: one_beat_send(steps[i].line, steps[i].p, steps[i].value);
        STEP_SETTLE:
        settle_send(steps[i].line, frame_settle(steps[i].line, steps[i].p, steps[i].value != 0));
        STEP_SETTLE_ON_BEAT:
        settle_on_beat[steps[i].line] = frame_settle(steps[i].line, steps[i].p, steps[i].value != 0);
        STEP_NO_GAP: begin
          longint start;
          logic [31:0] value;
          start = cycle;
          while (cycle < start + steps[i].value) begin
            read_counter(FEED_GAPS, value);
            if (value != 0)
              fail($sformatf("gap raised %0d cycles into a hold of %0d", cycle - start,
                             hold_cycles));
            repeat (40) @(negedge clk);
          end
        end
        default: ;
      endcase
    end
  endtask

  `include "feed_lag_drain.svh"

  task automatic run_directed_test();
    string case_name;
    longint unsigned seq;
    packet p[$];
    packet q[$];
    int n;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    random_templates(0, 16);
    write_tables();
    commit_tables();
    seq = {$urandom_range(0, 3), $urandom()} << 16;
    set_expected(seq);
    csr_write(venue_addr(8'(VENUE), FEED_HOLD), hold_cycles);
    set_link(0, 1);
    set_link(1, 1);
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h1);
    model_enable = 1;

    case (case_name)
      // the top-level receive cases on line A alone with line B up and silent, where frames
      // that never reach the feed leave ranges out and frames with a bad verdict cover them
      "rx_pattern": begin
        int kinds[12] = '{0, 1, 0, 4, 2, 0, 0, 0, 3, 3, 3, 0};
        for (int r = 0; r < 4; r++) begin
          foreach (kinds[k]) begin
            packet x;
            if (kinds[k] >= 3) begin
              if (kinds[k] == 3) seq += 2;
              step(STEP_IDLE, 0, null, 330);
            end else begin
              x = (kinds[k] == 2) ? sized_packet(seq, 47, 32) : sized_packet(seq, 2, 24);
              x.good = kinds[k] == 0;
              seq += (kinds[k] == 2) ? 47 : 2;
              send_expect(0, x);
              step(STEP_IDLE, 0, null, 320);
            end
          end
        end
      end

      // two packets in a row wait above the expected number on the only busy line
      "wait_twice": begin
        send_expect(0, sized_packet(seq + 3, 3, 8));
        send_expect(0, sized_packet(seq + 9, 3, 8));
        send_expect(0, sized_packet(seq + 12, 3, 8));
      end

      // packets queue behind a waiting head until the other line fills the range, and then a
      // range that neither line carries waits out the hold
      "wait_queue": begin
        for (int i = 0; i < 8; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        step(STEP_IDLE, 1, null, 150);
        send_expect(1, copy_packet(p[0]));
        for (int i = 1; i < 8; i++) begin
          if (i != 4) send_expect(0, p[i]);
        end
      end

      // both lines wait, and the lower first number goes with a gap only up to it
      "wait_both": begin
        for (int i = 0; i < 4; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        q.push_back(copy_packet(p[1]));
        step(STEP_IDLE, 0, null, 40);
        step(STEP_SEND, 0, p[2]);
        step(STEP_SEND, 0, p[3]);
        step(STEP_SEND, 1, q[0]);
        step(STEP_EXPECT, 1, q[0]);
        step(STEP_EXPECT, 0, p[2]);
        step(STEP_EXPECT, 0, p[3]);
      end

      // the other line goes down while a packet waits, and its late copy of the range is a
      // duplicate
      "wait_down": begin
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        send_expect(0, p[1]);
        step(STEP_WAITING);
        step(STEP_LINK, 1, null, 0);
        step(STEP_DRAIN, 0, null, 40);
        send_expect(0, p[2]);
        step(STEP_DRAIN, 0, null, 40);
        step(STEP_LINK, 1, null, 1);
        step(STEP_SEND, 1, copy_packet(p[0]));
        step(STEP_DUPLICATE);
      end

      // the line of a waiting packet goes down, and the packet still passes once the other
      // line fills the range below it
      "own_down": begin
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        step(STEP_SEND, 0, p[1]);
        step(STEP_WAITING);
        step(STEP_LINK, 0, null, 0);
        step(STEP_DRAIN, 0, null, 100);
        send_expect(1, copy_packet(p[0]));
        step(STEP_EXPECT, 0, p[1]);
        step(STEP_DRAIN, 0, null, 40);
        send_expect(1, p[2]);
      end

      // a packet released after its good verdict is stamped good from the start, and the next
      // one covers the expected number and is accepted cut-through, so it stays pending
      "stamp_good": begin
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        p[1].vstate = VSTATE_GOOD;
        p[2].vstate = VSTATE_PENDING;
        send_expect(0, p[1]);
        step(STEP_WAITING);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        send_expect(0, p[2]);
      end

      // Line A loses lock in the middle of its copy while line B's copy waits for the decoder.
      // B's copy is then accepted cut-through, so its messages are pending even though it
      // waited, whether its verdict turns out good or bad.
      "stamp_cut_good", "stamp_cut_bad": begin
        packet part;
        p.push_back(sized_packet(seq, 40, 24));
        part = copy_packet(p[0]);
        while (part.data.size() > 500) void'(part.data.pop_back());
        part.cut = 1;
        part.good = 0;
        part.vstate = VSTATE_PENDING;
        q.push_back(copy_packet(p[0]));
        q[0].good = case_name == "stamp_cut_good";
        q[0].vstate = VSTATE_PENDING;
        step(STEP_SEND, 0, part);
        step(STEP_IDLE, 1, null, 20);
        step(STEP_SEND, 1, q[0]);
        step(STEP_EXPECT, 0, part);
        step(STEP_EXPECT, 1, q[0]);
      end

      // the hold expires with the other line up and silent
      "wait_hold": begin
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        send_expect(0, p[1]);
        send_expect(0, p[2]);
        step(STEP_WAITING);
        step(STEP_NO_GAP, 0, null, hold_cycles - 20);
      end

      // a waiting packet with a bad verdict is dropped without a gap, and the good copy and the
      // range below it then pass in order
      "wait_bad": begin
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        q.push_back(copy_packet(p[1]));
        q[0].good = 0;
        step(STEP_VERDICT_DELAY, 0, null, 30);
        send_expect(0, q[0]);
        step(STEP_VERDICT_DELAY, 0, null, 0);
        foreach (p[i]) send_expect(0, p[i]);
      end

      // only line A is live, and a packet whose sequence number is corrupted waits for its own
      // late verdict, which is bad, so the expected number never moves to it
      "corrupt_seq": begin
        packet bad;
        step(STEP_LINK, 1, null, 0);
        for (int i = 0; i < 3; i++) p.push_back(sized_packet(seq + 3 * i, 3, 8));
        bad = sized_packet(seq + 3 + 40000, 3, 8);
        bad.good = 0;
        send_expect(0, p[0]);
        step(STEP_VERDICT_DELAY, 0, null, 60);
        send_expect(0, bad);
        step(STEP_VERDICT_DELAY, 0, null, 0);
        send_expect(0, p[1]);
        send_expect(0, p[2]);
      end

      // line A leads by the lead bound at most, with the packet at its head waiting
      "full_big_at", "full_big_over", "full_small_at", "full_small_over": begin
        int held;
        bit big;
        big = case_name == "full_big_at" || case_name == "full_big_over";
        held = big ? 19 : 925;
        if (case_name == "full_big_over" || case_name == "full_small_over") held++;
        for (int i = 0; i <= held; i++) begin
          p.push_back(big ? full_packet(seq) : small_packet(seq));
          seq += big ? 127 : 1;
        end
        q.push_back(copy_packet(p[0]));
        if (held == 19 || held == 925) step(STEP_EXPECT, 1, q[0]);
        for (int i = 1; i <= held; i++) send_expect(0, p[i]);
        step(STEP_DRAIN, 0, null, 200);
        step(STEP_SEND, 1, q[0]);
        if (held != 19 && held != 925) step(STEP_DUPLICATE);
      end

      // B leads A by many small packets, A loses some of them, and A carries on alone once B
      // falls silent
      "b_leads": begin
        for (int i = 0; i < 100; i++) begin
          p.push_back(small_packet(seq));
          q.push_back(copy_packet(p[i]));
          seq += 1;
        end
        step(STEP_IDLE, 0, null, 600);
        for (int i = 0; i < 100; i++) begin
          if (i < 80) send_expect(1, q[i]);
          else step(STEP_EXPECT, 0, p[i]);
          if (i >= 50 && i < 60) begin
            step(STEP_IDLE, 0, null, 12);
          end else begin
            step(STEP_SEND, 0, p[i]);
            if (i < 80) step(STEP_DUPLICATE);
          end
        end
      end

      // line B lags by eight frames at 25G, and the packets that line A holds behind its gap
      // drain once B fills it
      "lag_25g": begin
        n = packets;
        for (int i = 0; i < n; i++) begin
          p.push_back(big_packet(seq));
          q.push_back(copy_packet(p[i]));
          seq += 91;
        end
        step(STEP_IDLE, 1, null, 8 * 153);
        for (int i = 0; i < n; i++) begin
          if (i == 10) begin
            step(STEP_IDLE, 0, null, 153);
            step(STEP_EXPECT, 1, q[i]);
          end else begin
            send_expect(0, p[i]);
            step(STEP_DUPLICATE);
          end
          step(STEP_SEND, 1, q[i]);
        end
      end

      "lag_drain": lag_drain(seq);

      "first_verdict_bad", "first_verdict_hold", "first_settle", "first_verdict_early":
      first_beat_case(case_name, seq);

      default: fail($sformatf("unknown case '%s'", case_name));
    endcase
    run_steps();

    // cases that end on a waiting packet wait out the hold, and a full line takes a while to
    // drain
    wait_drained((case_name inside {"rx_pattern", "wait_twice", "wait_queue", "wait_hold"}) ?
                 hold_cycles + 200 : 200);
    n = 0;
    while (exp_msgs.size() != 0 && n < 20000) begin
      @(negedge clk);
      n++;
    end
    wait_drained(200);
    if (exp_msgs.size() != 0) fail($sformatf("%0d messages never shown", exp_msgs.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events never raised", exp_events.size()));
    check_counters();
    check_paths();
    if (owed_check && u_dut.u_walk.owed_valid != '0)
      fail($sformatf("verdicts still owed at the end: %b", u_dut.u_walk.owed_valid));
    if (owed_check && waiting_frames.size() != 0)
      fail($sformatf("%0d waiting frames never settled", waiting_frames.size()));
    $display("verdict state: %0d messages good, %0d pending", vstate_good_count,
             vstate_pending_count);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "any";
    if (!$value$plusargs("frame=%s", frame_size)) frame_size = "";
    if (!$value$plusargs("carry=%s", carry_mode)) carry_mode = "ab";
    if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 2000;
    if (!$value$plusargs("packets=%d", packets)) packets = 300;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("bad=%d", bad_percent)) bad_percent = 10;
    if (!$value$plusargs("malformed=%d", malformed_percent)) malformed_percent = 3;
    if (!$value$plusargs("min_length=%d", min_length)) min_length = 3;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("settle=%d", settle_percent)) settle_percent = 0;
    if (!$value$plusargs("settle_run=%d", settle_run_max)) settle_run_max = 6;
    if (!$value$plusargs("settle_close=%d", settle_close_percent)) settle_close_percent = 50;
    if (test_name == "ab") begin
      malformed_percent = 0;
    end
    if (test_name == "latency") begin
      stall_percent = 0;
      bad_percent = 0;
      malformed_percent = 0;
      min_length = 16;
    end
    $display("test %s mode %s packets %0d stall %0d", test_name, mode, packets, stall_percent);
    settle_run_cancel = '{0, 0};
    settle_started = '{0, 0};

    bench_quiet();
    line_a.link = '0;
    line_b.link = '0;
    model_expected = 0;
    model_enable = 0;
    model_tag = 0;

    rst = 1;
    repeat (5) @(negedge clk);
    rst = 0;

    if (test_name == "regs") run_register_test();
    else if (test_name == "ab") run_ab_test();
    else if (test_name == "directed") run_directed_test();
    else run_traffic_test();

    if (latency_max != 0) begin
      $display("LATENCY payload beat to field or start: min %0d max %0d cycles", latency_min,
               latency_max);
    end
    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
