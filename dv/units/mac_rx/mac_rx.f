rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_line_if.sv
rtl/if/dzh_frame_if.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/mac_rx/dzh_crc32_xor.sv
rtl/mac_rx/dzh_mac_rx.sv
rtl/mac_rx/dzh_mac_rx_chk.sv
dv/lib/dzh_crc_model_pkg.sv
dv/units/mac_rx/bind_mac_rx.sv
+incdir+dv/lib
dv/lib/dzh_req_monitor.sv
dv/units/mac_rx/tb_mac_rx.sv
