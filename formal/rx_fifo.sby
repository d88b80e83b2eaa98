[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 40
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang dzh_pkg.sv dzh_pcs_rx_pkg.sv dzh_pcs_rx_fifo.sv dzh_pcs_rx_read.sv dzh_sync_bits.sv dzh_rx_fifo_proof.sv --top dzh_rx_fifo_proof
bmc: read_slang -D RX_FIFO_PROPERTIES_ONLY dzh_pkg.sv dzh_pcs_rx_pkg.sv dzh_pcs_rx_fifo.sv dzh_pcs_rx_read.sv dzh_sync_bits.sv dzh_rx_fifo_proof.sv --top dzh_rx_fifo_proof
prep -top dzh_rx_fifo_proof
# read_slang drops the gclk attribute, so the harness flops are made global clock flops here
formalff -clk2ff w:global_clock %co:+[CLK] t:* %i

[files]
dzh_rx_fifo_proof.sv
../rtl/pkg/dzh_pkg.sv
../rtl/pcs_rx/dzh_pcs_rx_pkg.sv
../rtl/pcs_rx/dzh_pcs_rx_fifo.sv
../rtl/pcs_rx/dzh_pcs_rx_read.sv
../rtl/lib/dzh_sync_bits.sv
