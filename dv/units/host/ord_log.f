rtl/pkg/dzh_pkg.sv
rtl/ord/dzh_ord_pkg.sv
rtl/ord/dzh_ord_log.sv
dv/units/host/dzh_ord_log_tb.sv
