bind dzh_feed dzh_feed_chk #(
    .VENUE(VENUE)
) u_chk (
    .clk(clk),
    .rst(rst),
    .msg(msg.msg),
    .gap_event(u_walk.gap_next),
    .malformed_event(u_walk.malformed_next),
    .expected_load(expected_load),
    .expected_value(expected_value),
    .flush_collision((u_line_a.flush_pending && (u_line_a.row_complete || u_line_a.row_final)) ||
                     (u_line_b.flush_pending && (u_line_b.row_complete || u_line_b.row_final))),
    .verdict_lost   (u_walk.owe_new && u_walk.owed_full[u_walk.owed_line]),
    .payload_overlap({u_line_b.start_new && u_line_b.in_active, u_line_a.start_new && u_line_a.in_active}),
    .record_starved ({u_line_b.record_count > 1 && !u_line_b.have_head,
                      u_line_a.record_count > 1 && !u_line_a.have_head}),
    .settle         (settle_line),
    .owed_valid     (u_walk.owed_valid),
    .owed_waiting   (u_walk.owed_waiting),
    .owed_frame     (u_walk.owed_frame)
);
