rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/pkg/dzh_fec_pkg.sv
rtl/if/dzh_tx_if.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/mac_rx/dzh_crc32_xor.sv
rtl/pcs_tx/dzh_pcs_tx_pkg.sv
rtl/pcs_tx/dzh_pcs_tx_rs_pkg.sv
rtl/pcs_tx/dzh_pcs_tx_enc.sv
rtl/pcs_tx/dzh_pcs_tx_gbx.sv
rtl/pcs_tx/dzh_pcs_tx_rs.sv
rtl/pcs_tx/dzh_pcs_tx_fec.sv
rtl/pcs_tx/dzh_pcs_tx.sv
rtl/pcs_tx/dzh_pcs_tx_chk.sv
rtl/pcs_tx/dzh_pcs_tx_gbx_chk.sv
rtl/pcs_tx/dzh_pcs_tx_fec_chk.sv
dv/lib/dzh_crc_model_pkg.sv
dv/lib/dzh_fec_model_pkg.sv
dv/units/pcs_tx/bind_pcs_tx.sv
+incdir+dv/lib
+incdir+dv/units/pcs_tx
dv/lib/dzh_req_monitor.sv
dv/units/pcs_tx/tb_pcs_tx.sv
