rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/pkg/dzh_fec_pkg.sv
rtl/fec/dzh_fec_dec_bm.sv
rtl/fec/dzh_fec_dec_chien.sv
rtl/fec/dzh_fec_dec_value.sv
rtl/fec/dzh_fec_dec.sv
rtl/if/dzh_line_if.sv
rtl/if/dzh_frame_if.sv
rtl/if/dzh_parse_if.sv
rtl/if/dzh_rxinfo_if.sv
rtl/if/dzh_msg_if.sv
rtl/if/dzh_book_if.sv
rtl/if/dzh_dec_if.sv
rtl/if/dzh_risk_if.sv
rtl/if/dzh_tx_if.sv
rtl/if/dzh_csr_if.sv
rtl/if/dzh_tbl_if.sv
rtl/if/dzh_hostq_if.sv
rtl/if/dzh_ts_if.sv
rtl/lib/dzh_sync_bits.sv
rtl/lib/dzh_sync_pulse.sv
rtl/lib/dzh_ram_sp.sv
rtl/lib/dzh_copy_pair.sv
rtl/lib/dzh_ram_1r1w.sv
rtl/lib/dzh_csr_read.sv
rtl/pcs_rx/dzh_pcs_rx_pkg.sv
rtl/pcs_rx/dzh_pcs_rx_gearbox.sv
rtl/pcs_rx/dzh_pcs_rx_lock.sv
rtl/pcs_rx/dzh_pcs_rx_ber.sv
rtl/pcs_rx/dzh_pcs_rx_fault.sv
rtl/pcs_rx/dzh_pcs_rx_decode.sv
rtl/pcs_rx/dzh_pcs_rx_fifo.sv
rtl/pcs_rx/dzh_pcs_rx_read.sv
rtl/pcs_rx/dzh_pcs_rx_regs.sv
rtl/fec/dzh_fec_rx_lanes.sv
rtl/fec/dzh_fec_rx_syndrome.sv
rtl/fec/dzh_fec_rx.sv
rtl/pcs_rx/dzh_pcs_rx.sv
rtl/mac_rx/dzh_crc32_xor.sv
rtl/mac_rx/dzh_mac_rx.sv
rtl/parse/dzh_parse_pkg.sv
rtl/parse/dzh_parse_fields.sv
rtl/parse/dzh_parse_filter.sv
rtl/parse/dzh_parse.sv
rtl/feed/dzh_feed_pkg.sv
rtl/feed/dzh_feed_settle.sv
rtl/feed/dzh_feed_line.sv
rtl/feed/dzh_feed_tbl.sv
rtl/feed/dzh_feed_arb.sv
rtl/feed/dzh_feed_intake.sv
rtl/feed/dzh_feed_walk.sv
rtl/feed/dzh_feed_extract.sv
rtl/feed/dzh_feed_event_queue.sv
rtl/feed/dzh_feed.sv
rtl/book/dzh_book_hash.sv
rtl/book/dzh_book_lookup.sv
rtl/book/dzh_book_bank.sv
rtl/book/dzh_book.sv
rtl/trig/dzh_trig_pkg.sv
rtl/trig/dzh_trig_eval.sv
rtl/trig/dzh_trig.sv
rtl/risk/dzh_risk_pkg.sv
rtl/risk/dzh_risk_bank.sv
rtl/risk/dzh_risk_instr.sv
rtl/risk/dzh_risk_session.sv
rtl/risk/dzh_risk_check.sv
rtl/risk/dzh_risk.sv
rtl/ord/dzh_ord_pkg.sv
rtl/ord/dzh_ord_queue.sv
rtl/ord/dzh_ord_verdict.sv
rtl/ord/dzh_ord_sess.sv
rtl/ord/dzh_ord_tmpl.sv
rtl/ord/dzh_ord_txi.sv
rtl/ord/dzh_ord_host_store.sv
rtl/ord/dzh_ord_port.sv
rtl/ord/dzh_ord_log.sv
rtl/ord/dzh_ord.sv
rtl/pcs_tx/dzh_pcs_tx_pkg.sv
rtl/pcs_tx/dzh_pcs_tx_rs_pkg.sv
rtl/pcs_tx/dzh_pcs_tx_enc.sv
rtl/pcs_tx/dzh_pcs_tx_gbx.sv
rtl/pcs_tx/dzh_pcs_tx_rs.sv
rtl/pcs_tx/dzh_pcs_tx_fec.sv
rtl/pcs_tx/dzh_pcs_tx.sv
rtl/host/dzh_host_axil.sv
rtl/host/dzh_host_tbl.sv
rtl/host/dzh_host_txi.sv
rtl/host/dzh_host_log.sv
rtl/host/dzh_host_recq.sv
rtl/host/dzh_host_rej.sv
rtl/host/dzh_host_evt.sv
rtl/host/dzh_host_slow_port.sv
rtl/host/dzh_host_slow.sv
rtl/host/dzh_host.sv
rtl/ts/dzh_ts.sv
rtl/top/dzh_t2t.sv
