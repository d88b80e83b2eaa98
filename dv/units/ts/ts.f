rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/if/dzh_ts_if.sv
rtl/ts/dzh_ts.sv
dv/lib/dzh_req_monitor.sv
dv/units/ts/dzh_ts_tb.sv
