package dzh_feed_pkg;
  import dzh_pkg::*;

  // line buffer geometry
  localparam int COLS = 32;
  localparam int COL_W = 5;
  localparam int BUF_ROWS = 1024;
  localparam int ROW_W = 10;
  localparam int BANKS = 4;
  localparam int BANK_ROWS = BUF_ROWS / BANKS;
  localparam int QUEUE_ROWS = 4;
  localparam int PKT_RECORDS = BUF_ROWS;
  localparam int REC_W = ROW_W;
  localparam int MAX_PAYLOAD = 1536;

  // a packet starts only with one spare row beyond its largest size, so the write row never
  // closes up on the read row
  localparam int RESERVE_ROWS = MAX_PAYLOAD / COLS + 1;

  // a waiting line counts as full while it still has room for the packet after a release
  localparam int FULL_ROWS = BUF_ROWS - 2 * RESERVE_ROWS;

  // message positions are wider than payload offsets because a message end may lie past the
  // payload
  localparam int POS_W = 17;
  localparam int TAKE_W = 6;
  localparam int IDX_W = 16;
  localparam int HEADER_BYTES = 12;
  localparam int EVQ_DEPTH = 8;
  localparam int BEAT_BYTES = 16;

  // packets of one line whose waiting verdict is not yet settled, in the record RAM and owed by
  // the decoder each
  localparam int SETTLE_SLOTS = 16;

  typedef logic [COLS-1:0][7:0] row_t;
  typedef logic [COLS*8-1:0] row_bits_t;

  typedef struct packed {
    logic              enable;
    logic              little;
    logic              signed_value;
    logic [1:0]        width;
    logic [SLOT_W-1:0] slot;
    logic [7:0]        offset;
    logic [8:0]        last;
  } dzh_field_desc_t;

  typedef struct packed {
    logic         enable;
    dzh_book_op_e book_op;
  } dzh_msg_type_t;

  // packet record at the head of a line
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [TS_W-1:0]       rx_ts;
    logic                  verdict_valid;
    logic                  verdict_good;
    logic                  verdict_waiting;
    logic                  overflow;
  } dzh_feed_packet_t;

  // bytes a line presents to the decoder, each in column offset mod 32
  typedef struct packed {
    logic                 valid;
    logic                 eop;
    logic                 cut;
    logic [OFS_W-1:0]     lo;
    logic [TAKE_W-1:0]    count;
    logic [COLS-1:0][7:0] data;
    dzh_feed_packet_t     packet;
  } dzh_feed_beat_t;

  // a taken beat waiting for the walk, with the bytes of earlier beats filled in
  typedef struct packed {
    logic                 gap;
    logic                 eop;
    logic                 cut;
    logic                 any;
    logic [POS_W-1:0]     lo;
    logic [POS_W-1:0]     hi;
    logic [COLS-1:0][7:0] view;
    dzh_feed_packet_t     packet;
    dzh_vstate_e          vstate;
  } dzh_feed_entry_t;

  typedef struct packed {
    logic             land;
    logic [COL_W-1:0] column;
    logic [1:0]       width;
    logic             little;
    logic             signed_value;
  } dzh_feed_field_t;

  // one message slot between the walk and extract stages
  typedef struct packed {
    logic                            valid;
    logic                            start;
    logic                            last;
    logic                            known;
    logic                            malformed;
    logic [MSG_TAG_W-1:0]            tag;
    logic [TYPE_W-1:0]               type_index;
    dzh_book_op_e                    book_op;
    logic [SEQ_W-1:0]                seq;
    logic [PORT_W-1:0]               port;
    logic [FRAME_ID_W-1:0]           frame_id;
    dzh_vstate_e                     vstate;
    logic [TS_W-1:0]                 rx_ts;
    dzh_feed_field_t [NUM_SLOTS-1:0] field;
  } dzh_feed_slot_t;

  typedef struct packed {
    logic [COLS-1:0][7:0]           view;
    dzh_feed_slot_t [MSG_SLOTS-1:0] slot;
  } dzh_feed_walk_t;

  // A waiting good verdict is no verdict yet and only marks the record for its settle event,
  // which makes it final. Reason and length are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dzh_feed_packet_t verdict_apply(dzh_feed_packet_t packet, logic verdict_hit,
                                                     dzh_verdict_t verdict, logic settle_hit,
                                                     dzh_settle_t settle);
    /* verilator lint_on UNUSEDSIGNAL */
    dzh_feed_packet_t result;
    result = packet;
    if (packet.verdict_waiting && settle_hit) begin
      result.verdict_waiting = 1'b0;
      result.verdict_valid   = 1'b1;
      result.verdict_good    = !settle.cancel;
    end
    if (verdict_hit) begin
      if (verdict.good && verdict.waiting) begin
        result.verdict_waiting = 1'b1;
      end else begin
        result.verdict_valid = 1'b1;
        result.verdict_good  = verdict.good;
      end
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic verdict_matches(dzh_verdict_t verdict, logic [PORT_W-1:0] port,
                                           logic [FRAME_ID_W-1:0] frame_id);
    /* verilator lint_on UNUSEDSIGNAL */
    return verdict.valid && verdict.port == port && verdict.frame_id == frame_id;
  endfunction

  // Frame id a is below b. The bits are merged in halves, so the compare builds as a tree of
  // gates and not as a carry chain.
  function automatic logic id_below(logic [FRAME_ID_W-1:0] a, logic [FRAME_ID_W-1:0] b);
    logic [FRAME_ID_W-1:0] below;
    logic [FRAME_ID_W-1:0] same;
    below = ~a & b;
    same  = ~(a ^ b);
    for (int span = 1; span < FRAME_ID_W; span = 2 * span) begin
      for (int i = 0; i + span < FRAME_ID_W; i = i + 2 * span) begin
        below[i] = below[i+span] || (same[i+span] && below[i]);
        same[i]  = same[i+span] && same[i];
      end
    end
    return below[0];
  endfunction

  // The same test as settle_covers, made of compares against the frame id that run beside each
  // other, because the frame id can come late. A range whose last id is below its first wraps
  // past zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic settle_within(dzh_settle_t settle, logic [PORT_W-1:0] port,
                                         logic [FRAME_ID_W-1:0] frame_id);
    /* verilator lint_on UNUSEDSIGNAL */
    logic from_first;
    logic to_last;
    logic wraps;
    from_first = !id_below(frame_id, settle.first_id);
    to_last = !id_below(settle.last_id, frame_id);
    wraps = id_below(settle.last_id, settle.first_id);
    return settle.valid && settle.port == port &&
        (wraps ? from_first || to_last : from_first && to_last);
  endfunction

  function automatic dzh_feed_packet_t packet_verdict(dzh_feed_packet_t packet,
                                                      dzh_verdict_t verdict, dzh_settle_t settle);
    logic verdict_hit;
    logic settle_hit;
    verdict_hit = verdict_matches(verdict, packet.port, packet.frame_id);
    settle_hit  = settle_covers(settle, packet.port, packet.frame_id);
    return verdict_apply(packet, verdict_hit, verdict, settle_hit, settle);
  endfunction

  // full adder of three bits of one weight, carry and sum
  function automatic logic [1:0] add_bits(logic a, logic b, logic c);
    return {(a & b) | (c & (a ^ b)), a ^ b ^ c};
  endfunction

  // The lanes of a beat are counted in a carry-save tree of full adders, which builds shallower
  // than a sum of the keep bits. The tree is laid out for 16 lanes.
  function automatic logic [COL_W:0] lane_count(logic [LANES-1:0] keep);
    logic [1:0] ones[5];
    logic [1:0] ones_left[2];
    logic [1:0] twos[2];
    logic [1:0] twos_left;
    logic [1:0] fours;
    for (int i = 0; i < 5; i++) begin
      ones[i] = add_bits(keep[3*i], keep[3*i+1], keep[3*i+2]);
    end
    ones_left[0] = add_bits(ones[0][0], ones[1][0], ones[2][0]);
    ones_left[1] = add_bits(ones[3][0], ones[4][0], keep[15]);
    twos[0] = add_bits(ones[0][1], ones[1][1], ones[2][1]);
    twos[1] = add_bits(ones[3][1], ones[4][1], ones_left[0][1]);
    twos_left = add_bits(twos[0][0], twos[1][0], ones_left[1][1]);
    fours = add_bits(twos[0][1], twos[1][1], twos_left[1]);
    return (COL_W + 1)'({fours, twos_left[0], 1'b0}) + (COL_W + 1)'(ones_left[0][0]) +
        (COL_W + 1)'(ones_left[1][0]);
  endfunction

  function automatic logic [3:0] width_bytes(logic [1:0] code);
    return 4'd1 << code;
  endfunction

endpackage
