[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D FEC_BUF_PROOF dzh_ram_sp.sv dzh_fec_buf.sv dzh_fec_buf_chk.sv dzh_fec_buf_proof.sv --top dzh_fec_buf_proof
prep -top dzh_fec_buf_proof

[files]
dzh_fec_buf_proof.sv
../rtl/lib/dzh_ram_sp.sv
../rtl/fec/dzh_fec_buf.sv
../rtl/fec/dzh_fec_buf_chk.sv
