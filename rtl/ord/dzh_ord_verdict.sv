module dzh_ord_verdict
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst,
    input  dzh_verdict_t                        verdict  [     NUM_PORTS],
    input  dzh_frame_end_t                      frame_end[     NUM_PORTS],
    input  logic           [         OFS_W-1:0] rx_bytes [     NUM_PORTS],
    input  logic           [NUM_FEED_PORTS-1:0] rate_25g,
    input  logic           [        TIME_W-1:0] now,
    output logic                                seen     [NUM_FEED_PORTS],
    output logic           [    FRAME_ID_W-1:0] last_id  [NUM_FEED_PORTS],
    output logic           [       HISTORY-1:0] good     [NUM_FEED_PORTS],
    output logic                                end_known[NUM_FEED_PORTS],
    output logic           [    FRAME_ID_W-1:0] end_id   [NUM_FEED_PORTS],
    output logic           [        TIME_W-1:0] due      [NUM_FEED_PORTS]
);

  localparam int HISTORY_AW = $clog2(HISTORY);

  for (genvar p = 0; p < NUM_FEED_PORTS; p++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst) begin
        seen[p] <= 1'b0;
        last_id[p] <= '0;
        good[p] <= '0;
      end else if (verdict[p].valid) begin
        seen[p] <= 1'b1;
        last_id[p] <= verdict[p].frame_id;
        good[p][verdict[p].frame_id[HISTORY_AW-1:0]] <= verdict[p].good;
      end
    end

    // end of the frame in progress, from its IPv4 total length
    logic             known_next;
    logic [OFS_W-1:0] end_ofs;
    logic [OFS_W-1:0] ofs_next;
    logic [  OFS_W:0] frame_bytes;
    logic [  OFS_W:0] remaining;
    logic [OFS_W+8:0] rx_time;

    assign known_next = frame_end[p].valid || end_known[p];
    assign ofs_next   = frame_end[p].valid ? frame_end[p].end_ofs : end_ofs;

    always_ff @(posedge clk) begin
      if (rst) begin
        end_known[p] <= 1'b0;
      end else begin
        end_known[p] <= known_next;
      end
    end

    always_ff @(posedge clk) begin
      if (frame_end[p].valid) begin
        end_id[p] <= frame_end[p].frame_id;
        end_ofs   <= frame_end[p].end_ofs;
      end
    end

    // padding to 60 bytes and the FCS follow the IPv4 packet
    assign frame_bytes = (ofs_next < OFS_W'(MIN_PADDED)) ? (OFS_W + 1)'(MIN_PADDED + 4) :
        (OFS_W + 1)'(ofs_next) + (OFS_W + 1)'(4);
    assign remaining = (frame_bytes > (OFS_W + 1)'(rx_bytes[p])) ?
        frame_bytes - (OFS_W + 1)'(rx_bytes[p]) : '0;

    // latest verdict for an order that arrives in the next cycle
    assign rx_time = rate_25g[p] ?
        (OFS_W + 9)'(remaining) * (OFS_W + 9)'(BYTE_UNITS_25G) +
        (OFS_W + 9)'(RX_MARGIN_25G * CYCLE_UNITS) :
        (OFS_W + 9)'(remaining) * (OFS_W + 9)'(BYTE_UNITS_10G) +
        (OFS_W + 9)'(RX_MARGIN_10G * CYCLE_UNITS);

    always_ff @(posedge clk) begin
      due[p] <= now + TIME_W'(CYCLE_UNITS) + TIME_W'(rx_time);
    end
  end

endmodule
