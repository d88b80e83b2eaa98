module dzh_ord_queue
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    input  logic         [    RISK_LANES-1:0] push,
    input  queue_entry_t [    RISK_LANES-1:0] push_entry,
    input  logic                              pop,
    input  dzh_verdict_t [NUM_FEED_PORTS-1:0] verdict,
    input  dzh_settle_t  [NUM_FEED_PORTS-1:0] settle,
    output logic                              head_valid,
    output queue_entry_t                      head,
    output logic                              empty,
    output logic                              overflow
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  queue_entry_t             entries   [QUEUE_DEPTH];
  logic         [PTR_W-1:0] read_ptr;
  logic         [PTR_W-1:0] write_ptr;
  logic         [  PTR_W:0] count;
  logic         [  PTR_W:0] pushes;
  logic         [PTR_W-1:0] slot      [ RISK_LANES];

  // slot of each pushing lane
  always_comb begin
    pushes = '0;
    for (int lane = 0; lane < RISK_LANES; lane++) begin
      slot[lane] = write_ptr + PTR_W'(pushes);
      pushes += (PTR_W + 1)'(push[lane]);
    end
  end

  // waiting orders take the verdict of their trigger frame when it is broadcast or settled
  always_ff @(posedge clk) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      entries[e].entry.vstate <= vstate_next(entries[e].entry.vstate, entries[e].entry.trig_port,
                                             entries[e].entry.trig_frame, verdict, settle);
    end
    for (int lane = 0; lane < RISK_LANES; lane++) begin
      if (push[lane]) begin
        entries[slot[lane]] <= push_entry[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(pushes);
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      count <= count + pushes - (PTR_W + 1)'(pop);
    end
  end

  assign head_valid = count != '0;
  assign head = entries[read_ptr];
  assign empty = count == '0;
  assign overflow = (32'(count) + 32'(pushes) - 32'(pop)) > QUEUE_DEPTH;

endmodule
