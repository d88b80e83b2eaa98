module dzh_host_slow_proof
  import dzh_pkg::*;
#(
    parameter  int ROWS   = 64,
    parameter  int FRAMES = 4,
    localparam int ROW_AW = $clog2(ROWS)
) (
    input logic                         clk,
    input logic                         rst,
    input dzh_frame_beat_t              beat,
    input dzh_verdict_t                 verdict,
    input dzh_settle_t                  settle,
    input logic                         rx_mark,
    input logic            [  TS_W-1:0] rx_ts,
    input logic                         head_done,
    input logic                         read_request,
    input logic            [ROW_AW-1:0] read_row
);

  localparam int FRAME_AW = $clog2(FRAMES);
  localparam int ROW_BYTES = 32;
  localparam int FILL_W = $clog2(ROW_BYTES);
  localparam int PTR_W = ROW_AW + 1;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  logic                             head_ready;
  logic            [    ROW_AW-1:0] head_row;
  logic            [          15:0] head_length;
  logic            [FRAME_ID_W-1:0] head_frame_id;
  logic                             head_good;
  dzh_verdict_e                     head_reason;
  logic            [      TS_W-1:0] head_stamp;
  logic                             read_grant;
  logic            [         255:0] read_data;
  logic                             dropped;
  dzh_frame_beat_t                  port_beat;

  // Capacity depends only on control, so frame data is tied to zero to keep the solver off the
  // packing shifts.
  always_comb begin
    port_beat = beat;
    port_beat.data = '0;
  end

  dzh_host_slow_port #(
      .ROWS  (ROWS),
      .FRAMES(FRAMES)
  ) u_port (
      .clk          (clk),
      .rst          (rst),
      .beat         (port_beat),
      .verdict      (verdict),
      .settle       (settle),
      .rx_mark      (rx_mark),
      .rx_ts        (rx_ts),
      .head_ready   (head_ready),
      .head_row     (head_row),
      .head_length  (head_length),
      .head_frame_id(head_frame_id),
      .head_good    (head_good),
      .head_reason  (head_reason),
      .head_stamp   (head_stamp),
      .head_done    (head_done),
      .read_request (read_request),
      .read_row     (read_row),
      .read_grant   (read_grant),
      .read_data    (read_data),
      .dropped      (dropped)
  );

  // the host side finishes only a frame it was offered
  always_comb begin
    if (!head_ready) begin
      assume (!head_done);
    end
  end

  // Beats come as parse sends them, a first beat exactly when no frame is open (a_slow_first in
  // dzh_parse_chk). Everything else about them is free.
  logic beat_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_open <= 1'b0;
    end else if (beat.valid) begin
      beat_open <= !beat.last;
    end
  end

  always_comb begin
    if (started && !rst && beat.valid) begin
      assume (beat.first == !beat_open);
    end
  end

  // frame open in the packing stage, before the align stage beat
  logic pack_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      pack_open <= 1'b0;
    end else if (u_port.align_valid) begin
      pack_open <= !u_port.align_last;
    end
  end

  // Row pointers at the start and end of each kept frame. The queued frames are checked as a chain
  // from free_ptr to the open frame, link by link, because a sum over the queue is far slower to
  // prove.
  logic [PTR_W-1:0] start_ptr[FRAMES];
  logic [PTR_W-1:0] end_ptr  [FRAMES];

  always_ff @(posedge clk) begin
    if (u_port.frame_end && u_port.frame_keep) begin
      start_ptr[u_port.frame_tail] <= u_port.align_first ? u_port.write_ptr : u_port.frame_start;
      end_ptr[u_port.frame_tail]   <= u_port.write_ptr + PTR_W'(u_port.queue_push);
    end
  end

  logic [FRAME_AW-1:0] age           [FRAMES];
  logic                queued        [FRAMES];
  logic [        16:0] slot_length   [FRAMES];
  logic [   PTR_W-1:0] slot_rows     [FRAMES];
  logic [   PTR_W-1:0] frame_base;
  logic [   PTR_W-1:0] open_rows;
  logic [   PTR_W-1:0] base_distance;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      age[f] = FRAME_AW'(f) - u_port.frame_head;
      queued[f] = int'(age[f]) < int'(u_port.frame_count);
      slot_length[f] = 17'(u_port.frames[f].length);
      slot_rows[f] = PTR_W'((slot_length[f] + 17'(ROW_BYTES - 1)) >> FILL_W);
    end
  end

  assign frame_base    = pack_open ? u_port.frame_start : u_port.write_ptr;
  assign open_rows     = u_port.write_ptr - u_port.frame_start;
  assign base_distance = frame_base - u_port.free_ptr;

  // A queued frame whose waiting verdict a settle covers is final in the next cycle, and a final
  // verdict never changes, so a settle only acts on waiting frames.
  logic         [FRAMES-1:0] settle_due;
  logic         [FRAMES-1:0] was_final;
  logic         [FRAMES-1:0] held_good;
  dzh_verdict_e              held_reason[FRAMES];

  always_ff @(posedge clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      settle_due[f] <= !rst && queued[f] && u_port.frames[f].known && u_port.frames[f].waiting &&
          settle_covers(
          u_port.in_settle, PORT_W'(0), u_port.frames[f].frame_id
      );
      was_final[f] <= !rst && queued[f] && u_port.frames[f].known && !u_port.frames[f].waiting;
      held_good[f] <= u_port.frames[f].good;
      held_reason[f] <= u_port.frames[f].reason;
    end
  end

  always_comb begin
    if (started && !rst) begin
      // capacity of the row write queue, the rows and the frames
      assert (int'(u_port.queue_count) + int'(u_port.queue_push) - int'(u_port.queue_pop) <= 2);
      assert (u_port.queue_count <= 2'd2);
      assert (int'(u_port.rows_used) <= ROWS);
      assert (int'(u_port.frame_count) <= FRAMES);
      assert (u_port.frame_tail == u_port.frame_head + FRAME_AW'(u_port.frame_count));

      // queued frames hold the rows from free_ptr to the open frame, in order
      assert (base_distance <= u_port.rows_used);
      if (u_port.frame_count == '0) begin
        assert (frame_base == u_port.free_ptr);
      end
      for (int f = 0; f < FRAMES; f++) begin
        if (queued[f]) begin
          assert (slot_length[f] <= 17'(ROWS * ROW_BYTES));
          assert (u_port.frames[f].row == ROW_AW'(start_ptr[f]));
          assert (end_ptr[f] - start_ptr[f] == slot_rows[f]);
          assert (start_ptr[f] - u_port.free_ptr <= end_ptr[f] - u_port.free_ptr);
          assert (end_ptr[f] - u_port.free_ptr <= base_distance);
          if (age[f] == '0) begin
            assert (start_ptr[f] == u_port.free_ptr);
          end else begin
            assert (start_ptr[f] == end_ptr[FRAME_AW'(f-1)]);
          end
          if (int'(age[f]) == int'(u_port.frame_count) - 1) begin
            assert (end_ptr[f] == frame_base);
          end
        end
      end

      // open frame
      if (pack_open) begin
        assert (int'(base_distance) + int'(open_rows) == int'(u_port.rows_used));
        if (!u_port.frame_dropped) begin
          assert (int'(open_rows) == int'(u_port.length >> FILL_W));
          assert (u_port.fill == u_port.length[FILL_W-1:0]);
        end
      end

      // pipeline stages agree on the open frame
      if (u_port.in_valid) begin
        assert (u_port.in_first == !u_port.in_frame);
      end
      assert (beat_open == (u_port.in_valid ? !u_port.in_last : u_port.in_frame));
      assert (u_port.in_frame == (u_port.align_valid ? !u_port.align_last : pack_open));
      if (u_port.align_valid) begin
        assert (u_port.align_first == !pack_open);
      end
      assert (int'(u_port.align_count) <= LANES);

      // a second row in one cycle needs a half-full row, which the row before cannot leave
      if (u_port.queue_count == 2'd2 && pack_open) begin
        assert (u_port.fill < FILL_W'(ROW_BYTES / 2));
      end

      // settle events
      if (u_port.in_waiting) begin
        assert (u_port.in_good);
      end
      for (int e = 0; e < 4; e++) begin
        if (u_port.early_valid[e] && u_port.early[e].waiting) begin
          assert (u_port.early[e].good);
        end
      end
      for (int f = 0; f < FRAMES; f++) begin
        if (queued[f] && u_port.frames[f].known && u_port.frames[f].waiting) begin
          assert (u_port.frames[f].good);
        end
        if (settle_due[f]) begin
          assert (!u_port.frames[f].waiting);
        end
        if (was_final[f]) begin
          assert (u_port.frames[f].known && !u_port.frames[f].waiting);
          assert (u_port.frames[f].good == held_good[f] && u_port.frames[f].reason == held_reason[f]);
        end
      end
    end
  end

endmodule
