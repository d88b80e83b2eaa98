  // rs-fec transmit checks, included in tb_pcs_tx

  localparam int CW_WORDS = 66;
  localparam int XBLOCK_BITS = 257;
  localparam int CW_XBLOCKS = 20;
  localparam logic [63:0] AM_LANE0 = 64'hCC_DE_97_3E_33_21_68_C1;
  localparam logic [256:0] CW_MARKER = {{4{AM_LANE0}}, 1'b0};
  localparam int FEC_LATENCY_MIN = 4;
  localparam int FEC_LATENCY_MAX = 10;
  localparam int FEC_LATENCY_PLAIN_MAX = 7;

  // bins 0 to 3 start block in place k of the group before the marker, 4 to 7 in the group after
  // it, 8 to 15 the same for the terminate block, 16 a frame on both sides, 17 idle on both sides
  localparam int MARKER_BINS = 18;
  localparam int LOCK_WORDS = (65 + 66 * LOCK_HEADERS) / 80 + 2;
  localparam int SWITCH_HOLD_LIMIT = 4000;

  class fec_port_c;
    bit on;
    bit aligned;
    int spacing;
    logic [79:0] words[$];
    longint first_cycle;
    int index;
    int codewords;
    int markers;
    int marker_frames;
    bit [CW_XBLOCKS-1:0] start_after_marker;
    int current_xblock;
    bit current_marker;
    int fd;
    int wait_cycles;
    bit late_pending;
    longint ignore_until;

    // decode of each transcoded block as soon as its bits are in
    int next_xblock;
    int period_codewords;
    string dumps[$];

    // marker position against the groups on either side
    block_type_e prev_kinds[4];
    bit prev_valid;
    bit bins_pending;
    int marker_bins[MARKER_BINS];
    int starts_at[CW_XBLOCKS][4];
    int start_xblock[longint];
    bit start_marker[longint];

    // mode changes followed on the words
    bit tracking;
    bit rx_fec;
    bit switch_pending;
    bit switch_to;
    longint switch_write;
    longint write_cycle;
    longint late_starts[$];
    logic [79:0] held_words[$];
    longint held_cycles[$];
    int held_tested;
    bit fresh;
    bit gap_reset;
    int switches[2];
    longint switch_delay_max[2];
    int switch_frames_max[2];
    int starts_taken;
    int starts_at_write;
    int unchecked_frames;
    bit cw_marker;
    int fresh_kinds[2];
    int leftover_bits_max;
    longint slow_starts[$];
  endclass

  fec_port_c fec_ports[PORTS];
  int fec_latency_min = 1000;
  int fec_latency_max = -1;
  int fec_latency_samples = 0;
  int fec_bound_min = 1000;
  int fec_bound_hits = 0;
  int fec_bound_checked = 0;
  int fec_bound_least[int];
  int fec_edge_aborts = 0;
  int fec_late_requests = 0;
  string fec_dump_name[PORTS];

  // abort requests seen while the last fcs block waits, sampled as the dut samples them
  logic [PORTS-1:0] abort_hit;
  int abort_hit_wait[PORTS];
  int waiting_count[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_abort_seen
    always_ff @(posedge clk) begin
      if (rst || tx.end_commit[p]) begin
        abort_hit[p] <= 1'b0;
        waiting_count[p] <= 0;
      end else if (tx.fcs_waiting[p]) begin
        waiting_count[p] <= waiting_count[p] + 1;
        if (tx.abort_req[p] && !abort_hit[p]) begin
          abort_hit[p] <= 1'b1;
          abort_hit_wait[p] <= waiting_count[p];
        end
      end
    end
  end

  // release bound of the ord unit for an fec order port, from the interface specification
  function automatic int fec_commit_bound(input int n);
    int q = n / 4;
    int r = n % 4;
    return 3 * q + q / 5 + 1 + (r + 1) / 2;
  endfunction

  function automatic logic [7:0] type_of_nibble(input logic [3:0] nibble, output bit known);
    logic [7:0] types[15] = '{8'h1E, 8'h2D, 8'h33, 8'h4B, 8'h55, 8'h66, 8'h78, 8'h87, 8'h99,
                              8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF};
    known = 0;
    foreach (types[i]) begin
      if (types[i][3:0] == nibble) begin
        known = 1;
        return types[i];
      end
    end
    return 8'h00;
  endfunction

  function automatic bit fec_mode(input int p);
    return fec_ports[p].tracking ? fec_ports[p].rx_fec : fec_ports[p].on;
  endfunction

  // descramble one block, restoring the type nibble of a first control block
  function automatic logic [63:0] fec_descramble_with(ref logic [57:0] state,
                                                      input logic [63:0] bits, input bit restore,
                                                      output bit known);
    logic [63:0] payload;
    logic [7:0] block_type;
    known = 1;
    for (int i = 0; i < 64; i++) begin
      bit received;
      if (restore && i == 4) block_type = type_of_nibble(payload[3:0], known);
      if (restore && i >= 4 && i < 8) begin
        payload[i] = block_type[i];
        received = payload[i] ^ state[38] ^ state[57];
      end else begin
        received = bits[i];
        payload[i] = received ^ state[38] ^ state[57];
      end
      state = {state[56:0], received};
    end
    return payload;
  endfunction

  // Both paths restart their scrambler at all ones when they take over the line, so the first
  // block after a mode change is descrambled from that state and must be an idle or start block.
  function automatic logic [63:0] fec_descramble_block(input int p, input logic [1:0] sync,
                                                       input logic [63:0] bits,
                                                       input bit restore, output bit known);
    port_c s = ports[p];
    fec_port_c fp = fec_ports[p];
    logic [63:0] payload;
    block_type_e kind;
    if (!fp.fresh) return fec_descramble_with(s.descrambler, bits, restore, known);
    fp.fresh = 0;
    s.descrambler = '1;
    payload = fec_descramble_with(s.descrambler, bits, restore, known);
    kind = classify(sync, payload);
    if (kind == TYPE_S && payload[63:8] != 56'hD5_5555_5555_5555) kind = TYPE_E;
    if (known && (kind == TYPE_C || kind == TYPE_S)) begin
      $display("FEC port %0d cycle %0d: first block after the mode change is %0s", p, now(),
               kind == TYPE_S ? "a start" : "idle");
      fp.fresh_kinds[kind == TYPE_S]++;
    end else begin
      fail($sformatf("port %0d first block after the mode change is neither idle nor a start", p));
    end
    return payload;
  endfunction

  function automatic block_type_e fec_block(input int p, input logic [1:0] sync,
                                            input logic [63:0] bits, input bit restore,
                                            input longint block_cycle, input longint start_cycle,
                                            input int place);
    port_c s = ports[p];
    fec_port_c fp = fec_ports[p];
    logic [63:0] payload;
    bit known;
    payload = fec_descramble_block(p, sync, bits, restore, known);
    if (restore && !known && fp.aligned && s.synced)
      fail($sformatf("port %0d first control block with unknown low nibble", p));
    if (sync == 2'b01 && payload[7:0] == 8'h78) begin
      if (fp.current_marker) fp.start_after_marker[fp.current_xblock] = 1;
      fp.starts_at[fp.current_xblock][place]++;
      fp.start_xblock[start_cycle] = fp.current_xblock;
      fp.start_marker[start_cycle] = fp.current_marker;
      rx_block(p, sync, payload, start_cycle, 0);
    end else begin
      rx_block(p, sync, payload, block_cycle, 0);
    end
    return classify(sync, payload);
  endfunction

  // one transcoded block whose bit 0 is codeword bit base
  function automatic void fec_xblock(input int p, input logic [256:0] xblock, input longint cycle0,
                                     input int base, output block_type_e kinds[4]);
    int pos;
    bit first = 1;
    longint bit0_cycle = cycle0 + base / 80;
    if (xblock[0]) begin
      for (int k = 0; k < 4; k++) begin
        pos = 1 + 64 * k;
        kinds[k] = fec_block(p, 2'b10, xblock[pos+:64], 0, bit0_cycle,
                             cycle0 + (base + pos) / 80, k);
      end
      return;
    end
    if (xblock[4:1] == 4'hF) fail($sformatf("port %0d transcoded block without control block", p));
    pos = 5;
    for (int k = 0; k < 4; k++) begin
      if (xblock[1+k]) begin
        kinds[k] = fec_block(p, 2'b10, xblock[pos+:64], 0, bit0_cycle,
                             cycle0 + (base + pos) / 80, k);
        pos += 64;
      end else if (first) begin
        logic [63:0] bits = {xblock[pos+4+:56], 4'h0, xblock[pos+:4]};
        kinds[k] = fec_block(p, 2'b01, bits, 1, bit0_cycle, cycle0 + (base + pos) / 80, k);
        pos += 60;
        first = 0;
      end else begin
        kinds[k] = fec_block(p, 2'b01, xblock[pos+:64], 0, bit0_cycle,
                             cycle0 + (base + pos) / 80, k);
        pos += 64;
      end
    end
  endfunction

  function automatic void fec_marker_bins(input int p, input block_type_e earlier[4],
                                          input block_type_e later[4]);
    fec_port_c fp = fec_ports[p];
    bit data_both = 1;
    bit idle_both = 1;
    for (int k = 0; k < 4; k++) begin
      if (earlier[k] == TYPE_S) fp.marker_bins[k]++;
      if (later[k] == TYPE_S) fp.marker_bins[4+k]++;
      if (earlier[k] == TYPE_T) fp.marker_bins[8+k]++;
      if (later[k] == TYPE_T) fp.marker_bins[12+k]++;
      data_both &= earlier[k] == TYPE_D && later[k] == TYPE_D;
      idle_both &= earlier[k] == TYPE_C && later[k] == TYPE_C;
    end
    if (data_both) fp.marker_bins[16]++;
    if (idle_both) fp.marker_bins[17]++;
  endfunction

  function automatic void fec_decode_xblock(input int p, input int b);
    fec_port_c fp = fec_ports[p];
    logic [66*80-1:0] bits = '0;
    logic [256:0] xblock;
    block_type_e kinds[4];
    bit marker_due = fp.index % fp.spacing == 0;
    foreach (fp.words[w]) bits[80*w+:80] = fp.words[w];
    xblock = bits[XBLOCK_BITS*b+:XBLOCK_BITS];
    if (b == 0 && xblock == CW_MARKER) begin
      if (!marker_due) fail($sformatf("port %0d marker in codeword %0d", p, fp.index));
      fp.cw_marker = 1;
      if (ports[p].mac_in_frame) fp.marker_frames++;
      fp.bins_pending = fp.prev_valid;
      return;
    end
    if (b == 0 && marker_due) fail($sformatf("port %0d codeword %0d has no marker", p, fp.index));
    fp.current_xblock = b;
    fp.current_marker = marker_due;
    fec_xblock(p, xblock, fp.first_cycle, XBLOCK_BITS * b, kinds);
    if (fp.bins_pending) fec_marker_bins(p, fp.prev_kinds, kinds);
    fp.bins_pending = 0;
    fp.prev_kinds = kinds;
    fp.prev_valid = 1;
  endfunction

  // parity of a whole codeword against the model encoder
  function automatic void fec_codeword(input int p);
    fec_port_c fp = fec_ports[p];
    fec_codeword_t bits;
    fec_codeword_t expected;
    foreach (fp.words[w]) bits[80*w+:80] = fp.words[w];
    expected = fec_encode(bits[FEC_MESSAGE_BITS-1:0]);
    if (expected != bits) fail($sformatf("port %0d codeword %0d parity differs from the model", p, fp.index));
    if (fp.cw_marker) fp.markers++;
    fp.index++;
    fp.codewords++;
    fp.period_codewords++;
  endfunction

  function automatic void fec_word(input int p, input logic [79:0] word, input longint c);
    fec_port_c fp = fec_ports[p];
    if (fp.fd != 0) $fdisplay(fp.fd, "%0d %h", c, word);
    if (!fp.aligned) begin
      if (word != CW_MARKER[79:0]) return;
      fp.aligned = 1;
      fp.index = 0;
      fp.words.delete();
    end
    if (fp.words.size() == 0) begin
      fp.first_cycle = c;
      fp.next_xblock = 0;
      fp.cw_marker = 0;
    end
    fp.words.push_back(word);
    while (fp.next_xblock < CW_XBLOCKS && 80 * fp.words.size() >= XBLOCK_BITS * (fp.next_xblock + 1)) begin
      fec_decode_xblock(p, fp.next_xblock);
      fp.next_xblock++;
    end
    if (fp.words.size() == CW_WORDS) begin
      fec_codeword(p);
      fp.words.delete();
    end
  endfunction

  // a frame's commits in fec mode
  function automatic void fec_start_commit(input int p, input frame_c f, input longint c);
    if (f.idle_before && !f.rate_changed) begin
      int latency = int'(c - f.take_cycle);
      if (latency < fec_latency_min) fec_latency_min = latency;
      if (latency > fec_latency_max) fec_latency_max = latency;
      if (latency > FEC_LATENCY_PLAIN_MAX) fec_ports[p].slow_starts.push_back(c);
      fec_latency_samples++;
    end
  endfunction

  function automatic void fec_end_commit(input int p, input frame_c f, input longint c);
    int bound = fec_commit_bound(f.fcs_block);
    int margin = int'(c - 1 - f.take_cycle - 1) - bound;
    if (!f.rate_changed) begin
      fec_bound_checked++;
      if (margin < 0)
        fail($sformatf("port %0d frame of %0d blocks committed %0d cycles before the release bound",
                       p, f.fcs_block, -margin));
      if (margin < fec_bound_min) fec_bound_min = margin;
      if (!fec_bound_least.exists(f.fcs_block) || margin < fec_bound_least[f.fcs_block])
        fec_bound_least[f.fcs_block] = margin;
      if (margin == 0) fec_bound_hits++;
    end
    case (f.kind)
      ABORT_HOLD: if (!abort_hit[p]) fail("abort held from the start not seen while waiting");
      ABORT_LATE: if (abort_hit[p]) fail("late abort request seen while waiting");
      default: ;
    endcase
    f.expect_abort = abort_hit[p];
    if (abort_hit[p] && abort_hit_wait[p] == waiting_count[p] - 1) fec_edge_aborts++;
  endfunction

  // abort requests by the waiting cycle of the last fcs block
  function automatic void fec_abort_drive(input int p, input longint c);
    frame_c f;
    if (ports[p].in_flight.size() == 0) return;
    f = ports[p].in_flight[0];
    if (tx.end_commit[p] === 1'b1) return;
    if (tx.fcs_waiting[p] !== 1'b1) begin
      fec_ports[p].wait_cycles = 0;
      return;
    end
    if ((f.kind == ABORT_FROM || f.kind == ABORT_PULSE) && fec_ports[p].wait_cycles == f.offset)
      tx.abort_req[p] <= 1'b1;
    if (f.kind == ABORT_PULSE && fec_ports[p].wait_cycles == f.offset + 1)
      tx.abort_req[p] <= 1'b0;
    fec_ports[p].wait_cycles++;
  endfunction

  // the receiver starts again after a mode change, and words of the old mode are skipped
  // the csr tasks drive one bus, so forked ports take turns
  bit fec_csr_busy = 0;

  task automatic fec_csr_claim();
    while (fec_csr_busy) @(posedge clk);
    fec_csr_busy = 1;
  endtask

  task automatic set_mode(input int p, input bit rate, input bit fec);
    fec_ports[p].on = HAS_25G && rate && fec;
    fec_ports[p].aligned = 0;
    fec_ports[p].prev_valid = 0;
    fec_ports[p].bins_pending = 0;
    fec_ports[p].fresh = fec_ports[p].on;
    fec_ports[p].words.delete();
    if (!fec_ports[p].on) fec_ports[p].ignore_until = now() + 40;
    rx_reset(p);
    ports[p].rate_next = HAS_25G && rate;
    ports[p].rate_at = now() + RATE_DELAY;
    ports[p].rate_pending = 1;
    fec_csr_claim();
    csr_write(port_addr(8'(p), PCS_RX_CTRL), 32'(rate) | (32'(fec) << 1));
    @(posedge clk);
    fec_csr_busy = 0;
  endtask

  task automatic set_spacing(input int p, input int written, input int used);
    fec_ports[p].spacing = used;
    fec_csr_claim();
    csr_write(fec_port_addr(8'(p), FEC_SPACING), 32'(written));
    @(posedge clk);
    fec_csr_busy = 0;
  endtask

  // an abort by waiting cycle for every terminate position, a frame queued behind each
  task automatic run_fec_aborts(input int p);
    for (int length = 60; length <= 75; length++) begin
      for (int variant = 0; variant < 10; variant++) begin
        frame_c f;
        case (variant)
          0: f = make_frame(length, ABORT_HOLD);
          1, 2, 3, 4, 5: f = make_frame(length, ABORT_FROM, variant - 1);
          6, 7: f = make_frame(length, ABORT_PULSE, variant - 6 + $urandom_range(0, 2));
          8: f = make_frame(length, ABORT_LATE);
          default: f = make_frame(length, ABORT_FROM, $urandom_range(0, 7));
        endcase
        if (variant % 3 == 0) idle(p, $urandom_range(1, 12));
        send(p, f);
        send(p, make_frame(1 + $urandom_range(0, 90)));
      end
    end
    drain(p);
  endtask

  task automatic run_fec_idle_frames(input int p, input int count);
    for (int i = 0; i < count; i++) begin
      frame_c f = make_frame(1 + $urandom_range(0, 199));
      idle(p, 20 + $urandom_range(0, 90));
      f.idle_before = 1;
      send(p, f);
    end
    drain(p);
  endtask

  task automatic fec_registers(input int p);
    logic [31:0] value;
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_STATUS), value);
    if (value != 32'h3) fail($sformatf("port %0d STATUS %h in fec mode", p, value));
  endtask

  task automatic fec_counters(input int p, input logic [31:0] codewords_before,
                              input logic [31:0] markers_before);
    logic [31:0] value;
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_CODEWORDS), value);
    if (value - codewords_before != 32'(fec_ports[p].codewords))
      fail($sformatf("port %0d FEC_CODEWORDS rose by %0d, %0d decoded", p,
                     value - codewords_before, fec_ports[p].codewords));
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_MARKERS), value);
    if (value - markers_before != 32'(fec_ports[p].markers))
      fail($sformatf("port %0d FEC_MARKERS rose by %0d, %0d decoded", p, value - markers_before,
                     fec_ports[p].markers));
  endtask

  // second implementation of the code: every codeword and marker through reedsolo
  task automatic fec_reedsolo(input string out_dir);
    string command;
    string root_dir;
    int status;
    if (!$value$plusargs("root=%s", root_dir)) root_dir = ".";
    command = {"python3 ", root_dir, "/dv/scripts/check_fec_tx.py"};
    for (int p = 0; p < PORTS; p++) begin
      command = {
        command,
        $sformatf(" %s:%0d:%0d", fec_dump_name[p], fec_ports[p].spacing, fec_ports[p].codewords)
      };
    end
    status = $system(command);
    if (status != 0) fail($sformatf("check_fec_tx.py failed with status %0d", status));
  endtask

  task automatic run_fec();
    logic [31:0] codewords_before[PORTS];
    logic [31:0] markers_before[PORTS];
    string out_dir;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    for (int p = 0; p < PORTS; p++) begin
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_CODEWORDS), codewords_before[p]);
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_MARKERS), markers_before[p]);
      fec_dump_name[p] = $sformatf("%s/fec_words_p%0d.txt", out_dir, p);
      fec_ports[p].fd = $fopen(fec_dump_name[p], "w");
      if (fec_ports[p].fd == 0) fail("cannot write the word dump");
    end
    set_spacing(0, 2, 4);
    set_spacing(1, 5, 5);
    for (int p = 0; p < PORTS; p++) set_mode(p, 1, 1);
    idle(0, 400);
    for (int p = 0; p < PORTS; p++) fec_registers(p);
    fork
      run_fec_idle_frames(0, 150);
      run_sweep(1);
    join
    fork
      run_sweep(0);
      run_fec_idle_frames(1, 100);
    join
    fork
      run_back_to_back(0, 300, 160);
      run_fec_aborts(1);
    join
    fork
      run_fec_aborts(0);
      run_back_to_back(1, 200, 250);
    join
    fork
      run_fault(0);
      run_fec_idle_frames(1, 60);
    join

    // Leave fec mode between frames and well inside a codeword, which stops the counters with
    // the last whole codeword that the decoder has seen.
    for (int p = 0; p < PORTS; p++) begin
      while (fec_ports[p].words.size() != 20) @(posedge clk);
      set_mode(p, 1, 0);
    end
    idle(0, 200);
    for (int p = 0; p < PORTS; p++) begin
      $fclose(fec_ports[p].fd);
      fec_ports[p].fd = 0;
      fec_counters(p, codewords_before[p], markers_before[p]);
    end
    fec_reedsolo(out_dir);

    // the base-r path after fec
    fork
      run_idle_frames(0, 20);
      run_back_to_back(1, 40, 200);
    join
  endtask

  task automatic fec_report();
    $display("LATENCY pcs_tx 25G FEC first beat to start_commit min %0d max %0d cycles over %0d frames",
             fec_latency_min, fec_latency_max, fec_latency_samples);
    if (fec_latency_samples < 100) fail("too few fec latency samples");
    if (fec_latency_min < FEC_LATENCY_MIN || fec_latency_max > FEC_LATENCY_MAX)
      fail("fec latency outside its range");
    $display("FEC commit: %0d frames against the release bound, least margin %0d, %0d at the bound",
             fec_bound_checked, fec_bound_min, fec_bound_hits);
    if (fec_bound_hits == 0) fail("no frame reached the release bound");
    begin
      string line = "";
      foreach (fec_bound_least[n]) line = {line, $sformatf(" %0d:%0d", n, fec_bound_least[n])};
      $display("FEC least margin by last FCS block number:%s", line);
    end
    $display("FEC aborts: %0d decided by a request in the last waiting cycle, %0d late requests",
             fec_edge_aborts, fec_late_requests);
    if (fec_edge_aborts < 5) fail("too few aborts by a request in the last waiting cycle");
    for (int p = 0; p < PORTS; p++) begin
      $display("port %0d: %0d codewords, %0d markers, %0d inside frames, starts after a marker %b",
               p, fec_ports[p].codewords, fec_ports[p].markers, fec_ports[p].marker_frames,
               fec_ports[p].start_after_marker);
      if (fec_ports[p].marker_frames < 20) fail("too few markers inside frames");
      if (fec_ports[p].start_after_marker[CW_XBLOCKS-1:1] != '1)
        fail("start blocks not seen at every group of a marker codeword");
    end
  endtask
