interface dzh_ts_if;
  import dzh_pkg::*;

  logic [     TS_W-1:0]           now;
  logic [NUM_PORTS-1:0]           rx_sof;
  logic [NUM_PORTS-1:0][TS_W-1:0] rx_ts;
  logic [NUM_PORTS-1:0]           rx_mark;
  logic [NUM_PORTS-1:0]           tx_sof;
  logic [NUM_PORTS-1:0][TS_W-1:0] tx_ts;

  modport ts(output now, input rx_sof, output rx_ts, output rx_mark, input tx_sof, output tx_ts);
  modport user(input now, input rx_ts, input rx_mark, input tx_ts);
endinterface
