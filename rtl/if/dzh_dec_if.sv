interface dzh_dec_if;
  import dzh_pkg::*;

  // per venue, slot 0 the older message
  dzh_prefetch_t                                 pre [NUM_VENUES];
  dzh_decision_t [MSG_SLOTS-1:0]                 dec [NUM_VENUES];

  // the fan-out fields of dec again, each copy equal to them
  dzh_dec_copy_t [MSG_SLOTS-1:0][DEC_COPIES-1:0] copy[NUM_VENUES];

  modport src(output pre, output dec, output copy);
  modport snk(input pre, input dec, input copy);
endinterface
