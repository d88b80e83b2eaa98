module tb_risk;
  import dzh_pkg::*;
  import risk_model_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam int POOL = 48;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  longint first_cycle;
  int errors = 0;
  string test_name;

  always #1.55 clk = ~clk;

  dzh_csr_if csr ();
  dzh_tbl_if tbl ();
  dzh_dec_if dec ();
  dzh_risk_if risk ();
  dzh_hostq_if hostq ();

  dzh_risk dut (
      .clk  (clk),
      .rst  (rst),
      .csr  (csr),
      .tbl  (tbl),
      .dec  (dec),
      .risk (risk),
      .hostq(hostq)
  );

  dzh_req_monitor #(.NAME("csr")) u_csr_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(csr.req.valid)
  );

  dzh_req_monitor #(.NAME("table")) u_tbl_monitor (
      .clk  (clk),
      .rst  (rst),
      .valid(tbl.req.valid)
  );

  risk_model model;

  // checks
  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("%0d: ERROR %s", cycle, what);
  endtask

  // stimulus knobs
  int msg_rate = 50;
  int dec_rate = 80;
  int dist_min = 3;
  int dist_max = 8;
  int close_rate = 0;
  int miss_rate = 0;
  int host_rate = 0;
  int adjust_rate = 0;
  int start_rate = 30;
  int busy_min = 4;
  int busy_max = 20;
  int credit_min = 8;
  int credit_max = 40;
  int ack_rate = 20;
  int sessions_used = NUM_SESSIONS;
  int run_cycles = 4000;
  int qty_max = 100;
  int price_spread = 60;
  int pool_size = POOL;

  // instrument pool per venue, spread over the banks
  int unsigned pool[NUM_VENUES][POOL];
  longint ref_of[NUM_VENUES][POOL];

  // decision and prefetch schedules
  dzh_decision_t sched_dec[longint][NUM_VENUES][$];
  dzh_prefetch_t sched_pre[longint][NUM_VENUES];
  longint last_dec_cycle[NUM_VENUES];
  int unsigned next_tag[NUM_VENUES];
  longint unsigned seq_count = 0;

  // magnitude of the wrapped 32-bit price times the quantity
  function automatic longint unsigned notional_of(logic signed [PRICE_W-1:0] price,
                                                  logic [QTY_W-1:0] qty);
    longint px;
    longint unsigned magnitude;
    px = longint'(price);
    magnitude = px < 0 ? longint'(-px) : px;
    return magnitude * longint'(qty);
  endfunction

  function automatic void add_message(int v, longint at, int index, bit want_decision, int session,
                                      dzh_side_e side, int unsigned qty, longint price,
                                      int distance);
    dzh_prefetch_t p;
    dzh_decision_t d;
    longint when;
    p.valid = 1'b1;
    p.tag   = MSG_TAG_W'(next_tag[v]);
    p.hit   = $urandom_range(99) >= miss_rate;
    p.instr = INSTR_W'(pool[v][index]);
    next_tag[v]++;
    if (!sched_pre.exists(at)) begin
      for (int n = 0; n < NUM_VENUES; n++) sched_pre[at][n] = '0;
    end
    if ($test$plusargs("trace"))
      $display("%0d add v%0d pre %0d tag %0d instr %0d", cycle, v, at, p.tag, p.instr);
    sched_pre[at][v] = p;
    if (!want_decision) return;
    when = at + distance;
    if (when < last_dec_cycle[v]) when = last_dec_cycle[v];
    if (sched_dec.exists(when) && sched_dec[when][v].size() >= 2) when++;
    if (when - at > 14) return;
    last_dec_cycle[v] = when;
    d = '0;
    d.valid = 1'b1;
    d.venue = VENUE_W'(v);
    d.tag = p.tag;
    d.instr = p.instr;
    d.session = SESSION_W'(session);
    d.side = side;
    d.price = PRICE_W'(price);
    d.qty = qty;
    d.notional = notional_of(d.price, d.qty);
    d.seq = seq_count++;
    d.key = 32'(index);
    sched_dec[when][v].push_back(d);
  endfunction

  function automatic longint free_pre_cycle(int v, longint at);
    while (sched_pre.exists(at) && sched_pre[at][v].valid) at++;
    return at;
  endfunction

  // random message on venue v at cycle at
  function automatic void random_message(int v, longint at);
    int index;
    int session;
    int distance;
    longint price;
    int unsigned qty;
    index = $urandom_range(pool_size - 1);
    session = $urandom_range(sessions_used - 1);
    distance = $urandom_range(dist_max, dist_min);
    if ($urandom_range(99) < close_rate) distance = $urandom_range(2, 0);
    price = ref_of[v][index] + longint'($urandom_range(2 * price_spread)) - price_spread;
    qty   = $urandom_range(qty_max);
    add_message(v, at, index, $urandom_range(99) < dec_rate, session, dzh_side_e'($urandom_range(1
                )), qty, price, distance);
  endfunction

  // ord side
  int queued[NUM_SESSIONS];
  int host_frames[NUM_SESSIONS][$];
  longint busy_until[NUM_ORDER_PORTS];
  longint unsigned una[NUM_SESSIONS];
  longint unsigned nxt[NUM_SESSIONS];
  longint unsigned peer[NUM_SESSIONS];
  longint unsigned nxt_next[NUM_SESSIONS];
  bit down[NUM_SESSIONS];
  bit port_up[NUM_ORDER_PORTS];
  int credits_due[longint];
  bit reserve_out = 0;
  bit forced = 0;
  dzh_hostres_req_t forced_req;
  dzh_hostres_req_t res_last;
  int reserve_session;
  int unsigned reserve_bytes;

  // per-cycle records for the model
  dzh_tx_start_t [NUM_ORDER_PORTS-1:0] starts_at[longint];
  bit [NUM_SESSIONS-1:0] pops_at[longint];
  bit credit_at[longint];
  dzh_decision_t [RISK_LANES-1:0] dec_at[longint];
  dzh_order_t [RISK_LANES-1:0] order_out[longint];
  dzh_reject_t [RISK_LANES-1:0] reject_out[longint];
  dzh_hostres_rsp_t res_out[longint];
  dzh_hostres_req_t res_in[longint];
  bit kill_now = 0;

  // table access in progress
  typedef struct {
    bit active;
    bit write;
    dzh_table_e id;
    logic [TBL_IDX_W-1:0] index;
    logic [TBL_DW-1:0] data;
  } table_op_t;
  table_op_t op;
  logic [TBL_DW-1:0] table_rdata;
  longint ack_cycle;
  int reason_seen[16];
  int accepted_seen = 0;
  int same_cycle_pairs = 0;
  int wb_peak = 0;

  // highest write buffer occupancy of any bank
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_peak_venue
    for (genvar b = 0; b < dzh_risk_pkg::BANKS; b++) begin : g_peak_bank
      always @(negedge clk) begin
        int used;
        used = $countones(dut.g_venue[v].u_instr.g_bank[b].u_bank.in_use);
        if (used > wb_peak) wb_peak = used;
      end
    end
  end
  int adjust_seen = 0;
  int granted_seen = 0;
  int refused_seen = 0;

  initial begin
    tbl.req = '0;
    csr.req = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      dec.pre[v]  = '0;
      dec.dec[v]  = '0;
      dec.copy[v] = '0;
    end
    risk.hostres_req = '0;
    risk.tx_start = '0;
    risk.queue_pop = '0;
    risk.port_up = '0;
    hostq.log_credit = 1'b0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      risk.sess_tcp[s] = '0;
    end
  end

  task automatic table_access(bit write, dzh_table_e id, logic [TBL_IDX_W-1:0] index,
                              logic [TBL_DW-1:0] data);
    @(negedge clk);
    op = '{active: 1, write: write, id: id, index: index, data: data};
    tbl.req.valid = 1'b1;
    tbl.req.write = write;
    tbl.req.table_id = id;
    tbl.req.index = index;
    tbl.req.wdata = data;
    u_tbl_monitor.issue();
    @(negedge clk);
    tbl.req = '0;
    while (!tbl.rsp[TBL_T_RISK].ack) @(negedge clk);
    table_rdata = tbl.rsp[TBL_T_RISK].rdata;
  endtask

  // one register access at a time across threads
  bit csr_busy = 0;
  bit stepping = 0;

  task automatic csr_write(logic [15:0] addr, logic [31:0] data);
    while (csr_busy) @(negedge clk);
    csr_busy = 1;
    @(negedge clk);
    csr.req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    u_csr_monitor.issue();
    if (addr == dzh_regs_pkg::RISK_CTRL) kill_now = data[0];
    @(negedge clk);
    csr.req  = '0;
    csr_busy = 0;
  endtask

  task automatic csr_read(logic [15:0] addr, output logic [31:0] data);
    while (csr_busy) @(negedge clk);
    csr_busy = 1;
    @(negedge clk);
    csr.req = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    u_csr_monitor.issue();
    @(negedge clk);
    csr.req = '0;
    @(negedge clk);
    data = csr.rdata[CSR_T_RISK];
    csr_busy = 0;
  endtask

  // hold releases as the design samples them
  always @(posedge clk) begin
    if (stepping && csr.req.valid && csr.req.write && csr.req.addr == dzh_regs_pkg::RISK_HOST_RELEASE)
      model.release_at[cycle] = csr.req.wdata[NUM_SESSIONS-1:0];
  end

  // the host releases a held session some time after the refusal
  bit auto_release = 1;

  task automatic release_holds();
    forever begin
      bit [NUM_SESSIONS-1:0] held;
      repeat ($urandom_range(80, 10)) @(negedge clk);
      held = '0;
      for (int s = 0; s < NUM_SESSIONS; s++) held[s] = model.hold[s];
      if (auto_release && held != '0) csr_write(dzh_regs_pkg::RISK_HOST_RELEASE, 32'(held));
    end
  endtask

  function automatic logic [TBL_DW-1:0] session_word(session_cfg_t c, int unsigned tokens);
    logic [TBL_DW-1:0] w;
    w = '0;
    w[0] = c.enable;
    w[1] = c.kill;
    w[2] = c.mode;
    w[4] = c.port[0];
    w[27:16] = 12'(c.order_bytes);
    w[47:32] = 16'(c.depth);
    w[63:48] = 16'(c.refill);
    w[79:64] = 16'(c.interval);
    w[95:80] = 16'(tokens);
    return w;
  endfunction

  function automatic logic [TBL_DW-1:0] instr_word(longint pos, longint unsigned notional,
                                                   longint ref_px, int unsigned profile);
    logic [TBL_DW-1:0] w;
    w = '0;
    w[31:0] = 32'(pos);
    w[95:32] = notional;
    w[127:96] = 32'(ref_px);
    w[135:128] = 8'(profile);
    return w;
  endfunction

  function automatic logic [TBL_DW-1:0] limit_word(limit_t l);
    logic [TBL_DW-1:0] w;
    w = '0;
    w[31:0] = 32'(l.max_long);
    w[63:32] = 32'(l.max_short);
    w[95:64] = 32'(l.max_qty);
    w[159:96] = l.max_notional;
    w[191:160] = 32'(l.collar);
    return w;
  endfunction

  task automatic set_session(int s, session_cfg_t c, int unsigned tokens);
    table_access(1, TBL_RISK_SESSION, TBL_IDX_W'(s), session_word(c, tokens));
  endtask

  task automatic set_limit(int v, int p, limit_t l);
    table_access(1, TBL_LIMIT, TBL_IDX_W'((v << 8) | p), limit_word(l));
  endtask

  task automatic set_instr(int v, int unsigned i, longint pos, longint unsigned notional,
                           longint ref_px, int unsigned profile);
    table_access(1, TBL_RISK_INSTR, TBL_IDX_W'((v << 14) | i), instr_word(
                 pos, notional, ref_px, profile));
  endtask

  task automatic adjust_instr(int v, int unsigned i, int pos_op, longint pos_value, int notional_op,
                              longint unsigned notional_value, bit ref_set, longint ref_value);
    logic [TBL_DW-1:0] w;
    w = instr_word(pos_value, notional_value, ref_value, 0);
    w[137:136] = 2'(pos_op);
    w[139:138] = 2'(notional_op);
    w[140] = ref_set;
    table_access(1, TBL_RISK_ADJUST, TBL_IDX_W'((v << 14) | i), w);
  endtask

  task automatic adjust_session(int s, bit set_tokens, int unsigned tokens, int unsigned released);
    logic [TBL_DW-1:0] w;
    w = '0;
    w[15:0] = 16'(tokens);
    w[16] = set_tokens;
    w[51:32] = 20'(released);
    table_access(1, TBL_RISK_ADJUST, TBL_IDX_W'(16'h8000 | s), w);
  endtask

  // model step for group g, once its table acknowledgement can be seen
  bit last_granted;
  dzh_reject_e last_reason;

  task automatic model_step(longint g);
    int refused_session;
    refused_session = -1;
    if (!order_out.exists(g)) return;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (pops_at.exists(g - 3) && pops_at[g-3][s]) model.pop(s);
      if (starts_at.exists(g - 6)) begin
        for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
          if (starts_at[g-6][p].valid && starts_at[g-6][p].session == SESSION_W'(s))
            model.frame_started(s, starts_at[g-6][p].host, starts_at[g-6][p].bytes);
        end
      end
    end
    if (credit_at.exists(g - 3) && credit_at[g-3]) model.credit();

    // host slot
    if (res_out.exists(g) && res_out[g].valid) begin
      dzh_reject_e why;
      bit ok;
      dzh_hostres_req_t q;
      q  = res_in[g];
      ok = model.reserve(q.session, q.port, g, q.bytes, why);
      if (res_out[g].granted !== ok || (!ok && res_out[g].reason !== why))
        fail($sformatf(
             "reservation s%0d: got %0b/%s expected %0b/%s",
             q.session,
             res_out[g].granted,
             res_out[g].reason.name(),
             ok,
             why.name()
             ));
      if (ok) begin
        granted_seen++;
        host_frames[q.session].push_back(q.bytes);
      end else begin
        refused_seen++;
        refused_session = q.session;
      end
      last_granted = res_out[g].granted;
      last_reason  = res_out[g].reason;
      reserve_out  = 0;
    end
    model.end_hold(g, refused_session);
    if (ack_cycle == g + 1 && op.active) begin
      if (op.id == TBL_RISK_SESSION && op.write) begin
        session_cfg_t c;
        c.enable = op.data[0];
        c.kill = op.data[1];
        c.mode = op.data[2];
        c.port = op.data[4];
        c.order_bytes = op.data[27:16];
        c.depth = op.data[47:32];
        c.refill = op.data[63:48];
        c.interval = op.data[79:64];
        model.session_write(op.index[2:0], g, c, op.data[95:80]);
        if ($test$plusargs("trace"))
          $display("%0d session write %0d group %0d", cycle, op.index[2:0], g);
      end else if (op.id == TBL_RISK_ADJUST && op.write && op.index[15]) begin
        model.session_adjust(op.index[2:0], op.data[16], op.data[15:0], op.data[51:32]);
        adjust_seen++;
      end else if (op.id == TBL_RISK_INSTR || (op.id == TBL_RISK_ADJUST && op.write)) begin
        instr_state_t st;
        int v;
        v = op.index[14];
        if (op.id == TBL_RISK_INSTR && op.write) begin
          st = model.instr_adjust(
              v,
              op.index[13:0],
              1,
              longint'($signed(
                  op.data[31:0]
              )),
              1,
              op.data[95:32],
              1,
              longint'($signed(
                  op.data[127:96]
              )),
              1,
              op.data[135:128]
          );
        end else if (op.id == TBL_RISK_INSTR) begin
          st = model.instr_adjust(v, op.index[13:0], 0, 0, 0, 0, 0, 0, 0, 0);
          if (tbl.rsp[TBL_T_RISK].rdata !== instr_word(st.pos, st.notional, st.ref_px, st.profile))
            fail($sformatf(
                 "instrument read %0d/%0d got %h expected pos %0d notional %0d ref %0d",
                 v,
                 op.index[13:0],
                 tbl.rsp[TBL_T_RISK].rdata[135:0],
                 st.pos,
                 st.notional,
                 st.ref_px
                 ));
        end else begin
          st = model.instr_adjust(
              v,
              op.index[13:0],
              op.data[137:136],
              longint'($signed(
                  op.data[31:0]
              )),
              op.data[139:138],
              op.data[95:32],
              op.data[140],
              longint'($signed(
                  op.data[127:96]
              )),
              0,
              0
          );
          adjust_seen++;
        end
      end
    end

    // decisions in trigger order
    for (int l = 0; l < RISK_LANES; l++) begin
      dzh_decision_t d;
      lane_result_t r;
      int v;
      int k;
      v = l / MSG_SLOTS;
      k = l % MSG_SLOTS;
      d = '0;
      if (dec_at.exists(g - 2)) d = dec_at[g-2][l];
      if (d.valid) begin
        r = model.decide(g, d);
        if (order_out[g][l].valid !== r.accept || reject_out[g][l].valid !== !r.accept)
          fail($sformatf(
               "lane %0d accept %0b expected %0b (%s, got %s)",
               l,
               order_out[g][l].valid,
               r.accept,
               r.reason.name(),
               reject_out[g][l].reason.name()
               ));
        else if (r.accept && (order_out[g][l].order_id !== r.order_id
                              || order_out[g][l].mode !== dzh_mode_e'(r.mode)
                              || order_out[g][l].dec !== d))
          fail($sformatf(
               "lane %0d order id %0d expected %0d", l, order_out[g][l].order_id, r.order_id));
        else if (!r.accept && (reject_out[g][l].reason !== r.reason || reject_out[g][l].dec !== d))
          fail($sformatf(
               "lane %0d reason %s expected %s", l, reject_out[g][l].reason.name(), r.reason.name()
               ));
        reason_seen[r.reason]++;
        if (r.accept) accepted_seen++;
      end else if (order_out[g][l].valid !== 1'b0 || reject_out[g][l].valid !== 1'b0) begin
        fail($sformatf("lane %0d output without decision", l));
      end
    end
    model.end_group(g);
  endtask

  // drive one cycle of inputs and record them
  task automatic drive_cycle(longint x);
    for (int v = 0; v < NUM_VENUES; v++) begin
      dec.pre[v] = sched_pre.exists(x) ? sched_pre[x][v] : '0;
      dec.dec[v] = '0;
      if (dec.pre[v].valid)
        model.note_prefetch(v, x, dec.pre[v].tag, dec.pre[v].instr, dec.pre[v].hit);
      if (sched_dec.exists(x)) begin
        foreach (sched_dec[x][v][k]) dec.dec[v][k] = sched_dec[x][v][k];
        if (sched_dec[x][v].size() == 2) same_cycle_pairs++;
      end
      for (int k = 0; k < MSG_SLOTS; k++) begin
        dec_at[x][v*MSG_SLOTS+k] = dec.dec[v][k];
        for (int c = 0; c < DEC_COPIES; c++) begin
          dec.copy[v][k][c] = '{tag: dec.dec[v][k].tag, instr: dec.dec[v][k].instr,
                                session: dec.dec[v][k].session, side: dec.dec[v][k].side};
        end
      end
    end
    if (sched_pre.exists(x)) sched_pre.delete(x);
    if (sched_dec.exists(x)) sched_dec.delete(x);

    // order port side
    risk.tx_start  = '0;
    risk.queue_pop = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      nxt[s] = nxt_next[s];
    end
    for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
      if (x >= busy_until[p] && $urandom_range(99) < start_rate) begin
        int first;
        first = $urandom_range(NUM_SESSIONS - 1);
        for (int i = 0; i < NUM_SESSIONS; i++) begin
          int s;
          s = (first + i) % NUM_SESSIONS;
          if (!risk.tx_start[p].valid && model.cfg[s].port == p) begin
            if (host_frames[s].size() > 0) begin
              risk.tx_start[p] = '{
                  valid: 1,
                  host: 1,
                  session: SESSION_W'(s),
                  bytes: 16'(host_frames[s][0])
              };
              nxt_next[s] = (nxt[s] + host_frames[s].pop_front()) & 32'hffff_ffff;
            end else if (queued[s] > 0) begin
              risk.tx_start[p] = '{
                  valid: 1,
                  host: 0,
                  session: SESSION_W'(s),
                  bytes: 16'(model.cfg[s].order_bytes)
              };
              risk.queue_pop[s] = 1'b1;
              queued[s]--;
              nxt_next[s] = (nxt[s] + model.cfg[s].order_bytes) & 32'hffff_ffff;
              begin
                longint due;
                due = x + $urandom_range(credit_max, credit_min);
                if (!credits_due.exists(due)) credits_due[due] = 0;
                credits_due[due]++;
              end
            end
          end
        end
        if (risk.tx_start[p].valid) busy_until[p] = x + $urandom_range(busy_max, busy_min);
      end
      starts_at[x][p] = risk.tx_start[p];
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      pops_at[x][s] = risk.queue_pop[s];
      if ($urandom_range(99) < ack_rate) una[s] = nxt[s];
      risk.sess_tcp[s].snd_una = 32'(una[s]);
      risk.sess_tcp[s].snd_nxt = 32'(nxt[s]);
      risk.sess_tcp[s].peer_wnd = 32'(peer[s]);
      risk.sess_tcp[s].down = down[s];
      model.una_at[x][s] = una[s];
      model.nxt_at[x][s] = nxt[s];
      model.peer_at[x][s] = peer[s];
      model.down_at[x][s] = down[s];
    end
    for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
      risk.port_up[p]   = port_up[p];
      model.up_at[x][p] = port_up[p];
    end
    hostq.log_credit = 1'b0;
    if (credits_due.exists(x) && credits_due[x] > 0) begin
      hostq.log_credit = 1'b1;
      credits_due[x]--;
      if (credits_due[x] > 0) begin
        if (!credits_due.exists(x + 1)) credits_due[x+1] = 0;
        credits_due[x+1] += credits_due[x];
      end
      credits_due.delete(x);
    end
    credit_at[x] = hostq.log_credit;
    model.kill_at[x] = kill_now;

    // host frame reservations
    risk.hostres_req = '0;
    if (!reserve_out && forced) begin
      risk.hostres_req = forced_req;
      forced = 0;
      reserve_out = 1;
    end else if (!reserve_out && $urandom_range(999) < host_rate) begin
      int s;
      s = $urandom_range(sessions_used - 1);
      risk.hostres_req = '{
          valid: 1,
          session: SESSION_W'(s),
          port: PORT_W'(NUM_FEED_PORTS + model.cfg[s].port),
          buffer: 1'($urandom_range(1)),
          bytes: 16'($urandom_range(256, 40))
      };
      reserve_out = 1;
    end
    if (risk.hostres_req.valid) res_last = risk.hostres_req;
  endtask

  // capture outputs, run the model one group behind, drive inputs
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog");
      $finish;
    end
    if (stepping) begin
      for (int l = 0; l < RISK_LANES; l++) begin
        order_out[cycle][l]  = risk.order[l];
        reject_out[cycle][l] = hostq.reject[l];
        if (risk.order[l].valid) queued[risk.order[l].dec.session]++;
      end
      res_out[cycle] = risk.hostres_rsp;
      if ($test$plusargs("trace")) begin
        for (int l = 0; l < RISK_LANES; l++) begin
          if (risk.order[l].valid || hostq.reject[l].valid)
            $display(
                "%0d t=%0t out lane %0d acc %0b reason %s seq %0d",
                cycle,
                $time,
                l,
                risk.order[l].valid,
                hostq.reject[l].reason.name(),
                risk.order[l].valid ? risk.order[l].dec.seq : hostq.reject[l].dec.seq
            );
        end
        for (int v = 0; v < NUM_VENUES; v++) begin
          if (dec.pre[v].valid)
            $display(
                "%0d pre v%0d tag %0d instr %0d", cycle - 1, v, dec.pre[v].tag, dec.pre[v].instr
            );
          for (int k = 0; k < MSG_SLOTS; k++) begin
            if (dec.dec[v][k].valid)
              $display("%0d t=%0t in v%0d k%0d seq %0d", cycle, $time, v, k, dec.dec[v][k].seq);
          end
        end
      end
      if (risk.hostres_rsp.valid) res_in[cycle] = res_last;
      if (tbl.rsp[TBL_T_RISK].ack) ack_cycle = cycle;
      if (tbl.rsp[TBL_T_RISK].ack && $test$plusargs("trace"))
        $display("%0d ack op %s %0d", cycle, op.id.name(), op.active);
      model_step(cycle - 1);
      order_out.delete(cycle - 8);
      reject_out.delete(cycle - 8);
      dec_at.delete(cycle - 8);
      drive_cycle(cycle);
    end
  end

  // random initial state
  task automatic load_tables(longint unsigned max_long, int unsigned collar);
    for (int v = 0; v < NUM_VENUES; v++) begin
      for (int p = 0; p < 4; p++) begin
        limit_t l;
        l.max_long = max_long + $urandom_range(500);
        l.max_short = max_long + $urandom_range(500);
        l.max_qty = qty_max - $urandom_range(qty_max / 10);
        l.max_notional = 64'(max_long) * 1000 + $urandom_range(100000);
        l.collar = collar;
        set_limit(v, p, l);
        model.limit[v][p] = l;
      end
      for (int i = 0; i < pool_size; i++) begin
        longint pos;
        longint unsigned notional;
        pool[v][i]   = (i * 37 + v * 11) % NUM_INSTR;
        ref_of[v][i] = 500 + $urandom_range(500);
        if (i % 7 == 3) ref_of[v][i] = -ref_of[v][i];
        pos = longint'($urandom_range(2 * max_long)) - longint'(max_long);
        notional = $urandom_range(100000);
        set_instr(v, pool[v][i], pos, notional, ref_of[v][i], $urandom_range(3));
      end
    end
  endtask

  task automatic setup_sessions(int unsigned depth, int unsigned refill, int unsigned interval,
                                int unsigned window);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      session_cfg_t c;
      c.enable = 1;
      c.kill = 0;
      c.mode = $urandom_range(1);
      c.port = s % NUM_ORDER_PORTS;
      c.order_bytes = 40 + $urandom_range(60);
      c.depth = depth;
      c.refill = refill;
      c.interval = interval;
      peer[s] = window;
      set_session(s, c, depth);
    end
  endtask

  task automatic run_random(int cycles);
    longint stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      @(negedge clk);
      for (int v = 0; v < NUM_VENUES; v++) begin
        if ($urandom_range(99) < msg_rate) random_message(v, free_pre_cycle(v, cycle + 2));
      end
    end
  endtask

  task automatic host_traffic(int cycles);
    longint stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      int choice;
      repeat ($urandom_range(30, 5)) @(negedge clk);
      if ($urandom_range(99) >= adjust_rate) continue;
      choice = $urandom_range(5);
      if (choice <= 1) begin
        int v;
        int i;
        v = $urandom_range(NUM_VENUES - 1);
        i = $urandom_range(pool_size - 1);
        adjust_instr(v, pool[v][i], $urandom_range(2), longint'($urandom_range(40)) - 20,
                     $urandom_range(2), $urandom_range(5000), $urandom_range(1), ref_of[v][i]);
      end else if (choice == 2) begin
        int v;
        int i;
        v = $urandom_range(NUM_VENUES - 1);
        i = $urandom_range(pool_size - 1);
        table_access(0, TBL_RISK_INSTR, TBL_IDX_W'((v << 14) | pool[v][i]), '0);
      end else if (choice == 3) begin
        adjust_session($urandom_range(sessions_used - 1), 1, $urandom_range(6), 0);
      end else begin
        int s;
        session_cfg_t c;
        s = $urandom_range(sessions_used - 1);
        c = model.cfg[s];
        c.kill = $urandom_range(3) == 0;
        c.mode = $urandom_range(1);
        set_session(s, c, $urandom_range(c.depth));
      end
    end
  endtask

  task automatic drain();
    start_rate = 0;
    host_rate  = 0;
    repeat (40) @(negedge clk);
  endtask

  task automatic final_checks();
    logic [31:0] value;
    csr_read(dzh_regs_pkg::RISK_ACCEPTED, value);
    if (value !== 32'(model.accepted))
      fail($sformatf("ACCEPTED %0d expected %0d", value, model.accepted));
    for (int r = 1; r < 16; r++) begin
      csr_read(16'h1c0 + 16'(4 * r), value);
      if (value !== 32'(model.rejects_by_reason[r]))
        fail($sformatf("reason %0d count %0d expected %0d", r, value, model.rejects_by_reason[r]));
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      csr_read(16'h1a0 + 16'(4 * s), value);
      if (value !== 32'(model.rejects_by_session[s]))
        fail($sformatf("session %0d rejects %0d expected %0d", s, value, model.rejects_by_session[s]
             ));
      table_access(0, TBL_RISK_SESSION, TBL_IDX_W'(s), '0);
      if (table_rdata[95:80] !== 16'(model.tokens[s]) || table_rdata[115:96] !== 20'(model.pending[s])
          || table_rdata[118:116] !== 3'(model.room[s]))
        fail($sformatf(
             "session %0d state tokens %0d pending %0d room %0d expected %0d %0d %0d",
             s,
             table_rdata[95:80],
             table_rdata[115:96],
             table_rdata[118:116],
             model.tokens[s],
             model.pending[s],
             model.room[s]
             ));
    end
    csr_read(dzh_regs_pkg::RISK_GRANTED, value);
    if (value !== 32'(model.granted)) fail("GRANTED count");
    csr_read(dzh_regs_pkg::RISK_REFUSED, value);
    if (value !== 32'(model.refused)) fail("REFUSED count");
    for (int v = 0; v < NUM_VENUES; v++) begin
      for (int i = 0; i < pool_size; i += 5) begin
        table_access(0, TBL_RISK_INSTR, TBL_IDX_W'((v << 14) | pool[v][i]), '0);
      end
    end
  endtask

  task automatic expect_seen(string what, int count);
    if (count == 0) fail({"never exercised: ", what});
  endtask

  `include "risk_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "risk_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int v = 0; v < NUM_VENUES; v++) begin
      last_dec_cycle[v] = 0;
      next_tag[v] = $urandom_range(15);
    end
    foreach (reason_seen[r]) reason_seen[r] = 0;
    for (int p = 0; p < NUM_ORDER_PORTS; p++) begin
      busy_until[p] = 0;
      port_up[p] = 1;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      queued[s] = 0;
      una[s] = $urandom();
      nxt[s] = una[s];
      nxt_next[s] = una[s];
      peer[s] = 65535;
      down[s] = 0;
    end
    ack_cycle = -10;
    repeat (4) @(posedge clk);
    @(negedge clk);
    #0.1;
    rst = 1'b0;
    first_cycle = cycle;
    model = new(first_cycle);
    stepping = 1;
    fork
      release_holds();
    join_none
    run_test(test_name);
    drain();
    final_checks();
    drain();
    $display(
        "decisions accepted %0d, same-cycle pairs %0d, host adjustments %0d, reservations %0d/%0d",
        accepted_seen, same_cycle_pairs, adjust_seen, granted_seen, refused_seen);
    for (int r = 1; r < 16; r++) $display("  %s %0d", dzh_reject_e'(r), reason_seen[r]);
    errors += u_csr_monitor.differences() + u_tbl_monitor.differences();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
