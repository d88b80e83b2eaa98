interface dzh_parse_if;
  import dzh_pkg::*;

  dzh_payload_beat_t payload;
  dzh_frame_end_t    frame_end;
  dzh_tcp_rx_t       tcp;
  dzh_frame_beat_t   slow;
  dzh_verdict_t      verdict;
  dzh_link_t         link;
  dzh_settle_t       settle;

  modport src(
      output payload,
      output frame_end,
      output tcp,
      output slow,
      output verdict,
      output link,
      output settle
  );
  modport snk(
      input payload,
      input frame_end,
      input tcp,
      input slow,
      input verdict,
      input link,
      input settle
  );
endinterface
