bind dzh_feed dzh_feed_intake_chk u_intake_chk (
    .clk        (clk),
    .rst        (rst),
    .held       (u_intake.held),
    .taking     (u_intake.taking),
    .pop        (pop),
    .entry_valid(entry_valid),
    .resume     (u_walk.resume),
    .go         (u_walk.go),
    .starting   (u_walk.starting)
);
