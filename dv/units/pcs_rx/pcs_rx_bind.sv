bind dzh_pcs_rx dzh_pcs_rx_chk u_chk (
    .*,
    .write_bin(u_fifo.write_bin),
    .read_bin (u_fifo.read_bin)
);
