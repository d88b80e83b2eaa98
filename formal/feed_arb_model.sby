[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang dzh_pkg.sv dzh_feed_pkg.sv dzh_feed_arb.sv dzh_feed_arb_model_proof.sv --top dzh_feed_arb_model_proof
prep -top dzh_feed_arb_model_proof

[files]
dzh_feed_arb_model_proof.sv
../rtl/pkg/dzh_pkg.sv
../rtl/feed/dzh_feed_pkg.sv
../rtl/feed/dzh_feed_arb.sv
