module dzh_book
  import dzh_pkg::*;
#(
    parameter int VENUE = 0
) (
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_msg_if.snk    msg,
          dzh_book_if.src   book
);
  import dzh_regs_pkg::*;

  // a bank row and a hash bucket both cover four instruments, so one sweep
  // index serves every RAM
  localparam int unsigned BANKS = 4;
  localparam int ROW_AW = BUCKET_AW;
  localparam int WB_ENTRIES = 8;
  localparam int WB_COUNT_W = $clog2(WB_ENTRIES + 1);
  // keys that may land after the cycle that decides msg.stall, because the
  // feed stops showing keys two cycles after it sees msg.stall
  localparam int STALL_SLACK = 3;
  localparam int unsigned CONTEXTS = 8;
  localparam int CTX_AW = $clog2(CONTEXTS);
  localparam logic [BUCKET_AW-1:0] SWEEP_LAST = BUCKET_AW'(HASH_BUCKETS - 1);
  localparam logic [14:0] INSTR_LIMIT = 15'(NUM_INSTR);
  localparam logic [14:0] BUCKET_LIMIT = 15'(HASH_BUCKETS);
  localparam logic [1:0] VENUE_INDEX = 2'(VENUE);
  localparam logic [WB_COUNT_W+1:0] STALL_LIMIT = (WB_COUNT_W + 2)'(WB_ENTRIES - STALL_SLACK);
  // cycles a table request may wait for a free slot before the feed is held for it
  localparam int HOST_PATIENCE = 16;
  localparam int AGE_W = $clog2(HOST_PATIENCE + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(HOST_PATIENCE);

  typedef struct packed {
    logic [4:1][PRICE_W-1:0] value;
    logic [4:1]              landed;
    dzh_book_op_e            op;
    logic                    closed;
    logic                    malformed;
  } context_t;

  // sweep after reset
  logic                 init_done;
  logic [BUCKET_AW-1:0] sweep_index;
  logic                 sweep_en;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_done   <= 1'b0;
      sweep_index <= '0;
    end else if (!init_done) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == SWEEP_LAST) begin
        init_done <= 1'b1;
      end
    end
  end

  assign sweep_en = !init_done && !rst;

  // key in the landing cycle
  logic [MSG_SLOTS-1:0] key_slot;
  logic                 key_now;
  logic [    KEY_W-1:0] key_value;
  logic [MSG_TAG_W-1:0] key_tag;

  always_comb begin
    key_now   = 1'b0;
    key_value = '0;
    key_tag   = '0;
    for (int s = MSG_SLOTS - 1; s >= 0; s--) begin
      key_slot[s] = msg.msg[s].valid && msg.msg[s].field_valid[0];
      if (key_slot[s]) begin
        key_now   = init_done;
        key_value = msg.msg[s].field[0][KEY_W-1:0];
        key_tag   = msg.msg[s].tag;
      end
    end
  end

  // message contexts by tag; a context is last read three cycles after its
  // message ends, before the eighth younger message can start
  context_t [CONTEXTS-1:0] context_q;
  context_t [CONTEXTS-1:0] context_d;

  always_comb begin
    context_d = context_q;
    for (int s = 0; s < MSG_SLOTS; s++) begin
      if (msg.msg[s].valid) begin
        for (int unsigned c = 0; c < CONTEXTS; c++) begin
          if (msg.msg[s].tag[CTX_AW-1:0] == CTX_AW'(c)) begin
            if (msg.msg[s].start) begin
              context_d[c] = '0;
              context_d[c].op = msg.msg[s].book_op;
            end
            for (int f = 1; f <= 4; f++) begin
              if (msg.msg[s].field_valid[f]) begin
                context_d[c].value[f]  = msg.msg[s].field[f][PRICE_W-1:0];
                context_d[c].landed[f] = 1'b1;
              end
            end
            if (msg.msg[s].last) begin
              context_d[c].closed    = 1'b1;
              context_d[c].malformed = msg.msg[s].malformed;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    context_q <= context_d;
  end

  // lookup
  logic                       result_valid;
  logic       [MSG_TAG_W-1:0] result_tag;
  logic                       result_hit;
  logic       [  INSTR_W-1:0] result_instr;
  logic       [   RULE_W-1:0] result_rule;
  logic       [          1:0] lookup_busy;

  logic                       host_valid;
  logic                       host_write;
  dzh_table_e                 host_table;
  logic       [         13:0] host_entry;
  logic       [   TBL_DW-1:0] host_wdata;
  logic                       hash_host_valid;
  logic                       hash_host_accept;
  logic                       hash_host_done;
  logic       [   TBL_DW-1:0] hash_host_rdata;

  dzh_book_lookup u_lookup (
      .clk         (clk),
      .rst         (rst),
      .key_valid   (key_now),
      .key         (key_value),
      .key_tag     (key_tag),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .result_hit  (result_hit),
      .result_instr(result_instr),
      .result_rule (result_rule),
      .stages_busy (lookup_busy),
      .sweep_en    (sweep_en),
      .sweep_bucket(sweep_index),
      .host_valid  (hash_host_valid),
      .host_table  (host_table == TBL_HASH1),
      .host_write  (host_write),
      .host_bucket (BUCKET_AW'(host_entry)),
      .host_wdata  (host_wdata),
      .host_accept (hash_host_accept),
      .host_done   (hash_host_done),
      .host_rdata  (hash_host_rdata)
  );

  // state read one cycle after the lookup result
  logic               lookup_hit;
  logic               state_valid;
  logic [ CTX_AW-1:0] state_tag;
  logic [INSTR_W-1:0] state_instr;

  assign lookup_hit = result_valid && result_hit;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_valid <= 1'b0;
    end else begin
      state_valid <= lookup_hit;
    end
    state_tag   <= result_tag[CTX_AW-1:0];
    state_instr <= result_instr;
  end

  // snapshot of one context, including fields landing this cycle
  logic     [CTX_AW-1:0] pending_tag;
  logic                  pending_valid;
  logic     [CTX_AW-1:0] snap_select;
  context_t              snap;

  always_comb begin
    if (lookup_hit) begin
      snap_select = result_tag[CTX_AW-1:0];
    end else if (state_valid) begin
      snap_select = state_tag;
    end else begin
      snap_select = pending_tag;
    end
  end

  always_ff @(posedge clk) begin
    snap <= context_d[snap_select];
  end

  // banks
  logic            [ BANKS-1:0]                 bank_read;
  logic            [ROW_AW-1:0]                 bank_read_row;
  logic            [ BANKS-1:0]                 bank_push;
  logic            [ROW_AW-1:0]                 push_row;
  dzh_book_state_t                              push_data;
  dzh_book_state_t [ BANKS-1:0]                 bank_data;
  logic            [ BANKS-1:0][WB_COUNT_W-1:0] bank_occupancy;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dzh_book_bank #(
        .ENTRIES(WB_ENTRIES)
    ) u_bank (
        .clk      (clk),
        .rst      (rst),
        .read_en  (bank_read[b]),
        .read_row (bank_read_row),
        .read_data(bank_data[b]),
        .push_en  (bank_push[b]),
        .push_row (push_row),
        .push_data(push_data),
        .sweep_en (sweep_en),
        .sweep_row(sweep_index),
        .occupancy(bank_occupancy[b])
    );
  end

  // state before the message
  dzh_book_state_t message_state;

  assign message_state = bank_data[state_instr[1:0]];

  // update at the later of state and message end; only the open message can
  // still wait for its end, so one pending update is enough
  logic                          direct_update;
  logic                          pending_fire;
  logic            [INSTR_W-1:0] pending_instr;
  dzh_book_state_t               pending_state;
  logic                          update_now;
  logic            [INSTR_W-1:0] update_instr;
  dzh_book_state_t               update_base;
  logic                          update_write;
  dzh_book_state_t               host_state;
  logic                          state_host_write;

  assign direct_update = state_valid && snap.closed;
  assign pending_fire  = pending_valid && snap.closed;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_valid <= 1'b0;
    end else if (state_valid && !snap.closed) begin
      pending_valid <= 1'b1;
    end else if (pending_fire) begin
      pending_valid <= 1'b0;
    end
    if (state_valid && !snap.closed) begin
      pending_tag   <= state_tag;
      pending_instr <= state_instr;
      pending_state <= message_state;
    end else if (state_host_write && pending_valid && pending_instr == INSTR_W'(host_entry)) begin
      pending_state <= host_state;
    end
  end

  function automatic dzh_book_state_t apply_update(
      dzh_book_state_t base, dzh_book_op_e op, logic [4:1] landed, logic [4:1][PRICE_W-1:0] value);
    dzh_book_state_t next;
    next = base;
    case (op)
      BOOK_OP_BID, BOOK_OP_QUOTE: begin
        if (landed[1]) next.bid_px = signed'(value[1]);
        if (landed[2]) next.bid_qty = value[2];
        if (op == BOOK_OP_QUOTE) begin
          if (landed[3]) next.ask_px = signed'(value[3]);
          if (landed[4]) next.ask_qty = value[4];
        end
      end
      BOOK_OP_ASK: begin
        if (landed[1]) next.ask_px = signed'(value[1]);
        if (landed[2]) next.ask_qty = value[2];
      end
      BOOK_OP_TRADE: begin
        if (landed[1]) next.last_px = signed'(value[1]);
        if (landed[2]) next.last_qty = value[2];
      end
      BOOK_OP_NONE: ;
      default: ;
    endcase
    return next;
  endfunction

  assign update_now = direct_update || pending_fire;
  assign update_instr = direct_update ? state_instr : pending_instr;
  assign update_base = direct_update ? message_state : pending_state;
  assign update_write = update_now && !snap.malformed &&
      snap.op inside {BOOK_OP_BID, BOOK_OP_ASK, BOOK_OP_TRADE, BOOK_OP_QUOTE};

  // host table requests, held until served
  logic                  host_mine;
  logic                  host_in_range;
  logic                  host_is_state;
  logic                  host_state_busy;
  logic                  host_state_room;
  logic [WB_COUNT_W+1:0] host_bank_count;
  logic                  state_host_read;
  logic                  state_host_done;
  logic                  state_host_read_q;
  logic [           1:0] state_host_bank_q;
  logic                  range_done;
  logic                  host_accept;
  logic                  response_ack;
  logic [    TBL_DW-1:0] response_data;

  assign host_mine = tbl.req.valid && tbl.req.index[15:14] == VENUE_INDEX &&
      dzh_table_e'(tbl.req.table_id) inside {TBL_HASH0, TBL_HASH1, TBL_BOOK_STATE};

  always_ff @(posedge clk) begin
    if (rst) begin
      host_valid <= 1'b0;
    end else if (host_mine) begin
      host_valid <= 1'b1;
    end else if (host_accept) begin
      host_valid <= 1'b0;
    end
    if (host_mine) begin
      host_write <= tbl.req.write;
      host_table <= dzh_table_e'(tbl.req.table_id);
      host_entry <= tbl.req.index[13:0];
      host_wdata <= tbl.req.wdata;
    end
  end

  assign host_is_state = host_table == TBL_BOOK_STATE;
  assign host_in_range = {1'b0, host_entry} < (host_is_state ? INSTR_LIMIT : BUCKET_LIMIT);
  assign range_done = host_valid && init_done && !host_in_range;
  assign hash_host_valid = host_valid && init_done && host_in_range && !host_is_state;

  // A state write goes in between the state read and the update of the message in flight on
  // its instrument. The state that message read is replaced by the written one, so the update
  // lands on the new state and never writes back a copy of the old one.
  assign host_state_busy = state_valid && state_instr == INSTR_W'(host_entry);
  assign host_state_room = host_bank_count < STALL_LIMIT;
  assign state_host_read = host_valid && init_done && host_in_range && host_is_state &&
      !host_write && !lookup_hit;
  assign state_host_write = host_valid && init_done && host_in_range && host_is_state &&
      host_write && !update_write && !host_state_busy && host_state_room;
  assign host_accept = range_done || hash_host_accept || state_host_read || state_host_write;

  // a request that keeps finding its slot taken holds the feed until it is served; rule
  // requests are followed too, because the rule RAM is read by every lookup hit
  logic             rule_mine;
  logic             rule_valid;
  logic [AGE_W-1:0] host_age;
  logic             host_hold;

  assign rule_mine = tbl.req.valid && tbl.req.index[15:14] == VENUE_INDEX &&
      dzh_table_e'(tbl.req.table_id) == TBL_RULE;

  always_ff @(posedge clk) begin
    if (rst) begin
      rule_valid <= 1'b0;
    end else if (rule_mine) begin
      rule_valid <= 1'b1;
    end else if (init_done && !lookup_hit) begin
      rule_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      host_age <= '0;
    end else if (host_mine || rule_mine || !(host_valid || rule_valid) || !init_done) begin
      host_age <= '0;
    end else if (host_age != AGE_LIMIT) begin
      host_age <= host_age + 1'b1;
    end
  end

  assign host_hold = host_age == AGE_LIMIT && (host_valid || rule_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      state_host_done <= 1'b0;
    end else begin
      state_host_done <= state_host_read || state_host_write;
    end
    state_host_read_q <= state_host_read;
    state_host_bank_q <= host_entry[1:0];
  end

  // bank access of this cycle
  always_comb begin
    for (int w = 0; w < 6; w++) begin
      host_state[32*(5-w)+:32] = host_wdata[32*w+:32];
    end
  end

  always_comb begin
    bank_read = '0;
    bank_read_row = ROW_AW'(result_instr >> 2);
    if (lookup_hit) begin
      bank_read[result_instr[1:0]] = 1'b1;
    end else if (state_host_read) begin
      bank_read[host_entry[1:0]] = 1'b1;
      bank_read_row = ROW_AW'(host_entry >> 2);
    end

    bank_push = '0;
    push_row  = ROW_AW'(update_instr >> 2);
    push_data = apply_update(update_base, snap.op, snap.landed, snap.value);
    if (update_write) begin
      bank_push[update_instr[1:0]] = 1'b1;
    end else if (state_host_write) begin
      bank_push[host_entry[1:0]] = 1'b1;
      push_row = ROW_AW'(host_entry >> 2);
      push_data = host_state;
    end
  end

  // table response
  dzh_book_state_t host_read_state;

  assign host_read_state = bank_data[state_host_bank_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      response_ack <= 1'b0;
    end else begin
      response_ack <= range_done || hash_host_done || state_host_done;
    end
    response_data <= '0;
    if (hash_host_done) begin
      response_data <= hash_host_rdata;
    end else if (state_host_done && state_host_read_q) begin
      for (int w = 0; w < 6; w++) begin
        response_data[32*w+:32] <= host_read_state[32*(5-w)+:32];
      end
    end
  end

  assign tbl.rsp[TBL_T_BOOK+VENUE].ack   = response_ack;
  assign tbl.rsp[TBL_T_BOOK+VENUE].rdata = response_data;

  // stall when a bank buffer could overflow with every update in flight;
  // keys before the lookup result could go to any bank
  logic [      2:0]      unknown_bank;
  logic [BANKS-1:0][2:0] known_bank;
  logic                  stall_next;
  logic                  stall;
  logic                  sweep_last;

  assign sweep_last = !init_done && sweep_index == SWEEP_LAST;

  always_comb begin
    unknown_bank = 3'(key_now) + 3'(lookup_busy[0]) + 3'(lookup_busy[1]);
    stall_next   = (!init_done && !sweep_last) || host_hold;
    for (int unsigned b = 0; b < BANKS; b++) begin
      known_bank[b] = 3'(lookup_hit && result_instr[1:0] == 2'(b)) +
          3'(state_valid && state_instr[1:0] == 2'(b)) +
          3'(pending_valid && pending_instr[1:0] == 2'(b)) +
          3'(state_host_write && host_entry[1:0] == 2'(b));
      if ((WB_COUNT_W + 2)'(bank_occupancy[b]) + (WB_COUNT_W + 2)'(known_bank[b]) +
          (WB_COUNT_W + 2)'(unknown_bank) > STALL_LIMIT) begin
        stall_next = 1'b1;
      end
    end
  end

  // A host state write takes a bank entry that the stall rule did not count when it let the keys
  // in flight through, so it is granted only while the bank's count including the write stays
  // within the stall limit. Every lookup result is counted, hit or not, to keep the lookup
  // compare off the write path.
  always_comb begin
    host_bank_count = (WB_COUNT_W + 2)'(bank_occupancy[host_entry[1:0]]) +
        (WB_COUNT_W + 2)'(result_valid) +
        (WB_COUNT_W + 2)'(state_valid && state_instr[1:0] == host_entry[1:0]) +
        (WB_COUNT_W + 2)'(pending_valid && pending_instr[1:0] == host_entry[1:0]) +
        (WB_COUNT_W + 2)'(unknown_bank);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stall <= 1'b1;
    end else begin
      stall <= stall_next;
    end
  end

  assign msg.stall  = stall;

  // outputs to trig
  assign book.valid = result_valid;
  assign book.tag   = result_tag;
  assign book.hit   = result_hit;
  assign book.instr = result_instr;
  assign book.rule  = result_rule;
  assign book.state = message_state;

  // counters
  logic [          31:0] lookups;
  logic [          31:0] misses;
  logic [          31:0] stall_cycles;
  logic [WB_COUNT_W-1:0] wb_peak;
  logic [WB_COUNT_W-1:0] occupancy_max;

  always_comb begin
    occupancy_max = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank_occupancy[b] > occupancy_max) begin
        occupancy_max = bank_occupancy[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lookups      <= '0;
      misses       <= '0;
      stall_cycles <= '0;
      wb_peak      <= '0;
    end else begin
      if (result_valid) begin
        lookups <= lookups + 1'b1;
      end
      if (result_valid && !result_hit) begin
        misses <= misses + 1'b1;
      end
      if (stall && init_done) begin
        stall_cycles <= stall_cycles + 1'b1;
      end
      if (occupancy_max > wb_peak) begin
        wb_peak <= occupancy_max;
      end
    end
  end

  // registers
  logic [CSR_AW-1:0] csr_addr;
  logic [CSR_DW-1:0] csr_value;

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (csr_addr),
      .read_value(csr_value),
      .rdata     (csr.rdata[CSR_T_BOOK+VENUE])
  );

  always_comb begin
    csr_value = '0;
    case (csr_addr & ~16'h3)
      venue_addr(
          8'(VENUE), BOOK_STATUS
      ): begin
        csr_value[BOOK_STATUS_INIT_DONE_LSB] = init_done;
        csr_value[BOOK_STATUS_STALL_LSB] = stall;
      end
      venue_addr(8'(VENUE), BOOK_LOOKUPS): csr_value = lookups;
      venue_addr(8'(VENUE), BOOK_MISSES): csr_value = misses;
      venue_addr(8'(VENUE), BOOK_STALL_CYCLES): csr_value = stall_cycles;
      venue_addr(8'(VENUE), BOOK_WB_PEAK): csr_value = CSR_DW'(wb_peak);
      default: ;
    endcase
  end

endmodule
