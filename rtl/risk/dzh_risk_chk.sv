module dzh_risk_chk
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst,
    input dzh_decision_t    [   MSG_SLOTS-1:0]      decisions     [NUM_VENUES],
    input risk_view_t                               slot_view     [NUM_VENUES][MSG_SLOTS],
    input dzh_order_t       [  RISK_LANES-1:0]      order,
    input dzh_reject_t                              reject        [RISK_LANES],
    input logic             [NUM_SESSIONS-1:0][2:0] room,
    input logic             [       LOG_W-1:0]      log_room,
    input logic                                     overflow      [NUM_VENUES],
    input dzh_prefetch_t                            pre           [NUM_VENUES],
    input logic                                     host_pre_issue[NUM_VENUES],
    input logic             [     INSTR_W-1:0]      host_pre_instr,
    input risk_commit_bus_t                         commit        [NUM_VENUES],
    input logic                                     init_done     [NUM_VENUES],
    input dzh_hostres_req_t                         hostres_req,
    input dzh_hostres_rsp_t                         hostres_rsp,
    input risk_sess_cfg_t   [NUM_SESSIONS-1:0]      session_cfg,
    input logic             [NUM_SESSIONS-1:0]      host_hold,
    input logic             [NUM_SESSIONS-1:0]      hold_release
);

  dzh_decision_t [RISK_LANES-1:0] lane_now;
  dzh_decision_t [RISK_LANES-1:0] lane_q1;
  dzh_decision_t [RISK_LANES-1:0] lane_q2;
  logic [RISK_LANES-1:0] decided;
  logic [RISK_LANES-1:0] accepted;
  logic [31:0] expected_id;
  logic [RISK_LANES-1:0][31:0] lane_id;

  // decisions two cycles back
  always_ff @(posedge clk) begin
    lane_q1 <= lane_now;
    lane_q2 <= lane_q1;
  end

  for (genvar l = 0; l < RISK_LANES; l++) begin : g_lane
    assign lane_now[l] = decisions[l/MSG_SLOTS][l%MSG_SLOTS];
    assign decided[l]  = lane_now[l].valid;
    assign accepted[l] = order[l].valid;

    a_result :
    assert property (@(posedge clk) disable iff (rst)
        ##2 (order[l].valid || reject[l].valid) == $past(
        decided[l], 2
    ));
    a_one_result :
    assert property (@(posedge clk) disable iff (rst) !(order[l].valid && reject[l].valid));
    a_same_decision :
    assert property (@(posedge clk) disable iff (rst)
        order[l].valid |-> order[l].dec == lane_q2[l]);
    a_rejected_decision :
    assert property (@(posedge clk) disable iff (rst)
        reject[l].valid |-> reject[l].dec == lane_q2[l] && reject[l].reason != REJ_NONE);
    a_lane_order :
    assert property (@(posedge clk) disable iff (rst)
        order[l].valid |-> order[l].order_id == lane_id[l]);
  end

  // order ids follow the lanes in trigger order
  always_comb begin
    logic [31:0] id;
    id = expected_id;
    for (int l = 0; l < RISK_LANES; l++) begin
      lane_id[l] = id;
      if (accepted[l]) id = id + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expected_id <= '0;
    end else begin
      expected_id <= expected_id + 32'($countones(accepted));
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    a_room :
    assert property (@(posedge clk) disable iff (rst) room[s] <= 3'(QUEUE_DEPTH));
  end

  a_log_room :
  assert property (@(posedge clk) disable iff (rst) log_room <= LOG_W'(LOG_ORDERS));

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    a_write_buffer :
    assert property (@(posedge clk) disable iff (rst) !overflow[v]);
  end

  // Bank load as in the risk_wb proofs. Every prefetch counts as a read of its bank, misses
  // included, so the bucket is never fuller than the one the bank sees.
  localparam int BANK_TOKENS = 8;
  localparam int BANK_TOKEN_W = 5;

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_load
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [BANK_TOKEN_W-1:0] tokens;
      logic [BANK_TOKEN_W-1:0] cost;
      logic [BANK_TOKEN_W-1:0] refilled;
      logic                    committed;

      always_comb begin
        cost = '0;
        committed = 1'b0;
        if (init_done[v]) begin
          if (pre[v].valid) begin
            cost = BANK_TOKEN_W'(int'(pre[v].instr[1:0]) == b);
          end else if (host_pre_issue[v]) begin
            cost = BANK_TOKEN_W'(int'(host_pre_instr[1:0]) == b);
          end
        end
        for (int c = 0; c < COMMITS; c++) begin
          if (commit[v][c].valid && int'(commit[v][c].instr[1:0]) == b) begin
            cost = cost + 2;
            committed = 1'b1;
          end
        end
        refilled = tokens - cost + 2;
        if (cost > tokens || refilled > BANK_TOKEN_W'(BANK_TOKENS)) begin
          refilled = BANK_TOKEN_W'(BANK_TOKENS);
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          tokens <= BANK_TOKEN_W'(BANK_TOKENS);
        end else begin
          tokens <= refilled;
        end
      end

      a_bank_load :
      assert property (@(posedge clk) disable iff (rst) cost <= tokens);
      a_no_commit_in_sweep :
      assert property (@(posedge clk) disable iff (rst) !init_done[v] |-> !committed);
    end
  end

  // Prefetch contract. A decision that keeps the prefetch rules of the decision interface
  // finds its entry ready, so REJ_NO_STATE is never chosen. Only a test that breaks those rules
  // on purpose turns both checks off, with +prefetch_contract_off, because every risk test
  // shares one build.
  bit prefetch_kept;

  initial prefetch_kept = !$test$plusargs("prefetch_contract_off");

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_prefetch
    for (genvar s = 0; s < MSG_SLOTS; s++) begin : g_slot
      a_decision_state :
      assert property (@(posedge clk) disable iff (rst || !prefetch_kept)
          decisions[v][s].valid |-> slot_view[v][s].ok);
    end
  end

  for (genvar l = 0; l < RISK_LANES; l++) begin : g_no_state
    a_no_state :
    assert property (@(posedge clk) disable iff (rst || !prefetch_kept)
        reject[l].valid |-> reject[l].reason != REJ_NO_STATE);
  end

  // session hold after a host frame refusal
  logic                              hold_seen;
  logic           [   SESSION_W-1:0] res_session;
  logic           [      PORT_W-1:0] res_port;
  dzh_reject_e    [NUM_SESSIONS-1:0] held_reason;
  logic           [NUM_SESSIONS-1:0] hold_q;
  risk_sess_cfg_t [NUM_SESSIONS-1:0] cfg_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_seen <= 1'b0;
    end else begin
      hold_seen <= 1'b1;
    end
    hold_q <= host_hold;
    cfg_q  <= session_cfg;
    if (hostres_req.valid) begin
      res_session <= hostres_req.session;
      res_port    <= hostres_req.port;
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_hold
    logic answered;
    logic port_wrong;

    assign answered   = hostres_rsp.valid && int'(res_session) == s;
    assign port_wrong = 32'(res_port) != NUM_FEED_PORTS + 32'(cfg_q[s].port);

    always_ff @(posedge clk) begin
      if (answered && !hostres_rsp.granted && !hold_q[s]) begin
        held_reason[s] <= hostres_rsp.reason;
      end
    end

    a_refusal_holds :
    assert property (@(posedge clk) disable iff (rst)
        answered && !hostres_rsp.granted |-> host_hold[s]);
    a_hold_set_by_refusal :
    assert property (@(posedge clk) disable iff (rst)
        hold_seen && host_hold[s] && !hold_q[s] |-> answered && !hostres_rsp.granted);
    a_hold_cleared_by_release :
    assert property (@(posedge clk) disable iff (rst)
        hold_seen && !host_hold[s] && hold_q[s] |-> $past(
        hold_release[s]
    ));
    a_held_refused :
    assert property (@(posedge clk) disable iff (rst)
        hold_seen && answered && hold_q[s] |->
        !hostres_rsp.granted && hostres_rsp.reason == held_reason[s]);
    a_wrong_port_first :
    assert property (@(posedge clk) disable iff (rst)
        hold_seen && answered && !hold_q[s] |->
        port_wrong == (!hostres_rsp.granted && hostres_rsp.reason == REJ_WRONG_PORT));
  end

  a_granted_no_reason :
  assert property (@(posedge clk) disable iff (rst)
      hostres_rsp.valid |-> hostres_rsp.granted == (hostres_rsp.reason == REJ_NONE));
  a_answer_port :
  assert property (@(posedge clk) disable iff (rst)
      hostres_rsp.valid |-> hostres_rsp.port == res_port);

endmodule
