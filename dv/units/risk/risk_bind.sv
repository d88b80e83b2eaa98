bind dzh_risk dzh_risk_chk u_risk_chk (
    .clk           (clk),
    .rst           (rst),
    .decisions     (dec.dec),
    .slot_view     (slot_view),
    .order         (risk.order),
    .reject        (hostq.reject),
    .room          (u_check.u_session.room),
    .log_room      (u_check.u_session.log_room),
    .overflow      (bank_overflow),
    .pre           (dec.pre),
    .host_pre_issue(host_pre_issue),
    .host_pre_instr(table_index[INSTR_W-1:0]),
    .commit        (commit),
    .init_done     (venue_init_done),
    .hostres_req   (risk.hostres_req),
    .hostres_rsp   (risk.hostres_rsp),
    .session_cfg   (u_check.u_session.cfg),
    .host_hold     (u_check.u_session.hold),
    .hold_release  (hold_release)
);

bind dzh_risk_bank dzh_risk_bank_chk #(
    .BANK    (BANK),
    .WB_DEPTH(WB_DEPTH)
) u_bank_chk (
    .clk     (clk),
    .rst     (rst),
    .sweep   (sweep),
    .rd_en   (rd_en),
    .commit  (commit),
    .pending (pending),
    .overflow(overflow)
);
