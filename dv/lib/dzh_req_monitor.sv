module dzh_req_monitor #(
    parameter string NAME = "csr"
) (
    input logic clk,
    input logic rst,
    input logic valid
);

  realtime     issue_times[$];
  int unsigned issued = 0;
  int unsigned seen = 0;
  int unsigned mismatches = 0;

  function automatic void issue();
    issue_times.push_back($realtime);
    issued++;
  endfunction

  // A request issued before an edge is due at it, and the target takes it there only with valid
  // high and rst low. A lost, doubled or overlong request, or one issued in reset, shows here.
  always @(posedge clk) begin
    int unsigned due;
    bit          taken;
    due = 0;
    while (issue_times.size() != 0 && issue_times[0] < $realtime) begin
      void'(issue_times.pop_front());
      due++;
    end
    taken = !rst && valid === 1'b1;
    if (taken) seen++;
    if (due != 32'(taken)) begin
      mismatches++;
      $error("%s bus: %0d requests due at this edge, %0d taken (%0d issued, %0d taken in all)",
             NAME, due, taken, issued, seen);
    end
  end

  // differences so far, for the end of a test
  function automatic int unsigned differences();
    $display("%s requests issued %0d, taken by the target %0d", NAME, issued, seen);
    if (issued != seen) $error("%s bus: %0d requests issued, %0d taken", NAME, issued, seen);
    return mismatches + 32'(issued != seen);
  endfunction

endmodule
