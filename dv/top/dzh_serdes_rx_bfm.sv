module dzh_serdes_rx_bfm
  import dzh_pkg::*;
  import dzh_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    output logic                clk,
    output logic                rst,
    output logic [SERDES_W-1:0] word
);

  logic    [255:0] gearbox;
  int              gearbox_bits;
  logic    [ 57:0] scrambler;

  // character stream state
  tb_frame         frame;
  int              frame_pos;
  longint          char_pos;
  longint          next_start;
  int              deficit;

  // frame bytes waiting in the gearbox for their sample time
  int              byte_bits    [$];
  tb_frame         byte_frames  [$];
  int              sof_bits     [$];
  tb_frame         sof_frames   [$];

  realtime         period;

  // FIFO entries as the decoder classifies them, by the last bit of each mark
  localparam int MARK_BYTE = 0;
  localparam int MARK_START = 1;
  localparam int MARK_END = 2;
  localparam int MARK_EVENT = 3;
  localparam longint CORE_HALF_FS = longint'(CORE_HALF * 1000.0);

  int              mark_bits    [$];
  int              mark_kinds   [$];
  tb_frame         mark_frames  [$];

  // entries of the last three words, written at the third rx_clk edge
  int              entry_bytes  [$];
  int              entry_head   [$];
  bit              entry_ends   [$];
  bit              entry_event  [$];
  tb_frame         entry_starts [$];

  // reader state after the last entry written
  longint          written;
  longint          last_read;
  bit              last_open;
  int              last_bytes;
  longint          read_done    [$];
  longint          read_count;
  longint          gray_count;
  longint          gray_edge;
  longint          gray_sync    [2];

  // words handed to the port, for the check at the sampling edge
  logic   [SERDES_W-1:0] driven_words [$];
  realtime               driven_times [$];
  bit                    driving;

  initial begin
    clk = 0;
    rst = 1;
    word = '0;
    gearbox = '0;
    gearbox_bits = 0;
    scrambler = 58'($urandom) << 26 ^ 58'($urandom);
    char_pos = 0;
    next_start = 0;
    deficit = 0;
    frame = null;
    rx_ipg[PORT] = 12;
    written = 0;
    last_read = -1;
    last_open = 0;
    last_bytes = 0;
    read_count = 0;
    gray_count = 0;
    gray_edge = -1;
    gray_sync = '{0, 0};

    // random phase against core_clk unless a test set one at time zero
    #1;
    #((rx_phase_ps[PORT] != 0) ? real'(rx_phase_ps[PORT]) : real'($urandom_range(3000, 1)));
    forever begin
      period = CORE_PERIOD * (1.0 - rx_ppm[PORT] * 1.0e-6);
      #(period / 2.0) clk = ~clk;
    end
  end

  // A frame with align_byte set waits in idle until that byte's last bit falls on bit
  // align_bit of its word. The start block being built begins at gearbox_bits, and bit 0 of
  // the gearbox is bit 0 of the next word, so the position holds at any fixed word width.
  function automatic bit aligned();
    tb_frame candidate = rx_queue[PORT][0];
    longint c, bit_pos;
    if (candidate.align_byte < 0) return 1;
    c = char_pos + 8 + candidate.align_byte;
    bit_pos = gearbox_bits + 66 * (c / 8 - char_pos / 8) + 2 + 8 * (c % 8) + 7;
    return bit_pos % word_bits(PORT) == candidate.align_bit;
  endfunction

  // Core edge k rises at CORE_HALF + k x CORE_PERIOD, exact in femtoseconds, so edges are found
  // in integer time. An edge at the same instant as the sample does not follow it.
  function automatic longint core_edge_after(longint sample_fs);
    if (sample_fs < CORE_HALF_FS) return 0;
    return (sample_fs - CORE_HALF_FS) / (2 * CORE_HALF_FS) + 1;
  endfunction

  function automatic void add_mark(int kind, int bit_pos, tb_frame owner);
    mark_kinds.push_back(kind);
    mark_bits.push_back(bit_pos);
    mark_frames.push_back(owner);
  endfunction

  // The entry of the word sampled at edge e is written at edge e + 2, now. Its start beat is
  // placed by the reader rules: visible two core edges after the first edge past the write, read
  // no earlier than one cycle after the read before, merged into that read when allowed, and a
  // start after an end in one entry read one cycle after the end.
  function automatic void write_entry();
    longint now_fs = longint'($realtime * 1000.0);
    longint fill = written - gray_sync[1];
    longint last_edge;

    if (entry_bytes.size() == 3) begin
      int bytes = entry_bytes.pop_front();
      int head = entry_head.pop_front();
      bit ends = entry_ends.pop_front();
      bit counted = entry_event.pop_front();
      tb_frame starts = entry_starts.pop_front();
      bit empty = bytes == 0 && !ends && !counted && starts == null;

      // an empty entry is deleted at a fill of 6, and any entry is dropped when full
      if (fill < 8 && !(fill >= 6 && empty)) begin
        longint visible = core_edge_after(now_fs) + 2;
        written++;
        if (last_open && visible <= last_read && starts == null && last_bytes + bytes <= 16) begin
          last_open = 0;
        end else begin
          last_read = (visible > last_read + 1) ? visible : last_read + 1;
          last_bytes = bytes;
          if (starts != null && ends) begin
            last_read++;
            last_bytes = bytes - head;
          end
          if (starts != null) starts.sof_cycle = last_read;
          last_open = !ends || starts != null;
        end
        read_done.push_back(last_read);
      end
    end

    // The Gray read pointer moves one entry per cycle at most, and the write side samples it
    // through two flops, each edge taking the value of the core edges strictly before it.
    last_edge = core_edge_after(now_fs - 1) - 1;
    gray_sync[1] = gray_sync[0];
    while (gray_edge < last_edge) begin
      gray_edge++;
      while (read_done.size() > 0 && read_done[0] <= gray_edge) begin
        void'(read_done.pop_front());
        read_count++;
      end
      if (gray_count < read_count) gray_count++;
    end
    gray_sync[0] = gray_count;
  endfunction

  function automatic void next_char(output bit ctrl, output byte unsigned value, output int index);
    index = -1;
    if (frame != null) begin
      ctrl = 0;
      if (frame_pos == 1) index = -2;
      if (frame_pos < 7) value = 8'h55;
      else if (frame_pos == 7) value = 8'hd5;
      else if (frame_pos - 8 < frame.data.size()) begin
        index = frame_pos - 8;
        value = frame.data[index];
      end else begin
        ctrl  = 1;
        value = XC_TERM;
        rx_done.push_back(frame);
        frame = null;
        rx_current[PORT] = null;
        rx_frames_sent[PORT]++;
        next_start = char_pos + rx_ipg[PORT];

        // deficit idle count keeps starts on lanes 0 and 4 with a 12 byte mean gap
        if (next_start % 4 != 0) begin
          int over = int'(next_start % 4);
          if (deficit + over <= 3) begin
            next_start -= over;
            deficit += over;
          end else begin
            next_start += 4 - over;
            deficit = (deficit > 4 - over) ? deficit - (4 - over) : 0;
          end
        end
      end
      frame_pos++;
      rx_current_pos[PORT] = frame_pos;
    end else if (char_pos % 4 == 0 && char_pos >= next_start && rx_queue[PORT].size() > 0 &&
                 $realtime >= rx_queue[PORT][0].send_time && rst == 0 && aligned()) begin
      frame = rx_queue[PORT].pop_front();
      frame_pos = 1;
      rx_current[PORT] = frame;
      rx_current_pos[PORT] = 0;
      ctrl = 1;
      value = XC_START;
    end else begin
      ctrl  = 1;
      value = XC_IDLE;
    end
    char_pos++;
  endfunction

  // clause 49 block encoder; pbyte gives the payload byte of each lane
  function automatic void encode(input bit ctrl[8], input byte unsigned value[8],
                                 output logic [1:0] sync, output logic [63:0] payload,
                                 output int pbyte[8]);
    int term = -1;
    bit all_data = 1, all_idle = 1, tail_idle = 1;
    for (int j = 0; j < 8; j++) begin
      pbyte[j] = j;
      if (ctrl[j]) all_data = 0;
      if (!(ctrl[j] && value[j] == XC_IDLE)) all_idle = 0;
      if (term < 0 && ctrl[j] && value[j] == XC_TERM) term = j;
    end
    for (int j = term + 1; j < 8 && term >= 0; j++)
    if (!(ctrl[j] && value[j] == XC_IDLE)) tail_idle = 0;
    payload = '0;
    sync = SYNC_CTRL;

    if (all_data) begin
      sync = SYNC_DATA;
      for (int j = 0; j < 8; j++) payload[8*j+:8] = value[j];
    end else if (all_idle) begin
      payload[7:0] = 8'h1e;
    end else if (ctrl[0] && value[0] == XC_START) begin
      payload[7:0] = 8'h78;
      for (int j = 1; j < 8; j++) payload[8*j+:8] = value[j];
    end else if (ctrl[4] && value[4] == XC_START) begin
      payload[7:0] = 8'h33;
      for (int j = 5; j < 8; j++) payload[8*j+:8] = value[j];
    end else if (term >= 0 && tail_idle) begin
      byte unsigned types[8] = '{8'h87, 8'h99, 8'haa, 8'hb4, 8'hcc, 8'hd2, 8'he1, 8'hff};
      payload[7:0] = types[term];
      for (int j = 0; j < term; j++) begin
        payload[8*(j+1)+:8] = value[j];
        pbyte[j] = j + 1;
      end
    end else begin
      payload[7:0] = 8'h1e;
      for (int j = 0; j < 8; j++) payload[8+7*j+:7] = 7'h1e;
    end
  endfunction

  function automatic void append_block();
    bit ctrl[8];
    byte unsigned value[8];
    int index[8];
    int pbyte[8];
    logic [1:0] sync;
    logic [63:0] payload, scrambled;
    logic [255:0] block;
    int lanes[$];
    tb_frame owners[$];
    int sof_lanes[$];
    tb_frame lane_owners[8];

    for (int j = 0; j < 8; j++) begin
      tb_frame owner = frame;
      next_char(ctrl[j], value[j], index[j]);
      lane_owners[j] = owner;
      if (index[j] == -2 && owner != null) begin
        sof_frames.push_back(owner);
        sof_lanes.push_back(j);
      end
      if (index[j] >= 0 && owner != null) begin
        owners.push_back(owner);
        lanes.push_back(j);
      end
    end
    encode(ctrl, value, sync, payload, pbyte);

    // stream position of each frame byte's last bit, and of the first preamble byte
    foreach (sof_lanes[i]) sof_bits.push_back(gearbox_bits + 2 + 8 * pbyte[sof_lanes[i]] + 7);
    foreach (lanes[i]) begin
      byte_frames.push_back(owners[i]);
      byte_bits.push_back(gearbox_bits + 2 + 8 * pbyte[lanes[i]] + 7);
    end

    // the end mark goes with payload byte n of a terminate in lane n
    for (int j = 0; j < 8; j++) begin
      if (lane_owners[j] == null) continue;
      if (ctrl[j] && value[j] == XC_TERM) add_mark(MARK_END, gearbox_bits + 2 + 8 * j + 7, null);
      if (ctrl[j]) continue;
      if (index[j] == -2) add_mark(MARK_START, gearbox_bits + 2 + 8 * pbyte[j] + 7, lane_owners[j]);
      add_mark(MARK_BYTE, gearbox_bits + 2 + 8 * pbyte[j] + 7, lane_owners[j]);
    end

    // x^58 + x^39 + 1 scrambler, payload only
    for (int i = 0; i < 64; i++) begin
      scrambled[i] = payload[i] ^ scrambler[38] ^ scrambler[57];
      scrambler = {scrambler[56:0], scrambled[i]};
    end

    // A flip of scrambled bit 0 to 5 spoils bits b, b + 39 and b + 58 after the descrambler,
    // all in this block, so a flip never reaches a neighbouring block.
    if (sync == SYNC_DATA && owners.size() == 8 && owners[0] == owners[7] &&
        owners[0].flip_first >= 0 && index[0] >= owners[0].flip_first &&
        index[7] <= owners[0].flip_last) begin
      scrambled[$urandom_range(5)] ^= 1'b1;
      owners[0].flip_first = -1;
      owners[0].corrupt = 1;
    end else if (sync == SYNC_CTRL && payload[7:0] == 8'h1e && owners.size() == 0 &&
                 rx_idle_flips[PORT] > 0 && $urandom_range(rx_idle_flip_odds[PORT]) == 0) begin
      if ($urandom_range(3) == 0) sync = 2'b00;
      else scrambled[$urandom_range(5)] ^= 1'b1;
      rx_idle_flips[PORT]--;
      rx_idle_flipped[PORT]++;
      add_mark(MARK_EVENT, gearbox_bits + 65, null);
    end

    // a run of invalid sync headers drops lock without forming any control block
    if (rx_bad_headers[PORT] > 0) begin
      rx_bad_headers[PORT]--;
      sync = $urandom_range(1) ? 2'b00 : 2'b11;
      add_mark(MARK_EVENT, gearbox_bits + 65, null);
    end

    block = {190'd0, scrambled, sync};
    gearbox |= block << gearbox_bits;
    gearbox_bits += 66;
  endfunction

  always @(posedge clk) begin
    automatic int width = word_bits(PORT);
    logic [SERDES_W-1:0] out;

    write_entry();

    // a frame on the wire when rx_rst rises is abandoned, as by a partner that restarts
    if (rx_rst_cycles[PORT] > 0) begin
      rst <= 1;
      rx_rst_cycles[PORT]--;
      frame = null;
      rx_current[PORT] = null;
      mark_bits.delete();
      mark_kinds.delete();
      mark_frames.delete();
      foreach (entry_bytes[i]) begin
        entry_bytes[i] = 0;
        entry_ends[i] = 0;
        entry_event[i] = 0;
        entry_starts[i] = null;
      end
    end else begin
      rst <= 0;
    end

    while (gearbox_bits < width + 1) append_block();

    // a slip drops one bit of the stream
    if (rx_slip[PORT] > 0) begin
      rx_slip[PORT]--;
      gearbox >>= 1;
      gearbox_bits--;
      for (int i = 0; i < byte_bits.size(); i++) byte_bits[i]--;
      for (int i = 0; i < sof_bits.size(); i++) sof_bits[i]--;
      for (int i = 0; i < mark_bits.size(); i++) mark_bits[i]--;
    end

    out = SERDES_W'(gearbox & ((256'd1 << width) - 1));
    if (rx_error_words[PORT] > 0 && $urandom_range(rx_error_words[PORT] - 1) == 0)
      out[$urandom_range(width-1)] ^= 1'b1;
    word <= out;
    driven_words.push_back(out);
    driven_times.push_back($realtime);
    rx_words_generated[PORT]++;
    rx_words_waiting[PORT] = driven_times.size();
    gearbox >>= width;
    gearbox_bits -= width;

    // the word is sampled at the next rx_clk edge
    while (byte_bits.size() > 0 && byte_bits[0] < width) begin
      automatic tb_frame owner = byte_frames.pop_front();
      void'(byte_bits.pop_front());
      owner.byte_time.push_back($realtime + period);
    end
    for (int i = 0; i < byte_bits.size(); i++) byte_bits[i] -= width;

    while (sof_bits.size() > 0 && sof_bits[0] < width) begin
      automatic tb_frame owner = sof_frames.pop_front();
      void'(sof_bits.pop_front());
      owner.sof_time = $realtime + period;
    end
    for (int i = 0; i < sof_bits.size(); i++) sof_bits[i] -= width;

    // entry of this word
    begin
      automatic int bytes = 0;
      automatic int head = 0;
      automatic bit ends = 0;
      automatic bit counted = 0;
      automatic tb_frame starts = null;
      while (mark_bits.size() > 0 && mark_bits[0] < width) begin
        automatic int kind = mark_kinds.pop_front();
        automatic tb_frame owner = mark_frames.pop_front();
        void'(mark_bits.pop_front());
        case (kind)
          MARK_BYTE: bytes++;
          MARK_START: begin
            starts = owner;
            head = bytes;
          end
          MARK_END: ends = 1;
          default: counted = 1;
        endcase
      end
      for (int i = 0; i < mark_bits.size(); i++) mark_bits[i] -= width;
      entry_bytes.push_back(bytes);
      entry_head.push_back(head);
      entry_ends.push_back(ends);
      entry_event.push_back(counted);
      entry_starts.push_back(starts);
    end
  end

  // A word generated at one edge is due at the next, where the port samples it. Both blocks run
  // at the same edge in either order, so a word counts as due only if it was generated earlier.
  always @(posedge clk) begin
    automatic int due = 0;
    logic [SERDES_W-1:0] expected;
    while (driven_times.size() != 0 && driven_times[0] < $realtime) begin
      expected = driven_words.pop_front();
      void'(driven_times.pop_front());
      due++;
    end
    if (due == 1 && word === expected) begin
      rx_words_driven[PORT]++;
      driving = 1;
    end else if (due != 0 || driving) begin
      rx_word_errors[PORT]++;
      if (rx_word_errors[PORT] <= 5)
        tb_error($sformatf("port %0d: %0d words due at this rx_clk edge, sampled %h, last due %h",
                           PORT, due, word, expected));
    end
    rx_words_waiting[PORT] = driven_times.size();
  end

endmodule
