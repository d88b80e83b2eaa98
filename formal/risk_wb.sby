[tasks]
small
prove
bmc

[options]
small: mode prove
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 16

[engines]
small: abc pdr
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
small: read_slang -D DZH_BUILD_SMALL -G TOKENS=4 -G WB_DEPTH=4 -G KEPT_W=5 dzh_pkg.sv dzh_risk_pkg.sv dzh_ram_sp_free.sv dzh_copy_pair.sv dzh_risk_bank.sv dzh_risk_wb_proof.sv --top dzh_risk_wb_proof
prove: read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_risk_pkg.sv dzh_ram_sp_free.sv dzh_copy_pair.sv dzh_risk_bank.sv dzh_risk_wb_proof.sv --top dzh_risk_wb_proof
bmc: read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_risk_pkg.sv dzh_ram_sp_free.sv dzh_copy_pair.sv dzh_risk_bank.sv dzh_risk_wb_proof.sv --top dzh_risk_wb_proof
prep -top dzh_risk_wb_proof

[files]
dzh_risk_wb_proof.sv
dzh_ram_sp_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/risk/dzh_risk_pkg.sv
../rtl/lib/dzh_copy_pair.sv
../rtl/risk/dzh_risk_bank.sv
