rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/if/dzh_tbl_if.sv
rtl/if/dzh_hostq_if.sv
rtl/if/dzh_ts_if.sv
rtl/lib/dzh_ram_sp.sv
rtl/lib/dzh_ram_1r1w.sv
rtl/host/dzh_host_axil.sv
rtl/host/dzh_host_tbl.sv
rtl/host/dzh_host_txi.sv
rtl/host/dzh_host_log.sv
rtl/host/dzh_host_recq.sv
rtl/host/dzh_host_rej.sv
rtl/host/dzh_host_evt.sv
rtl/host/dzh_host_slow_port.sv
rtl/host/dzh_host_slow.sv
rtl/host/dzh_host.sv
rtl/host/dzh_host_chk.sv
rtl/host/dzh_host_slow_chk.sv
dv/units/host/dzh_axil_master_bfm.sv
dv/units/host/dzh_axis_src_bfm.sv
dv/units/host/dzh_axis_snk_bfm.sv
dv/units/host/dzh_host_bind.sv
+incdir+dv/units/host
dv/units/host/dzh_host_tb.sv
