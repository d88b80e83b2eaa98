[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_ram_1r1w.sv dzh_host_recq.sv dzh_host_evt.sv dzh_host_rej.sv dzh_host_writers_proof.sv --top dzh_host_writers_proof
large: read_slang dzh_pkg.sv dzh_ram_1r1w.sv dzh_host_recq.sv dzh_host_evt.sv dzh_host_rej.sv dzh_host_writers_proof.sv --top dzh_host_writers_proof
prep -top dzh_host_writers_proof

[files]
dzh_host_writers_proof.sv
../rtl/pkg/dzh_pkg.sv
../rtl/lib/dzh_ram_1r1w.sv
../rtl/host/dzh_host_recq.sv
../rtl/host/dzh_host_evt.sv
../rtl/host/dzh_host_rej.sv
