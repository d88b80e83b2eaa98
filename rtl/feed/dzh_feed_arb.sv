module dzh_feed_arb
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  dzh_feed_beat_t              head_line      [2],
    input  dzh_link_t                   link           [2],
    input  logic           [       1:0] full,
    input  logic           [       1:0] empty,
    input  logic                        enable,
    input  logic           [      31:0] hold,
    input  logic           [ SEQ_W-1:0] expected,
    input  logic                        busy,
    input  logic                        walk_take,
    input  logic                        walk_done,
    output logic                        sel,
    output dzh_feed_beat_t              head,
    output logic                        accept,
    output logic                        accept_gap,
    output logic           [       1:0] take,
    output logic           [       1:0] done,
    output logic           [       1:0] count_duplicate,
    output logic           [       1:0] count_drop,
    output logic           [       1:0] count_short,
    output logic           [       1:0] waiting
);

  logic [1:0] drain;
  logic [31:0] wait_cycles[2];

  // judgement of each line head against the expected number
  logic [1:0] visible;
  logic [1:0] header;
  logic [1:0] short_packet;
  logic [1:0] duplicate;
  logic [1:0] covers;
  logic [1:0] gap;
  logic [1:0] good;
  logic [1:0] drop;
  logic [1:0] release_gap;
  logic [1:0] acceptable;
  logic [SEQ_W-1:0] first_seq[2];

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      logic [IDX_W-1:0] count;
      logic [SEQ_W+1:0] below;
      for (int b = 0; b < 8; b++) begin
        first_seq[x][8*(7-b)+:8] = head_line[x].data[b];
      end
      count = {head_line[x].data[8], head_line[x].data[9]};
      // S + N <= E is taken from the sign of S + N - E - 1, a single three-input sum
      below = {2'b00, first_seq[x]} + (SEQ_W + 2)'(count) + ~{2'b00, expected};
      visible[x] = head_line[x].valid && head_line[x].lo == '0 && !drain[x] &&
          !(busy && sel == x[0]);
      header[x] = visible[x] && head_line[x].count >= TAKE_W'(HEADER_BYTES);
      short_packet[x] = visible[x] && !header[x] && head_line[x].eop;
      duplicate[x] = count == '0 || below[SEQ_W+1];
      covers[x] = !duplicate[x] && first_seq[x] <= expected;
      gap[x] = !duplicate[x] && !covers[x];
      good[x] = head_line[x].packet.verdict_valid && head_line[x].packet.verdict_good;
      drop[x] = header[x] && (!enable || head_line[x].packet.overflow || duplicate[x] ||
                              (gap[x] && head_line[x].packet.verdict_valid && !good[x]));
    end

    // a waiting packet goes once the other line can no longer fill the range below it. Remote
    // fault only concerns the other direction, so it does not make a line down here.
    for (int x = 0; x < 2; x++) begin
      logic passed;
      logic down;
      passed = header[1-x] && good[1-x] && first_seq[1-x] >= first_seq[x];
      down = !(link[1-x].block_lock && !link[1-x].hi_ber && !link[1-x].local_fault &&
               !link[1-x].in_reset) && empty[1-x];
      release_gap[x] = header[x] && !drop[x] && gap[x] && good[x] &&
          (passed || down || wait_cycles[x] >= hold || full[x]);
      acceptable[x] = header[x] && !drop[x] && (covers[x] || release_gap[x]);
      waiting[x] = header[x] && !drop[x] && gap[x] && !release_gap[x];
    end
  end

  assign head = head_line[sel];
  assign accept = acceptable[sel];
  assign accept_gap = gap[sel];

  // Dropped heads drain at full rate beside the decoder. A line that is taken gives up its whole
  // head beat.
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      take[x] = '0;
      done[x] = 1'b0;
      count_duplicate[x] = 1'b0;
      count_drop[x] = 1'b0;
      count_short[x] = 1'b0;
      if (drain[x] || short_packet[x] || drop[x]) begin
        take[x] = head_line[x].valid;
        done[x] = head_line[x].valid && head_line[x].eop;
        count_duplicate[x] = drop[x] && enable && !head_line[x].packet.overflow && duplicate[x];
        count_drop[x] = drop[x] && !count_duplicate[x];
        count_short[x] = short_packet[x];
      end else if (sel == x[0]) begin
        take[x] = walk_take;
        done[x] = walk_done;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drain <= '0;
      sel   <= 1'b0;
      for (int x = 0; x < 2; x++) begin
        wait_cycles[x] <= '0;
      end
    end else begin
      for (int x = 0; x < 2; x++) begin
        if (drain[x]) begin
          drain[x] <= !(head_line[x].valid && head_line[x].eop);
        end else if (short_packet[x] || drop[x]) begin
          drain[x] <= !head_line[x].eop;
        end
        if (waiting[x]) begin
          wait_cycles[x] <= (wait_cycles[x] == '1) ? wait_cycles[x] : wait_cycles[x] + 1'b1;
        end else begin
          wait_cycles[x] <= '0;
        end
      end

      // the head mux is switched a cycle ahead so that it stays off the decoder path
      if (!busy && !acceptable[sel]) begin
        if (acceptable[!sel] ||
            (!(visible[sel] && !drop[sel] && !short_packet[sel]) &&
             visible[!sel] && !drop[!sel] && !short_packet[!sel])) begin
          sel <= !sel;
        end
      end
    end
  end

endmodule
