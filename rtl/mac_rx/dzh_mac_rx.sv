module dzh_mac_rx
  import dzh_pkg::*;
  import dzh_regs_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_line_if.snk   line,
          dzh_frame_if.src  frame
);

  localparam int unsigned PREAMBLE_BYTES = 7;
  localparam int unsigned MIN_FRAME = 64;
  localparam int CRC_BYTES = LANES;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam logic [OFS_W-1:0] LENGTH_MAX = '1;

  dzh_line_beat_t                  beat;
  logic                            in_frame;
  logic           [           2:0] preamble_seen;
  logic           [     OFS_W-1:0] next_ofs;
  logic           [     OFS_W-1:0] length;
  logic                            emitted;
  logic                            error_seen;
  logic                            preamble_bad;
  logic           [FRAME_ID_W-1:0] frame_id;
  logic           [FRAME_ID_W-1:0] next_id;
  logic           [          15:0] tag_outer;
  logic           [          15:0] tag_inner;
  logic           [     OFS_W-1:0] max_len;

  assign beat = line.beat;

  // lanes of the beat
  logic                  open_now;
  logic [           2:0] seen_now;
  logic [     OFS_W-1:0] ofs_now;
  logic [     OFS_W-1:0] length_now;
  logic [FRAME_ID_W-1:0] id_now;
  logic                  restart;
  logic [           3:0] lead;
  logic [   COUNT_W-1:0] frame_bytes;
  logic [     LANES-1:0] keep;
  logic                  bad_lane;
  logic                  closing;
  logic [           2:0] seen_next;
  logic [       OFS_W:0] length_sum;
  logic [     OFS_W-1:0] length_next;
  logic [          15:0] outer_next;
  logic [          15:0] inner_next;

  assign restart = beat.valid && beat.start;
  assign open_now = restart || in_frame;
  assign seen_now = restart ? 3'd0 : preamble_seen;
  assign ofs_now = restart ? '0 : next_ofs;
  assign length_now = restart ? '0 : length;
  assign id_now = restart ? next_id : frame_id;
  assign lead = 4'(PREAMBLE_BYTES) - {1'b0, seen_now};
  assign frame_bytes = (beat.count > COUNT_W'(lead)) ? beat.count - COUNT_W'(lead) : '0;
  assign closing = beat.valid && open_now && (beat.term || beat.cut);

  always_comb begin
    bad_lane = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      keep[lane] = COUNT_W'(unsigned'(lane)) >= COUNT_W'(lead) && COUNT_W'(unsigned'(lane)) < beat.count;
      if (COUNT_W'(unsigned'(lane)) < COUNT_W'(lead) && COUNT_W'(unsigned'(lane)) < beat.count) begin
        if (beat.data[lane] != ((COUNT_W'(unsigned'(lane)) == COUNT_W'(lead) - 1'b1) ? 8'hD5 : 8'h55)) begin
          bad_lane = 1'b1;
        end
      end
    end
  end

  assign seen_next = (beat.count >= COUNT_W'(lead)) ? 3'(PREAMBLE_BYTES) : seen_now + 3'(beat.count);
  assign length_sum = {1'b0, length_now} + (OFS_W + 1)'(frame_bytes);
  assign length_next = length_sum[OFS_W] ? LENGTH_MAX : length_sum[OFS_W-1:0];

  // vlan tag identifiers at offsets 12 and 16
  always_comb begin
    outer_next = restart ? '0 : tag_outer;
    inner_next = restart ? '0 : tag_inner;
    if (ofs_now < OFS_W'(5'd18)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (keep[lane]) begin
          case (5'(ofs_now) + 5'(unsigned'(lane)) - 5'(lead))
            5'd12:   outer_next[15:8] = beat.data[lane];
            5'd13:   outer_next[7:0] = beat.data[lane];
            5'd16:   inner_next[15:8] = beat.data[lane];
            5'd17:   inner_next[7:0] = beat.data[lane];
            default: ;
          endcase
        end
      end
    end
  end

  // frame state
  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      next_id  <= '0;
      frame_id <= '0;
      emitted  <= 1'b0;
    end else if (beat.valid && open_now) begin
      in_frame <= !(beat.term || beat.cut);
      frame_id <= id_now;
      if (restart) begin
        next_id <= next_id + 1'b1;
      end
      emitted <= (restart ? 1'b0 : emitted) || frame_bytes != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat.valid && open_now) begin
      preamble_seen <= seen_next;
      next_ofs <= ofs_now + OFS_W'(frame_bytes);
      length <= length_next;
      error_seen <= (!restart && error_seen) || beat.error;
      preamble_bad <= (!restart && preamble_bad) || bad_lane;
      tag_outer <= outer_next;
      tag_inner <= inner_next;
    end
  end

  // codeword tracking on FEC ports
  // owed is set from a codeword's last beat to its check, and crossed marks an open frame that
  // had a beat in that codeword. A frame that touched a bad codeword is marked for cancel.
  logic       fec_seen;
  logic       cw_owed;
  logic       crossed;
  logic       marked;
  logic [1:0] cw_seq;
  logic       stream_break;
  logic       check_here;
  logic       bad_hit;
  logic       marked_now;
  logic       crossed_now;

  assign stream_break = beat.valid && (beat.cut || (!beat.fec && fec_seen));
  assign check_here = beat.valid && beat.fec && !stream_break && beat.cw_check
      && (cw_owed || beat.cw_last);
  assign crossed_now = cw_owed && crossed && !restart;
  assign bad_hit = check_here && beat.cw_bad && open_now && (cw_owed ? crossed_now : 1'b1);
  assign marked_now = (!restart && marked) || bad_hit;

  always_ff @(posedge clk) begin
    if (rst) begin
      fec_seen <= 1'b0;
      cw_owed  <= 1'b0;
      crossed  <= 1'b0;
      marked   <= 1'b0;
      cw_seq   <= '0;
    end else if (stream_break) begin
      fec_seen <= beat.fec;
      cw_owed  <= 1'b0;
      crossed  <= 1'b0;
      marked   <= open_now && !closing;
      cw_seq   <= '0;
    end else if (beat.valid) begin
      fec_seen <= beat.fec;
      cw_owed  <= beat.fec && (cw_owed ^ beat.cw_last ^ check_here);
      if (beat.fec && beat.cw_last) begin
        crossed <= open_now && !closing;
        cw_seq  <= cw_seq + 1'b1;
      end else if (restart || check_here) begin
        crossed <= 1'b0;
      end
      if (open_now) begin
        marked <= marked_now && !closing;
      end
    end
  end

  // frame beat
  dzh_frame_beat_t out_beat;
  dzh_cw_pos_t     out_cw;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_beat.valid <= 1'b0;
    end else begin
      out_beat.valid <= beat.valid && open_now &&
          (frame_bytes != '0 || (closing && (emitted && !restart)));
    end
    out_beat.first <= frame_bytes != '0 && (restart || !emitted);
    out_beat.last <= closing;
    out_beat.discard <= 1'b0;
    out_beat.keep <= keep;
    out_beat.ofs <= ofs_now - OFS_W'(lead);
    out_beat.port <= PORT_W'(PORT);
    out_beat.frame_id <= id_now;
    out_beat.data <= beat.data;
  end

  always_ff @(posedge clk) begin
    out_cw.fec    <= beat.fec;
    out_cw.marker <= beat.cw_marker;
    out_cw.block  <= beat.cw_block;
    out_cw.left   <= beat.cw_left;
  end

  assign frame.beat = out_beat;
  assign frame.cw   = out_cw;

  always_ff @(posedge clk) begin
    frame.link <= line.link;
  end

  // crc stage 1: frame bytes right-aligned, crc from zero
  logic [LANES-1:0][7:0] masked;
  logic [LANES-1:0][7:0] aligned;
  logic [31:0] partial;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked[lane] = keep[lane] ? beat.data[lane] : 8'h00;
    end
    aligned = masked << (8 * (LANES - int'(beat.count)));
  end

  dzh_crc32_xor #(
      .BYTES(CRC_BYTES)
  ) u_partial (
      .crc_in ('0),
      .data   ((8 * LANES)'(aligned)),
      .crc_out(partial)
  );

  logic                  crc_valid;
  logic                  crc_restart;
  logic [   COUNT_W-1:0] crc_bytes;
  logic [          31:0] crc_partial;
  logic                  close_valid;
  logic                  close_cut;
  logic                  close_error;
  logic                  close_preamble;
  logic [     OFS_W-1:0] close_length;
  logic [           1:0] close_tags;
  logic [FRAME_ID_W-1:0] close_id;
  logic                  close_cancel;
  logic                  close_fec;
  logic [           1:0] close_seq;
  logic                  close_crossed;
  logic                  check_valid_q;
  logic                  check_bad_q;
  logic                  break_q;

  function automatic logic is_vlan(input logic [15:0] tpid);
    return tpid == 16'h8100 || tpid == 16'h88A8;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      crc_valid   <= 1'b0;
      close_valid <= 1'b0;
    end else begin
      crc_valid   <= beat.valid && open_now;
      close_valid <= closing;
    end
    crc_restart <= restart;
    crc_bytes <= frame_bytes;
    crc_partial <= partial;
    close_cut <= beat.cut;
    close_error <= (!restart && error_seen) || beat.error;
    close_preamble <= (!restart && preamble_bad) || bad_lane || seen_next != 3'(PREAMBLE_BYTES);
    close_length <= length_next;
    close_tags <= is_vlan(outer_next) ? (is_vlan(inner_next) ? 2'd2 : 2'd1) : 2'd0;
    close_id <= id_now;
    close_cancel <= marked_now;
    close_fec <= beat.fec && !stream_break;
    close_seq <= cw_seq;
    close_crossed <= crossed_now;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      check_valid_q <= 1'b0;
      break_q       <= 1'b0;
    end else begin
      check_valid_q <= check_here;
      break_q       <= stream_break;
    end
    check_bad_q <= beat.cw_bad;
  end

  // crc stage 2: advance the running crc by the byte count
  logic [31:0] crc;
  logic [31:0] crc_base;
  logic [LANES:0][31:0] advanced;
  logic [31:0] crc_next;

  assign crc_base = crc_restart ? CRC_INIT : crc;
  assign advanced[0] = crc_base;

  for (genvar n = 1; n <= LANES; n++) begin : g_advance
    dzh_crc32_xor #(
        .BYTES(n)
    ) u_advance (
        .crc_in (crc_base),
        .data   ('0),
        .crc_out(advanced[n])
    );
  end

  assign crc_next = advanced[crc_bytes] ^ crc_partial;

  always_ff @(posedge clk) begin
    if (crc_valid) begin
      crc <= crc_next;
    end
  end

  // verdict
  dzh_verdict_e reason;
  logic [OFS_W+1:0] limit;

  assign limit = (OFS_W + 2)'(max_len) + (OFS_W + 2)'({close_tags, 2'b00});

  always_comb begin
    if (close_cut) begin
      reason = VERDICT_CUT;
    end else if (close_error) begin
      reason = VERDICT_ERROR;
    end else if (close_preamble) begin
      reason = VERDICT_PREAMBLE;
    end else if (close_length < OFS_W'(MIN_FRAME)) begin
      reason = VERDICT_RUNT;
    end else if ((OFS_W + 2)'(close_length) > limit) begin
      reason = VERDICT_OVERSIZE;
    end else if (crc_next != CRC_RESIDUE) begin
      reason = VERDICT_FCS;
    end else begin
      reason = VERDICT_GOOD;
    end
  end

  // own checks first, then a bad codeword that the frame touched
  dzh_verdict_e       final_reason;
  dzh_verdict_t       verdict;
  logic               verdict_crossed;
  logic         [1:0] verdict_seq;
  logic               verdict_check;
  logic               verdict_check_bad;
  logic               verdict_break;

  assign final_reason = (reason == VERDICT_GOOD && close_cancel) ? VERDICT_CANCEL : reason;

  always_ff @(posedge clk) begin
    if (rst) begin
      verdict.valid <= 1'b0;
      verdict_check <= 1'b0;
      verdict_break <= 1'b0;
    end else begin
      verdict.valid <= close_valid;
      verdict_check <= check_valid_q;
      verdict_break <= break_q;
    end
    verdict.good <= final_reason == VERDICT_GOOD;
    verdict.waiting <= final_reason == VERDICT_GOOD && close_fec;
    verdict.reason <= final_reason;
    verdict.port <= PORT_W'(PORT);
    verdict.frame_id <= close_id;
    verdict.length <= close_length;
    verdict_crossed <= close_crossed;
    verdict_seq <= close_seq;
    verdict_check_bad <= check_bad_q;
  end

  assign frame.verdict = verdict;

  // waiting frames, in two groups by the codeword of their terminate
  // Group a waits for the next check and group b for the one after it. The first frame of group
  // b can also have touched the codeword of group a, and a bad check cancels it with group a.
  localparam int GROUP_W = 6;

  logic                         a_valid;
  logic        [FRAME_ID_W-1:0] a_first;
  logic        [FRAME_ID_W-1:0] a_last;
  logic        [   GROUP_W-1:0] a_count;
  logic                         b_valid;
  logic                         b_crossed;
  logic                         b_second_valid;
  logic        [FRAME_ID_W-1:0] b_first;
  logic        [FRAME_ID_W-1:0] b_second;
  logic        [FRAME_ID_W-1:0] b_last;
  logic        [   GROUP_W-1:0] b_count;
  logic        [           1:0] check_seq;

  logic                         a_valid_next;
  logic        [FRAME_ID_W-1:0] a_first_next;
  logic        [FRAME_ID_W-1:0] a_last_next;
  logic        [   GROUP_W-1:0] a_count_next;
  logic                         b_valid_next;
  logic                         b_crossed_next;
  logic                         b_second_valid_next;
  logic        [FRAME_ID_W-1:0] b_first_next;
  logic        [FRAME_ID_W-1:0] b_second_next;
  logic        [FRAME_ID_W-1:0] b_last_next;
  logic        [   GROUP_W-1:0] b_count_next;
  logic        [           1:0] check_seq_next;
  dzh_settle_t                  settle_next;
  logic        [   GROUP_W-1:0] settled_next;
  dzh_settle_t                  settle;
  logic        [   GROUP_W-1:0] settled;

  always_comb begin
    logic                  ga_valid;
    logic [FRAME_ID_W-1:0] ga_first;
    logic [FRAME_ID_W-1:0] ga_last;
    logic [   GROUP_W-1:0] ga_count;
    logic                  gb_valid;
    logic                  gb_crossed;
    logic                  gb_second_valid;
    logic [FRAME_ID_W-1:0] gb_first;
    logic [FRAME_ID_W-1:0] gb_second;
    logic [FRAME_ID_W-1:0] gb_last;
    logic [   GROUP_W-1:0] gb_count;
    logic                  take_b;

    // this cycle's verdict joins its group
    ga_valid        = a_valid;
    ga_first        = a_first;
    ga_last         = a_last;
    ga_count        = a_count;
    gb_valid        = b_valid;
    gb_crossed      = b_crossed;
    gb_second_valid = b_second_valid;
    gb_first        = b_first;
    gb_second       = b_second;
    gb_last         = b_last;
    gb_count        = b_count;
    if (verdict.valid && verdict.waiting) begin
      if (verdict_seq == check_seq) begin
        if (!ga_valid) begin
          ga_first = verdict.frame_id;
        end
        ga_valid = 1'b1;
        ga_last  = verdict.frame_id;
        ga_count = ga_count + 1'b1;
      end else begin
        if (!gb_valid) begin
          gb_first   = verdict.frame_id;
          gb_crossed = verdict_crossed;
        end else if (!gb_second_valid) begin
          gb_second_valid = 1'b1;
          gb_second       = verdict.frame_id;
        end
        gb_valid = 1'b1;
        gb_last  = verdict.frame_id;
        gb_count = gb_count + 1'b1;
      end
    end

    // settle event
    take_b = verdict_check_bad && gb_valid && gb_crossed;
    settle_next = '0;
    settle_next.port = PORT_W'(PORT);
    settle_next.first_id = ga_valid ? ga_first : gb_first;
    settled_next = '0;
    a_valid_next = ga_valid;
    a_first_next = ga_first;
    a_last_next = ga_last;
    a_count_next = ga_count;
    b_valid_next = gb_valid;
    b_crossed_next = gb_crossed;
    b_second_valid_next = gb_second_valid;
    b_first_next = gb_first;
    b_second_next = gb_second;
    b_last_next = gb_last;
    b_count_next = gb_count;
    check_seq_next = check_seq;
    if (verdict_break) begin
      settle_next.valid = ga_valid || gb_valid;
      settle_next.cancel = 1'b1;
      settle_next.last_id = gb_valid ? gb_last : ga_last;
      settled_next = ga_count + gb_count;
      a_valid_next = 1'b0;
      a_count_next = '0;
      b_valid_next = 1'b0;
      b_second_valid_next = 1'b0;
      b_count_next = '0;
      check_seq_next = '0;
    end else if (verdict_check) begin
      settle_next.valid = ga_valid || take_b;
      settle_next.cancel = verdict_check_bad;
      settle_next.last_id = take_b ? gb_first : ga_last;
      settled_next = ga_count + GROUP_W'(take_b);
      if (take_b) begin
        a_valid_next = gb_second_valid;
        a_first_next = gb_second;
        a_count_next = gb_count - 1'b1;
      end else begin
        a_valid_next = gb_valid;
        a_first_next = gb_first;
        a_count_next = gb_count;
      end
      a_last_next = gb_last;
      b_valid_next = 1'b0;
      b_second_valid_next = 1'b0;
      b_count_next = '0;
      check_seq_next = check_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid        <= 1'b0;
      a_count        <= '0;
      b_valid        <= 1'b0;
      b_second_valid <= 1'b0;
      b_count        <= '0;
      check_seq      <= '0;
      settle.valid   <= 1'b0;
    end else begin
      a_valid        <= a_valid_next;
      a_count        <= a_count_next;
      b_valid        <= b_valid_next;
      b_second_valid <= b_second_valid_next;
      b_count        <= b_count_next;
      check_seq      <= check_seq_next;
      settle.valid   <= settle_next.valid;
    end
    a_first         <= a_first_next;
    a_last          <= a_last_next;
    b_crossed       <= b_crossed_next;
    b_first         <= b_first_next;
    b_second        <= b_second_next;
    b_last          <= b_last_next;
    settle.cancel   <= settle_next.cancel;
    settle.port     <= settle_next.port;
    settle.first_id <= settle_next.first_id;
    settle.last_id  <= settle_next.last_id;
    settled         <= settled_next;
  end

  assign frame.settle = settle;

  // registers
  localparam logic [15:0] ADDR_MAX_LEN = port_addr(8'(PORT), MAC_RX_MAX_LEN);
  localparam logic [15:0] ADDR_CANCELLED = fec_port_addr(8'(PORT), FEC_CANCELLED);
  localparam int COUNTERS = 7;

  logic [31:0] cancelled;
  logic [GROUP_W:0] cancel_step;

  assign cancel_step = (GROUP_W + 1)'(verdict.valid && verdict.reason == VERDICT_CANCEL)
      + (GROUP_W + 1)'(settle.valid && settle.cancel ? settled : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      cancelled <= '0;
    end else begin
      cancelled <= cancelled + 32'(cancel_step);
    end
  end

  logic [COUNTERS-1:0][31:0] counters;
  logic [  CSR_AW-1:0]       read_addr;
  logic [        31:0]       read_value;
  logic [        15:0]       read_offset;

  always_ff @(posedge clk) begin
    if (rst) begin
      max_len  <= OFS_W'(MAC_RX_MAX_LEN_RESET);
      counters <= '0;
    end else begin
      if (csr.req.valid && csr.req.write && csr.req.addr == ADDR_MAX_LEN) begin
        max_len <= csr.req.wdata[MAC_RX_MAX_LEN_BYTES_LSB+:OFS_W];
      end
      if (verdict.valid && verdict.reason != VERDICT_CANCEL) begin
        counters[verdict.reason] <= counters[verdict.reason] + 32'd1;
      end
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_MAC_RX+PORT])
  );

  assign read_offset = read_addr - ADDR_MAX_LEN;

  always_comb begin
    read_value = '0;
    if (read_addr == ADDR_MAX_LEN) begin
      read_value = 32'(max_len);
    end else if (read_addr == ADDR_CANCELLED) begin
      read_value = cancelled;
    end else if (read_offset < 16'h20 && read_offset[1:0] == 2'b00) begin
      read_value = counters[read_offset[4:2]-3'd1];
    end
  end

endmodule
