module dzh_axis_source
  import dzh_pkg::*;
  import dzh_tb_pkg::*;
(
    input  logic               clk,
    output logic               tvalid,
    input  logic               tready,
    output logic [AXIS_DW-1:0] tdata,
    output logic [AXIS_KW-1:0] tkeep,
    output logic               tlast
);

  typedef struct {
    logic [AXIS_DW-1:0] data;
    logic [AXIS_KW-1:0] keep;
    bit                 last;
  } beat_t;

  int unsigned stall_percent = 20;
  int unsigned timeout = 100000;
  longint      first_edge;

  beat_t       pending            [$];
  bit          hurry;
  bit          taken;
  longint      taken_count;

  // beats handed to send() against handshakes at the rising edge
  longint      beats_issued;
  longint      beats_accepted;

  initial begin
    tvalid = 0;
    tdata = '0;
    tkeep = '0;
    tlast = 0;
    hurry = 0;
    taken = 0;
    taken_count = 0;
    beats_issued = 0;
    beats_accepted = 0;
  end

  // tready is sampled between edges, where it is settled
  always @(negedge clk) taken = tvalid && tready;

  // the bus is driven from this block only, so each signal gets one nonblocking write per edge.
  // a suspended task has its nonblocking writes applied in source order rather than in the order
  // they ran (seen with verilator 5.052), so a task that cleared tvalid after one beat and set it
  // for the next in the same step left it low, and the beat was counted as sent without a
  // handshake.
  always @(posedge clk) begin
    bit held;

    held = tvalid && !taken;

    if (taken) begin
      void'(pending.pop_front());
      taken_count++;
      if (first_edge < 0) first_edge = longint'(core_edge);
      hurry = 0;
    end
    taken = 0;

    // a beat once offered stays until it is taken
    if (pending.size() != 0 && (held || hurry || $urandom_range(99) >= stall_percent)) begin
      tdata  <= pending[0].data;
      tkeep  <= pending[0].keep;
      tlast  <= pending[0].last;
      tvalid <= 1;
    end else begin
      tvalid <= 0;
    end
  end

  // This count samples at the edge where the DUT takes a beat, and pending is popped from the
  // falling-edge sample, so a beat popped without a handshake leaves the two counts apart.
  always @(posedge clk) if (tvalid === 1'b1 && tready === 1'b1) beats_accepted++;

  function automatic int unsigned differences();
    $display("txi beats issued %0d, accepted by the DUT %0d", beats_issued, beats_accepted);
    if (beats_issued != beats_accepted)
      tb_error($sformatf("txi: %0d beats issued, %0d accepted", beats_issued, beats_accepted));
    return 32'(beats_issued != beats_accepted);
  endfunction

  // one record, bytes little-endian within each beat
  task automatic send(input bytes_t record, input bit now = 0);
    int beats = (record.size() + AXIS_KW - 1) / AXIS_KW;
    longint progress;
    int unsigned wait_cycles = 0;

    first_edge = -1;
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int i = 0; i < AXIS_KW; i++) begin
        if (b * AXIS_KW + i < record.size()) begin
          beat.data[8*i+:8] = record[b*AXIS_KW+i];
          beat.keep[i] = 1;
        end
      end
      beat.last = b == beats - 1;
      pending.push_back(beat);
      beats_issued++;
    end
    hurry = now;

    progress = taken_count;
    while (pending.size() != 0) begin
      @(posedge clk);
      if (taken_count != progress) begin
        progress = taken_count;
        wait_cycles = 0;
      end else if (++wait_cycles >= timeout) begin
        tb_error("txi: beat not taken");
        pending.delete();
        break;
      end
    end
  endtask

endmodule
