[tasks]
bmc

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang dzh_pkg.sv dzh_feed_pkg.sv dzh_feed_arb.sv dzh_feed_intake.sv dzh_feed_walk.sv dzh_feed_arb_proof.sv --top dzh_feed_arb_proof
prep -top dzh_feed_arb_proof

[files]
dzh_feed_arb_proof.sv
../rtl/pkg/dzh_pkg.sv
../rtl/feed/dzh_feed_pkg.sv
../rtl/feed/dzh_feed_arb.sv
../rtl/feed/dzh_feed_intake.sv
../rtl/feed/dzh_feed_walk.sv
