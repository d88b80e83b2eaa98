[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_ord_pkg.sv dzh_ram_sp_free.sv dzh_ord_port.sv dzh_ord_seq_proof.sv --top dzh_ord_seq_proof
large: read_slang dzh_pkg.sv dzh_ord_pkg.sv dzh_ram_sp_free.sv dzh_ord_port.sv dzh_ord_seq_proof.sv --top dzh_ord_seq_proof
prep -top dzh_ord_seq_proof
memory_map

[files]
dzh_ord_seq_proof.sv
dzh_ram_sp_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/ord/dzh_ord_pkg.sv
../rtl/ord/dzh_ord_port.sv
