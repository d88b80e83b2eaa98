package dzh_pkg;

  // build parameter sets
  typedef struct packed {
    int unsigned venues;
    int unsigned order_ports;
    int unsigned serdes_w;
    int unsigned rate_25g;
    int unsigned instruments;
    int unsigned rules;
    int unsigned sessions;
    int unsigned filters;
  } dzh_build_t;

  localparam dzh_build_t BUILD_LARGE = '{
      venues: 2,
      order_ports: 2,
      serdes_w: 80,
      rate_25g: 1,
      instruments: 16384,
      rules: 1024,
      sessions: 8,
      filters: 16
  };

  localparam dzh_build_t BUILD_SMALL = '{
      venues: 1,
      order_ports: 1,
      serdes_w: 32,
      rate_25g: 0,
      instruments: 2048,
      rules: 256,
      sessions: 2,
      filters: 8
  };

`ifdef DZH_BUILD_SMALL
  localparam dzh_build_t BUILD = BUILD_SMALL;
`else
  localparam dzh_build_t BUILD = BUILD_LARGE;
`endif

  localparam int NUM_VENUES = int'(BUILD.venues);
  localparam int NUM_FEED_PORTS = 2 * NUM_VENUES;
  localparam int NUM_ORDER_PORTS = int'(BUILD.order_ports);
  localparam int NUM_PORTS = NUM_FEED_PORTS + NUM_ORDER_PORTS;
  localparam int SERDES_W = int'(BUILD.serdes_w);
  localparam bit HAS_25G = BUILD.rate_25g != 0;
  localparam int NUM_INSTR = int'(BUILD.instruments);
  localparam int NUM_RULES = int'(BUILD.rules);
  localparam int NUM_SESSIONS = int'(BUILD.sessions);
  localparam int NUM_FILTERS = int'(BUILD.filters);

  // Field widths are the same in both builds, so record formats do not
  // change with the build. Table depths follow the build.
  localparam int PORT_W = 3;
  localparam int VENUE_W = 1;
  localparam int SESSION_W = 3;
  localparam int INSTR_W = 14;
  localparam int RULE_W = 10;
  localparam int FILTER_W = 4;
  localparam int INSTR_AW = $clog2(NUM_INSTR);
  localparam int RULE_AW = $clog2(NUM_RULES);
  localparam int HASH_WAYS = 4;
  localparam int HASH_BUCKETS = NUM_INSTR / HASH_WAYS;
  localparam int BUCKET_AW = $clog2(HASH_BUCKETS);

  // datapath
  localparam int LANES = 16;
  localparam int COUNT_W = 5;
  localparam int FRAME_ID_W = 16;
  localparam int OFS_W = 14;
  localparam int CW_LEFT_W = 7;
  localparam int TX_LANES = 16;
  localparam int TS_W = 64;
  localparam int SEQ_W = 64;
  localparam int FIELD_W = 64;
  localparam int PRICE_W = 32;
  localparam int QTY_W = 32;
  localparam int KEY_W = 32;
  localparam int NOTIONAL_W = 64;
  localparam int MSG_TAG_W = 4;

  // feed decoder
  localparam int NUM_TYPES = 32;
  localparam int TYPE_W = 5;
  localparam int NUM_SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int MSG_SLOTS = 2;

  // host buses
  localparam int CSR_AW = 16;
  localparam int CSR_DW = 32;
  localparam int CSR_READ_LAT = 2;
  localparam int TBL_ID_W = 6;
  localparam int TBL_IDX_W = 16;
  localparam int TBL_DW = 256;
  localparam int AXIS_DW = 64;
  localparam int AXIS_KW = AXIS_DW / 8;

  typedef enum logic [1:0] {
    RATE_10G = 2'd0,
    RATE_25G = 2'd1
  } dzh_rate_e;

  // RX line beat, pcs_rx to mac_rx
  //   bytes sit in lanes 0 to count-1 in arrival order, and a beat never
  //   holds bytes of two frames. start marks lane 0 as the first byte after
  //   the start character (the first preamble byte). term closes the frame
  //   after lane count-1 (count may be 0). error flags an error character,
  //   an invalid block type or an invalid sync header inside the beat's span.
  //   cut closes a frame in progress because lock was lost, rx_rst was
  //   asserted or the FIFO overflowed.
  //   On a port in FEC mode every beat holds bytes of one codeword only.
  //   cw_last is set on the beat of a codeword's last RX word, and cw_left
  //   gives the RX words of the beat's codeword after the beat's own word.
  //   cw_block and cw_marker give the codeword position of the beat's last
  //   byte as dzh_cw_pos_t does.
  //   cw_check carries the syndrome of the oldest codeword whose cw_last has
  //   passed and which is not yet checked (cw_bad when it is nonzero). It
  //   always comes before the cw_last of the next codeword, and may share
  //   the beat of its own cw_last.
  typedef struct packed {
    logic                  valid;
    logic                  start;
    logic                  term;
    logic                  error;
    logic                  cut;
    logic                  fec;
    logic                  cw_last;
    logic                  cw_check;
    logic                  cw_bad;
    logic                  cw_marker;
    logic [CW_LEFT_W-1:0]  cw_block;
    logic [CW_LEFT_W-1:0]  cw_left;
    logic [COUNT_W-1:0]    count;
    logic [LANES-1:0][7:0] data;
  } dzh_line_beat_t;

  // RX frame beat, mac_rx to parse and on to the host slow path
  //   keep marks the lanes that hold frame bytes, which are contiguous. ofs is
  //   the frame offset of lane 0 modulo 2^OFS_W, so on the first beat it may
  //   lie before the frame. Offset 0 is the first destination address byte.
  //   FCS bytes are passed on. last is set on the beat with the frame's last
  //   byte, or on an empty beat when the frame was cut.
  //   last may also come on an empty beat when the terminate arrived after the
  //   beat with the last byte. discard is used only on the parse slow path: it
  //   is set with last on an empty beat that withdraws a frame whose first
  //   beats were already sent.
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  discard;
    logic [LANES-1:0]      keep;
    logic [OFS_W-1:0]      ofs;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [LANES-1:0][7:0] data;
  } dzh_frame_beat_t;

  typedef enum logic [3:0] {
    VERDICT_GOOD     = 4'd0,
    VERDICT_FCS      = 4'd1,
    VERDICT_RUNT     = 4'd2,
    VERDICT_OVERSIZE = 4'd3,
    VERDICT_PREAMBLE = 4'd4,
    VERDICT_ERROR    = 4'd5,
    VERDICT_CUT      = 4'd6,
    VERDICT_CANCEL   = 4'd7
  } dzh_verdict_e;

  // frame verdict, broadcast by mac_rx within two cycles of the terminate
  //   waiting is set on an FEC port while the codeword of the frame's
  //   terminate block is not checked. A waiting good verdict stays pending
  //   until a settle event covers the frame, and a bad one is final.
  typedef struct packed {
    logic                  valid;
    logic                  good;
    logic                  waiting;
    dzh_verdict_e          reason;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [OFS_W-1:0]      length;
  } dzh_verdict_t;

  // codeword settle event, mac_rx to the verdict consumers
  //   Settles the waiting verdicts of frames first_id to last_id (modulo
  //   2^FRAME_ID_W, inclusive) of the port, which become bad with reason
  //   VERDICT_CANCEL when cancel is set and stay good otherwise. A settle
  //   comes at least one cycle after the verdicts it covers, and the ranges
  //   of a port follow each other without overlap.
  typedef struct packed {
    logic                  valid;
    logic                  cancel;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] first_id;
    logic [FRAME_ID_W-1:0] last_id;
  } dzh_settle_t;

  // only the range fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic settle_covers(dzh_settle_t settle, logic [PORT_W-1:0] port,
                                         logic [FRAME_ID_W-1:0] frame_id);
    logic [FRAME_ID_W-1:0] offset;
    logic [FRAME_ID_W-1:0] span;
    offset = frame_id - settle.first_id;
    span   = settle.last_id - settle.first_id;
    return settle.valid && settle.port == port && offset <= span;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // codeword position of the frame beat, mac_rx to ord
  //   fec is set while the port runs in FEC mode. block is the index of the
  //   64B/66B block of the beat's last byte among the codeword's blocks
  //   (0 to 79, or 0 to 75 when marker shows that the codeword begins with
  //   the codeword marker), and left gives the RX words of the codeword
  //   after the word of that byte.
  typedef struct packed {
    logic                 fec;
    logic                 marker;
    logic [CW_LEFT_W-1:0] block;
    logic [CW_LEFT_W-1:0] left;
  } dzh_cw_pos_t;

  // feed payload beat, parse to feed
  //   keep marks the lanes that hold UDP payload bytes (contiguous), and pofs
  //   is the payload offset of lane 0 modulo 2^OFS_W. last is set on the beat
  //   with the final payload byte by the IPv4 total length, or on an empty
  //   beat with cut when the frame ended early.
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  cut;
    logic [LANES-1:0]      keep;
    logic [OFS_W-1:0]      pofs;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [LANES-1:0][7:0] data;
  } dzh_payload_beat_t;

  // end offset of the frame in progress, published as soon as the IPv4
  // total length lands
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [OFS_W-1:0]      end_ofs;
  } dzh_frame_end_t;

  // TCP header of an order port segment, parse to ord
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [31:0]           ip_src;
    logic [31:0]           ip_dst;
    logic [15:0]           sport;
    logic [15:0]           dport;
    logic [31:0]           seq;
    logic [31:0]           ack;
    logic [15:0]           window;
    logic [7:0]            flags;
    logic [15:0]           payload_len;
  } dzh_tcp_rx_t;

  localparam int TCP_FIN = 0;
  localparam int TCP_SYN = 1;
  localparam int TCP_RST = 2;
  localparam int TCP_PSH = 3;
  localparam int TCP_ACK = 4;

  // trigger frame verdict state carried with a message and its decisions
  //   GOOD only when the packet was accepted after its own good verdict,
  //   PENDING for a packet accepted cut-through; BAD is set only by ord
  typedef enum logic [1:0] {
    VSTATE_PENDING = 2'd0,
    VSTATE_GOOD    = 2'd1,
    VSTATE_BAD     = 2'd2
  } dzh_vstate_e;

  // book update of a message type, from the feed template: BID and ASK
  // take price and quantity from field slots 1 and 2, TRADE sets the last
  // trade from slots 1 and 2, QUOTE sets bid from 1 and 2 and ask from 3 and 4
  typedef enum logic [2:0] {
    BOOK_OP_NONE  = 3'd0,
    BOOK_OP_BID   = 3'd1,
    BOOK_OP_ASK   = 3'd2,
    BOOK_OP_TRADE = 3'd3,
    BOOK_OP_QUOTE = 3'd4
  } dzh_book_op_e;

  // feed message slot, feed to book and trig
  //   Up to two messages per venue show something in one cycle. Slot 1
  //   carries a message only in the cycle it starts (start set), and slot 0
  //   carries a message that started in an earlier cycle. A field is shown
  //   once, in the cycle its last byte lands, and last is set in the cycle
  //   the message's final byte lands. Field slot 0 is the instrument key, and
  //   at most one key lands per venue per cycle. tag counts message starts
  //   per venue. Unknown types pass with known clear and no fields.
  typedef struct packed {
    logic                              valid;
    logic                              start;
    logic                              last;
    logic                              known;
    logic                              malformed;
    logic [MSG_TAG_W-1:0]              tag;
    logic [TYPE_W-1:0]                 type_index;
    dzh_book_op_e                      book_op;
    logic [SEQ_W-1:0]                  seq;
    logic [NUM_SLOTS-1:0]              field_valid;
    logic [NUM_SLOTS-1:0][FIELD_W-1:0] field;
    logic [PORT_W-1:0]                 port;
    logic [FRAME_ID_W-1:0]             frame_id;
    dzh_vstate_e                       vstate;
    logic [TS_W-1:0]                   rx_ts;
  } dzh_msg_slot_t;

  typedef dzh_msg_slot_t [MSG_SLOTS-1:0] dzh_msg_t;

  // book state of one instrument
  typedef struct packed {
    logic signed [PRICE_W-1:0] bid_px;
    logic [QTY_W-1:0]          bid_qty;
    logic signed [PRICE_W-1:0] ask_px;
    logic [QTY_W-1:0]          ask_qty;
    logic signed [PRICE_W-1:0] last_px;
    logic [QTY_W-1:0]          last_qty;
  } dzh_book_state_t;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } dzh_side_e;

  // trading decision, trig to risk
  //   notional is the magnitude of price times qty, formed in trig
  typedef struct packed {
    logic                      valid;
    logic [VENUE_W-1:0]        venue;
    logic [MSG_TAG_W-1:0]      tag;
    logic [INSTR_W-1:0]        instr;
    logic [RULE_W-1:0]         rule;
    logic [SESSION_W-1:0]      session;
    dzh_side_e                 side;
    logic signed [PRICE_W-1:0] price;
    logic [QTY_W-1:0]          qty;
    logic [NOTIONAL_W-1:0]     notional;
    logic [SEQ_W-1:0]          seq;
    logic [KEY_W-1:0]          key;
    logic [PORT_W-1:0]         trig_port;
    logic [FRAME_ID_W-1:0]     trig_frame;
    dzh_vstate_e               trig_vstate;
    logic [TS_W-1:0]           rx_ts;
  } dzh_decision_t;

  // decision fields that fan out across the risk checks, registered again in
  // trig so that each copy drives a part of the load; risk needs one copy per
  // 16 bits of the instrument view it selects by tag
  localparam int DEC_COPIES = 12;

  typedef struct packed {
    logic [MSG_TAG_W-1:0] tag;
    logic [INSTR_W-1:0]   instr;
    logic [SESSION_W-1:0] session;
    dzh_side_e            side;
  } dzh_dec_copy_t;

  // instrument of a message as soon as the book lookup resolves it, trig to
  // risk, at most one per venue per cycle; lets risk read its per-instrument
  // state before the decision
  typedef struct packed {
    logic                 valid;
    logic [MSG_TAG_W-1:0] tag;
    logic                 hit;
    logic [INSTR_W-1:0]   instr;
  } dzh_prefetch_t;

  typedef enum logic [4:0] {
    REJ_NONE         = 5'd0,
    REJ_QTY          = 5'd1,
    REJ_LONG         = 5'd2,
    REJ_SHORT        = 5'd3,
    REJ_NOTIONAL     = 5'd4,
    REJ_COLLAR       = 5'd5,
    REJ_TOKENS       = 5'd6,
    REJ_WINDOW       = 5'd7,
    REJ_QUEUE        = 5'd8,
    REJ_LOG          = 5'd9,
    REJ_GLOBAL_KILL  = 5'd10,
    REJ_SESSION_KILL = 5'd11,
    REJ_LINK         = 5'd12,
    REJ_SESSION_DOWN = 5'd13,
    REJ_SESSION_OFF  = 5'd14,
    REJ_NO_STATE     = 5'd15,
    REJ_WRONG_PORT   = 5'd16
  } dzh_reject_e;

  typedef enum logic {
    MODE_IMMEDIATE = 1'b0,
    MODE_ABORTABLE = 1'b1
  } dzh_mode_e;

  // accepted order, risk to ord
  typedef struct packed {
    logic          valid;
    dzh_mode_e     mode;
    logic [31:0]   order_id;
    dzh_decision_t dec;
  } dzh_order_t;

  // risk and order lanes in trigger order: venue 0 slot 0, venue 0 slot 1,
  // venue 1 slot 0, venue 1 slot 1
  localparam int RISK_LANES = MSG_SLOTS * NUM_VENUES;

  // orders whose log copy and status record the host log buffer can hold
  localparam int LOG_ORDERS = 16;

  // rejected decision, risk to host
  typedef struct packed {
    logic          valid;
    dzh_reject_e   reason;
    dzh_decision_t dec;
  } dzh_reject_t;

  // host frame window reservation, ord to risk and back
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [PORT_W-1:0]    port;
    logic                 buffer;
    logic [15:0]          bytes;
  } dzh_hostres_req_t;

  typedef struct packed {
    logic              valid;
    logic              granted;
    dzh_reject_e       reason;
    logic [PORT_W-1:0] port;
    logic              buffer;
  } dzh_hostres_rsp_t;

  // TX frame beat, ord to pcs_tx; bytes in lanes 0 to count-1, no preamble,
  // SFD, padding or FCS
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic [4:0]               count;
    logic [TX_LANES-1:0][7:0] data;
  } dzh_tx_beat_t;

  typedef enum logic [1:0] {
    TXS_SENT        = 2'd0,
    TXS_ABORTED     = 2'd1,
    TXS_UNCONFIRMED = 2'd2
  } dzh_tx_status_e;

  // PCS status of one port, on core_clk
  typedef struct packed {
    logic block_lock;
    logic hi_ber;
    logic local_fault;
    logic remote_fault;
    logic link_up;
    logic in_reset;
  } dzh_link_t;

  typedef enum logic [3:0] {
    FEV_GAP          = 4'd1,
    FEV_TAINTED      = 4'd2,
    FEV_MALFORMED    = 4'd3,
    FEV_SESSION_DOWN = 4'd4,
    FEV_OVERFLOW     = 4'd5,
    FEV_HOST_REFUSED = 4'd6
  } dzh_feed_event_e;

  // feed event, feed or ord to host
  typedef struct packed {
    logic                 valid;
    dzh_feed_event_e      kind;
    logic [VENUE_W-1:0]   venue;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     first_seq;
    logic [31:0]          count;
  } dzh_feed_event_t;

  // CSR bus, host to units; read data is returned CSR_READ_LAT cycles after
  // the request by every target, zero when the address is not its own
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [CSR_AW-1:0] addr;
    logic [CSR_DW-1:0] wdata;
  } dzh_csr_req_t;

  // table bus, host engine to units; a target acks exactly once per request
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [TBL_ID_W-1:0]  table_id;
    logic [TBL_IDX_W-1:0] index;
    logic [TBL_DW-1:0]    wdata;
  } dzh_tbl_req_t;

  typedef struct packed {
    logic              ack;
    logic [TBL_DW-1:0] rdata;
  } dzh_tbl_rsp_t;

  // AXI4-Stream beat
  typedef struct packed {
    logic               tvalid;
    logic               tlast;
    logic [AXIS_KW-1:0] tkeep;
    logic [AXIS_DW-1:0] tdata;
  } dzh_axis_t;

  // table identifiers of the table bus
  typedef enum logic [TBL_ID_W-1:0] {
    TBL_FILTER       = 6'd1,
    TBL_MSG_TYPE     = 6'd2,
    TBL_FIELD_DESC   = 6'd3,
    TBL_HASH0        = 6'd4,
    TBL_HASH1        = 6'd5,
    TBL_BOOK_STATE   = 6'd6,
    TBL_RULE         = 6'd7,
    TBL_LIMIT        = 6'd8,
    TBL_RISK_INSTR   = 6'd9,
    TBL_RISK_SESSION = 6'd10,
    TBL_RISK_ADJUST  = 6'd11,
    TBL_SESSION      = 6'd12,
    TBL_TEMPLATE     = 6'd13,
    TBL_TEMPLATE_FMT = 6'd14
  } dzh_table_e;

  // TCP state of one session as kept by ord, for the risk window check
  typedef struct packed {
    logic        down;
    logic [31:0] snd_una;
    logic [31:0] snd_nxt;
    logic [31:0] peer_wnd;
  } dzh_sess_tcp_t;

  // a frame of a session started on its order port, ord to risk
  typedef struct packed {
    logic                 valid;
    logic                 host;
    logic [SESSION_W-1:0] session;
    logic [15:0]          bytes;
  } dzh_tx_start_t;

  // CSR targets, one rdata element each
  localparam int CSR_T_PCS_RX = 0;
  localparam int CSR_T_MAC_RX = CSR_T_PCS_RX + NUM_PORTS;
  localparam int CSR_T_PARSE = CSR_T_MAC_RX + NUM_PORTS;
  localparam int CSR_T_PCS_TX = CSR_T_PARSE + NUM_PORTS;
  localparam int CSR_T_FEED = CSR_T_PCS_TX + NUM_PORTS;
  localparam int CSR_T_BOOK = CSR_T_FEED + NUM_VENUES;
  localparam int CSR_T_TRIG = CSR_T_BOOK + NUM_VENUES;
  localparam int CSR_T_RISK = CSR_T_TRIG + NUM_VENUES;
  localparam int CSR_T_ORD = CSR_T_RISK + 1;
  localparam int CSR_T_TS = CSR_T_ORD + 1;
  localparam int CSR_TARGETS = CSR_T_TS + 1;

  // table targets, one rsp element each
  localparam int TBL_T_PARSE = 0;
  localparam int TBL_T_FEED = TBL_T_PARSE + NUM_PORTS;
  localparam int TBL_T_BOOK = TBL_T_FEED + NUM_VENUES;
  localparam int TBL_T_TRIG = TBL_T_BOOK + NUM_VENUES;
  localparam int TBL_T_RISK = TBL_T_TRIG + NUM_VENUES;
  localparam int TBL_T_ORD = TBL_T_RISK + 1;
  localparam int TBL_TARGETS = TBL_T_ORD + 1;

endpackage
