package risk_model_pkg;
  import dzh_pkg::*;

  typedef struct {
    longint pos;
    longint unsigned notional;
    longint ref_px;
    int unsigned profile;
  } instr_state_t;

  typedef struct {
    longint unsigned max_long;
    longint unsigned max_short;
    longint unsigned max_qty;
    longint unsigned max_notional;
    longint unsigned collar;
  } limit_t;

  typedef struct {
    bit enable;
    bit kill;
    bit mode;
    int unsigned port;
    int unsigned order_bytes;
    int unsigned depth;
    int unsigned refill;
    int unsigned interval;
  } session_cfg_t;

  typedef struct {
    bit valid;
    bit accept;
    dzh_reject_e reason;
    bit mode;
    int unsigned order_id;
  } lane_result_t;

  // what was last prefetched under one tag
  typedef struct {
    bit seen;
    longint cycle;
    int unsigned instr;
    bit hit;
  } prefetch_t;

  // a risk gate applied one item at a time, in trigger order
  class risk_model;
    instr_state_t instr[NUM_VENUES][int unsigned];
    limit_t limit[NUM_VENUES][256];
    session_cfg_t cfg[NUM_SESSIONS];
    longint unsigned tokens[NUM_SESSIONS];
    longint unsigned pending[NUM_SESSIONS];
    int room[NUM_SESSIONS];
    longint last_write[NUM_SESSIONS];
    int log_room;
    int unsigned order_id;
    longint init_cycle;
    prefetch_t prefetch[NUM_VENUES][16][$];
    longint unsigned rejects_by_reason[16];
    longint unsigned rejects_by_session[NUM_SESSIONS];
    longint unsigned accepted;
    longint unsigned granted;
    longint unsigned refused;
    bit hold[NUM_SESSIONS];
    dzh_reject_e hold_reason[NUM_SESSIONS];
    bit [NUM_SESSIONS-1:0] release_at[longint];

    // inputs as sampled per cycle, filled by the testbench
    bit kill_at[longint];
    bit down_at[longint][NUM_SESSIONS];
    bit up_at[longint][NUM_ORDER_PORTS];
    longint unsigned una_at[longint][NUM_SESSIONS];
    longint unsigned nxt_at[longint][NUM_SESSIONS];
    longint unsigned peer_at[longint][NUM_SESSIONS];

    function new(longint first_cycle);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        cfg[s] = '{default: 0};
        tokens[s] = 0;
        pending[s] = 0;
        room[s] = 4;
        last_write[s] = first_cycle;
        hold[s] = 0;
        hold_reason[s] = REJ_NONE;
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        for (int p = 0; p < 256; p++) limit[v][p] = '{default: 0};
      end
      log_room = LOG_ORDERS;
      order_id = 0;
      init_cycle = first_cycle + NUM_INSTR / 4;
      accepted = 0;
      granted = 0;
      refused = 0;
      foreach (rejects_by_reason[r]) rejects_by_reason[r] = 0;
      foreach (rejects_by_session[s]) rejects_by_session[s] = 0;
    endfunction

    function instr_state_t get(int v, int unsigned i);
      if (!instr[v].exists(i)) instr[v][i] = '{pos: 0, notional: 0, ref_px: 0, profile: 0};
      return instr[v][i];
    endfunction

    function void note_prefetch(int v, longint cycle, int unsigned tag, int unsigned i, bit hit);
      prefetch[v][tag].push_back('{seen: 1, cycle: cycle, instr: i, hit: hit});
      if (prefetch[v][tag].size() > 4) void'(prefetch[v][tag].pop_front());
    endfunction

    // window and links use the inputs of earlier cycles
    function bit window_fits(int s, longint a, longint unsigned bytes);
      longint unsigned flight;
      flight = (nxt_at[a-5][s] - una_at[a-5][s]) & 64'hffff_ffff;
      return flight + pending[s] + bytes <= peer_at[a-5][s];
    endfunction

    function bit link_up(int s, longint a);
      if (cfg[s].port >= NUM_ORDER_PORTS) return 0;
      return up_at[a-2][cfg[s].port];
    endfunction

    // events that change state before a group
    function void pop(int s);
      room[s]++;
    endfunction

    function void credit();
      log_room++;
    endfunction

    function void frame_started(int s, bit host, int unsigned bytes);
      pending[s] = (pending[s] - (host ? bytes : cfg[s].order_bytes)) & 20'hfffff;
    endfunction

    // host items
    function bit reserve(int s, int unsigned port, longint a, int unsigned bytes,
                         output dzh_reject_e why);
      why = REJ_NONE;
      if (hold[s]) begin
        why = hold_reason[s];
        refused++;
        return 0;
      end
      if (cfg[s].port >= NUM_ORDER_PORTS || port != NUM_FEED_PORTS + cfg[s].port)
        why = REJ_WRONG_PORT;
      else if (down_at[a-2][s]) why = REJ_SESSION_DOWN;
      else if (!link_up(s, a)) why = REJ_LINK;
      else if (!window_fits(s, a, bytes)) why = REJ_WINDOW;
      if (why == REJ_NONE) begin
        pending[s] = (pending[s] + bytes) & 20'hfffff;
        granted++;
        return 1;
      end
      hold[s] = 1;
      hold_reason[s] = why;
      refused++;
      return 0;
    endfunction

    // a release written in cycle a - 2 loses against a refusal answered in group a
    function void end_hold(longint a, int refused_session);
      if (!release_at.exists(a - 2)) return;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (release_at[a-2][s] && s != refused_session) hold[s] = 0;
      end
    endfunction

    function void session_write(int s, longint a, session_cfg_t c, int unsigned new_tokens);
      cfg[s] = c;
      tokens[s] = new_tokens;
      last_write[s] = a;
    endfunction

    function void session_adjust(int s, bit set_tokens, int unsigned new_tokens,
                                 int unsigned released);
      if (set_tokens) tokens[s] = new_tokens;
      pending[s] = (pending[s] - released) & 20'hfffff;
    endfunction

    function instr_state_t instr_adjust(int v, int unsigned i, int pos_op, longint pos_value,
                                        int notional_op, longint unsigned notional_value,
                                        bit ref_set, longint ref_value, bit profile_set,
                                        int unsigned profile_value);
      instr_state_t st;
      st = get(v, i);
      if (pos_op == 1) st.pos = pos_value;
      else if (pos_op == 2) st.pos = st.pos + pos_value;
      st.pos = longint'(int'(st.pos));
      if (notional_op == 1) st.notional = notional_value;
      else if (notional_op == 2) st.notional = st.notional + notional_value;
      if (ref_set) st.ref_px = ref_value;
      if (profile_set) st.profile = profile_value;
      instr[v][i] = st;
      return st;
    endfunction

    // one decision
    function lane_result_t decide(longint a, dzh_decision_t d);
      lane_result_t r;
      instr_state_t st;
      limit_t lim;
      int s;
      prefetch_t pf;
      longint q;
      longint px;
      longint unsigned magnitude;
      longint unsigned product;
      bit no_state;
      longint pos_after;
      r = '{valid: 0, accept: 0, reason: REJ_NONE, mode: 0, order_id: 0};
      r.valid = 1;
      s = d.session;
      // the entry as it stood in the decision's cycle
      pf = '{default: 0};
      foreach (prefetch[d.venue][d.tag][n]) begin
        if (prefetch[d.venue][d.tag][n].cycle < a - 2) pf = prefetch[d.venue][d.tag][n];
      end
      no_state = !pf.seen || !pf.hit || pf.instr != d.instr || a - 2 - pf.cycle < 3
          || pf.cycle < init_cycle;
      st = get(d.venue, d.instr);
      lim = limit[d.venue][st.profile];
      q = longint'(d.qty);
      px = longint'(d.price);
      magnitude = px < 0 ? -px : px;
      product = magnitude * longint'(d.qty);
      pos_after = d.side == SIDE_BUY ? st.pos + q : st.pos - q;

      if (no_state && $test$plusargs("trace"))
        $display(
            "model no state: tag %0d seen %0b hit %0b instr %0d/%0d pre %0d decision %0d",
            d.tag,
            pf.seen,
            pf.hit,
            pf.instr,
            d.instr,
            pf.cycle,
            a - 2
        );
      if (kill_at[a-2]) r.reason = REJ_GLOBAL_KILL;
      else if (s >= NUM_SESSIONS || !cfg[s].enable) r.reason = REJ_SESSION_OFF;
      else if (cfg[s].kill) r.reason = REJ_SESSION_KILL;
      else if (down_at[a-2][s]) r.reason = REJ_SESSION_DOWN;
      else if (!link_up(s, a)) r.reason = REJ_LINK;
      else if (no_state) r.reason = REJ_NO_STATE;
      else if (q == 0 || q > lim.max_qty) r.reason = REJ_QTY;
      else if (px < st.ref_px - longint'(lim.collar) || px > st.ref_px + longint'(lim.collar))
        r.reason = REJ_COLLAR;
      else if (d.side == SIDE_BUY && pos_after > longint'(lim.max_long)) r.reason = REJ_LONG;
      else if (d.side == SIDE_SELL && pos_after < -longint'(lim.max_short)) r.reason = REJ_SHORT;
      else if (notional_exceeds(st.notional, product, lim.max_notional)) r.reason = REJ_NOTIONAL;
      else if (tokens[s] == 0) r.reason = REJ_TOKENS;
      else if (!window_fits(s, a, cfg[s].order_bytes)) r.reason = REJ_WINDOW;
      else if (room[s] == 0) r.reason = REJ_QUEUE;
      else if (log_room == 0) r.reason = REJ_LOG;
      else r.reason = REJ_NONE;

      if (r.reason == REJ_NONE) begin
        r.accept = 1;
        r.mode = cfg[s].mode;
        r.order_id = order_id;
        order_id++;
        st.pos = pos_after;
        st.notional = st.notional + product;
        instr[d.venue][d.instr] = st;
        tokens[s]--;
        pending[s] = pending[s] + cfg[s].order_bytes;
        room[s]--;
        log_room--;
        accepted++;
      end else begin
        rejects_by_reason[r.reason]++;
        rejects_by_session[s]++;
      end
      return r;
    endfunction

    // exact sum against the limit, beyond 64 bits
    function bit notional_exceeds(longint unsigned now, longint unsigned add,
                                  longint unsigned limit_value);
      bit [65:0] sum;
      sum = 66'(now) + 66'(add);
      return sum > 66'(limit_value);
    endfunction

    // after every item of group a
    function void end_group(longint a);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        longint since;
        since = a - last_write[s];
        if (since > 0 && since % (cfg[s].interval + 1) == 0) begin
          tokens[s] = tokens[s] + cfg[s].refill;
          if (tokens[s] > cfg[s].depth) tokens[s] = cfg[s].depth;
        end
      end
    endfunction
  endclass

endpackage
