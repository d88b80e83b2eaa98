bind dzh_book dzh_book_chk #(
    .BANKS(BANKS),
    .WB_ENTRIES(WB_ENTRIES),
    .COUNT_W(WB_COUNT_W)
) u_book_chk (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .key_slot      (key_slot),
    .key_now       (key_now),
    .key_tag       (key_tag),
    .result_valid  (result_valid),
    .result_tag    (result_tag),
    .result_hit    (result_hit),
    .state_valid   (state_valid),
    .state_tag     (state_tag),
    .pending_valid (pending_valid),
    .direct_update (direct_update),
    .pending_fire  (pending_fire),
    .bank_push     (bank_push),
    .bank_occupancy(bank_occupancy),
    .known_bank    (known_bank),
    .unknown_bank  (unknown_bank),
    .stall         (stall)
);
