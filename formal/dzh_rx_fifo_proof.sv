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
  logic               tracking = 1'b0;
  entry_t             tracked;
  logic [FIFO_PW-1:0] tracked_at;
  logic [        2:0] core_rises;

  always_ff @(posedge global_clock) begin
    if (rx_rise && write && track && !tracking) begin
      tracking   <= 1'b1;
      tracked    <= write_entry;
      tracked_at <= u_fifo.write_bin;
      core_rises <= '0;
    end else if (tracking) begin
      if ((rx_rise && rx_rst) || (core_rise && (rst || !read_ok))) begin
        tracking <= 1'b0;
      end else if (core_rise && take != '0 && tracked_at == u_fifo.read_bin) begin
        tracking <= 1'b0;
      end else if (core_rise && take == 2'd2 && tracked_at == u_fifo.read_bin + 1'b1) begin
        tracking <= 1'b0;
      end else if (core_rise && core_rises != 3'd7) begin
        core_rises <= core_rises + 1'b1;
      end
    end
  end

  always_comb begin
    if (rx_started && core_started && read_ok) begin
      // no overflow and no underflow while both sides run
      assert (held <= FIFO_PW'(FIFO_DEPTH));
      assert (avail <= held);
      assert (take <= 2'(avail));

      // the tracked entry is read unchanged
      if (tracking && take != '0 && tracked_at == u_fifo.read_bin) begin
        assert (head == tracked);
      end
      if (tracking && take == 2'd2 && tracked_at == u_fifo.read_bin + 1'b1) begin
        assert (next == tracked);
      end

      // and is offered to the reader by the second core clock rise after its write
      if (tracking && core_rises >= 3'd2) begin
        assert (FIFO_PW'(tracked_at - u_fifo.read_bin) < avail);
      end
    end
    if (rx_started && core_started && write_open) begin
      assert (fill <= FIFO_PW'(FIFO_DEPTH));
    end
  end

  // induction strengthening, pointer chain of one session
  always_comb begin
    if (!(rx_started && core_started)) begin
      assert (rx_rst && rst);
    end
    if (core_started && !rx_started) begin
      assert (!u_fifo.read_active);
    end
    if (rx_started && !core_started) begin
      assert (!u_fifo.write_active && u_fifo.write_state == 2'd0);
    end
  end

  logic [FIFO_PW-1:0] write_seen0;
  logic [FIFO_PW-1:0] write_seen1;
  logic [FIFO_PW-1:0] read_seen0;
  logic [FIFO_PW-1:0] read_seen1;
  logic [FIFO_PW-1:0] read_published;

  always_comb begin
    write_seen0 = gray_to_bin(u_fifo.u_sync_write.stage[0][FIFO_PW-1:0]);
    write_seen1 = gray_to_bin(u_fifo.u_sync_write.stage[1][FIFO_PW-1:0]);
    read_seen0 = gray_to_bin(u_fifo.u_sync_read.stage[0][FIFO_PW-1:0]);
    read_seen1 = gray_to_bin(u_fifo.u_sync_read.stage[1][FIFO_PW-1:0]);
    read_published = u_fifo.read_gray_bin;
  end

  always_comb begin
    if (rx_started) begin
      if (u_fifo.write_state == 2'd1) begin
        assert (u_fifo.write_bin == '0);
      end
    end
    if (rx_started && core_started) begin
      // the restart handshake leaves the reader stopped at zero before the writer waits for it
      if (u_fifo.write_state == 2'd1) begin
        assert (!read_ok && u_fifo.read_gray == '0 && read_seen0 == '0 && read_seen1 == '0);
        assert (!u_fifo.write_active_core && !u_fifo.u_sync_write.stage[0][FIFO_PW]);
      end
      if (u_fifo.write_state == 2'd0 && u_fifo.write_timer >= 3'd5) begin
        assert (!read_ok && !u_fifo.write_active_core);
        assert (!u_fifo.u_sync_write.stage[0][FIFO_PW]);
      end
      assert (u_fifo.write_state != 2'd3);
      assert (u_fifo.write_active == (u_fifo.write_state == 2'd2));
    end
    if (core_started) begin
      assert (u_fifo.read_gray == bin_to_gray(u_fifo.read_gray_bin));
    end
    if (rx_started && core_started) begin
      assert (u_fifo.read_gray == bin_to_gray(u_fifo.read_gray_bin));
      if (u_fifo.write_state != 2'd0) begin
        assert (u_fifo.write_gray == bin_to_gray(u_fifo.write_bin));
      end
      if (write_open) begin
        assert (FIFO_PW'(u_fifo.write_bin - read_seen1) <= FIFO_PW'(FIFO_DEPTH));
        if (u_fifo.u_sync_read.stage[0][FIFO_PW]) begin
          assert (FIFO_PW'(read_seen0 - read_seen1) + FIFO_PW'(u_fifo.write_bin - read_seen0) <=
                  FIFO_PW'(FIFO_DEPTH));
        end
      end
      if (read_ok) begin
        assert (FIFO_PW'(write_seen1 - u_fifo.read_bin) + FIFO_PW'(write_seen0 - write_seen1) +
                FIFO_PW'(u_fifo.write_bin - write_seen0) <= FIFO_PW'(FIFO_DEPTH));
        assert (FIFO_PW'(read_seen0 - read_seen1) + FIFO_PW'(read_published - read_seen0) +
                FIFO_PW'(u_fifo.read_bin - read_published) + held <= FIFO_PW'(FIFO_DEPTH));
      end
    end
  end

endmodule
