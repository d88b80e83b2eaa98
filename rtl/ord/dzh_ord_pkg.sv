package dzh_ord_pkg;
  import dzh_pkg::*;

  localparam int TMPL_ROWS = 4;
  localparam int ROW_BYTES = 32;
  localparam int ROW_W = ROW_BYTES * 8;
  localparam int SESSION_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int TMPL_AW = SESSION_AW + 3;
  localparam int HOST_BYTES = 256;
  localparam int WORD_BYTES = 8;
  localparam int HOST_WORDS = HOST_BYTES / WORD_BYTES;
  localparam int HOST_BEATS = HOST_BYTES / TX_LANES;
  localparam int BEAT_W = TX_LANES * 8;
  localparam int LANE_IDX_W = $clog2(TX_LANES);
  localparam int BEAT_IDX_W = 8 - LANE_IDX_W;
  localparam int WORD_IDX_W = 8 - $clog2(WORD_BYTES);
  localparam int QUEUE_DEPTH = 4;
  localparam int VERDICT_ENTRIES = 64;
  localparam int VERDICT_AW = $clog2(VERDICT_ENTRIES);
  // risk keeps log room for LOG_ORDERS orders, each until its status record has left, so no port
  // holds more
  localparam int LOG_HOLD = LOG_ORDERS;
  localparam int AGE_W = 18;
  localparam int ORDER_PORT_W = (NUM_ORDER_PORTS > 1) ? $clog2(NUM_ORDER_PORTS) : 1;

  // abortable release timing, in units of 1/640 cycle so both line rates count in whole units
  localparam int TIME_W = 32;
  localparam int CYCLE_UNITS = 640;
  localparam int BYTE_UNITS_10G = 165;
  localparam int BYTE_UNITS_25G = 66;
  localparam int RX_MARGIN_10G = 10;
  localparam int RX_MARGIN_25G = 8;
  localparam int MIN_PADDED = 60;

  // release toward the settle event of an rs-fec feed port, in whole cycles and 64b/66b blocks
  localparam int CW_WORDS = 66;
  localparam int CW_BLOCKS = 80;
  localparam int CW_BLOCKS_MARKER = 76;
  localparam int CW_SPAN = 28;
  localparam int SETTLE_MARGIN = 12;
  localparam int SETTLE_STAGES = 3;
  localparam int SETTLE_WORDS_W = 12;
  localparam int SETTLE_SEGMENTS = 16;
  localparam int COMMIT_W = 8;

  // patched fields
  localparam int F_SEQ = 0;
  localparam int F_ACK = 1;
  localparam int F_WINDOW = 2;
  localparam int F_IPID = 3;
  localparam int F_IP_CSUM = 4;
  localparam int F_TCP_CSUM = 5;
  localparam int F_PRICE = 6;
  localparam int F_QTY = 7;
  localparam int F_SIDE = 8;
  localparam int F_KEY = 9;
  localparam int F_TOKEN = 10;
  localparam int NUM_FIELDS = 11;

  typedef struct packed {
    logic       en;
    logic [7:0] ofs;
  } field_pos_t;

  typedef field_pos_t [NUM_FIELDS-1:0] field_map_t;
  typedef logic [NUM_FIELDS-1:0][31:0] field_val_t;

  // template format entry as held per session and buffer
  typedef struct packed {
    logic [7:0] length;
    logic [7:0] ip_ofs;
    logic [7:0] tcp_ofs;
    field_map_t map;
    logic [7:0] buy_byte;
    logic [7:0] sell_byte;
  } tmpl_fmt_t;

  // order as kept in the session queues and the log hold
  typedef struct packed {
    dzh_mode_e             mode;
    logic [31:0]           order_id;
    logic [VENUE_W-1:0]    venue;
    logic [INSTR_W-1:0]    instr;
    dzh_side_e             side;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      qty;
    logic [KEY_W-1:0]      key;
    logic [PORT_W-1:0]     trig_port;
    logic [FRAME_ID_W-1:0] trig_frame;
    dzh_vstate_e           vstate;
    logic [TS_W-1:0]       rx_ts;
  } ord_entry_t;

  typedef struct packed {
    logic [AGE_W-1:0]  age;
    logic              timed;
    logic [TIME_W-1:0] deadline;
    ord_entry_t        entry;
  } queue_entry_t;

  // log hold entry, one per order between its start and its records
  typedef struct packed {
    ord_entry_t           entry;
    logic [SESSION_W-1:0] session;
    logic [31:0]          seq;
    logic [15:0]          ipid;
    logic [15:0]          bytes;
    logic                 ended;
    logic                 dropped;
    logic                 aborted;
    logic [TS_W-1:0]      tx_ts;
  } hold_entry_t;

  // host frame buffer descriptor
  typedef struct packed {
    logic                 session_mode;
    logic [SESSION_W-1:0] session;
    logic [8:0]           length;
    logic [7:0]           ip_ofs;
    logic [7:0]           tcp_ofs;
    logic [15:0]          ip_sum;
    logic [15:0]          tcp_sum;
    logic [15:0]          bytes;
  } host_desc_t;

  function automatic int field_width(int f);
    case (f)
      F_SEQ, F_ACK, F_PRICE, F_QTY, F_KEY, F_TOKEN: return 4;
      F_SIDE: return 1;
      default: return 2;
    endcase
  endfunction

  // fixed field positions of a session host frame
  function automatic field_map_t host_map(logic [7:0] ip_ofs, logic [7:0] tcp_ofs);
    field_map_t map;
    map = '0;
    map[F_SEQ] = '{en: 1'b1, ofs: tcp_ofs + 8'd4};
    map[F_ACK] = '{en: 1'b1, ofs: tcp_ofs + 8'd8};
    map[F_WINDOW] = '{en: 1'b1, ofs: tcp_ofs + 8'd14};
    map[F_IPID] = '{en: 1'b1, ofs: ip_ofs + 8'd4};
    map[F_IP_CSUM] = '{en: 1'b1, ofs: ip_ofs + 8'd10};
    map[F_TCP_CSUM] = '{en: 1'b1, ofs: tcp_ofs + 8'd16};
    return map;
  endfunction

  function automatic logic [7:0] field_byte(field_pos_t pos, int width, logic [31:0] value,
                                            logic [7:0] byte_pos, output logic hit);
    logic [7:0] rel;
    logic [1:0] shift;
    rel   = byte_pos - pos.ofs;
    hit   = pos.en && (rel < 8'(width));
    shift = 2'(width - 1) - rel[1:0];
    return value[8*shift+:8];
  endfunction

  // one beat of frame bytes with the enabled fields written over it
  function automatic logic [TX_LANES-1:0][7:0] patch_beat(logic [TX_LANES-1:0][7:0] data,
                                                          logic [BEAT_IDX_W-1:0] beat,
                                                          field_map_t map, field_val_t value);
    logic [TX_LANES-1:0][7:0] result;
    logic [7:0] byte_pos;
    logic [7:0] field;
    logic hit;
    logic [7:0] merged;
    logic any;
    for (int lane = 0; lane < TX_LANES; lane++) begin
      byte_pos = {beat, LANE_IDX_W'(lane)};
      merged = '0;
      any = 1'b0;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        field = field_byte(map[f], field_width(f), value[f], byte_pos, hit);
        merged |= hit ? field : 8'h00;
        any |= hit;
      end
      result[lane] = any ? merged : data[lane];
    end
    return result;
  endfunction

  function automatic logic byte_patched(field_map_t map, logic [7:0] byte_pos);
    logic hit;
    logic any;
    logic [7:0] unused;
    any = 1'b0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      unused = field_byte(map[f], field_width(f), 32'h0, byte_pos, hit);
      any |= hit;
    end
    return any;
  endfunction

  // byte sums of one 8-byte word for both checksums, split by even (high) and odd (low)
  // position, with the pseudo-header addresses counted for TCP as well
  typedef struct packed {
    logic [10:0] ip_hi;
    logic [10:0] ip_lo;
    logic [10:0] tcp_hi;
    logic [10:0] tcp_lo;
  } beat_sums_t;

  function automatic beat_sums_t word_sums(
      logic [WORD_BYTES-1:0][7:0] data, logic [WORD_BYTES-1:0] keep, logic [WORD_IDX_W-1:0] word,
      field_map_t map, logic [7:0] ip_ofs, logic [7:0] tcp_ofs, logic [8:0] length);
    beat_sums_t sums;
    logic [8:0] byte_pos;
    logic [7:0] value;
    logic in_ip;
    logic in_tcp;
    logic in_pseudo;
    sums = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      byte_pos = {1'b0, word, 3'(lane)};
      value = (keep[lane] && !byte_patched(map, byte_pos[7:0])) ? data[lane] : 8'h00;
      in_ip = (byte_pos >= {1'b0, ip_ofs}) && (byte_pos < {1'b0, tcp_ofs});
      in_tcp = (byte_pos >= {1'b0, tcp_ofs}) && (byte_pos < length);
      in_pseudo = (byte_pos >= 9'(ip_ofs) + 9'd12) && (byte_pos < 9'(ip_ofs) + 9'd20);
      if (lane % 2 == 0) begin
        sums.ip_hi += in_ip ? 11'(value) : 11'd0;
        sums.tcp_hi += (in_tcp || in_pseudo) ? 11'(value) : 11'd0;
      end else begin
        sums.ip_lo += in_ip ? 11'(value) : 11'd0;
        sums.tcp_lo += (in_tcp || in_pseudo) ? 11'(value) : 11'd0;
      end
    end
    return sums;
  endfunction

  // a field's bytes as a sum of 16-bit words, each byte in the half its frame position gives
  function automatic logic [17:0] field_sum(field_pos_t pos, int width, logic [31:0] value);
    logic [9:0] hi;
    logic [9:0] lo;
    hi = '0;
    lo = '0;
    for (int k = 0; k < 4; k++) begin
      if (pos.en && k < width) begin
        if (pos.ofs[0] ^ 1'(width - 1 - k)) begin
          lo += 10'(value[8*k+:8]);
        end else begin
          hi += 10'(value[8*k+:8]);
        end
      end
    end
    return {hi, 8'h00} + 18'(lo);
  endfunction

  // ones' complement fold of a sum of 16-bit words
  function automatic logic [15:0] fold(logic [23:0] sum);
    logic [16:0] once;
    once = 17'(sum[15:0]) + 17'(sum[23:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // A pending trigger state takes the final verdict of its own frame when one is broadcast, or
  // the outcome of a settle event that covers the frame. A waiting good verdict leaves it pending.
  function automatic dzh_vstate_e vstate_next(dzh_vstate_e state, logic [PORT_W-1:0] port,
                                              logic [FRAME_ID_W-1:0] frame,
                                              dzh_verdict_t [NUM_FEED_PORTS-1:0] verdict,
                                              dzh_settle_t [NUM_FEED_PORTS-1:0] settle);
    dzh_vstate_e next;
    dzh_settle_t own;
    next = state;
    own  = '0;
    for (int p = 0; p < NUM_FEED_PORTS; p++) begin
      if (port == PORT_W'(p)) begin
        own = settle[p];
      end
    end
    if (state == VSTATE_PENDING) begin
      if (settle_covers(own, port, frame)) begin
        next = own.cancel ? VSTATE_BAD : VSTATE_GOOD;
      end
      for (int p = 0; p < NUM_FEED_PORTS; p++) begin
        if (verdict[p].valid && port == PORT_W'(p) && verdict[p].frame_id == frame &&
            !(verdict[p].good && verdict[p].waiting)) begin
          next = verdict[p].good ? VSTATE_GOOD : VSTATE_BAD;
        end
      end
    end
    return next;
  endfunction

  // cycles from the first beat taken to the earliest load of the block with the last FCS byte,
  // less one: floor(66 n / W) for n = floor((max(L, 60) + 11) / 8)
  typedef logic [63:0][COMMIT_W-1:0] commit_table_t;

  function automatic commit_table_t commit_table(int word_bits);
    commit_table_t table_out;
    for (int n = 0; n < 64; n++) begin
      table_out[n] = COMMIT_W'((66 * n) / word_bits);
    end
    return table_out;
  endfunction

  localparam commit_table_t COMMIT_10G = commit_table(32);
  localparam commit_table_t COMMIT_25G = commit_table(80);

  // With RS-FEC the block is loaded with its group of four, and the least wait over every group,
  // parity and marker position is 3q + floor(q / 5) + 1 + floor((r + 1) / 2) for q = floor(n / 4)
  // and r = n mod 4.
  function automatic commit_table_t commit_table_fec();
    commit_table_t table_out;
    for (int n = 0; n < 64; n++) begin
      table_out[n] = COMMIT_W'(3 * (n / 4) + n / 20 + 1 + (n % 4 + 1) / 2);
    end
    return table_out;
  endfunction

  localparam commit_table_t COMMIT_FEC = commit_table_fec();

  function automatic logic [COMMIT_W-1:0] commit_cycles(logic [8:0] length, logic rate_25g,
                                                        logic fec);
    logic [8:0] padded;
    logic [5:0] blocks;
    padded = (length < 9'(MIN_PADDED)) ? 9'(MIN_PADDED) : length;
    blocks = 6'((10'(padded) + 10'd11) >> 3);
    if (rate_25g && fec) begin
      return COMMIT_FEC[blocks];
    end
    return rate_25g ? COMMIT_25G[blocks] : COMMIT_10G[blocks];
  endfunction

  // first block of each later codeword counted from the end of the current one, every one taken
  // to begin with the marker
  typedef logic [CW_SPAN-1:0][11:0] cw_bounds_t;

  function automatic cw_bounds_t cw_bounds();
    cw_bounds_t table_out;
    for (int k = 0; k < CW_SPAN; k++) begin
      table_out[k] = 12'(CW_BLOCKS_MARKER * (k + 1));
    end
    return table_out;
  endfunction

  localparam cw_bounds_t CW_BOUNDS = cw_bounds();

  // a is older than b when it left risk earlier
  function automatic logic age_older(logic [AGE_W-1:0] a, logic [AGE_W-1:0] b);
    logic [AGE_W-1:0] diff;
    diff = a - b;
    return diff[AGE_W-1];
  endfunction

endpackage
