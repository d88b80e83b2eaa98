module dzh_recq_proof
  import dzh_pkg::*;
#(
    parameter  int WRITERS = 4,
    parameter  int BEATS   = 2,
    parameter  int DEPTH   = 8,
    parameter  int TAG_W   = 4,
    localparam int REC_W   = BEATS * AXIS_DW,
    localparam int ENTRY_W = $clog2(DEPTH),
    localparam int WRITE_W = $clog2(WRITERS + 1),
    localparam int BANKS   = 2 ** $clog2(WRITERS)
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [WRITE_W-1:0]                       write_count,
    input logic [WRITERS-1:0][BEATS-1:0][TAG_W-1:0] write_tag,
    input logic                                     tail_write,
    input logic [  BEATS-1:0][TAG_W-1:0]            tail_tag,
    input logic                                     m_axis_tready,
    input logic                                     track,
    input logic [WRITE_W-1:0]                       pick
);

  localparam int COUNT_W = ENTRY_W + 3;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // The queue never looks at record contents, so a few free bits per beat are enough to tell
  // records and beats apart. The rest is tied to zero to keep the solver off the data path.
  logic [WRITERS-1:0][REC_W-1:0] write_record;
  logic [  REC_W-1:0]            tail_record;

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      for (int w = 0; w < WRITERS; w++) begin
        write_record[w][b*AXIS_DW+:AXIS_DW] = AXIS_DW'(write_tag[w][b]);
      end
      tail_record[b*AXIS_DW+:AXIS_DW] = AXIS_DW'(tail_tag[b]);
    end
  end

  logic [  ENTRY_W:0] used;
  logic               m_axis_tvalid;
  logic [AXIS_DW-1:0] m_axis_tdata;
  logic [AXIS_KW-1:0] m_axis_tkeep;
  logic               m_axis_tlast;

  dzh_host_recq #(
      .WRITERS(WRITERS),
      .BEATS  (BEATS),
      .DEPTH  (DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .write_count  (write_count),
      .write_record (write_record),
      .tail_write   (tail_write),
      .tail_record  (tail_record),
      .used         (used),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // writer contract, as dzh_host_evt and dzh_host_rej keep it
  always_comb begin
    assume (int'(write_count) <= WRITERS);
    assume (int'(write_count) + int'(used) <= DEPTH);
    if (tail_write) begin
      assume (used >= 2);
      assume (int'(write_count) < BANKS);
    end
  end

  // records written and not yet sent
  logic [COUNT_W-1:0] inflight;
  logic [ BEAT_W-1:0] beat;
  logic               fire;
  logic               sent;

  assign fire = m_axis_tvalid && m_axis_tready;
  assign sent = fire && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (rst) begin
      inflight <= '0;
      beat <= '0;
    end else begin
      inflight <= inflight + COUNT_W'(write_count) - COUNT_W'(sent);
      if (sent) begin
        beat <= '0;
      end else if (fire) begin
        beat <= beat + 1'b1;
      end
    end
  end

  // one tracked record, chosen among those written in some cycle
  logic               tracking;
  logic               newest;
  logic [COUNT_W-1:0] ahead;
  logic [  REC_W-1:0] expect_record;
  logic               take;

  logic [  REC_W-1:0] picked_record;

  assign take = !tracking && track && pick < write_count;

  always_comb begin
    picked_record = write_record[0];
    for (int w = 1; w < WRITERS; w++) begin
      if (pick == WRITE_W'(w)) begin
        picked_record = write_record[w];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      newest   <= 1'b0;
    end else if (take) begin
      tracking <= 1'b1;
      newest <= pick == write_count - 1'b1;
      ahead <= inflight - COUNT_W'(sent) + COUNT_W'(pick);
      expect_record <= picked_record;
    end else if (tracking) begin
      if (newest && tail_write) begin
        expect_record <= tail_record;
      end
      if (write_count != '0) begin
        newest <= 1'b0;
      end
      if (sent) begin
        if (ahead == '0) begin
          tracking <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // the tracked record leaves whole, unchanged and in its turn
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (m_axis_tvalid) begin
        assert (inflight != '0);
        assert (m_axis_tlast == (beat == BEAT_W'(BEATS - 1)));
      end
      if (fire && tracking && ahead == '0) begin
        assert (m_axis_tdata == expect_record[int'(beat)*AXIS_DW+:AXIS_DW]);
      end
      if (tracking) begin
        assert (ahead < inflight);
      end
      assert (int'(inflight) <= DEPTH + 2);
    end
  end

  // induction strengthening, from the queue's own registers
  localparam int BANK_DEPTH = DEPTH / BANKS;
  localparam int ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] in_ram;
  logic [ENTRY_W-1:0] tracked_slot;
  logic [REC_W-1:0] tracked_ram;
  logic [REC_W-1:0] fetched_ram;

  logic [ROW_W-1:0] tracked_row;
  logic [BANKS-1:0][REC_W-1:0] bank_row;

  assign tracked_row = ROW_W'(tracked_slot >> $clog2(BANKS));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_row[b] = u_dut.g_bank[b].u_bank.mem[tracked_row];
  end

  always_comb begin
    stored = COUNT_W'(u_dut.used) + COUNT_W'(u_dut.fetched) + COUNT_W'(u_dut.out_valid);
    in_ram = ahead - COUNT_W'(u_dut.fetched) - COUNT_W'(u_dut.out_valid);
    tracked_slot = u_dut.read_slot + ENTRY_W'(in_ram);
    tracked_ram = '0;
    fetched_ram = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (ENTRY_W'(b) == (tracked_slot & ENTRY_W'(BANKS - 1))) begin
        tracked_ram = bank_row[b];
      end
      if (int'(u_dut.fetched_bank) == b) begin
        fetched_ram = u_dut.bank_rdata[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (inflight == stored);
      assert (u_dut.used <= (ENTRY_W + 1)'(DEPTH));
      assert (u_dut.write_slot == u_dut.read_slot + ENTRY_W'(u_dut.used));
      assert (u_dut.out_beat == beat);
      if (!u_dut.out_valid) begin
        assert (beat == '0);
      end
      if (tracking) begin
        assert (newest == (ahead + 1'b1 == inflight));
      end
      if (tracking && ahead == '0 && u_dut.out_valid) begin
        assert (u_dut.out_record == expect_record);
      end else if (tracking && ahead == COUNT_W'(u_dut.out_valid) && u_dut.fetched) begin
        assert (fetched_ram == expect_record);
      end else if (tracking) begin
        assert (tracked_ram == expect_record);
      end
    end
  end

endmodule
