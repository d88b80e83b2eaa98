bind dzh_feed_line dzh_feed_line_chk u_settle_chk (
    .clk         (clk),
    .rst         (rst),
    .verdict     (verdict),
    .head        (head),
    .settle      (settle),
    .in_packet   (in_rec.packet),
    .accept_new  (accept_new),
    .slot_take   (slot_take),
    .slot_full   (slot_full),
    .slot_valid  (slot_valid),
    .slot_settled(slot_settled),
    .slot_port   (slot_port),
    .slot_frame  (slot_frame)
);
