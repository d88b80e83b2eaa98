module dzh_host_slow_port
  import dzh_pkg::*;
#(
    parameter  int PORT   = 0,
    parameter  int ROWS   = 64,
    parameter  int FRAMES = 4,
    localparam int ROW_AW = $clog2(ROWS),
    localparam int ROW_W  = 256,
    localparam int LEN_W  = 16
) (
    input  logic                             clk,
    input  logic                             rst,
    input  dzh_frame_beat_t                  beat,
    input  dzh_verdict_t                     verdict,
    input  dzh_settle_t                      settle,
    input  logic                             rx_mark,
    input  logic            [      TS_W-1:0] rx_ts,
    output logic                             head_ready,
    output logic            [    ROW_AW-1:0] head_row,
    output logic            [     LEN_W-1:0] head_length,
    output logic            [FRAME_ID_W-1:0] head_frame_id,
    output logic                             head_good,
    output dzh_verdict_e                     head_reason,
    output logic            [      TS_W-1:0] head_stamp,
    input  logic                             head_done,
    input  logic                             read_request,
    input  logic            [    ROW_AW-1:0] read_row,
    output logic                             read_grant,
    output logic            [     ROW_W-1:0] read_data,
    output logic                             dropped
);

  localparam int ROW_BYTES = ROW_W / 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int FILL_W = $clog2(ROW_BYTES);
  localparam int FRAME_AW = $clog2(FRAMES);
  localparam int EARLY = 4;
  localparam int STAMPS = 4;
  localparam int STAMP_AW = $clog2(STAMPS);
  localparam logic [ROW_AW:0] ROW_CAPACITY = (ROW_AW + 1)'(ROWS);
  localparam logic [FILL_W+1:0] FULL_FILL = (FILL_W + 2)'(ROW_BYTES);
  localparam logic [FRAME_AW:0] FRAME_CAPACITY = (FRAME_AW + 1)'(FRAMES);
  localparam logic [LEN_W-1:0] ROW_ROUND = LEN_W'(ROW_BYTES - 1);

  typedef struct packed {
    logic [ROW_AW-1:0]     row;
    logic [LEN_W-1:0]      length;
    logic [FRAME_ID_W-1:0] frame_id;
    logic                  known;
    logic                  waiting;
    logic                  good;
    dzh_verdict_e          reason;
    logic [TS_W-1:0]       stamp;
  } frame_t;

  typedef struct packed {
    logic [ROW_AW-1:0] row;
    logic [ROW_W-1:0]  data;
  } row_write_t;

  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic                  waiting;
    logic                  good;
    dzh_verdict_e          reason;
  } verdict_t;

  // input register
  logic                             in_valid;
  logic                             in_first;
  logic                             in_last;
  logic                             in_discard;
  logic         [        LANES-1:0] in_keep;
  logic         [      LANES*8-1:0] in_data;
  logic         [   FRAME_ID_W-1:0] in_frame_id;
  logic                             in_verdict;
  logic                             in_good;
  logic                             in_waiting;
  dzh_settle_t                      in_settle;
  dzh_verdict_e                     in_reason;
  logic         [   FRAME_ID_W-1:0] in_verdict_id;
  logic         [         TS_W-1:0] in_stamp;
  logic                             unused;

  // aligned beat
  logic                             align_valid;
  logic                             align_first;
  logic                             align_last;
  logic                             align_discard;
  logic         [         LANE_W:0] align_count;
  logic         [      LANES*8-1:0] align_data;
  logic         [   FRAME_ID_W-1:0] align_frame_id;
  logic         [         TS_W-1:0] align_stamp;
  logic                             in_frame;
  logic         [      LANES*8-1:0] kept_data;
  logic         [       LANE_W-1:0] first_lane;
  logic         [         LANE_W:0] lane_count;

  // packing
  logic         [        ROW_W-1:0] residue;
  logic         [       FILL_W-1:0] fill;
  logic         [        LEN_W-1:0] length;
  logic         [         ROW_AW:0] frame_start;
  logic                             frame_dropped;
  logic         [   FRAME_ID_W-1:0] frame_id;
  logic         [         TS_W-1:0] frame_stamp;
  logic         [ROW_W+LANES*8-1:0] window;
  logic         [       FILL_W+1:0] total;
  logic         [        ROW_W-1:0] base;
  logic         [       FILL_W-1:0] base_fill;
  logic         [        LEN_W-1:0] base_length;
  logic                             full_row;
  logic                             flush_row;
  logic         [              1:0] row_demand;
  logic                             overflow;
  logic                             drop_now;

  // rows
  logic         [         ROW_AW:0] write_ptr;
  logic         [         ROW_AW:0] free_ptr;
  logic         [         ROW_AW:0] rows_used;
  row_write_t                       queue          [     2];
  logic                             queue_head;
  logic         [              1:0] queue_count;
  logic                             queue_pop;
  logic         [              1:0] queue_push;

  // frames
  frame_t                           frames         [FRAMES];
  logic         [     FRAME_AW-1:0] frame_head;
  logic         [     FRAME_AW-1:0] frame_tail;
  logic         [       FRAME_AW:0] frame_count;
  logic                             frame_end;
  logic                             frame_keep;
  logic         [        EARLY-1:0] early_valid;
  verdict_t                         early          [ EARLY];
  frame_t                           new_frame;

  // RX stamps by frame id
  // Every frame start is marked and counted here exactly as the MAC numbers its frames, so the
  // stamp of a frame is found by its id even when the next start has already been stamped.
  logic         [     STAMP_AW-1:0] stamp_count;
  logic         [         TS_W-1:0] stamps         [STAMPS];

  always_ff @(posedge clk) begin
    if (rst) begin
      stamp_count <= '0;
    end else if (rx_mark) begin
      stamp_count <= stamp_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_mark) begin
      stamps[stamp_count] <= rx_ts;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid   <= 1'b0;
      in_verdict <= 1'b0;
      in_settle  <= '0;
    end else begin
      in_valid   <= beat.valid;
      in_verdict <= verdict.valid;
      in_settle  <= settle;
    end
  end

  always_ff @(posedge clk) begin
    in_first      <= beat.first;
    in_last       <= beat.last;
    in_discard    <= beat.discard;
    in_keep       <= beat.keep;
    in_data       <= (LANES * 8)'(beat.data);
    in_frame_id   <= beat.frame_id;
    in_good       <= verdict.good;
    in_waiting    <= verdict.waiting && verdict.good;
    in_reason     <= verdict.reason;
    in_verdict_id <= verdict.frame_id;
    in_stamp      <= stamps[beat.frame_id[STAMP_AW-1:0]];
  end

  // the frame's offset, port and length are known by other means
  assign unused = ^{beat.ofs, beat.port, verdict.port, verdict.length};

  // align the kept lanes to lane 0
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      kept_data[l*8+:8] = in_keep[l] ? in_data[l*8+:8] : 8'h00;
    end
  end

  always_comb begin
    first_lane = '0;
    lane_count = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (in_keep[l]) begin
        first_lane = LANE_W'(unsigned'(l));
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_count = lane_count + (LANE_W + 1)'(in_keep[l]);
    end
  end

  // beats outside a frame are ignored, as after a reset in mid-frame
  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
    end else if (in_valid) begin
      in_frame <= (in_first || in_frame) && !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      align_valid <= 1'b0;
    end else begin
      align_valid <= in_valid && (in_first || in_frame);
    end
  end

  always_ff @(posedge clk) begin
    align_first    <= in_first;
    align_last     <= in_last;
    align_discard  <= in_discard;
    align_count    <= lane_count;
    align_data     <= kept_data >> {first_lane, 3'b000};
    align_frame_id <= in_frame_id;
    align_stamp    <= in_stamp;
  end

  // append to the residue and cut full rows
  assign base = align_first ? '0 : residue;
  assign base_fill = align_first ? '0 : fill;
  assign base_length = align_first ? '0 : length;
  assign window = {(LANES * 8)'(0), base} | ((ROW_W + LANES * 8)'(align_data) << {base_fill, 3'b000});
  assign total = (FILL_W + 2)'(base_fill) + (FILL_W + 2)'(align_count);
  assign full_row = align_valid && total >= FULL_FILL;
  assign flush_row = align_valid && align_last && total[FILL_W-1:0] != '0;
  assign row_demand = 2'(full_row) + 2'(flush_row);
  assign rows_used = write_ptr - free_ptr;
  assign overflow = (ROW_AW + 1)'(row_demand) > ROW_CAPACITY - rows_used;
  assign drop_now = (frame_dropped && !align_first) || overflow;
  assign frame_end = align_valid && align_last;
  assign frame_keep = !drop_now && !align_discard && frame_count != FRAME_CAPACITY;
  assign queue_push = drop_now ? 2'd0 : row_demand;

  always_ff @(posedge clk) begin
    if (align_valid) begin
      residue <= full_row ? ROW_W'(window[ROW_W+:LANES*8]) : window[ROW_W-1:0];
      fill    <= total[FILL_W-1:0];
      length  <= base_length + LEN_W'(align_count);
    end
    if (align_valid && align_first) begin
      frame_id    <= align_frame_id;
      frame_stamp <= align_stamp;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_dropped <= 1'b0;
      frame_start   <= '0;
    end else if (align_valid) begin
      frame_dropped <= drop_now;
      if (align_first) begin
        frame_start <= write_ptr;
      end
    end
  end

  // row write queue, at most two rows in a cycle and one written per cycle
  assign queue_pop = queue_count != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_head  <= 1'b0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head ^ queue_pop;
      queue_count <= queue_count + queue_push - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic tail;
    // with two rows queued the head row leaves this cycle, so a new row takes the head slot
    tail = queue_head ^ queue_count[0];
    if (queue_push != '0) begin
      queue[tail] <= '{row: ROW_AW'(write_ptr), data: window[ROW_W-1:0]};
    end
    if (queue_push == 2'd2) begin
      queue[!tail] <= '{row: ROW_AW'(write_ptr + 1'b1), data: ROW_W'(window[ROW_W+:LANES*8])};
    end
  end

  // rows of a dropped or withdrawn frame are given back at its end
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      free_ptr  <= '0;
    end else begin
      if (frame_end && !frame_keep) begin
        write_ptr <= align_first ? write_ptr : frame_start;
      end else begin
        write_ptr <= write_ptr + (ROW_AW + 1)'(queue_push);
      end
      if (head_done) begin
        free_ptr <= free_ptr + (ROW_AW + 1)'((head_length + ROW_ROUND) >> FILL_W);
      end
    end
  end

  // writes always take the RAM and reads use the free cycles
  dzh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk  (clk),
      .en   (queue_pop || read_request),
      .we   (queue_pop),
      .addr (queue_pop ? queue[queue_head].row : read_row),
      .wdata(queue[queue_head].data),
      .rdata(read_data)
  );

  assign read_grant = read_request && !queue_pop;

  // Verdicts are matched by frame id. The last few are kept because a verdict can come before
  // its frame has passed the packing stages, and a run of short frames brings one per cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      early_valid <= '0;
    end else if (in_verdict) begin
      early_valid <= {early_valid[EARLY-2:0], 1'b1};
    end
  end

  // A waiting verdict is settled wherever it sits, in the early list, in the frame being closed
  // or in the frame queue. The settle is registered with the verdicts, so it keeps its place
  // behind the verdicts it covers.
  typedef struct packed {
    logic         waiting;
    logic         good;
    dzh_verdict_e reason;
  } outcome_t;

  function automatic outcome_t settled(logic [FRAME_ID_W-1:0] id, outcome_t outcome);
    outcome_t result;
    result = outcome;
    if (outcome.waiting && settle_covers(in_settle, PORT_W'(PORT), id)) begin
      result.waiting = 1'b0;
      if (in_settle.cancel) begin
        result.good   = 1'b0;
        result.reason = VERDICT_CANCEL;
      end
    end
    return result;
  endfunction

  verdict_t early_seen[ EARLY];
  outcome_t frame_seen[FRAMES];

  always_comb begin
    for (int e = 0; e < EARLY; e++) begin
      early_seen[e].frame_id = early[e].frame_id;
      {early_seen[e].waiting, early_seen[e].good, early_seen[e].reason} = settled(
        early[e].frame_id,
        '{waiting: early[e].waiting, good: early[e].good, reason: early[e].reason}
      );
    end
    for (int f = 0; f < FRAMES; f++) begin
      frame_seen[f] = settled(
        frames[f].frame_id,
        '{waiting: frames[f].waiting, good: frames[f].good, reason: frames[f].reason}
      );
    end
  end

  always_ff @(posedge clk) begin
    if (in_verdict) begin
      early[0] <= '{
          frame_id: in_verdict_id,
          waiting: in_waiting,
          good: in_good,
          reason: in_reason
      };
      for (int e = 1; e < EARLY; e++) begin
        early[e] <= early_seen[e-1];
      end
    end else begin
      early <= early_seen;
    end
  end

  always_comb begin
    new_frame = '{
        row: ROW_AW'(align_first ? write_ptr : frame_start),
        length: base_length + LEN_W'(align_count),
        frame_id: align_first ? align_frame_id : frame_id,
        known: 1'b0,
        waiting: 1'b0,
        good: 1'b0,
        reason: VERDICT_GOOD,
        stamp: align_first ? align_stamp : frame_stamp
    };
    for (int e = EARLY - 1; e >= 0; e--) begin
      if (early_valid[e] && early[e].frame_id == new_frame.frame_id) begin
        new_frame.known   = 1'b1;
        new_frame.waiting = early_seen[e].waiting;
        new_frame.good    = early_seen[e].good;
        new_frame.reason  = early_seen[e].reason;
      end
    end
    if (in_verdict && in_verdict_id == new_frame.frame_id) begin
      new_frame.known   = 1'b1;
      new_frame.waiting = in_waiting;
      new_frame.good    = in_good;
      new_frame.reason  = in_reason;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_head  <= '0;
      frame_tail  <= '0;
      frame_count <= '0;
    end else begin
      frame_head <= frame_head + FRAME_AW'(head_done);
      frame_tail <= frame_tail + FRAME_AW'(frame_end && frame_keep);
      frame_count <= frame_count + (FRAME_AW + 1)'(frame_end && frame_keep) -
          (FRAME_AW + 1)'(head_done);
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (in_verdict && !frames[f].known && frames[f].frame_id == in_verdict_id) begin
        frames[f].known   <= 1'b1;
        frames[f].waiting <= in_waiting;
        frames[f].good    <= in_good;
        frames[f].reason  <= in_reason;
      end else if (frames[f].known) begin
        frames[f].waiting <= frame_seen[f].waiting;
        frames[f].good    <= frame_seen[f].good;
        frames[f].reason  <= frame_seen[f].reason;
      end
    end
    if (frame_end && frame_keep) begin
      frames[frame_tail] <= new_frame;
    end
  end

  assign head_ready = frame_count != '0 && frames[frame_head].known && !frames[frame_head].waiting;
  assign head_row = frames[frame_head].row;
  assign head_length = frames[frame_head].length;
  assign head_frame_id = frames[frame_head].frame_id;
  assign head_good = frames[frame_head].good;
  assign head_reason = frames[frame_head].reason;
  assign head_stamp = frames[frame_head].stamp;

  always_ff @(posedge clk) begin
    if (rst) begin
      dropped <= 1'b0;
    end else begin
      dropped <= frame_end && !frame_keep && !align_discard;
    end
  end

endmodule
