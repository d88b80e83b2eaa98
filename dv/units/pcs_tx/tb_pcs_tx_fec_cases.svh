  // rs-fec transmit cases selected by +fec_case, included in tb_pcs_tx

  string fec_case_name;
  string fec_out_dir = ".";
  int fec_dump_count[PORTS];
  logic [31:0] fec_codewords_before[PORTS];
  logic [31:0] fec_markers_before[PORTS];

  // word dumps, one per fec period, each checked by reedsolo at the end
  function automatic void fec_dump_open(input int p);
    fec_port_c fp = fec_ports[p];
    fec_dump_name[p] = $sformatf("%s/fec_words_p%0d_%0d.txt", fec_out_dir, p, fec_dump_count[p]);
    fec_dump_count[p]++;
    fp.fd = $fopen(fec_dump_name[p], "w");
    if (fp.fd == 0) fail("cannot write the word dump");
    fp.period_codewords = 0;
  endfunction

  function automatic void fec_dump_close(input int p);
    fec_port_c fp = fec_ports[p];
    if (fp.fd == 0) return;
    $fclose(fp.fd);
    fp.fd = 0;
    fp.dumps.push_back($sformatf("%s:%0d:%0d", fec_dump_name[p], fp.spacing, fp.period_codewords));
  endfunction

  task automatic fec_reedsolo_dumps();
    string command;
    string root_dir;
    int status;
    int count = 0;
    if (!$value$plusargs("root=%s", root_dir)) root_dir = ".";
    command = {"python3 ", root_dir, "/dv/scripts/check_fec_tx.py"};
    for (int p = 0; p < PORTS; p++) begin
      foreach (fec_ports[p].dumps[i]) begin
        command = {command, " ", fec_ports[p].dumps[i]};
        count++;
      end
    end
    if (count == 0) begin
      fail("no word dump to check");
      return;
    end
    status = $system(command);
    if (status != 0) fail($sformatf("check_fec_tx.py failed with status %0d", status));
  endtask

  // spacing written while fec is off, then fec mode on an idle port
  task automatic fec_period_start(input int p, input int written);
    set_spacing(p, written, written < 4 ? 4 : written);
    fec_dump_open(p);
    set_mode(p, 1, 1);
    idle(p, 20);
  endtask

  // leave fec mode between frames and inside a codeword, as the base test does
  task automatic fec_period_end(input int p);
    int guard = 0;
    while (fec_ports[p].words.size() != 20 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 200) fail($sformatf("port %0d fec words not aligned at the end of a period", p));
    set_mode(p, 1, 0);
    fec_dump_close(p);
    idle(p, 100);
  endtask

  function automatic int host_length();
    if ($urandom_range(0, 4) < 2) return 64 * $urandom_range(1, 4) + $urandom_range(0, 1);
    return $urandom_range(1, 256);
  endfunction

  // back-to-back frames of mixed lengths with some gaps, until the period holds enough codewords
  task automatic run_fec_mixed(input int p, input int codewords);
    while (fec_ports[p].period_codewords < codewords) begin
      int pick = $urandom_range(0, 99);
      frame_c f;
      if (pick < 60) begin
        f = make_frame($urandom_range(1, 130));
      end else if (pick < 75) begin
        f = make_frame($urandom_range(131, 700));
      end else if (pick < 85) begin
        idle(p, $urandom_range(1, 12));
        f = make_frame($urandom_range(1, 200));
      end else begin
        idle(p, $urandom_range(20, 110));
        f = make_frame($urandom_range(1, 200));
        f.idle_before = 1;
      end
      send(p, f);
    end
    drain(p);
  endtask

  task automatic run_fec_lengths(input int p, input bit shuffled);
    int lengths[$];
    for (int length = 60; length <= 1514; length++) lengths.push_back(length);
    if (shuffled) lengths.shuffle();
    foreach (lengths[i]) send(p, make_frame(lengths[i]));
    drain(p);
  endtask

  task automatic run_fec_host(input int p, input int count);
    for (int i = 0; i < count; i++) send(p, make_frame(host_length()));
    drain(p);
  endtask

  // mode changes followed on the words
  task automatic fec_track_set(input int p, input bit fec);
    fec_port_c fp = fec_ports[p];
    logic [31:0] value;
    fp.switch_pending = 1;
    fp.switch_to = fec;
    fp.switch_write = now();
    fp.late_starts.delete();
    fp.starts_at_write = fp.starts_taken;
    fp.held_words.delete();
    fp.held_cycles.delete();
    fp.held_tested = 0;
    fec_csr_claim();
    fp.write_cycle = now() + 1;
    csr_write(port_addr(8'(p), PCS_RX_CTRL), 32'h1 | (32'(fec) << 1));
    @(posedge clk);
    csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_STATUS), value);
    fec_csr_busy = 0;
    if (value != (32'h1 | (32'(fec) << 1)))
      fail($sformatf("port %0d STATUS %h after CTRL.FEC %0d was written", p, value, fec));
  endtask

  // 64B/66B blocks from bit 0 of held word k
  function automatic bit fec_blocks_from(input int p, input int k);
    fec_port_c fp = fec_ports[p];
    for (int j = 0; j < LOCK_HEADERS; j++) begin
      int n = 66 * j;
      if (fp.held_words[k+n/80][n%80] == fp.held_words[k+(n+1)/80][(n+1)%80]) return 0;
    end
    return 1;
  endfunction

  // The old mode must end with an idle block after the last frame's terminate.
  function automatic void fec_switch(input int p, input bit to_fec, input longint c);
    port_c s = ports[p];
    fec_port_c fp = fec_ports[p];
    bit open = s.mac_in_frame;
    longint delay = c - fp.switch_write;
    if (s.pending_valid) begin
      block_type_e kind = classify(s.pending_sync, s.pending_payload);
      if (kind == TYPE_S) open = 1;
      if (kind == TYPE_T) begin
        open = 0;
        fail($sformatf("port %0d no idle block after the terminate before the change of CTRL.FEC to %0d at %0d",
                       p, to_fec, c));
      end
    end
    if (open) fail($sformatf("port %0d frame spans the change of CTRL.FEC to %0d at %0d", p, to_fec, c));
    foreach (fp.late_starts[i])
    if (fp.late_starts[i] < c)
      fail($sformatf("port %0d frame offered after the write started at %0d in the old mode", p,
                     fp.late_starts[i]));
    fp.late_starts.delete();
    $display("FEC port %0d cycle %0d: mode %0s in the word of cycle %0d, %0d cycles after the write, %0d bits of a cut block dropped",
             p, now(), to_fec ? "FEC" : "64B/66B", c, delay, to_fec ? s.rx_bits.size() : 0);
    fp.switches[to_fec]++;
    if (delay > fp.switch_delay_max[to_fec]) fp.switch_delay_max[to_fec] = delay;
    if (fp.starts_taken - fp.starts_at_write > fp.switch_frames_max[to_fec])
      fp.switch_frames_max[to_fec] = fp.starts_taken - fp.starts_at_write;
    fp.rx_fec = to_fec;
    fp.fresh = 1;
    fp.gap_reset = 1;
    fp.prev_valid = 0;
    fp.bins_pending = 0;
    fp.switch_pending = 0;
    fp.words.delete();
    fp.aligned = to_fec;
    fp.index = 0;
    if (to_fec) fec_dump_open(p);
    else fec_dump_close(p);
  endfunction

  function automatic void fec_track_word(input int p, input logic [79:0] word, input longint c);
    port_c s = ports[p];
    fec_port_c fp = fec_ports[p];
    if (!fp.switch_pending) begin
      if (fp.rx_fec) fec_word(p, word, c);
      else rx_word(p, word, WIDE_W, c);
      return;
    end

    // the first fec word begins the marker
    if (fp.switch_to) begin
      if (word == CW_MARKER[79:0]) begin
        if (s.rx_bits.size() > fp.leftover_bits_max) fp.leftover_bits_max = s.rx_bits.size();
        fec_switch(p, 1, c);
        s.rx_bits.delete();
        fec_word(p, word, c);
      end else begin
        rx_word(p, word, WIDE_W, c);
        if (c - fp.switch_write > SWITCH_HOLD_LIMIT) begin
          fail($sformatf("port %0d no codeword marker after CTRL.FEC was set", p));
          fp.switch_pending = 0;
        end
      end
      return;
    end

    // Words are held until 64B/66B blocks are found from bit 0 of some word on, and the words
    // before that one are the last of the cut codeword.
    fp.held_words.push_back(word);
    fp.held_cycles.push_back(c);
    while (fp.held_tested + LOCK_WORDS <= fp.held_words.size()) begin
      int k = fp.held_tested;
      if (fec_blocks_from(p, k)) begin
        for (int i = 0; i < k; i++) fec_word(p, fp.held_words[i], fp.held_cycles[i]);
        fec_switch(p, 0, fp.held_cycles[k]);
        s.rx_bits.delete();
        s.locked = 1;
        s.skip_blocks = 0;
        for (int i = k; i < fp.held_words.size(); i++)
          rx_word(p, fp.held_words[i], WIDE_W, fp.held_cycles[i]);
        fp.held_words.delete();
        fp.held_cycles.delete();
        return;
      end
      fp.held_tested++;
    end
    if (fp.held_words.size() > SWITCH_HOLD_LIMIT) begin
      fail($sformatf("port %0d no 64B/66B block lock after CTRL.FEC was cleared", p));
      foreach (fp.held_words[i]) fec_word(p, fp.held_words[i], fp.held_cycles[i]);
      fp.held_words.delete();
      fp.held_cycles.delete();
      fp.switch_pending = 0;
    end
  endfunction

  task automatic run_fec_mode_changes(input int p, input int count);
    fec_port_c fp = fec_ports[p];
    for (int i = 0; i < count; i++) begin
      int guard = 0;
      fork
        if (i % 4 == 3) run_fec_idle_frames(p, 6);
        else run_back_to_back(p, 10 + $urandom_range(0, 20), 400);
        begin
          repeat ($urandom_range(5, 250)) @(posedge clk);
          fec_track_set(p, !fp.rx_fec);
        end
      join
      while (fp.switch_pending && guard < SWITCH_HOLD_LIMIT + 100) begin
        @(posedge clk);
        guard++;
      end
    end
  endtask

  task automatic run_fec_mode_change();
    int checked_before[PORTS];
    fec_ports[0].spacing = 4;
    fec_ports[1].spacing = 6;
    for (int p = 0; p < PORTS; p++) begin
      set_spacing(p, fec_ports[p].spacing, fec_ports[p].spacing);
      set_mode(p, 1, 0);
    end
    idle(0, 300);
    for (int p = 0; p < PORTS; p++) begin
      if (!ports[p].synced) fail($sformatf("port %0d receiver not in sync before the mode changes", p));
      checked_before[p] = ports[p].frames_checked;
      fec_ports[p].tracking = 1;
      fec_ports[p].rx_fec = 0;
    end
    fork
      run_fec_mode_changes(0, 24);
      begin
        idle(1, 37);
        run_fec_mode_changes(1, 20);
      end
    join

    // end in 64B/66B mode, then check whole frames and codewords of every fec period
    for (int p = 0; p < PORTS; p++) begin
      if (fec_ports[p].rx_fec) begin
        fec_track_set(p, 0);
        while (fec_ports[p].switch_pending) @(posedge clk);
      end
    end
    idle(0, 100);
    for (int p = 0; p < PORTS; p++) begin
      fec_port_c fp = fec_ports[p];
      $display("FEC mode changes port %0d: %0d to FEC and %0d back, write to first word of the new mode at most %0d and %0d cycles, at most %0d and %0d frames started between",
               p, fp.switches[1], fp.switches[0], fp.switch_delay_max[1], fp.switch_delay_max[0],
               fp.switch_frames_max[1], fp.switch_frames_max[0]);
      $display("FEC mode changes port %0d: first block after a change %0d idle and %0d start, %0d frames checked, %0d left unchecked before the next idle block, %0d commit points checked",
               p, fp.fresh_kinds[0], fp.fresh_kinds[1], ports[p].frames_checked - checked_before[p],
               fp.unchecked_frames, ports[p].formula_checked);
      if (fp.switches[1] < 8 || fp.switches[0] < 8) fail("too few mode changes");
      if (fp.fresh_kinds[1] == 0) fail("no start block directly after a mode change");
      if (fp.unchecked_frames != 0) fail("frames left unchecked after a mode change");
      if (ports[p].frames_checked - checked_before[p] < 300) fail("too few frames checked");
      fp.tracking = 0;
      fec_counters(p, fec_codewords_before[p], fec_markers_before[p]);
    end
    fec_reedsolo_dumps();
  endtask

  // figures and checks of the marker positions and latencies
  task automatic fec_case_report(input bit need_bins, input int min_markers);
    string names[MARKER_BINS] = '{"S0<", "S1<", "S2<", "S3<", "S0>", "S1>", "S2>", "S3>", "T0<",
                                  "T1<", "T2<", "T3<", "T0>", "T1>", "T2>", "T3>", "data", "idle"};
    $display("LATENCY pcs_tx 25G FEC first beat to start_commit min %0d max %0d cycles over %0d frames",
             fec_latency_min, fec_latency_max, fec_latency_samples);
    if (fec_latency_samples != 0 &&
        (fec_latency_min < FEC_LATENCY_MIN || fec_latency_max > FEC_LATENCY_MAX))
      fail("fec latency outside its range");
    $display("FEC commit: %0d frames against the release bound, least margin %0d, %0d at the bound",
             fec_bound_checked, fec_bound_min, fec_bound_hits);
    for (int p = 0; p < PORTS; p++) begin
      fec_port_c fp = fec_ports[p];
      string line = "";
      string places = "";
      int missing = 0;
      foreach (fp.slow_starts[i]) begin
        longint c = fp.slow_starts[i];
        if (!fp.start_xblock.exists(c)) fail($sformatf("port %0d start at %0d not decoded", p, c));
        else if (!fp.start_marker[c] || fp.start_xblock[c] > 2)
          fail($sformatf("port %0d start over %0d cycles after its first beat in transcoded block %0d of a %0s codeword",
                         p, FEC_LATENCY_PLAIN_MAX, fp.start_xblock[c],
                         fp.start_marker[c] ? "marker" : "plain"));
      end
      for (int b = 0; b < MARKER_BINS; b++) begin
        line = {line, $sformatf(" %0s:%0d", names[b], fp.marker_bins[b])};
        if (fp.marker_bins[b] == 0) missing++;
      end
      for (int b = 1; b < CW_XBLOCKS; b++) begin
        places = {places, " "};
        for (int k = 0; k < 4; k++) places = {places, fp.starts_at[b][k] != 0 ? "x" : "."};
      end
      $display("port %0d: %0d codewords, %0d markers, %0d inside frames, %0d starts over 7 cycles behind a marker",
               p, fp.codewords, fp.markers, fp.marker_frames, fp.slow_starts.size());
      $display("port %0d marker bins (place in the group before < or after >):%s", p, line);
      $display("port %0d start places in transcoded blocks 1 to 19:%s", p, places);
      if (fp.markers < min_markers) fail($sformatf("port %0d %0d markers, fewer than %0d", p, fp.markers, min_markers));
      if (need_bins && missing != 0) fail($sformatf("port %0d %0d marker bins not reached", p, missing));
      if (need_bins && fp.start_after_marker[CW_XBLOCKS-1:1] != '1)
        fail("start blocks not seen at every group of a marker codeword");
    end
  endtask

  task automatic fec_case_end();
    for (int p = 0; p < PORTS; p++) fec_counters(p, fec_codewords_before[p], fec_markers_before[p]);
    fec_reedsolo_dumps();
    fork
      run_idle_frames(0, 20);
      run_back_to_back(1, 40, 200);
    join
  endtask

  task automatic run_fec_case(input string name);
    if (!$value$plusargs("out=%s", fec_out_dir)) fec_out_dir = ".";
    for (int p = 0; p < PORTS; p++) begin
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_CODEWORDS), fec_codewords_before[p]);
      csr_read(CSR_T_PCS_TX + p, port_addr(8'(p), PCS_TX_FEC_MARKERS), fec_markers_before[p]);
    end
    case (name)
      // small spacings, then two random ones and a written value below 4
      "marker_sweep": begin
        int spacing[2][7] = '{
            '{4, 5, 6, 7, 8, $urandom_range(9, 24), $urandom_range(0, 3)},
            '{8, 7, 6, 5, 4, $urandom_range(9, 24), $urandom_range(25, 64)}
        };
        for (int i = 0; i < 7; i++) begin
          fork
            begin
              fec_period_start(0, spacing[0][i]);
              run_fec_mixed(0, 30 * fec_ports[0].spacing);
              fec_period_end(0);
            end
            begin
              fec_period_start(1, spacing[1][i]);
              run_fec_mixed(1, 30 * fec_ports[1].spacing);
              fec_period_end(1);
            end
          join
        end
        fec_case_report(1, 200);
        fec_case_end();
      end
      "spacing1024": begin
        fork
          begin
            fec_period_start(0, 1024);
            run_fec_mixed(0, 2 * 1024 + 20);
            fec_period_end(0);
          end
          begin
            fec_period_start(1, 1024);
            run_fec_mixed(1, 2 * 1024 + 20);
            fec_period_end(1);
          end
        join
        fec_case_report(0, 3);
        fec_case_end();
      end
      "lengths": begin
        fork
          begin
            fec_period_start(0, 16);
            run_fec_lengths(0, 0);
            fec_period_end(0);
          end
          begin
            fec_period_start(1, 5);
            run_fec_lengths(1, 1);
            fec_period_end(1);
          end
        join
        fec_case_report(0, 40);
        for (int p = 0; p < PORTS; p++)
          if (ports[p].frames_checked < 1455) fail($sformatf("port %0d frames lost", p));
        fec_case_end();
      end
      "host": begin
        fork
          begin
            fec_period_start(0, 4);
            run_fec_host(0, 1200);
            fec_period_end(0);
          end
          begin
            fec_period_start(1, 6);
            run_fec_host(1, 1200);
            fec_period_end(1);
          end
        join
        fec_case_report(0, 40);
        for (int p = 0; p < PORTS; p++) begin
          if (ports[p].frames_checked < 1200) fail($sformatf("port %0d frames lost", p));
          if (fec_ports[p].marker_frames < 20) fail("too few markers inside frames");
        end
        fec_case_end();
      end
      "mode_change": begin
        run_fec_mode_change();
        fork
          run_idle_frames(0, 20);
          run_back_to_back(1, 40, 200);
        join
      end
      default: fail({"no fec case ", name});
    endcase
    for (int p = 0; p < PORTS; p++)
      $display("port %0d: %0d frames checked, %0d aborted", p, ports[p].frames_checked,
               ports[p].frames_aborted);
  endtask
