interface dzh_hostq_if;
  import dzh_pkg::*;

  // order log, ord to host; space is reserved by risk at acceptance
  dzh_axis_t       log_beat;
  logic            log_credit;

  // reject records, risk to host, kept only while the queue has room
  dzh_reject_t     reject     [  RISK_LANES];

  // feed events, one source per venue and one for ord
  dzh_feed_event_t event_in   [NUM_VENUES+1];

  // slow path, parse to host
  dzh_frame_beat_t slow       [   NUM_PORTS];
  dzh_verdict_t    verdict    [   NUM_PORTS];
  dzh_settle_t     settle     [   NUM_PORTS];

  // TX injection, host to ord host frame buffers
  dzh_axis_t       txi_beat;
  logic            txi_ready;

  modport host(
      input log_beat,
      output log_credit,
      input reject,
      input event_in,
      input slow,
      input verdict,
      input settle,
      output txi_beat,
      input txi_ready
  );
  modport ord(output log_beat, output txi_ready, input txi_beat, output event_in);
  modport risk(output reject, input log_credit);
  modport feed(output event_in);
endinterface
