module tb_feed_walk;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  `include "feed_bench.svh"

  localparam int SHORTEST = 16;

  // templates: type 1 fills a 16-byte message, type 2 needs 6 bytes, type 3 has no field
  desc_t desc[32][8];
  bit type_en[32];

  function automatic void set_templates();
    for (int t = 0; t < 32; t++) begin
      type_en[t] = 0;
      for (int d = 0; d < 8; d++) desc[t][d] = '{default: 0};
    end
    type_en[1] = 1;
    desc[1][0] = '{en: 1, little: 0, sgn: 0, width: 2'd2, slot: 3'd0, offset: 8'd3};
    desc[1][1] = '{en: 1, little: 1, sgn: 1, width: 2'd3, slot: 3'd1, offset: 8'd7};
    desc[1][2] = '{en: 1, little: 0, sgn: 1, width: 2'd0, slot: 3'd2, offset: 8'd15};
    desc[1][3] = '{en: 1, little: 0, sgn: 0, width: 2'd1, slot: 3'd3, offset: 8'd13};
    type_en[2] = 1;
    desc[2][0] = '{en: 1, little: 0, sgn: 0, width: 2'd1, slot: 3'd0, offset: 8'd3};
    desc[2][1] = '{en: 1, little: 0, sgn: 1, width: 2'd0, slot: 3'd1, offset: 8'd5};
    type_en[3] = 1;
  endfunction

  // reference decode of one message
  typedef struct {
    longint unsigned seq;
    int              type_byte;
    bit              known;
    bit [7:0]        mask;
    logic [63:0]     field[8];
    int              last_ofs[8];
    int              type_ofs;
    int              frame_id;
  } exp_msg_t;

  exp_msg_t expected_msgs[$];
  longint byte_cycle[int];

  function automatic void model_message(byte unsigned data[$], int start, longint unsigned seq,
                                        int frame_id);
    exp_msg_t m;
    int t;
    t = data[start+2];
    m.seq = seq;
    m.type_byte = t;
    m.known = t < 32 && type_en[t];
    m.mask = '0;
    m.type_ofs = start + 2;
    m.frame_id = frame_id;
    if (m.known) begin
      for (int d = 7; d >= 0; d--) begin
        if (desc[t][d].en) begin
          logic [63:0] value;
          int w;
          w = width_bytes(desc[t][d].width);
          value = '0;
          for (int i = 0; i < w; i++) begin
            int b;
            b = desc[t][d].little ? data[start+desc[t][d].offset+w-1-i] :
                data[start+desc[t][d].offset+i];
            value = (value << 8) | 64'(b);
          end
          if (desc[t][d].sgn && value[8*w-1] && w < 8) value = value | ({64{1'b1}} << (8 * w));
          m.mask[desc[t][d].slot] = 1;
          m.field[desc[t][d].slot] = value;
          m.last_ofs[desc[t][d].slot] = start + desc[t][d].offset + w - 1;
        end
      end
    end
    expected_msgs.push_back(m);
  endfunction

  // stimulus
  typedef struct {
    byte unsigned data[$];
    int frame_id;
  } packet_t;

  longint unsigned next_seq;
  int frame_counter = 1;

  function automatic void add_message(ref byte unsigned data[$], input int type_byte,
                                      input int length);
    data.push_back(8'(length >> 8));
    data.push_back(8'(length));
    data.push_back(8'(type_byte));
    for (int i = 3; i < length; i++) data.push_back(8'($urandom()));
  endfunction

  task automatic send(int count, bit short_messages, int beat_min, int beat_max, bit lane_random);
    byte unsigned data[$];
    int starts[$];
    int frame_id;
    int ofs;
    bit first;
    dzh_payload_beat_t beat;
    for (int i = 7; i >= 0; i--) data.push_back(next_seq[8*i+:8]);
    data.push_back(8'(count >> 8));
    data.push_back(8'(count));
    data.push_back(8'h00);
    data.push_back(8'h00);
    for (int n = 0; n < count; n++) begin
      starts.push_back(data.size());
      if (!short_messages) begin
        add_message(data, 1, SHORTEST);
      end else begin
        case ($urandom_range(
            0, 3
        ))
          0: add_message(data, 2, $urandom_range(6, 8));
          1: add_message(data, 3, $urandom_range(3, 5));
          2: add_message(data, 40, $urandom_range(3, 6));
          default: add_message(data, 2, 6);
        endcase
      end
    end
    frame_id = frame_counter;
    frame_counter++;
    foreach (starts[i]) model_message(data, starts[i], next_seq + longint'(i), frame_id);
    next_seq += longint'(count);

    ofs   = 0;
    first = 1;
    while (ofs < data.size()) begin
      int lane;
      int n;
      lane = lane_random ? $urandom_range(0, LANES - 1) : 0;
      n = $urandom_range(beat_min, beat_max);
      if (n > LANES - lane) n = LANES - lane;
      if (n > data.size() - ofs) n = data.size() - ofs;
      beat = '0;
      beat.valid = 1'b1;
      beat.first = first;
      beat.last = ofs + n == data.size();
      beat.port = PORT_W'(PORT_A);
      beat.frame_id = FRAME_ID_W'(frame_id);
      beat.pofs = OFS_W'(ofs - lane);
      for (int i = 0; i < n; i++) begin
        beat.keep[lane+i] = 1'b1;
        beat.data[lane+i] = data[ofs+i];
      end
      @(negedge clk);
      line_a.payload <= beat;
      for (int i = 0; i < n; i++) byte_cycle[(frame_id<<16)|(ofs+i)] = cycle;
      ofs += n;
      first = 0;
    end
    @(negedge clk);
    line_a.payload <= '0;
    repeat (2) @(negedge clk);
    line_a.verdict <= '{
        valid: 1'b1,
        good: 1'b1,
        reason: VERDICT_GOOD,
        port: PORT_W'(PORT_A),
        frame_id: FRAME_ID_W'(frame_id),
        default: '0
    };
    @(negedge clk);
    line_a.verdict <= '0;
  endtask

  // monitor
  bit open_valid = 0;
  exp_msg_t open_msg;
  bit [7:0] open_mask;
  bit fixed;
  longint last_start = -1;
  int start_gaps[int];
  int shown = 0;

  function automatic void check_field(int slot, logic [63:0] value);
    longint want;
    if (!open_msg.mask[slot]) begin
      fail($sformatf("seq %0d slot %0d shown but not in the template", open_msg.seq, slot));
      return;
    end
    if (open_mask[slot]) fail($sformatf("seq %0d slot %0d shown twice", open_msg.seq, slot));
    open_mask[slot] = 1;
    if (value !== open_msg.field[slot])
      fail($sformatf(
           "seq %0d slot %0d value %h, expected %h", open_msg.seq, slot, value, open_msg.field[slot]
           ));
    want = byte_cycle[(open_msg.frame_id<<16)|((open_msg.last_ofs[slot] > open_msg.type_ofs) ?
                      open_msg.last_ofs[slot] : open_msg.type_ofs)] + LATENCY;
    if (cycle < want || (fixed && cycle != want))
      fail($sformatf(
           "seq %0d slot %0d shown in cycle %0d, last byte gives %0d",
           open_msg.seq,
           slot,
           cycle,
           want
           ));
  endfunction

  task automatic close_message();
    if (open_mask != open_msg.mask)
      fail($sformatf("seq %0d fields %b, expected %b", open_msg.seq, open_mask, open_msg.mask));
    open_valid = 0;
    shown++;
  endtask

  always @(negedge clk) begin
    if (!rst) begin
      if (msg.msg[0].valid) begin
        if (!open_valid) fail("slot 0 without an open message");
        for (int j = 0; j < 8; j++)
        if (msg.msg[0].field_valid[j]) check_field(j, msg.msg[0].field[j]);
        if (msg.msg[0].malformed) fail($sformatf("seq %0d malformed", open_msg.seq));
        if (msg.msg[0].last) close_message();
      end
      if (msg.msg[1].valid) begin
        longint want;
        if (open_valid) fail($sformatf("seq %0d still open at the next start", open_msg.seq));
        if (expected_msgs.size() == 0) begin
          fail($sformatf("unexpected message seq %0d", msg.msg[1].seq));
        end else begin
          open_msg   = expected_msgs.pop_front();
          open_mask  = '0;
          open_valid = 1;
          if (msg.msg[1].seq != open_msg.seq || msg.msg[1].known != open_msg.known ||
              msg.msg[1].type_index != 5'(open_msg.type_byte) || msg.msg[1].malformed)
            fail($sformatf(
                 "start seq %0d known %0d type %0d, expected seq %0d known %0d type %0d",
                 msg.msg[1].seq,
                 msg.msg[1].known,
                 msg.msg[1].type_index,
                 open_msg.seq,
                 open_msg.known,
                 open_msg.type_byte % 32
                 ));
          want = byte_cycle[(open_msg.frame_id<<16)|open_msg.type_ofs] + LATENCY;
          if (cycle < want || (fixed && cycle != want))
            fail($sformatf(
                 "seq %0d started in cycle %0d, type byte gives %0d", open_msg.seq, cycle, want));
          if (last_start >= 0) start_gaps[int'(cycle-last_start)]++;
          last_start = cycle;
          for (int j = 0; j < 8; j++)
          if (msg.msg[1].field_valid[j]) check_field(j, msg.msg[1].field[j]);
          if (msg.msg[1].last) close_message();
        end
      end
    end
  end

  // host access
  task automatic load_templates();
    logic [ 31:0] status;
    logic [255:0] rdata;
    for (int t = 0; t < 32; t++) begin
      tbl_access(1, TBL_MSG_TYPE, VENUE * 32 + t, 256'(type_en[t]), rdata);
      for (int d = 0; d < 8; d++) begin
        tbl_access(1, TBL_FIELD_DESC, VENUE * 256 + t * 8 + d, desc_word(desc[t][d]), rdata);
      end
    end
    csr_write(venue_addr(8'(VENUE), FEED_COMMIT), 32'h1);
    csr_read(venue_addr(8'(VENUE), FEED_STATUS), status);
    if (status[FEED_STATUS_COMMIT_PENDING_LSB]) fail("commit not made on an idle venue");
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (open_valid || expected_msgs.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  initial begin
    int seed;
    int packets;
    logic [31:0] value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("packets=%d", packets)) packets = 100;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;

    bench_quiet();
    line_a.payload = '0;
    line_a.verdict = '0;
    line_a.link = '{block_lock: 1, link_up: 1, default: 0};
    line_b.payload = '0;
    line_b.verdict = '0;
    line_b.link = '{block_lock: 1, link_up: 1, default: 0};
    msg.stall = 1'b0;

    repeat (5) @(negedge clk);
    rst = 0;
    set_templates();
    load_templates();
    next_seq = 64'h0000_0100_0000_0000;
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_LO), next_seq[31:0]);
    csr_write(venue_addr(8'(VENUE), FEED_EXPECTED_HI), next_seq[63:32]);
    csr_write(venue_addr(8'(VENUE), FEED_CTRL), 32'h1);

    // shortest messages in full beats, 25G beats and random beats and lanes, at a fixed delay
    fixed = 1;
    for (int p = 0; p < packets; p++) begin
      case (p % 3)
        0: send($urandom_range(1, 40), 0, LANES, LANES, 0);
        1: send($urandom_range(1, 40), 0, 9, 10, 0);
        default: send($urandom_range(1, 40), 0, 1, LANES, 1);
      endcase
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    drain();
    $display("shortest %0d-byte messages: %0d shown at a fixed %0d cycles", SHORTEST, shown,
             LATENCY);

    // back-to-back short messages
    fixed = 0;
    shown = 0;
    start_gaps.delete();
    last_start = -1;
    for (int p = 0; p < packets; p++) begin
      send($urandom_range(20, 60), 1, LANES, LANES, 0);
      drain();
      last_start = -1;
    end
    $display("short messages: %0d shown, %0d starts in consecutive cycles", shown,
             start_gaps.exists(1) ? start_gaps[1] : 0);

    csr_read(venue_addr(8'(VENUE), FEED_MALFORMED), value);
    if (value != 0) fail($sformatf("MALFORMED %0d", value));
    csr_read(venue_addr(8'(VENUE), FEED_EXPECTED_LO), value);
    if (value != next_seq[31:0]) fail($sformatf("EXPECTED_LO %h, sent up to %h", value, next_seq));
    if (expected_msgs.size() != 0)
      fail($sformatf("%0d messages never shown", expected_msgs.size()));

    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
