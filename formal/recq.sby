[tasks]
rej
evt
evt_small

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
rej: read_slang dzh_pkg.sv dzh_ram_1r1w.sv dzh_host_recq.sv dzh_recq_proof.sv --top dzh_recq_proof -G WRITERS=4 -G BEATS=4 -G DEPTH=16
evt: read_slang dzh_pkg.sv dzh_ram_1r1w.sv dzh_host_recq.sv dzh_recq_proof.sv --top dzh_recq_proof -G WRITERS=3 -G BEATS=2 -G DEPTH=16
evt_small: read_slang dzh_pkg.sv dzh_ram_1r1w.sv dzh_host_recq.sv dzh_recq_proof.sv --top dzh_recq_proof -G WRITERS=2 -G BEATS=2 -G DEPTH=16
prep -top dzh_recq_proof

[files]
dzh_recq_proof.sv
../rtl/pkg/dzh_pkg.sv
../rtl/lib/dzh_ram_1r1w.sv
../rtl/host/dzh_host_recq.sv
