module dzh_rx_fifo_proof
  import dzh_pkg::*;
  import dzh_pcs_rx_pkg::*;
(
    (* gclk *) input logic global_clock,
    input logic            rx_tick,
    input logic            core_tick,
    input logic            rx_rst_request,
    input logic            rst_request,
    input logic            write_want,
    input entry_t          write_entry,
    input logic            track
);

  // both clocks as toggles of the global clock
  logic rx_clk = 1'b0;
  logic clk = 1'b0;
  logic rx_rise;
  logic core_rise;

  assign rx_rise   = rx_tick && !rx_clk;
  assign core_rise = core_tick && !clk;

  always_ff @(posedge global_clock) begin
    rx_clk <= rx_clk ^ rx_tick;
    clk    <= clk ^ core_tick;
  end

  // The two clocks are within 200 ppm of each other, so neither rises twice without a rise of
  // the other in between.
  logic rx_since = 1'b0;
  logic core_since = 1'b0;

  always_ff @(posedge global_clock) begin
    if (core_rise) begin
      rx_since <= 1'b0;
    end else if (rx_rise) begin
      rx_since <= 1'b1;
    end
    if (rx_rise) begin
      core_since <= 1'b0;
    end else if (core_rise) begin
      core_since <= 1'b1;
    end
  end

  always_comb begin
    if (rx_since) begin
      assume (!(rx_rise && !core_rise));
    end
    if (core_since) begin
      assume (!(core_rise && !rx_rise));
    end
  end

  // Each reset is a flop of its own domain. Power-up resets overlap, so both domains stay in
  // reset until both clocks have risen.
  logic rx_started = 1'b0;
  logic core_started = 1'b0;
  logic rx_rst = 1'b1;
  logic rst = 1'b1;

  always_ff @(posedge rx_clk) begin
    rx_started <= 1'b1;
    rx_rst <= rx_rst_request || !(rx_started && core_started);
  end

  always_ff @(posedge clk) begin
    core_started <= 1'b1;
    rst <= rst_request || !(rx_started && core_started);
  end

  // the write decision of dzh_pcs_rx_decode, without its idle rule that only holds writes back
  logic                          write;
  logic                          write_open;
  logic         [   FIFO_PW-1:0] fill;
  logic         [   FIFO_PW-1:0] write_gray;
  logic         [           1:0] take;
  logic                          read_ok;
  logic                          read_reset;
  logic         [   FIFO_PW-1:0] avail;
  entry_t                        head;
  entry_t                        next;
  logic         [   FIFO_PW-1:0] read_gray;
  dzh_line_beat_t                beat;
  logic         [           2:0] errored;
  logic         [           4:0] deleted;
  logic         [           1:0] lock_lost;
  logic                          empty;

  assign write = write_want && write_open && fill < FIFO_PW'(FIFO_DEPTH);

  dzh_pcs_rx_fifo u_fifo (
      .rx_clk     (rx_clk),
      .rx_rst     (rx_rst),
      .write      (write),
      .write_entry(write_entry),
      .write_open (write_open),
      .fill       (fill),
      .write_gray (write_gray),
      .clk        (clk),
      .rst        (rst),
      .take       (take),
      .read_ok    (read_ok),
      .read_reset (read_reset),
      .avail      (avail),
      .head       (head),
      .next       (next),
      .read_gray  (read_gray)
  );

  dzh_pcs_rx_read u_read (
      .clk       (clk),
      .rst       (rst),
      .read_ok   (read_ok),
      .read_reset(read_reset),
      .avail     (avail),
      .head      (head),
      .next      (next),
      .take      (take),
      .beat      (beat),
      .errored   (errored),
      .deleted   (deleted),
      .lock_lost (lock_lost),
      .empty     (empty)
  );

  // entries between the two pointers
  logic [FIFO_PW-1:0] held;

  assign held = u_fifo.write_bin - u_fifo.read_bin;

  // one tracked entry, from its write to its read
  // An rx_rst does not end the tracking, because the reader may still take the entry in the
  // cycles before it sees the writer stop.
  logic               tracking = 1'b0;
  entry_t             tracked;
  logic [FIFO_PW-1:0] tracked_at;
  logic [FIFO_PW-1:0] ahead_at_write;
  logic [        4:0] core_rises;

  always_ff @(posedge global_clock) begin
    if (rx_started && core_started && rx_rise && write && track && !tracking) begin
      tracking       <= 1'b1;
      tracked        <= write_entry;
      tracked_at     <= u_fifo.write_bin;
      ahead_at_write <= u_fifo.write_bin - u_fifo.read_bin;
      core_rises     <= '0;
    end else if (tracking) begin
      if (core_rise && (rst || !read_ok)) begin
        tracking <= 1'b0;
      end else if (core_rise && take != '0 && tracked_at == u_fifo.read_bin) begin
        tracking <= 1'b0;
      end else if (core_rise && take == 2'd2 && tracked_at == u_fifo.read_bin + 1'b1) begin
        tracking <= 1'b0;
      end else if (core_rise && core_rises != 5'd31) begin
        core_rises <= core_rises + 1'b1;
      end
    end
  end

  // entries ahead of the tracked one, and core rises still needed for them in the worst case
  logic [FIFO_PW-1:0] ahead;
  logic [        5:0] rises_left;
  logic [        5:0] rises_bound;
  logic [        5:0] rises_spent;

  assign ahead       = tracked_at - u_fifo.read_bin;
  assign rises_left  = {ahead, 1'b0} + 6'(!u_read.tail_pending);
  assign rises_bound = {ahead_at_write, 1'b0} + 6'd1;
  assign rises_spent = core_rises >= 5'd2 ? 6'(core_rises - 5'd2) : '0;

  always_comb begin
    if (rx_started && core_started && read_ok) begin
      // no overflow and no underflow while both sides run
      assert (held <= FIFO_PW'(FIFO_DEPTH));
      assert (avail <= held);
      assert (FIFO_PW'(take) <= avail);

      // the tracked entry is read unchanged
      if (tracking && take != '0 && tracked_at == u_fifo.read_bin) begin
        assert (head == tracked);
      end
      if (tracking && take == 2'd2 && tracked_at == u_fifo.read_bin + 1'b1) begin
        assert (next == tracked);
      end

      // is offered to the reader by the second core clock rise after its write
      if (tracking && core_rises >= 5'd2) begin
        assert (FIFO_PW'(tracked_at - u_fifo.read_bin) < avail);
      end
    end

    // and is taken by core clock rise 2 * (entries ahead of it at its write) + 4 after its write,
    // as every entry takes one cycle, or two when it is read in two parts
    if (rx_started && core_started && tracking) begin
      assert (6'(core_rises) <= 6'({ahead_at_write, 1'b0}) + 6'd3);
    end
    if (rx_started && core_started && write_open) begin
      assert (fill <= FIFO_PW'(FIFO_DEPTH));
    end
  end

  // induction strengthening
  // rx_fifo_prove proves these with the properties, and rx_fifo_bmc leaves them out to keep its
  // 40 steps within the time-out of make formal.
`ifndef RX_FIFO_PROPERTIES_ONLY

  // power-up
  always_comb begin
    assert (!(rx_since && core_since));
    if (!(rx_started && core_started)) begin
      assert (rx_rst && rst && !tracking);
    end
    if (core_started && !(rx_started && core_started)) begin
      assert (!u_fifo.read_active && u_fifo.read_bin == '0 && u_fifo.read_gray_bin == '0);
      assert (u_fifo.u_sync_write.stage == {2{1'b1, FIFO_PW'(0)}});
    end
    if (rx_started && !(rx_started && core_started)) begin
      assert (!u_fifo.write_active && u_fifo.write_state == 2'd0 && u_fifo.write_timer == '0);
      assert (u_fifo.u_sync_read.stage == '0);
    end
  end

  // distance from one pointer to another, wide enough to add three of them
  function automatic logic [5:0] span(logic [FIFO_PW-1:0] from, logic [FIFO_PW-1:0] to);
    return 6'(FIFO_PW'(to - from));
  endfunction

  // names for the state of both sides and of the synchronizer stages
  logic               holding;
  logic               waiting;
  logic               writing;
  logic               reader_on;
  logic               write_seen0_on;
  logic               write_seen1_on;
  logic               read_seen0_on;
  logic               read_seen1_on;
  logic [FIFO_PW-1:0] write_seen0;
  logic [FIFO_PW-1:0] write_seen1;
  logic [FIFO_PW-1:0] read_seen0;
  logic [FIFO_PW-1:0] read_seen1;
  logic [FIFO_PW-1:0] read_published;
  logic [FIFO_PW-1:0] read_view1;
  logic [FIFO_PW-1:0] read_view0;
  logic               fresh = 1'b1;

  always_comb begin
    holding = u_fifo.write_state == 2'd0;
    waiting = u_fifo.write_state == 2'd1;
    writing = u_fifo.write_state == 2'd2;
    reader_on = u_fifo.read_active;
    write_seen0_on = u_fifo.u_sync_write.stage[0][FIFO_PW];
    write_seen1_on = u_fifo.u_sync_write.stage[1][FIFO_PW];
    read_seen0_on = u_fifo.u_sync_read.stage[0][FIFO_PW];
    read_seen1_on = u_fifo.u_sync_read.stage[1][FIFO_PW];
    write_seen0 = gray_to_bin(u_fifo.u_sync_write.stage[0][FIFO_PW-1:0]);
    write_seen1 = gray_to_bin(u_fifo.u_sync_write.stage[1][FIFO_PW-1:0]);
    read_seen0 = gray_to_bin(u_fifo.u_sync_read.stage[0][FIFO_PW-1:0]);
    read_seen1 = gray_to_bin(u_fifo.u_sync_read.stage[1][FIFO_PW-1:0]);
    read_published = u_fifo.read_gray_bin;
    // a stage that shows the reader stopped carries pointer zero and stands for no newer limit
    read_view0 = read_seen0_on ? read_seen0 : read_published;
    read_view1 = read_seen1_on ? read_seen1 : read_view0;
  end

  // pointer encodings
  always_comb begin
    if (core_started) begin
      assert (u_fifo.read_gray == bin_to_gray(u_fifo.read_gray_bin));
      assert (u_fifo.read_slot == FIFO_DEPTH'(1) << u_fifo.read_bin[FIFO_AW-1:0]);
      if (!reader_on) begin
        assert (u_fifo.read_bin == '0 && u_fifo.read_gray_bin == '0 && !u_read.tail_pending);
      end
      assert (span(u_fifo.read_gray_bin, u_fifo.read_bin) <= FIFO_DEPTH);
    end
    if (rx_started) begin
      assert (u_fifo.write_state != 2'd3);
      assert (u_fifo.write_active == writing);
      if (waiting) begin
        assert (u_fifo.write_bin == '0);
      end
      if (!read_seen0_on) begin
        assert (read_seen0 == '0);
      end
      if (!read_seen1_on) begin
        assert (read_seen1 == '0);
      end
    end
    if (rx_started && core_started && (!fresh || !holding)) begin
      assert (u_fifo.write_gray == bin_to_gray(u_fifo.write_bin));
      assert (u_fifo.write_slot == FIFO_DEPTH'(1) << u_fifo.write_bin[FIFO_AW-1:0]);
    end
  end

  // restart handshake
  // Counters of the rises of each clock that sampled the writer stopped (stopped_*), the writer
  // stopped at pointer zero (still_*) and the published read pointer at zero (zero_*), each in a
  // row. Neither clock rises twice without the other, which bounds one count by the other.
  logic [4:0] stopped_rx = 5'd31;
  logic [4:0] stopped_core = 5'd31;
  logic [4:0] still_rx = 5'd31;
  logic [4:0] still_core = 5'd31;
  logic [4:0] zero_rx = 5'd31;
  logic [4:0] zero_core = 5'd31;

  // power-up counts as a long stop, and the writer pointer holds no value before the first wait
  always_ff @(posedge global_clock) begin
    if (!(rx_started && core_started)) begin
      fresh <= 1'b1;
    end else if (waiting) begin
      fresh <= 1'b0;
    end
    if (!(rx_started && core_started)) begin
      stopped_rx   <= 5'd31;
      stopped_core <= 5'd31;
    end else if (u_fifo.write_active) begin
      stopped_rx   <= '0;
      stopped_core <= '0;
    end else begin
      if (rx_rise && stopped_rx != 5'd31) stopped_rx <= stopped_rx + 1'b1;
      if (core_rise && stopped_core != 5'd31) stopped_core <= stopped_core + 1'b1;
    end
    if (!(rx_started && core_started)) begin
      still_rx   <= 5'd31;
      still_core <= 5'd31;
    end else if (u_fifo.write_active || u_fifo.write_gray != '0) begin
      still_rx   <= '0;
      still_core <= '0;
    end else begin
      if (rx_rise && still_rx != 5'd31) still_rx <= still_rx + 1'b1;
      if (core_rise && still_core != 5'd31) still_core <= still_core + 1'b1;
    end
    if (!(rx_started && core_started)) begin
      zero_rx   <= 5'd31;
      zero_core <= 5'd31;
    end else if (u_fifo.read_gray != '0) begin
      zero_rx   <= '0;
      zero_core <= '0;
    end else begin
      if (rx_rise && zero_rx != 5'd31) zero_rx <= zero_rx + 1'b1;
      if (core_rise && zero_core != 5'd31) zero_core <= zero_core + 1'b1;
    end
  end

  // A core reset loads both stages of the write_active synchronizer with ones, so they can be
  // high while the writer holds, but only while the reader is still inactive.
  always_comb begin
    if (!(rx_started && core_started)) begin
      assert (stopped_rx == 5'd31 && stopped_core == 5'd31 && zero_rx == 5'd31 && zero_core == 5'd31);
      assert (still_rx == 5'd31 && still_core == 5'd31 && fresh);
    end
    if (fresh && rx_started) begin
      assert (!writing && stopped_core == 5'd31);
    end
    if (rx_started && core_started) begin
      if (stopped_core < 5'd15) begin
        assert (6'(stopped_rx) <= {stopped_core, 1'b0} + 6'(rx_since));
      end
      if (still_core < 5'd15) begin
        assert (6'(still_rx) <= {still_core, 1'b0} + 6'(rx_since));
      end
      if (zero_rx < 5'd15) begin
        assert (6'(zero_core) <= {zero_rx, 1'b0} + 6'(core_since));
      end
      if (holding) begin
        assert (5'(u_fifo.write_timer) <= stopped_rx);
      end
      if (waiting) begin
        assert (6'(u_fifo.write_timer) + 6'd8 <= 6'(stopped_rx));
        assert (5'(u_fifo.write_timer) <= still_rx);
      end

      // the reader side stops within three core rises of the writer
      if (!writing && stopped_core >= 5'd1) begin
        assert (!reader_on || !write_seen0_on);
        assert (!write_seen0_on || (write_seen1_on && !reader_on));
      end
      if (!writing && stopped_core >= 5'd2) begin
        assert (!reader_on || !write_seen1_on);
      end
      if (!writing && stopped_core >= 5'd3) begin
        assert (u_fifo.read_bin == '0 && u_fifo.read_gray_bin == '0 && !u_read.tail_pending);
        assert (6'(zero_core) + 6'd3 >= 6'(stopped_core));
      end
      if (still_core >= 5'd1) begin
        assert (write_seen0 == '0);
      end
      if (still_core >= 5'd2) begin
        assert (write_seen1 == '0);
      end
      if (zero_rx >= 5'd1) begin
        assert (read_seen0 == '0);
      end
      if (zero_rx >= 5'd2) begin
        assert (read_seen1 == '0);
      end
      if ((holding && u_fifo.write_timer >= 3'd5) || waiting) begin
        assert (!read_ok);
      end

      // the reader joins a session from pointer zero
      if (writing && reader_on) begin
        assert (write_seen0_on || !write_seen1_on);
      end
      if (reader_on && write_seen0_on && !write_seen1_on) begin
        assert (u_fifo.read_bin == '0 && u_fifo.read_gray_bin == '0 && !u_read.tail_pending);
        assert (read_seen0 == '0 && read_seen1 == '0 && write_seen1 == '0);
        assert (span('0, write_seen0) + span(write_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
      end
      if (writing && reader_on && !write_seen1_on) begin
        assert (u_fifo.read_bin == '0 && u_fifo.read_gray_bin == '0 && !u_read.tail_pending);
        assert (read_seen0 == '0 && read_seen1 == '0 && write_seen1 == '0);
        if (!write_seen0_on) begin
          assert (write_seen0 == '0);
        end
        assert (span('0, write_seen0) + span(write_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
      end

      // a reader reset while the writer enters a session it saw begin before the reset
      if (!reader_on && write_seen0_on && !write_seen1_on) begin
        assert (read_seen0 == '0 && read_seen1 == '0 && write_seen1 == '0);
        assert (span('0, write_seen0) + span(write_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
      end
      if (writing && !reader_on && !(write_seen0_on && write_seen1_on)) begin
        assert (read_seen0 == '0 && read_seen1 == '0);
        if (!write_seen1_on) begin
          assert (write_seen1 == '0);
        end
        if (!write_seen0_on) begin
          assert (write_seen0 == '0);
        end
        assert (span('0, write_seen1) + span(write_seen1, write_seen0) +
                span(write_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
      end
    end
  end

  // pointer chains of one session
  always_comb begin
    if (rx_started && core_started) begin
      if (write_open) begin
        assert (FIFO_PW'(u_fifo.write_bin - read_seen1) <= FIFO_PW'(FIFO_DEPTH));
        if (read_seen0_on) begin
          assert (span(read_seen1, read_seen0) + span(read_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
        end
      end
      if (read_ok) begin
        assert (span(u_fifo.read_bin, write_seen1) + span(write_seen1, write_seen0) +
                span(write_seen0, u_fifo.write_bin) <= FIFO_DEPTH);
        assert (span(read_view1, read_view0) + span(read_view0, read_published) +
                span(read_published, u_fifo.read_bin) + span(u_fifo.read_bin, u_fifo.write_bin) <=
                FIFO_DEPTH);
      end
    end
  end

  // the tracked entry
  always_comb begin
    if (rx_started && core_started && tracking) begin
      assert (u_fifo.storage[tracked_at[FIFO_AW-1:0]] == tracked);
      assert (FIFO_PW'(u_fifo.write_bin - tracked_at) != '0);
      if (read_ok || core_rises >= 5'd1) begin
        assert (ahead <= ahead_at_write);
        assert (6'(rises_spent) + rises_left <= rises_bound);
      end
      if (read_ok) begin
        assert (FIFO_PW'(tracked_at - read_view1) < FIFO_PW'(u_fifo.write_bin - read_view1));
        assert (FIFO_PW'(tracked_at - read_view0) < FIFO_PW'(u_fifo.write_bin - read_view0));
      end
      if (write_open) begin
        assert (FIFO_PW'(tracked_at - read_seen1) < FIFO_PW'(u_fifo.write_bin - read_seen1));
        if (read_seen0_on) begin
          assert (FIFO_PW'(tracked_at - read_seen0) < FIFO_PW'(u_fifo.write_bin - read_seen0));
        end
      end
      if (core_rises >= 5'd1) begin
        assert (reader_on);
      end
      assert (writing || stopped_core <= 5'd2);
      if (core_rises == '0) begin
        assert (writing || stopped_core == '0);
      end
      if (read_ok) begin
        assert (ahead < held);
        assert (ahead_at_write < FIFO_PW'(FIFO_DEPTH));
        if (core_rises >= 5'd1) begin
          assert (ahead < FIFO_PW'(write_seen0 - u_fifo.read_bin));
        end
      end
    end
  end

`endif

endmodule
