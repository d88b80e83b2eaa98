[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_risk_pkg.sv dzh_ram_sp_free.sv dzh_risk_bank_free.sv dzh_risk_instr.sv dzh_risk_prefetch_proof.sv --top dzh_risk_prefetch_proof
hierarchy -top dzh_risk_prefetch_proof
proc
flatten
splitcells
splitnets
opt_clean
prep -top dzh_risk_prefetch_proof

[files]
dzh_risk_prefetch_proof.sv
dzh_ram_sp_free.sv
dzh_risk_bank_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/risk/dzh_risk_pkg.sv
../rtl/risk/dzh_risk_instr.sv
