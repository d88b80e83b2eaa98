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
  int reason_count[7];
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

  initial begin
    logic [31:0] value;
    rst = 1'b1;
    csr_drive = '0;
    line.beat = '0;
    line.link = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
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
