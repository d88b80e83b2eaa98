module dzh_host_slow_chk
  import dzh_pkg::*;
#(
    parameter  int  PORT     = 0,
    parameter  int  ROWS     = 64,
    parameter  int  FRAMES   = 4,
    parameter  type frame_t  = logic,
    localparam int  ROW_AW   = $clog2(ROWS),
    localparam int  FRAME_AW = $clog2(FRAMES),
    localparam int  FILL_W   = 5
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          beat_valid,
    input logic                          beat_last,
    input logic                          in_valid,
    input logic                          in_first,
    input logic                          in_last,
    input logic                          in_frame,
    input logic                          align_valid,
    input logic                          align_first,
    input logic                          align_last,
    input logic        [$clog2(LANES):0] align_count,
    input logic        [     FILL_W-1:0] fill,
    input logic        [           15:0] length,
    input logic                          frame_dropped,
    input logic                          frame_end,
    input logic                          frame_keep,
    input logic        [       ROW_AW:0] frame_start,
    input logic        [       ROW_AW:0] write_ptr,
    input logic        [       ROW_AW:0] free_ptr,
    input logic        [            1:0] queue_count,
    input logic        [            1:0] queue_push,
    input logic                          queue_pop,
    input logic        [       ROW_AW:0] rows_used,
    input frame_t                        frames       [FRAMES],
    input logic        [   FRAME_AW-1:0] frame_head,
    input logic        [   FRAME_AW-1:0] frame_tail,
    input logic        [     FRAME_AW:0] frame_count,
    input dzh_settle_t                   in_settle
);

  localparam int ROW_BYTES = 2 ** FILL_W;
  localparam int PTR_W = ROW_AW + 1;

  // read by the testbench, because a failed assertion need not stop the run
  int unsigned failures = 0;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // open frame at the port and in the packing stage
  logic beat_open;
  logic pack_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_open <= 1'b0;
      pack_open <= 1'b0;
    end else begin
      if (beat_valid) begin
        beat_open <= !beat_last;
      end
      if (align_valid) begin
        pack_open <= !align_last;
      end
    end
  end

  // row pointers at the start and end of each kept frame
  logic [PTR_W-1:0] start_ptr[FRAMES];
  logic [PTR_W-1:0] end_ptr  [FRAMES];

  always_ff @(posedge clk) begin
    if (frame_end && frame_keep) begin
      start_ptr[frame_tail] <= align_first ? write_ptr : frame_start;
      end_ptr[frame_tail]   <= write_ptr + PTR_W'(queue_push);
    end
  end

  // queued frames as a chain from free_ptr to the open frame
  logic [PTR_W-1:0] frame_base;
  logic [PTR_W-1:0] open_rows;
  logic [PTR_W-1:0] base_distance;
  logic             chain_ok;

  assign frame_base    = pack_open ? frame_start : write_ptr;
  assign open_rows     = write_ptr - frame_start;
  assign base_distance = frame_base - free_ptr;

  always_comb begin
    logic [FRAME_AW-1:0] age;
    logic [        16:0] slot_length;
    logic [   PTR_W-1:0] slot_rows;
    chain_ok = frame_count != '0 || frame_base == free_ptr;
    for (int f = 0; f < FRAMES; f++) begin
      age = FRAME_AW'(f) - frame_head;
      slot_length = 17'(frames[f].length);
      slot_rows = PTR_W'((slot_length + 17'(ROW_BYTES - 1)) >> FILL_W);
      if (int'(age) < int'(frame_count)) begin
        chain_ok &= slot_length <= 17'(ROWS * ROW_BYTES);
        chain_ok &= frames[f].row == ROW_AW'(start_ptr[f]);
        chain_ok &= end_ptr[f] - start_ptr[f] == slot_rows;
        chain_ok &= start_ptr[f] - free_ptr <= end_ptr[f] - free_ptr;
        chain_ok &= end_ptr[f] - free_ptr <= base_distance;
        if (age == '0) begin
          chain_ok &= start_ptr[f] == free_ptr;
        end else begin
          chain_ok &= start_ptr[f] == end_ptr[FRAME_AW'(f-1)];
        end
        if (int'(age) == int'(frame_count) - 1) begin
          chain_ok &= end_ptr[f] == frame_base;
        end
      end
    end
  end

  // capacity of the row write queue, the rows and the frames
  a_queue_room :
  assert property (32'(queue_count) + 32'(queue_push) - 32'(queue_pop) <= 2 && queue_count <= 2'd2)
  else begin
    failures++;
    $error("slow-path row write queue overflow");
  end

  a_rows_room :
  assert property (int'(rows_used) <= ROWS)
  else begin
    failures++;
    $error("slow-path rows over capacity");
  end

  a_frames_room :
  assert property (int'(frame_count) <= FRAMES)
  else begin
    failures++;
    $error("slow-path frame queue over capacity");
  end

  a_frame_tail :
  assert property (frame_tail == frame_head + FRAME_AW'(frame_count))
  else begin
    failures++;
    $error("slow-path frame tail does not follow the head and count");
  end

  // queued frames hold the rows from free_ptr to the open frame, in order
  a_frame_chain :
  assert property (base_distance <= rows_used && chain_ok)
  else begin
    failures++;
    $error("slow-path queued frames do not hold the rows from free_ptr to the open frame");
  end

  // open frame
  a_open_rows :
  assert property (pack_open |-> int'(base_distance) + int'(open_rows) == int'(rows_used))
  else begin
    failures++;
    $error("slow-path open frame does not end at the last row in use");
  end

  a_open_length :
  assert property (pack_open && !frame_dropped |->
      int'(open_rows) == int'(length >> FILL_W) && fill == length[FILL_W-1:0])
  else begin
    failures++;
    $error("slow-path open frame rows differ from its length");
  end

  // pipeline stages agree on the open frame
  a_in_first :
  assert property (in_valid |-> in_first == !in_frame)
  else begin
    failures++;
    $error("slow-path first beat inside a frame");
  end

  a_stages_open :
  assert property (beat_open == (in_valid ? !in_last : in_frame) &&
      in_frame == (align_valid ? !align_last : pack_open))
  else begin
    failures++;
    $error("slow-path stages disagree on the open frame");
  end

  a_align_first :
  assert property (align_valid |-> align_first == !pack_open)
  else begin
    failures++;
    $error("slow-path packing stage sees a first beat inside a frame");
  end

  a_align_count :
  assert property (int'(align_count) <= LANES)
  else begin
    failures++;
    $error("slow-path aligned beat with more bytes than lanes");
  end

  // Settle events. A queued frame whose waiting verdict a settle covers is final in the next
  // cycle, and a frame with a final verdict keeps it.
  logic [FRAMES-1:0] queued;
  logic [FRAMES-1:0] covered;
  logic [FRAMES-1:0] final_verdict;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      queued[f] = FRAME_AW'(f) - frame_head < frame_count;
      covered[f] = frames[f].known && frames[f].waiting &&
          settle_covers(in_settle, PORT_W'(PORT), frames[f].frame_id);
      final_verdict[f] = frames[f].known && !frames[f].waiting;
    end
  end

  logic         [FRAMES-1:0] was_final;
  logic         [FRAMES-1:0] held_good;
  dzh_verdict_e              held_reason[FRAMES];

  always_ff @(posedge clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      was_final[f] <= !rst && queued[f] && final_verdict[f] &&
          !(frame_end && frame_keep && frame_tail == FRAME_AW'(f));
      held_good[f] <= frames[f].good;
      held_reason[f] <= frames[f].reason;
    end
  end

  for (genvar f = 0; f < FRAMES; f++) begin : g_settle
    a_settle_applied :
    assert property (queued[f] && covered[f] && !(frame_end && frame_keep && frame_tail == f) |=>
        !frames[f].waiting)
    else begin
      failures++;
      $error("slow-path frame still waiting after a settle that covers it");
    end

    a_settle_final :
    assert property (was_final[f] |->
        frames[f].known && !frames[f].waiting && frames[f].good == held_good[f] &&
        frames[f].reason == held_reason[f])
    else begin
      failures++;
      $error("slow-path final verdict changed");
    end

    a_settle_only_covered :
    assert property (queued[f] && frames[f].known && frames[f].waiting && !covered[f] &&
        !(frame_end && frame_keep && frame_tail == f) |=> frames[f].waiting)
    else begin
      failures++;
      $error("slow-path waiting frame settled without a settle that covers it");
    end

    a_waiting_good :
    assert property (queued[f] && frames[f].known && frames[f].waiting |->
        frames[f].good && frames[f].reason == VERDICT_GOOD)
    else begin
      failures++;
      $error("slow-path waiting verdict that is not good");
    end
  end

  // a second row in one cycle needs a half-full row, which the row before cannot leave
  a_queue_fill :
  assert property (queue_count == 2'd2 && pack_open |-> fill < FILL_W'(ROW_BYTES / 2))
  else begin
    failures++;
    $error("slow-path row write queue full behind a half-full row");
  end

endmodule
