rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
rtl/if/dzh_msg_if.sv
rtl/if/dzh_book_if.sv
rtl/if/dzh_dec_if.sv
rtl/if/dzh_csr_if.sv
rtl/lib/dzh_csr_read.sv
rtl/if/dzh_tbl_if.sv
rtl/lib/dzh_ram_sp.sv
rtl/lib/dzh_copy_pair.sv
rtl/book/dzh_book_hash.sv
rtl/book/dzh_book_lookup.sv
rtl/book/dzh_book_bank.sv
rtl/book/dzh_book.sv
rtl/trig/dzh_trig_pkg.sv
rtl/trig/dzh_trig_eval.sv
rtl/trig/dzh_trig.sv
rtl/book/dzh_book_chk.sv
rtl/trig/dzh_trig_chk.sv
dv/lib/dzh_req_monitor.sv
dv/units/book/dzh_book_bind.sv
dv/units/trig/dzh_trig_bind.sv
dv/units/book/dzh_book_trig_tb.sv
