module tb_pcs_tx;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_crc_model_pkg::*;
  import dzh_fec_model_pkg::*;

  localparam int PORTS = 2;
  localparam int WATCHDOG_CYCLES = 900000;
  localparam int LOCK_HEADERS = 40;
  localparam logic [95:0] RESET_PATTERN = {3{32'h00FF_00FF}};
  localparam int NARROW_W = 32;
  localparam int WIDE_W = 80;

  // word sampled by the monitor three cycles after the cycle in which a rate write is driven
  localparam int RATE_DELAY = 3;

  typedef enum int {
    ABORT_NONE,
    ABORT_HOLD,
    ABORT_FROM,
    ABORT_PULSE,
    ABORT_LATE
  } abort_kind_e;

  // clause 49 receive states and block types
  typedef enum int {
    RX_INIT,
    RX_C,
    RX_D,
    RX_T,
    RX_E
  } rx_state_e;

  typedef enum int {
    TYPE_C,
    TYPE_S,
    TYPE_D,
    TYPE_T,
    TYPE_E
  } block_type_e;

  class frame_c;
    byte unsigned data[$];
    byte unsigned stream[$];
    int padded;
    int fcs_block;
    abort_kind_e kind;
    int offset;
    bit expect_abort;
    bit expect_underrun;
    bit back_to_back;
    bit idle_before;
    bit rate_changed;
    bit after_switch;
    bit start_rate;
    longint take_cycle;
    longint start_cycle;
    longint end_cycle;
    bit end_known;
    longint end_seen;
  endclass

  class decoded_c;
    frame_c frame;
    byte unsigned bytes[$];
    bit error;
    int error_blocks;
    int blocks;
    int fillers;
    longint start_cycle;
  endclass

  class port_c;
    frame_c to_start[$];
    frame_c in_flight[$];
    frame_c to_check[$];
    frame_c last_checked;
    bit gap_inserted = 1;

    // rate of the sampled words and the gearbox schedule
    bit rate;
    bit rate_pending;
    bit rate_next;
    longint rate_at;
    int model_bits;
    int loads_at[longint];
    bit after_reset;
    longint release_cycle;

    // receiver
    longint rx_bits[$];
    bit locked;
    bit synced;
    int skip_blocks;
    logic [57:0] descrambler;
    bit pending_valid;
    logic [1:0] pending_sync;
    logic [63:0] pending_payload;
    longint pending_cycle;
    rx_state_e state;
    decoded_c current;
    bit mac_in_frame;
    int fillers;
    bit have_prev;
    int deficit;
    bit fault_mode;
    longint fault_since;
    int fault_blocks;
    int underrun_blocks;

    int frames_checked;
    int frames_started;
    int frames_aborted;
    int formula_checked;
  endclass

  logic clk = 1'b0;
  logic rst;
  always #1 clk = ~clk;

  dzh_csr_if csr ();
  dzh_tx_if tx ();
  logic [SERDES_W-1:0] tx_word[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    dzh_pcs_tx #(
        .PORT(p)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .csr    (csr),
        .tx     (tx),
        .tx_word(tx_word[p])
    );
  end

  int errors = 0;
  port_c ports[PORTS];
  int latency_min[2] = '{1000, 1000};
  int latency_max[2] = '{-1, -1};
  int latency_samples[2] = '{0, 0};
  int aborts_total = 0;

  // back-to-back frames whose first beat was taken before the previous end_commit
  int early_takes[2] = '{0, 0};
  int lost_starts = 0;

  `include "tb_pcs_tx_fec.svh"
  `include "tb_pcs_tx_fec_cases.svh"

  function automatic longint now();
    return ($time - 1) / 2;
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", now(), text);
  endfunction

  function automatic int width_of(input bit rate);
    return rate ? WIDE_W : NARROW_W;
  endfunction

  function automatic frame_c make_frame(input int length, input abort_kind_e kind = ABORT_NONE,
                                        input int offset = 0);
    frame_c f = new();
    logic [31:0] c;
    for (int i = 0; i < length; i++) f.data.push_back(8'($urandom));
    f.padded = length < 60 ? 60 : length;
    f.fcs_block = (f.padded + 11) / 8;
    f.stream = f.data;
    while (f.stream.size() < f.padded) f.stream.push_back(8'h00);
    c = crc32(f.stream);
    for (int i = 0; i < 4; i++) f.stream.push_back(c[8*i+:8]);
    f.kind   = kind;
    f.offset = offset;
    case (kind)
      ABORT_HOLD:  f.expect_abort = 1;
      ABORT_FROM:  f.expect_abort = offset <= 0;
      ABORT_PULSE: f.expect_abort = offset == 0;
      default:     f.expect_abort = 0;
    endcase
    return f;
  endfunction

  // beat source
  task automatic send(input int p, input frame_c f, input int stop_after = -1,
                      input int stall_at = -1, input int stall_cycles = 0);
    int beats = (f.data.size() + TX_LANES - 1) / TX_LANES;
    dzh_tx_beat_t beat;
    f.back_to_back = !ports[p].gap_inserted;
    ports[p].gap_inserted = 0;
    for (int b = 0; b < beats; b++) begin
      if (b == stop_after) break;
      if (b == stall_at) begin
        tx.beat[p] <= '0;
        repeat (stall_cycles) @(posedge clk);
      end
      beat.valid = 1'b1;
      beat.first = b == 0;
      beat.last  = b == beats - 1;
      beat.count = 5'((b == beats - 1) ? f.data.size() - TX_LANES * b : TX_LANES);
      for (int i = 0; i < TX_LANES; i++)
      beat.data[i] = (i < int'(beat.count)) ? f.data[TX_LANES*b+i] : 8'($urandom);
      tx.beat[p] <= beat;
      do @(posedge clk); while (!(tx.ready[p] === 1'b1));
      if (b == 0) begin
        f.take_cycle = now();
        f.start_rate = ports[p].rate_pending ? ports[p].rate_next : ports[p].rate;
        ports[p].to_start.push_back(f);
      end
    end
  endtask

  // clause 49 block classes
  function automatic block_type_e classify(input logic [1:0] sync, input logic [63:0] payload);
    if (sync == 2'b10) return TYPE_D;
    if (sync != 2'b01) return TYPE_E;
    case (payload[7:0])
      8'h1E: return (payload[63:8] == '0) ? TYPE_C : TYPE_E;
      8'h55: return (payload[63:8] == 56'h020000_00_020000) ? TYPE_C : TYPE_E;
      8'h78: return TYPE_S;
      8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF: begin
        int k = term_bytes_of(payload[7:0]);
        if (k < 7 && (payload >> (8 + 8 * k)) != 0) return TYPE_E;
        return TYPE_T;
      end
      default: return TYPE_E;
    endcase
  endfunction

  function automatic int term_bytes_of(input logic [7:0] block_type);
    case (block_type)
      8'h87:   return 0;
      8'h99:   return 1;
      8'hAA:   return 2;
      8'hB4:   return 3;
      8'hCC:   return 4;
      8'hD2:   return 5;
      8'hE1:   return 6;
      default: return 7;
    endcase
  endfunction

  function automatic void rx_reset(input int p);
    port_c s = ports[p];
    s.rx_bits.delete();
    s.locked = 0;
    s.synced = 0;
    s.pending_valid = 0;
    s.state = RX_INIT;
    s.mac_in_frame = 0;
    s.have_prev = 0;
    s.deficit = 0;
    s.fillers = 0;
  endfunction

  // frame checks at the end of a decoded frame
  function automatic void close_frame(input int p, input int term_bytes, input bit by_term);
    port_c s = ports[p];
    decoded_c d = s.current;
    frame_c f = d.frame;
    int g;
    int k_prev;
    int gmin;
    s.mac_in_frame = 0;
    s.fillers = 0;
    if (f == null) return;
    s.frames_checked++;
    if (f.expect_abort) begin
      if (!d.error) fail("aborted frame decoded without error");
      if (d.error_blocks != 1) fail($sformatf("aborted frame with %0d error blocks", d.error_blocks));
      if (d.bytes.size() != 8 * (f.fcs_block - 1)) begin
        fail($sformatf("aborted frame delivered %0d bytes, expected %0d", d.bytes.size(),
                       8 * (f.fcs_block - 1)));
      end
      for (int i = 0; i < d.bytes.size() && i < f.stream.size(); i++)
      if (d.bytes[i] != f.stream[i]) begin
        fail($sformatf("aborted frame byte %0d differs", i));
        break;
      end
      if (fcs_valid(d.bytes)) fail("aborted frame decodes with a valid FCS");
      if (by_term != (((f.padded + 4) % 8) == 0)) fail("aborted frame ends in the wrong block");
    end else if (f.expect_underrun) begin
      if (!d.error) fail("underrun frame decoded without error");
      s.underrun_blocks += d.error_blocks;
    end else begin
      if (d.error) fail($sformatf("frame of %0d bytes decoded with error", f.data.size()));
      if (!by_term) fail("frame not ended by a terminate block");
      if (term_bytes != (f.padded + 4) % 8) fail("terminate block size");
    end
    if (!f.expect_underrun) begin
      if (!f.expect_abort && !fcs_valid(d.bytes))
        fail($sformatf("frame of %0d bytes has a bad FCS", f.data.size()));
      if (!f.expect_abort && d.bytes.size() != f.stream.size()) begin
        fail($sformatf("frame length %0d, expected %0d", d.bytes.size(), f.stream.size()));
      end else if (!f.expect_abort) begin
        for (int i = 0; i < d.bytes.size(); i++)
        if (d.bytes[i] != f.stream[i]) begin
          fail($sformatf("frame byte %0d differs", i));
          break;
        end
      end
    end else if (d.bytes != f.stream) begin
      fail("underrun frame bytes differ");
    end

    // Gap and deficit idle count. The gap across a mode change is not checked, because the cut
    // word or codeword can take idle blocks after the first one with it, and the new path keeps
    // its own deficit count. The count here then restarts at 0, which keeps it at or below the
    // design's count, so the minimum check stays sound.
    if (f.after_switch) begin
      s.deficit = 0;
    end else if (s.have_prev) begin
      k_prev = (s.last_checked.padded + 4) % 8;
      g = (8 - k_prev) + 8 * d.fillers;
      gmin = (16 - k_prev >= 9 + s.deficit) ? 16 - k_prev : 24 - k_prev;
      if (g < 9 + s.deficit) fail($sformatf("gap %0d below minimum with deficit %0d", g, s.deficit));
      if (f.back_to_back && g != gmin && !fec_mode(p) && !fec_ports[p].tracking)
        fail($sformatf("port %0d gap %0d, expected %0d", p, g, gmin));
      if (f.back_to_back && !f.rate_changed && !s.last_checked.rate_changed &&
          f.take_cycle < s.last_checked.end_seen)
        early_takes[s.rate]++;
      s.deficit = s.deficit + 12 - g;
      if (s.deficit < 0) s.deficit = 0;
    end
    s.have_prev = 1;
    s.last_checked = f;
  endfunction

  // decoded start: pair it with the next start_commit
  function automatic void open_frame(input int p, input longint block_cycle);
    port_c s = ports[p];
    decoded_c d = new();
    d.start_cycle = block_cycle;
    d.fillers = s.fillers;
    while (s.to_check.size() != 0 && s.to_check[0].start_cycle < block_cycle) begin
      fail($sformatf("port %0d frame started at %0d never decoded", p, s.to_check[0].start_cycle));
      void'(s.to_check.pop_front());
    end
    if (s.to_check.size() != 0 && s.to_check[0].start_cycle == block_cycle) begin
      d.frame = s.to_check.pop_front();
      d.frame.after_switch = fec_ports[p].gap_reset;
      fec_ports[p].gap_reset = 0;
    end else begin
      fail($sformatf("port %0d decoded a start at %0d with no start_commit", p, block_cycle));
    end
    s.current = d;
    s.mac_in_frame = 1;
  endfunction

  function automatic void note_block(input int p, input longint block_cycle);
    port_c s = ports[p];
    frame_c f;
    if (!s.mac_in_frame || s.current.frame == null) return;
    s.current.blocks++;
    f = s.current.frame;
    if (s.current.blocks == f.fcs_block && !f.expect_underrun && f.end_seen != block_cycle) begin
      fail($sformatf("port %0d last FCS block in word %0d, end_commit at %0d", p, block_cycle,
                     f.end_seen));
    end
  endfunction

  // clause 49 receive state machine, run one block behind for the terminate check
  function automatic void rx_process(input int p, input logic [1:0] sync,
                                     input logic [63:0] payload, input longint block_cycle,
                                     input block_type_e next_type);
    port_c s = ports[p];
    block_type_e kind = classify(sync, payload);
    rx_state_e next_state;
    bit next_ok = next_type == TYPE_S || next_type == TYPE_C;

    case (s.state)
      RX_D:
      next_state = (kind == TYPE_D) ? RX_D : (kind == TYPE_T && next_ok) ? RX_T : RX_E;
      RX_E:
      next_state = (kind == TYPE_C) ? RX_C : (kind == TYPE_D) ? RX_D :
          (kind == TYPE_T && next_ok) ? RX_T : RX_E;
      default: next_state = (kind == TYPE_C) ? RX_C : (kind == TYPE_S) ? RX_D : RX_E;
    endcase
    s.state = next_state;

    case (next_state)
      RX_C: begin
        bit fault = payload[7:0] == 8'h55;
        if (s.mac_in_frame) begin
          if (!s.current.error) fail("idle inside a frame");
          close_frame(p, 0, 0);
        end
        if (!s.synced) begin
          s.synced = 1;
          while (s.to_check.size() != 0 && s.to_check[0].start_cycle < block_cycle) begin
            void'(s.to_check.pop_front());
            fec_ports[p].unchecked_frames++;
          end
        end
        s.fillers++;
        if (fault) s.fault_blocks++;
        if (fault && !s.fault_mode && block_cycle > s.fault_since + 4)
          fail("remote fault block without local fault");
        if (!fault && s.fault_mode && block_cycle > s.fault_since + 4)
          fail("idle block during local fault");
      end
      RX_D: begin
        if (kind == TYPE_S) begin
          if (payload[63:8] != 56'hD5_5555_5555_5555)
            fail($sformatf("port %0d bad preamble %h in the block of cycle %0d", p, payload, block_cycle));
          if (s.mac_in_frame) fail("start inside a frame");
          if (s.synced) open_frame(p, block_cycle);
        end else if (s.mac_in_frame) begin
          note_block(p, block_cycle);
          for (int i = 0; i < 8; i++) s.current.bytes.push_back(payload[8*i+:8]);
        end else if (s.synced) begin
          fail("data block outside a frame");
        end
      end
      RX_T: begin
        int k = term_bytes_of(payload[7:0]);
        if (s.mac_in_frame) begin
          note_block(p, block_cycle);
          for (int i = 0; i < k; i++) s.current.bytes.push_back(payload[8+8*i+:8]);
          close_frame(p, k, 1);
        end else if (s.synced) begin
          fail("terminate outside a frame");
        end
      end
      default: begin
        if (kind == TYPE_S) begin
          lost_starts++;
          if (s.synced) fail($sformatf("port %0d start block at %0d decoded as error", p, block_cycle));
        end
        if (!(sync == 2'b01 && payload == {{8{7'h1E}}, 8'h1E})) begin
          if (s.synced) fail($sformatf("port %0d malformed block %b %h", p, sync, payload));
        end
        if (s.mac_in_frame) begin
          note_block(p, block_cycle);
          s.current.error = 1;
          s.current.error_blocks++;
          if (s.current.frame != null && s.current.frame.expect_abort &&
              s.current.blocks != s.current.frame.fcs_block) begin
            fail("error block not in place of the last FCS block");
          end
        end else if (s.synced) begin
          fail("error block outside a frame");
        end
      end
    endcase
  endfunction

  // block arrival: commit point prediction, then the state machine one block behind
  function automatic void rx_block(input int p, input logic [1:0] sync, input logic [63:0] payload,
                                   input longint block_cycle, input int block_offset);
    port_c s = ports[p];
    block_type_e kind;
    if (s.skip_blocks > 0) begin
      s.skip_blocks--;
      return;
    end
    kind = classify(sync, payload);
    if (kind == TYPE_S && !fec_mode(p)) begin
      foreach (s.in_flight[i]) begin
        frame_c f = s.in_flight[i];
        if (f.start_cycle == block_cycle && !f.end_known) begin
          f.end_cycle = block_cycle + (block_offset + 66 * f.fcs_block) / width_of(s.rate);
          f.end_known = !f.rate_changed && !f.expect_underrun;
          if (f.end_known && (f.kind == ABORT_FROM || f.kind == ABORT_PULSE) &&
              f.end_cycle - 2 + f.offset < now()) begin
            fail("abort could not be scheduled in time");
          end
        end
      end
    end
    if (s.pending_valid) rx_process(p, s.pending_sync, s.pending_payload, s.pending_cycle, kind);
    s.pending_valid   = 1;
    s.pending_sync    = sync;
    s.pending_payload = payload;
    s.pending_cycle   = block_cycle;
  endfunction

  // each bit is kept with the cycle and position of its word
  function automatic void rx_word(input int p, input logic [WIDE_W-1:0] word, input int width,
                                  input longint word_cycle);
    port_c s = ports[p];
    for (int i = 0; i < width; i++) s.rx_bits.push_back(word_cycle * 256 + i * 2 + word[i]);
    if (!s.locked && s.rx_bits.size() >= 66 * (LOCK_HEADERS + 1)) begin
      for (int offset = 0; offset < 66; offset++) begin
        bit good = 1;
        for (int j = 0; j < LOCK_HEADERS; j++)
        good &= s.rx_bits[offset+66*j][0] != s.rx_bits[offset+66*j+1][0];
        if (good) begin
          for (int i = 0; i < offset; i++) void'(s.rx_bits.pop_front());
          s.locked = 1;
          s.skip_blocks = 1;
          break;
        end
      end
      if (!s.locked) begin
        fail("receiver cannot find block lock");
        s.rx_bits.delete();
      end
    end
    while (s.locked && s.rx_bits.size() >= 66) begin
      logic [1:0] sync;
      logic [63:0] line;
      logic [63:0] payload;
      bit known;
      longint first = s.rx_bits[0];
      sync = {s.rx_bits[1][0], s.rx_bits[0][0]};
      for (int i = 0; i < 64; i++) line[i] = s.rx_bits[2+i][0];
      payload = fec_descramble_block(p, sync, line, 0, known);
      for (int i = 0; i < 66; i++) void'(s.rx_bits.pop_front());
      rx_block(p, sync, payload, first / 256, int'((first % 256) / 2));
    end
  endfunction

  // monitor: commits, receiver, abort drive
  function automatic void monitor(input int p);
    port_c s = ports[p];
    longint c = now();
    int width;
    int loads;
    logic [WIDE_W-1:0] word;

    if (rst) begin
      s.after_reset = 1;
      s.rate = 0;
      s.rate_pending = 0;
      s.model_bits = 0;
      rx_reset(p);
      s.to_start.delete();
      s.in_flight.delete();
      s.to_check.delete();
      tx.abort_req[p] <= 1'b0;
      return;
    end

    word = WIDE_W'(tx_word[p]);
    if (s.after_reset) begin
      s.after_reset = 0;
      s.release_cycle = c;
      if (word[SERDES_W-1:0] !== RESET_PATTERN[SERDES_W-1:0])
        fail("first word after reset is not the reset pattern");
      return;
    end

    // rate of this word
    if (s.rate_pending && c >= s.rate_at) begin
      s.rate = s.rate_next;
      s.rate_pending = 0;
      foreach (s.in_flight[i]) begin
        s.in_flight[i].rate_changed = 1;
        s.in_flight[i].end_known = 0;
      end
      foreach (s.to_start[i]) s.to_start[i].rate_changed = 1;
    end
    width = width_of(s.rate);
    if (!s.rate && SERDES_W > NARROW_W && word[WIDE_W-1:NARROW_W] != 0)
      fail("upper word bits set at 10G");
    if (fec_ports[p].late_pending) begin
      tx.abort_req[p] <= 1'b0;
      fec_ports[p].late_pending = 0;
    end

    // gearbox schedule, a load whenever the word would run short
    loads = (s.model_bits < width - 66) ? 2 : (s.model_bits < width) ? 1 : 0;
    s.loads_at[c] = loads;
    s.model_bits += 66 * loads - width;

    // commits
    if (tx.start_commit[p] === 1'b1) begin
      frame_c f;
      if (s.to_start.size() == 0) begin
        fail("start_commit with no frame offered");
      end else begin
        f = s.to_start.pop_front();
        f.start_cycle = c;
        s.frames_started++;
        if (loads == 0 && !fec_ports[p].on && !fec_ports[p].tracking)
          fail("start block not on a gearbox load");
        if (fec_ports[p].tracking) begin
          fec_ports[p].starts_taken++;
          // the first beat of a frame taken from the write cycle on waits for the new mode
          if (fec_ports[p].switch_pending && f.take_cycle >= fec_ports[p].write_cycle)
            fec_ports[p].late_starts.push_back(c);
        end else if (fec_ports[p].on) begin
          fec_start_commit(p, f, c);
        end else if (f.idle_before && !f.rate_changed) begin
          int latency = int'(c - f.take_cycle);
          for (longint t = f.take_cycle + 2; t < c; t++)
          if (s.loads_at.exists(t) && s.loads_at[t] != 0)
            fail("start block missed the next block boundary");
          if (latency < latency_min[s.rate]) latency_min[s.rate] = latency;
          if (latency > latency_max[s.rate]) latency_max[s.rate] = latency;
          latency_samples[s.rate]++;
        end
        if (f.kind == ABORT_HOLD) tx.abort_req[p] <= 1'b1;
        s.in_flight.push_back(f);
        s.to_check.push_back(f);
      end
    end
    if (tx.end_commit[p] === 1'b1) begin
      frame_c f;
      if (s.in_flight.size() == 0) begin
        fail("end_commit with no frame in flight");
      end else begin
        f = s.in_flight.pop_front();
        f.end_seen = c;
        if (fec_ports[p].tracking) begin
          if (f.end_known) begin
            s.formula_checked++;
            if (c != f.end_cycle)
              fail($sformatf("port %0d end_commit at %0d, commit point formula gives %0d", p, c,
                             f.end_cycle));
          end
        end else if (fec_ports[p].on) begin
          fec_end_commit(p, f, c);
        end else if (f.end_known) begin
          s.formula_checked++;
          if (c != f.end_cycle)
            fail($sformatf("port %0d end_commit at %0d, commit point formula gives %0d", p, c,
                           f.end_cycle));
        end else if (!f.rate_changed && !f.expect_underrun && s.synced) begin
          fail("end_commit before the start block was decoded");
        end
        if (tx.end_aborted[p] !== f.expect_abort) begin
          fail($sformatf("end_aborted %0b, expected %0b (kind %0d offset %0d length %0d)",
                         tx.end_aborted[p], f.expect_abort, f.kind, f.offset, f.data.size()));
        end
        if (f.expect_abort) begin
          s.frames_aborted++;
          aborts_total++;
        end
        if (f.kind != ABORT_NONE) tx.abort_req[p] <= 1'b0;
        if (f.kind == ABORT_LATE) begin
          tx.abort_req[p] <= 1'b1;
          fec_ports[p].late_pending = 1;
          fec_late_requests++;
        end
      end
    end

    if (fec_ports[p].tracking) begin
      fec_track_word(p, word, c);
    end else if (c < fec_ports[p].ignore_until) begin
      rx_reset(p);
    end else if (fec_ports[p].on) begin
      fec_word(p, word, c);
      fec_abort_drive(p, c);
    end else begin
      rx_word(p, word, width, c);
    end

    // abort levels and pulses relative to the predicted load of the last FCS block
    if (s.in_flight.size() != 0 && s.in_flight[0].end_known && !fec_mode(p)) begin
      frame_c f = s.in_flight[0];
      if ((f.kind == ABORT_FROM || f.kind == ABORT_PULSE) && c == f.end_cycle - 2 + f.offset)
        tx.abort_req[p] <= 1'b1;
      if (f.kind == ABORT_PULSE && c == f.end_cycle - 1 + f.offset) tx.abort_req[p] <= 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) monitor(p);
  end

  `include "dzh_csr_tasks.svh"

  task automatic set_rate(input int p, input bit rate);
    ports[p].rate_next = HAS_25G && rate;
    ports[p].rate_at = now() + RATE_DELAY;
    ports[p].rate_pending = 1;
    csr_write(port_addr(8'(p), PCS_RX_CTRL), 32'(rate));
    @(posedge clk);
  endtask

  task automatic idle(input int p, input int cycles);
    if (cycles > 0) begin
      ports[p].gap_inserted = 1;
      tx.beat[p] <= '0;
    end
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(input int p);
    int guard = 0;
    port_c s = ports[p];
    tx.beat[p] <= '0;
    while ((s.to_start.size() != 0 || s.in_flight.size() != 0 || s.to_check.size() != 0) &&
           guard < 3000) begin
      @(posedge clk);
      guard++;
    end
    idle(p, 60);
    if (s.to_check.size() != 0) fail($sformatf("port %0d frames left undecoded", p));
  endtask

  task automatic run_idle_frames(input int p, input int count);
    for (int i = 0; i < count; i++) begin
      frame_c f = make_frame(1 + $urandom_range(0, 199));
      idle(p, 30 + $urandom_range(0, 40));
      f.idle_before = 1;
      send(p, f);
    end
    drain(p);
  endtask

  task automatic run_back_to_back(input int p, input int count, input int max_length);
    for (int i = 0; i < count; i++) send(p, make_frame(1 + $urandom_range(0, max_length - 1)));
    drain(p);
  endtask

  // every last-beat count and terminate position, back to back
  task automatic run_sweep(input int p);
    for (int length = 1; length <= 140; length++) send(p, make_frame(length));
    for (int length = 140; length >= 1; length -= 3) send(p, make_frame(length));
    drain(p);
  endtask

  // an abort at every terminate position, each with a frame queued behind it
  task automatic run_aborts(input int p);
    int lengths[$];
    for (int length = 60; length <= 75; length++) lengths.push_back(length);
    lengths.push_back(1);
    lengths.push_back(33);
    lengths.push_back(59);
    for (int length = 120; length <= 127; length++) lengths.push_back(length);
    foreach (lengths[n]) begin
      for (int variant = 0; variant < 8; variant++) begin
        frame_c f;
        case (variant)
          0: f = make_frame(lengths[n], ABORT_HOLD);
          1, 2, 3, 4, 5: f = make_frame(lengths[n], ABORT_FROM, variant - 4);
          6: f = make_frame(lengths[n], ABORT_PULSE, 0);
          default: f = make_frame(lengths[n], ABORT_PULSE, 1);
        endcase
        if (variant % 3 == 0) idle(p, 9);
        send(p, f);
        send(p, make_frame(1 + $urandom_range(0, 90)));
      end
    end
    drain(p);
  endtask

  task automatic run_fault(input int p);
    ports[p].fault_mode  = 1;
    ports[p].fault_since = now();
    tx.rx_link[p] <= '{local_fault: 1'b1, default: 1'b0};
    idle(p, 50);
    run_back_to_back(p, 20, 100);
    run_idle_frames(p, 5);
    ports[p].fault_mode  = 0;
    ports[p].fault_since = now();
    tx.rx_link[p] <= '0;
    idle(p, 50);
    if (ports[p].fault_blocks < 20) fail("too few remote fault blocks");
  endtask

  // port 1 changes rate under traffic while port 0 carries checked traffic
  task automatic run_rate_change();
    int started = ports[0].frames_checked;
    fork
      run_back_to_back(0, 150, 200);
      begin
        for (int i = 0; i < 6; i++) begin
          fork
            run_back_to_back(1, 6, 300);
            begin
              repeat (40 + $urandom_range(0, 60)) @(posedge clk);
              set_rate(1, !ports[1].rate_next);
            end
          join
        end
        run_idle_frames(1, 10);
      end
    join
    if (ports[0].frames_checked - started < 150) fail("port 0 lost frames during the rate changes");
  endtask

  // a source that breaks the no-gap rule, with the source rule checks switched off
  task automatic run_underrun(input int p);
    logic [31:0] count_before;
    logic [31:0] count_after;
    frame_c f;
    int seen = ports[p].underrun_blocks;
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_UNDERRUNS), count_before);
    $assertoff;
    for (int i = 0; i < 3; i++) begin
      f = make_frame(150 + 16 * i);
      f.expect_underrun = 1;
      send(p, f, -1, 3, 30 + 10 * i);
      drain(p);
    end
    $asserton;
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_UNDERRUNS), count_after);
    if (ports[p].underrun_blocks - seen < 3) fail("too few underrun error blocks decoded");
    if (count_after - count_before != 32'(ports[p].underrun_blocks - seen)) begin
      fail($sformatf("UNDERRUNS rose by %0d, receiver saw %0d error blocks", count_after - count_before,
                     ports[p].underrun_blocks - seen));
    end
  endtask

  task automatic run_registers(input int underruns);
    logic [31:0] value;
    for (int p = 0; p < PORTS; p++) begin
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FRAMES), value);
      if (value != 32'(ports[p].frames_started))
        fail($sformatf("port %0d FRAMES %0d, expected %0d", p, value, ports[p].frames_started));
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_ABORTS), value);
      if (value != 32'(ports[p].frames_aborted))
        fail($sformatf("port %0d ABORTS %0d, expected %0d", p, value, ports[p].frames_aborted));
    end
    csr_read(CSR_T_PCS_TX, port_addr(8'(0), PCS_TX_UNDERRUNS), value);
    if (value != 0) fail("underruns counted on port 0");
    csr_read(CSR_T_PCS_TX + 1, port_addr(8'(1), PCS_TX_UNDERRUNS), value);
    if (value != 32'(underruns)) fail("UNDERRUNS of port 1");
    set_rate(0, 1);
    idle(0, 10);
    csr_read(CSR_T_PCS_TX, port_addr(8'(0), PCS_TX_STATUS), value);
    if (value != 32'h1) fail("STATUS.RATE does not follow the RX PCS CTRL write");
    csr_read(CSR_T_PCS_TX, port_addr(8'(0), PCS_RX_CTRL), value);
    if (value != 0) fail("answered the RX PCS address");
    set_rate(1, 0);
    csr_read(CSR_T_PCS_TX, port_addr(8'(0), PCS_TX_STATUS), value);
    if (value != 32'h1) fail("took the rate of another port");
    csr_read(CSR_T_PCS_TX, port_addr(8'(1), PCS_TX_STATUS), value);
    if (value != 0) fail("answered another port's address");
    set_rate(0, 0);
    idle(0, 10);
    csr_read(CSR_T_PCS_TX, port_addr(8'(0), PCS_TX_STATUS), value);
    if (value != 32'h0) fail("STATUS.RATE does not clear");
  endtask

  task automatic run_reset();
    frame_c f = make_frame(600);
    send(0, f, 20);
    rst <= 1'b1;
    idle(0, 3);
    if (tx_word[0][NARROW_W-1:0] !== RESET_PATTERN[NARROW_W-1:0])
      fail("no reset pattern during reset");
    rst <= 1'b0;
    f = make_frame(64);
    f.idle_before = 1;
    send(0, f);
    if (f.take_cycle != ports[0].release_cycle) fail("first beat not taken in the first cycle after reset");
    idle(0, 400);
    run_back_to_back(0, 30, 200);
    run_idle_frames(0, 10);
  endtask

  task automatic run_rate(input bit rate);
    for (int p = 0; p < PORTS; p++) set_rate(p, rate);
    idle(0, 300);
    fork
      run_idle_frames(0, 80);
      run_sweep(1);
    join
    fork
      run_sweep(0);
      run_idle_frames(1, 40);
    join
    fork
      run_back_to_back(0, 300, 160);
      run_aborts(1);
    join
    fork
      run_aborts(0);
      run_back_to_back(1, 100, 250);
    join
    fork
      run_fault(0);
      run_back_to_back(1, 200, 200);
    join
  endtask

  initial begin
    int underruns;
    rst = 1'b1;
    csr_drive = '0;
    for (int p = 0; p < PORTS; p++) begin
      ports[p] = new();
      fec_ports[p] = new();
      tx.beat[p] = '0;
      tx.abort_req[p] = 1'b0;
      tx.rx_link[p] = '0;
    end
    idle(0, 5);
    rst <= 1'b0;
    idle(0, 5);

    if ($value$plusargs("fec_case=%s", fec_case_name)) begin
      run_fec_case(fec_case_name);
      errors += u_csr_monitor.differences();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if ($test$plusargs("fec")) begin
      run_fec();
      fec_report();
      for (int p = 0; p < PORTS; p++) begin
        $display("port %0d: %0d frames checked, %0d aborted", p, ports[p].frames_checked,
                 ports[p].frames_aborted);
        if (ports[p].frames_checked < 500) fail("too few frames checked");
        if (ports[p].frames_aborted < 60) fail("too few aborted frames");
      end
      errors += u_csr_monitor.differences();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    run_rate(0);
    if (HAS_25G) run_rate(1);
    if (HAS_25G) run_rate_change();
    set_rate(1, 0);
    idle(1, 20);
    run_underrun(1);
    underruns = ports[1].underrun_blocks;
    run_registers(underruns);
    run_reset();

    for (int r = 0; r < (HAS_25G ? 2 : 1); r++) begin
      $display("LATENCY pcs_tx %0s first beat to start_commit min %0d max %0d cycles over %0d frames",
               r ? "25G" : "10G", latency_min[r], latency_max[r], latency_samples[r]);
      if (latency_samples[r] < 50) fail("too few latency samples");
    end
    if (latency_min[0] < 2 || latency_max[0] > 4) fail("10G latency outside 2 to 4 cycles");
    if (HAS_25G && (latency_min[1] != 2 || latency_max[1] != 2)) fail("25G latency not 2 cycles");
    for (int r = 0; r < (HAS_25G ? 2 : 1); r++) begin
      $display("EARLY pcs_tx %0s first beats taken before the previous end_commit, gap checked: %0d",
               r ? "25G" : "10G", early_takes[r]);
      if (early_takes[r] < 100) fail("too few first beats taken before the previous end_commit");
    end
    for (int p = 0; p < PORTS; p++) begin
      $display("port %0d: %0d frames checked, %0d aborted, %0d commit points checked", p,
               ports[p].frames_checked, ports[p].frames_aborted, ports[p].formula_checked);
      if (ports[p].frames_checked < 800) fail("too few frames checked");
      if (ports[p].formula_checked < 500) fail("too few commit points checked");
    end
    if (aborts_total < 200) fail("too few aborted frames");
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
