rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_parse_if.sv
rtl/if/dzh_msg_if.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/if/dzh_tbl_if.sv
rtl/if/dzh_hostq_if.sv
rtl/if/dzh_ts_if.sv
rtl/lib/dzh_ram_sp.sv
rtl/feed/dzh_feed_pkg.sv
rtl/feed/dzh_feed_settle.sv
rtl/feed/dzh_feed_line.sv
rtl/feed/dzh_feed_tbl.sv
rtl/feed/dzh_feed_arb.sv
rtl/feed/dzh_feed_intake.sv
rtl/feed/dzh_feed_walk.sv
rtl/feed/dzh_feed_extract.sv
rtl/feed/dzh_feed_event_queue.sv
rtl/feed/dzh_feed.sv
rtl/feed/dzh_feed_chk.sv
rtl/feed/dzh_feed_intake_chk.sv
rtl/feed/dzh_feed_line_chk.sv
dv/lib/dzh_req_monitor.sv
dv/units/feed/dzh_feed_bind.sv
dv/units/feed/dzh_feed_walk_bind.sv
dv/units/feed/dzh_feed_line_bind.sv
+incdir+dv/units/feed
dv/units/feed/tb_feed.sv
dv/units/feed/tb_feed_walk.sv
