module dzh_feed_settle
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    input  dzh_settle_t                  settle,
    input  logic                         take,
    input  logic        [     REC_W-1:0] take_index,
    input  logic        [    PORT_W-1:0] take_port,
    input  logic        [FRAME_ID_W-1:0] take_frame,
    input  logic        [     REC_W-1:0] read_index,
    output logic                         read_waiting,
    output logic                         read_good
);

  localparam int SLOT_AW = $clog2(SETTLE_SLOTS);

  logic [SETTLE_SLOTS-1:0] slot_valid;
  logic [SETTLE_SLOTS-1:0] slot_settled;
  logic [SETTLE_SLOTS-1:0] slot_cancel;
  logic [REC_W-1:0] slot_index[SETTLE_SLOTS];
  logic [PORT_W-1:0] slot_port[SETTLE_SLOTS];
  logic [FRAME_ID_W-1:0] slot_frame[SETTLE_SLOTS];
  logic [PKT_RECORDS-1:0] record_cancel;
  logic [SETTLE_SLOTS-1:0] slot_cover;
  logic slot_full;
  logic [SLOT_AW-1:0] slot_free;
  logic slot_drain;
  logic [SLOT_AW-1:0] slot_drained;

  always_comb begin
    slot_full = &slot_valid;
    slot_free = '0;
    slot_drain = 1'b0;
    slot_drained = '0;
    for (int k = SETTLE_SLOTS - 1; k >= 0; k--) begin
      slot_cover[k] = slot_valid[k] && !slot_settled[k] &&
          settle_covers(settle, slot_port[k], slot_frame[k]);
      if (!slot_valid[k]) begin
        slot_free = SLOT_AW'(k);
      end
      if (slot_valid[k] && slot_settled[k]) begin
        slot_drain   = 1'b1;
        slot_drained = SLOT_AW'(k);
      end
    end
  end

  // a record read back is settled unless its slot still waits
  always_comb begin
    read_waiting = 1'b0;
    read_good = !record_cancel[read_index];
    for (int k = 0; k < SETTLE_SLOTS; k++) begin
      if (slot_valid[k] && slot_index[k] == read_index) begin
        read_waiting = !slot_settled[k];
        read_good = !slot_cancel[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
    end else begin
      if (slot_drain) begin
        slot_valid[slot_drained] <= 1'b0;
      end
      if (take && !slot_full) begin
        slot_valid[slot_free] <= 1'b1;
      end
    end
  end

  // A record that finds every slot taken cannot be settled later, so it is written as cancelled
  // and its packet is treated as one with a bad FCS.
  always_ff @(posedge clk) begin
    for (int k = 0; k < SETTLE_SLOTS; k++) begin
      if (slot_cover[k]) begin
        slot_settled[k] <= 1'b1;
        slot_cancel[k]  <= settle.cancel;
      end
    end
    if (take && !slot_full) begin
      slot_settled[slot_free] <= 1'b0;
      slot_index[slot_free] <= take_index;
      slot_port[slot_free] <= take_port;
      slot_frame[slot_free] <= take_frame;
    end
    if (slot_drain) begin
      record_cancel[slot_index[slot_drained]] <= slot_cancel[slot_drained];
    end
    if (take) begin
      record_cancel[take_index] <= slot_full;
    end
  end

endmodule
