-f rtl/dzh_t2t_small.f
rtl/ord/dzh_ord_chk.sv
rtl/ord/dzh_ord_txi_chk.sv
dv/lib/dzh_req_monitor.sv
dv/units/ord/dzh_ord_bind.sv
dv/units/ord/dzh_ord_tb.sv
