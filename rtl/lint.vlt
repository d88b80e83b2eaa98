`verilator_config
// package constants serve every unit and both builds, so some are unused in each build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// dzh_ord holds abort_req from a flop in every cycle, so it does not need to see the waiting block
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/dzh_tx_if.sv" -match "*'fcs_waiting'*"
// no unit reads the running time itself, only the frame timestamps taken from it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/dzh_ts_if.sv" -match "*'now'*"
// the read stage takes the whole request and ignores its write data
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/dzh_csr_read.sv" -match "*'req'*"
