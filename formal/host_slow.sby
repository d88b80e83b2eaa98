[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang dzh_pkg.sv dzh_ram_sp_free.sv dzh_ram_1r1w.sv dzh_host_slow_port.sv dzh_host_slow_proof.sv --top dzh_host_slow_proof
prep -top dzh_host_slow_proof
memory_map
opt_clean

[files]
dzh_host_slow_proof.sv
dzh_ram_sp_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/lib/dzh_ram_1r1w.sv
../rtl/host/dzh_host_slow_port.sv
