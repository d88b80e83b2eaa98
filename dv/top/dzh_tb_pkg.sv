package dzh_tb_pkg;
  import dzh_pkg::*;

  // half periods are rounded to the 1 fs precision, so the period is 3103.030 ps
  localparam realtime CORE_HALF = 1551.515;
  localparam realtime CORE_PERIOD = 2.0 * CORE_HALF;

  typedef byte unsigned bytes_t[$];

  // XGMII characters
  localparam byte unsigned XC_IDLE = 8'h07;
  localparam byte unsigned XC_START = 8'hfb;
  localparam byte unsigned XC_TERM = 8'hfd;
  localparam byte unsigned XC_ERROR = 8'hfe;

  // 64B/66B sync headers, bit 0 first on the wire
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;

  class tb_frame;
    bytes_t  data;
    int      port;
    int      id;
    realtime send_time;
    int      align_byte        = -1;
    int      align_bit         = -1;
    int      mark              = -1;
    realtime mark_time;
    realtime byte_time    [$];
    bit      lost;
    int      frame_id;
    longint  mark_edge         = -1;
    longint  start_edge        = -1;
    bit      aborted;
    bit      bad_preamble;
    realtime sof_time;
    longint  sof_cycle         = -1;
    int      flip_first        = -1;
    int      flip_last         = -1;
    bit      corrupt;
    longint  end_edge          = -1;
    int      blocks;
    int      error_block       = -1;
    int      term_bytes        = -1;
    int      idles_before;

    // RS-FEC codewords of the start and terminate blocks, numbered by the RX BFM
    bit      fec;
    longint  cw_first          = -1;
    longint  cw_last           = -1;
    int      term_word         = -1;
    bit      cancel;
    bit      cut_cancel;

    // error injection: the start block is spoiled so that no frame opens, or the frame is made
    // by errors out of idle blocks
    bit      kill_start;
    bit      ghost;

    // in RS-FEC mode the frame waits in idle until its last byte ends the last block of a
    // codeword, which needs a length that is a multiple of 4
    bit      end_codeword;

    // RS-FEC replay: the RX word of the start block within its codeword, the frame bytes placed
    // before each codeword that the frame runs into, and the copy read again from the buffer
    int      start_word        = -1;
    int      bytes_before[longint];
    bit      replayed;
    bit      errored;
    bit      fast_seen;
    tb_frame original;
  endclass

  // core edge counter, advanced with a nonblocking assignment so that every
  // reader at an edge sees that edge's number
  longint unsigned core_edge;

  int unsigned error_count;
  bit verbose;
  int unsigned frame_ids;

  // the first core edge after an RX sample time, from the recent edge times
  function automatic longint edge_after(realtime sample);
    longint e = longint'(core_edge);
    while (e > 0 && longint'(core_edge) - e < 60000 && edge_times[16'(e-1)] > sample) e--;
    return e;
  endfunction

  function automatic void tb_error(string msg);
    error_count++;
    $display("ERROR @%0d %s", core_edge, msg);
  endfunction

  // line side state shared with the port BFMs
  tb_frame rx_queue[NUM_PORTS][$];
  real rx_ppm[NUM_PORTS];
  int rx_phase_ps[NUM_PORTS];
  int rx_ipg[NUM_PORTS];
  int rx_error_words[NUM_PORTS];
  int rx_slip[NUM_PORTS];
  int rx_rst_cycles[NUM_PORTS];
  bit rate_25g[NUM_PORTS];
  longint rx_frames_sent[NUM_PORTS];
  longint rx_words_generated[NUM_PORTS];
  longint rx_words_driven[NUM_PORTS];
  longint rx_words_waiting[NUM_PORTS];
  longint rx_word_errors[NUM_PORTS];
  tb_frame rx_current[NUM_PORTS];
  int rx_current_pos[NUM_PORTS];
  int rx_bad_headers[NUM_PORTS];
  int rx_idle_flips[NUM_PORTS];
  int rx_idle_flip_odds[NUM_PORTS];
  longint rx_idle_flipped[NUM_PORTS];
  realtime edge_times[65536];

  // RS-FEC codewords of each RX BFM: the last one decoded, those with a nonzero syndrome, and the
  // one on the wire with its words still to go
  longint rx_cw_checked[NUM_PORTS];
  bit rx_cw_bad[NUM_PORTS][longint];
  longint rx_cw_open[NUM_PORTS];
  int rx_cw_left[NUM_PORTS];
  tb_frame rx_done[$];

  // every frame of an RS-FEC line in wire order, lost or not, the codewords the decoder could not
  // correct, the core edge after the last word of each codeword, and random symbol errors (one
  // codeword in rx_fec_random_odds carries 1 to rx_fec_random_most of them)
  tb_frame rx_fec_wire[NUM_PORTS][$];
  bit rx_cw_lost[NUM_PORTS][longint];
  longint rx_cw_end_edge[NUM_PORTS][longint];
  int rx_fec_random_odds[NUM_PORTS];
  int rx_fec_random_most[NUM_PORTS];
  int rx_fec_random_gap[NUM_PORTS];
  longint rx_fec_random_hits[NUM_PORTS];

  tb_frame tx_frames[NUM_PORTS][$];
  tb_frame tx_peer[NUM_PORTS][$];
  tb_frame tx_all[NUM_PORTS][$];
  tb_frame tx_lost[NUM_PORTS][$];
  longint tx_c49_lost[NUM_PORTS];
  longint tx_starts[NUM_PORTS];
  bit tx_open[NUM_PORTS];
  bit tx_locked[NUM_PORTS];
  longint tx_remote_fault[NUM_PORTS];
  longint tx_bad_blocks[NUM_PORTS];
  int pcap_good[NUM_PORTS];
  int pcap_aborted[NUM_PORTS];

  // exchange side of a TCP session, kept by the peer on its order port
  class peer_session;
    int            port;
    logic   [31:0] local_ip;
    logic   [31:0] remote_ip;
    logic   [15:0] local_port;
    logic   [15:0] remote_port;
    int            wscale;
    logic   [31:0] next_seq;
    logic   [31:0] right_edge;
    logic   [31:0] peer_seq;
    longint        segments;
    longint        bytes;
  endclass

  peer_session peer_sessions[$];
  int peer_window_min = 65535;
  int peer_window_max = 65535;
  int peer_ack_delay = 20;
  bit peer_ack_enable = 1;

  function automatic int word_bits(int port);
    return rate_25g[port] ? 80 : 32;
  endfunction

  function automatic void send_frame(int port, tb_frame frame);
    frame.port = port;
    frame.id   = frame_ids++;
    rx_queue[port].push_back(frame);
  endfunction

  function automatic tb_frame make_frame(bytes_t data, int mark = -1);
    tb_frame frame = new();
    frame.data = data;
    frame.mark = mark;
    frame.send_time = 0;
    return frame;
  endfunction

  // Ethernet CRC-32
  logic [31:0] crc_table[256];
  bit crc_ready;

  function automatic logic [31:0] crc32(bytes_t data, int first = 0, int count = -1);
    logic [31:0] crc = 32'hffffffff;
    if (!crc_ready) begin
      for (int i = 0; i < 256; i++) begin
        logic [31:0] c = 32'(i);
        for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hedb88320 : c >> 1;
        crc_table[i] = c;
      end
      crc_ready = 1;
    end
    if (count < 0) count = data.size() - first;
    for (int i = first; i < first + count; i++) crc = (crc >> 8) ^ crc_table[(crc[7:0]^data[i])];
    return ~crc;
  endfunction

  function automatic bytes_t with_fcs(bytes_t data);
    logic [31:0] fcs = crc32(data);
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
    return data;
  endfunction

  function automatic bit fcs_ok(bytes_t data);
    logic [31:0] fcs;
    int n = data.size();
    if (n < 5) return 0;
    fcs = {data[n-1], data[n-2], data[n-3], data[n-4]};
    return crc32(data, 0, n - 4) == fcs;
  endfunction

  // pcap files, nanosecond resolution, Ethernet with FCS
  function automatic void put32(int fd, logic [31:0] value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic int pcap_create(string path);
    int fd = $fopen(path, "wb");
    if (fd == 0) begin
      tb_error($sformatf("cannot create %s", path));
      return 0;
    end
    put32(fd, 32'ha1b23c4d);
    $fwrite(fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
    put32(fd, 0);
    put32(fd, 0);
    put32(fd, 65535);
    put32(fd, 1);
    return fd;
  endfunction

  function automatic void pcap_write(int fd, bytes_t data, longint unsigned time_ns);
    if (fd == 0) return;
    put32(fd, 32'(time_ns / 64'd1000000000));
    put32(fd, 32'(time_ns % 64'd1000000000));
    put32(fd, data.size());
    put32(fd, data.size());
    foreach (data[i]) $fwrite(fd, "%c", data[i]);
  endfunction

  function automatic void pcap_close_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pcap_good[p] != 0) $fclose(pcap_good[p]);
      if (pcap_aborted[p] != 0) $fclose(pcap_aborted[p]);
      pcap_good[p] = 0;
      pcap_aborted[p] = 0;
    end
  endfunction

  // bytes come in file order, so swap is set for a big-endian file
  function automatic logic [31:0] get32(int fd, bit swap);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = 8'($fgetc(fd));
    return swap ? {value[7:0], value[15:8], value[23:16], value[31:24]} : value;
  endfunction

  // Reads a pcap (microsecond or nanosecond, either byte order). Frame
  // timestamps become send times relative to the first frame plus base.
  function automatic int pcap_read(string path, realtime base, ref tb_frame frames[$]);
    int fd = $fopen(path, "rb");
    logic [31:0] magic;
    bit swap, nano;
    longint first_ns = -1;
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return -1;
    end
    magic = get32(fd, 0);
    case (magic)
      32'ha1b2c3d4: {swap, nano} = 2'b00;
      32'ha1b23c4d: {swap, nano} = 2'b01;
      32'hd4c3b2a1: {swap, nano} = 2'b10;
      32'h4d3cb2a1: {swap, nano} = 2'b11;
      default: begin
        tb_error($sformatf("%s is not a pcap file", path));
        $fclose(fd);
        return -1;
      end
    endcase
    for (int i = 0; i < 5; i++) void'(get32(fd, swap));
    forever begin
      logic [31:0] raw, sec, frac, caplen, origlen;
      longint t_ns;
      tb_frame frame;
      int c = $fgetc(fd);
      if (c == -1) break;
      raw[7:0] = 8'(c);
      for (int i = 1; i < 4; i++) raw[8*i+:8] = 8'($fgetc(fd));
      sec = swap ? {raw[7:0], raw[15:8], raw[23:16], raw[31:24]} : raw;
      frac = get32(fd, swap);
      caplen = get32(fd, swap);
      origlen = get32(fd, swap);
      frame = new();
      for (int i = 0; i < int'(caplen); i++) frame.data.push_back(8'($fgetc(fd)));
      t_ns = longint'(sec) * 1000000000 + (nano ? longint'(frac) : longint'(frac) * 1000);
      if (first_ns < 0) first_ns = t_ns;
      frame.send_time = base + real'(t_ns - first_ns) * 1000.0;
      frames.push_back(frame);
    end
    $fclose(fd);
    return frames.size();
  endfunction

  // byte helpers, network order
  function automatic void put_be(ref bytes_t data, input int pos, input int width,
                                 input logic [63:0] value);
    for (int i = 0; i < width; i++) data[pos+i] = value[8*(width-1-i)+:8];
  endfunction

  function automatic logic [63:0] get_be(bytes_t data, int pos, int width);
    logic [63:0] value = 0;
    for (int i = 0; i < width; i++) value = (value << 8) | 64'(data[pos+i]);
    return value;
  endfunction

  function automatic logic [63:0] get_le(bytes_t data, int pos, int width);
    logic [63:0] value = 0;
    for (int i = width - 1; i >= 0; i--) value = (value << 8) | 64'(data[pos+i]);
    return value;
  endfunction

  function automatic logic [15:0] ones_sum(bytes_t data, int first, int count,
                                           logic [31:0] start = 0);
    logic [31:0] sum = start;
    for (int i = 0; i < count; i += 2) begin
      sum += {data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00};
      sum = sum[15:0] + sum[31:16];
    end
    sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  function automatic string hex(bytes_t data);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

endpackage
