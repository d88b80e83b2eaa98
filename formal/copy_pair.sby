[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang dzh_ram_sp_free.sv dzh_copy_pair.sv dzh_copy_pair_proof.sv --top dzh_copy_pair_proof
prep -top dzh_copy_pair_proof

[files]
dzh_copy_pair_proof.sv
dzh_ram_sp_free.sv
../rtl/lib/dzh_copy_pair.sv
