module dzh_feed_intake_chk (
    input logic       clk,
    input logic       rst,
    input logic [1:0] held,
    input logic       taking,
    input logic       pop,
    input logic       entry_valid,
    input logic       resume,
    input logic       go,
    input logic       starting
);

  // two-entry queue
  assert property (@(posedge clk) disable iff (rst) held <= 2'd2);
  assert property (@(posedge clk) disable iff (rst) taking |-> held != 2'd2);
  assert property (@(posedge clk) disable iff (rst) pop |-> entry_valid);
  assert property (@(posedge clk) disable iff (rst) entry_valid == (held != '0));

  // a start held back for the rest of its beat goes in the next walk cycle
  assert property (@(posedge clk) disable iff (rst) (resume && go) |-> starting);

endmodule
