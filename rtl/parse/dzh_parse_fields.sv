module dzh_parse_fields
  import dzh_pkg::*;
  import dzh_parse_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  dzh_frame_beat_t   beat,
    output dzh_parse_fields_t fields
);

  localparam logic [POS_W-1:0] L3_PLAIN = POS_W'(14);
  localparam logic [POS_W-1:0] L3_ONE_TAG = POS_W'(18);
  localparam logic [POS_W-1:0] L3_TWO_TAGS = POS_W'(22);

  function automatic logic is_vlan(input logic [15:0] tpid);
    return tpid == 16'h8100 || tpid == 16'h88A8;
  endfunction

  // stored fields of the open frame
  dzh_parse_fields_t                        held;
  dzh_parse_fields_t                        next;
  logic              [     15:0]            type_outer;
  logic              [     15:0]            type_middle;
  logic              [     15:0]            type_inner;
  logic              [     15:0]            outer_next;
  logic              [     15:0]            middle_next;
  logic              [     15:0]            inner_next;

  // lane positions
  logic              [LANES-1:0][OFS_W-1:0] position;
  logic              [LANES-1:0]            near;
  logic              [LANES-1:0][POS_W-1:0] near_position;
  logic              [LANES-1:0][POS_W-1:0] from_l3;
  logic              [LANES-1:0][POS_W-1:0] from_l4;
  logic              [LANES-1:0]            past_l3;
  logic              [LANES-1:0]            past_l4;
  logic              [LANES-1:0]            in_header;
  logic              [OFS_W-1:0]            received;
  logic                                     fresh;

  assign fresh = beat.valid && beat.first;

  // keep is contiguous, so the top lane is the one with no kept lane above it
  logic [LANES-1:0] top_lane;
  logic [OFS_W-1:0] top_end;

  always_comb begin
    top_end = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      position[lane] = beat.ofs + OFS_W'(unsigned'(lane));
      near[lane] = beat.keep[lane] && position[lane][OFS_W-1:POS_W] == '0;
      near_position[lane] = position[lane][POS_W-1:0];
      top_lane[lane] = beat.keep[lane] && (beat.keep >> lane) == LANES'(1'b1);
      top_end = top_end | ({OFS_W{top_lane[lane]}} & (beat.ofs + OFS_W'(unsigned'(lane) + 1'b1)));
    end
    if (beat.valid && beat.keep != '0) begin
      received = top_end;
    end else begin
      received = fresh ? '0 : held.received;
    end
  end

  // ethernet types at offsets 12, 16 and 20
  always_comb begin
    outer_next  = fresh ? '0 : type_outer;
    middle_next = fresh ? '0 : type_middle;
    inner_next  = fresh ? '0 : type_inner;
    for (int lane = 0; lane < LANES; lane++) begin
      if (near[lane]) begin
        case (near_position[lane])
          7'd12:   outer_next[15:8] = beat.data[lane];
          7'd13:   outer_next[7:0] = beat.data[lane];
          7'd16:   middle_next[15:8] = beat.data[lane];
          7'd17:   middle_next[7:0] = beat.data[lane];
          7'd20:   inner_next[15:8] = beat.data[lane];
          7'd21:   inner_next[7:0] = beat.data[lane];
          default: ;
        endcase
      end
    end
  end

  // lane positions against each possible l3, ready before the tags are decoded
  logic [LANES-1:0][2:0][POS_W-1:0] from_each_l3;
  logic [LANES-1:0][2:0]            past_each_l3;
  logic [      2:0]                 l3_choice;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      from_each_l3[lane][0] = near_position[lane] - L3_PLAIN;
      from_each_l3[lane][1] = near_position[lane] - L3_ONE_TAG;
      from_each_l3[lane][2] = near_position[lane] - L3_TWO_TAGS;
      past_each_l3[lane][0] = near_position[lane] >= L3_PLAIN;
      past_each_l3[lane][1] = near_position[lane] >= L3_ONE_TAG;
      past_each_l3[lane][2] = near_position[lane] >= L3_TWO_TAGS;
    end
  end

  // ipv4 header, relative to l3
  always_comb begin
    next = fresh ? '0 : held;
    next.beat = beat;
    next.received = received;

    if (!is_vlan(outer_next)) begin
      l3_choice = 3'b001;
      next.l3 = L3_PLAIN;
      next.ethertype = outer_next;
    end else if (!is_vlan(middle_next)) begin
      l3_choice = 3'b010;
      next.l3 = L3_ONE_TAG;
      next.ethertype = middle_next;
    end else begin
      l3_choice = 3'b100;
      next.l3 = L3_TWO_TAGS;
      next.ethertype = inner_next;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      from_l3[lane] = '0;
      for (int k = 0; k < 3; k++) begin
        from_l3[lane] = from_l3[lane] | ({POS_W{l3_choice[k]}} & from_each_l3[lane][k]);
      end
      past_l3[lane] = near[lane] && |(l3_choice & past_each_l3[lane]);
      if (past_l3[lane]) begin
        case (from_l3[lane])
          7'd0: next.ver_ihl = beat.data[lane];
          7'd2: next.total_length[15:8] = beat.data[lane];
          7'd3: next.total_length[7:0] = beat.data[lane];
          7'd6: next.fragment[15:8] = beat.data[lane];
          7'd7: next.fragment[7:0] = beat.data[lane];
          7'd9: next.protocol = beat.data[lane];
          7'd12: next.ip_src[31:24] = beat.data[lane];
          7'd13: next.ip_src[23:16] = beat.data[lane];
          7'd14: next.ip_src[15:8] = beat.data[lane];
          7'd15: next.ip_src[7:0] = beat.data[lane];
          7'd16: next.ip_dst[31:24] = beat.data[lane];
          7'd17: next.ip_dst[23:16] = beat.data[lane];
          7'd18: next.ip_dst[15:8] = beat.data[lane];
          7'd19: next.ip_dst[7:0] = beat.data[lane];
          default: ;
        endcase
      end
    end

    // l4 is known from the beat after the one with ihl, which is always
    // before the first transport byte
    if (!next.l4_known && received > OFS_W'(next.l3)) begin
      next.l4_known = 1'b1;
      next.l4 = next.l3 + {1'b0, next.ver_ihl[3:0], 2'b00};
    end

    for (int lane = 0; lane < LANES; lane++) begin
      from_l4[lane]   = near_position[lane] - held.l4;
      past_l4[lane]   = near[lane] && !fresh && held.l4_known && near_position[lane] >= held.l4;
      in_header[lane] = past_l3[lane] && !past_l4[lane];
      if (past_l4[lane]) begin
        case (from_l4[lane])
          7'd0: next.sport[15:8] = beat.data[lane];
          7'd1: next.sport[7:0] = beat.data[lane];
          7'd2: next.dport[15:8] = beat.data[lane];
          7'd3: next.dport[7:0] = beat.data[lane];
          7'd4: begin
            next.udp_length[15:8] = beat.data[lane];
            next.seq[31:24] = beat.data[lane];
          end
          7'd5: begin
            next.udp_length[7:0] = beat.data[lane];
            next.seq[23:16] = beat.data[lane];
          end
          7'd6: next.seq[15:8] = beat.data[lane];
          7'd7: next.seq[7:0] = beat.data[lane];
          7'd8: next.ack[31:24] = beat.data[lane];
          7'd9: next.ack[23:16] = beat.data[lane];
          7'd10: next.ack[15:8] = beat.data[lane];
          7'd11: next.ack[7:0] = beat.data[lane];
          7'd12: next.offset_flags[15:8] = beat.data[lane];
          7'd13: next.offset_flags[7:0] = beat.data[lane];
          7'd14: next.window[15:8] = beat.data[lane];
          7'd15: next.window[7:0] = beat.data[lane];
          default: ;
        endcase
      end
    end
  end

  // checksum bytes of the beat, split by offset parity and added as a tree
  localparam int HALF = LANES / 2;

  logic [SUM_W-1:0] sum_even_lanes;
  logic [SUM_W-1:0] sum_odd_lanes;

  function automatic logic [SUM_W-1:0] tree_sum(logic [HALF-1:0][SUM_W-1:0] terms);
    logic [HALF-1:0][SUM_W-1:0] level;
    level = terms;
    for (int width = HALF; width > 1; width = width / 2) begin
      for (int t = 0; t < width / 2; t++) begin
        level[t] = level[2*t] + level[2*t+1];
      end
    end
    return level[0];
  endfunction

  always_comb begin
    logic [HALF-1:0][SUM_W-1:0] even_terms;
    logic [HALF-1:0][SUM_W-1:0] odd_terms;
    for (int pair = 0; pair < HALF; pair++) begin
      even_terms[pair] = in_header[2*pair] ? SUM_W'(beat.data[2*pair]) : '0;
      odd_terms[pair]  = in_header[2*pair+1] ? SUM_W'(beat.data[2*pair+1]) : '0;
    end
    sum_even_lanes = tree_sum(even_terms);
    sum_odd_lanes  = tree_sum(odd_terms);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held.received <= '0;
      held.l4_known <= 1'b0;
      fields.beat.valid <= 1'b0;
    end else begin
      if (beat.valid) begin
        held <= next;
        type_outer <= outer_next;
        type_middle <= middle_next;
        type_inner <= inner_next;
      end
      fields <= next;
      fields.beat.valid <= beat.valid;
      fields.sum_high <= beat.ofs[0] ? sum_odd_lanes : sum_even_lanes;
      fields.sum_low <= beat.ofs[0] ? sum_even_lanes : sum_odd_lanes;
    end
  end

endmodule
