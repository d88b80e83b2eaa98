module dzh_book_trig_tb;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  localparam int MAX_MESSAGES = 24000;
  localparam int DECISION_DELAY = 6;
  localparam int PREFETCH_DELAY = 3;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BEAT_BYTES = 16;
  // longest wait of a table request for its ack once the tables are initialised
  localparam int HOST_BOUND = 40;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  dzh_csr_if u_csr ();
  dzh_tbl_if u_tbl ();
  dzh_msg_if u_msg ();
  dzh_book_if u_book_link ();
  dzh_dec_if u_dec ();

  dzh_book #(
      .VENUE(0)
  ) u_book (
      .clk (clk),
      .rst (rst),
      .csr (u_csr),
      .tbl (u_tbl),
      .msg (u_msg),
      .book(u_book_link)
  );

  dzh_trig #(
      .VENUE(0)
  ) u_trig (
      .clk (clk),
      .rst (rst),
      .csr (u_csr),
      .tbl (u_tbl),
      .msg (u_msg),
      .book(u_book_link),
      .dec (u_dec)
  );

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(u_csr.req.valid)
  );

  dzh_req_monitor #(.NAME("table")) u_tbl_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(u_tbl.req.valid)
  );

  // test bookkeeping
  int unsigned cycle;
  int          errors;
  string       test_name;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] error: %s", cycle, text);
    end
  endfunction

  // reference hash, long division of key * x^32 by the polynomial
  function automatic int unsigned ref_hash(bit [31:0] key, bit [31:0] poly);
    /* verilator no_inline_task */
    bit [63:0] value;
    bit [32:0] divisor;
    value   = {key, 32'd0};
    divisor = {1'b1, poly};
    for (int i = 63; i >= 32; i--) begin
      if (value[i]) begin
        value[i-:33] = value[i-:33] ^ divisor;
      end
    end
    return value[31:0] & (HASH_BUCKETS - 1);
  endfunction

  // model hash table
  typedef struct {
    bit        valid;
    bit [31:0] key;
    int        instr;
    int        rule;
  } slot_t;

  slot_t table_model[2][HASH_BUCKETS][HASH_WAYS];
  bit    bucket_dirty[2][HASH_BUCKETS];

  function automatic int bucket_of(int t, bit [31:0] key);
    return ref_hash(key, t == 0 ? 32'h04c11db7 : 32'h1edc6f41);
  endfunction

  function automatic bit insert_key(bit [31:0] key, int instr, int rule, int first_table);
    for (int n = 0; n < 2; n++) begin
      int t;
      int b;
      t = (first_table + n) % 2;
      b = bucket_of(t, key);
      for (int w = 0; w < HASH_WAYS; w++) begin
        if (!table_model[t][b][w].valid) begin
          table_model[t][b][w] = '{1'b1, key, instr, rule};
          bucket_dirty[t][b]   = 1'b1;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit lookup_key(bit [31:0] key, output int instr, output int rule);
    instr = 0;
    rule  = 0;
    for (int t = 0; t < 2; t++) begin
      int b;
      b = bucket_of(t, key);
      for (int w = 0; w < HASH_WAYS; w++) begin
        if (table_model[t][b][w].valid && table_model[t][b][w].key == key) begin
          instr = table_model[t][b][w].instr;
          rule  = table_model[t][b][w].rule;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [255:0] encode_bucket(int t, int b);
    logic [255:0] entry;
    entry = '0;
    for (int w = 0; w < HASH_WAYS; w++) begin
      entry[64*w+:32]    = table_model[t][b][w].key;
      entry[64*w+32+:14] = 14'(table_model[t][b][w].instr);
      entry[64*w+46+:10] = 10'(table_model[t][b][w].rule);
      entry[64*w+63]     = table_model[t][b][w].valid;
    end
    return entry;
  endfunction

  // model book state
  typedef struct {
    bit [31:0] bid_px;
    bit [31:0] bid_qty;
    bit [31:0] ask_px;
    bit [31:0] ask_qty;
    bit [31:0] last_px;
    bit [31:0] last_qty;
  } book_t;

  book_t book_model[NUM_INSTR];

  function automatic longint book_value(book_t s, int code);
    /* verilator no_inline_task */
    case (code)
      8: return longint'(signed'(s.bid_px));
      9: return longint'({32'd0, s.bid_qty});
      10: return longint'(signed'(s.ask_px));
      11: return longint'({32'd0, s.ask_qty});
      12: return longint'(signed'(s.last_px));
      13: return longint'({32'd0, s.last_qty});
      default: return 0;
    endcase
  endfunction

  // model rules
  typedef struct {
    bit        enable;
    bit [3:0]  lhs;
    bit [2:0]  op;
    bit [2:0]  rhs;
    bit [31:0] value;
  } condition_t;

  typedef struct {
    bit [31:0]  type_mask;
    bit         enable;
    condition_t condition[4];
    bit [2:0]   session;
    bit         side;
    bit [3:0]   price_src;
    bit [15:0]  price_ofs;
    bit [2:0]   qty_src;
    bit [23:0]  qty;
  } rule_t;

  rule_t rule_model[NUM_RULES];

  function automatic logic [255:0] encode_rule(rule_t r);
    /* verilator no_inline_task */
    logic [255:0] entry;
    entry = '0;
    entry[31:0] = r.type_mask;
    entry[32] = r.enable;
    for (int j = 0; j < 4; j++) begin
      int base;
      base = 33 + 43 * j;
      entry[base] = r.condition[j].enable;
      entry[base+1+:4] = r.condition[j].lhs;
      entry[base+5+:3] = r.condition[j].op;
      entry[base+8+:3] = r.condition[j].rhs;
      entry[base+11+:32] = r.condition[j].value;
    end
    entry[205+:3] = r.session;
    entry[208] = r.side;
    entry[209+:4] = r.price_src;
    entry[213+:16] = r.price_ofs;
    entry[229+:3] = r.qty_src;
    entry[232+:24] = r.qty;
    return entry;
  endfunction

  // messages
  int                   message_count;
  int                   message_start    [MAX_MESSAGES];
  int                   message_length   [MAX_MESSAGES];
  int                   message_type     [MAX_MESSAGES];
  dzh_book_op_e         message_op       [MAX_MESSAGES];
  bit                   message_known    [MAX_MESSAGES];
  bit                   message_malformed[MAX_MESSAGES];
  bit            [ 7:0] message_has      [MAX_MESSAGES];
  int                   message_end      [MAX_MESSAGES] [8];
  longint               message_field    [MAX_MESSAGES] [8];
  int                   message_landed   [MAX_MESSAGES] [8];
  bit            [63:0] message_seq      [MAX_MESSAGES];
  bit            [ 2:0] message_port     [MAX_MESSAGES];
  bit            [15:0] message_frame    [MAX_MESSAGES];
  dzh_vstate_e          message_vstate   [MAX_MESSAGES];
  bit            [63:0] message_ts       [MAX_MESSAGES];
  dzh_book_op_e         type_op          [   NUM_TYPES];

  // expected results per message
  bit                   expect_lookup    [MAX_MESSAGES];
  bit                   expect_hit       [MAX_MESSAGES];
  int                   expect_instr     [MAX_MESSAGES];
  bit                   expect_fire      [MAX_MESSAGES];
  bit            [ 7:0] expect_needed    [MAX_MESSAGES];
  dzh_decision_t        expect_record    [MAX_MESSAGES];
  int                   expect_missing;
  int                   cover_condition  [           2] [2] [8][2];
  int                   cover_price      [           2];
  int                   cover_qty        [           3];
  int                   cover_notional   [           4];
  int                   expect_lookups;
  int                   expect_misses;

  function automatic bit compare(longint left, longint right, bit [2:0] op);
    /* verilator no_inline_task */
    case (op)
      0: return left == right;
      1: return left != right;
      2: return left < right;
      3: return left <= right;
      4: return left > right;
      5: return left >= right;
      default: return 1'b0;
    endcase
  endfunction

  function automatic longint operand(int k, book_t s, bit [3:0] code);
    if (code < 8) begin
      return message_field[k][code];
    end
    return book_value(s, int'(code));
  endfunction

  // magnitude of the wrapped 32-bit price times the quantity, in 64-bit integers
  function automatic longint unsigned notional_ref(logic signed [PRICE_W-1:0] price,
                                                   logic [QTY_W-1:0] qty);
    longint px;
    longint unsigned magnitude;
    px = longint'(price);
    magnitude = px < 0 ? longint'(-px) : px;
    return magnitude * longint'(qty);
  endfunction

  // model of one message in stream order
  function automatic void model_message(int k);
    int instr;
    int rule_index;
    bit hit;
    book_t prior;
    rule_t r;
    bit [7:0] needed;
    bit fire;
    longint right;
    longint quantity_field;
    dzh_decision_t record;

    expect_lookup[k] = message_known[k] && message_has[k][0];
    expect_fire[k]   = 1'b0;
    if (!expect_lookup[k]) begin
      return;
    end
    expect_lookups++;
    hit = lookup_key(message_field[k][0][31:0], instr, rule_index);
    expect_hit[k] = hit;
    expect_instr[k] = instr;
    if (!hit) begin
      expect_misses++;
      return;
    end
    prior = book_model[instr];
    r = rule_model[rule_index];

    if (r.enable && r.type_mask[message_type[k]]) begin
      needed = 8'd1;
      for (int j = 0; j < 4; j++) begin
        if (r.condition[j].enable && r.condition[j].lhs < 8) begin
          needed[r.condition[j].lhs] = 1'b1;
        end
      end
      if (r.price_src < 8) needed[r.price_src] = 1'b1;
      if (r.qty_src != 0) needed[r.qty_src] = 1'b1;
      if ((needed & ~message_has[k]) != 0) begin
        expect_missing++;
      end else begin
        fire = 1'b1;
        for (int j = 0; j < 4; j++) begin
          if (r.condition[j].enable) begin
            right = longint'(signed'(r.condition[j].value));
            if (r.condition[j].rhs >= 1 && r.condition[j].rhs <= 6) begin
              right += book_value(prior, 7 + int'(r.condition[j].rhs));
            end
            if (!compare(operand(k, prior, r.condition[j].lhs), right, r.condition[j].op)) begin
              fire = 1'b0;
              cover_condition[r.condition[j].lhs>=8][r.condition[j].rhs>=1&&r.condition[j].rhs<=6][r.condition[j].op][0]++;
            end else begin
              cover_condition[r.condition[j].lhs>=8][r.condition[j].rhs>=1&&r.condition[j].rhs<=6][r.condition[j].op][1]++;
            end
          end
        end
        record = '0;
        record.valid = 1'b1;
        record.venue = '0;
        record.tag = MSG_TAG_W'(k);
        record.instr = INSTR_W'(instr);
        record.rule = RULE_W'(rule_index);
        record.session = r.session;
        record.side = dzh_side_e'(r.side);
        record.price = PRICE_W'(operand(k, prior, r.price_src) + longint'(signed'(r.price_ofs)));
        record.qty = QTY_W'(r.qty);
        cover_price[r.price_src>=8]++;
        if (r.qty_src != 0) begin
          quantity_field = message_field[k][r.qty_src];
          if (unsigned'(quantity_field) < 64'(r.qty)) begin
            record.qty = QTY_W'(quantity_field);
            cover_qty[2]++;
          end else begin
            cover_qty[1]++;
          end
        end else begin
          cover_qty[0]++;
        end
        record.seq = message_seq[k];
        record.key = message_field[k][0][31:0];
        record.trig_port = message_port[k];
        record.trig_frame = message_frame[k];
        record.trig_vstate = message_vstate[k];
        record.rx_ts = message_ts[k];
        record.notional = notional_ref(record.price, record.qty);
        cover_notional[0] += int'(record.price < 0);
        cover_notional[1] += int'(record.price == PRICE_W'(32'h80000000));
        cover_notional[2] += int'(record.qty == QTY_W'(24'hffffff));
        cover_notional[3] += int'(record.price == PRICE_W'(32'h80000000) &&
                                  record.qty == QTY_W'(24'hffffff));
        expect_fire[k] = fire;
        expect_needed[k] = needed;
        expect_record[k] = record;
      end
    end

    book_model[instr] = apply_message(k, prior);
  endfunction

  // stream driver, bytes arrive at a set rate and leave the line buffer at up
  // to one beat per cycle, one message start per cycle
  bit  streaming;
  int  stream_pos;
  int  stream_end;
  int  stream_next;
  real stream_rate;
  real stream_avail;
  bit  stall_seen;
  bit  stall_before;
  bit  stall_earlier;
  int  stall_cycles_seen;

  function automatic dzh_msg_t drive_stream();
    dzh_msg_t out;
    int low;
    int high;
    int starts;
    out = '0;
    if (!streaming) begin
      return out;
    end
    stream_avail += stream_rate;
    if (stall_earlier) begin
      return out;
    end
    low  = stream_pos;
    high = stream_pos + ((stream_avail >= BEAT_BYTES) ? BEAT_BYTES : int'($floor(stream_avail)));
    if (high > stream_end) high = stream_end;
    starts = 0;
    for (int k = stream_next; k < message_count && message_start[k] < high; k++) begin
      if (message_start[k] >= low) begin
        starts++;
        if (starts == 2) begin
          high = message_start[k];
          break;
        end
      end
    end
    // at most one key per cycle
    starts = 0;
    for (int k = stream_next; k < message_count && message_start[k] < high; k++) begin
      int key_byte;
      key_byte = message_start[k] + message_end[k][0];
      if (message_has[k][0] && key_byte >= low && key_byte < high) begin
        starts++;
        if (starts == 2) begin
          high = key_byte;
          break;
        end
      end
    end
    stream_avail -= real'(high - low);
    for (int k = stream_next; k < message_count && message_start[k] < high; k++) begin
      int slot;
      if (message_start[k] + message_length[k] <= low) continue;
      slot = (message_start[k] >= low) ? 1 : 0;
      out[slot].valid = 1'b1;
      out[slot].start = slot == 1;
      out[slot].known = message_known[k];
      out[slot].tag = MSG_TAG_W'(k);
      out[slot].type_index = TYPE_W'(message_type[k]);
      out[slot].book_op = message_op[k];
      out[slot].seq = message_seq[k];
      out[slot].port = message_port[k];
      out[slot].frame_id = message_frame[k];
      out[slot].vstate = message_vstate[k];
      out[slot].rx_ts = message_ts[k];
      for (int f = 0; f < NUM_SLOTS; f++) begin
        int last_byte;
        last_byte = message_start[k] + message_end[k][f];
        if (message_has[k][f] && last_byte >= low && last_byte < high) begin
          out[slot].field_valid[f] = 1'b1;
          out[slot].field[f] = message_field[k][f];
          message_landed[k][f] = int'(cycle);
        end
      end
      if (message_start[k] + message_length[k] - 1 < high) begin
        out[slot].last = 1'b1;
        out[slot].malformed = message_malformed[k];
      end
    end
    stream_pos = high;
    while (stream_next < message_count &&
           message_start[stream_next] + message_length[stream_next] <= stream_pos) begin
      stream_next++;
    end
    if (stream_pos >= stream_end) begin
      streaming = 1'b0;
    end
    return out;
  endfunction

  // monitors
  typedef struct {
    int            cycle;
    int            lane;
    dzh_decision_t record;
  } seen_decision_t;

  typedef struct {
    int            cycle;
    dzh_prefetch_t record;
  } seen_prefetch_t;

  seen_decision_t seen_decisions [$];
  seen_prefetch_t seen_prefetches[$];
  bit             init_seen;
  book_t          seen_states    [$];
  bit             state_due;

  function automatic void sample_outputs();
    for (int lane = 0; lane < MSG_SLOTS; lane++) begin
      if (u_dec.dec[0][lane].valid === 1'b1) begin
        seen_decisions.push_back('{int'(cycle), lane, u_dec.dec[0][lane]});
        for (int c = 0; c < DEC_COPIES; c++) begin
          if (u_dec.copy[0][lane][c].tag !== u_dec.dec[0][lane].tag ||
              u_dec.copy[0][lane][c].instr !== u_dec.dec[0][lane].instr ||
              u_dec.copy[0][lane][c].session !== u_dec.dec[0][lane].session ||
              u_dec.copy[0][lane][c].side !== u_dec.dec[0][lane].side) begin
            fail($sformatf("decision lane %0d: copy %0d differs from the decision", lane, c));
          end
        end
      end else if (u_dec.dec[0][lane].valid !== 1'b0 && !rst) begin
        fail("decision valid unknown");
      end
    end
    if (u_dec.pre[0].valid === 1'b1) begin
      seen_prefetches.push_back('{int'(cycle), u_dec.pre[0]});
    end
    if (state_due) begin
      seen_states.push_back('{
          u_book_link.state.bid_px,
          u_book_link.state.bid_qty,
          u_book_link.state.ask_px,
          u_book_link.state.ask_qty,
          u_book_link.state.last_px,
          u_book_link.state.last_qty
      });
    end
    state_due = u_book_link.valid === 1'b1 && u_book_link.hit === 1'b1;
    stall_earlier = stall_before;
    stall_before = stall_seen;
    stall_seen = u_msg.stall === 1'b1;
    if (stall_seen && init_seen) begin
      stall_cycles_seen++;
    end
  endfunction

  // every cycle the outputs are sampled and the stream inputs driven
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end
    sample_outputs();
    u_msg.msg = drive_stream();
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // host buses
  task automatic csr_read(logic [15:0] address, int target, output logic [31:0] value);
    step();
    u_csr.req.valid = 1'b1;
    u_csr.req.addr  = address;
    u_csr_monitor.issue();
    step();
    u_csr.req = '0;
    step();
    value = u_csr.rdata[target];
  endtask

  int table_wait_max;
  int table_last_issue;
  int table_last_ack;

  task automatic table_access(bit write, dzh_table_e table_id, int index, logic [255:0] data,
                              output logic [255:0] rdata);
    int waited;
    step();
    u_tbl.req.valid    = 1'b1;
    u_tbl.req.write    = write;
    u_tbl.req.table_id = table_id;
    u_tbl.req.index    = TBL_IDX_W'(index);
    u_tbl.req.wdata    = data;
    u_tbl_monitor.issue();
    table_last_issue   = int'(cycle);
    waited = 0;
    rdata  = '0;
    step();
    u_tbl.req = '0;
    forever begin
      waited++;
      if (u_tbl.rsp[TBL_T_BOOK].ack === 1'b1 || u_tbl.rsp[TBL_T_TRIG].ack === 1'b1) begin
        rdata = u_tbl.rsp[TBL_T_BOOK].rdata | u_tbl.rsp[TBL_T_TRIG].rdata;
        table_last_ack = int'(cycle);
        if (waited > table_wait_max) table_wait_max = waited;
        if (init_seen && waited > HOST_BOUND) begin
          fail($sformatf("table %0d index %0d acknowledged after %0d cycles", table_id, index,
                         waited));
        end
        break;
      end
      if (waited > 4096) begin
        fail($sformatf("table %0d index %0d not acknowledged", table_id, index));
        break;
      end
      step();
    end
  endtask

  task automatic table_write(dzh_table_e table_id, int index, logic [255:0] data);
    logic [255:0] unused;
    table_access(1'b1, table_id, index, data, unused);
  endtask

  task automatic write_dirty_buckets();
    for (int t = 0; t < 2; t++) begin
      for (int b = 0; b < HASH_BUCKETS; b++) begin
        if (bucket_dirty[t][b]) begin
          table_write(t == 0 ? TBL_HASH0 : TBL_HASH1, b, encode_bucket(t, b));
          bucket_dirty[t][b] = 1'b0;
        end
      end
    end
  endtask

  task automatic write_rule(int index, rule_t r);
    rule_model[index] = r;
    table_write(TBL_RULE, index, encode_rule(r));
  endtask

  // message generation
  bit [31:0] key_pool         [$];
  bit [31:0] miss_pool        [$];
  int        length_min;
  int        length_max;
  int        frame_messages;
  int        frame_gap_bytes;
  int        field_chance;
  int        unknown_chance;
  int        malformed_chance;
  int        value_spread;
  bit        key_first;

  function automatic longint random_value();
    if (value_spread == 0) begin
      return longint'({$urandom(), $urandom()});
    end
    return longint'(int'($urandom_range(2 * value_spread)) - value_spread + 100);
  endfunction

  function automatic void add_message(int length, int key_end, bit [31:0] key, bit [7:0] has,
                                      int field_ends[8], int type_index);
    int k;
    k = message_count;
    message_count++;
    message_start[k]  = stream_end;
    message_length[k] = length;
    stream_end += length;
    message_type[k] = type_index;
    message_op[k] = type_op[type_index];
    message_known[k] = 1'b1;
    message_malformed[k] = ($urandom_range(99) < malformed_chance);
    message_has[k] = has;
    for (int f = 0; f < 8; f++) begin
      message_end[k][f] = field_ends[f];
      message_field[k][f] = random_value();
      message_landed[k][f] = -1;
    end
    message_end[k][0] = key_end;
    message_field[k][0] = longint'({32'd0, key});
    message_seq[k] = 64'h1000 + 64'(k);
    message_port[k] = 3'($urandom_range(1));
    message_frame[k] = 16'($urandom());
    message_vstate[k] = dzh_vstate_e'($urandom_range(2));
    message_ts[k] = {$urandom(), $urandom()};
  endfunction

  function automatic void add_unknown(int length);
    int k;
    k = message_count;
    message_count++;
    message_start[k]  = stream_end;
    message_length[k] = length;
    stream_end += length;
    message_type[k] = 31;
    message_op[k] = BOOK_OP_NONE;
    message_known[k] = 1'b0;
    message_malformed[k] = 1'b0;
    message_has[k] = '0;
    message_seq[k] = 64'h1000 + 64'(k);
    message_port[k] = '0;
    message_frame[k] = '0;
    message_vstate[k] = VSTATE_PENDING;
    message_ts[k] = '0;
  endfunction

  // a random message with fields at random places
  function automatic void add_random_message(bit [31:0] key);
    int length;
    int key_end;
    int ends[8];
    bit [7:0] has;
    int widths[4] = '{1, 2, 4, 8};
    length = int'($urandom_range(length_max - length_min)) + length_min;
    key_end = key_first ? 6 : int'($urandom_range(length - 7)) + 6;
    has = 8'd1;
    for (int f = 1; f < 8; f++) begin
      int width;
      width = widths[$urandom_range(3)];
      if (width > length - 3) width = 1;
      ends[f] = int'($urandom_range(length - 3 - width)) + 2 + width;
      if (int'($urandom_range(99)) < field_chance) has[f] = 1'b1;
    end
    ends[0] = key_end;
    add_message(length, key_end, key, has, ends, int'($urandom_range(7)));
  endfunction

  function automatic void add_frame_gap();
    stream_end += frame_gap_bytes;
  endfunction

  function automatic void build_stream(int count);
    for (int k = 0; k < count; k++) begin
      bit [31:0] key;
      if (frame_messages != 0 && k % frame_messages == 0) begin
        add_frame_gap();
      end
      if (int'($urandom_range(99)) < unknown_chance) begin
        add_unknown(int'($urandom_range(length_max - length_min)) + length_min);
        continue;
      end
      if (miss_pool.size() != 0 && $urandom_range(9) == 0) begin
        key = miss_pool[$urandom_range(miss_pool.size()-1)];
      end else begin
        key = key_pool[$urandom_range(key_pool.size()-1)];
      end
      add_random_message(key);
    end
  endfunction

  // the model runs in stream order once the tables for the stream are set
  int modelled;

  function automatic void model_stream();
    for (int k = modelled; k < message_count; k++) begin
      model_message(k);
    end
    modelled = message_count;
  endfunction

  task automatic run_stream(real rate);
    model_stream();
    write_dirty_buckets();
    stream_rate  = rate;
    stream_avail = 0.0;
    streaming    = 1'b1;
    while (streaming) step();
    steps(40);
  endtask

  // keys and instruments
  int instrument_rule[NUM_INSTR];

  function automatic void make_keys(int count, int instrument_step, int instrument_offset,
                                    int misses);
    for (int n = 0; n < count; n++) begin
      bit [31:0] key;
      int instr;
      instr = (n * instrument_step + instrument_offset) % NUM_INSTR;
      do key = $urandom(); while (key == 0);
      if (insert_key(key, instr, instrument_rule[instr], int'($urandom_range(1)))) begin
        key_pool.push_back(key);
      end
    end
    for (int n = 0; n < misses; n++) begin
      bit [31:0] key;
      int unused_instr;
      int unused_rule;
      do key = $urandom(); while (lookup_key(key, unused_instr, unused_rule));
      miss_pool.push_back(key);
    end
  endfunction

  function automatic rule_t always_rule(int session);
    rule_t r;
    r = '{default: '0};
    r.type_mask = '1;
    r.enable = 1'b1;
    r.session = 3'(session);
    r.side = session[0];
    r.price_src = 4'd14;
    r.price_ofs = 16'(session * 3 + 1);
    r.qty = 24'(100 + session);
    return r;
  endfunction

  function automatic rule_t random_rule();
    rule_t r;
    r = '{default: '0};
    r.type_mask = $urandom() | 32'h1;
    if ($urandom_range(1) == 0) r.type_mask |= 32'hff;
    r.enable = $urandom_range(9) != 0;
    for (int j = 0; j < 4; j++) begin
      r.condition[j].enable = $urandom_range(1) != 0;
      r.condition[j].lhs = 4'($urandom_range(15));
      r.condition[j].op = ($urandom_range(99) < 3) ? 3'(6 + $urandom_range(1)) :
          3'($urandom_range(5));
      r.condition[j].rhs = 3'($urandom_range(7));
      r.condition[j].value = 32'(int'($urandom_range(2 * value_spread)) - value_spread +
                                 ((r.condition[j].rhs == 0 || r.condition[j].rhs == 7) ? 100 : 0));
    end
    r.session = 3'($urandom_range(7));
    r.side = 1'($urandom_range(1));
    r.price_src = 4'($urandom_range(15));
    r.price_ofs = 16'($urandom());
    r.qty_src = 3'($urandom_range(7));
    r.qty = 24'($urandom_range(300));
    return r;
  endfunction

  // checks
  int latency_min;
  int latency_max;
  int decisions_expected;
  int pair_cycles;

  function automatic void check_results();
    int decision_index;
    int prefetch_index;
    decision_index = 0;
    prefetch_index = 0;
    latency_min = 1 << 30;
    latency_max = -1;
    decisions_expected = 0;
    for (int k = 0; k < message_count; k++) begin
      if (expect_lookup[k]) begin
        if (prefetch_index >= seen_prefetches.size()) begin
          fail($sformatf("message %0d: no prefetch", k));
        end else begin
          seen_prefetch_t p;
          p = seen_prefetches[prefetch_index++];
          if (p.cycle != message_landed[k][0] + PREFETCH_DELAY ||
              p.record.tag != MSG_TAG_W'(k) || p.record.hit != expect_hit[k] ||
              (expect_hit[k] && p.record.instr != INSTR_W'(expect_instr[k]))) begin
            fail($sformatf(
                 "message %0d: prefetch cycle %0d tag %0d hit %0d instr %0d, expected %0d %0d %0d %0d",
                 k,
                 p.cycle,
                 p.record.tag,
                 p.record.hit,
                 p.record.instr,
                 message_landed[k][0] + PREFETCH_DELAY,
                 k % 16,
                 expect_hit[k],
                 expect_instr[k]
                 ));
          end
        end
      end
      if (expect_fire[k]) begin
        int deciding;
        decisions_expected++;
        deciding = -1;
        for (int f = 0; f < 8; f++) begin
          if (expect_needed[k][f] && message_landed[k][f] > deciding) begin
            deciding = message_landed[k][f];
          end
        end
        if (decision_index >= seen_decisions.size()) begin
          fail($sformatf("message %0d: decision missing", k));
        end else begin
          seen_decision_t d;
          d = seen_decisions[decision_index++];
          if (d.record != expect_record[k]) begin
            fail($sformatf("message %0d: decision %p, expected %p", k, d.record, expect_record[k]));
          end
          if (d.cycle - deciding < latency_min) latency_min = d.cycle - deciding;
          if (d.cycle - deciding > latency_max) latency_max = d.cycle - deciding;
          if (d.cycle != deciding + DECISION_DELAY) begin
            fail($sformatf(
                 "message %0d: decision in cycle %0d, last field read in %0d", k, d.cycle, deciding
                 ));
          end
          if (d.lane == 1) begin
            pair_cycles++;
            if (decision_index < 2 || seen_decisions[decision_index-2].cycle != d.cycle) begin
              fail($sformatf("message %0d: lane 1 without lane 0", k));
            end
          end else if (decision_index >= 2 &&
                       seen_decisions[decision_index-2].cycle == d.cycle) begin
            fail($sformatf("message %0d: older decision of the cycle not in lane 0", k));
          end
        end
      end
    end
    if (decision_index != seen_decisions.size()) begin
      fail($sformatf("%0d decisions seen, %0d expected", seen_decisions.size(), decision_index));
    end
    if (prefetch_index != seen_prefetches.size()) begin
      fail($sformatf("%0d prefetches seen, %0d expected", seen_prefetches.size(), prefetch_index));
    end
  endfunction

  task automatic check_state(int first, int count, int stride);
    for (int n = 0; n < count; n++) begin
      int instr;
      logic [255:0] entry;
      book_t s;
      instr = (first + n * stride) % NUM_INSTR;
      table_access(1'b0, TBL_BOOK_STATE, instr, '0, entry);
      s = book_model[instr];
      if (entry != {64'd0, s.last_qty, s.last_px, s.ask_qty, s.ask_px, s.bid_qty, s.bid_px}) begin
        fail($sformatf("instrument %0d: state %h", instr, entry[191:0]));
      end
    end
  endtask

  int wb_peak;

  task automatic check_counters();
    logic [31:0] value;
    csr_read(venue_addr(0, BOOK_LOOKUPS), CSR_T_BOOK, value);
    if (value != 32'(expect_lookups))
      fail($sformatf("LOOKUPS %0d, expected %0d", value, expect_lookups));
    csr_read(venue_addr(0, BOOK_MISSES), CSR_T_BOOK, value);
    if (value != 32'(expect_misses))
      fail($sformatf("MISSES %0d, expected %0d", value, expect_misses));
    csr_read(venue_addr(0, TRIG_DECISIONS), CSR_T_TRIG, value);
    if (value != 32'(decisions_expected)) begin
      fail($sformatf("DECISIONS %0d, expected %0d", value, decisions_expected));
    end
    csr_read(venue_addr(0, TRIG_MISSING), CSR_T_TRIG, value);
    if (value != 32'(expect_missing))
      fail($sformatf("MISSING %0d, expected %0d", value, expect_missing));
    csr_read(venue_addr(0, BOOK_WB_PEAK), CSR_T_BOOK, value);
    wb_peak = int'(value);
    csr_read(venue_addr(0, BOOK_STALL_CYCLES), CSR_T_BOOK, value);
    if (value != 32'(stall_cycles_seen)) begin
      fail($sformatf("STALL_CYCLES %0d, %0d seen", value, stall_cycles_seen));
    end
  endtask

  // bring-up
  task automatic reset_and_init();
    u_msg.msg = '0;
    u_tbl.req = '0;
    u_csr.req = '0;
    rst = 1'b1;
    steps(4);
    rst = 1'b0;
    wait_init();
  endtask

  task automatic wait_init();
    logic [31:0] book_status;
    logic [31:0] trig_status;
    int polls;
    polls = 0;
    do begin
      steps(200);
      csr_read(venue_addr(0, BOOK_STATUS), CSR_T_BOOK, book_status);
      csr_read(venue_addr(0, TRIG_STATUS), CSR_T_TRIG, trig_status);
      polls++;
    end while (!(book_status[0] && trig_status[0]) && polls < 100);
    if (!(book_status[0] && trig_status[0])) begin
      fail("initialisation did not finish");
    end
    init_seen = 1'b1;
    stall_cycles_seen = 0;
  endtask

  task automatic finish_test();
    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // tests
  function automatic void setup_common();
    for (int t = 0; t < NUM_TYPES; t++) begin
      type_op[t] = dzh_book_op_e'(t % 5);
    end
    for (int i = 0; i < NUM_INSTR; i++) begin
      book_model[i] = '{default: '0};
      instrument_rule[i] = i % NUM_RULES;
    end
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_model[r] = '{default: '0};
    end
    length_min = 16;
    length_max = 16;
    frame_messages = 0;
    frame_gap_bytes = 0;
    field_chance = 80;
    unknown_chance = 0;
    malformed_chance = 0;
    value_spread = 0;
    key_first = 1'b0;
  endfunction

  function automatic void check_hash_examples();
    if (ref_hash(
            32'h12345678, 32'h04c11db7
        ) != (32'h188e5750 & (HASH_BUCKETS - 1)) || ref_hash(
            32'hdeadbeef, 32'h1edc6f41
        ) != (32'hbc4c781e & (HASH_BUCKETS - 1))) begin
      fail("reference hash disagrees with the documented examples");
    end
  endfunction

  task automatic test_lookup();
    logic [255:0] entry;
    bit [31:0] shared_key;
    int b;
    int filled;
    // keys in both tables, full buckets and misses
    make_keys(600, 1, 0, 40);
    for (int r = 0; r < NUM_RULES; r++) rule_model[r] = always_rule(r % 8);
    for (int r = 0; r < 64; r++) write_rule(r, rule_model[r]);
    for (int r = 64; r < NUM_RULES; r += 61) write_rule(r, rule_model[r]);
    b = bucket_of(0, key_pool[0]);
    filled = 0;
    for (int n = 0; n < 200000 && filled < 4; n++) begin
      bit [31:0] key;
      key = $urandom();
      if (bucket_of(0, key) == b) begin
        int unused_instr;
        int unused_rule;
        if (!lookup_key(
                key, unused_instr, unused_rule
            ) && insert_key(
                key, 700 + filled, instrument_rule[700+filled], 0
            )) begin
          key_pool.push_back(key);
        end
        filled++;
      end
    end
    // one key held in both sub-tables, as in the middle of a move
    do shared_key = $urandom(); while (shared_key == 0);
    for (int t = 0; t < 2; t++) begin
      int bucket;
      bucket = bucket_of(t, shared_key);
      table_model[t][bucket][3] = '{1'b1, shared_key, 900, instrument_rule[900]};
      bucket_dirty[t][bucket] = 1'b1;
    end
    key_pool.push_back(shared_key);
    write_dirty_buckets();
    for (int r = 0; r < NUM_RULES; r++) begin
      if (r >= 64 && (r - 64) % 61 != 0) rule_model[r] = '{default: '0};
    end
    for (int t = 0; t < 2; t++) begin
      int bucket;
      bucket = bucket_of(t, key_pool[t]);
      table_access(1'b0, t == 0 ? TBL_HASH0 : TBL_HASH1, bucket, '0, entry);
      if (entry != encode_bucket(t, bucket))
        fail($sformatf("bucket %0d read back %h", bucket, entry));
    end
    unknown_chance = 5;
    length_min = 8;
    length_max = 40;
    build_stream(3000);
    run_stream(9.697);
  endtask

  task automatic test_forward();
    // few instruments, back to back at up to one message per cycle, then at
    // 10G where many messages end after their state is read
    make_keys(12, 1, 40, 2);
    for (int r = 40; r < 52; r++) begin
      rule_model[r] = always_rule(r % 8);
      rule_model[r].price_src = 4'(8 + r % 6);
      rule_model[r].condition[0] = '{1'b1, 4'(8 + (r + 1) % 6), 3'd5, 3'd0, 32'h80000000};
      rule_model[r].condition[1] = '{
          1'b1,
          4'(8 + (r + 2) % 6),
          3'(2 + r % 4),
          3'(1 + (r + 3) % 6),
          32'(r % 3)
      };
      write_rule(r, rule_model[r]);
    end
    length_min = 8;
    length_max = 24;
    malformed_chance = 5;
    build_stream(3000);
    run_stream(16.0);
    length_max = 40;
    build_stream(2000);
    run_stream(3.879);
    check_state(40, 12, 1);
  endtask

  task automatic test_same_bank();
    // 1,500-byte frames of 16-byte messages at 25G, every message on a
    // different instrument of bank 0
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = (i / 4) % 32;
    make_keys(NUM_INSTR / 4 < 1024 ? NUM_INSTR / 4 : 1024, 4, 0, 0);
    for (int r = 0; r < 32; r++) begin
      rule_model[r] = always_rule(r % 8);
      rule_model[r].price_src = 4'd12;
      write_rule(r, rule_model[r]);
    end
    write_dirty_buckets();
    key_first = 1'b0;
    frame_messages = 91;
    frame_gap_bytes = 82;
    for (int k = 0; k < 91 * 200; k++) begin
      if (k % frame_messages == 0) add_frame_gap();
      add_random_message(key_pool[k%key_pool.size()]);
    end

    // state reads of an instrument outside the stream wait for frame gaps
    book_model[5] = '{32'd11, 32'd12, 32'd13, 32'd14, 32'd15, 32'd16};
    table_write(TBL_BOOK_STATE, 5, {64'd0, 32'd16, 32'd15, 32'd14, 32'd13, 32'd12, 32'd11});
    model_stream();
    stream_rate  = 9.697;
    stream_avail = 0.0;
    streaming    = 1'b1;
    for (int n = 0; n < 20; n++) begin
      steps(200 + 23 * n);
      check_state(5, 1, 1);
    end
    while (streaming) step();
    steps(40);
    check_state(0, 64, 4);
    if (stall_cycles_seen != 0) fail($sformatf("stalled for %0d cycles", stall_cycles_seen));
  endtask

  task automatic test_stall();
    // 8-byte messages at one per cycle on one bank need more than the two
    // copies give, so the book must hold the feed and lose nothing
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = (i / 4) % 32;
    make_keys(512, 4, 1, 0);
    for (int r = 0; r < 32; r++) begin
      rule_model[r] = always_rule(r % 8);
      rule_model[r].price_src = 4'd8;
      write_rule(r, rule_model[r]);
    end
    write_dirty_buckets();
    length_min = 8;
    length_max = 8;
    key_first  = 1'b1;
    for (int k = 0; k < 3000; k++) add_random_message(key_pool[k%key_pool.size()]);
    run_stream(16.0);
    check_state(1, 64, 4);
    if (stall_cycles_seen == 0) fail("the book never stalled");
  endtask

  task automatic test_host_pressure();
    // State writes to one bank while its keys land in every cycle, so a write can meet a bank
    // whose buffer the keys in flight will fill. The written instruments are outside the stream.
    localparam int PRESSED = 32;
    int first;
    int written;
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = (i / 4) % 32;
    make_keys(NUM_INSTR / 8, 4, 1, 0);
    for (int r = 0; r < 32; r++) begin
      rule_model[r] = always_rule(r % 8);
      rule_model[r].price_src = 4'd8;
      write_rule(r, rule_model[r]);
    end
    write_dirty_buckets();
    length_min = 8;
    length_max = 8;
    key_first  = 1'b1;
    for (int k = 0; k < 3000; k++) add_random_message(key_pool[k%key_pool.size()]);
    model_stream();

    first        = NUM_INSTR / 2 + 1;
    written      = 0;
    stream_rate  = 16.0;
    stream_avail = 0.0;
    streaming    = 1'b1;
    fork
      while (streaming) begin
        int instr;
        instr = first + 4 * (written % PRESSED);
        book_model[instr] = random_state();
        table_write(TBL_BOOK_STATE, instr, encode_state(book_model[instr]));
        written++;
      end
      while (streaming) step();
    join
    steps(40);
    check_state(first, PRESSED, 4);
    $display("%0d state writes under same-bank keys", written);
    if (written < 2 * PRESSED) fail("too few state writes under traffic");
  endtask

  task automatic test_conditions();
    value_spread = 4;
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = i % 200;
    make_keys(200, 7, 3, 4);
    for (int r = 0; r < NUM_RULES; r++) begin
      if (r < 200) begin
        rule_model[r] = random_rule();
        // every condition kind on meaningful operands in the first rules
        if (r < 96) begin
          int kind;
          kind = r % 24;
          rule_model[r].condition[0].enable = 1'b1;
          rule_model[r].condition[0].lhs = (kind >= 12) ? 4'(8 + $urandom_range(5)) :
              4'(1 + $urandom_range(3));
          rule_model[r].condition[0].rhs = ((kind / 6) % 2 == 1) ? 3'(1 + $urandom_range(5)) : 3'd0;
          rule_model[r].condition[0].op = 3'(kind % 6);
          rule_model[r].condition[0].value =
              32'(int'($urandom_range(2 * value_spread)) - value_spread +
                  (rule_model[r].condition[0].rhs == 0 ? 100 : 0));
        end
        write_rule(r, rule_model[r]);
      end else begin
        rule_model[r] = '{default: '0};
      end
    end
    // preset book values near the constants
    for (int n = 0; n < 200; n++) begin
      int instr;
      book_t s;
      instr = (n * 7 + 3) % NUM_INSTR;
      s.bid_px = 32'(100 + $urandom_range(8)) - 4;
      s.bid_qty = 32'(100 + $urandom_range(8));
      s.ask_px = 32'(100 + $urandom_range(8)) - 4;
      s.ask_qty = 32'(100 + $urandom_range(8));
      s.last_px = -32'sd5;
      s.last_qty = 32'(100 + $urandom_range(8));
      book_model[instr] = s;
      table_write(TBL_BOOK_STATE, instr, {
                  64'd0, s.last_qty, s.last_px, s.ask_qty, s.ask_px, s.bid_qty, s.bid_px});
    end
    field_chance = 90;
    length_min   = 12;
    length_max   = 48;
    build_stream(20000);
    run_stream(9.697);
    check_state(3, 200, 7);
    for (int lhs = 0; lhs < 2; lhs++) begin
      for (int rhs = 0; rhs < 2; rhs++) begin
        for (int op = 0; op < 6; op++) begin
          if (cover_condition[lhs][rhs][op][0] == 0 || cover_condition[lhs][rhs][op][1] == 0) begin
            fail($sformatf("condition kind lhs %0d rhs %0d op %0d not seen both ways", lhs, rhs, op
                 ));
          end
        end
      end
    end
    if (cover_price[0] == 0 || cover_price[1] == 0 || cover_qty[0] == 0 || cover_qty[1] == 0 ||
        cover_qty[2] == 0) begin
      fail("an action kind was not seen");
    end
  endtask

  task automatic test_fixed_delay(real rate, int count);
    value_spread = 3;
    make_keys(200, 5, 2, 10);
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_model[r] = random_rule();
      rule_model[r].enable = 1'b1;
      rule_model[r].type_mask = '1;
      for (int j = 0; j < 4; j++) begin
        rule_model[r].condition[j].op = 3'(2 + $urandom_range(1));
        rule_model[r].condition[j].rhs = 3'd0;
        rule_model[r].condition[j].value = 32'h7fffffff;
        if (rule_model[r].condition[j].lhs >= 8) rule_model[r].condition[j].lhs[3] = 1'b0;
      end
      write_rule(r, rule_model[r]);
    end
    length_min = 8;
    length_max = 40;
    unknown_chance = 3;
    malformed_chance = 2;
    build_stream(count);
    run_stream(rate);
  endtask

  // prices and quantities at the ends of their ranges, so the product covers its widest operands
  task automatic test_notional();
    longint corner[8] = '{
        longint'(32'h80000000),
        longint'(32'h7fffffff),
        longint'(32'hffffffff),
        longint'(32'h80000001),
        64'h0000_0000_00ff_ffff,
        64'hffff_ffff_ff00_0000,
        0,
        1
    };
    value_spread = 0;
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = i % 64;
    make_keys(64, 3, 1, 4);
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_model[r] = '{default: '0};
      if (r < 64) begin
        rule_model[r].type_mask = '1;
        rule_model[r].enable = 1'b1;
        rule_model[r].session = 3'(r % 8);
        rule_model[r].side = 1'(r / 8);
        rule_model[r].price_src = r % 4 == 3 ? 4'(8 + 2 * $urandom_range(2)) : 4'(1 + r % 7);
        rule_model[r].price_ofs = r % 2 == 0 ? 16'd0 : 16'($urandom());
        rule_model[r].qty_src = r % 3 == 0 ? 3'd0 : 3'(1 + (r / 3) % 7);
        rule_model[r].qty = r % 5 == 0 ? 24'($urandom()) : 24'hffffff;
      end
      write_rule(r, rule_model[r]);
    end
    for (int n = 0; n < 64; n++) begin
      int instr;
      book_t s;
      instr = (n * 3 + 1) % NUM_INSTR;
      s.bid_px = 32'(corner[$urandom_range(3)]);
      s.bid_qty = $urandom();
      s.ask_px = n % 2 == 0 ? 32'h80000000 : $urandom();
      s.ask_qty = $urandom();
      s.last_px = $urandom();
      s.last_qty = $urandom();
      book_model[instr] = s;
      table_write(TBL_BOOK_STATE, instr, {
                  64'd0, s.last_qty, s.last_px, s.ask_qty, s.ask_px, s.bid_qty, s.bid_px});
    end
    field_chance = 100;
    length_min = 16;
    length_max = 48;
    for (int k = 0; k < 3000; k++) begin
      add_random_message(key_pool[$urandom_range(key_pool.size() - 1)]);
      for (int f = 1; f < NUM_SLOTS; f++) begin
        if ($urandom_range(3) != 0) message_field[message_count-1][f] = corner[$urandom_range(7)];
      end
    end
    run_stream(9.697);
    $display("notional: %0d negative prices, %0d at -2^31, %0d at the largest quantity, %0d both",
             cover_notional[0], cover_notional[1], cover_notional[2], cover_notional[3]);
    for (int c = 0; c < 4; c++) begin
      if (cover_notional[c] == 0) fail($sformatf("notional corner %0d not seen", c));
    end
  endtask

  task automatic test_two_decisions();
    int ends[8];
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = i % 256;
    make_keys(64, 3, 5, 0);
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_model[r] = always_rule(r % 8);
      rule_model[r].price_src = 4'd1;
      if (r < 256) write_rule(r, rule_model[r]);
      else rule_model[r] = '{default: '0};
    end
    // message A ends with the field its rule reads, and B's key follows in
    // the same beat
    for (int n = 0; n < 400; n++) begin
      ends = '{6, 19, 10, 11, 12, 13, 14, 15};
      add_message(20, 6, key_pool[(2*n)%key_pool.size()], 8'h03, ends, 1);
      ends = '{6, 9, 10, 11, 12, 13, 14, 15};
      add_message(12, 6, key_pool[(2*n+1)%key_pool.size()], 8'h03, ends, 1);
    end
    run_stream(16.0);
  endtask

  task automatic test_host();
    logic [255:0] entry;
    logic [255:0] unused;
    make_keys(16, 1, 100, 0);
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_model[r] = random_rule();
      write_rule(r, rule_model[r]);
    end
    write_dirty_buckets();
    for (int r = 0; r < NUM_RULES; r += 37) begin
      table_access(1'b0, TBL_RULE, r, '0, entry);
      if (entry != encode_rule(rule_model[r])) fail($sformatf("rule %0d read back %h", r, entry));
    end
    for (int i = 100; i < 116; i++) begin
      book_t s;
      s = '{$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      book_model[i] = s;
      table_write(TBL_BOOK_STATE, i, {
                  64'd0, s.last_qty, s.last_px, s.ask_qty, s.ask_px, s.bid_qty, s.bid_px});
    end
    check_state(100, 16, 1);
    table_access(1'b0, TBL_BOOK_STATE, 16383, '0, entry);
    if (NUM_INSTR < 16384 && entry != '0) fail("out-of-range state read not zero");
    table_access(1'b1, TBL_HASH0, 16383, '1, unused);
    table_access(1'b1, TBL_RULE, 16383, '1, unused);
    value_spread = 0;
    build_stream(500);
    run_stream(3.879);
    check_state(100, 16, 1);
  endtask


  // Table writes while keys land in every cycle at 25G. Moved keys and rewritten rules may
  // show the old or the new entry, switching once; a state written under traffic must fit in
  // the message order of its instrument as one whole entry.
  localparam int MOVES = 8;
  localparam int WRITTEN = 4;
  localparam int REWRITES = 6;

  bit [31:0] move_key     [MOVES];
  int        move_issue   [MOVES];
  int        move_ack     [MOVES];
  int        rule_issue   [MOVES];
  int        rule_ack     [MOVES];
  rule_t     rule_old     [MOVES];
  rule_t     rule_new     [MOVES];
  bit [31:0] written_key  [WRITTEN];
  book_t     written_value[WRITTEN][REWRITES];
  book_t     written_start[WRITTEN];
  int        written_count[WRITTEN];
  int        host_accesses;
  int        written_inside;
  bit        traffic_check;

  function automatic int move_instr(int n, bit moved);
    return moved ? 200 + n : 100 + n;
  endfunction

  function automatic int move_rule(int n, bit moved);
    return moved ? 120 + n : 100 + n;
  endfunction

  function automatic book_t apply_message(int k, book_t prior);
    book_t updated;
    updated = prior;
    if (message_malformed[k]) return updated;
    case (message_op[k])
      BOOK_OP_BID: begin
        if (message_has[k][1]) updated.bid_px = message_field[k][1][31:0];
        if (message_has[k][2]) updated.bid_qty = message_field[k][2][31:0];
      end
      BOOK_OP_ASK: begin
        if (message_has[k][1]) updated.ask_px = message_field[k][1][31:0];
        if (message_has[k][2]) updated.ask_qty = message_field[k][2][31:0];
      end
      BOOK_OP_TRADE: begin
        if (message_has[k][1]) updated.last_px = message_field[k][1][31:0];
        if (message_has[k][2]) updated.last_qty = message_field[k][2][31:0];
      end
      BOOK_OP_QUOTE: begin
        if (message_has[k][1]) updated.bid_px = message_field[k][1][31:0];
        if (message_has[k][2]) updated.bid_qty = message_field[k][2][31:0];
        if (message_has[k][3]) updated.ask_px = message_field[k][3][31:0];
        if (message_has[k][4]) updated.ask_qty = message_field[k][4][31:0];
      end
      default: ;
    endcase
    return updated;
  endfunction

  function automatic logic [255:0] encode_state(book_t s);
    return {64'd0, s.last_qty, s.last_px, s.ask_qty, s.ask_px, s.bid_qty, s.bid_px};
  endfunction

  function automatic book_t random_state();
    return '{$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic void set_move(int n, bit moved);
    for (int t = 0; t < 2; t++) begin
      int b;
      b = bucket_of(t, move_key[n]);
      for (int w = 0; w < HASH_WAYS; w++) begin
        if (table_model[t][b][w].valid && table_model[t][b][w].key == move_key[n]) begin
          table_model[t][b][w].instr = move_instr(n, moved);
          table_model[t][b][w].rule  = move_rule(n, moved);
          bucket_dirty[t][b] = 1'b1;
        end
      end
    end
  endfunction

  function automatic int find_bucket(bit [31:0] key, output int t);
    for (t = 0; t < 2; t++) begin
      int b;
      b = bucket_of(t, key);
      for (int w = 0; w < HASH_WAYS; w++) begin
        if (table_model[t][b][w].valid && table_model[t][b][w].key == key) return b;
      end
    end
    t = 0;
    return -1;
  endfunction

  // A state write meets a message in flight only if it is placed while the last message of its
  // instrument to read its state is still open, so each write waits for the key of an upcoming
  // long message that changes the state and follows it by a swept delay. The instrument drawn,
  // or another with writes left, is taken when no such message comes within reach.
  int state_writes;

  task automatic aim_state_write(input int drawn, output int target);
    int found;
    target = drawn;
    for (int n = 0; n < WRITTEN && written_count[target] >= REWRITES; n++) target = n;
    found = -1;
    for (int k = stream_next; k < message_count && found < 0; k++) begin
      if (message_start[k] < stream_pos + BEAT_BYTES) continue;
      if (message_start[k] > stream_pos + 4000) break;
      if (message_length[k] < 100) continue;
      for (int n = 0; n < WRITTEN; n++) begin
        if (message_field[k][0][31:0] == written_key[n] && written_count[n] < REWRITES &&
            apply_message(k, written_value[n][written_count[n]]) !=
            written_value[n][written_count[n]]) begin
          found  = k;
          target = n;
        end
      end
    end
    if (found < 0) return;
    while (streaming && message_landed[found][0] < 0) step();
    steps(state_writes % 10);
  endtask

  // host side during the stream, every kind of access in a random order
  task automatic traffic_host();
    int order[$];
    logic [255:0] entry;
    for (int n = 0; n < MOVES; n++) begin
      order.push_back(n);
      order.push_back(100 + n);
    end
    for (int n = 0; n < WRITTEN; n++) begin
      for (int w = 0; w < REWRITES; w++) order.push_back(200 + n);
    end
    order.shuffle();
    foreach (order[i]) begin
      int n;
      steps($urandom_range(300, 20));
      n = order[i] % 100;
      case (order[i] / 100)
        0: begin
          int t;
          int b;
          set_move(n, 1'b1);
          b = find_bucket(move_key[n], t);
          table_write(t == 0 ? TBL_HASH0 : TBL_HASH1, b, encode_bucket(t, b));
          bucket_dirty[t][b] = 1'b0;
          move_issue[n] = table_last_issue;
          move_ack[n] = table_last_ack;
        end
        1: begin
          table_write(TBL_RULE, move_rule(n, 1'b0), encode_rule(rule_new[n]));
          rule_issue[n] = table_last_issue;
          rule_ack[n] = table_last_ack;
        end
        default: begin
          int target;
          aim_state_write(n, target);
          table_write(TBL_BOOK_STATE, 300 + target,
                      encode_state(written_value[target][written_count[target]]));
          written_count[target]++;
          state_writes++;
        end
      endcase
      host_accesses++;
      if (!streaming) fail("a table write came after the stream had ended");

      // reads of entries that do not change under the stream
      steps($urandom_range(40));
      table_access(1'b0, TBL_BOOK_STATE, move_instr(n % MOVES, $urandom_range(1)), '0, entry);
      if (entry != encode_state(book_model[move_instr(n % MOVES, 1'b0)]) &&
          entry != encode_state(book_model[move_instr(n % MOVES, 1'b1)])) begin
        fail($sformatf("state of a quiet instrument read back %h", entry[191:0]));
      end
      table_access(1'b0, TBL_RULE, move_rule(n % MOVES, 1'b1), '0, entry);
      if (entry != encode_rule(rule_model[move_rule(n % MOVES, 1'b1)])) begin
        fail("quiet rule read back wrong");
      end
      host_accesses += 2;
    end
  endtask

  // requests while only 8-byte messages flow, so a key lands in every cycle and no slot comes
  // free until the feed is held
  task automatic gapless_host();
    logic [255:0] entry;
    for (int i = 0; i < 40; i++) begin
      int n;
      steps($urandom_range(60, 10));
      n = $urandom_range(MOVES - 1);
      case (i % 4)
        0: begin
          int t;
          int b;
          b = find_bucket(key_pool[$urandom_range(key_pool.size()-1)], t);
          table_write(t == 0 ? TBL_HASH0 : TBL_HASH1, b, encode_bucket(t, b));
        end
        1: begin
          book_model[move_instr(n, i % 8 == 1)] = random_state();
          table_write(TBL_BOOK_STATE, move_instr(n, i % 8 == 1),
                      encode_state(book_model[move_instr(n, i % 8 == 1)]));
        end
        2: begin
          table_access(1'b0, TBL_BOOK_STATE, move_instr(n, 1'b0), '0, entry);
          if (entry != encode_state(book_model[move_instr(n, 1'b0)])) begin
            fail("state of a quiet instrument read back wrong under gapless keys");
          end
        end
        default: begin
          table_write(TBL_RULE, move_rule(n, 1'b1), encode_rule(rule_model[move_rule(n, 1'b1)]));
        end
      endcase
      if (!streaming) fail("a table access came after the gapless stream had ended");
    end
  endtask

  task automatic test_host_traffic();
    int ends[8];
    int group;
    for (int i = 0; i < NUM_INSTR; i++) instrument_rule[i] = i % 64;
    make_keys(48, 1, 0, 0);
    for (int r = 0; r < 64; r++) begin
      rule_model[r] = always_rule(r % 8);
      write_rule(r, rule_model[r]);
    end

    // moved keys, each with a rule that is rewritten
    for (int n = 0; n < MOVES; n++) begin
      do move_key[n] = $urandom(); while (move_key[n] == 0 || !insert_key(
          move_key[n], move_instr(n, 1'b0), move_rule(n, 1'b0), int'($urandom_range(1))
      ));
      rule_old[n] = always_rule(1);
      rule_new[n] = always_rule(6);
      rule_model[move_rule(n, 1'b0)] = rule_old[n];
      rule_model[move_rule(n, 1'b1)] = always_rule(3);
      write_rule(move_rule(n, 1'b0), rule_old[n]);
      write_rule(move_rule(n, 1'b1), rule_model[move_rule(n, 1'b1)]);
      book_model[move_instr(n, 1'b0)] = random_state();
      book_model[move_instr(n, 1'b1)] = random_state();
      table_write(TBL_BOOK_STATE, move_instr(n, 1'b0), encode_state(book_model[move_instr(n, 0)]));
      table_write(TBL_BOOK_STATE, move_instr(n, 1'b1), encode_state(book_model[move_instr(n, 1)]));
    end

    // instruments whose state is written under traffic, with no rule so no decision
    for (int n = 0; n < WRITTEN; n++) begin
      do written_key[n] = $urandom(); while (written_key[n] == 0 || !insert_key(
          written_key[n], 300 + n, 160 + n, int'($urandom_range(1))
      ));
      rule_model[160+n] = '{default: '0};
      written_start[n] = random_state();
      for (int w = 0; w < REWRITES; w++) written_value[n][w] = random_state();
      written_count[n] = 0;
      book_model[300+n] = written_start[n];
      table_write(TBL_BOOK_STATE, 300 + n, encode_state(written_start[n]));
    end
    write_dirty_buckets();

    // 8-byte messages arrive faster than one per cycle, so a key lands in every cycle
    length_min = 8;
    length_max = 8;
    key_first  = 1'b1;
    for (int k = 0; k < 6000; k++) begin
      group = $urandom_range(9);
      if (group < 2) begin
        int n;
        n = $urandom_range(MOVES - 1);
        ends = '{6, 7, 7, 7, 7, 7, 7, 7};
        add_message(8, 6, move_key[n], 8'h01, ends, 0);
      end else if (group < 7) begin
        // long enough to be open when its state is read, so a state write can meet it there
        length_min = 100;
        length_max = 200;
        add_random_message(written_key[$urandom_range(WRITTEN-1)]);
        length_min = 8;
        length_max = 8;
      end else begin
        add_random_message(key_pool[$urandom_range(key_pool.size()-1)]);
      end
    end

    traffic_check = 1'b1;
    stream_rate   = 9.697;
    stream_avail  = 0.0;
    streaming     = 1'b1;
    fork
      traffic_host();
      while (streaming) step();
    join
    steps(40);

    for (int k = 0; k < 6000; k++) add_random_message(key_pool[$urandom_range(key_pool.size()-1)]);
    table_wait_max = 0;
    stream_avail   = 0.0;
    streaming      = 1'b1;
    fork
      gapless_host();
      while (streaming) step();
    join
    steps(40);
    $display("longest table access under gapless keys %0d cycles", table_wait_max);
    if (table_wait_max <= 16) fail("no table access under gapless keys had to hold the feed");
    latency_max = -1;
    check_traffic();
  endtask

  function automatic void check_traffic();
    int prefetch_index;
    int decision_index;
    int state_index;
    bit moved_seen[MOVES];
    bit rule_seen[MOVES];
    book_t replay[WRITTEN][$];
    int replay_message[WRITTEN][$];
    prefetch_index = 0;
    decision_index = 0;
    state_index = 0;
    decisions_expected = 0;
    foreach (moved_seen[n]) begin
      moved_seen[n] = 1'b0;
      rule_seen[n] = 1'b0;
      set_move(n, 1'b0);
    end
    for (int r = 0; r < MOVES; r++) rule_model[move_rule(r, 1'b0)] = rule_old[r];

    for (int k = 0; k < message_count; k++) begin
      seen_prefetch_t p;
      bit [31:0] key;
      int move;
      int written;
      key = message_field[k][0][31:0];
      move = -1;
      written = -1;
      for (int n = 0; n < MOVES; n++) if (key == move_key[n]) move = n;
      for (int n = 0; n < WRITTEN; n++) if (key == written_key[n]) written = n;
      if (prefetch_index >= seen_prefetches.size()) begin
        fail($sformatf("message %0d: no prefetch", k));
        break;
      end
      p = seen_prefetches[prefetch_index++];

      if (move >= 0) begin
        // the bucket: old until the request, new from the ack on, and never back
        bit moved;
        int landed;
        landed = message_landed[k][0];
        moved = p.record.instr == INSTR_W'(move_instr(move, 1'b1));
        if (!p.record.hit || (!moved && p.record.instr != INSTR_W'(move_instr(move, 1'b0))) ||
            (moved_seen[move] && !moved) || (moved && landed < move_issue[move]) ||
            (!moved && move_ack[move] != 0 && landed > move_ack[move])) begin
          fail($sformatf("message %0d: moved key %0d gave instrument %0d", k, move,
                         p.record.instr));
        end
        moved_seen[move] = moved;
        set_move(move, moved);
        if (!moved) begin
          // the rule: read with the lookup result, old or new, never back
          seen_decision_t d;
          bit renewed;
          if (decision_index >= seen_decisions.size()) begin
            fail($sformatf("message %0d: decision missing", k));
            break;
          end
          d = seen_decisions[decision_index];
          renewed = d.record.session == rule_new[move].session;
          if ((rule_seen[move] && !renewed) || (renewed && p.cycle < rule_issue[move]) ||
              (!renewed && rule_ack[move] != 0 && p.cycle > rule_ack[move])) begin
            fail($sformatf("message %0d: rule %0d seen %s", k, move_rule(move, 1'b0),
                           renewed ? "new too early" : "old after the new"));
          end
          rule_seen[move] = renewed;
          rule_model[move_rule(move, 1'b0)] = renewed ? rule_new[move] : rule_old[move];
        end
      end
      model_message(k);
      if (written >= 0) begin
        replay[written].push_back(seen_states[state_index]);
        replay_message[written].push_back(k);
      end
      if (p.record.hit) state_index++;
      if (p.cycle != message_landed[k][0] + PREFETCH_DELAY || p.record.hit != expect_hit[k] ||
          p.record.instr != INSTR_W'(expect_instr[k])) begin
        fail($sformatf("message %0d: prefetch cycle %0d hit %0d instr %0d", k, p.cycle,
                       p.record.hit, p.record.instr));
      end
      if (expect_fire[k]) begin
        seen_decision_t d;
        decisions_expected++;
        if (decision_index >= seen_decisions.size()) begin
          fail($sformatf("message %0d: decision missing", k));
          break;
        end
        d = seen_decisions[decision_index++];
        if (d.record != expect_record[k]) begin
          fail($sformatf("message %0d: decision %p, expected %p", k, d.record, expect_record[k]));
        end
      end
    end
    if (decision_index != seen_decisions.size()) fail("more decisions than messages that fire");
    if (prefetch_index != seen_prefetches.size()) fail("more prefetches than lookups");

    // the written states, in the order written, each at one place in the message order of
    // the instrument, between two messages or between a message's state read and its update
    for (int n = 0; n < WRITTEN; n++) begin
      book_t state;
      int next;
      int count;
      count = replay[n].size();
      state = written_start[n];
      next = 0;
      for (int m = 0; m < count; m++) begin
        if (replay[n][m] != state) begin
          for (int w = next; w < written_count[n]; w++) begin
            if (replay[n][m] == written_value[n][w]) begin
              state = written_value[n][w];
              next  = w + 1;
              break;
            end
            if (m > 0 && replay[n][m] == apply_message(replay_message[n][m-1],
                                                       written_value[n][w])) begin
              state = replay[n][m];
              next  = w + 1;
              if (apply_message(replay_message[n][m-1], written_value[n][w]) !=
                  written_value[n][w]) begin
                written_inside++;
              end
              break;
            end
          end
        end
        if (replay[n][m] != state) begin
          fail($sformatf("instrument %0d message %0d of %0d: state %h fits no write order",
                         300 + n, m, count, encode_state(replay[n][m])));
          break;
        end
        state = apply_message(replay_message[n][m], state);
      end
      if (next < written_count[n]) state = written_value[n][written_count[n]-1];
      book_model[300+n] = state;
    end
    $display("%0d state writes met a message between its state read and its update",
             written_inside);
    if (written_inside == 0) fail("no state write met a message in flight");
  endfunction

  // core_rst in the middle of a stream, a table write in the first cycle
  // after it, then a fresh stream on the swept tables
  task automatic test_reset_mid();
    int issued;
    int waited;
    bit acked;
    logic [255:0] entry;
    test_fixed_delay(9.697, 0);
    build_stream(2000);
    model_stream();
    write_dirty_buckets();
    stream_rate  = 9.697;
    stream_avail = 0.0;
    streaming    = 1'b1;
    steps(1500);
    streaming = 1'b0;
    rst = 1'b1;
    steps(3);
    @(negedge clk);
    rst = 1'b0;
    u_tbl.req.valid    = 1'b1;
    u_tbl.req.write    = 1'b1;
    u_tbl.req.table_id = TBL_RULE;
    u_tbl.req.index    = 16'd5;
    u_tbl.req.wdata    = encode_rule(always_rule(5));
    u_tbl_monitor.issue();
    issued = int'(cycle);
    step();
    u_tbl.req = '0;
    seen_decisions.delete();
    seen_prefetches.delete();
    acked = 1'b0;
    for (waited = 0; waited < 6000 && !acked; waited++) begin
      step();
      acked = u_tbl.rsp[TBL_T_TRIG].ack === 1'b1;
    end
    if (!acked) fail("table write after reset not acknowledged");
    if (seen_decisions.size() != 0 || seen_prefetches.size() != 0) begin
      fail("decision or prefetch during the sweep after reset");
    end
    $display("table write issued in the first cycle after reset, acknowledged after %0d cycles",
             int'(cycle) - issued);
    wait_init();

    // fresh model of the swept tables
    for (int t = 0; t < 2; t++) begin
      for (int b = 0; b < HASH_BUCKETS; b++) begin
        for (int w = 0; w < HASH_WAYS; w++) table_model[t][b][w] = '{default: '0};
        bucket_dirty[t][b] = 1'b0;
      end
    end
    for (int i = 0; i < NUM_INSTR; i++) book_model[i] = '{default: '0};
    for (int r = 0; r < NUM_RULES; r++) rule_model[r] = '{default: '0};
    rule_model[5] = always_rule(5);
    table_access(1'b0, TBL_RULE, 5, '0, entry);
    if (entry != encode_rule(rule_model[5])) fail("rule written after reset not read back");
    key_pool.delete();
    miss_pool.delete();
    message_count = 0;
    modelled = 0;
    stream_end = 0;
    stream_pos = 0;
    stream_next = 0;
    expect_lookups = 0;
    expect_misses = 0;
    expect_missing = 0;
    stall_cycles_seen = 0;
    test_fixed_delay(9.697, 3000);
    check_state(2, 200, 5);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lookup";
    setup_common();
    check_hash_examples();
    reset_and_init();
    case (test_name)
      "lookup":            test_lookup();
      "forward":           test_forward();
      "same_bank":         test_same_bank();
      "stall":             test_stall();
      "conditions":        test_conditions();
      "fixed_delay":       test_fixed_delay(9.697, 23000);
      "fixed_delay_10g":   test_fixed_delay(3.879, 23000);
      "fixed_delay_burst": test_fixed_delay(16.0, 8000);
      "two_decisions":     test_two_decisions();
      "notional":          test_notional();
      "host":              test_host();
      "reset_mid":         test_reset_mid();
      "host_traffic":      test_host_traffic();
      "host_pressure":     test_host_pressure();
      default:             fail({"unknown test ", test_name});
    endcase
    if (!traffic_check) check_results();
    check_counters();
    if (traffic_check) begin
      check_state(0, 48, 1);
      for (int n = 0; n < WRITTEN; n++) check_state(300 + n, 1, 1);
      $display("%0d host accesses under traffic", host_accesses);
    end
    if (test_name == "two_decisions" && pair_cycles == 0) fail("no two decisions met in one cycle");
    $display(
        "%s: %0d messages, %0d decisions, %0d in pairs, %0d stall cycles, write buffer peak %0d, longest table access %0d cycles",
        test_name, message_count, decisions_expected, pair_cycles, stall_cycles_seen, wb_peak,
        table_wait_max);
    if (latency_max >= 0) begin
      $display("LATENCY decision after last field read: min %0d max %0d cycles", latency_min,
               latency_max);
    end
    finish_test();
  end

endmodule
