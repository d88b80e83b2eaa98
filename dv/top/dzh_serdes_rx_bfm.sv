module dzh_serdes_rx_bfm
  import dzh_pkg::*;
  import dzh_tb_pkg::*;
  import dzh_fec_model_pkg::*;
#(
    parameter int PORT = 0
) (
    output logic                clk,
    output logic                rst,
    output logic [SERDES_W-1:0] word
);

  logic   [1023:0] gearbox;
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

  // read cycle of every byte, preamble included, and of the end of each frame, by frame id,
  // kept only when a test asks for them
  class entry_frames;
    tb_frame owners[$];
    tb_frame ended;
  endclass

  bit              keep_reads;
  entry_frames     entry_info   [$];
  tb_frame         last_byte_owner;
  longint          byte_reads   [int][$];
  longint          end_reads    [int];

  // words handed to the port, for the check at the sampling edge
  logic   [SERDES_W-1:0] driven_words [$];
  realtime               driven_times [$];
  bit                    driving;

  // RS-FEC mode, codewords numbered from the first ever sent
  bit              fec_on;
  bit              fec_change;
  bit              fec_want;
  int              fec_want_spacing;
  int              fec_spacing = 1024;
  longint          fec_origin;
  longint          fec_next;
  longint          fec_current;
  int              fec_xcount;
  fec_message_t    fec_message;
  fec_codeword_t   fec_errors   [longint];

  // rx_clk stages that FEC mode adds in front of the FIFO write
  int              fec_entry_delay = 1;

  // blocks of the group being transcoded, and their marks at 66 x block + bit
  fec_block_t      fec_group    [4];
  int              fec_group_size;
  int              group_byte_at     [$];
  tb_frame         group_byte_frames [$];
  int              group_sof_at      [$];
  tb_frame         group_sof_frames  [$];
  int              group_mark_at     [$];
  int              group_mark_kinds  [$];
  tb_frame         group_mark_frames [$];
  tb_frame         group_term_frames [$];

  // codewords on the wire as sent, by the stream position of their first bit
  longint          stream_base;
  longint          sent_start   [$];
  fec_codeword_t   sent_bits    [$];
  bit              sent_marker  [$];
  longint          sent_number  [$];

  // what the receiver must count, for codewords whose last word was driven
  int              fec_codewords;
  int              fec_corrected;
  int              fec_corrected_symbols;
  int              fec_uncorrectable;
  int              fec_markers;
  int              fec_bad_markers;
  int              fec_invalid_groups;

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
    stream_base = 0;
    rx_cw_checked[PORT] = -1;
    rx_cw_open[PORT] = -1;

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
    if (candidate.end_codeword && fec_on) return ends_codeword(candidate);
    if (candidate.align_byte < 0) return 1;
    c = char_pos + 8 + candidate.align_byte;
    if (fec_on) bit_pos = fec_aligned_position(candidate, c);
    else bit_pos = gearbox_bits + 66 * (c / 8 - char_pos / 8) + 2 + 8 * (c % 8) + 7;
    return bit_pos % word_bits(PORT) == candidate.align_bit;
  endfunction

  // The last byte must be lane 7 of the last block of the last transcoded block of a codeword,
  // counted over the groups ahead as the codewords and markers come.
  function automatic bit ends_codeword(tb_frame candidate);
    longint c = char_pos + 8 + candidate.data.size() - 1;
    int slot = fec_group_size + int'(c / 8 - char_pos / 8);
    int xcount = fec_xcount;
    longint number = fec_current;
    if (c % 8 != 7 || slot % 4 != 3) return 0;
    advance_groups(slot / 4, xcount, number);
    return xcount == FEC_XBLOCKS - 1;
  endfunction

  // transcoded block count and codeword number after the given groups, markers included
  function automatic void advance_groups(int groups, inout int xcount, inout longint number);
    for (int g = 0; g < groups; g++) begin
      xcount++;
      if (xcount == FEC_XBLOCKS) begin
        xcount = 0;
        number++;
        if ((number - fec_origin) % fec_spacing == 0) xcount = 1;
      end
    end
  endfunction

  // In FEC mode the byte's position depends on the kinds of the blocks in its group and on
  // the parity and markers ahead. The start block is block 0 and the terminate block ends it.
  function automatic longint fec_aligned_position(tb_frame candidate, longint c);
    longint term = (char_pos + 8 + candidate.data.size()) / 8 - char_pos / 8;
    longint ahead = c / 8 - char_pos / 8;
    int slot = fec_group_size + int'(ahead);
    int group = slot / 4;
    int lane = int'(c % 8);
    int first = 4;
    int payload_bit = (ahead == term) ? 8 * (lane + 1) + 7 : 8 * lane + 7;
    bit all_data = 1;
    longint pos = gearbox_bits;
    int xcount = fec_xcount;
    longint number = fec_current;

    for (int q = 0; q < 4; q++) begin
      longint k = 4 * group + q - fec_group_size;
      bit control = (k < 0) ? fec_group[4*group+q][1:0] != FEC_SYNC_DATA : (k == 0 || k >= term);
      if (control && first == 4) first = q;
      if (control) all_data = 0;
    end

    for (int g = 0; g < group; g++) begin
      pos += FEC_XBLOCK_BITS;
      xcount++;
      if (xcount == FEC_XBLOCKS) begin
        pos += FEC_CODEWORD_BITS - FEC_MESSAGE_BITS;
        xcount = 0;
        number++;
        if ((number - fec_origin) % fec_spacing == 0) begin
          pos += FEC_XBLOCK_BITS;
          xcount = 1;
        end
      end
    end
    return pos + fec_payload_offset(all_data, first, slot % 4, payload_bit);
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

  // marks of the block being built, by its own bit; FEC mode places them with the group
  function automatic void put_byte(int at, tb_frame owner);
    if (fec_on) begin
      group_byte_at.push_back(66 * fec_group_size + at);
      group_byte_frames.push_back(owner);
    end else begin
      byte_bits.push_back(gearbox_bits + at);
      byte_frames.push_back(owner);
    end
  endfunction

  function automatic void put_sof(int at, tb_frame owner);
    if (fec_on) begin
      group_sof_at.push_back(66 * fec_group_size + at);
      group_sof_frames.push_back(owner);
    end else begin
      sof_bits.push_back(gearbox_bits + at);
      sof_frames.push_back(owner);
    end
  endfunction

  function automatic void put_mark(int kind, int at, tb_frame owner);
    if (fec_on) begin
      group_mark_at.push_back(66 * fec_group_size + at);
      group_mark_kinds.push_back(kind);
      group_mark_frames.push_back(owner);
    end else begin
      add_mark(kind, gearbox_bits + at, owner);
    end
  endfunction

  function automatic void to_gearbox(logic [FEC_XBLOCK_BITS-1:0] bits, int count);
    gearbox |= 1024'(bits) << gearbox_bits;
    gearbox_bits += count;
  endfunction

  // codeword that will carry the character chars after the next one to be taken
  function automatic longint codeword_of_char(longint chars);
    int slot = fec_group_size + int'((char_pos + chars) / 8 - char_pos / 8);
    int xcount = fec_xcount;
    longint number = fec_current;
    advance_groups(slot / 4, xcount, number);
    return number;
  endfunction

  // RS-FEC API
  task automatic set_fec(bit on, int spacing = 1024);
    fec_want = on;
    fec_want_spacing = (spacing < 4) ? 4 : spacing;
    fec_change = on != fec_on || (on && fec_want_spacing != fec_spacing);
  endtask

  function automatic void inject_symbol_errors(int codeword_ahead, int count, int first = -1);
    longint target = fec_next + codeword_ahead;
    fec_codeword_t pattern = fec_symbol_errors(count, first);
    if (fec_errors.exists(target)) fec_errors[target] ^= pattern;
    else fec_errors[target] = pattern;
  endfunction

  function automatic void corrupt_marker(int marker_ahead, int bits);
    longint origin = (fec_change && fec_want) ? fec_next : fec_origin;
    int spacing = (fec_change && fec_want) ? fec_want_spacing : fec_spacing;
    longint target = fec_next + (spacing - (fec_next - origin) % spacing) % spacing;
    fec_codeword_t pattern = fec_bit_errors(bits, 0, FEC_XBLOCK_BITS);
    target += longint'(marker_ahead) * spacing;
    if (fec_errors.exists(target)) fec_errors[target] ^= pattern;
    else fec_errors[target] = pattern;
  endfunction

  // Random errors touch parity symbols only, so the bytes that the fast path forwards before the
  // check stay those of the frame and the model can follow them.
  longint fec_random_last = -1000000;

  function automatic void fec_random_errors();
    fec_codeword_t pattern = '0;
    int count;
    if (rx_fec_random_odds[PORT] <= 0 || fec_current - fec_random_last < rx_fec_random_gap[PORT] ||
        $urandom_range(rx_fec_random_odds[PORT] - 1) != 0)
      return;
    count = $urandom_range((rx_fec_random_most[PORT] > 0) ? rx_fec_random_most[PORT] : 7, 1);
    for (int placed = 0; placed < count;) begin
      int index = FEC_K + $urandom_range(FEC_PARITY - 1);
      if (fec_symbol(pattern, index) != 0) continue;
      fec_set_symbol(pattern, index, fec_symbol_t'($urandom_range(1023, 1)));
      placed++;
    end
    if (fec_errors.exists(fec_current)) fec_errors[fec_current] ^= pattern;
    else fec_errors[fec_current] = pattern;
    fec_random_last = fec_current;
    rx_fec_random_hits[PORT]++;
  endfunction

  function automatic void fec_clear_counts();
    fec_codewords = 0;
    fec_corrected = 0;
    fec_corrected_symbols = 0;
    fec_uncorrectable = 0;
    fec_markers = 0;
    fec_bad_markers = 0;
    fec_invalid_groups = 0;
  endfunction

  // A codeword boundary applies a requested mode change, then opens the next codeword with
  // its marker when one is due.
  function automatic void fec_boundary();
    if (fec_change) begin
      fec_change = 0;
      fec_on = fec_want;
      fec_spacing = fec_want_spacing;
      fec_origin = fec_next;
    end
    if (!fec_on) return;
    fec_current = fec_next++;
    fec_xcount = 0;
    if (frame != null && frame.fec) frame.bytes_before[fec_current] = (frame_pos > 8) ? frame_pos - 8 : 0;
    fec_random_errors();
    sent_start.push_back(stream_base + gearbox_bits);
    sent_bits.push_back('0);
    sent_number.push_back(fec_current);
    sent_marker.push_back((fec_current - fec_origin) % fec_spacing == 0);
    if (sent_marker[$]) fec_place(FEC_MARKER);
  endfunction

  // Error patterns are added as the bits go out, after the parity is formed on the clean message.
  // A group made by errors has the clean form given in its place, and extra adds errors of its own.
  function automatic void fec_place(fec_xblock_t xblock, bit replaced = 0, fec_xblock_t clean = '0,
                                    fec_xblock_t extra = '0);
    int offset = FEC_XBLOCK_BITS * fec_xcount;
    fec_codeword_t errors = fec_errors.exists(fec_current) ? fec_errors[fec_current] : '0;
    fec_xblock_t sent = xblock ^ errors[offset+:FEC_XBLOCK_BITS] ^ extra;
    fec_message[offset+:FEC_XBLOCK_BITS] = replaced ? clean : xblock;
    sent_bits[$][offset+:FEC_XBLOCK_BITS] = sent;
    to_gearbox(sent, FEC_XBLOCK_BITS);
    fec_xcount++;

    if (fec_xcount == FEC_XBLOCKS) begin
      fec_codeword_t codeword = fec_encode(fec_message);
      logic [139:0] parity = codeword[FEC_CODEWORD_BITS-1:FEC_MESSAGE_BITS] ^
                             errors[FEC_CODEWORD_BITS-1:FEC_MESSAGE_BITS];
      sent_bits[$][FEC_CODEWORD_BITS-1:FEC_MESSAGE_BITS] = parity;
      to_gearbox(FEC_XBLOCK_BITS'(parity), 140);
      if (fec_errors.exists(fec_current)) fec_errors.delete(fec_current);
      fec_boundary();
    end
  endfunction

  // The type of the first control block is complete once its low nibble is in, so a mark on
  // the left-out high nibble goes with bit 3 (the end of a terminate in lane 0).
  function automatic int group_offset(bit all_data, int first, int at);
    int block = at / 66;
    int index = at % 66 - 2;
    int offset;
    if (block == first && index >= 4 && index < 8) index = 3;
    offset = fec_payload_offset(all_data, first, block, index);
    return (offset < 0) ? FEC_XBLOCK_BITS - 1 : offset;
  endfunction

  // four blocks into one transcoded block, with their marks placed after its first bit
  function automatic void fec_flush_group();
    bit valid;
    fec_xblock_t xblock = fec_transcode(fec_group, valid);
    int first = 4;
    longint base = gearbox_bits;
    bit ghost = 0;
    fec_xblock_t clean = '0;
    fec_xblock_t extra = '0;
    if (valid) foreach (fec_group[j]) if (first == 4 && fec_group[j][1:0] != FEC_SYNC_DATA) first = j;
    if (!valid) fec_invalid_groups++;

    // codewords of the frames with marks here
    foreach (group_sof_frames[i]) begin
      group_sof_frames[i].cw_first = fec_current;
      group_sof_frames[i].start_word = (FEC_XBLOCK_BITS * fec_xcount) / FEC_WORD_BITS;
      if (group_sof_frames[i].ghost) ghost = 1;

      // bit 0 set turns the group into four data blocks, which are dropped outside a frame
      if (group_sof_frames[i].kill_start) extra[0] = 1'b1;
    end
    foreach (group_byte_frames[i]) if (group_byte_frames[i].ghost) ghost = 1;
    while (group_term_frames.size() > 0) begin
      tb_frame owner = group_term_frames.pop_front();
      owner.cw_last = fec_current;
      owner.term_word = (FEC_XBLOCK_BITS * fec_xcount) / FEC_WORD_BITS;
      if (owner.ghost) ghost = 1;
    end

    // The parity of a group that errors made out of idle covers four idle blocks. The scrambler
    // runs on over the frame, so the blocks after it descramble as sent.
    if (ghost) begin
      logic [57:0] state = scrambler;
      fec_block_t idles[4];
      bit idle_valid;
      foreach (idles[j]) idles[j] = {fec_scramble(state, 64'h1e), FEC_SYNC_CTRL};
      clean = fec_transcode(idles, idle_valid);
    end

    while (group_sof_at.size() > 0) begin
      sof_bits.push_back(base + group_offset(xblock[0], first, group_sof_at.pop_front()));
      sof_frames.push_back(group_sof_frames.pop_front());
    end
    while (group_byte_at.size() > 0) begin
      byte_bits.push_back(base + group_offset(xblock[0], first, group_byte_at.pop_front()));
      byte_frames.push_back(group_byte_frames.pop_front());
    end
    while (group_mark_at.size() > 0) begin
      int at = group_mark_at.pop_front();
      add_mark(group_mark_kinds.pop_front(), base + group_offset(xblock[0], first, at),
               group_mark_frames.pop_front());
    end

    fec_group_size = 0;
    fec_place(xblock, ghost, clean, extra);
  endfunction

  // decode every codeword whose last bit has gone out
  function automatic void fec_count_sent();
    while (sent_start.size() > 0 && sent_start[0] + FEC_CODEWORD_BITS <= stream_base) begin
      fec_codeword_t received = sent_bits.pop_front();
      fec_codeword_t corrected;
      int count = fec_decode(received, corrected);
      longint number = sent_number.pop_front();
      void'(sent_start.pop_front());
      if (count != 0) rx_cw_bad[PORT][number] = 1;
      if (count < 0) rx_cw_lost[PORT][number] = 1;
      rx_cw_end_edge[PORT][number] = longint'(core_edge);
      rx_cw_checked[PORT] = number;
      if (sent_marker.pop_front()) begin
        fec_markers++;
        if (fec_marker_distance(fec_xblock(received, 0)) > FEC_MARKER_VALID_BITS) fec_bad_markers++;
      end
      fec_codewords++;
      if (count > 0) begin
        fec_corrected++;
        fec_corrected_symbols += count;
      end else if (count < 0) begin
        fec_uncorrectable++;
      end
    end
  endfunction

  // The entry of the word sampled at edge e is written at edge e + 2 (e + 3 in FEC mode), now.
  // Its start beat is placed by the reader rules: visible two core edges after the first edge
  // past the write, read no earlier than one cycle after the read before, merged into that read
  // when allowed, and a start after an end in one entry read one cycle after the end.
  function automatic void write_entry();
    longint now_fs = longint'($realtime * 1000.0);
    longint fill = written - gray_sync[1];
    longint last_edge;

    while (entry_bytes.size() >= 3 + (fec_on ? fec_entry_delay : 0)) begin
      int bytes = entry_bytes.pop_front();
      int head = entry_head.pop_front();
      bit ends = entry_ends.pop_front();
      bit counted = entry_event.pop_front();
      tb_frame starts = entry_starts.pop_front();
      bit empty = bytes == 0 && !ends && !counted && starts == null;
      entry_frames info = entry_info.pop_front();

      // an empty entry is deleted at a fill of 6, and any entry is dropped when full
      if (fill < 8 && !(fill >= 6 && empty)) begin
        longint visible = core_edge_after(now_fs) + 2;
        bit merged = last_open && visible <= last_read && starts == null && last_bytes + bytes <= 16;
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
        if (keep_reads) note_reads(info, head, !merged && starts != null && ends);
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

  // An entry with an end and a start is read over two cycles, the old frame's bytes first.
  function automatic void note_reads(entry_frames info, int head, bit split);
    longint first_part = split ? last_read - 1 : last_read;
    foreach (info.owners[k]) byte_reads[info.owners[k].id].push_back(split && k >= head ? last_read : first_part);
    if (info.ended != null) end_reads[info.ended.id] = first_part;
  endfunction

  function automatic longint read_cycle(int id, int index);
    if (index < 0) return end_reads.exists(id) ? end_reads[id] : -1;
    if (!byte_reads.exists(id) || index >= byte_reads[id].size()) return -1;
    return byte_reads[id][index];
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
        if (frame.fec) rx_fec_wire[PORT].push_back(frame);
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
      frame.fec = fec_on;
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
    tb_frame sof_owners[$];

    if (!fec_on && fec_change) fec_boundary();

    for (int j = 0; j < 8; j++) begin
      tb_frame owner = frame;
      next_char(ctrl[j], value[j], index[j]);
      lane_owners[j] = owner;
      if (index[j] == -2 && owner != null) begin
        sof_owners.push_back(owner);
        sof_lanes.push_back(j);
      end
      if (index[j] >= 0 && owner != null) begin
        owners.push_back(owner);
        lanes.push_back(j);
      end
    end
    encode(ctrl, value, sync, payload, pbyte);

    // stream position of each frame byte's last bit, and of the first preamble byte
    foreach (sof_lanes[i]) put_sof(2 + 8 * pbyte[sof_lanes[i]] + 7, sof_owners[i]);
    foreach (lanes[i]) put_byte(2 + 8 * pbyte[lanes[i]] + 7, owners[i]);

    // the end mark goes with payload byte n of a terminate in lane n
    for (int j = 0; j < 8; j++) begin
      if (lane_owners[j] == null) continue;
      if (ctrl[j] && value[j] == XC_TERM) put_mark(MARK_END, 2 + 8 * j + 7, null);
      if (ctrl[j] && value[j] == XC_TERM && fec_on) group_term_frames.push_back(lane_owners[j]);
      if (ctrl[j] && value[j] == XC_TERM && !fec_on) lane_owners[j].fec = 0;
      if (ctrl[j]) continue;
      if (index[j] == -2) put_mark(MARK_START, 2 + 8 * pbyte[j] + 7, lane_owners[j]);
      put_mark(MARK_BYTE, 2 + 8 * pbyte[j] + 7, lane_owners[j]);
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
                 rx_idle_flips[PORT] > 0 && $urandom_range(rx_idle_flip_odds[PORT]) == 0 &&
                 (!fec_on || fec_group_size == 3 && group_byte_at.size() == 0 &&
                  group_sof_at.size() == 0 && group_mark_at.size() == 0)) begin
      // With FEC a flipped payload bit can vanish with the left-out nibble or turn into another
      // valid type, so the sync header is spoiled instead. That spoils all four blocks of the
      // group, so only the last block of a group without marks is taken.
      if (fec_on || $urandom_range(3) == 0) sync = 2'b00;
      else scrambled[$urandom_range(5)] ^= 1'b1;
      rx_idle_flips[PORT]--;
      rx_idle_flipped[PORT]++;
      put_mark(MARK_EVENT, 65, null);
    end

    // a run of invalid sync headers drops lock without forming any control block
    if (rx_bad_headers[PORT] > 0) begin
      rx_bad_headers[PORT]--;
      sync = $urandom_range(1) ? 2'b00 : 2'b11;
      put_mark(MARK_EVENT, 65, null);
    end

    if (fec_on) begin
      fec_group[fec_group_size] = {scrambled, sync};
      fec_group_size++;
      if (fec_group_size == 4) fec_flush_group();
      return;
    end
    block = {190'd0, scrambled, sync};
    gearbox |= 1024'(block) << gearbox_bits;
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
      group_mark_at.delete();
      group_mark_kinds.delete();
      group_mark_frames.delete();
      foreach (entry_bytes[i]) begin
        entry_bytes[i] = 0;
        entry_ends[i] = 0;
        entry_event[i] = 0;
        entry_starts[i] = null;
      end
      foreach (entry_info[i]) entry_info[i] = new();
    end else begin
      rst <= 0;
    end

    while (gearbox_bits < width + 1) append_block();

    // a slip drops one bit of the stream
    if (rx_slip[PORT] > 0) begin
      rx_slip[PORT]--;
      gearbox >>= 1;
      gearbox_bits--;
      stream_base++;
      for (int i = 0; i < byte_bits.size(); i++) byte_bits[i]--;
      for (int i = 0; i < sof_bits.size(); i++) sof_bits[i]--;
      for (int i = 0; i < mark_bits.size(); i++) mark_bits[i]--;
    end

    out = SERDES_W'(gearbox & ((1024'd1 << width) - 1));
    if (rx_error_words[PORT] > 0 && $urandom_range(rx_error_words[PORT] - 1) == 0) begin
      automatic int flip = $urandom_range(width - 1);
      out[flip] ^= 1'b1;
      foreach (sent_start[i])
        if (stream_base + flip >= sent_start[i] && stream_base + flip < sent_start[i] + FEC_CODEWORD_BITS)
          sent_bits[i][stream_base+flip-sent_start[i]] ^= 1'b1;
    end
    word <= out;
    driven_words.push_back(out);
    driven_times.push_back($realtime);
    rx_words_generated[PORT]++;
    rx_words_waiting[PORT] = driven_times.size();
    gearbox >>= width;
    gearbox_bits -= width;
    stream_base += width;
    fec_count_sent();
    rx_cw_open[PORT] = -1;
    foreach (sent_start[i])
      if (sent_start[i] <= stream_base && stream_base < sent_start[i] + FEC_CODEWORD_BITS) begin
        rx_cw_open[PORT] = sent_number[i];
        rx_cw_left[PORT] = int'((sent_start[i] + FEC_CODEWORD_BITS - stream_base + width - 1) / width);
      end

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
      automatic entry_frames info = new();
      while (mark_bits.size() > 0 && mark_bits[0] < width) begin
        automatic int kind = mark_kinds.pop_front();
        automatic tb_frame owner = mark_frames.pop_front();
        if (kind == MARK_BYTE) begin
          info.owners.push_back(owner);
          last_byte_owner = owner;
        end
        if (kind == MARK_END) info.ended = last_byte_owner;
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
      entry_info.push_back(info);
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
