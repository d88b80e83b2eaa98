[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D DZH_BUILD_SMALL dzh_pkg.sv dzh_regs_pkg.sv dzh_csr_if.sv dzh_tbl_if.sv dzh_msg_if.sv dzh_book_if.sv dzh_ram_sp_free.sv dzh_copy_pair.sv dzh_csr_read.sv dzh_book_hash.sv dzh_book_lookup.sv dzh_book_bank.sv dzh_book.sv dzh_book_wb_proof.sv --top dzh_book_wb_proof
prep -top dzh_book_wb_proof

[files]
dzh_book_wb_proof.sv
dzh_ram_sp_free.sv
../rtl/pkg/dzh_pkg.sv
../rtl/pkg/dzh_regs_pkg.sv
../rtl/if/dzh_csr_if.sv
../rtl/if/dzh_tbl_if.sv
../rtl/if/dzh_msg_if.sv
../rtl/if/dzh_book_if.sv
../rtl/lib/dzh_copy_pair.sv
../rtl/lib/dzh_csr_read.sv
../rtl/book/dzh_book_hash.sv
../rtl/book/dzh_book_lookup.sv
../rtl/book/dzh_book_bank.sv
../rtl/book/dzh_book.sv
