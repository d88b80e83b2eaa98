+define+DZH_BUILD_SMALL
+incdir+dv/units/risk
rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_dec_if.sv
rtl/if/dzh_risk_if.sv
rtl/if/dzh_csr_if.sv
rtl/if/dzh_tbl_if.sv
rtl/if/dzh_hostq_if.sv
rtl/lib/dzh_ram_sp.sv
rtl/lib/dzh_csr_read.sv
rtl/lib/dzh_copy_pair.sv
rtl/risk/dzh_risk_pkg.sv
rtl/risk/dzh_risk_bank.sv
rtl/risk/dzh_risk_instr.sv
rtl/risk/dzh_risk_session.sv
rtl/risk/dzh_risk_check.sv
rtl/risk/dzh_risk.sv
rtl/risk/dzh_risk_chk.sv
rtl/risk/dzh_risk_bank_chk.sv
dv/lib/dzh_req_monitor.sv
dv/units/risk/risk_model_pkg.sv
dv/units/risk/risk_bind.sv
dv/units/risk/tb_risk.sv
