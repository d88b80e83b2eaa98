package dzh_pcs_rx_pkg;
  import dzh_pkg::*;

  localparam int BLOCK_BITS = 66;
  localparam int POS_W = 7;
  // an RS-FEC word can finish eleven bytes, because the first control block of a transcoded block
  // sends only four bits of its type
  localparam int WORD_LANES = HAS_25G ? 11 : 4;
  localparam int WORD_HEADERS = HAS_25G ? 2 : 1;
  localparam int WINDOW_W = 2 * SERDES_W;
  localparam int WINDOW_AW = $clog2(WINDOW_W);
  localparam int LANE_CW = $clog2(WORD_LANES + 1);
  localparam int HISTORY_W = 64;

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_AW = 3;
  localparam int FIFO_PW = FIFO_AW + 1;
  localparam int FIFO_HIGH = 6;

  // block types, IEEE 802.3 Figure 49-7
  localparam logic [7:0] TYPE_C8 = 8'h1e;
  localparam logic [7:0] TYPE_C4_O4 = 8'h2d;
  localparam logic [7:0] TYPE_C4_S4 = 8'h33;
  localparam logic [7:0] TYPE_O0_S4 = 8'h66;
  localparam logic [7:0] TYPE_O0_O4 = 8'h55;
  localparam logic [7:0] TYPE_S0 = 8'h78;
  localparam logic [7:0] TYPE_O0_C4 = 8'h4b;
  localparam logic [7:0] TYPE_T0 = 8'h87;
  localparam logic [7:0] TYPE_T1 = 8'h99;
  localparam logic [7:0] TYPE_T2 = 8'haa;
  localparam logic [7:0] TYPE_T3 = 8'hb4;
  localparam logic [7:0] TYPE_T4 = 8'hcc;
  localparam logic [7:0] TYPE_T5 = 8'hd2;
  localparam logic [7:0] TYPE_T6 = 8'he1;
  localparam logic [7:0] TYPE_T7 = 8'hff;

  // where the bytes and sync headers of one RX word sit in the window
  // {current word, previous word}, for one block position
  typedef struct packed {
    logic [LANE_CW-1:0]                     lanes;
    logic [WORD_LANES-1:0][WINDOW_AW-1:0]   lane_offset;
    logic [WORD_LANES-1:0][2:0]             lane_index;
    logic [WORD_LANES-1:0][1:0]             lane_block;
    logic [WORD_HEADERS-1:0]                header_valid;
    logic [WORD_HEADERS-1:0][WINDOW_AW-1:0] header_offset;
  } word_map_t;

  typedef word_map_t [BLOCK_BITS-1:0] map_table_t;

  // pos is the block bit of word bit 0. A byte is taken in the word that
  // holds its last bit, a sync header in the word that holds its second bit.
  function automatic map_table_t build_map(int width);
    map_table_t table_out;
    for (int pos = 0; pos < BLOCK_BITS; pos++) begin
      int lane;
      int header;
      table_out[pos] = '0;
      lane = 0;
      header = 0;
      for (int i = 0; i < width; i++) begin
        int bit_in_block;
        bit_in_block = (pos + i) % BLOCK_BITS;
        if (bit_in_block == 1 && header < WORD_HEADERS) begin
          table_out[pos].header_valid[header]  = 1'b1;
          table_out[pos].header_offset[header] = WINDOW_AW'(width + i - 1);
          header++;
        end
        if (bit_in_block >= 9 && (bit_in_block - 9) % 8 == 0 && lane < WORD_LANES) begin
          table_out[pos].lane_offset[lane] = WINDOW_AW'(width + i - 7);
          table_out[pos].lane_index[lane]  = 3'((bit_in_block - 9) / 8);
          table_out[pos].lane_block[lane]  = 2'(header);
          lane++;
        end
      end
      table_out[pos].lanes = LANE_CW'(lane);
    end
    return table_out;
  endfunction

  // RS-FEC receive events of one RX word
  typedef struct packed {
    logic       codeword;
    logic       corrected;
    logic       uncorrectable;
    logic [2:0] symbols;
    logic       align_lost;
    logic       marker_error;
  } fec_event_t;

  // codeword marks of one RX word in FEC mode
  //   lost is set on the first entry after the codeword stream broke (alignment
  //   lost, a restart or a dropped entry), so the reader sends a beat without
  //   fec. head_block is the block position of the head part of a split word.
  typedef struct packed {
    logic                 fec;
    logic                 last;
    logic                 check;
    logic                 bad;
    logic                 lost;
    logic                 marker;
    logic [CW_LEFT_W-1:0] head_block;
    logic [CW_LEFT_W-1:0] block;
    logic [CW_LEFT_W-1:0] left;
  } cw_mark_t;

  // one FIFO entry per RX word, whose head holds bytes of the frame in
  // progress and whose tail holds those of a frame that starts in the word
  typedef struct packed {
    logic [LANE_CW-1:0]         count;
    logic [LANE_CW-1:0]         split;
    logic                       head_end;
    logic                       head_error;
    logic                       head_cut;
    logic                       tail_start;
    logic                       tail_end;
    logic                       tail_error;
    logic [1:0]                 errored;
    logic                       lock_lost;
    logic [3:0]                 deleted;
    fec_event_t                 fec;
    cw_mark_t                   cw;
    logic [WORD_LANES-1:0][7:0] data;
  } entry_t;

  function automatic logic [FIFO_PW-1:0] bin_to_gray(logic [FIFO_PW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [FIFO_PW-1:0] gray_to_bin(logic [FIFO_PW-1:0] value);
    logic [FIFO_PW-1:0] result;
    result[FIFO_PW-1] = value[FIFO_PW-1];
    for (int i = FIFO_PW - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

endpackage
