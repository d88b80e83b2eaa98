[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_risk_pkg.sv dzh_ram_sp_free.sv dzh_risk_bank_free.sv dzh_risk_instr.sv dzh_risk_prefetch_proof.sv --top dzh_risk_prefetch_proof
# prep without its check pass, which takes most of the time on the wide entry registers; sby
# checks the design again before the proof
hierarchy -check -top dzh_risk_prefetch_proof
proc
flatten
splitcells
splitnets
opt_clean
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast

[files]
dzh_risk_prefetch_proof.sv
dzh_ram_sp_free.sv
dzh_risk_bank_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/risk/dzh_risk_pkg.sv
../rtl/risk/dzh_risk_instr.sv
