module tb_mac_rx;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_crc_model_pkg::*;

  localparam int PORT = 1;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum int {
    KIND_GOOD,
    KIND_FCS,
    KIND_RUNT,
    KIND_OVERSIZE,
    KIND_PREAMBLE,
    KIND_SFD,
    KIND_ERROR,
    KIND_CUT,
    KIND_SHORT_PREAMBLE
  } kind_e;

  class frame_c;
    byte unsigned bytes[$];
    int id;
    dzh_verdict_e reason;
    int length;
    longint close_cycle;
    int received;
    bit seen_first;
    bit seen_last;
    longint first_cw;
    longint last_cw;
    bit marked;
  endclass

  logic clk = 1'b0;
  logic rst;
  always #1 clk = ~clk;

  dzh_csr_if csr ();
  dzh_line_if line ();
  dzh_frame_if frame ();

  dzh_mac_rx #(
      .PORT(PORT)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .csr  (csr),
      .line (line),
      .frame(frame)
  );

  longint cycle = 0;
  int errors = 0;
  int max_len = 1518;
  int next_id = 0;
  int reason_count[8];
  frame_c open_frames[$];
  bit orphan = 0;
  frame_c by_id[int];
  frame_c verdict_wait[$];

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // frame with its expected verdict
  function automatic frame_c make_frame(input kind_e kind, output byte unsigned line_bytes[$],
                                        output bit mark_error, output bit cut);
    frame_c f = new();
    int tags = $urandom_range(0, 2);
    int length;
    logic [31:0] c;
    case (kind)
      KIND_RUNT: length = $urandom_range(18, 63);
      KIND_OVERSIZE: length = max_len + 4 * tags + $urandom_range(1, 3);
      default: length = ($urandom_range(0, 3) == 0) ? max_len + 4 * tags : $urandom_range(64, 300);
    endcase
    for (int i = 0; i < length - 4; i++) f.bytes.push_back(8'($urandom));
    if (tags >= 1) begin
      f.bytes[12] = 8'h81;
      f.bytes[13] = 8'h00;
      if ($urandom_range(0, 1) == 1) begin
        f.bytes[12] = 8'h88;
        f.bytes[13] = 8'hA8;
      end
    end else if (f.bytes[12] == 8'h81 || f.bytes[12] == 8'h88) begin
      f.bytes[12] = 8'h08;
    end
    if (tags == 2) begin
      f.bytes[16] = 8'h81;
      f.bytes[17] = 8'h00;
    end else if (f.bytes[16] == 8'h81 || f.bytes[16] == 8'h88) begin
      f.bytes[16] = 8'h08;
    end
    c = crc32(f.bytes);
    if (kind == KIND_FCS) c[$urandom_range(0, 31)] ^= 1'b1;
    for (int i = 0; i < 4; i++) f.bytes.push_back(c[8*i+:8]);
    line_bytes = '{8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'hD5};
    if (kind == KIND_PREAMBLE) line_bytes[$urandom_range(0, 5)] = 8'h5D;
    if (kind == KIND_SFD) line_bytes[6] = 8'hD4;
    mark_error = kind == KIND_ERROR;
    cut = kind == KIND_CUT;
    if (kind == KIND_CUT) begin
      int keep = $urandom_range(0, f.bytes.size() - 1);
      while (f.bytes.size() > keep) void'(f.bytes.pop_back());
    end
    if (kind == KIND_SHORT_PREAMBLE) begin
      f.bytes.delete();
      while (line_bytes.size() > 3) void'(line_bytes.pop_back());
    end
    line_bytes = {line_bytes, f.bytes};
    f.length   = f.bytes.size();
    case (kind)
      KIND_CUT: f.reason = VERDICT_CUT;
      KIND_ERROR: f.reason = VERDICT_ERROR;
      KIND_PREAMBLE, KIND_SFD, KIND_SHORT_PREAMBLE: f.reason = VERDICT_PREAMBLE;
      KIND_RUNT: f.reason = VERDICT_RUNT;
      KIND_OVERSIZE: f.reason = VERDICT_OVERSIZE;
      KIND_FCS: f.reason = VERDICT_FCS;
      default: f.reason = VERDICT_GOOD;
    endcase
    return f;
  endfunction

  // line beat source: random split, inserted idles, terminate with or without bytes
  task automatic send(input kind_e kind, input int max_lanes, input int reset_after = -1);
    byte unsigned bytes[$];
    bit mark_error;
    bit cut;
    frame_c f;
    int position;
    int error_beat;
    int beat_number;
    bit separate_close;
    dzh_line_beat_t beat;
    int gap;
    f = make_frame(kind, bytes, mark_error, cut);
    position = 0;
    beat_number = 0;
    separate_close = $urandom_range(0, 1) == 1 || cut;
    f.id = next_id;
    next_id = (next_id + 1) % 65536;
    error_beat = $urandom_range(0, 3);
    while (1) begin
      int take = $urandom_range(1, max_lanes);
      if (take > bytes.size() - position) take = bytes.size() - position;
      beat = '0;
      beat.valid = 1'b1;
      beat.start = position == 0;
      beat.count = COUNT_W'(take);
      for (int i = 0; i < LANES; i++) beat.data[i] = (i < take) ? bytes[position+i] : 8'($urandom);
      position += take;
      beat.error = mark_error && (beat_number == error_beat || position == bytes.size());
      if (beat.error) mark_error = 0;
      beat_number++;
      if (position == bytes.size() && !separate_close) beat.term = 1'b1;
      if (beat.start) begin
        open_frames.push_back(f);
        by_id[f.id] = f;
      end
      line.beat <= beat;
      @(posedge clk);
      if (beat_number == reset_after) begin
        rst <= 1'b1;
        line.beat <= '0;
        repeat (2) @(posedge clk);
        rst <= 1'b0;
      end
      if (beat.term) break;
      if (position == bytes.size()) begin
        beat = '0;
        beat.valid = 1'b1;
        beat.term = !cut;
        beat.cut = cut;
        for (int i = 0; i < LANES; i++) beat.data[i] = 8'($urandom);
        line.beat <= beat;
        @(posedge clk);
        break;
      end
      while ($urandom_range(
          0, 4
      ) == 0) begin
        line.beat <= '0;
        @(posedge clk);
      end
    end
    gap = $urandom_range(0, 2);
    if (gap != 0) begin
      line.beat <= '0;
      repeat (gap) @(posedge clk);
    end
  endtask

  // monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      open_frames.delete();
      verdict_wait.delete();
      by_id.delete();
      next_id = 0;
      orphan  = 1;
      foreach (reason_count[r]) reason_count[r] = 0;
    end else begin
      dzh_line_beat_t lb;
      dzh_frame_beat_t fb;
      dzh_verdict_t v;
      lb = line.beat;
      fb = frame.beat;
      v  = frame.verdict;
      if (fb.valid) begin
        frame_c f;
        if (!by_id.exists(int'(fb.frame_id))) begin
          fail($sformatf("frame beat of unknown frame %0d", fb.frame_id));
        end else begin
          f = by_id[int'(fb.frame_id)];
          if (fb.port != PORT_W'(PORT)) fail("wrong port");
          if (fb.frame_id != FRAME_ID_W'(f.id))
            fail($sformatf("frame id %0d, expected %0d", fb.frame_id, f.id));
          if (fb.first != !f.seen_first) fail("first flag");
          f.seen_first = 1;
          for (int i = 0; i < LANES; i++) begin
            if (fb.keep[i]) begin
              if (OFS_W'(fb.ofs + OFS_W'(i)) != OFS_W'(f.received)) fail("offset of a byte");
              if (f.received >= f.bytes.size()) fail("byte beyond the frame");
              else if (fb.data[i] != f.bytes[f.received])
                fail($sformatf(
                     "byte %0d differs in frame %0d reason %0d", f.received, f.id, f.reason));
              f.received++;
            end
          end
          if (fb.last) f.seen_last = 1;
        end
      end
      if (lb.valid && lb.start) orphan = 0;
      // the close of a frame cut by reset is ignored by the design
      if (lb.valid && (lb.term || lb.cut) && !orphan) begin
        frame_c f;
        if (open_frames.size() == 0) begin
          fail("close with no open frame");
        end else begin
          f = open_frames.pop_front();
          f.close_cycle = cycle;
          verdict_wait.push_back(f);
        end
      end
      if (v.valid) begin
        frame_c f;
        if (verdict_wait.size() == 0) begin
          fail("verdict with no closed frame");
        end else begin
          f = verdict_wait.pop_front();
          if (cycle != f.close_cycle + 2) fail("verdict not two cycles after the close");
          if (v.reason != f.reason)
            fail($sformatf("frame %0d reason %0d, expected %0d", f.id, v.reason, f.reason));
          if (v.good != (f.reason == VERDICT_GOOD)) fail("good flag");
          if (v.frame_id != FRAME_ID_W'(f.id)) fail("verdict frame id");
          if (v.length != OFS_W'(f.length))
            fail($sformatf("length %0d, expected %0d", v.length, f.length));
          if (f.received != f.bytes.size())
            fail($sformatf("%0d bytes passed of %0d", f.received, f.bytes.size()));
          if (f.received != 0 && !f.seen_last) fail("no last beat");
          by_id.delete(f.id);
          reason_count[f.reason]++;
        end
      end
    end
  end

  `include "dzh_csr_tasks.svh"

  task automatic run_mix(input int count, input int max_lanes);
    for (int i = 0; i < count; i++) begin
      int pick = $urandom_range(0, 15);
      kind_e kind = (pick < 8) ? KIND_GOOD : kind_e'(pick - 7);
      send(kind, max_lanes);
    end
    line.beat <= '0;
    @(posedge clk);
  endtask

  task automatic run_resets(input int count);
    for (int i = 0; i < count; i++) begin
      send(KIND_GOOD, 1 + $urandom_range(0, 15), $urandom_range(1, 6));
      send(KIND_GOOD, 1 + $urandom_range(0, 15));
    end
    line.beat <= '0;
    @(posedge clk);
  endtask

  // RS-FEC port: line beats with codeword marks, driven one word per beat
  bit fec_test = 0;
  int word_left = 0;
  bit word_marker = 0;
  bit check_owed = 0;
  int check_wait = 0;
  int stream_breaks = 0;

  function automatic void next_word();
    if (word_left == 0) begin
      word_left   = $urandom_range(1, 40);
      word_marker = $urandom_range(0, 7) == 0;
    end else begin
      word_left--;
    end
  endfunction

  // marks of one cycle, the check of the owed codeword at the latest on the next codeword's end
  task automatic fec_cycle(input dzh_line_beat_t beat_in, input bit word);
    dzh_line_beat_t beat;
    bit own;
    beat = beat_in;
    own  = 1'b0;
    if (word) begin
      beat.fec       = 1'b1;
      beat.cw_left   = CW_LEFT_W'(word_left);
      beat.cw_last   = word_left == 0;
      beat.cw_marker = word_marker;
      beat.cw_block  = CW_LEFT_W'($urandom_range(0, word_marker ? 75 : 79));
      if (beat.cw_last || beat.count != 0 || beat.start || beat.term || beat.cut) beat.valid = 1'b1;
    end
    if (check_owed && (check_wait == 0 || (word && beat.cw_last))) begin
      beat.valid    = 1'b1;
      beat.fec      = 1'b1;
      beat.cw_check = 1'b1;
      beat.cw_bad   = $urandom_range(0, 5) == 0;
      check_owed    = 1'b0;
    end else if (check_owed) begin
      check_wait--;
    end
    if (word && beat.cw_last) begin
      check_owed = 1'b1;
      check_wait = $urandom_range(0, 5);
      if (check_wait == 0 && !beat.cw_check) begin
        beat.cw_check = 1'b1;
        beat.cw_bad   = $urandom_range(0, 5) == 0;
        check_owed    = 1'b0;
      end else if (check_wait == 0) begin
        check_wait = 1;
      end
    end
    if (word) next_word();
    line.beat <= beat;
    @(posedge clk);
  endtask

  // a cut or a beat without fec breaks the codeword stream, whose checks then never come
  task automatic fec_break(input bit cut);
    dzh_line_beat_t beat;
    beat = '0;
    beat.valid = 1'b1;
    beat.cut = cut;
    for (int i = 0; i < LANES; i++) beat.data[i] = 8'($urandom);
    line.beat <= beat;
    @(posedge clk);
    check_owed = 1'b0;
    stream_breaks++;
    line.beat <= '0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    word_left = $urandom_range(0, 40);
  endtask

  task automatic fec_send(input kind_e kind, input int max_lanes);
    byte unsigned bytes[$];
    bit mark_error;
    bit cut;
    frame_c f;
    int position;
    dzh_line_beat_t beat;
    f = make_frame(kind, bytes, mark_error, cut);
    f.id = next_id;
    next_id = (next_id + 1) % 65536;
    repeat ($urandom_range(0, 3)) fec_cycle('0, $urandom_range(0, 3) != 0);
    position = 0;
    while (1) begin
      int take = $urandom_range(1, max_lanes);
      if (take > bytes.size() - position) take = bytes.size() - position;
      beat = '0;
      beat.valid = 1'b1;
      beat.start = position == 0;
      beat.count = COUNT_W'(take);
      for (int i = 0; i < LANES; i++) beat.data[i] = (i < take) ? bytes[position+i] : 8'($urandom);
      position += take;
      if (position == bytes.size()) beat.error = mark_error;
      if (position == bytes.size() && !cut && $urandom_range(0, 1) == 0) beat.term = 1'b1;
      if (beat.start) begin
        open_frames.push_back(f);
        by_id[f.id] = f;
      end
      fec_cycle(beat, 1'b1);
      if (beat.term) break;
      if (position == bytes.size()) begin
        if (cut) begin
          fec_break(1'b1);
        end else begin
          beat = '0;
          beat.valid = 1'b1;
          beat.term = 1'b1;
          fec_cycle(beat, 1'b1);
        end
        break;
      end
      while ($urandom_range(0, 5) == 0) fec_cycle('0, 1'b0);
    end
  endtask

  // model of the waiting verdicts and settle events, from the sampled line beats
  typedef struct {
    longint cycle;
    bit     is_break;
    longint codeword;
    bit     bad;
  } settle_event_t;

  typedef struct {
    int     id;
    longint first_cw;
    longint last_cw;
  } waiting_t;

  longint         model_cw = 0;
  longint         model_owed           [$];
  bit             model_fec_seen = 0;
  frame_c         model_open = null;
  settle_event_t  model_events         [$];
  waiting_t       model_waiting        [$];
  waiting_t       model_ranges         [int];
  int             settles_good = 0;
  int             settles_cancel = 0;
  int             settles_break = 0;
  int             cancel_verdicts = 0;
  int             cancelled_model = 0;
  int             waiting_verdicts = 0;
  dzh_line_beat_t model_previous = '0;

  function automatic bit id_in(int id, int first, int last);
    return FRAME_ID_W'(id - first) <= FRAME_ID_W'(last - first);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      model_owed.delete();
      model_events.delete();
      model_waiting.delete();
      model_open = null;
      model_fec_seen = 0;
    end else if (fec_test) begin
      dzh_line_beat_t lb;
      dzh_verdict_t v;
      dzh_settle_t st;
      lb = line.beat;
      v  = frame.verdict;
      st = frame.settle;

      if ($test$plusargs("debug") && (lb.valid || v.valid || st.valid)) begin
        $display(
            "%0d beat v%0d s%0d t%0d c%0d fec%0d last%0d chk%0d bad%0d | verdict v%0d id %0d r%0d w%0d | settle v%0d c%0d %0d..%0d",
            cycle, lb.valid, lb.start, lb.term, lb.cut, lb.fec, lb.cw_last, lb.cw_check, lb.cw_bad,
            v.valid, v.frame_id, v.reason, v.waiting, st.valid, st.cancel, st.first_id, st.last_id);
      end

      // frame.cw follows the line beat of each frame beat
      if (frame.beat.valid && (frame.cw.fec != model_previous.fec ||
          frame.cw.left != model_previous.cw_left || frame.cw.block != model_previous.cw_block ||
          frame.cw.marker != model_previous.cw_marker)) begin
        fail("frame.cw differs from its line beat");
      end
      model_previous = lb;

      // waiting verdicts
      if (v.valid && v.good && !v.waiting) fail("good verdict on the FEC port not waiting");
      if (v.valid && v.waiting) begin
        waiting_verdicts++;
        if (!v.good) fail("waiting verdict that is not good");
        if (!model_ranges.exists(int'(v.frame_id))) begin
          fail("waiting verdict of an unknown frame");
        end else begin
          model_waiting.push_back(model_ranges[int'(v.frame_id)]);
          model_ranges.delete(int'(v.frame_id));
        end
      end
      if (v.valid && v.reason == VERDICT_CANCEL) begin
        cancel_verdicts++;
        cancelled_model++;
      end

      // settle events due now
      if (model_events.size() > 0 && model_events[0].cycle == cycle) begin
        settle_event_t e;
        waiting_t covered[$];
        waiting_t rest[$];
        e = model_events.pop_front();
        covered.delete();
        rest.delete();
        foreach (model_waiting[i]) begin
          bit take;
          if (e.is_break) take = 1;
          else if (e.bad) take = model_waiting[i].first_cw <= e.codeword;
          else take = model_waiting[i].last_cw <= e.codeword;
          if (take) covered.push_back(model_waiting[i]);
          else rest.push_back(model_waiting[i]);
        end
        if (covered.size() == 0) begin
          if (st.valid) fail("settle with no waiting frame");
        end else if (!st.valid) begin
          fail($sformatf("no settle for %0d waiting frames", covered.size()));
        end else begin
          if (st.port != PORT_W'(PORT)) fail("settle port");
          if (st.cancel != (e.is_break || e.bad)) fail("settle cancel flag");
          if (st.first_id != FRAME_ID_W'(covered[0].id)) fail("settle first id");
          if (st.last_id != FRAME_ID_W'(covered[covered.size()-1].id)) fail("settle last id");
          foreach (rest[i])
          if (id_in(rest[i].id, st.first_id, st.last_id))
            fail("settle range covers a frame it must not");
          if (e.is_break) settles_break++;
          else if (e.bad) settles_cancel++;
          else settles_good++;
          if (st.cancel) cancelled_model += covered.size();
        end
        model_waiting = rest;
      end else if (st.valid) begin
        fail("settle not 3 cycles after a check or a break");
      end

      // codeword of the beat, checks and breaks
      if (lb.valid) begin
        bit brk;
        bit own;
        own = 0;
        brk = lb.cut || (!lb.fec && model_fec_seen);
        model_fec_seen = lb.fec;
        if (lb.start) begin
          model_open = open_frames.size() > 0 ? open_frames[$] : null;
          if (model_open != null) begin
            model_open.first_cw = model_cw;
            model_open.marked   = 0;
          end
        end
        if (brk) begin
          model_owed.delete();
          model_events.push_back('{cycle: cycle + 3, is_break: 1, codeword: 0, bad: 0});
        end else if (lb.fec) begin
          if (lb.cw_check) begin
            longint q;
            if (model_owed.size() > 0) begin
              q = model_owed.pop_front();
            end else begin
              q   = model_cw;
              own = 1;
            end
            model_events.push_back('{cycle: cycle + 3, is_break: 0, codeword: q, bad: lb.cw_bad
                                   });
            if (lb.cw_bad && model_open != null && model_open.first_cw <= q) model_open.marked = 1;
          end
        end
        if ((lb.term || lb.cut) && model_open != null) begin
          model_open.last_cw = model_cw;
          model_ranges[model_open.id%65536] = '{
              id: model_open.id,
              first_cw: model_open.first_cw,
              last_cw: model_cw
          };
          if (model_open.marked && model_open.reason == VERDICT_GOOD && !brk) begin
            model_open.reason = VERDICT_CANCEL;
          end
          model_open = null;
        end
        if (lb.fec && lb.cw_last && !brk) begin
          if (!own) model_owed.push_back(model_cw);
          model_cw++;
        end
      end
    end
  end

  task automatic run_fec(input int count);
    logic [31:0] value;
    fec_test = 1;
    for (int i = 0; i < count; i++) begin
      int pick = $urandom_range(0, 21);
      kind_e kind = (pick < 14) ? KIND_GOOD : kind_e'(pick - 13);
      if (kind == KIND_SHORT_PREAMBLE) kind = KIND_GOOD;
      fec_send(kind, $urandom_range(0, 1) == 0 ? 11 : 16);
      if ($urandom_range(0, 40) == 0) fec_break(1'b0);
    end

    // two more codeword ends settle every frame
    while (word_left != 0) fec_cycle('0, 1'b1);
    fec_cycle('0, 1'b1);
    while (word_left != 0) fec_cycle('0, 1'b1);
    fec_cycle('0, 1'b1);
    repeat (8) fec_cycle('0, 1'b0);
    line.beat <= '0;
    repeat (8) @(posedge clk);
    if (model_waiting.size() != 0)
      fail($sformatf("%0d waiting frames never settled", model_waiting.size()));
    if (model_events.size() != 0) fail("settle events left");
    csr_read(CSR_T_MAC_RX + PORT, fec_port_addr(8'(PORT), FEC_CANCELLED), value);
    if (value != 32'(cancelled_model))
      fail($sformatf("CANCELLED %0d, expected %0d", value, cancelled_model));
    $display(
        "FEC frames: %0d waiting verdicts, %0d CANCEL verdicts, settles %0d good, %0d cancel, %0d after a break, %0d breaks, CANCELLED %0d",
        waiting_verdicts, cancel_verdicts, settles_good, settles_cancel, settles_break,
        stream_breaks, value);
    if (waiting_verdicts < 100 || cancel_verdicts < 10 || settles_good < 50 || settles_cancel < 20 || settles_break < 5) begin
      fail("too few waiting verdicts, cancels or settles");
    end
    if (open_frames.size() != 0 || verdict_wait.size() != 0) fail("frames without a verdict");
  endtask

  initial begin
    logic [31:0] value;
    rst = 1'b1;
    csr_drive = '0;
    line.beat = '0;
    line.link = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if ($test$plusargs("fec")) begin
      run_fec(3000);
      errors += u_csr_monitor.differences();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    run_mix(600, 4);
    run_mix(600, 16);
    csr_write(port_addr(8'(PORT), MAC_RX_MAX_LEN), 32'd1000);
    max_len = 1000;
    run_mix(300, 10);
    run_resets(20);
    max_len = 1518;
    csr_read(CSR_T_MAC_RX + PORT, port_addr(8'(PORT), MAC_RX_MAX_LEN), value);
    if (value != 32'd1518) fail("MAX_LEN not back to 1518 after reset");
    csr_write(port_addr(8'(PORT), MAC_RX_MAX_LEN), 32'd1200);
    max_len = 1200;
    run_mix(500, 10);
    repeat (4) @(posedge clk);
    csr_read(CSR_T_MAC_RX + PORT, port_addr(8'(PORT), MAC_RX_MAX_LEN), value);
    if (value != 32'd1200) fail("MAX_LEN does not read back");
    for (int r = 0; r < 7; r++) begin
      csr_read(CSR_T_MAC_RX + PORT, port_addr(8'(PORT), MAC_RX_GOOD + 16'(4 * r)), value);
      if (value != 32'(reason_count[r]))
        fail($sformatf("counter %0d is %0d, expected %0d", r, value, reason_count[r]));
    end
    csr_read(CSR_T_MAC_RX + PORT, port_addr(8'(PORT - 1), MAC_RX_GOOD), value);
    if (value != 0) fail("answered another port's address");
    for (int r = 0; r < 7; r++)
    if (reason_count[r] < 10) fail($sformatf("reason %0d seen %0d times", r, reason_count[r]));
    if (open_frames.size() != 0 || verdict_wait.size() != 0) fail("frames without a verdict");
    $display("verdicts per reason: %p", reason_count);
    errors += u_csr_monitor.differences();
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
