bind dzh_feed_line dzh_feed_line_chk u_settle_chk (
    .clk         (clk),
    .rst         (rst),
    .verdict     (verdict),
    .head        (head),
    .settle      (settle),
    .in_packet   (in_rec.packet),
    .accept_new  (accept_new),
    .slot_take   (slot_take),
    .slot_full   (u_settle.slot_full),
    .slot_valid  (u_settle.slot_valid),
    .slot_settled(u_settle.slot_settled),
    .slot_port   (u_settle.slot_port),
    .slot_frame  (u_settle.slot_frame)
);
