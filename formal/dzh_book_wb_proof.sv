module dzh_book_wb_proof
  import dzh_pkg::*;
(
    input logic         clk,
    input logic         rst,
    input dzh_msg_t     msg_in,
    input dzh_csr_req_t csr_req,
    input dzh_tbl_req_t tbl_req
);

  localparam int BANKS = 4;
  localparam int ENTRIES = 8;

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

  dzh_csr_if csr ();
  dzh_tbl_if tbl ();
  dzh_msg_if msg ();
  dzh_book_if book ();

  assign csr.req = csr_req;
  assign tbl.req = tbl_req;
  assign msg.msg = msg_in;

  dzh_book #(
      .VENUE(0)
  ) u_book (
      .clk (clk),
      .rst (rst),
      .csr (csr),
      .tbl (tbl),
      .msg (msg),
      .book(book)
  );

  // The feed shows no key in the second cycle after a cycle with msg.stall high. Otherwise
  // messages are free.
  logic [1:0] stall_q;

  always_ff @(posedge clk) begin
    stall_q <= {stall_q[0], msg.stall};
  end

  always_comb begin
    if (started && !rst && stall_q[1]) begin
      for (int s = 0; s < MSG_SLOTS; s++) begin
        assume (!(msg_in[s].valid && msg_in[s].field_valid[0]));
      end
    end
  end

  // Entries in use, the pushes the stall rule counts for the bank, and the keys the feed can still
  // show (next cycle unless msg.stall was high last cycle, and the cycle after unless it is high
  // now) never exceed the buffer. A push is counted before it lands, so it always finds room.
  logic [BANKS-1:0][5:0] bank_demand;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_demand[b] = 6'(u_book.bank_occupancy[b]) + 6'(u_book.known_bank[b]) +
          6'(u_book.unknown_bank) + 6'(!stall_q[0]) + 6'(!msg.stall);
    end
  end

  // every push finds a free entry or one of its own row
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      for (int b = 0; b < BANKS; b++) begin
        assert (int'(bank_demand[b]) <= ENTRIES);
        assert (int'(u_book.bank_occupancy[b]) <= ENTRIES);
        if (u_book.bank_push[b]) begin
          assert (int'(u_book.bank_occupancy[b]) < ENTRIES);
        end
      end
    end
  end

endmodule
