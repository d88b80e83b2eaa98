module tb_pcs_rx;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
  import dzh_fec_model_pkg::*;

  localparam int PORT = 1;
  localparam int BLOCK = 66;
  localparam real CORE_PERIOD = 3103.0303;
  localparam int RECOVER_WORDS = 2000;
  localparam int LOCK_WORDS = 3000;

  localparam logic [8:0] CH_IDLE = 9'h107;
  localparam logic [8:0] CH_START = 9'h1fb;
  localparam logic [8:0] CH_TERM = 9'h1fd;
  localparam logic [8:0] CH_ERROR = 9'h1fe;
  localparam logic [8:0] CH_SEQ = 9'h19c;

  class frame_c;
    byte unsigned data[$];
    longint bit_end[$];
    int block[$];
    int match = -1;
    realtime rx_time[$];
    bit error;
    bit cut;
  endclass

  typedef struct {
    logic [8:0] ch;
    int frame;
    int index;
  } char_t;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  // clocks and the unit
  logic                clk;
  logic                rst;
  logic                rx_clk;
  logic                rx_rst;
  logic [SERDES_W-1:0] rx_word;

  dzh_csr_if u_csr ();
  dzh_line_if u_line ();

  dzh_pcs_rx #(
      .PORT(PORT)
  ) dut (
      .rx_clk (rx_clk),
      .rx_rst (rx_rst),
      .rx_word(rx_word),
      .clk    (clk),
      .rst    (rst),
      .csr    (u_csr),
      .line   (u_line)
  );

  string test_name;
  int    ppm;
  longint unsigned rng;
  real   rx_period;
  int    errors;
  bit    tight;
  bit    rate_25g;
  int    W;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    if (!$value$plusargs("seed=%d", rng)) rng = 1;
    rng = rng * 64'h9e3779b97f4a7c15 + 1;
    rx_period = CORE_PERIOD / (1.0 + real'(ppm) * 1.0e-6);
    errors = 0;
    tight = $test$plusargs("tight");
    rate_25g = HAS_25G && $test$plusargs("rate25");
    W = rate_25g ? 80 : 32;
  end

  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2.0) clk = ~clk;
  end

  initial begin
    rx_clk = 1'b0;
    #(CORE_PERIOD * 0.37);
    forever #(rx_period / 2.0) rx_clk = ~rx_clk;
  end

  function automatic longint unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % longint'(high - low + 1));
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("%t ERROR %s", $realtime, message);
  endfunction

  // transmit side: characters, 64B/66B encoder, scrambler, serial bits
  char_t         chars              [$];
  longint        chars_pushed;
  longint        last_term_block;
  bit            serial             [$];
  longint        serial_index       [$];
  longint        bits_encoded;
  longint        bits_sent;
  logic   [57:0] scrambler;
  frame_c        expected           [$];
  span_t         impaired           [$];
  int            corrupt_left;
  int            corrupt_spacing;
  bit            corrupt_at         [longint];
  bit            corrupt_middle;
  longint        blocks_encoded;
  int            header_corruptions;
  int            ber_per_million;
  int            slip_request;
  int            slips_done;

  // RS-FEC line state
  bit                 fec_line;
  int                 fec_spacing;
  bit                 fec_bits         [$];
  longint             fec_next_index;
  longint             fec_sent;
  longint             fec_base;
  int                 fec_next_xblock;
  bit                 fec_marker_now;
  fec_xblock_t        fec_message      [FEC_XBLOCKS];
  fec_codeword_t      fec_pattern;
  int                 fec_block_slot;
  bit                 fec_start_block  [4];

  // frame bytes of the four blocks being transcoded
  int                 slot_frame       [$];
  int                 slot_index       [$];
  int                 slot_block       [$];
  int                 slot_bit         [$];

  // errors asked for by codeword number
  int                 error_count      [longint];
  int                 error_first      [longint];
  bit                 error_start      [longint];
  int                 marker_flips     [longint];

  // what the model decoder made of every codeword sent, and where markers and codewords ended
  longint             model_corrected;
  longint             model_symbols;
  longint             model_uncorrectable;
  longint             marker_end       [$];
  bit                 marker_bad       [$];
  longint             codeword_end     [$];
  longint             cw_first_bit     [longint];
  bit                 cw_model_bad     [longint];
  bit                 cw_model_marker  [longint];
  int                 ser_weight       [$];
  int                 start_errors;
  int                 marker_base;

  function automatic logic [6:0] code7(logic [8:0] ch);
    case (ch[7:0])
      8'h07:   return 7'h00;
      8'h06:   return 7'h06;
      default: return 7'h1e;
    endcase
  endfunction

  function automatic bit is_data(logic [8:0] ch);
    return !ch[8];
  endfunction

  function automatic void push_idle();
    chars.push_back('{ch: CH_IDLE, frame: -1, index: -1});
    chars_pushed++;
  endfunction

  function automatic void encode_block();
    char_t         c           [8];
    logic   [63:0] payload;
    logic   [ 7:0] block_type;
    bit            control;
    int            term;
    int            payload_byte[8];
    longint        start_bit;
    bit            marked;

    // idle fill is counted as pushed, so that lane_of_next stays true
    while (chars.size() < 8) push_idle();
    for (int i = 0; i < 8; i++) begin
      c[i] = chars.pop_front();
      payload_byte[i] = -1;
    end

    payload = '0;
    control = 1'b0;
    for (int i = 0; i < 8; i++) begin
      if (!is_data(c[i].ch)) control = 1'b1;
    end

    if (!control) begin
      for (int i = 0; i < 8; i++) begin
        payload[8*i+:8] = c[i].ch[7:0];
        payload_byte[i] = i;
      end
    end else begin
      term = -1;
      for (int i = 7; i >= 0; i--) begin
        if (c[i].ch == CH_TERM) term = i;
      end
      if (c[0].ch == CH_START) begin
        block_type = 8'h78;
        for (int i = 1; i < 8; i++) begin
          payload[8*i+:8] = c[i].ch[7:0];
          payload_byte[i] = i;
        end
      end else if (term >= 0) begin
        case (term)
          0: block_type = 8'h87;
          1: block_type = 8'h99;
          2: block_type = 8'haa;
          3: block_type = 8'hb4;
          4: block_type = 8'hcc;
          5: block_type = 8'hd2;
          6: block_type = 8'he1;
          default: block_type = 8'hff;
        endcase
        for (int i = 0; i < term; i++) begin
          payload[8*(i+1)+:8] = c[i].ch[7:0];
          payload_byte[i] = i + 1;
        end
        for (int i = term + 1; i < 8; i++) begin
          payload[8+8*term+(7-term)+7*(i-term-1)+:7] = code7(c[i].ch);
        end
      end else if (c[4].ch == CH_START) begin
        if (c[0].ch == CH_SEQ) begin
          block_type = 8'h66;
          for (int i = 1; i < 4; i++) payload[8*i+:8] = c[i].ch[7:0];
        end else begin
          block_type = 8'h33;
          for (int i = 0; i < 4; i++) payload[8+7*i+:7] = code7(c[i].ch);
        end
        for (int i = 5; i < 8; i++) begin
          payload[8*i+:8] = c[i].ch[7:0];
          payload_byte[i] = i;
        end
      end else if (c[0].ch == CH_SEQ && c[4].ch == CH_SEQ) begin
        block_type = 8'h55;
        for (int i = 1; i < 4; i++) payload[8*i+:8] = c[i].ch[7:0];
        for (int i = 5; i < 8; i++) payload[8*i+:8] = c[i].ch[7:0];
      end else if (c[0].ch == CH_SEQ) begin
        block_type = 8'h4b;
        for (int i = 1; i < 4; i++) payload[8*i+:8] = c[i].ch[7:0];
        for (int i = 4; i < 8; i++) payload[36+7*(i-4)+:7] = code7(c[i].ch);
      end else if (c[4].ch == CH_SEQ) begin
        block_type = 8'h2d;
        for (int i = 0; i < 4; i++) payload[8+7*i+:7] = code7(c[i].ch);
        for (int i = 5; i < 8; i++) payload[8*i+:8] = c[i].ch[7:0];
      end else begin
        block_type = 8'h1e;
        for (int i = 0; i < 8; i++) payload[8+7*i+:7] = code7(c[i].ch);
      end
      payload[7:0] = block_type;
    end

    // sync header, bit 0 first: 01 for data, 10 for control
    start_bit = bits_encoded;
    marked = corrupt_at.exists(blocks_encoded);
    if (marked || (corrupt_left > 0 && blocks_encoded % longint'(corrupt_spacing) == 0)) begin
      serial.push_back(control);
      serial.push_back(control);
      if (marked) corrupt_at.delete(blocks_encoded);
      else corrupt_left--;
      header_corruptions++;
      impaired.push_back('{first: start_bit, last: start_bit + 1});
    end else begin
      serial.push_back(control);
      serial.push_back(!control);
    end
    serial_index.push_back(bits_encoded);
    serial_index.push_back(bits_encoded + 1);
    bits_encoded += 2;

    for (int b = 0; b < 64; b++) begin
      logic out;
      out = payload[b] ^ scrambler[38] ^ scrambler[57];
      scrambler = {scrambler[56:0], out};
      serial.push_back(out);
      serial_index.push_back(bits_encoded);
      bits_encoded++;
    end

    for (int i = 0; i < 8; i++) begin
      if (c[i].frame >= 0 && payload_byte[i] >= 0) begin
        expected[c[i].frame].bit_end[c[i].index] = start_bit + 2 + 8 * payload_byte[i] + 7;
        if (fec_line) begin
          slot_frame.push_back(c[i].frame);
          slot_index.push_back(c[i].index);
          slot_block.push_back(fec_block_slot);
          slot_bit.push_back(8 * payload_byte[i] + 7);
        end
      end
    end
    if (fec_line && control && block_type == 8'h78) fec_start_block[fec_block_slot] = 1'b1;
    blocks_encoded++;
  endfunction

  // RS-FEC line: the blocks above, four at a time, as transcoded blocks and codewords. Message
  // bits go out as they are made and the parity follows once the codeword is complete, so the
  // character queue never runs dry inside a frame.

  function automatic fec_xblock_t fec_group();
    fec_block_t  blocks     [4];
    fec_xblock_t xblock;
    bit          valid;
    bit          all_data;
    int          first_control;
    for (int j = 0; j < 4; j++) begin
      fec_block_slot = j;
      fec_start_block[j] = 1'b0;
      encode_block();
      for (int b = 0; b < 66; b++) begin
        blocks[j][b] = serial.pop_front();
        void'(serial_index.pop_front());
      end
    end
    xblock = fec_transcode(blocks, valid);
    all_data = xblock[0];
    first_control = 4;
    for (int j = 3; j >= 0; j--) if (blocks[j][1:0] != FEC_SYNC_DATA) first_control = j;

    // each byte's last bit takes its place in the codeword
    while (slot_frame.size() > 0) begin
      int offset;
      offset = fec_payload_offset(all_data, first_control, slot_block[0], slot_bit[0]);
      expected[slot_frame[0]].bit_end[slot_index[0]] =
          fec_base + longint'(FEC_XBLOCK_BITS * fec_next_xblock + offset);
      expected[slot_frame[0]].block[slot_index[0]] =
          4 * fec_next_xblock + slot_block[0] - (fec_marker_now ? 4 : 0);
      void'(slot_frame.pop_front());
      void'(slot_index.pop_front());
      void'(slot_block.pop_front());
      void'(slot_bit.pop_front());
    end

    // one bit of the start block's type nibble, which puts one symbol in error
    if (error_start.exists(fec_sent) && error_start[fec_sent]) begin
      for (int j = 0; j < 4; j++) begin
        if (fec_start_block[j] && error_start[fec_sent]) begin
          int offset;
          offset = fec_payload_offset(all_data, first_control, j, 1);
          fec_pattern[FEC_XBLOCK_BITS*fec_next_xblock+offset] = 1'b1;
          error_start[fec_sent] = 1'b0;
          start_errors++;
        end
      end
    end
    return xblock;
  endfunction

  function automatic void fec_piece();
    if (fec_next_xblock == 0) begin
      fec_base = fec_next_index;
      fec_marker_now = (fec_sent % longint'(fec_spacing)) == 0;
      fec_pattern = '0;
      if (error_count.exists(fec_sent)) begin
        fec_pattern = fec_symbol_errors(error_count[fec_sent], error_first[fec_sent]);
        error_count.delete(fec_sent);
        error_first.delete(fec_sent);
      end
    end

    if (fec_next_xblock < FEC_XBLOCKS) begin
      fec_xblock_t xblock;
      if (fec_next_xblock == 0 && fec_marker_now) begin
        xblock = FEC_MARKER;
        if (marker_flips.exists(fec_sent)) begin
          xblock = xblock ^ fec_xblock_t'(fec_bit_errors(marker_flips[fec_sent], 0));
          marker_flips.delete(fec_sent);
        end
        marker_end.push_back(fec_base + FEC_XBLOCK_BITS - 1);
        marker_bad.push_back(fec_marker_distance(xblock) > FEC_MARKER_VALID_BITS);
      end else begin
        xblock = fec_group();
      end
      fec_message[fec_next_xblock] = xblock;
      for (int i = 0; i < FEC_XBLOCK_BITS; i++) begin
        fec_bits.push_back(xblock[i] ^ fec_pattern[FEC_XBLOCK_BITS*fec_next_xblock+i]);
      end
      fec_next_xblock++;
    end else begin
      fec_codeword_t clean;
      fec_codeword_t received;
      fec_codeword_t corrected;
      int            found;
      clean = fec_codeword(fec_message);
      received = clean ^ fec_pattern;
      for (int i = FEC_MESSAGE_BITS; i < FEC_CODEWORD_BITS; i++) fec_bits.push_back(received[i]);
      found = 0;
      if (fec_pattern != '0) begin
        found = fec_decode(received, corrected);
        if (found > 0) begin
          model_corrected++;
          model_symbols += found;
        end else if (found < 0) begin
          model_uncorrectable++;
        end
        if (fec_pattern[FEC_MESSAGE_BITS-1:0] != '0) begin
          impaired.push_back('{first: fec_base, last: fec_base + FEC_CODEWORD_BITS});
        end
      end
      codeword_end.push_back(fec_base + FEC_CODEWORD_BITS - 1);
      ser_weight.push_back((found < 0) ? 8 : found);
      cw_first_bit[fec_sent] = fec_base;
      cw_model_bad[fec_sent] = !fec_syndrome_zero(received);
      cw_model_marker[fec_sent] = fec_marker_now;
      // a start error waits for the next codeword that holds a start block
      if (error_start.exists(fec_sent)) begin
        if (error_start[fec_sent]) error_start[fec_sent+1] = 1'b1;
        error_start.delete(fec_sent);
      end
      fec_sent++;
      fec_next_xblock = 0;
    end
  endfunction

  // serial bits to SerDes words, with bit errors and slips
  longint  word_index;
  realtime word_time     [longint];
  longint  stream_offset;
  bit      last_value;

  function automatic bit next_bit();
    bit     value;
    longint index;
    if (fec_line) begin
      if (fec_bits.size() == 0) fec_piece();
      value = fec_bits.pop_front();
      index = fec_next_index;
      fec_next_index++;
    end else begin
      if (serial.size() == 0) encode_block();
      value = serial.pop_front();
      index = serial_index.pop_front();
    end
    if (ber_per_million > 0 && pick(0, 999999) < ber_per_million) begin
      value = !value;
      impaired.push_back('{first: index, last: index});
    end
    bits_sent  = index + 1;
    last_value = value;
    return value;
  endfunction

  initial begin
    word_index = 0;
    rx_word = '0;
    forever begin
      logic [SERDES_W-1:0] word;
      @(posedge rx_clk);
      word_time[word_index] = $realtime;
      word = SERDES_W'(next_random());
      for (int b = 0; b < W; b++) begin
        if (slip_request > 0) begin
          longint at;
          slip_request--;
          slips_done++;
          at = bits_sent;
          impaired.push_back('{first: at, last: at + longint'(RECOVER_WORDS * W)});
          if (pick(0, 1) == 0) begin
            void'(next_bit());
          end else begin
            serial.push_front(last_value);
            serial_index.push_front(bits_sent - 1);
          end
        end
        word[b] = next_bit();
      end
      word_index++;
      rx_word <= word;
    end
  end

  // character generator
  function automatic longint lane_of_next();
    return chars_pushed % 8;
  endfunction

  task automatic push_char(logic [8:0] ch, int frame, int index);
    chars.push_back('{ch: ch, frame: frame, index: index});
    if (ch == CH_TERM) last_term_block = chars_pushed / 8;
    if (corrupt_middle && frame >= 0 && index == expected[frame].data.size() / 2) begin
      corrupt_at[chars_pushed/8] = 1'b1;
    end
    chars_pushed++;
  endtask

  task automatic wait_pushed(int count);
    longint target;
    target = chars_pushed + count;
    while (chars_pushed < target) @(posedge rx_clk);
  endtask

  task automatic throttle();
    while (chars.size() > 64) @(posedge rx_clk);
  endtask

  // next lane 0 or lane 4 at which a start or ordered set can be encoded
  task automatic align(bit lane4_ok);
    longint lane;
    lane = lane_of_next();
    if (lane == 0) return;
    if (lane4_ok && lane <= 4 && last_term_block != chars_pushed / 8) begin
      while (lane_of_next() != 4) push_char(CH_IDLE, -1, -1);
    end else begin
      while (lane_of_next() != 0) push_char(CH_IDLE, -1, -1);
    end
  endtask

  task automatic send_idle(int count);
    for (int i = 0; i < count; i++) begin
      push_char(CH_IDLE, -1, -1);
      if (i % 32 == 31) throttle();
    end
  endtask

  // a frame sent without a terminate starts in lane 0, so a length that is a multiple of 8 ends it
  // on a block boundary
  task automatic send_frame(int length, bit terminate = 1'b1);
    frame_c frame;
    int     number;
    throttle();
    align(terminate && pick(0, 1) == 1);
    frame  = new();
    number = expected.size();
    for (int i = 0; i < 6; i++) frame.data.push_back(8'h55);
    frame.data.push_back(8'hd5);
    for (int i = 0; i < length; i++) begin
      if (i < 4) frame.data.push_back(8'(number >> (8 * i)));
      else frame.data.push_back(8'(next_random()));
    end
    for (int i = 0; i < frame.data.size(); i++) frame.bit_end.push_back(-1);
    for (int i = 0; i < frame.data.size(); i++) frame.block.push_back(-1);
    expected.push_back(frame);
    push_char(CH_START, -1, -1);
    for (int i = 0; i < frame.data.size(); i++) begin
      push_char({1'b0, frame.data[i]}, number, i);
      if (i % 32 == 31) throttle();
    end
    if (!terminate) return;
    push_char(CH_TERM, -1, -1);

    // a gap below the 5 characters a receiver must accept is sent now and then on request
    for (int i = (tight && pick(0, 9) == 0) ? 0 : pick(4, 12); i > 0; i--) begin
      push_char(CH_IDLE, -1, -1);
    end
  endtask

  task automatic send_sequence(bit remote, bit lane4);
    throttle();
    if (lane4) begin
      while (lane_of_next() != 4) push_char(CH_IDLE, -1, -1);
    end else begin
      align(1'b0);
    end
    push_char(CH_SEQ, -1, -1);
    push_char(9'h000, -1, -1);
    push_char(9'h000, -1, -1);
    push_char(remote ? 9'h002 : 9'h001, -1, -1);
  endtask

  task automatic send_random_frames(int count);
    for (int i = 0; i < count; i++) begin
      if (pick(0, 9) == 0) send_frame(pick(1000, 1500));
      else send_frame(pick(60, 300));
    end
  endtask

  // wait until everything queued so far is on the wire
  // a transcoded block and the parity behind it can still wait for the line
  task automatic wait_sent(int extra_words);
    while (chars.size() > 0) @(posedge rx_clk);
    repeat (extra_words + BLOCK / W + 2) @(posedge rx_clk);
    if (fec_line) repeat ((FEC_XBLOCK_BITS + FEC_CODEWORD_BITS - FEC_MESSAGE_BITS) / W + 1) @(posedge rx_clk);
  endtask

  // receive monitor
  class beat_c;
    longint cycle;
    dzh_line_beat_t beat;
    frame_c frame;
    int first;
  endclass

  frame_c received       [$];
  frame_c current;
  int     cuts;
  int     beats_in_reset;
  bit     rst_seen;
  bit     mark_log;
  beat_c  beat_log       [$];
  longint core_cycle;

  initial begin
    current = null;
    cuts = 0;
    beats_in_reset = 0;
    rst_seen = 1'b1;
    mark_log = 1'b0;
    core_cycle = 0;
    forever begin
      @(posedge clk);
      core_cycle++;
      if (mark_log && !rst && u_line.beat.valid) begin
        beat_c entry;
        entry = new();
        entry.cycle = core_cycle;
        entry.beat = u_line.beat;
        entry.frame = u_line.beat.start ? null : current;
        entry.first = current == null ? 0 : current.data.size();
        if (u_line.beat.start) entry.first = 0;
        beat_log.push_back(entry);
      end
      if (rst_seen && u_line.beat.valid) begin
        beats_in_reset++;
        if ($test$plusargs("debug")) $display("%t beat after reset %p", $realtime, u_line.beat);
      end
      rst_seen = rst;
      if (rst) begin
        current = null;
      end else if (u_line.beat.valid) begin
        dzh_line_beat_t beat;
        beat = u_line.beat;
        if (beat.start) begin
          if (current != null) fail("start inside a frame");
          current = new();
          if (mark_log && beat_log.size() > 0) beat_log[$].frame = current;
        end
        if (current == null) begin
          if (beat.count != 0 || beat.term || beat.cut || beat.error) begin
            fail("bytes or marks outside a frame");
          end
        end else begin
          for (int i = 0; i < int'(beat.count); i++) begin
            current.data.push_back(beat.data[i]);
            current.rx_time.push_back($realtime - CORE_PERIOD);
          end
          if (beat.error) current.error = 1'b1;
          if (beat.cut) begin
            current.cut = 1'b1;
            cuts++;
          end
          if (beat.term || beat.cut) begin
            received.push_back(current);
            current = null;
          end
        end
      end
    end
  end

  // link trace, and the edges of lock and hi-BER on line.link
  realtime lock_rise[$];
  realtime lock_fall[$];
  realtime ber_rise[$];
  realtime ber_fall[$];

  initial begin
    dzh_link_t last;
    last = '0;
    forever begin
      @(posedge clk);
      if ($test$plusargs("trace") && u_line.link != last) begin
        $display("%t link %b, bits sent %0d", $realtime, u_line.link, bits_sent);
      end
      if (u_line.link.block_lock && !last.block_lock) lock_rise.push_back($realtime);
      if (!u_line.link.block_lock && last.block_lock) lock_fall.push_back($realtime);
      if (u_line.link.hi_ber && !last.hi_ber) ber_rise.push_back($realtime);
      if (!u_line.link.hi_ber && last.hi_ber) ber_fall.push_back($realtime);
      last = u_line.link;
    end
  end

  // highest fill seen by the write side, for the report
  int fill_max;
  initial begin
    fill_max = 0;
    forever begin
      @(posedge rx_clk);
      if (dut.write_open && int'(dut.fill) > fill_max) fill_max = int'(dut.fill);
    end
  end

  // reads that merge two entries both carrying bytes
  int merged_pairs;
  initial begin
    merged_pairs = 0;
    forever begin
      @(posedge clk);
      if (!rst && dut.take == 2'd2 && dut.head.count != '0 && dut.next.count != '0) begin
        merged_pairs++;
      end
    end
  end

  // cycles from the end of a reset to the FIFO restart
  int restart_core;
  int restart_rx;

  task automatic measure_restart(output int cycles);
    int count;
    bit seen;
    count = 0;
    seen  = 1'b0;
    while (!(seen && !u_line.link.in_reset) && count < 1000) begin
      @(posedge clk);
      count++;
      if (u_line.link.in_reset) seen = 1'b1;
    end
    cycles = count;
  endtask

  initial begin
    restart_core = -1;
    forever begin
      @(negedge rst);
      if ($realtime > 100000.0) measure_restart(restart_core);
    end
  end

  initial begin
    restart_rx = -1;
    forever begin
      @(negedge rx_rst);
      if ($realtime > 100000.0) measure_restart(restart_rx);
    end
  end

  // host access
  // Requests are driven on the falling edge of clk, so the unit samples each one on exactly one
  // rising edge, and every request seen at its port is checked against the one issued.
  dzh_csr_req_t csr_pending[$];
  int           csr_issued;
  int           csr_seen;

  task automatic csr_request(dzh_csr_req_t request);
    @(negedge clk);
    u_csr.req = request;
    csr_pending.push_back(request);
    csr_issued++;
    @(negedge clk);
    u_csr.req = '0;
  endtask

  task automatic csr_write(logic [15:0] address, logic [31:0] value);
    csr_request('{valid: 1'b1, write: 1'b1, addr: address, wdata: value});
  endtask

  task automatic csr_read(logic [15:0] address, output logic [31:0] value);
    logic [31:0] early;
    csr_request('{valid: 1'b1, write: 1'b0, addr: address, wdata: '0});
    early = u_csr.rdata[CSR_T_PCS_RX+PORT];
    @(negedge clk);
    value = u_csr.rdata[CSR_T_PCS_RX+PORT];
    if (early != '0) fail($sformatf("read data of 0x%04h one cycle early", address));
  endtask

  initial begin
    csr_issued = 0;
    csr_seen   = 0;
    forever begin
      @(posedge clk);
      if (dut.csr.req.valid) begin
        csr_seen++;
        if (csr_pending.size() == 0) begin
          fail($sformatf("CSR request to 0x%04h at the unit that was not issued", dut.csr.req.addr
               ));
        end else if (dut.csr.req != csr_pending[0]) begin
          fail($sformatf(
               "CSR request to 0x%04h at the unit, 0x%04h issued",
               dut.csr.req.addr,
               csr_pending[0].addr
               ));
          void'(csr_pending.pop_front());
        end else begin
          void'(csr_pending.pop_front());
        end
      end
    end
  end

  task automatic check_csr_requests();
    $display("CSR requests issued %0d, seen at the unit %0d", csr_issued, csr_seen);
    if (csr_seen != csr_issued || csr_pending.size() != 0) begin
      fail($sformatf("%0d CSR requests issued but %0d seen at the unit", csr_issued, csr_seen));
    end
  endtask

  task automatic csr_expect(logic [15:0] address, logic [31:0] mask, logic [31:0] value,
                            string what);
    logic [31:0] data;
    csr_read(address, data);
    if ((data & mask) != value) begin
      fail($sformatf(
           "%s: read 0x%08h from 0x%04h, expected 0x%08h under mask 0x%08h",
           what,
           data,
           address,
           value,
           mask
           ));
    end
  endtask

  function automatic logic [15:0] reg_addr(int port, logic [15:0] offset);
    return port_addr(8'(port), offset);
  endfunction

  task automatic wait_lock(string what);
    int count;
    count = 0;
    while (!u_line.link.block_lock) begin
      @(posedge clk);
      count++;
      if (count > LOCK_WORDS) begin
        fail($sformatf("no block lock %s", what));
        return;
      end
    end
  endtask

  // checks against the transmitted frames
  real latency_min;
  real latency_max;
  int  latency_samples;

  function automatic bit frame_dirty(frame_c frame);
    longint first;
    longint last;
    first = frame.bit_end[0] - 8;
    last  = frame.bit_end[frame.bit_end.size()-1];
    if (first < 0 || last < 0) return 1'b1;
    foreach (impaired[i]) begin
      if (impaired[i].first <= last + 2 * BLOCK && impaired[i].last + 2 * BLOCK >= first) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit same_bytes(frame_c a, frame_c b);
    if (a.data.size() != b.data.size()) return 1'b0;
    foreach (a.data[i]) if (a.data[i] != b.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void match_frames(bit measure, longint sent_limit);
    int position;
    int matched;
    int dirty_count;
    position = 0;
    matched = 0;
    dirty_count = 0;
    latency_min = 1.0e9;
    latency_max = 0.0;
    latency_samples = 0;
    foreach (received[r]) begin
      frame_c got;
      int     found;
      bit     good;
      got   = received[r];
      good  = !got.error && !got.cut;
      found = -1;
      for (int i = position; i < expected.size() && i < position + 64; i++) begin
        if (same_bytes(expected[i], got)) begin
          found = i;
          break;
        end
      end
      if (found >= 0) begin
        for (int i = position; i < found; i++) begin
          if (!frame_dirty(expected[i])) fail($sformatf("clean frame %0d lost", i));
        end
        if (!good && !frame_dirty(expected[found])) begin
          fail($sformatf("clean frame %0d marked error %0d cut %0d", found, got.error, got.cut));
        end
        if (measure && good) begin
          foreach (got.data[i]) begin
            longint word;
            real    cycles;
            word   = (expected[found].bit_end[i] - stream_offset) / W + 1;
            cycles = (got.rx_time[i] - word_time[word]) / CORE_PERIOD;
            if (cycles < latency_min) latency_min = cycles;
            if (cycles > latency_max) latency_max = cycles;
            latency_samples++;
          end
        end
        matched++;
        position = found + 1;
      end else begin
        bit near;
        near = 1'b0;
        for (int i = position; i < expected.size() && i < position + 4; i++) begin
          if (frame_dirty(expected[i])) near = 1'b1;
        end
        if (!near) begin
          fail($sformatf(
               "received frame %0d of %0d bytes (error %0d cut %0d) matches nothing",
               r,
               got.data.size(),
               got.error,
               got.cut
               ));
        end
      end
    end
    for (int i = position; i < expected.size(); i++) begin
      if (expected[i].bit_end[expected[i].bit_end.size()-1] >= 0 &&
          expected[i].bit_end[expected[i].bit_end.size()-1] < sent_limit &&
          !frame_dirty(
              expected[i]
          )) begin
        fail($sformatf("clean frame %0d never received", i));
      end
    end
    foreach (expected[i]) if (frame_dirty(expected[i])) dirty_count++;
    $display("frames sent %0d, received %0d, matched %0d, impaired %0d", expected.size(),
             received.size(), matched, dirty_count);
  endfunction

  // status and counters
  task automatic expect_counter(logic [15:0] offset, int value, string what);
    csr_expect(reg_addr(PORT, offset), 32'hffffffff, 32'(value), what);
  endtask

  task automatic report_counters();
    logic [31:0] errored_blocks, deleted, empty, losses;
    csr_read(reg_addr(PORT, PCS_RX_ERRORED_BLOCKS), errored_blocks);
    csr_read(reg_addr(PORT, PCS_RX_FIFO_DELETED), deleted);
    csr_read(reg_addr(PORT, PCS_RX_FIFO_EMPTY), empty);
    csr_read(reg_addr(PORT, PCS_RX_LOCK_LOSSES), losses);
    $display("counters: errored blocks %0d, fifo deleted %0d, fifo empty %0d, lock losses %0d",
             errored_blocks, deleted, empty, losses);
    $display("highest fill seen by the write side: %0d of 8", fill_max);
  endtask

  // watchdog
  longint cycle_limit;
  initial begin
    longint cycles;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 3000000;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > cycle_limit) begin
        $display("watchdog expired after %0d cycles", cycles);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // tests
  task automatic start_up();
    int offset;
    u_csr.req = '0;
    rst = 1'b1;
    rx_rst = 1'b1;
    chars_pushed = 0;
    last_term_block = -1;
    bits_encoded = 0;
    bits_sent = 0;
    blocks_encoded = 0;
    corrupt_left = 0;
    corrupt_spacing = 1;
    header_corruptions = 0;
    ber_per_million = 0;
    slip_request = 0;
    slips_done = 0;
    scrambler = 58'(next_random());
    fec_line = 1'b0;
    fec_spacing = 1024;
    // start the stream at a random bit of a block
    offset = pick(0, BLOCK - 1);
    for (int i = 0; i < offset; i++) void'(next_bit());
    stream_offset = offset;
    repeat (10) @(posedge clk);
    @(posedge rx_clk);
    rx_rst <= 1'b0;
    @(posedge clk);
    rst <= 1'b0;
    if (rate_25g) csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h1);
    wait_lock("after the first reset");
    send_idle(200);
    wait_sent(0);
  endtask

  task automatic test_frames(int count);
    send_random_frames(count);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b1, bits_sent);
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "lock losses");
    if (!u_line.link.link_up) fail("link not up");
    if (latency_samples == 0) fail("no latency measured");
    $display(
        "LATENCY pcs_rx ppm %0d: %.2f to %.2f core cycles from the rx_clk edge sampling the word (%0d bytes)",
        ppm, latency_min, latency_max, latency_samples);
  endtask

  // With rx_clk fast an extra entry shows up inside long frames. At 10G it must be merged at
  // once, so no byte is carried later than 5 cycles after its word.
  task automatic test_merge(int count);
    for (int i = 0; i < count; i++) send_frame(pick(1000, 1500));
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b1, bits_sent);
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
    if (latency_samples == 0) fail("no latency measured");
    if (merged_pairs == 0) fail("no read merged two entries that carry bytes");
    if (!rate_25g && latency_max > 5.001) begin
      fail($sformatf("latency %.2f above 5 cycles at 10G", latency_max));
    end
    $display("merged reads of two entries with bytes: %0d", merged_pairs);
    $display(
        "LATENCY pcs_rx ppm %0d: %.2f to %.2f core cycles from the rx_clk edge sampling the word (%0d bytes)",
        ppm, latency_min, latency_max, latency_samples);
  endtask

  // framing errors without bit errors: an invalid sync header in the middle of a frame, and a
  // frame left open by a start block
  task automatic test_framing();
    int kind       [int];
    int good_count [int];
    int error_count[int];
    int first;
    send_random_frames(10);
    first = expected.size();
    for (int round = 0; round < 24; round++) begin
      // 12 invalid headers in all stay below BER_LIMIT
      if (round % 2 == 0) begin
        corrupt_middle = 1'b1;
        send_frame(pick(100, 300));
        corrupt_middle = 1'b0;
        kind[expected.size()-1] = 1;
      end
      send_frame(pick(60, 300));
      send_frame(8 * pick(8, 30), 1'b0);
      kind[expected.size()-1] = 2;
      send_frame(pick(60, 300));
    end
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);

    foreach (received[r]) begin
      frame_c got;
      int     number;
      bit     good;
      got  = received[r];
      good = !got.error && !got.cut;
      if (got.data.size() < 11) begin
        if (good)
          fail($sformatf("received frame %0d of %0d bytes without error", r, got.data.size()));
        continue;
      end
      number = {got.data[10], got.data[9], got.data[8], got.data[7]};
      if (number < 0 || number >= expected.size()) begin
        if (good) fail($sformatf("received frame %0d matches nothing", r));
        continue;
      end
      if (good) begin
        good_count[number] = good_count.exists(number) ? good_count[number] + 1 : 1;
        if (!same_bytes(expected[number], got))
          fail($sformatf("frame %0d received with other bytes", number));
      end else begin
        error_count[number] = error_count.exists(number) ? error_count[number] + 1 : 1;
      end
    end
    for (int i = first; i < expected.size(); i++) begin
      int clean_good;
      clean_good = good_count.exists(i) ? good_count[i] : 0;
      if (!kind.exists(i)) begin
        if (clean_good != 1)
          fail($sformatf("clean frame %0d received good %0d times", i, clean_good));
        if (error_count.exists(i)) fail($sformatf("clean frame %0d received with error", i));
      end else begin
        if (clean_good != 0) fail($sformatf("frame %0d with a framing error received good", i));
        if (kind[i] == 2 && !error_count.exists(i))
          fail($sformatf("open frame %0d not ended with error", i));
      end
    end
    $display("frames sent %0d, received %0d, with framing errors %0d", expected.size() - first,
             received.size(), kind.size());
    expect_counter(PCS_RX_ERRORED_BLOCKS, header_corruptions, "errored blocks");
  endtask

  task automatic test_impairments();
    int slips;
    slips = 0;
    send_random_frames(50);
    for (int episode = 0; episode < 8; episode++) begin
      if (episode % 2 == 0) begin
        // 5e-5 gives about two invalid headers per hi-BER window, well below the limit
        ber_per_million = 50;
        send_random_frames(100);
        ber_per_million = 0;
        send_random_frames(20);
      end else begin
        wait_sent(0);
        slip_request = 1;
        slips++;
        send_random_frames(10);
        send_idle(RECOVER_WORDS * W / 8);
        wait_sent(0);
        if (!u_line.link.block_lock)
          fail($sformatf("no lock %0d words after slip %0d", RECOVER_WORDS, slips));
        send_random_frames(30);
      end
    end
    send_random_frames(50);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b0, bits_sent);
    expect_counter(PCS_RX_LOCK_LOSSES, slips, "one lock loss per slip");
    if (slips_done != slips) fail("slips were not all made");
  endtask

  task automatic test_resets();
    logic [31:0] data;
    longint at;

    // rx_rst in the middle of a frame
    send_random_frames(20);
    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        at = bits_sent;
        impaired.push_back('{first: at - 40 * W, last: at + longint'(RECOVER_WORDS * W)});
        rx_rst <= 1'b1;
        repeat (3) @(posedge rx_clk);
        rx_rst <= 1'b0;
        csr_read(reg_addr(PORT, PCS_RX_STATUS), data);
        if (data[PCS_RX_STATUS_BLOCK_LOCK_LSB]) fail("lock reported right after rx_rst");
      end
    join
    repeat (40) @(posedge clk);
    if (cuts != 1) fail($sformatf("%0d frames cut after rx_rst, expected 1", cuts));
    send_random_frames(10);
    send_idle(RECOVER_WORDS * W / 8);
    wait_sent(0);
    if (!u_line.link.block_lock) fail("no lock after rx_rst");
    send_random_frames(30);
    wait_sent(20);

    // core_rst alone in the middle of a frame
    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        at = bits_sent;
        impaired.push_back('{first: at - 40 * W, last: at + 200 * W});
        @(posedge clk);
        rst <= 1'b1;
        csr_write(reg_addr(PORT, PCS_RX_LOCK), 32'h00000808);
        repeat (4) @(posedge clk);
        if (u_line.beat.valid) fail("beat valid in reset");
        if (!u_line.link.in_reset) fail("in_reset low in reset");

        // a read in the first cycle after the reset
        rst <= 1'b0;
        csr_read(reg_addr(PORT, PCS_RX_LOCK), data);
        if (data != PCS_RX_LOCK_RESET)
          fail($sformatf("first read after core reset gave 0x%08h", data));
      end
    join
    repeat (10) @(posedge clk);
    if (rate_25g) begin
      // the reset took RATE back to 10G, so lock restarts once it is set again
      at = bits_sent;
      impaired.push_back('{first: at, last: at + longint'(RECOVER_WORDS * W)});
      csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h1);
      send_idle(RECOVER_WORDS * W / 8);
      wait_sent(0);
    end
    if (!u_line.link.block_lock) fail("lock lost by a core reset");
    send_random_frames(40);
    wait_sent(50);
    repeat (20) @(posedge clk);
    if (u_line.link.in_reset) fail("in_reset still set");
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "no lock loss counted after core reset");
    $display("FIFO restart: %0d cycles after rx_rst, %0d cycles after core_rst", restart_rx,
             restart_core);
    if (restart_rx < 0 || restart_rx > 32 || restart_core < 0 || restart_core > 32) begin
      fail("FIFO restart not within 32 cycles of a reset");
    end
    if (beats_in_reset != 0) fail("beats during core reset");
    if (cuts != 1) fail("a core reset cut a frame");
    match_frames(1'b0, bits_sent);
  endtask

  // Restarts of the RX side inside a long frame, alternately by rx_rst and by a bit slip that
  // costs block lock. The frame must close once with a bad verdict and carry no byte it was not
  // sent before the restart, and every frame sent once lock is back must arrive good, once and in
  // order.
  task automatic test_restart(int rounds);
    int      kind      [int];
    int      good_count[int];
    int      bad_count [int];
    int      first;
    int      last_good;
    int      noise;
    longint  at;
    realtime slip_from [$];
    realtime slip_to   [$];

    send_random_frames(10);
    wait_sent(20);
    first = expected.size();
    for (int round = 0; round < rounds; round++) begin
      send_random_frames(pick(1, 4));
      fork
        send_frame(1400);
        begin
          wait_pushed(pick(300, 700));
          at = bits_sent;
          kind[expected.size()-1] = round % 2;
          if (round % 2 == 0) begin
            impaired.push_back('{first: at - 40 * W, last: at + longint'(RECOVER_WORDS * W)});
            @(posedge rx_clk);
            rx_rst <= 1'b1;
            repeat (pick(1, 4)) @(posedge rx_clk);
            rx_rst <= 1'b0;
          end else begin
            slip_request = 1;
            slip_from.push_back($realtime);
          end
        end
      join
      send_idle(RECOVER_WORDS * W / 8);
      wait_sent(0);
      if (round % 2 == 1) slip_to.push_back($realtime);
      if (!u_line.link.link_up) fail($sformatf("link not up after restart %0d", round));
      send_random_frames(pick(2, 6));
    end
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);

    last_good = -1;
    noise = 0;
    foreach (received[r]) begin
      frame_c got;
      int     number;
      bit     good;
      bit     after_slip;
      got = received[r];
      good = !got.error && !got.cut;

      // a slipped stream decodes to random blocks until lock is lost, which can open frames
      after_slip = 1'b0;
      foreach (slip_from[i]) begin
        if (got.rx_time.size() > 0 && got.rx_time[0] >= slip_from[i] && got.rx_time[0] <= slip_to[i])
          after_slip = 1'b1;
      end
      if (after_slip) begin
        noise++;
        continue;
      end
      if (got.data.size() < 11) begin
        if (good) fail($sformatf("received frame %0d of %0d bytes good", r, got.data.size()));
        continue;
      end
      number = {got.data[10], got.data[9], got.data[8], got.data[7]};
      if (number < 0 || number >= expected.size()) begin
        fail($sformatf(
             "received frame %0d (error %0d cut %0d) matches nothing", r, got.error, got.cut));
        continue;
      end
      if (good) begin
        good_count[number] = good_count.exists(number) ? good_count[number] + 1 : 1;
        if (!same_bytes(expected[number], got)) begin
          fail($sformatf("frame %0d received good with other bytes", number));
        end
        if (number <= last_good) fail($sformatf("frame %0d received after %0d", number, last_good));
        last_good = number;
      end else begin
        bad_count[number] = bad_count.exists(number) ? bad_count[number] + 1 : 1;
        if (!kind.exists(number)) begin
          fail($sformatf("frame %0d received with error %0d cut %0d", number, got.error, got.cut));
        end else if (kind[number] == 0) begin
          // the bytes before rx_rst are those sent
          if (!got.cut) fail($sformatf("frame %0d cut by rx_rst not closed with cut", number));
          if (got.data.size() > expected[number].data.size()) begin
            fail($sformatf("frame %0d cut by rx_rst longer than sent", number));
          end else begin
            foreach (got.data[i]) begin
              if (got.data[i] != expected[number].data[i]) begin
                fail($sformatf("frame %0d cut by rx_rst differs at byte %0d", number, i));
                break;
              end
            end
          end
        end
      end
    end
    for (int i = first; i < expected.size(); i++) begin
      int good_seen;
      int bad_seen;
      good_seen = good_count.exists(i) ? good_count[i] : 0;
      bad_seen  = bad_count.exists(i) ? bad_count[i] : 0;
      if (kind.exists(i)) begin
        if (good_seen != 0) fail($sformatf("restarted frame %0d received good", i));
        if (bad_seen != 1) fail($sformatf("restarted frame %0d closed %0d times", i, bad_seen));
      end else if (good_seen != 1 || bad_seen != 0) begin
        fail($sformatf("frame %0d received good %0d and bad %0d times", i, good_seen, bad_seen));
      end
    end
    $display("frames sent %0d, received %0d, restarted %0d, cut %0d, opened after a slip %0d",
             expected.size() - first, received.size(), kind.size(), cuts, noise);
    expect_counter(PCS_RX_LOCK_LOSSES, rounds / 2, "one lock loss per slip");
  endtask

  task automatic test_status();
    logic [31:0] data;
    int          base_errors;

    // registers
    csr_expect(reg_addr(PORT, PCS_RX_CTRL), 32'hffffffff, 32'(rate_25g), "CTRL");
    csr_expect(reg_addr(PORT, PCS_RX_LOCK), 32'hffffffff, PCS_RX_LOCK_RESET, "LOCK reset");
    csr_expect(reg_addr(PORT, PCS_RX_BER_WINDOW), 32'hffffffff, 32'd40283, "BER_WINDOW reset");
    csr_expect(reg_addr(PORT, PCS_RX_BER_LIMIT), 32'hffffffff, 32'd16, "BER_LIMIT reset");
    csr_expect(reg_addr(PORT, PCS_RX_FAULT), 32'hffffffff, 32'h00008004, "FAULT reset");
    csr_expect(reg_addr(PORT + 1, PCS_RX_LOCK), 32'hffffffff, 32'h0, "other port reads zero");
    csr_write(reg_addr(PORT, PCS_RX_FAULT), 32'h00007f03);
    csr_expect(reg_addr(PORT, PCS_RX_FAULT), 32'hffffffff, 32'h00007f03, "FAULT write");
    csr_write(reg_addr(PORT, PCS_RX_FAULT), 32'h00008004);
    csr_expect(reg_addr(PORT, PCS_RX_STATUS), 32'h3f, 32'h11, "STATUS in lock");

    // 15 invalid headers in a short span never give hi-BER
    base_errors = header_corruptions;
    corrupt_spacing = 8;
    corrupt_left = 15;
    fork
      begin
        send_idle(20 * 8 * 8);
        wait_sent(20);
      end
      begin
        while (corrupt_left > 0 || chars.size() > 0) begin
          @(posedge clk);
          if (u_line.link.hi_ber) begin
            fail("hi-BER with 15 invalid headers");
            break;
          end
        end
      end
    join
    if (!u_line.link.block_lock) fail("lock lost with 15 invalid headers");
    expect_counter(PCS_RX_ERRORED_BLOCKS, header_corruptions - base_errors, "errored blocks");

    // 31 invalid headers in a span far shorter than the window give hi-BER
    corrupt_spacing = 5;
    corrupt_left = 31;
    send_idle(40 * 5 * 8);
    wait_sent(20);
    repeat (20) @(posedge clk);
    if (!u_line.link.hi_ber) fail("no hi-BER after 31 invalid headers");
    if (!u_line.link.local_fault) fail("hi-BER without local fault");
    if (u_line.link.link_up) fail("link up with hi-BER");
    expect_counter(PCS_RX_ERRORED_BLOCKS, header_corruptions, "errored blocks after burst");
    send_idle(int'(40283.0 * 2.2 * real'(W) * 8.0 / 66.0));
    wait_sent(20);
    repeat (20) @(posedge clk);
    if (u_line.link.hi_ber) fail("hi-BER not cleared after two clean windows");

    // with LOCK.BAD at 2, one invalid header keeps lock and two in a row lose it. A pair that
    // straddles two windows does not, so a second pair follows 38 headers further on.
    csr_write(reg_addr(PORT, PCS_RX_LOCK), 32'h00000240);
    csr_write(reg_addr(PORT, PCS_RX_BER_WINDOW), 32'd1000000);
    repeat (10) @(posedge clk);
    corrupt_spacing = 1;
    corrupt_left = 1;
    send_idle(8 * 100);
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (!u_line.link.block_lock) fail("lock lost with one invalid header below LOCK.BAD");
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "no lock loss below LOCK.BAD");
    corrupt_left = 2;
    send_idle(8 * 102);
    wait_sent(10);
    repeat (10) @(posedge clk);
    csr_read(reg_addr(PORT, PCS_RX_LOCK_LOSSES), data);
    if (data == 0) begin
      corrupt_left = 2;
      send_idle(8 * 20);
      wait_sent(10);
      repeat (10) @(posedge clk);
    end
    expect_counter(PCS_RX_LOCK_LOSSES, 1, "lock loss at LOCK.BAD");
    wait_lock("after two invalid headers");
    csr_write(reg_addr(PORT, PCS_RX_LOCK), PCS_RX_LOCK_RESET);

    // the hi-BER window starts with lock, so exactly BER_LIMIT headers in it give hi-BER
    send_idle(8 * 10);
    wait_sent(0);
    corrupt_spacing = 5;
    corrupt_left = 15;
    send_idle(8 * 5 * 20);
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (u_line.link.hi_ber) fail("hi-BER one header below BER_LIMIT");
    corrupt_left = 1;
    send_idle(8 * 5 * 2);
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (!u_line.link.hi_ber) fail("no hi-BER at BER_LIMIT headers in one window");
    expect_counter(PCS_RX_LOCK_LOSSES, 1, "no lock loss from the hi-BER headers");
    csr_write(reg_addr(PORT, PCS_RX_BER_WINDOW), PCS_RX_BER_WINDOW_RESET);
    send_idle(int'(40283.0 * 2.2 * real'(W) * 8.0 / 66.0));
    wait_sent(20);
    repeat (20) @(posedge clk);
    if (u_line.link.hi_ber) fail("hi-BER not cleared after the window was restored");

    // three local fault sequences are not enough
    for (int i = 0; i < 3; i++) begin
      send_sequence(1'b0, 1'b0);
      send_idle(80);
    end
    wait_sent(20);
    repeat (10) @(posedge clk);
    if (u_line.link.local_fault) fail("local fault after three sequences");
    send_idle(8 * 80);

    // a gap of more than 128 columns restarts the run
    for (int i = 0; i < 4; i++) begin
      send_sequence(1'b0, 1'b0);
      send_idle(i == 1 ? 8 * 80 : 40);
    end
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (u_line.link.local_fault) fail("local fault across a gap of 128 columns");
    send_idle(8 * 80);

    // four in a run set it, 128 quiet columns clear it
    for (int i = 0; i < 4; i++) begin
      send_sequence(1'b0, 1'b0);
      send_idle(40);
    end
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (!u_line.link.local_fault) fail("no local fault after four sequences");
    if (u_line.link.link_up) fail("link up with local fault");
    csr_expect(reg_addr(PORT, PCS_RX_STATUS), 32'h0f, 32'h05, "STATUS with local fault");
    send_idle(8 * 70);
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (u_line.link.local_fault) fail("local fault not cleared");

    // remote fault in column 1, then both columns of one block
    for (int i = 0; i < 4; i++) begin
      send_sequence(1'b1, 1'b1);
      send_idle(40);
    end
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (!u_line.link.remote_fault) fail("no remote fault after four sequences");
    if (u_line.link.local_fault) fail("local fault with remote fault sequences");
    send_idle(8 * 70);
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (u_line.link.remote_fault) fail("remote fault not cleared");
    for (int i = 0; i < 2; i++) begin
      send_sequence(1'b1, 1'b0);
      send_sequence(1'b1, 1'b1);
      send_idle(40);
    end
    wait_sent(10);
    repeat (10) @(posedge clk);
    if (!u_line.link.remote_fault) fail("no remote fault from two 0x55 blocks");
    send_idle(8 * 70);
    wait_sent(10);

    // frames still pass
    send_random_frames(20);
    send_idle(100);
    wait_sent(50);
    match_frames(1'b0, bits_sent);
  endtask

  // RS-FEC registers and line control
  function automatic logic [15:0] fec_addr(int port, logic [15:0] offset);
    return fec_port_addr(8'(port), offset);
  endfunction

  function automatic longint recover_bits();
    return longint'(3 * fec_spacing) * FEC_CODEWORD_BITS + longint'(400 * W);
  endfunction

  // Once lock is back, the last impaired span ends at the bits sent so far, so that every frame
  // after it is checked.
  function automatic void lock_regained();
    if (impaired.size() > 0 && impaired[$].last > bits_sent) impaired[$].last = bits_sent;
  endfunction

  function automatic int align_cycles();
    return 3 * fec_spacing * FEC_WORDS + 2000;
  endfunction

  // sampling time of the RX word that carries a line bit, or -1 before it is made
  function automatic realtime bit_time(longint index);
    longint word;
    word = (index - stream_offset) / W + 1;
    return word_time.exists(word) ? word_time[word] : -1.0;
  endfunction

  // The line changes form between two RX words, so that no word mixes the two.
  task automatic line_fec(bit on);
    @(negedge rx_clk);
    impaired.push_back('{first: bits_sent - 40 * W, last: bits_sent + recover_bits()});
    serial.delete();
    serial_index.delete();
    fec_bits.delete();
    slot_frame.delete();
    slot_index.delete();
    slot_block.delete();
    slot_bit.delete();
    if (on) begin
      fec_next_index = bits_sent;
      fec_next_xblock = 0;
      fec_sent = 0;
      ser_weight.delete();
    end else begin
      bits_encoded = bits_sent;
    end
    fec_line = on;
  endtask

  task automatic wait_align(string what);
    int count;
    count = 0;
    while (!u_line.link.block_lock) begin
      @(posedge clk);
      count++;
      if (count > align_cycles()) begin
        fail($sformatf("no alignment lock %s", what));
        return;
      end
    end
  endtask

  // A mode change drops lock, which line.link shows a few cycles later.
  task automatic wait_unlocked(string what);
    int count;
    count = 0;
    while (u_line.link.block_lock && count < 40) begin
      @(posedge clk);
      count++;
    end
    if (u_line.link.block_lock) fail($sformatf("lock held %s", what));
  endtask

  // SPACING first, then FEC in the unit, then codewords on the line some words later, so that
  // the 64B/66B path never takes a codeword while it still holds lock
  task automatic start_fec(int spacing);
    fec_spacing = spacing;
    csr_write(fec_addr(PORT, FEC_SPACING), 32'(spacing));
    csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h3);
    repeat (8) @(posedge rx_clk);
    wait_unlocked("after FEC was set");
    line_fec(1'b1);
    wait_align("after FEC was set");
    lock_regained();
  endtask

  task automatic stop_fec();
    csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h1);
    repeat (8) @(posedge rx_clk);
    wait_unlocked("after FEC was cleared");
    line_fec(1'b0);
    wait_lock("after FEC was cleared");
    lock_regained();
  endtask

  // the next codeword at least ahead codewords on that carries no marker
  function automatic longint next_plain_codeword(longint ahead, longint after);
    longint number;
    number = fec_sent + ahead;
    if (number <= after) number = after + 1;
    while (number % longint'(fec_spacing) == 0) number++;
    return number;
  endfunction

  function automatic longint next_marker_codeword();
    longint number;
    number = fec_sent + 2;
    while (number % longint'(fec_spacing) != 0) number++;
    return number;
  endfunction

  // codewords whose last bit has reached the line
  function automatic longint codewords_sent();
    longint count;
    count = codeword_end.size();
    while (count > 0 && codeword_end[count-1] >= bits_sent) count--;
    return count;
  endfunction

  // CODEWORDS steps with the codewords sent while lock holds. The register and the line are
  // looked at a few cycles apart, so the steps may differ by one.
  task automatic check_codewords();
    logic [31:0] first, last;
    longint sent_first, sent_last;
    sent_first = codewords_sent();
    csr_read(fec_addr(PORT, FEC_CODEWORDS), first);
    repeat (20 * FEC_WORDS) @(posedge clk);
    sent_last = codewords_sent();
    csr_read(fec_addr(PORT, FEC_CODEWORDS), last);
    if (longint'(last - first) > sent_last - sent_first + 1 ||
        longint'(last - first) < sent_last - sent_first - 1) begin
      fail($sformatf("CODEWORDS stepped by %0d while %0d codewords were sent", last - first,
                     sent_last - sent_first));
    end
  endtask

  task automatic check_decoder_counts(string what);
    // the decoder answers within 132 cycles of a codeword's last word
    repeat (160) @(posedge clk);
    csr_expect(fec_addr(PORT, FEC_CORRECTED), 32'hffffffff, 32'(model_corrected),
               {what, ": CORRECTED"});
    csr_expect(fec_addr(PORT, FEC_CORRECTED_SYMBOLS), 32'hffffffff, 32'(model_symbols),
               {what, ": CORRECTED_SYMBOLS"});
    csr_expect(fec_addr(PORT, FEC_UNCORRECTABLE), 32'hffffffff, 32'(model_uncorrectable),
               {what, ": UNCORRECTABLE"});
    $display("FEC %s: model decoder %0d corrected with %0d symbols, %0d uncorrectable", what,
             model_corrected, model_symbols, model_uncorrectable);
  endtask

  function automatic int marker_of_codeword(longint number);
    longint index;
    index = number / longint'(fec_spacing);
    return int'(index) + marker_base;
  endfunction

  // A marker is judged at rx_clk edge e + 4 or e + 5, e sampling the word with codeword bit 319,
  // and line.link follows 3 to 4 cycles later. One cycle more is allowed for the sampling of
  // line.link here.
  function automatic void check_marker_time(realtime changed, int marker, string what);
    realtime judged;
    judged = bit_time(marker_end[marker] - FEC_XBLOCK_BITS + 320);
    $display("%s: %.2f cycles after the word with bit 319 of the marker", what,
             (changed - judged) / CORE_PERIOD);
    if (judged < 0.0 || changed < judged + 6.0 * CORE_PERIOD ||
        changed > judged + 12.0 * CORE_PERIOD) begin
      fail($sformatf("%s %.2f cycles after the word with bit 319 of its marker, expected 6 to 12",
                     what, (changed - judged) / CORE_PERIOD));
    end
  endfunction

  function automatic realtime first_after(realtime times[$], realtime after);
    foreach (times[i]) if (times[i] > after) return times[i];
    return -1.0;
  endfunction

  // alignment gained after two markers and lost after four invalid ones in a row
  task automatic test_fec_align();
    realtime searched;
    longint  first;
    int      falls;
    int      index;

    fec_spacing = 4;
    csr_write(fec_addr(PORT, FEC_SPACING), 32'd4);
    csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h3);
    searched = $realtime;
    repeat (8) @(posedge rx_clk);
    wait_unlocked("after FEC was set");
    marker_base = marker_end.size();
    line_fec(1'b1);
    wait_align("after FEC was set");
    lock_regained();
    send_idle(8 * 80);
    wait_sent(10);

    // the search runs before the first codeword, so the second marker gains lock
    check_marker_time(first_after(lock_rise, searched), marker_base + 1, "alignment lock");
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'h3, 32'h1, "STATUS in lock");
    csr_expect(reg_addr(PORT, PCS_RX_STATUS), 32'h3f, 32'h11, "PCS STATUS in alignment lock");
    send_random_frames(10);

    // three invalid markers, then one with 8 bits wrong, which is still valid
    falls = lock_fall.size();
    first = next_marker_codeword();
    marker_flips[first] = 9;
    marker_flips[first+fec_spacing] = 20;
    marker_flips[first+2*fec_spacing] = 9;
    marker_flips[first+3*fec_spacing] = 8;
    while (fec_sent <= first + 3 * fec_spacing + 1) send_random_frames(1);
    send_idle(200);
    wait_sent(10);
    if (lock_fall.size() != falls) fail("lock lost with three invalid markers");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd3, "MARKER_ERRORS");
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");

    // four in a row
    first = next_marker_codeword();
    for (int i = 0; i < 4; i++) marker_flips[first+i*fec_spacing] = 9 + 20 * i;
    impaired.push_back('{first: bits_sent, last: bits_sent + recover_bits() + 8 * FEC_CODEWORD_BITS});
    while (fec_sent <= first + 3 * fec_spacing + 1) send_idle(64);
    index = marker_of_codeword(first + 3 * fec_spacing);
    wait_sent(10);
    repeat (40) @(posedge clk);
    if (lock_fall.size() != falls + 1) begin
      fail($sformatf("%0d lock losses with four invalid markers", lock_fall.size() - falls));
    end else begin
      check_marker_time(lock_fall[falls], index, "alignment loss");

      // the next marker is found by the search and the one after it gains lock
      wait_align("after four invalid markers");
      lock_regained();
      check_marker_time(first_after(lock_rise, lock_fall[falls]), index + 2,
                        "alignment lock after the loss");
    end
    if (u_line.link.hi_ber) fail("HI_SER from marker errors");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd7, "MARKER_ERRORS");
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd1, "ALIGN_LOSSES");
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'h3, 32'h1, "STATUS after relock");

    send_random_frames(30);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b0, bits_sent);
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "lock losses of the 64B/66B path");
    check_decoder_counts("markers");
  endtask

  // the same frames without and with FEC, bytes, marks and latency
  task automatic resend_frame(frame_c original);
    frame_c frame;
    int     number;
    throttle();
    align(pick(0, 1) == 1);
    frame  = new();
    number = expected.size();
    frame.data = original.data;
    for (int i = 0; i < frame.data.size(); i++) frame.bit_end.push_back(-1);
    for (int i = 0; i < frame.data.size(); i++) frame.block.push_back(-1);
    expected.push_back(frame);
    push_char(CH_START, -1, -1);
    for (int i = 0; i < frame.data.size(); i++) begin
      push_char({1'b0, frame.data[i]}, number, i);
      if (i % 32 == 31) throttle();
    end
    push_char(CH_TERM, -1, -1);
    for (int i = pick(4, 12); i > 0; i--) push_char(CH_IDLE, -1, -1);
  endtask

  task automatic test_fec_frames(int count);
    frame_c sent            [$];
    frame_c plain           [$];
    real    plain_min;
    real    plain_max;
    int     plain_samples;
    int     spacing;

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 1024;
    send_random_frames(count);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b1, bits_sent);
    plain_min = latency_min;
    plain_max = latency_max;
    plain_samples = latency_samples;
    sent = expected;
    plain = received;
    if (plain.size() != sent.size()) fail("frames lost without FEC");

    start_fec(spacing);
    send_idle(200);
    wait_sent(10);
    expected.delete();
    received.delete();
    foreach (sent[i]) resend_frame(sent[i]);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b1, bits_sent);
    if (received.size() != plain.size()) begin
      fail($sformatf("%0d frames with FEC, %0d without", received.size(), plain.size()));
    end else begin
      foreach (received[i]) begin
        if (!same_bytes(received[i], plain[i]) || received[i].error != plain[i].error ||
            received[i].cut != plain[i].cut) begin
          fail($sformatf("frame %0d differs with FEC", i));
        end
      end
    end
    $display("LATENCY pcs_rx 25G ppm %0d without FEC: %.2f to %.2f core cycles (%0d bytes)", ppm,
             plain_min, plain_max, plain_samples);
    $display("LATENCY pcs_rx 25G ppm %0d with FEC, SPACING %0d: %.2f to %.2f core cycles (%0d bytes)",
             ppm, spacing, latency_min, latency_max, latency_samples);
    if (latency_samples == 0 || plain_samples == 0) fail("no latency measured");
    if (latency_max > plain_max + 2.01) begin
      fail($sformatf("latency %.2f cycles with FEC, %.2f without", latency_max, plain_max));
    end
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "lock losses");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd0, "MARKER_ERRORS");
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'h3, 32'h1, "STATUS");
    if (!u_line.link.link_up) fail("link not up with FEC");
    check_codewords();
    check_decoder_counts("clean");
  endtask

  // symbol errors of every kind, counted against the model decoder
  task automatic test_fec_errors();
    int     spacing;
    longint last;
    int     kinds;

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 64;
    start_fec(spacing);
    send_random_frames(10);
    last = fec_sent;
    kinds = 0;

    // 1 to 16 symbols at random places
    for (int count = 1; count <= 16; count++) begin
      last = next_plain_codeword(2, last);
      error_count[last] = count;
      error_first[last] = -1;
      send_random_frames(2);
      kinds++;
    end

    // parity only, which no byte notices
    for (int count = 1; count <= 14; count += 3) begin
      last = next_plain_codeword(2, last);
      error_count[last] = count;
      error_first[last] = FEC_K;
      send_random_frames(2);
      kinds++;
    end

    // the symbol that holds the header bit of a transcoded block
    for (int x = 1; x < FEC_XBLOCKS; x += 3) begin
      last = next_plain_codeword(2, last);
      error_count[last] = 1;
      error_first[last] = (FEC_XBLOCK_BITS * x) / FEC_SYMBOL_BITS;
      send_random_frames(2);
      kinds++;
    end

    // a bit of a start block's type
    for (int i = 0; i < 4; i++) begin
      last = next_plain_codeword(2, last);
      error_start[last] = 1'b1;
      send_random_frames(3);
    end
    while (fec_sent <= last + 4) send_random_frames(1);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    if (start_errors != 4) fail($sformatf("%0d of 4 start block errors placed", start_errors));
    match_frames(1'b0, bits_sent);
    check_decoder_counts("symbol errors");
    check_codewords();
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd0, "MARKER_ERRORS");
    if (u_line.link.hi_ber) fail("HI_SER with the default window");
  endtask

  // codeword marks of the line beats against the model's codeword boundaries and syndromes
  function automatic longint codeword_of(longint bit_index);
    longint number;
    number = (bit_index - cw_first_bit[0]) / FEC_CODEWORD_BITS;
    if (!cw_first_bit.exists(number) || cw_first_bit[number] > bit_index ||
        cw_first_bit[number] + FEC_CODEWORD_BITS <= bit_index) begin
      return -1;
    end
    return number;
  endfunction

  // the words of a codeword are those whose last bit it holds
  function automatic longint word_of(longint bit_index);
    return (bit_index - stream_offset) / W;
  endfunction

  function automatic longint last_word_of(longint number);
    return (cw_first_bit[number] + FEC_CODEWORD_BITS - W - stream_offset) / W;
  endfunction

  task automatic check_marks(output int checked_beats, output int bad_checks,
                             output int delay_max);
    longint base;
    longint seq;
    bit     known;
    longint pending_cw    [$];
    longint pending_cycle [$];
    int     position;
    int     checks;
    int     lasts;

    // clean frames by their bytes
    position = 0;
    foreach (received[r]) begin
      for (int i = position; i < expected.size() && i < position + 64; i++) begin
        if (same_bytes(expected[i], received[r])) begin
          received[r].match = i;
          position = i + 1;
          break;
        end
      end
    end

    // codeword of the first beat, from the first byte placed
    known = 1'b0;
    base = 0;
    seq = 0;
    foreach (beat_log[n]) begin
      beat_c entry;
      entry = beat_log[n];
      if (entry.beat.count != 0 && entry.frame != null && entry.frame.match >= 0) begin
        longint number;
        number = codeword_of(expected[entry.frame.match].bit_end[entry.first]);
        if (number >= 0) begin
          known = 1'b1;
          base  = number - seq;
          break;
        end
      end
      if (entry.beat.cw_last) seq++;
    end

    seq = 0;
    checked_beats = 0;
    bad_checks = 0;
    delay_max = 0;
    checks = 0;
    lasts = 0;
    foreach (beat_log[n]) begin
      beat_c          entry;
      dzh_line_beat_t beat;
      bit             own;
      entry = beat_log[n];
      beat  = entry.beat;
      if (!beat.fec) begin
        fail($sformatf("beat %0d without fec in lock", n));
        continue;
      end

      // bytes of the beat, each in the codeword the marks say
      if (known && beat.count != 0 && entry.frame != null && entry.frame.match >= 0) begin
        frame_c sent;
        longint number;
        longint last_bit;
        int     last_byte;
        sent = expected[entry.frame.match];
        last_byte = entry.first + int'(beat.count) - 1;
        for (int i = entry.first; i <= last_byte; i++) begin
          number = codeword_of(sent.bit_end[i]);
          if (number != base + seq) begin
            fail($sformatf("beat %0d holds a byte of codeword %0d, the marks give %0d", n, number,
                           base + seq));
          end
        end
        last_bit = sent.bit_end[last_byte];
        number = codeword_of(last_bit);
        if (number >= 0) begin
          if (longint'(beat.cw_left) != last_word_of(number) - word_of(last_bit)) begin
            fail($sformatf("beat %0d cw_left %0d, model %0d", n, beat.cw_left,
                           last_word_of(number) - word_of(last_bit)));
          end
          if (int'(beat.cw_block) != sent.block[last_byte]) begin
            fail($sformatf("beat %0d cw_block %0d, model %0d", n, beat.cw_block,
                           sent.block[last_byte]));
          end
          if (beat.cw_marker != cw_model_marker[number]) begin
            fail($sformatf("beat %0d cw_marker %0d, model %0d", n, beat.cw_marker,
                           cw_model_marker[number]));
          end
        end
        checked_beats++;
      end

      // the oldest codeword whose last word has passed, or the beat's own
      own = 1'b0;
      if (beat.cw_check) begin
        checks++;
        if (pending_cw.size() == 0 && !beat.cw_last && lasts == 0) begin
          // the end of its codeword came before the log
          checks--;
        end else if (pending_cw.size() == 0 && !beat.cw_last) begin
          fail($sformatf("beat %0d checks with no codeword ended", n));
        end else begin
          longint number;
          longint delay;
          if (pending_cw.size() == 0) begin
            own    = 1'b1;
            number = base + seq;
            delay  = 0;
          end else begin
            number = base + pending_cw.pop_front();
            delay  = entry.cycle - pending_cycle.pop_front();
          end
          if (delay > delay_max) delay_max = int'(delay);
          if (delay > 6) begin
            fail($sformatf("check of codeword %0d %0d cycles after its end", number, delay));
          end
          if (!known || !cw_model_bad.exists(number)) begin
            fail($sformatf("check of codeword %0d, which the model did not send", number));
          end else if (beat.cw_bad != cw_model_bad[number]) begin
            fail($sformatf("codeword %0d checked bad %0d, model %0d", number, beat.cw_bad,
                           cw_model_bad[number]));
          end
          if (beat.cw_bad) bad_checks++;
        end
      end else if (beat.cw_bad) begin
        fail($sformatf("beat %0d bad without a check", n));
      end
      if (beat.cw_last) begin
        lasts++;
        if (pending_cw.size() != 0) fail($sformatf("beat %0d ends a codeword before a check", n));
        if (!own) begin
          pending_cw.push_back(seq);
          pending_cycle.push_back(entry.cycle);
        end
        if (beat.cw_left != 0) fail($sformatf("beat %0d cw_last with cw_left %0d", n, beat.cw_left));
        seq++;
      end
    end
    if (!known) fail("no beat placed in a codeword");
    if (pending_cw.size() > 1) fail("checks missing at the end");
    $display("marks: %0d beats placed, %0d codeword ends, %0d checks, %0d bad", checked_beats, lasts,
             checks, bad_checks);
  endtask

  // random symbol errors in about a third of the codewords, some past the decoder's reach
  task automatic test_fec_marks(int count);
    int     spacing;
    longint number;
    int     placed;
    int     bad_checks;
    int     delay_max;

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 64;
    start_fec(spacing);
    send_idle(400);
    wait_sent(20);
    repeat (20) @(posedge clk);
    expected.delete();
    received.delete();
    beat_log.delete();
    mark_log = 1'b1;
    number = fec_sent + 2;
    for (int i = 0; i < count; i++) begin
      while (number < fec_sent + 8) begin
        if (number % longint'(fec_spacing) != 0 && pick(0, 2) == 0) begin
          error_count[number] = pick(0, 3) == 0 ? pick(8, 12) : pick(1, 7);
          error_first[number] = -1;
        end
        number++;
      end
      if (pick(0, 9) == 0) send_frame(pick(1000, 1500));
      else send_frame(pick(60, 300));
    end
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    mark_log = 1'b0;
    check_marks(placed, bad_checks, delay_max);
    $display("CW_CHECK delay at the line beats: at most %0d cycles after cw_last", delay_max);
    if (placed < count) fail($sformatf("only %0d beats placed for %0d frames", placed, count));
    if (bad_checks < 10) fail($sformatf("only %0d bad checks", bad_checks));
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");
    if (cuts != 0) fail($sformatf("%0d cuts", cuts));
  endtask

  // HI_SER with a window of 64 codewords and a limit of 6 symbols
  task automatic ser_burst(int count, int second, int gap, output longint burst);
    longint number;
    number = next_plain_codeword(2, fec_sent);
    burst = number;
    error_count[number] = count;
    error_first[number] = -1;
    number = next_plain_codeword(gap, number + gap - 1);
    if (second > 0) begin
      error_count[number] = second;
      error_first[number] = -1;
      number = next_plain_codeword(gap, number + gap - 1);
    end
    while (fec_sent <= number) send_idle(64);
    wait_sent(10);
    repeat (200) @(posedge clk);
  endtask

  task automatic quiet_windows(int windows);
    longint target;
    target = fec_sent + longint'(64 * windows);
    while (fec_sent < target) send_idle(64);
    wait_sent(0);
    repeat (200) @(posedge clk);
  endtask

  task automatic test_fec_ser();
    longint burst;
    int     rises;
    int     weight;

    csr_write(fec_addr(PORT, FEC_SER), {16'd6, 16'd64});
    start_fec(16);
    send_random_frames(5);

    // exactly the limit in one codeword
    rises = ber_rise.size();
    ser_burst(6, 0, 1, burst);
    quiet_windows(2);
    if (ber_rise.size() != rises) fail("HI_SER with 6 symbol errors in a window");

    // one more asserts it, and a clean window clears it
    ser_burst(7, 0, 1, burst);
    if (ber_rise.size() != rises + 1) fail("no HI_SER with 7 symbol errors in one codeword");
    if (u_line.link.link_up) fail("link up with HI_SER");
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'h3, 32'h3, "STATUS with HI_SER");
    csr_expect(reg_addr(PORT, PCS_RX_STATUS), 32'h13, 32'h03, "PCS STATUS with HI_SER");
    quiet_windows(3);
    if (u_line.link.hi_ber) fail("HI_SER not cleared after a clean window");
    if (!u_line.link.link_up) fail("link not up after HI_SER");

    // an uncorrectable codeword weighs 8
    rises = ber_rise.size();
    ser_burst(16, 0, 1, burst);
    weight = (burst < ser_weight.size()) ? ser_weight[burst] : -1;
    $display("codeword with 16 symbol errors weighs %0d", weight);
    if ((ber_rise.size() != rises) != (weight > 6)) begin
      fail($sformatf("HI_SER %0d after a codeword of weight %0d", ber_rise.size() - rises, weight));
    end
    quiet_windows(3);

    // 3 and 4 in one window, unless the pair straddles a window end, when it is sent again
    rises = ber_rise.size();
    ser_burst(3, 4, 4, burst);
    if (ber_rise.size() == rises) ser_burst(3, 4, 4, burst);
    if (ber_rise.size() == rises) fail("no HI_SER with 7 symbol errors in two codewords");
    quiet_windows(3);
    if (u_line.link.hi_ber) fail("HI_SER not cleared");

    send_random_frames(20);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b0, bits_sent);
    check_decoder_counts("HI_SER");
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");
  endtask

  // a CTRL.FEC write in the middle of a frame cuts it and restarts lock, both ways
  task automatic test_fec_mode();
    int cuts_before;
    fec_spacing = 8;
    csr_write(fec_addr(PORT, FEC_SPACING), 32'd8);
    send_random_frames(20);
    cuts_before = cuts;
    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h3);
        repeat (8) @(posedge rx_clk);
        line_fec(1'b1);
      end
    join
    wait_align("after FEC was set in a frame");
    lock_regained();
    send_random_frames(30);
    wait_sent(20);
    if (cuts != cuts_before + 1) fail("the frame in progress was not cut when FEC was set");
    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h1);
        repeat (8) @(posedge rx_clk);
        line_fec(1'b0);
      end
    join
    wait_lock("after FEC was cleared in a frame");
    lock_regained();
    send_random_frames(30);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    if (cuts != cuts_before + 2) fail("the frame in progress was not cut when FEC was cleared");
    match_frames(1'b0, bits_sent);
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "no lock loss counted for a mode change");
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "no alignment loss counted");
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'h3, 32'h0, "no alignment lock with FEC off");
  endtask

  // rx_rst and rst in the middle of a frame with FEC, an access in the first cycle after each
  task automatic test_fec_resets();
    logic [31:0] data;
    longint      at;

    start_fec(4);
    send_random_frames(20);
    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        at = bits_sent;
        impaired.push_back('{first: at - 40 * W, last: at + recover_bits()});
        rx_rst <= 1'b1;
        repeat (3) @(posedge rx_clk);
        rx_rst <= 1'b0;
        csr_read(fec_addr(PORT, FEC_STATUS), data);
        if (data[FEC_STATUS_ALIGN_LOCK_LSB]) fail("alignment lock reported right after rx_rst");
      end
    join
    repeat (40) @(posedge clk);
    if (cuts != 1) fail($sformatf("%0d frames cut after rx_rst, expected 1", cuts));
    wait_align("after rx_rst");
    lock_regained();
    send_random_frames(30);
    wait_sent(20);
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "rx_rst is no alignment loss");

    fork
      send_frame(1400);
      begin
        wait_pushed(700);
        at = bits_sent;
        impaired.push_back('{first: at - 40 * W, last: at + recover_bits()});
        @(posedge clk);
        rst <= 1'b1;
        csr_write(fec_addr(PORT, FEC_SER), 32'h00050010);
        repeat (4) @(posedge clk);
        if (u_line.beat.valid) fail("beat valid in reset");

        // a read in the first cycle after the reset
        rst <= 1'b0;
        csr_read(fec_addr(PORT, FEC_SPACING), data);
        if (data != FEC_SPACING_RESET) fail($sformatf("first read after core reset gave 0x%08h", data));
      end
    join
    csr_expect(fec_addr(PORT, FEC_SER), 32'hffffffff, FEC_SER_RESET, "SER write in reset ignored");
    csr_expect(reg_addr(PORT, PCS_RX_CTRL), 32'hffffffff, 32'h0, "CTRL after core reset");
    csr_expect(fec_addr(PORT, FEC_CODEWORDS), 32'hffffffff, 32'h0, "CODEWORDS after core reset");

    // rst took CTRL back to 10G without FEC, so both are set again while the line runs on
    csr_write(fec_addr(PORT, FEC_SPACING), 32'd4);
    csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h3);
    wait_align("after core reset");
    lock_regained();
    send_random_frames(40);
    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    if (beats_in_reset != 0) fail("beats during core reset");
    if (cuts != 1) fail("a core reset cut a frame");
    $display("FIFO restart: %0d cycles after rx_rst, %0d cycles after core_rst", restart_rx,
             restart_core);
    match_frames(1'b0, bits_sent);
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "ALIGN_LOSSES");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd0, "MARKER_ERRORS");
    expect_counter(PCS_RX_ERRORED_BLOCKS, 0, "errored blocks");
  endtask

  // beats with bytes or a start, kept only while watch_bytes is set
  bit      watch_bytes;
  realtime byte_beats[$];

  initial begin
    watch_bytes = 1'b0;
    forever begin
      @(posedge clk);
      if (watch_bytes && !rst && u_line.beat.valid &&
          (u_line.beat.count != 0 || u_line.beat.start)) begin
        byte_beats.push_back($realtime);
      end
    end
  end

  // CTRL.FEC cleared and set again at a phase that steps across a marker, every relock after the
  // second marker that follows the set
  task automatic test_fec_align_restart(int rounds);
    bit traffic_done;

    fec_spacing = 4;
    start_fec(4);
    send_idle(8 * 80);
    wait_sent(10);
    watch_bytes = 1'b1;
    traffic_done = 1'b0;

    fork
      while (!traffic_done) send_random_frames(1);
      begin
        for (int round = 0; round < rounds; round++) begin
          int          phase;
          longint      period;
          longint      target;
          realtime     cleared;
          realtime     set;
          realtime     locked_read;
          realtime     judged;
          realtime     rise;
          realtime     fall;
          logic [31:0] data;
          int          found;
          int          count;
          int          early;

          // the word phase of the clear against the next marker's bit 0
          phase = round - 4;
          period = longint'(fec_spacing) * FEC_CODEWORD_BITS;
          target = marker_end[$] - FEC_XBLOCK_BITS + 1;
          while (target + longint'((phase - 8) * W) <= bits_sent) target += period;
          while (bits_sent <= target + longint'(phase * W)) @(posedge rx_clk);

          // FEC off for 16 rx_clk cycles with the line left in FEC form
          impaired.push_back('{first: bits_sent - 40 * W, last: bits_sent + recover_bits()});
          cleared = $realtime;
          csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h1);
          repeat (16) @(posedge rx_clk);
          set = $realtime;
          csr_write(reg_addr(PORT, PCS_RX_CTRL), 32'h3);

          // Lock is seen to fall before STATUS is polled, so that the lock shown from before the
          // clear is not taken for the new one.
          count = 0;
          while (first_after(lock_fall, cleared) < 0.0 && count < 60) begin
            @(posedge clk);
            count++;
          end
          locked_read = -1.0;
          count = 0;
          do begin
            csr_read(fec_addr(PORT, FEC_STATUS), data);
            if (data[FEC_STATUS_ALIGN_LOCK_LSB] && locked_read < 0.0) locked_read = $realtime;
            count++;
          end while (!(data[FEC_STATUS_ALIGN_LOCK_LSB] && u_line.link.block_lock) &&
                     count < align_cycles() / 2);
          if (!u_line.link.block_lock || locked_read < 0.0) begin
            fail($sformatf("round %0d: no alignment lock after FEC was set again", round));
            break;
          end
          lock_regained();
          repeat (2) @(posedge clk);

          // the search finds the first marker that arrives after the set, the next one gains lock
          found = -1;
          for (int k = marker_end.size() - 1; k >= 0; k--) begin
            realtime start;
            start = bit_time(marker_end[k] - FEC_XBLOCK_BITS + 1);
            if (start >= 0.0 && start > set) found = k;
            else if (start >= 0.0) break;
          end
          if (found < 1) begin
            fail($sformatf("round %0d: lock without a marker after the set", round));
            break;
          end
          if (found + 1 >= marker_end.size()) begin
            judged = bit_time(marker_end[found] - FEC_XBLOCK_BITS + 320);
            fail($sformatf("round %0d phase %0d: lock %.2f cycles after bit 319 of the first marker",
                           round, phase, (first_after(lock_rise, cleared) - judged) / CORE_PERIOD));
            break;
          end

          // the set must be clear of both markers, or the search start is not known to the cycle
          if (bit_time(marker_end[found] - FEC_XBLOCK_BITS + 1) < set + 60.0 * CORE_PERIOD ||
              bit_time(marker_end[found-1] - FEC_XBLOCK_BITS + 1) > set - 10.0 * CORE_PERIOD) begin
            fail($sformatf("round %0d: the set of CTRL.FEC is too close to a marker", round));
          end

          fall = first_after(lock_fall, cleared);
          rise = first_after(lock_rise, cleared);
          if (fall < 0.0 || fall > cleared + 60.0 * CORE_PERIOD) begin
            fail($sformatf("round %0d: lock held when FEC was cleared", round));
          end
          check_marker_time(rise, found + 1, $sformatf("round %0d phase %0d lock", round, phase));

          // The decision on the second marker is made 4 edges after the word with its bit 319,
          // so neither STATUS nor the beats can show it before then.
          judged = bit_time(marker_end[found+1] - FEC_XBLOCK_BITS + 320);
          if (locked_read < judged + 4.0 * CORE_PERIOD) begin
            fail($sformatf("round %0d: ALIGN_LOCK read %.2f cycles after bit 319 of the marker",
                           round, (locked_read - judged) / CORE_PERIOD));
          end
          early = 0;
          foreach (byte_beats[i]) begin
            if (byte_beats[i] > set + 40.0 * CORE_PERIOD &&
                byte_beats[i] < judged + 4.0 * CORE_PERIOD) begin
              early++;
            end
          end
          if (early != 0) fail($sformatf("round %0d: %0d beats with bytes before lock", round, early));
          byte_beats.delete();
        end
        traffic_done = 1'b1;
      end
    join
    watch_bytes = 1'b0;

    send_idle(200);
    wait_sent(50);
    repeat (20) @(posedge clk);
    match_frames(1'b0, bits_sent);
    csr_expect(fec_addr(PORT, FEC_ALIGN_LOSSES), 32'hffffffff, 32'd0, "no alignment loss counted");
    csr_expect(fec_addr(PORT, FEC_MARKER_ERRORS), 32'hffffffff, 32'd0, "MARKER_ERRORS");
  endtask

  // reset values and read-back of the FEC block and CTRL.FEC, which has no effect at 10G
  task automatic test_fec_regs();
    int falls;
    csr_expect(fec_addr(PORT, FEC_STATUS), 32'hffffffff, FEC_STATUS_RESET, "STATUS reset");
    csr_expect(fec_addr(PORT, FEC_SPACING), 32'hffffffff, FEC_SPACING_RESET, "SPACING reset");
    csr_expect(fec_addr(PORT, FEC_SER), 32'hffffffff, FEC_SER_RESET, "SER reset");
    for (int a = FEC_CODEWORDS; a <= FEC_MARKER_ERRORS; a += 4) begin
      csr_expect(fec_addr(PORT, 16'(a)), 32'hffffffff, 32'h0, $sformatf("counter 0x%02h reset", a));
    end
    csr_expect(fec_addr(PORT + 1, FEC_SPACING), 32'hffffffff, 32'h0, "other port reads zero");
    csr_expect(fec_addr(PORT, 16'h0c), 32'hffffffff, 32'h0, "hole at 0x0c reads zero");

    csr_write(fec_addr(PORT, FEC_SPACING), 32'hffffffff);
    csr_expect(fec_addr(PORT, FEC_SPACING), 32'hffffffff, 32'h000007ff, "SPACING field");
    csr_write(fec_addr(PORT, FEC_SPACING), 32'd3);
    csr_expect(fec_addr(PORT, FEC_SPACING), 32'hffffffff, 32'd3, "SPACING below 4 reads back");
    csr_write(fec_addr(PORT, FEC_SER), 32'hffffffff);
    csr_expect(fec_addr(PORT, FEC_SER), 32'hffffffff, 32'hffffffff, "SER fields");
    csr_write(fec_addr(PORT, FEC_SER), 32'h00070009);
    csr_expect(fec_addr(PORT, FEC_SER), 32'hffffffff, 32'h00070009, "SER write");
    csr_write(fec_addr(PORT, FEC_CODEWORDS), 32'hffffffff);
    csr_expect(fec_addr(PORT, FEC_CODEWORDS), 32'hffffffff, 32'h0, "CODEWORDS is read-only");

    // At 10G FEC reads back and the port stays a 64B/66B port. The large build restarts block
    // lock on every change of CTRL.FEC, the small build ignores it.
    for (int round = 0; round < 2; round++) begin
      logic [31:0] value;
      value = (round == 0) ? 32'h2 : 32'h0;
      falls = lock_fall.size();
      csr_write(reg_addr(PORT, PCS_RX_CTRL), (round == 0) ? 32'hfffffffe : 32'h0);
      csr_expect(reg_addr(PORT, PCS_RX_CTRL), 32'hffffffff, value, "CTRL.FEC read-back");
      if (HAS_25G) begin
        impaired.push_back('{first: bits_sent - 40 * W, last: bits_sent + longint'(400 * W)});
        repeat (8) @(posedge rx_clk);
        wait_unlocked("after a CTRL.FEC change at 10G");
        wait_lock("after a CTRL.FEC change at 10G");
        lock_regained();
      end
      send_random_frames(20);
      send_idle(200);
      wait_sent(50);
      repeat (20) @(posedge clk);
      if (lock_fall.size() != falls + (HAS_25G ? 1 : 0)) begin
        fail($sformatf("%0d lock losses on a CTRL.FEC change at 10G", lock_fall.size() - falls));
      end
      csr_expect(fec_addr(PORT, FEC_STATUS), 32'hffffffff, 32'h0, "STATUS with FEC at 10G");
      csr_expect(fec_addr(PORT, FEC_CODEWORDS), 32'hffffffff, 32'h0, "CODEWORDS with FEC at 10G");
    end
    match_frames(1'b0, bits_sent);
    expect_counter(PCS_RX_LOCK_LOSSES, 0, "lock losses");
    csr_write(fec_addr(PORT, FEC_SER), FEC_SER_RESET);
    csr_write(fec_addr(PORT, FEC_SPACING), FEC_SPACING_RESET);
  endtask

  initial begin
    rst = 1'b1;
    rx_rst = 1'b1;
    #1;
    start_up();
    case (test_name)
      "frames": test_frames(400);
      "long": test_frames(1500);
      "merge": test_merge(300);
      "impairments": test_impairments();
      "framing": test_framing();
      "resets": test_resets();
      "status": test_status();
      "restart": test_restart(8);
      "fec_align": test_fec_align();
      "fec_align_restart": test_fec_align_restart(24);
      "fec_frames": test_fec_frames(300);
      "fec_errors": test_fec_errors();
      "fec_marks": test_fec_marks(400);
      "fec_ser": test_fec_ser();
      "fec_mode": test_fec_mode();
      "fec_resets": test_fec_resets();
      "fec_regs": test_fec_regs();
      default: fail({"unknown test ", test_name});
    endcase
    report_counters();
    check_csr_requests();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
