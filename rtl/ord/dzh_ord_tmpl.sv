module dzh_ord_tmpl
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic clk,
    input logic rst,

    // table access
    input  dzh_tbl_req_t tbl_req,
    output dzh_tbl_rsp_t tbl_rsp,

    // commit requests from the session registers
    input  logic [NUM_SESSIONS-1:0] commit,
    output logic [NUM_SESSIONS-1:0] commit_pending,

    // row reads of the order ports, which always win their copy
    input  logic [NUM_ORDER_PORTS-1:0]              read_en,
    input  logic [NUM_ORDER_PORTS-1:0][TMPL_AW-1:0] read_addr,
    output logic [NUM_ORDER_PORTS-1:0][  ROW_W-1:0] read_data,

    // active template of each session
    output logic      [NUM_SESSIONS-1:0]             valid,
    output logic      [NUM_SESSIONS-1:0]             active,
    output tmpl_fmt_t [NUM_SESSIONS-1:0]             fmt,
    output logic      [NUM_SESSIONS-1:0][BEAT_W-1:0] beat0,
    output logic      [NUM_SESSIONS-1:0][      15:0] ip_sum,
    output logic      [NUM_SESSIONS-1:0][      15:0] tcp_sum,
    output logic      [NUM_SESSIONS-1:0][      15:0] bytes,

    // length of the template active in the next cycle
    output logic [NUM_SESSIONS-1:0][7:0] next_length
);

  tmpl_fmt_t [NUM_SESSIONS-1:0][1:0]             fmt_store;
  logic      [NUM_SESSIONS-1:0][1:0][BEAT_W-1:0] beat0_store;
  logic      [NUM_SESSIONS-1:0][1:0][      15:0] ip_sum_store;
  logic      [NUM_SESSIONS-1:0][1:0][      15:0] tcp_sum_store;
  logic      [NUM_SESSIONS-1:0][1:0][      15:0] bytes_store;
  logic      [NUM_SESSIONS-1:0]                  commit_request;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_out
    assign fmt[s] = fmt_store[s][active[s]];
    assign beat0[s] = beat0_store[s][active[s]];
    assign ip_sum[s] = ip_sum_store[s][active[s]];
    assign tcp_sum[s] = tcp_sum_store[s][active[s]];
    assign bytes[s] = bytes_store[s][active[s]];
  end

  // ram copies, one per order port
  logic [NUM_ORDER_PORTS-1:0]              ram_en;
  logic [NUM_ORDER_PORTS-1:0]              ram_we;
  logic [NUM_ORDER_PORTS-1:0][TMPL_AW-1:0] ram_addr;
  logic [NUM_ORDER_PORTS-1:0][  ROW_W-1:0] ram_rdata;
  logic [          ROW_W-1:0]              ram_wdata;

  for (genvar o = 0; o < NUM_ORDER_PORTS; o++) begin : g_copy
    dzh_ram_sp #(
        .DEPTH(NUM_SESSIONS * 2 * TMPL_ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[o]),
        .we   (ram_we[o]),
        .addr (ram_addr[o]),
        .wdata(ram_wdata),
        .rdata(ram_rdata[o])
    );
  end

  assign read_data = ram_rdata;

  // table requests
  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_BUSY,
    TBL_ACK
  } tbl_state_e;

  tbl_state_e                       tbl_state;
  logic                             tbl_is_fmt;
  logic                             tbl_is_write;
  logic       [     SESSION_AW-1:0] tbl_session;
  logic       [                1:0] tbl_row;
  logic       [         TBL_DW-1:0] tbl_wdata;
  logic       [NUM_ORDER_PORTS-1:0] tbl_done;
  logic                             tbl_read_issued;
  logic       [         TBL_DW-1:0] tbl_rdata;
  logic                             tbl_hit;
  logic                             engine_busy;

  assign tbl_hit = tbl_req.valid &&
      ((tbl_req.table_id == TBL_TEMPLATE &&
        tbl_req.index < TBL_IDX_W'(NUM_SESSIONS * TMPL_ROWS)) ||
       (tbl_req.table_id == TBL_TEMPLATE_FMT && tbl_req.index < TBL_IDX_W'(NUM_SESSIONS)));

  logic [TMPL_AW-1:0] tbl_addr;
  assign tbl_addr = {tbl_session, !active[tbl_session], tbl_row};

  // engine state
  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_WAIT,
    ENG_SUM,
    ENG_FINAL,
    ENG_STORE
  } eng_state_e;

  eng_state_e                       eng_state;
  logic       [SESSION_AW-1:0]      eng_session;
  logic       [           1:0]      eng_row;
  logic       [           1:0]      eng_part;
  logic       [           2:0]      eng_rows;
  logic       [     ROW_W-1:0]      eng_data;
  tmpl_fmt_t                        eng_fmt;
  logic       [          15:0]      ip_hi;
  logic       [          15:0]      ip_lo;
  logic       [          15:0]      tcp_hi;
  logic       [          15:0]      tcp_lo;
  logic       [           3:0]      data_offset;
  logic       [    BEAT_W-1:0]      eng_beat0;
  logic       [          23:0]      ip_total;
  logic       [          23:0]      tcp_total;
  logic       [          15:0]      eng_bytes;
  beat_sums_t                       part_sums;
  logic       [WORD_IDX_W-1:0]      part_word;
  logic       [WORD_BYTES-1:0][7:0] part_data;

  assign engine_busy = eng_state != ENG_IDLE;

  // the store cycle flips the active buffer at its end
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_next
    logic flip;
    assign flip = eng_state == ENG_STORE && eng_session == SESSION_AW'(s);
    assign next_length[s] = fmt_store[s][active[s]^flip].length;
  end

  logic unused;
  assign unused = ^{eng_fmt.buy_byte, eng_fmt.sell_byte};

  // a write to a session whose commit is pending waits for the commit
  logic tbl_blocked;
  logic tbl_go;
  assign tbl_blocked = tbl_is_write && commit_pending[tbl_session];
  assign tbl_go = tbl_state == TBL_BUSY && !engine_busy && !tbl_blocked;

  // ram port use: order port read, then table access, then engine
  always_comb begin
    ram_en = '0;
    ram_we = '0;
    ram_wdata = tbl_wdata;
    for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
      ram_addr[o] = read_addr[o];
      if (read_en[o]) begin
        ram_en[o] = 1'b1;
      end else if (tbl_go && !tbl_is_fmt) begin
        if (tbl_is_write && !tbl_done[o]) begin
          ram_en[o]   = 1'b1;
          ram_we[o]   = 1'b1;
          ram_addr[o] = tbl_addr;
        end else if (!tbl_is_write && o == 0 && !tbl_read_issued) begin
          ram_en[o]   = 1'b1;
          ram_addr[o] = tbl_addr;
        end
      end else if (o == 0 && eng_state == ENG_READ) begin
        ram_en[o]   = 1'b1;
        ram_addr[o] = {eng_session, !active[eng_session], eng_row};
      end
    end
  end

  logic eng_read_go;
  assign eng_read_go = eng_state == ENG_READ && !read_en[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      tbl_state <= TBL_IDLE;
      tbl_done <= '0;
      tbl_read_issued <= 1'b0;
    end else begin
      case (tbl_state)
        TBL_IDLE: begin
          tbl_done <= '0;
          tbl_read_issued <= 1'b0;
          if (tbl_hit) begin
            tbl_state <= TBL_BUSY;
          end
        end
        TBL_BUSY: begin
          if (!tbl_go) begin
            tbl_state <= TBL_BUSY;
          end else if (tbl_is_fmt) begin
            tbl_state <= TBL_ACK;
          end else if (tbl_is_write) begin
            for (int o = 0; o < NUM_ORDER_PORTS; o++) begin
              if (!read_en[o]) begin
                tbl_done[o] <= 1'b1;
              end
            end
            if ((tbl_done | ~read_en) == '1) begin
              tbl_state <= TBL_ACK;
            end
          end else if (tbl_read_issued) begin
            tbl_state <= TBL_ACK;
          end else if (!read_en[0]) begin
            tbl_read_issued <= 1'b1;
          end
        end
        default: begin
          tbl_state <= TBL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_state == TBL_IDLE && tbl_hit) begin
      tbl_is_fmt <= tbl_req.table_id == TBL_TEMPLATE_FMT;
      tbl_is_write <= tbl_req.write;
      tbl_wdata <= tbl_req.wdata;
      if (tbl_req.table_id == TBL_TEMPLATE_FMT) begin
        tbl_session <= SESSION_AW'(tbl_req.index);
        tbl_row <= '0;
      end else begin
        tbl_session <= SESSION_AW'(tbl_req.index >> 2);
        tbl_row <= tbl_req.index[1:0];
      end
    end
    if (tbl_state == TBL_BUSY && tbl_read_issued) begin
      tbl_rdata <= ram_rdata[0];
    end
    if (tbl_go && tbl_is_fmt) begin
      tbl_rdata <= '0;
      tbl_rdata[127:0] <= {
        fmt_store[tbl_session][!active[tbl_session]].sell_byte,
        fmt_store[tbl_session][!active[tbl_session]].buy_byte,
        fmt_bits(fmt_store[tbl_session][!active[tbl_session]].map),
        fmt_store[tbl_session][!active[tbl_session]].tcp_ofs,
        fmt_store[tbl_session][!active[tbl_session]].ip_ofs,
        fmt_store[tbl_session][!active[tbl_session]].length
      };
    end
  end

  assign tbl_rsp.ack   = tbl_state == TBL_ACK;
  assign tbl_rsp.rdata = (tbl_state == TBL_ACK && !tbl_is_write) ? tbl_rdata : '0;

  // format entry: field offsets keep bit 7 as the enable
  function automatic logic [NUM_FIELDS*8-1:0] fmt_bits(field_map_t map);
    logic [NUM_FIELDS*8-1:0] bits;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      bits[8*f+:8] = {map[f].en, map[f].ofs[6:0]};
    end
    return bits;
  endfunction

  function automatic field_map_t fmt_map(logic [NUM_FIELDS*8-1:0] bits);
    field_map_t map;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      map[f].en  = bits[8*f+7];
      map[f].ofs = {1'b0, bits[8*f+:7]};
    end
    return map;
  endfunction

  // shadow format writes
  always_ff @(posedge clk) begin
    if (tbl_go && tbl_is_fmt && tbl_is_write) begin
      fmt_store[tbl_session][!active[tbl_session]].length <= tbl_wdata[7:0];
      fmt_store[tbl_session][!active[tbl_session]].ip_ofs <= tbl_wdata[15:8];
      fmt_store[tbl_session][!active[tbl_session]].tcp_ofs <= tbl_wdata[23:16];
      fmt_store[tbl_session][!active[tbl_session]].map <= fmt_map(tbl_wdata[111:24]);
      fmt_store[tbl_session][!active[tbl_session]].buy_byte <= tbl_wdata[119:112];
      fmt_store[tbl_session][!active[tbl_session]].sell_byte <= tbl_wdata[127:120];
    end
  end

  // next commit, lowest session first
  logic                       eng_start;
  logic      [SESSION_AW-1:0] next_session;
  tmpl_fmt_t                  next_fmt;

  always_comb begin
    next_session = '0;
    for (int s = NUM_SESSIONS - 1; s >= 0; s--) begin
      if (commit_request[s]) begin
        next_session = SESSION_AW'(s);
      end
    end
    next_fmt = fmt_store[next_session][!active[next_session]];
  end

  assign eng_start = eng_state == ENG_IDLE && commit_request != '0 &&
      !(tbl_state == TBL_BUSY && !tbl_blocked) && !(tbl_state == TBL_IDLE && tbl_hit);

  // commit engine
  assign part_data = eng_data[64*eng_part+:64];
  assign part_word = {1'b0, eng_row, eng_part};
  assign part_sums = word_sums(
      part_data, '1, part_word, eng_fmt.map, eng_fmt.ip_ofs, eng_fmt.tcp_ofs, {1'b0, eng_fmt.length}
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      eng_state <= ENG_IDLE;
      commit_request <= '0;
      commit_pending <= '0;
      active <= '0;
      valid <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (commit[s]) begin
          commit_request[s] <= 1'b1;
          commit_pending[s] <= 1'b1;
        end
      end

      case (eng_state)
        ENG_IDLE: begin
          if (eng_start) begin
            eng_state   <= ENG_READ;
            eng_session <= next_session;
          end
        end
        ENG_READ: begin
          if (eng_rows == '0) begin
            eng_state <= ENG_FINAL;
          end else if (eng_read_go) begin
            eng_state <= ENG_WAIT;
          end
        end
        ENG_WAIT: begin
          eng_state <= ENG_SUM;
        end
        ENG_SUM: begin
          if (eng_part == 2'd3) begin
            eng_state <= (3'(eng_row) + 3'd1 == eng_rows) ? ENG_FINAL : ENG_READ;
          end
        end
        ENG_FINAL: begin
          eng_state <= ENG_STORE;
        end
        default: begin
          eng_state <= ENG_IDLE;
          active[eng_session] <= !active[eng_session];
          valid[eng_session] <= 1'b1;
          commit_request[eng_session] <= commit[eng_session];
          commit_pending[eng_session] <= commit[eng_session];
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (eng_state)
      ENG_IDLE: begin
        eng_fmt <= next_fmt;
        if (next_fmt.length > 8'd96) begin
          eng_rows <= 3'd4;
        end else if (next_fmt.length > 8'd64) begin
          eng_rows <= 3'd3;
        end else if (next_fmt.length > 8'd32) begin
          eng_rows <= 3'd2;
        end else begin
          eng_rows <= (next_fmt.length != '0) ? 3'd1 : 3'd0;
        end
        eng_row <= '0;
        eng_part <= '0;
        ip_hi <= '0;
        ip_lo <= '0;
        tcp_hi <= '0;
        tcp_lo <= '0;
        data_offset <= '0;
      end
      ENG_WAIT: begin
        eng_data <= ram_rdata[0];
        if (eng_row == '0) begin
          eng_beat0 <= ram_rdata[0][BEAT_W-1:0];
        end
      end
      ENG_SUM: begin
        ip_hi  <= ip_hi + 16'(part_sums.ip_hi);
        ip_lo  <= ip_lo + 16'(part_sums.ip_lo);
        tcp_hi <= tcp_hi + 16'(part_sums.tcp_hi);
        tcp_lo <= tcp_lo + 16'(part_sums.tcp_lo);
        for (int lane = 0; lane < WORD_BYTES; lane++) begin
          if ({part_word, 3'(lane)} == eng_fmt.tcp_ofs + 8'd12) begin
            data_offset <= part_data[lane][7:4];
          end
        end
        eng_part <= eng_part + 2'd1;
        if (eng_part == 2'd3) begin
          eng_row <= eng_row + 2'd1;
        end
      end
      ENG_FINAL: begin
        ip_total  <= {ip_hi, 8'h00} + 24'(ip_lo);
        tcp_total <= {tcp_hi, 8'h00} + 24'(tcp_lo) + 24'd6 + 24'(eng_fmt.length - eng_fmt.tcp_ofs);
        eng_bytes <= 16'(eng_fmt.length) - 16'(eng_fmt.tcp_ofs) - {10'd0, data_offset, 2'b00};
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (eng_state == ENG_STORE) begin
      beat0_store[eng_session][!active[eng_session]]   <= eng_beat0;
      ip_sum_store[eng_session][!active[eng_session]]  <= fold(ip_total);
      tcp_sum_store[eng_session][!active[eng_session]] <= fold(tcp_total);
      bytes_store[eng_session][!active[eng_session]]   <= eng_bytes;
    end
  end

endmodule
