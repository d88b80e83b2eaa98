interface dzh_frame_if;
  import dzh_pkg::*;

  dzh_frame_beat_t beat;
  dzh_verdict_t    verdict;
  dzh_link_t       link;
  dzh_settle_t     settle;
  dzh_cw_pos_t     cw;

  modport src(output beat, output verdict, output link, output settle, output cw);
  modport snk(input beat, input verdict, input link, input settle, input cw);
endinterface
