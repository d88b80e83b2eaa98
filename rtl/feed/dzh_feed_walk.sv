module dzh_feed_walk
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
#(
    parameter int VENUE = 0
) (
    input  logic                            clk,
    input  logic                            rst,
    input  dzh_feed_entry_t                 entry,
    input  logic                            entry_valid,
    output logic                            pop,
    output logic                            active,
    input  logic                            stall,
    output logic            [   TYPE_W-1:0] lookup_type,
    input  dzh_msg_type_t                   type_entry,
    input  dzh_field_desc_t [NUM_SLOTS-1:0] desc,
    /* verilator lint_off UNUSEDSIGNAL */  // reason and length are not needed here
    input  dzh_verdict_t                    verdict           [2],
    /* verilator lint_on UNUSEDSIGNAL */
    input  dzh_settle_t                     settle            [2],
    input  logic                            expected_load,
    input  logic            [    SEQ_W-1:0] expected_value,
    output logic            [    SEQ_W-1:0] expected,
    output dzh_feed_walk_t                  walk,
    output dzh_feed_event_t                 gap_event,
    output dzh_feed_event_t                 malformed_event,
    output dzh_feed_event_t                 tainted_event,
    output dzh_feed_event_t                 late_tainted_event[2],
    output logic                            count_malformed,
    output logic                            count_unknown,
    output logic                            count_message,
    output logic                            count_packet
);

  typedef enum logic [1:0] {
    PACKET_IDLE,
    PACKET_RUN,
    PACKET_SKIP
  } packet_state_e;

  packet_state_e state;

  // packet in progress
  logic [POS_W-1:0] next_start;
  logic [IDX_W-1:0] msg_index;
  logic [IDX_W-1:0] msg_count;
  logic [IDX_W-1:0] skip_count;
  logic [IDX_W-1:0] shown_count;
  logic [SEQ_W-1:0] packet_seq;
  logic [SEQ_W-1:0] seq_next;
  logic [SEQ_W-1:0] packet_end_seq;
  logic [SEQ_W-1:0] first_shown;
  logic packet_accepted;

  // open message
  logic open_active;
  logic open_shown;
  logic [IDX_W-1:0] open_index;
  logic [POS_W-1:0] open_end;
  logic [NUM_SLOTS-1:0] open_field_en;
  logic [POS_W-1:0] open_field_end[NUM_SLOTS];
  dzh_feed_slot_t open_slot;

  // rest of a beat that holds a second start
  logic resume;
  logic [POS_W-1:0] resume_at;

  logic [SEQ_W-1:0] expected_q;
  logic [MSG_TAG_W-1:0] tag;

  // Verdicts still owed for decoded packets, in slots per line. A waiting verdict keeps its
  // slot until the settle event, and a bad verdict or a cancel frees it with a tainted event.
  localparam int OWED_W = $clog2(SETTLE_SLOTS);

  logic [1:0][SETTLE_SLOTS-1:0] owed_valid;
  logic [1:0][SETTLE_SLOTS-1:0] owed_waiting;
  logic [1:0][SETTLE_SLOTS-1:0] owed_bad;
  logic [FRAME_ID_W-1:0] owed_frame[2][SETTLE_SLOTS];
  logic [SEQ_W-1:0] owed_first[2][SETTLE_SLOTS];
  logic [IDX_W-1:0] owed_count[2][SETTLE_SLOTS];

  assign expected = expected_q;

  // queue head, with a verdict that arrives in this cycle
  dzh_feed_entry_t head;
  logic owed_line;

  // line A sits on the even port and line B on the odd one
  assign owed_line = entry.packet.port[0];

  always_comb begin
    head = entry;
    head.packet = packet_verdict(entry.packet, verdict[owed_line], settle[owed_line]);
  end

  logic [COLS-1:0][7:0] view;
  logic [POS_W-1:0] lo;
  logic [POS_W-1:0] beat_end;
  logic go;

  assign view = head.view;
  assign lo = resume ? resume_at : head.lo;
  assign beat_end = head.hi;
  assign go = entry_valid && !stall;

  // header
  logic [SEQ_W-1:0] header_seq;
  logic [IDX_W-1:0] header_count;
  logic [SEQ_W-1:0] header_end;
  logic header_cover;
  logic header_gap;
  logic header_accept;
  logic [SEQ_W-1:0] gap_size;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      header_seq[8*(7-b)+:8] = view[b];
    end
    header_count = {view[8], view[9]};
    header_end = header_seq + SEQ_W'(header_count);
    header_accept = state == PACKET_IDLE && go;
    header_gap = head.gap;
    header_cover = !head.gap;
    gap_size = header_seq - expected_q;
  end

  // message walk
  logic run;
  logic [POS_W-1:0] walk_start;
  logic [IDX_W-1:0] walk_index;
  logic [IDX_W-1:0] walk_count;
  logic [IDX_W-1:0] walk_skip;
  logic [SEQ_W-1:0] walk_seq;
  logic [SEQ_W-1:0] walk_packet_seq;
  logic [IDX_W-1:0] walk_shown;
  logic [SEQ_W-1:0] walk_first_shown;

  logic [15:0] msg_len;
  logic [7:0] type_byte;
  logic known;
  logic malformed_start;
  logic show_new;
  logic start_possible;
  logic split;
  logic starting;
  logic more;
  logic [POS_W-1:0] resume_next;
  logic [POS_W-1:0] second_start;
  logic [8:0] new_field_last[NUM_SLOTS];
  logic signed [POS_W+1:0] open_rel[NUM_SLOTS];
  logic signed [POS_W+1:0] open_end_rel;
  logic [NUM_SLOTS-1:0] new_field_en;
  logic [POS_W-1:0] new_field_end[NUM_SLOTS];
  dzh_feed_field_t [NUM_SLOTS-1:0] new_field;
  logic [NUM_SLOTS-1:0] land_old;
  logic [NUM_SLOTS-1:0] land_new;
  logic last_old;
  logic last_new;
  logic at_end;
  logic end_bad_new;
  logic end_bad_old;
  logic missing;
  logic any_malformed;
  logic jump_expected;
  logic [1:0] bad_pick;
  logic [IDX_W-1:0] index_after;

  // open message positions against the beat, from registers and the beat start only
  always_comb begin
    for (int j = 0; j < NUM_SLOTS; j++) begin
      open_rel[j] = $signed({2'b00, open_field_end[j]}) - $signed({2'b00, lo});
    end
    open_end_rel = $signed({2'b00, open_end}) - $signed({2'b00, lo});
  end

  logic idle;
  assign idle = state == PACKET_IDLE;

  // message header
  always_comb begin
    run = go && state != PACKET_SKIP;
    walk_start = idle ? POS_W'(HEADER_BYTES) : next_start;
    msg_len = {view[walk_start[COL_W-1:0]], view[COL_W'(walk_start[COL_W-1:0]+1)]};
    type_byte = view[COL_W'(walk_start[COL_W-1:0]+2)];
    lookup_type = type_byte[TYPE_W-1:0];
  end

  always_comb begin
    logic beyond;
    logic signed [POS_W+1:0] beat_rel;
    logic signed [POS_W+1:0] count_rel;
    logic signed [POS_W+1:0] length_rel;
    logic key_new;
    logic key_old;

    walk_index = idle ? '0 : msg_index;
    walk_count = idle ? header_count : msg_count;
    walk_skip = idle ? (header_cover ? expected_q[IDX_W-1:0] - header_seq[IDX_W-1:0] : '0) :
        skip_count;
    walk_seq = idle ? header_seq : seq_next;
    walk_packet_seq = idle ? header_seq : packet_seq;
    walk_shown = idle ? '0 : shown_count;
    walk_first_shown = idle ? header_seq + SEQ_W'(walk_skip) : first_shown;

    known = type_byte[7:TYPE_W] == '0 && type_entry.enable;

    beyond = 1'b0;
    for (int d = 0; d < NUM_SLOTS; d++) begin
      if (desc[d].enable && 16'(desc[d].last) >= msg_len) begin
        beyond = 1'b1;
      end
    end
    malformed_start = msg_len < 16'd3 || (known && beyond);
    show_new = walk_index >= walk_skip;

    // field slots, the lower descriptor wins a slot
    new_field_en = '0;
    new_field = '0;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      new_field_last[j] = '0;
      for (int d = NUM_SLOTS - 1; d >= 0; d--) begin
        if (desc[d].enable && desc[d].slot == SLOT_W'(j)) begin
          new_field_en[j] = 1'b1;
          new_field_last[j] = desc[d].last;
          new_field[j].width = desc[d].width;
          new_field[j].little = desc[d].little;
          new_field[j].signed_value = desc[d].signed_value;
        end
      end
      new_field_end[j] = walk_start + POS_W'(new_field_last[j]);
      new_field[j].column = walk_start[COL_W-1:0] + new_field_last[j][COL_W-1:0];
    end
    if (!known || malformed_start || !show_new) begin
      new_field_en = '0;
    end

    beat_rel = $signed({2'b00, beat_end}) - $signed({2'b00, walk_start});
    count_rel = $signed({2'b00, beat_end}) - $signed({2'b00, lo});
    length_rel = $signed({3'b000, msg_len});

    // one start per cycle
    start_possible = run && head.any && walk_index < walk_count && beat_rel > 2;
    second_start = walk_start + POS_W'(msg_len);
    split = walk_index + 1'b1 < walk_count && !malformed_start && length_rel + 2 < beat_rel;

    // One key per cycle. The open message ends before the new one starts, so once a start is
    // possible every open field lies before the new type byte.
    key_new = new_field_en[0] && (split || $signed({10'd0, new_field_last[0]}) < beat_rel);
    key_old = open_active && open_field_en[0] && open_rel[0] >= 0;
    starting = start_possible && !(key_new && key_old);

    // the rest of the beat from the next type byte waits a cycle
    more = start_possible && (!starting || split);
    resume_next = starting ? second_start + POS_W'(2) : walk_start + POS_W'(2);

    for (int j = 0; j < NUM_SLOTS; j++) begin
      land_old[j] = run && open_active && open_field_en[j] && open_rel[j] >= 0 &&
          (start_possible || open_rel[j] < count_rel);
      land_new[j] = starting && new_field_en[j] &&
          (split || $signed({10'd0, new_field_last[j]}) < beat_rel);
      new_field[j].land = land_new[j];
    end
    last_old = run && open_active && (start_possible || open_end_rel < count_rel);
    last_new = starting && (malformed_start || split || length_rel <= beat_rel);

    // end of payload
    at_end = run && head.eop && !more;
    index_after = walk_index + IDX_W'(starting);
    end_bad_new = at_end && starting && !last_new;
    end_bad_old = at_end && open_active && !last_old;
    missing = at_end && !end_bad_new && !end_bad_old && !(starting && malformed_start) &&
        index_after < walk_count;

    // a cut frame leaves its unread messages to the other line, so only a fault in the bytes
    // that did arrive is reported
    any_malformed = (starting && malformed_start) ||
        (!head.cut && (end_bad_new || end_bad_old || missing));
    jump_expected = (at_end && !head.cut) || (starting && malformed_start);
    bad_pick = end_bad_old ? 2'd2 : (missing && starting) ? 2'd1 : 2'd0;
  end

  // The malformed range is worked out for each message the fault can lie in, and the walk
  // result only picks one, which keeps the sequence adders off the template lookup path.
  logic [2:0][IDX_W-1:0] bad_candidate;
  logic [2:0][SEQ_W-1:0] bad_first;
  logic [2:0][IDX_W-1:0] bad_count;
  logic [2:0] bad_inside;

  always_comb begin
    bad_candidate[0] = walk_index;
    bad_candidate[1] = walk_index + 1'b1;
    bad_candidate[2] = open_index;
    for (int k = 0; k < 3; k++) begin
      logic [IDX_W-1:0] from;
      from = (bad_candidate[k] > walk_skip) ? bad_candidate[k] : walk_skip;
      bad_first[k] = walk_packet_seq + SEQ_W'(from);
      bad_count[k] = walk_count - from;
      bad_inside[k] = from < walk_count;
    end
  end

  // queue and counters
  logic packet_done;
  logic count_malformed_next;
  logic count_unknown_next;
  logic count_message_next;
  logic count_packet_next;

  always_comb begin
    pop = go && !more;
    packet_done = at_end || (state == PACKET_SKIP && go && head.eop);
    count_packet_next = header_accept;
    count_malformed_next = any_malformed;
    count_message_next = starting && show_new;
    count_unknown_next = starting && show_new && !known;
  end

  assign active = !idle;

  // events
  dzh_feed_event_t gap_next;
  dzh_feed_event_t malformed_next;
  dzh_feed_event_t tainted_next;
  dzh_feed_event_t late_tainted_next[2];
  logic [IDX_W-1:0] shown_after;
  logic owe_verdict;
  logic owe_new;
  logic [1:0][SETTLE_SLOTS-1:0] owed_final;
  logic [1:0][SETTLE_SLOTS-1:0] owed_now_bad;
  logic [1:0][SETTLE_SLOTS-1:0] owed_now_waiting;
  logic [1:0] owed_send;
  logic [OWED_W-1:0] owed_sent[2];
  logic [1:0] owed_full;
  logic [OWED_W-1:0] owed_free[2];

  // One tainted range of a line leaves in a cycle, from the lowest slot. Without waiting
  // verdicts a line owes one packet at most, so its event leaves in the cycle of the verdict.
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      owed_send[x] = 1'b0;
      owed_sent[x] = '0;
      owed_free[x] = '0;
      owed_full[x] = &owed_valid[x];
      for (int k = SETTLE_SLOTS - 1; k >= 0; k--) begin
        logic verdict_hit;
        logic settle_hit;
        verdict_hit = owed_valid[x][k] && !owed_waiting[x][k] && !owed_bad[x][k] &&
            verdict[x].valid && verdict[x].frame_id == owed_frame[x][k];
        settle_hit = owed_valid[x][k] && owed_waiting[x][k] &&
            settle_covers(settle[x], PORT_W'(2 * VENUE + x), owed_frame[x][k]);
        owed_now_waiting[x][k] = verdict_hit && verdict[x].good && verdict[x].waiting;
        owed_now_bad[x][k] = (verdict_hit && !verdict[x].good) || (settle_hit && settle[x].cancel);
        owed_final[x][k] = (verdict_hit && !owed_now_waiting[x][k]) || settle_hit;
        if (owed_bad[x][k] || owed_now_bad[x][k]) begin
          owed_send[x] = 1'b1;
          owed_sent[x] = OWED_W'(k);
        end
        if (!owed_valid[x][k]) begin
          owed_free[x] = OWED_W'(k);
        end
      end
    end
  end

  always_comb begin
    shown_after = walk_shown + IDX_W'(starting && show_new);
    owe_verdict = (at_end || (state == PACKET_SKIP && go && head.eop && packet_accepted)) &&
        shown_after != '0;
    owe_new = owe_verdict && !head.packet.verdict_valid;

    gap_next = '0;
    gap_next.valid = header_accept && header_gap;
    gap_next.kind = FEV_GAP;
    gap_next.venue = VENUE_W'(VENUE);
    gap_next.first_seq = expected_q;
    gap_next.count = (gap_size[SEQ_W-1:32] != '0) ? '1 : gap_size[31:0];

    malformed_next = '0;
    malformed_next.valid = run && any_malformed && bad_inside[bad_pick];
    malformed_next.kind = FEV_MALFORMED;
    malformed_next.venue = VENUE_W'(VENUE);
    malformed_next.first_seq = bad_first[bad_pick];
    malformed_next.count = 32'(bad_count[bad_pick]);

    tainted_next = '0;
    tainted_next.valid = owe_verdict && head.packet.verdict_valid && !head.packet.verdict_good;
    tainted_next.kind = FEV_TAINTED;
    tainted_next.venue = VENUE_W'(VENUE);
    tainted_next.first_seq = walk_first_shown;
    tainted_next.count = 32'(shown_after);

    for (int x = 0; x < 2; x++) begin
      late_tainted_next[x] = '0;
      late_tainted_next[x].valid = owed_send[x];
      late_tainted_next[x].kind = FEV_TAINTED;
      late_tainted_next[x].venue = VENUE_W'(VENUE);
      late_tainted_next[x].first_seq = owed_first[x][owed_sent[x]];
      late_tainted_next[x].count = 32'(owed_count[x][owed_sent[x]]);
    end
  end

  // Events and counter steps leave the walker registered, which keeps the event queue and the
  // counter adders of dzh_feed off the walk path.
  always_ff @(posedge clk) begin
    if (rst) begin
      gap_event <= '0;
      malformed_event <= '0;
      tainted_event <= '0;
      late_tainted_event[0] <= '0;
      late_tainted_event[1] <= '0;
      count_malformed <= 1'b0;
      count_unknown <= 1'b0;
      count_message <= 1'b0;
      count_packet <= 1'b0;
    end else begin
      gap_event <= gap_next;
      malformed_event <= malformed_next;
      tainted_event <= tainted_next;
      late_tainted_event <= late_tainted_next;
      count_malformed <= count_malformed_next;
      count_unknown <= count_unknown_next;
      count_message <= count_message_next;
      count_packet <= count_packet_next;
    end
  end

  // stage register towards extraction
  dzh_feed_walk_t walk_next;

  always_comb begin
    walk_next = '0;
    walk_next.view = view;

    walk_next.slot[0] = open_slot;
    walk_next.slot[0].valid = open_active && open_shown &&
        ((land_old != '0) || last_old || end_bad_old);
    walk_next.slot[0].start = 1'b0;
    walk_next.slot[0].last = last_old || end_bad_old;
    walk_next.slot[0].malformed = end_bad_old;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      walk_next.slot[0].field[j].land = land_old[j];
    end

    walk_next.slot[1].valid = starting && show_new;
    walk_next.slot[1].start = 1'b1;
    walk_next.slot[1].last = last_new || end_bad_new;
    walk_next.slot[1].known = known;
    walk_next.slot[1].malformed = malformed_start || end_bad_new;
    walk_next.slot[1].tag = tag;
    walk_next.slot[1].type_index = type_byte[TYPE_W-1:0];
    walk_next.slot[1].book_op = known ? type_entry.book_op : BOOK_OP_NONE;
    walk_next.slot[1].seq = walk_seq;
    walk_next.slot[1].port = head.packet.port;
    walk_next.slot[1].frame_id = head.packet.frame_id;
    walk_next.slot[1].vstate = head.vstate;
    walk_next.slot[1].rx_ts = head.packet.rx_ts;
    walk_next.slot[1].field = new_field;
  end

  always_ff @(posedge clk) begin
    walk.view <= walk_next.view;
    walk.slot <= walk_next.slot;
    if (rst) begin
      walk.slot[0].valid <= 1'b0;
      walk.slot[1].valid <= 1'b0;
    end
  end

  // walk state
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= PACKET_IDLE;
      open_active <= 1'b0;
      expected_q <= '0;
      tag <= '0;
      resume <= 1'b0;
      owed_valid <= '0;
      owed_waiting <= '0;
      owed_bad <= '0;
      packet_accepted <= 1'b0;
    end else begin
      case (state)
        PACKET_IDLE: begin
          if (header_accept) begin
            state <= at_end ? PACKET_IDLE : (starting && malformed_start) ? PACKET_SKIP : PACKET_RUN;
          end
        end
        PACKET_RUN: begin
          if (at_end) begin
            state <= PACKET_IDLE;
          end else if (starting && malformed_start) begin
            state <= PACKET_SKIP;
          end
        end
        PACKET_SKIP: begin
          if (go && head.eop) begin
            state <= PACKET_IDLE;
          end
        end
        default: state <= PACKET_IDLE;
      endcase

      if (run) begin
        if (starting) begin
          open_active <= !last_new && !at_end;
        end else if (last_old || at_end) begin
          open_active <= 1'b0;
        end
      end

      if (starting && show_new) begin
        tag <= tag + 1'b1;
      end

      if (go) begin
        resume <= more;
      end

      if (packet_done) begin
        packet_accepted <= 1'b0;
      end else if (header_accept) begin
        packet_accepted <= 1'b1;
      end

      if (expected_load) begin
        expected_q <= expected_value;
      end else if (jump_expected) begin
        expected_q <= header_accept ? header_end : packet_end_seq;
      end else if (starting && show_new) begin
        expected_q <= walk_seq + 1'b1;
      end else if (header_accept && header_gap) begin
        expected_q <= header_seq;
      end

      for (int x = 0; x < 2; x++) begin
        for (int k = 0; k < SETTLE_SLOTS; k++) begin
          if (owed_now_waiting[x][k]) begin
            owed_waiting[x][k] <= 1'b1;
          end
          if (owed_final[x][k]) begin
            owed_waiting[x][k] <= 1'b0;
            owed_bad[x][k] <= owed_now_bad[x][k];
            owed_valid[x][k] <= owed_now_bad[x][k];
          end
        end
        if (owed_send[x]) begin
          owed_valid[x][owed_sent[x]] <= 1'b0;
          owed_bad[x][owed_sent[x]]   <= 1'b0;
        end
      end
      if (owe_new && !owed_full[owed_line]) begin
        owed_valid[owed_line][owed_free[owed_line]] <= 1'b1;
        owed_waiting[owed_line][owed_free[owed_line]] <= head.packet.verdict_waiting;
        owed_bad[owed_line][owed_free[owed_line]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_accept) begin
      packet_seq <= header_seq;
      msg_count <= header_count;
      skip_count <= walk_skip;
      packet_end_seq <= header_end;
      first_shown <= walk_first_shown;
    end
    if (more) begin
      resume_at <= resume_next;
    end
    if (run) begin
      next_start <= starting ? second_start : walk_start;
      msg_index <= index_after;
      seq_next <= starting ? walk_seq + 1'b1 : walk_seq;
      shown_count <= shown_after;
    end
    if (starting) begin
      open_shown <= show_new;
      open_index <= walk_index;
      open_end <= second_start - 1'b1;
      open_field_en <= new_field_en;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        open_field_end[j] <= new_field_end[j];
      end
      open_slot <= walk_next.slot[1];
    end
    if (owe_new) begin
      owed_frame[owed_line][owed_free[owed_line]] <= head.packet.frame_id;
      owed_first[owed_line][owed_free[owed_line]] <= walk_first_shown;
      owed_count[owed_line][owed_free[owed_line]] <= shown_after;
    end
  end

endmodule
