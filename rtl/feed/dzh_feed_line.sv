module dzh_feed_line
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst,
    input  dzh_payload_beat_t              payload,
    /* verilator lint_off UNUSEDSIGNAL */  // reason and length are not needed here
    input  dzh_verdict_t                   verdict,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dzh_settle_t                    settle,
    input  logic              [  TS_W-1:0] rx_ts,
    output dzh_feed_beat_t                 head,
    input  logic                           take,
    input  logic                           done,
    output logic                           drop,
    output logic                           full,
    output logic                           empty
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_AW = $clog2(BANK_ROWS);
  localparam int QUEUE_W = $clog2(QUEUE_ROWS + 1);
  localparam int QUEUE_PW = $clog2(QUEUE_ROWS);

  typedef struct packed {
    dzh_feed_packet_t packet;
    logic [OFS_W-1:0] len;
    logic             cut;
  } record_t;

  // write side
  logic [ROW_W-1:0] write_row;
  logic [COLS-1:0][7:0] write_buf;
  logic [OFS_W-1:0] in_end;
  logic [OFS_W-1:0] in_room;
  logic in_active;
  logic flush_pending;
  logic write_held;
  logic [ROW_W-1:0] write_held_row;
  row_t write_held_data;

  // packet records, the newest in flops and the older ones in a RAM
  record_t in_rec;
  logic [REC_W-1:0] in_record;
  logic [REC_W-1:0] record_wr;
  logic [REC_W-1:0] record_rd;
  logic [REC_W:0] record_count;
  logic [ROW_W:0] ended_rows;

  // read side
  logic [OFS_W-1:0] rd_ofs;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] fetch_row;
  logic inflight;
  logic [ROW_W-1:0] inflight_row;
  logic read_held;
  logic [ROW_W-1:0] read_held_row;
  row_t read_held_data;
  logic [QUEUE_W-1:0] queue_count;
  logic [QUEUE_PW-1:0] queue_rd;
  logic [QUEUE_PW-1:0] queue_wr;
  logic [ROW_W-1:0] queue_row[QUEUE_ROWS];
  row_t queue_data[QUEUE_ROWS];

  // input beat in columns
  logic [COLS-1:0][7:0] in_data;
  logic [COLS-1:0] in_keep;
  logic [COL_W:0] in_bytes;
  logic [COL_W-1:0] in_col;
  logic [OFS_W-1:0] in_base;
  logic [OFS_W-1:0] in_room_base;
  logic [OFS_W-1:0] in_new_end;
  logic start_new;
  logic accept_new;
  logic beat_in_packet;
  logic beat_overflow;
  logic beat_ends;
  logic row_complete;
  logic row_final;
  logic [ROW_W-1:0] free_rows;
  logic [COLS-1:0][7:0] row_data;

  always_comb begin
    logic [2*COLS*8-1:0] wide_data;
    logic [  2*COLS-1:0] wide_keep;
    wide_data = {{(COLS + COLS - LANES) {8'h00}}, payload.data};
    wide_data = wide_data << (8 * payload.pofs[COL_W-1:0]);
    wide_keep = {{(COLS + COLS - LANES) {1'b0}}, payload.keep} << payload.pofs[COL_W-1:0];
    for (int c = 0; c < COLS; c++) begin
      in_data[c] = wide_data[8*c+:8] | wide_data[8*(c+COLS)+:8];
      in_keep[c] = wide_keep[c] | wide_keep[c+COLS];
    end
    in_bytes = lane_count(payload.keep);
  end

  // packet admission
  assign free_rows = rd_row - write_row - 1'b1;
  assign start_new = payload.valid && payload.first;
  assign accept_new = start_new && (record_count < (REC_W + 1)'(PKT_RECORDS)) &&
      (free_rows >= ROW_W'(RESERVE_ROWS));
  assign beat_in_packet = payload.valid && (payload.first ? accept_new : in_active);
  assign in_base = (payload.valid && payload.first) ? '0 : in_end;
  assign in_room_base = (payload.valid && payload.first) ? OFS_W'(MAX_PAYLOAD) : in_room;
  assign in_col = in_base[COL_W-1:0];
  assign in_new_end = in_base + OFS_W'(in_bytes);
  // The room left is kept beside the end, so the overflow test needs no adder. A first beat
  // always has room, and a room of 64 bytes or more takes any beat.
  assign beat_overflow = beat_in_packet && !payload.first && in_room[OFS_W-1:COL_W+1] == '0 &&
      in_bytes > in_room[COL_W:0];
  assign beat_ends = beat_in_packet && (payload.last || payload.cut || beat_overflow);
  assign row_complete = beat_in_packet && !beat_overflow && ({1'b0, in_col} + in_bytes >= (COL_W + 1)'(COLS));
  assign row_final = beat_in_packet && (beat_overflow ? (in_col != '0) :
                                        ((payload.last || payload.cut) && in_new_end[COL_W-1:0] != '0));
  assign drop = start_new && !accept_new;
  assign full = ended_rows >= (ROW_W + 1)'(FULL_ROWS);
  assign empty = record_count == '0;

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      row_data[c] = (in_keep[c] && !beat_overflow && (c >= int'(in_col))) ? in_data[c] :
          write_buf[c];
    end
  end

  // record reads
  logic record_ram_we;
  logic [REC_W-1:0] record_ram_addr;
  record_t record_ram_wdata;
  record_t record_ram_rdata;
  logic record_fetch_now;
  logic record_inflight;
  logic [REC_W-1:0] record_inflight_index;
  logic [REC_W-1:0] record_fetch;
  logic [REC_W-1:0] record_fetch_base;
  logic [1:0] rq_valid;
  logic [REC_W-1:0] rq_index[2];
  record_t rq_data[2];

  // head of line
  dzh_feed_packet_t incoming;
  dzh_feed_packet_t incoming_seen;
  dzh_feed_packet_t in_seen;
  record_t rq_data_seen[2];
  logic before_hit;
  logic verdict_hit;
  logic settle_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // reason and length are not needed here
  dzh_verdict_t verdict_before;
  /* verilator lint_on UNUSEDSIGNAL */
  record_t head_record;
  logic [OFS_W-1:0] head_len;
  logic head_receiving;
  logic head_ended;
  logic head_cut;
  logic have_head;
  logic from_queue;
  logic from_write;
  logic [TAKE_W:0] count_cap;
  logic [TAKE_W:0] count;
  logic [COLS-1:0][7:0] bypass_data;
  logic [OFS_W-1:0] behind_first;
  logic [OFS_W-1:0] behind_more;

  typedef enum logic [1:0] {
    SHAPE_HELD,
    SHAPE_FIRST,
    SHAPE_MORE,
    SHAPE_STORED
  } shape_e;

  localparam int SHAPES = 4;

  shape_e head_shape;
  logic [OFS_W-1:0] shape_behind[SHAPES];
  logic [COL_W:0] shape_bytes[SHAPES];
  logic [TAKE_W:0] shape_count[SHAPES];
  logic [SHAPES-1:0] shape_whole;
  logic [SHAPES-1:0] shape_some;

  // the verdict and settle event of this cycle reach every record the head can come from
  function automatic dzh_feed_packet_t packet_seen(dzh_feed_packet_t packet);
    logic verdict_seen;
    logic settle_seen;
    verdict_seen = verdict_matches(verdict, packet.port, packet.frame_id);
    settle_seen  = settle_within(settle, packet.port, packet.frame_id);
    return verdict_apply(packet, verdict_seen, verdict, settle_seen, settle);
  endfunction

  // the matches of the incoming packet are compared with the beat side by side
  assign before_hit = verdict_matches(verdict_before, payload.port, payload.frame_id);
  assign verdict_hit = verdict_matches(verdict, payload.port, payload.frame_id);
  assign settle_hit = settle_within(settle, payload.port, payload.frame_id);

  always_comb begin
    incoming = '{
        port: payload.port,
        frame_id: payload.frame_id,
        rx_ts: rx_ts,
        verdict_valid: 1'b0,
        verdict_good: 1'b0,
        verdict_waiting: 1'b0,
        overflow: 1'b0
    };
    // a frame whose payload starts in its closing beat has its verdict a cycle before that beat
    incoming = verdict_apply(incoming, before_hit, verdict_before, 1'b0, '0);
    incoming_seen = verdict_apply(incoming, verdict_hit, verdict, settle_hit, settle);

    // The newest packet is never in the RAM, so a line of one packet reads its record from
    // flops. Each source already has the verdict and settle event of this cycle, so that a
    // packet finished in the cycle one arrives still sees it.
    if (record_count == 0) begin
      head_record = '{packet: incoming_seen, len: '0, cut: 1'b0};
      have_head = accept_new;
    end else if (record_count == 1) begin
      head_record = '{packet: in_seen, len: in_rec.len, cut: in_rec.cut};
      have_head = 1'b1;
    end else begin
      head_record = rq_data_seen[0];
      have_head = rq_valid[0] && rq_index[0] == record_rd;
    end
    head_receiving = (record_count == 0) ? accept_new : ((record_count == 1) && in_active);
    if (head_receiving) begin
      head_len = !beat_in_packet ? in_end : beat_overflow ? in_base : in_new_end[OFS_W-1:0];
      head_ended = beat_ends;
      if (!beat_in_packet || beat_overflow) begin
        head_shape = SHAPE_HELD;
      end else if (payload.first) begin
        head_shape = SHAPE_FIRST;
      end else begin
        head_shape = SHAPE_MORE;
      end
      head_cut = beat_in_packet && (payload.cut || beat_overflow);
      head_record.packet.overflow = head_record.packet.overflow || beat_overflow;
    end else begin
      head_len   = head_record.len;
      head_ended = 1'b1;
      head_cut   = head_record.cut;
      head_shape = SHAPE_STORED;
    end

    from_queue = queue_count != '0 && (queue_row[queue_rd] == rd_row);
    from_write = !from_queue && (rd_row == write_row);
    count_cap = (rd_ofs == '0) ? (TAKE_W + 1)'(COLS) : (TAKE_W + 1)'(BEAT_BYTES);
    if (from_queue && ((TAKE_W + 1)'(COLS) - (TAKE_W + 1)'(rd_ofs[COL_W-1:0]) < count_cap)) begin
      count_cap = (TAKE_W + 1)'(COLS) - (TAKE_W + 1)'(rd_ofs[COL_W-1:0]);
    end
    if (!from_queue && !from_write) begin
      count_cap = '0;
    end

    // The count is worked out for every length the head can have, and the admission of a new
    // packet, which comes late, only selects one. An overflowing beat never starts a packet.
    // The bytes past the read offset are the old end less the offset, found ahead, plus the
    // input bytes. The cap is at most 32, so only the low bits are added late, and their carry
    // tells whether the high bits come out zero.
    behind_first = '0 - rd_ofs;
    behind_more = in_end - rd_ofs;
    shape_behind[SHAPE_HELD] = behind_more;
    shape_behind[SHAPE_FIRST] = behind_first;
    shape_behind[SHAPE_MORE] = behind_more;
    shape_behind[SHAPE_STORED] = head_record.len - rd_ofs;
    shape_bytes[SHAPE_HELD] = '0;
    shape_bytes[SHAPE_FIRST] = in_bytes;
    shape_bytes[SHAPE_MORE] = in_bytes;
    shape_bytes[SHAPE_STORED] = '0;
    for (int k = 0; k < SHAPES; k++) begin
      logic [TAKE_W-1:0] low;
      logic carry;
      logic high_zero;
      {carry, low} = {1'b0, shape_behind[k][TAKE_W-1:0]} + (TAKE_W + 1)'(shape_bytes[k]);
      high_zero = carry ? &shape_behind[k][OFS_W-1:TAKE_W] : shape_behind[k][OFS_W-1:TAKE_W] == '0;
      shape_count[k] = (high_zero && {1'b0, low} < count_cap) ? {1'b0, low} : count_cap;
    end
    count = shape_count[head_shape];

    // Whether the head ends within the cap and whether it shows a byte at all are given as
    // ranges of the input byte count, worked out ahead, so the count meets only small compares.
    // A distance of less than 64 adds the bytes without a wrap. A distance of 64 or less short
    // of the wrap reaches zero after exactly the bytes left to the wrap, and any other distance
    // stays above the cap.
    for (int k = 0; k < SHAPES; k++) begin
      logic [OFS_W-TAKE_W-1:0] high;
      logic [TAKE_W-1:0] low;
      logic [TAKE_W:0] to_wrap;
      logic [TAKE_W:0] bytes;
      logic [TAKE_W:0] from;
      logic [TAKE_W:0] to;
      logic none;
      logic [TAKE_W:0] zero_at;
      logic zero_seen;
      high = shape_behind[k][OFS_W-1:TAKE_W];
      low = shape_behind[k][TAKE_W-1:0];
      to_wrap = (TAKE_W + 1)'(2 ** TAKE_W) - {1'b0, low};
      bytes = (TAKE_W + 1)'(shape_bytes[k]);
      if (high == '0) begin
        none = {1'b0, low} > count_cap;
        from = '0;
        to = count_cap - {1'b0, low};
        zero_seen = low == '0;
        zero_at = '0;
      end else if (&high) begin
        none = 1'b0;
        from = to_wrap;
        to = to_wrap + count_cap;
        zero_seen = 1'b1;
        zero_at = to_wrap;
      end else begin
        none = 1'b1;
        from = '0;
        to = '0;
        zero_seen = 1'b0;
        zero_at = '0;
      end
      shape_whole[k] = !none && bytes >= from && bytes <= to;
      shape_some[k] = count_cap != '0 && !(zero_seen && bytes == zero_at);
    end

    // Input bytes take only the columns after the unread part of the write row, because the
    // input may wrap into columns that the reader has still to take from the write row. The
    // first beat of a packet starts at offset 0, so both cases are compared ahead.
    for (int c = 0; c < COLS; c++) begin
      logic [COL_W-1:0] distance;
      logic             after;
      distance = COL_W'(c) - rd_ofs[COL_W-1:0];
      after = (payload.valid && payload.first) ? OFS_W'(distance) >= behind_first :
          OFS_W'(distance) >= behind_more;
      bypass_data[c] = (in_keep[c] && beat_in_packet && head_receiving && after) ? in_data[c] :
          write_buf[c];
    end

    head = '0;
    head.eop = head_ended && shape_whole[head_shape];
    head.cut = head.eop && head_cut;
    head.valid = have_head && (shape_some[head_shape] || head.eop);
    head.lo = rd_ofs;
    head.count = count[TAKE_W-1:0];
    head.data = from_queue ? queue_data[queue_rd] : bypass_data;
    head.packet = head_record.packet;
  end

  always_ff @(posedge clk) begin
    verdict_before <= verdict;
    if (rst) begin
      verdict_before.valid <= 1'b0;
    end
  end

  // consumption
  logic [ROW_W-1:0] rd_row_next;
  logic [OFS_W-1:0] rd_ofs_next;
  logic [1:0] row_step;
  logic [ROW_W-1:0] row_ahead[3];
  logic [2:0] queue_head_at;
  logic pop_queue;

  // The decoder decides late whether it takes the head beat, so the read position is worked out
  // for both outcomes from the head count, and take and done only select a result.
  always_comb begin
    logic [COL_W:0] column_sum;
    logic [1:0] step_taken;
    logic [1:0] step_taken_done;
    logic [1:0] step_done;
    for (int k = 0; k < 3; k++) begin
      row_ahead[k] = rd_row + ROW_W'(k);
      queue_head_at[k] = queue_row[queue_rd] == row_ahead[k];
    end

    column_sum = {1'b0, rd_ofs[COL_W-1:0]} + (COL_W + 1)'(count);
    step_taken = {1'b0, column_sum[COL_W]};
    step_taken_done = step_taken + 2'(column_sum[COL_W-1:0] != '0);
    step_done = 2'(rd_ofs[COL_W-1:0] != '0);
    case ({
      take, done
    })
      2'b11:   row_step = step_taken_done;
      2'b10:   row_step = step_taken;
      2'b01:   row_step = step_done;
      default: row_step = '0;
    endcase

    rd_ofs_next = done ? '0 : take ? rd_ofs + OFS_W'(count) : rd_ofs;
    rd_row_next = row_step[1] ? row_ahead[2] : row_step[0] ? row_ahead[1] : row_ahead[0];
    pop_queue = queue_count != '0 &&
        !(row_step[1] ? queue_head_at[2] : row_step[0] ? queue_head_at[1] : queue_head_at[0]);
  end

  // rows pass through a write register, which takes the RAM port in the next cycle
  logic write_now;
  logic [COLS-1:0][7:0] write_data;
  logic [ROW_W-1:0] fetch_base;
  logic queue_room;
  logic fetch_now;
  logic write_through;
  logic ram_en;
  logic [ROW_W-1:0] ram_addr;
  row_bits_t ram_rdata[BANKS];

  always_comb begin
    write_now = row_complete || row_final || flush_pending;
    write_data = (row_complete || row_final) ? row_data : write_buf;
    fetch_base = (queue_count == '0 && !inflight && !read_held) ? rd_row : fetch_row;
    queue_room = 32'(queue_count) + 32'(inflight) + 32'(read_held) < QUEUE_ROWS;
    fetch_now = !write_held && queue_room && (fetch_base != write_row);

    // a row still in flight would land after the written one, so the written row then waits
    // for its own read
    write_through = write_now && queue_room && !inflight && (fetch_base == write_row);
    ram_en = write_held || fetch_now;
    ram_addr = write_held ? write_held_row : fetch_base;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dzh_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(COLS * 8)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en && ram_addr[ROW_W-1-:BANK_W] == BANK_W'(b)),
        .we   (write_held),
        .addr (ram_addr[BANK_AW-1:0]),
        .wdata(row_bits_t'(write_held_data)),
        .rdata(ram_rdata[b])
    );
  end

  // The queue is a ring, so a pop moves only its read pointer. Its rows are written from the
  // read register and the write register alone, which keeps the late take of the walker away
  // from the row flops.
  logic [ QUEUE_W-1:0] queue_count_kept;
  logic [ QUEUE_W-1:0] queue_count_next;
  logic [QUEUE_PW-1:0] queue_through;

  assign queue_count_kept = queue_count + QUEUE_W'(read_held) + QUEUE_W'(write_through);
  assign queue_count_next = pop_queue ? queue_count_kept - 1'b1 : queue_count_kept;
  assign queue_through = queue_wr + QUEUE_PW'(read_held);

  // write side state
  always_ff @(posedge clk) begin
    if (rst) begin
      write_row <= '0;
      in_end <= '0;
      in_room <= OFS_W'(MAX_PAYLOAD);
      in_active <= 1'b0;
      flush_pending <= 1'b0;
      write_held <= 1'b0;
    end else begin
      if (payload.valid && payload.first) begin
        in_active <= accept_new && !beat_ends;
      end else if (beat_ends) begin
        in_active <= 1'b0;
      end
      if (beat_in_packet && !beat_overflow) begin
        in_end <= in_new_end[OFS_W-1:0];
        in_room <= in_room_base - OFS_W'(in_bytes);
      end
      if (row_complete && row_final) begin
        flush_pending <= 1'b1;
      end else if (flush_pending && !row_complete && !row_final) begin
        flush_pending <= 1'b0;
      end
      if (write_now) begin
        write_row <= write_row + 1'b1;
      end
      write_held <= write_now;
    end
  end

  always_ff @(posedge clk) begin
    write_held_row  <= write_row;
    write_held_data <= write_data;
    if (beat_in_packet && !beat_overflow) begin
      for (int c = 0; c < COLS; c++) begin
        if (row_complete) begin
          if (in_keep[c] && c < int'(in_col)) begin
            write_buf[c] <= in_data[c];
          end
        end else begin
          write_buf[c] <= row_data[c];
        end
      end
    end
  end

  // packet records
  logic record_write;
  logic [ROW_W:0] end_rows;
  logic [ROW_W:0] done_rows;
  logic [ROW_W:0] ended_rows_kept;
  logic [REC_W:0] record_count_kept;

  always_comb begin
    logic [OFS_W-1:0] end_len;

    // the newest record moves to the RAM when the next packet is admitted
    record_write = accept_new &&
        (done ? record_count > (REC_W + 1)'(1) : record_count != '0);
    record_ram_wdata = in_rec;
    record_ram_wdata.packet = in_seen;
    record_fetch_base = (rq_valid == '0 && !record_inflight) ? record_rd : record_fetch;
    record_fetch_now = !record_write && (32'(rq_valid[0]) + 32'(rq_valid[1]) +
                                         32'(record_inflight) < 2) &&
        record_count > (REC_W + 1)'(1) && record_fetch_base != in_record;
    record_ram_we = record_write;
    record_ram_addr = record_write ? in_record : record_fetch_base;

    end_len = beat_overflow ? in_base : in_new_end[OFS_W-1:0];
    end_rows = (ROW_W + 1)'((OFS_W + 1)'(end_len) + (OFS_W + 1)'(COLS - 1) >> COL_W);
    done_rows = (ROW_W + 1)'((OFS_W + 1)'(head_len) + (OFS_W + 1)'(COLS - 1) >> COL_W);
    ended_rows_kept = ended_rows + (beat_ends ? end_rows : '0);
    record_count_kept = record_count + (REC_W + 1)'(accept_new);
  end

  dzh_ram_sp #(
      .DEPTH(PKT_RECORDS),
      .WIDTH($bits(record_t))
  ) u_record_ram (
      .clk  (clk),
      .en   (record_write || record_fetch_now),
      .we   (record_ram_we),
      .addr (record_ram_addr),
      .wdata(record_ram_wdata),
      .rdata(record_ram_rdata)
  );

  // record queue with the same order rules as the row queue
  logic record_through;
  logic [1:0] rq_valid_next;
  logic [REC_W-1:0] rq_index_next[2];
  record_t rq_data_next[2];
  record_t record_read_seen;
  record_t record_write_seen;
  logic [1:0] through_case;
  logic [1:0] rq_valid_case[2];
  logic [REC_W-1:0] rq_index_case[2][2];
  record_t rq_data_case[2][2];

  function automatic record_t with_verdict(record_t record);
    record_t result;
    result = record;
    result.packet = packet_seen(record.packet);
    return result;
  endfunction

  // Settle events for records in the RAM. A record written with a waiting verdict takes a slot
  // that keeps its frame id, and the slot takes the settle event that covers it. Settled slots
  // drain one per cycle into a flag per record, which the record takes when it is read back.
  logic slot_take;
  logic read_waiting;
  logic read_good;
  record_t record_read_settled;

  assign slot_take = record_write && record_ram_wdata.packet.verdict_waiting;

  dzh_feed_settle u_settle (
      .clk         (clk),
      .rst         (rst),
      .settle      (settle),
      .take        (slot_take),
      .take_index  (in_record),
      .take_port   (record_ram_wdata.packet.port),
      .take_frame  (record_ram_wdata.packet.frame_id),
      .read_index  (record_inflight_index),
      .read_waiting(read_waiting),
      .read_good   (read_good)
  );

  always_comb begin
    record_read_settled = record_ram_rdata;
    if (record_ram_rdata.packet.verdict_waiting) begin
      record_read_settled.packet.verdict_waiting = read_waiting;
      record_read_settled.packet.verdict_valid = !read_waiting;
      record_read_settled.packet.verdict_good = read_good;
    end
  end

  // A verdict that comes after the next packet has started still reaches a queued record. The
  // head reads these records, so they are kept apart from the logic that takes done.
  assign in_seen = packet_seen(in_rec.packet);
  assign rq_data_seen[0] = with_verdict(rq_data[0]);
  assign rq_data_seen[1] = with_verdict(rq_data[1]);

  always_comb begin
    record_read_seen = with_verdict(record_read_settled);
    record_write_seen = record_ram_wdata;

    // Done comes late, so the next queue is built for both of its values and done selects one.
    for (int d = 0; d < 2; d++) begin
      logic       write;
      logic       pop;
      logic [1:0] kept;
      write = accept_new && (record_count > (REC_W + 1)'(d));
      pop = rq_valid[0] && rq_index[0] != record_rd + REC_W'(d);
      through_case[d] = write && !record_inflight && record_fetch_base == in_record &&
          (32'(rq_valid[0]) + 32'(rq_valid[1]) - 32'(pop) < 2);
      kept = pop ? {1'b0, rq_valid[1]} : rq_valid;
      rq_index_case[d][0] = pop ? rq_index[1] : rq_index[0];
      rq_data_case[d][0] = pop ? rq_data_seen[1] : rq_data_seen[0];
      rq_index_case[d][1] = rq_index[1];
      rq_data_case[d][1] = rq_data_seen[1];
      rq_valid_case[d] = kept;
      if (record_inflight) begin
        rq_valid_case[d][kept[0]] = 1'b1;
        rq_index_case[d][kept[0]] = record_inflight_index;
        rq_data_case[d][kept[0]] = record_read_seen;
      end
      if (through_case[d]) begin
        rq_valid_case[d][kept[0]||record_inflight] = 1'b1;
        rq_index_case[d][kept[0]||record_inflight] = in_record;
        rq_data_case[d][kept[0]||record_inflight] = record_write_seen;
      end
    end

    record_through = done ? through_case[1] : through_case[0];
    rq_valid_next = done ? rq_valid_case[1] : rq_valid_case[0];
    rq_index_next = done ? rq_index_case[1] : rq_index_case[0];
    rq_data_next = done ? rq_data_case[1] : rq_data_case[0];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      record_wr <= '0;
      record_rd <= '0;
      record_count <= '0;
      in_record <= '0;
      ended_rows <= '0;
      rq_valid <= '0;
      record_inflight <= 1'b0;
      record_fetch <= '0;
    end else begin
      record_count <= done ? record_count_kept - 1'b1 : record_count_kept;
      ended_rows <= done ? ended_rows_kept - done_rows : ended_rows_kept;
      if (done) begin
        record_rd <= record_rd + 1'b1;
      end
      if (accept_new) begin
        record_wr <= record_wr + 1'b1;
        in_record <= record_wr;
      end
      rq_valid <= rq_valid_next;
      record_inflight <= record_fetch_now;
      if (record_fetch_now) begin
        record_fetch <= record_fetch_base + 1'b1;
      end else if (record_through) begin
        record_fetch <= in_record + 1'b1;
      end else begin
        record_fetch <= record_fetch_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    rq_index <= rq_index_next;
    rq_data <= rq_data_next;
    if (record_fetch_now) begin
      record_inflight_index <= record_fetch_base;
    end
    // the verdict or settle of the packet's own frame can come with its first beat
    if (accept_new) begin
      in_rec.packet <= incoming_seen;
      in_rec.cut <= 1'b0;
    end else begin
      in_rec.packet <= in_seen;
    end
    if (beat_in_packet) begin
      in_rec.len <= beat_overflow ? in_base : in_new_end[OFS_W-1:0];
      if (beat_overflow) begin
        in_rec.packet.overflow <= 1'b1;
      end
      if (beat_ends) begin
        in_rec.cut <= payload.cut || beat_overflow;
      end
    end
  end

  // read side state
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_ofs <= '0;
      rd_row <= '0;
      fetch_row <= '0;
      inflight <= 1'b0;
      read_held <= 1'b0;
      queue_count <= '0;
      queue_rd <= '0;
      queue_wr <= '0;
    end else begin
      rd_ofs <= rd_ofs_next;
      rd_row <= rd_row_next;
      inflight <= fetch_now;
      read_held <= inflight;
      if (fetch_now) begin
        fetch_row <= fetch_base + 1'b1;
      end else if (write_through) begin
        fetch_row <= write_row + 1'b1;
      end else begin
        fetch_row <= fetch_base;
      end
      queue_count <= queue_count_next;
      queue_rd <= queue_rd + QUEUE_PW'(pop_queue);
      queue_wr <= queue_wr + QUEUE_PW'(read_held) + QUEUE_PW'(write_through);
    end
  end

  always_ff @(posedge clk) begin
    if (read_held) begin
      queue_row[queue_wr]  <= read_held_row;
      queue_data[queue_wr] <= read_held_data;
    end
    if (write_through) begin
      queue_row[queue_through]  <= write_row;
      queue_data[queue_through] <= write_data;
    end
    if (fetch_now) begin
      inflight_row <= fetch_base;
    end
    read_held_row  <= inflight_row;
    read_held_data <= row_t'(ram_rdata[inflight_row[ROW_W-1-:BANK_W]]);
  end

endmodule
