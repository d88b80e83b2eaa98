module dzh_trig
  import dzh_pkg::*;
  import dzh_trig_pkg::*;
#(
    parameter int VENUE = 0
) (
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_msg_if.mon    msg,
          dzh_book_if.snk   book,
          dzh_dec_if.src    dec
);
  import dzh_regs_pkg::*;

  localparam int unsigned CONTEXTS = 8;
  localparam int CTX_AW = $clog2(CONTEXTS);
  localparam int RULE_AW_USED = $clog2(NUM_RULES);
  localparam logic [RULE_AW_USED-1:0] SWEEP_LAST = RULE_AW_USED'(NUM_RULES - 1);
  localparam logic [14:0] RULE_LIMIT = 15'(NUM_RULES);
  localparam logic [1:0] VENUE_INDEX = 2'(VENUE);

  typedef struct packed {
    logic [NUM_SLOTS-1:0][FIELD_W-1:0] field;
    logic [NUM_SLOTS-1:0]              landed;
    logic [NUM_SLOTS-1:0][1:0]         late;
    logic                              closed;
    logic [TYPE_W-1:0]                 type_index;
    logic [SEQ_W-1:0]                  seq;
    logic [PORT_W-1:0]                 port;
    logic [FRAME_ID_W-1:0]             frame_id;
    dzh_vstate_e                       vstate;
    logic [TS_W-1:0]                   rx_ts;
  } context_t;

  // rule table sweep after reset
  logic                    init_done;
  logic [RULE_AW_USED-1:0] sweep_index;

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

  // message contexts by tag; a field's late code is how many cycles after
  // the key it landed, saturated at 3
  context_t [CONTEXTS-1:0]      context_q;
  context_t [CONTEXTS-1:0]      context_d;
  logic     [CONTEXTS-1:0]      key_seen_q;
  logic     [CONTEXTS-1:0]      key_seen_d;
  logic     [CONTEXTS-1:0][1:0] key_age_q;
  logic     [CONTEXTS-1:0][1:0] key_age_d;

  always_comb begin
    logic [1:0] late;
    late = '0;
    context_d = context_q;
    key_seen_d = key_seen_q;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      key_age_d[c] = (key_age_q[c] == 2'd3) ? 2'd3 : key_age_q[c] + 2'd1;
    end
    for (int s = 0; s < MSG_SLOTS; s++) begin
      if (msg.msg[s].valid) begin
        for (int unsigned c = 0; c < CONTEXTS; c++) begin
          if (msg.msg[s].tag[CTX_AW-1:0] == CTX_AW'(c)) begin
            late = (key_seen_q[c] && !msg.msg[s].start) ? key_age_q[c] : 2'd0;
            if (msg.msg[s].start) begin
              context_d[c]            = '0;
              context_d[c].type_index = msg.msg[s].type_index;
              context_d[c].seq        = msg.msg[s].seq;
              context_d[c].port       = msg.msg[s].port;
              context_d[c].frame_id   = msg.msg[s].frame_id;
              context_d[c].vstate     = msg.msg[s].vstate;
              context_d[c].rx_ts      = msg.msg[s].rx_ts;
              key_seen_d[c]           = 1'b0;
            end
            for (int f = 0; f < NUM_SLOTS; f++) begin
              if (msg.msg[s].field_valid[f]) begin
                context_d[c].field[f]  = msg.msg[s].field[f];
                context_d[c].landed[f] = 1'b1;
                context_d[c].late[f]   = late;
              end
            end
            if (msg.msg[s].field_valid[0]) begin
              key_seen_d[c] = 1'b1;
              key_age_d[c]  = 2'd1;
            end
            if (msg.msg[s].last) begin
              context_d[c].closed = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    context_q  <= context_d;
    key_seen_q <= key_seen_d;
    key_age_q  <= key_age_d;
  end

  // rule read with the lookup result
  logic                    lookup_hit;
  logic                    host_valid;
  logic                    host_write;
  logic [            13:0] host_entry;
  logic [      TBL_DW-1:0] host_wdata;
  logic                    host_in_range;
  logic                    host_go;
  logic                    range_done;
  logic                    ram_en;
  logic                    ram_we;
  logic [RULE_AW_USED-1:0] ram_addr;
  logic [      TBL_DW-1:0] ram_wdata;
  logic [      TBL_DW-1:0] ram_rdata;

  assign lookup_hit = book.valid && book.hit && init_done;
  assign host_in_range = {1'b0, host_entry} < RULE_LIMIT;
  assign host_go = host_valid && init_done && host_in_range && !lookup_hit;
  assign range_done = host_valid && init_done && !host_in_range;

  always_comb begin
    if (!init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_index;
      ram_wdata = '0;
    end else if (lookup_hit) begin
      ram_en    = 1'b1;
      ram_we    = 1'b0;
      ram_addr  = book.rule[RULE_AW_USED-1:0];
      ram_wdata = '0;
    end else begin
      ram_en    = host_go;
      ram_we    = host_write;
      ram_addr  = host_entry[RULE_AW_USED-1:0];
      ram_wdata = host_wdata;
    end
  end

  dzh_ram_sp #(
      .DEPTH(NUM_RULES),
      .WIDTH(TBL_DW)
  ) u_rules (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // host requests, held until served
  logic              host_mine;
  logic              host_read_q;
  logic              response_ack;
  logic [TBL_DW-1:0] response_data;
  logic              host_done;
  logic              host_done_read;

  assign host_mine = tbl.req.valid && tbl.req.index[15:14] == VENUE_INDEX &&
      dzh_table_e'(tbl.req.table_id) == TBL_RULE;

  always_ff @(posedge clk) begin
    if (rst) begin
      host_valid <= 1'b0;
      host_done  <= 1'b0;
    end else begin
      if (host_mine) begin
        host_valid <= 1'b1;
      end else if (host_go || range_done) begin
        host_valid <= 1'b0;
      end
      host_done <= host_go || range_done;
    end
    if (host_mine) begin
      host_write <= tbl.req.write;
      host_entry <= tbl.req.index[13:0];
      host_wdata <= tbl.req.wdata;
    end
    host_read_q <= host_go && !host_write;
  end

  assign host_done_read = host_done && host_read_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      response_ack <= 1'b0;
    end else begin
      response_ack <= host_done;
    end
    response_data <= host_done_read ? ram_rdata : '0;
  end

  assign tbl.rsp[TBL_T_TRIG+VENUE].ack   = response_ack;
  assign tbl.rsp[TBL_T_TRIG+VENUE].rdata = response_data;

  // lookup result registered beside the rule read
  logic                 fetch_valid;
  logic [MSG_TAG_W-1:0] fetch_tag;
  logic [  INSTR_W-1:0] fetch_instr;
  logic [   RULE_W-1:0] fetch_rule;

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= lookup_hit;
    end
    fetch_tag   <= book.tag;
    fetch_instr <= book.instr;
    fetch_rule  <= book.rule;
  end

  // message waiting for a field read by its rule
  logic                            wait_valid;
  logic            [MSG_TAG_W-1:0] wait_tag;
  logic            [  INSTR_W-1:0] wait_instr;
  logic            [   RULE_W-1:0] wait_rule_index;
  dzh_condition_t  [          3:0] wait_condition;
  dzh_action_t                     wait_action;
  dzh_book_state_t                 wait_state;
  logic            [NUM_SLOTS-1:0] wait_needed;

  // snapshot of the context in use, including fields landing this cycle
  logic            [   CTX_AW-1:0] snap_select;
  context_t                        snap;

  always_comb begin
    if (lookup_hit) begin
      snap_select = book.tag[CTX_AW-1:0];
    end else if (fetch_valid) begin
      snap_select = fetch_tag[CTX_AW-1:0];
    end else begin
      snap_select = wait_tag[CTX_AW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    snap <= context_d[snap_select];
  end

  // fields a rule reads
  function automatic logic [NUM_SLOTS-1:0] fields_read(
      dzh_condition_t [3:0] condition, logic [3:0] price_src, logic [SLOT_W-1:0] qty_src);
    logic [NUM_SLOTS-1:0] slots;
    slots = '0;
    slots[0] = 1'b1;
    for (int j = 0; j < 4; j++) begin
      if (condition[j].enable && !condition[j].lhs[3]) begin
        slots[condition[j].lhs[2:0]] = 1'b1;
      end
    end
    if (!price_src[3]) begin
      slots[price_src[2:0]] = 1'b1;
    end
    if (qty_src != '0) begin
      slots[qty_src] = 1'b1;
    end
    return slots;
  endfunction

  dzh_rule_t                 fetched_rule;
  logic                      applies;
  logic      [NUM_SLOTS-1:0] needed;
  logic                      direct_ready;
  logic      [          1:0] direct_delay;
  logic                      direct_go;
  logic                      direct_wait;
  logic                      direct_missing;
  logic                      wait_ready;
  logic                      wait_go;
  logic                      wait_missing;

  assign fetched_rule = dzh_rule_t'(ram_rdata);
  assign applies = fetched_rule.enable && fetched_rule.type_mask[snap.type_index];
  assign needed = fields_read(
      fetched_rule.condition, fetched_rule.action.price_src, fetched_rule.action.qty_src
  );
  assign direct_ready = (needed & ~snap.landed) == '0;

  always_comb begin
    direct_delay = '0;
    for (int f = 0; f < NUM_SLOTS; f++) begin
      if (needed[f] && snap.late[f] > direct_delay) begin
        direct_delay = snap.late[f];
      end
    end
  end

  assign direct_go = fetch_valid && applies && direct_ready;
  assign direct_wait = fetch_valid && applies && !direct_ready && !snap.closed;
  assign direct_missing = fetch_valid && applies && !direct_ready && snap.closed;

  assign wait_ready = (wait_needed & ~snap.landed) == '0;
  assign wait_go = wait_valid && wait_ready;
  assign wait_missing = wait_valid && !wait_ready && snap.closed;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_valid <= 1'b0;
    end else if (direct_wait) begin
      wait_valid <= 1'b1;
    end else if (wait_go || wait_missing) begin
      wait_valid <= 1'b0;
    end
    if (direct_wait) begin
      wait_tag        <= fetch_tag;
      wait_instr      <= fetch_instr;
      wait_rule_index <= fetch_rule;
      wait_condition  <= fetched_rule.condition;
      wait_action     <= fetched_rule.action;
      wait_state      <= book.state;
      wait_needed     <= needed;
    end
  end

  // evaluation; a waiting message fired a cycle after its last field, so
  // it always takes the longest delay
  dzh_decision_t [MSG_SLOTS-1:0]                 decision;
  dzh_dec_copy_t [MSG_SLOTS-1:0][DEC_COPIES-1:0] copy;

  dzh_trig_eval #(
      .VENUE(VENUE)
  ) u_eval (
      .clk       (clk),
      .rst       (rst),
      .start     (direct_go || wait_go),
      .delay     (direct_go ? direct_delay : 2'd3),
      .condition (direct_go ? fetched_rule.condition : wait_condition),
      .action    (direct_go ? fetched_rule.action : wait_action),
      .state     (direct_go ? book.state : wait_state),
      .field     (snap.field),
      .tag       (direct_go ? fetch_tag : wait_tag),
      .instr     (direct_go ? fetch_instr : wait_instr),
      .rule_index(direct_go ? fetch_rule : wait_rule_index),
      .seq       (snap.seq),
      .port      (snap.port),
      .frame_id  (snap.frame_id),
      .vstate    (snap.vstate),
      .rx_ts     (snap.rx_ts),
      .decision  (decision),
      .copy      (copy)
  );

  assign dec.dec[VENUE]  = decision;
  assign dec.copy[VENUE] = copy;

  // prefetch for risk
  always_comb begin
    dec.pre[VENUE]       = '0;
    dec.pre[VENUE].valid = book.valid && init_done;
    dec.pre[VENUE].tag   = book.tag;
    dec.pre[VENUE].hit   = book.hit;
    dec.pre[VENUE].instr = book.instr;
  end

  // counters
  logic [31:0] decisions;
  logic [31:0] missing;

  always_ff @(posedge clk) begin
    if (rst) begin
      decisions <= '0;
      missing   <= '0;
    end else begin
      decisions <= decisions + 32'(decision[0].valid) + 32'(decision[1].valid);
      if (direct_missing || wait_missing) begin
        missing <= missing + 1'b1;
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
      .rdata     (csr.rdata[CSR_T_TRIG+VENUE])
  );

  always_comb begin
    csr_value = '0;
    case (csr_addr & ~16'h3)
      venue_addr(8'(VENUE), TRIG_STATUS): csr_value[TRIG_STATUS_INIT_DONE_LSB] = init_done;
      venue_addr(8'(VENUE), TRIG_DECISIONS): csr_value = decisions;
      venue_addr(8'(VENUE), TRIG_MISSING): csr_value = missing;
      default: ;
    endcase
  end

endmodule
