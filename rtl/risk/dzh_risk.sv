module dzh_risk
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
(
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_dec_if.snk    dec,
          dzh_risk_if.risk  risk,
          dzh_hostq_if.risk hostq
);

  localparam int INSTR_ITEM_DELAY = PREFETCH_DIST;

  // per-venue instrument state
  logic                              venue_init_done   [NUM_VENUES];
  logic                              host_pre_req      [NUM_VENUES];
  logic                              host_pre_issue    [NUM_VENUES];
  dzh_dec_copy_t    [DEC_COPIES-1:0] slot_copy         [NUM_VENUES] [MSG_SLOTS];
  risk_view_t                        slot_view         [NUM_VENUES] [MSG_SLOTS];
  logic             [          63:0] slot_max_notional [NUM_VENUES] [MSG_SLOTS];
  logic             [          31:0] slot_late_pos     [NUM_VENUES] [MSG_SLOTS];
  logic             [          63:0] slot_late_notional[NUM_VENUES] [MSG_SLOTS];
  risk_view_t                        host_view         [NUM_VENUES];
  risk_commit_bus_t                  commit            [NUM_VENUES];
  logic                              limit_req         [NUM_VENUES];
  logic                              limit_take        [NUM_VENUES];
  logic                              limit_done        [NUM_VENUES];
  risk_limit_t                       limit_rdata       [NUM_VENUES];
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic                              bank_overflow     [NUM_VENUES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              init_done;

  // pending table request
  logic                              table_valid;
  logic                              table_write;
  dzh_table_e                        table_id;
  logic             [ TBL_IDX_W-1:0] table_index;
  logic             [    TBL_DW-1:0] table_data;
  logic                              table_issued;
  logic                              table_ack;
  logic             [    TBL_DW-1:0] table_rdata;
  logic             [   VENUE_W-1:0] table_venue;
  logic                              table_instr;
  logic                              table_session;
  logic                              table_limit;
  logic                              table_in_range;

  always_comb begin
    table_limit = table_id == TBL_LIMIT;
    table_venue = table_limit ? table_index[PROFILE_W+:VENUE_W] : table_index[INSTR_W+:VENUE_W];
    table_instr = table_id == TBL_RISK_INSTR || (table_id == TBL_RISK_ADJUST && !table_index[15]);
    table_session  = table_id == TBL_RISK_SESSION || (table_id == TBL_RISK_ADJUST && table_index[15]);
    table_in_range = table_session ? int'(table_index[SESSION_W-1:0]) < NUM_SESSIONS
                                   : int'(table_venue) < NUM_VENUES;
    if (table_instr && int'(table_index[INSTR_W-1:0]) >= NUM_INSTR) begin
      table_in_range = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      table_valid <= 1'b0;
    end else if (tbl.req.valid && (tbl.req.table_id == TBL_LIMIT
        || tbl.req.table_id == TBL_RISK_INSTR || tbl.req.table_id == TBL_RISK_SESSION
        || tbl.req.table_id == TBL_RISK_ADJUST)) begin
      table_valid <= 1'b1;
    end else if (table_ack) begin
      table_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl.req.valid) begin
      table_write <= tbl.req.write;
      table_id    <= dzh_table_e'(tbl.req.table_id);
      table_index <= tbl.req.index;
      table_data  <= tbl.req.wdata;
    end
  end

  // host slot
  risk_host_t                              host_enter;
  risk_host_t                              instr_item;
  logic             [INSTR_ITEM_DELAY-1:0] instr_due;
  logic                                    reserve_pending;
  /* verilator lint_off UNUSEDSIGNAL */  // valid is held in reserve_pending
  dzh_hostres_req_t                        reserve_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    session_take;
  logic                                    reserve_take;
  logic                                    host_done;
  risk_host_kind_e                         host_done_kind;
  logic             [          TBL_DW-1:0] host_rdata;
  logic             [       SESSION_W-1:0] read_session;
  logic             [          TBL_DW-1:0] session_rdata;

  always_comb begin
    instr_item       = '0;
    instr_item.kind  = HOST_INSTR;
    instr_item.venue = table_venue;
    instr_item.instr = table_index[INSTR_W-1:0];
    instr_item.data  = table_data;
    if (table_id == TBL_RISK_INSTR) begin
      instr_item.data[141:136] = '0;
      instr_item.read = !table_write;
      if (table_write) begin
        instr_item.data[141:136] = {1'b1, 1'b1, OP_SET, OP_SET};
      end
    end
  end

  always_comb begin
    host_enter   = '0;
    reserve_take = 1'b0;
    session_take = 1'b0;
    if (instr_due[INSTR_ITEM_DELAY-1]) begin
      host_enter = instr_item;
    end else if (reserve_pending) begin
      reserve_take       = 1'b1;
      host_enter.kind    = HOST_RESERVE;
      host_enter.session = reserve_req.session;
      host_enter.port    = reserve_req.port;
      host_enter.buffer  = reserve_req.buffer;
      host_enter.bytes   = reserve_req.bytes;
    end else if (table_valid && !table_issued && init_done && table_session && table_write
        && table_in_range) begin
      session_take       = 1'b1;
      host_enter.kind    = table_id == TBL_RISK_SESSION ? HOST_SESSION : HOST_ADJUST;
      host_enter.session = table_index[SESSION_W-1:0];
      host_enter.data    = table_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reserve_pending <= 1'b0;
    end else if (risk.hostres_req.valid) begin
      reserve_pending <= 1'b1;
    end else if (reserve_take) begin
      reserve_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (risk.hostres_req.valid) begin
      reserve_req <= risk.hostres_req;
    end
  end

  // table sequencing
  logic instr_issue;
  logic limit_issue;

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_request
    assign host_pre_req[v] = table_valid && !table_issued && table_instr && table_in_range
        && int'(table_venue) == v && init_done;
    assign limit_req[v] = table_valid && !table_issued && table_limit && table_in_range
        && int'(table_venue) == v && init_done;
  end

  always_comb begin
    instr_issue = 1'b0;
    limit_issue = 1'b0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      instr_issue = instr_issue || (host_pre_req[v] && host_pre_issue[v]);
      limit_issue = limit_issue || limit_take[v];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      table_issued <= 1'b0;
      instr_due    <= '0;
    end else begin
      instr_due <= {instr_due[INSTR_ITEM_DELAY-2:0], instr_issue};
      if (table_ack) begin
        table_issued <= 1'b0;
      end else if (instr_issue || limit_issue || session_take) begin
        table_issued <= 1'b1;
      end
    end
  end

  always_comb begin
    logic limit_finished;
    risk_limit_t limit_data;
    limit_finished = 1'b0;
    limit_data = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (limit_done[v]) begin
        limit_finished = 1'b1;
        limit_data = limit_rdata[v];
      end
    end
    read_session = table_index[SESSION_W-1:0];
    table_ack = 1'b0;
    table_rdata = '0;
    if (table_valid && init_done) begin
      if (!table_in_range || (table_id == TBL_RISK_ADJUST && !table_write)) begin
        table_ack = 1'b1;
      end else if (table_id == TBL_RISK_SESSION && !table_write) begin
        table_ack   = 1'b1;
        table_rdata = session_rdata;
      end else if (table_limit) begin
        table_ack   = limit_finished;
        table_rdata = TBL_DW'(limit_data);
      end else if (table_issued && host_done && host_done_kind != HOST_RESERVE) begin
        table_ack   = 1'b1;
        table_rdata = host_rdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tbl.rsp[TBL_T_RISK].ack <= 1'b0;
    end else begin
      tbl.rsp[TBL_T_RISK].ack <= table_ack;
    end
    tbl.rsp[TBL_T_RISK].rdata <= table_rdata;
  end

  // instrument state per venue
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    for (genvar s = 0; s < MSG_SLOTS; s++) begin : g_slot
      assign slot_copy[v][s] = dec.copy[v][s];
    end

    dzh_risk_instr u_instr (
        .clk               (clk),
        .rst               (rst),
        .init_done         (venue_init_done[v]),
        .pre               (dec.pre[v]),
        .host_pre_req      (host_pre_req[v]),
        .host_pre_instr    (table_index[INSTR_W-1:0]),
        .host_pre_issue    (host_pre_issue[v]),
        .slot_copy         (slot_copy[v]),
        .slot_view         (slot_view[v]),
        .slot_max_notional (slot_max_notional[v]),
        .slot_late_pos     (slot_late_pos[v]),
        .slot_late_notional(slot_late_notional[v]),
        .host_view         (host_view[v]),
        .commit            (commit[v]),
        .limit_req         (limit_req[v]),
        .limit_write       (table_write),
        .limit_index       (table_index[PROFILE_W-1:0]),
        .limit_wdata       (limit_of(table_data[LIMIT_WORD_W-1:0])),
        .limit_take        (limit_take[v]),
        .limit_done        (limit_done[v]),
        .limit_rdata       (limit_rdata[v]),
        .overflow          (bank_overflow[v])
    );
  end

  always_comb begin
    init_done = 1'b1;
    for (int v = 0; v < NUM_VENUES; v++) begin
      init_done = init_done && venue_init_done[v];
    end
  end

  // checks
  logic                           kill;
  dzh_reject_t                    reject        [RISK_LANES];
  logic        [            31:0] next_order_id;
  logic        [       LOG_W-1:0] log_room;
  logic        [NUM_SESSIONS-1:0] hold_release;
  logic        [NUM_SESSIONS-1:0] hold;

  dzh_risk_check u_check (
      .clk               (clk),
      .rst               (rst),
      .dec               (dec.dec),
      .dec_copy          (dec.copy),
      .slot_view         (slot_view),
      .slot_max_notional (slot_max_notional),
      .slot_late_pos     (slot_late_pos),
      .slot_late_notional(slot_late_notional),
      .host_view         (host_view),
      .host_enter        (host_enter),
      .kill              (kill),
      .sess_tcp          (risk.sess_tcp),
      .tx_start          (risk.tx_start),
      .queue_pop         (risk.queue_pop),
      .port_up           (risk.port_up),
      .log_credit        (hostq.log_credit),
      .order             (risk.order),
      .reject            (reject),
      .hostres_rsp       (risk.hostres_rsp),
      .commit            (commit),
      .host_done         (host_done),
      .host_done_kind    (host_done_kind),
      .host_rdata        (host_rdata),
      .next_order_id     (next_order_id),
      .log_room          (log_room),
      .hold_release      (hold_release),
      .hold              (hold),
      .read_session      (read_session),
      .read_data         (session_rdata)
  );

  for (genvar l = 0; l < RISK_LANES; l++) begin : g_reject
    assign hostq.reject[l] = reject[l];
  end

  // counters
  logic [31:0] accepted_count;
  logic [31:0] granted_count;
  logic [31:0] refused_count;
  logic [NUM_SESSIONS-1:0][31:0] session_rejects;
  logic [15:0][31:0] reason_rejects;
  logic clear;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      accepted_count  <= '0;
      granted_count   <= '0;
      refused_count   <= '0;
      session_rejects <= '0;
      reason_rejects  <= '0;
    end else begin
      logic [2:0] accepted;
      accepted = '0;
      for (int l = 0; l < RISK_LANES; l++) begin
        accepted = accepted + 3'(risk.order[l].valid);
      end
      accepted_count <= accepted_count + 32'(accepted);
      granted_count  <= granted_count + 32'(risk.hostres_rsp.valid && risk.hostres_rsp.granted);
      refused_count  <= refused_count + 32'(risk.hostres_rsp.valid && !risk.hostres_rsp.granted);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic [2:0] count;
        count = '0;
        for (int l = 0; l < RISK_LANES; l++) begin
          count = count + 3'(reject[l].valid && int'(reject[l].dec.session) == s);
        end
        session_rejects[s] <= session_rejects[s] + 32'(count);
      end
      for (int r = 1; r < 16; r++) begin
        logic [2:0] count;
        count = '0;
        for (int l = 0; l < RISK_LANES; l++) begin
          count = count + 3'(reject[l].valid && reject[l].reason == dzh_reject_e'(r));
        end
        reason_rejects[r] <= reason_rejects[r] + 32'(count);
      end
    end
  end

  // registers
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_DW-1:0] read_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      kill         <= 1'b0;
      clear        <= 1'b0;
      hold_release <= '0;
    end else begin
      clear        <= 1'b0;
      hold_release <= '0;
      if (csr.req.valid && csr.req.write) begin
        if (csr.req.addr == dzh_regs_pkg::RISK_CTRL) begin
          kill <= csr.req.wdata[dzh_regs_pkg::RISK_CTRL_KILL_LSB];
        end
        if (csr.req.addr == dzh_regs_pkg::RISK_CLEAR) begin
          clear <= csr.req.wdata[dzh_regs_pkg::RISK_CLEAR_COUNTERS_LSB];
        end
        if (csr.req.addr == dzh_regs_pkg::RISK_HOST_RELEASE) begin
          hold_release <= csr.req.wdata[dzh_regs_pkg::RISK_HOST_RELEASE_SESSIONS_LSB+:NUM_SESSIONS];
        end
      end
    end
  end

  always_comb begin
    logic [CSR_AW-1:0] offset;
    offset = read_addr - dzh_regs_pkg::RISK_BLOCK;
    read_value = '0;
    if (read_addr == dzh_regs_pkg::RISK_CTRL) begin
      read_value[dzh_regs_pkg::RISK_CTRL_KILL_LSB] = kill;
    end else if (read_addr == dzh_regs_pkg::RISK_STATUS) begin
      read_value[dzh_regs_pkg::RISK_STATUS_INIT_DONE_LSB] = init_done;
      read_value[dzh_regs_pkg::RISK_STATUS_LOG_ROOM_LSB+:LOG_W] = log_room;
    end else if (read_addr == dzh_regs_pkg::RISK_ORDER_ID) begin
      read_value = next_order_id;
    end else if (read_addr == dzh_regs_pkg::RISK_ACCEPTED) begin
      read_value = accepted_count;
    end else if (read_addr == dzh_regs_pkg::RISK_GRANTED) begin
      read_value = granted_count;
    end else if (read_addr == dzh_regs_pkg::RISK_REFUSED) begin
      read_value = refused_count;
    end else if (read_addr == dzh_regs_pkg::RISK_HOST_HOLD) begin
      read_value[dzh_regs_pkg::RISK_HOST_HOLD_SESSIONS_LSB+:NUM_SESSIONS] = hold;
    end else if (offset >= 16'h20 && offset < 16'h20 + 16'(4 * NUM_SESSIONS)
        && offset[1:0] == 2'b00) begin
      read_value = session_rejects[SESSION_W'((offset-16'h20)>>2)];
    end else if (offset >= 16'h44 && offset < 16'h80 && offset[1:0] == 2'b00) begin
      read_value = reason_rejects[4'((offset-16'h40)>>2)];
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_RISK])
  );

endmodule
