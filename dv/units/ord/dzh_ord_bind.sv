module dzh_ord_bind;
  bind dzh_ord_port dzh_ord_chk u_chk (
      .clk           (clk),
      .rst           (rst),
      .tx_beat       (tx_beat),
      .tx_ready      (tx_ready),
      .tx_end_commit (tx_end_commit),
      .tx_abort_req  (tx_abort_req),
      .count_frame   (count_frame),
      .alloc_valid   (alloc_valid),
      .pop_valid     (pop_valid),
      .bypass_valid  (bypass_valid),
      .hold_overflow (hold_overflow),
      .start_alloc   (alloc_valid),
      .start_seq     (start_value[F_SEQ]),
      .start_bytes   (tx_start.bytes),
      .alloc_seq     (alloc_seq),
      .return_valid  (return_valid),
      .return_seq    (return_seq),
      .tx_end_aborted(tx_end_aborted)
  );

  bind dzh_ord_txi dzh_ord_txi_chk u_txi_chk (
      .clk         (clk),
      .rst         (rst),
      .head_start  (head_start),
      .head_buf    (head_buf),
      .head_desc   (head_desc),
      .release_en  (release_en),
      .release_buf (release_buf),
      .hostres_req (hostres_req),
      .hostres_rsp (hostres_rsp),
      .event_push  (ev_refused),
      .event_reason(refused_event.reason),
      .refuse      (refuse),
      .port_refuse (port_refuse)
  );
endmodule
