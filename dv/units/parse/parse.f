rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_frame_if.sv
rtl/if/dzh_parse_if.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/if/dzh_tbl_if.sv
rtl/parse/dzh_parse_pkg.sv
rtl/parse/dzh_parse_fields.sv
rtl/parse/dzh_parse_filter.sv
rtl/parse/dzh_parse.sv
rtl/parse/dzh_parse_chk.sv
dv/units/parse/bind_parse.sv
+incdir+dv/lib
dv/lib/dzh_req_monitor.sv
dv/units/parse/tb_parse.sv
