interface dzh_rxinfo_if;
  import dzh_pkg::*;

  dzh_verdict_t               verdict  [NUM_PORTS];
  dzh_frame_end_t             frame_end[NUM_PORTS];
  dzh_tcp_rx_t                tcp      [NUM_PORTS];
  dzh_link_t                  link     [NUM_PORTS];
  logic           [OFS_W-1:0] rx_bytes [NUM_PORTS];
  dzh_settle_t                settle   [NUM_PORTS];
  dzh_cw_pos_t                cw       [NUM_PORTS];

  modport src(
      output verdict,
      output frame_end,
      output tcp,
      output link,
      output rx_bytes,
      output settle,
      output cw
  );
  modport snk(
      input verdict,
      input frame_end,
      input tcp,
      input link,
      input rx_bytes,
      input settle,
      input cw
  );
endinterface
