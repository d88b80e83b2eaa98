module dzh_axis_src_bfm #(
    parameter int    DW   = 64,
    parameter string NAME = "axis"
) (
    input  logic            clk,
    output logic            tvalid,
    input  logic            tready,
    output logic [  DW-1:0] tdata,
    output logic [DW/8-1:0] tkeep,
    output logic            tlast
);

  // percent of cycles in which a waiting beat is offered
  int unsigned valid_pct = 70;

  // beats offered by send() against handshakes at the rising edge
  longint      beats_issued = 0;
  longint      beats_accepted = 0;
  longint      beats_abandoned = 0;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
  end

  always @(posedge clk) if (tvalid === 1'b1 && tready === 1'b1) beats_accepted++;

  // Every drive is blocking at a falling edge, so a call made at any other time waits for one.
  task automatic send(input logic [DW-1:0] data, input logic [DW/8-1:0] keep, input logic last);
    if (clk !== 1'b0) @(negedge clk);
    while ($urandom_range(99) >= valid_pct) @(negedge clk);
    tvalid = 1'b1;
    tdata  = data;
    tkeep  = keep;
    tlast  = last;
    beats_issued++;
    while (!tready) @(negedge clk);
    @(negedge clk);
    tvalid = 1'b0;
    tdata  = DW'({$urandom, $urandom});
    tkeep  = (DW / 8)'($urandom);
    tlast  = 1'(($urandom));
  endtask

  // A reset drops tvalid under a beat still offered, which is then never taken.
  function automatic void restart();
    tvalid = 1'b0;
    if (beats_issued > beats_accepted + 1)
      $error("%s stream: %0d beats issued, %0d accepted at a reset", NAME, beats_issued,
             beats_accepted);
    if (beats_issued > beats_accepted) begin
      beats_abandoned += beats_issued - beats_accepted;
      beats_issued = beats_accepted;
    end
  endfunction

  function automatic int unsigned differences();
    $display("%s beats issued %0d, accepted %0d, abandoned at a reset %0d", NAME, beats_issued,
             beats_accepted, beats_abandoned);
    if (beats_issued != beats_accepted)
      $error("%s stream: %0d beats issued, %0d accepted", NAME, beats_issued, beats_accepted);
    return 32'(beats_issued != beats_accepted);
  endfunction

endmodule
