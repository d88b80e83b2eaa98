module dzh_host_slow
  import dzh_pkg::*;
#(
    parameter  int ROWS   = 64,
    localparam int DROP_W = $clog2(NUM_PORTS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  dzh_frame_beat_t                           slow         [NUM_PORTS],
    input  dzh_verdict_t                              verdict      [NUM_PORTS],
    input  dzh_settle_t                               settle       [NUM_PORTS],
    input  logic            [NUM_PORTS-1:0]           rx_mark,
    input  logic            [NUM_PORTS-1:0][TS_W-1:0] rx_ts,
    output logic                                      m_axis_tvalid,
    input  logic                                      m_axis_tready,
    output logic            [  AXIS_DW-1:0]           m_axis_tdata,
    output logic            [  AXIS_KW-1:0]           m_axis_tkeep,
    output logic                                      m_axis_tlast,
    output logic                                      frame_done,
    output logic            [   DROP_W-1:0]           drop_count
);

  localparam int ROW_AW = $clog2(ROWS);
  localparam int ROW_W = 256;
  localparam int ROW_BEATS = ROW_W / AXIS_DW;
  localparam int LEN_W = 16;
  localparam int PORT_AW = $clog2(NUM_PORTS);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_AW = $clog2(OUT_DEPTH);
  localparam logic [OUT_AW:0] OUT_FULL = (OUT_AW + 1)'(OUT_DEPTH);
  localparam logic [LEN_W-1:0] ROW_BEATS_LEN = LEN_W'(ROW_BEATS);
  localparam logic [LEN_W-1:0] ROW_ROUND = LEN_W'(ROW_W / 8 - 1);
  localparam logic [LEN_W-1:0] BEAT_ROUND = LEN_W'(AXIS_KW - 1);

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_HEADER,
    SEND_STAMP,
    SEND_DATA
  } send_e;

  typedef struct packed {
    logic               last;
    logic [AXIS_KW-1:0] keep;
    logic [AXIS_DW-1:0] data;
  } out_beat_t;

  // ports
  logic         [ NUM_PORTS-1:0]                 head_ready;
  logic         [ NUM_PORTS-1:0][    ROW_AW-1:0] head_row;
  logic         [ NUM_PORTS-1:0][     LEN_W-1:0] head_length;
  logic         [ NUM_PORTS-1:0][FRAME_ID_W-1:0] head_frame_id;
  logic         [ NUM_PORTS-1:0]                 head_good;
  dzh_verdict_e                                  head_reason   [NUM_PORTS];
  logic         [ NUM_PORTS-1:0][      TS_W-1:0] head_stamp;
  logic         [ NUM_PORTS-1:0]                 head_done;
  logic         [ NUM_PORTS-1:0]                 read_request;
  logic         [ NUM_PORTS-1:0]                 read_grant;
  logic         [ NUM_PORTS-1:0][     ROW_W-1:0] read_data;
  logic         [ NUM_PORTS-1:0]                 dropped;

  // sender
  send_e                                         state;
  logic         [   PORT_AW-1:0]                 port;
  logic         [   PORT_AW-1:0]                 next_port;
  logic                                          next_found;
  logic         [    ROW_AW-1:0]                 row;
  logic         [     LEN_W-1:0]                 length;
  logic         [FRAME_ID_W-1:0]                 frame_id;
  logic                                          good;
  dzh_verdict_e                                  reason;
  logic         [      TS_W-1:0]                 stamp;
  logic         [     LEN_W-1:0]                 rows_left;
  logic         [     LEN_W-1:0]                 beats_left;
  logic                                          read;
  logic                                          read_pending;
  logic         [           2:0]                 row_beats;
  logic                                          last_row;
  logic         [   AXIS_KW-1:0]                 last_keep;
  logic                                          out_room;
  logic                                          frame_sent;

  // output queue
  out_beat_t                                     out_slot      [OUT_DEPTH];
  logic         [    OUT_AW-1:0]                 out_write;
  logic         [    OUT_AW-1:0]                 out_read;
  logic         [      OUT_AW:0]                 out_count;
  logic         [           2:0]                 out_push;
  logic                                          out_pop;
  out_beat_t                                     header_beat;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    dzh_host_slow_port #(
        .PORT(p),
        .ROWS(ROWS)
    ) u_port (
        .clk          (clk),
        .rst          (rst),
        .beat         (slow[p]),
        .verdict      (verdict[p]),
        .settle       (settle[p]),
        .rx_mark      (rx_mark[p]),
        .rx_ts        (rx_ts[p]),
        .head_ready   (head_ready[p]),
        .head_row     (head_row[p]),
        .head_length  (head_length[p]),
        .head_frame_id(head_frame_id[p]),
        .head_good    (head_good[p]),
        .head_reason  (head_reason[p]),
        .head_stamp   (head_stamp[p]),
        .head_done    (head_done[p]),
        .read_request (read_request[p]),
        .read_row     (row),
        .read_grant   (read_grant[p]),
        .read_data    (read_data[p]),
        .dropped      (dropped[p])
    );

    assign read_request[p] = read && port == PORT_AW'(unsigned'(p));
    assign head_done[p] = port == PORT_AW'(unsigned'(p)) && frame_sent;
  end

  // next port with a frame ready, after the one served last
  always_comb begin
    next_port  = port;
    next_found = 1'b0;
    for (int step = NUM_PORTS; step >= 1; step--) begin
      int candidate;
      candidate = int'(port) + step;
      if (candidate >= NUM_PORTS) begin
        candidate = candidate - NUM_PORTS;
      end
      if (head_ready[candidate]) begin
        next_port  = PORT_AW'(unsigned'(candidate));
        next_found = 1'b1;
      end
    end
  end

  // one row read in flight, issued when the queue has room for its beats
  assign read = state == SEND_DATA && !read_pending && rows_left != '0 &&
      int'(out_count) <= OUT_DEPTH - ROW_BEATS;
  assign last_row = rows_left == '0;
  assign row_beats = (beats_left < ROW_BEATS_LEN) ? 3'(beats_left) : 3'(ROW_BEATS_LEN);
  assign out_room = out_count != OUT_FULL;
  assign frame_sent = (state == SEND_DATA && read_pending && last_row) ||
      (state == SEND_STAMP && out_room && length == '0);
  assign last_keep = (length[2:0] == '0) ? '1 : AXIS_KW'((9'b1 << length[2:0]) - 1'b1);

  always_ff @(posedge clk) begin
    if (rst) begin
      state        <= SEND_IDLE;
      port         <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= read && read_grant[port];
      case (state)
        SEND_IDLE: begin
          if (next_found) begin
            state <= SEND_HEADER;
            port  <= next_port;
          end
        end
        SEND_HEADER: begin
          if (out_room) begin
            state <= SEND_STAMP;
          end
        end
        SEND_STAMP: begin
          if (out_room) begin
            state <= (length == '0) ? SEND_IDLE : SEND_DATA;
          end
        end
        SEND_DATA: begin
          if (read_pending && last_row) begin
            state <= SEND_IDLE;
          end
        end
        default: state <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == SEND_IDLE && next_found) begin
      row        <= head_row[next_port];
      length     <= head_length[next_port];
      frame_id   <= head_frame_id[next_port];
      good       <= head_good[next_port];
      reason     <= head_reason[next_port];
      stamp      <= head_stamp[next_port];
      rows_left  <= (head_length[next_port] + ROW_ROUND) >> $clog2(ROW_W / 8);
      beats_left <= (head_length[next_port] + BEAT_ROUND) >> $clog2(AXIS_KW);
    end else begin
      if (read && read_grant[port]) begin
        row       <= row + 1'b1;
        rows_left <= rows_left - 1'b1;
      end
      if (read_pending) begin
        beats_left <= beats_left - LEN_W'(row_beats);
      end
    end
  end

  // header
  always_comb begin
    header_beat = '0;
    if (state == SEND_HEADER) begin
      header_beat.data[PORT_AW-1:0] = port;
      header_beat.data[11:8] = reason;
      header_beat.data[15] = good;
      header_beat.data[31:16] = length;
      header_beat.data[47:32] = frame_id;
    end
    if (state == SEND_STAMP) begin
      header_beat.data = stamp;
    end
    header_beat.keep = '1;
    header_beat.last = state == SEND_STAMP && length == '0;
  end

  // output queue
  always_comb begin
    out_push = '0;
    if ((state == SEND_HEADER || state == SEND_STAMP) && out_room) begin
      out_push = 3'd1;
    end else if (read_pending) begin
      out_push = row_beats;
    end
  end

  assign out_pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_write <= '0;
      out_read  <= '0;
      out_count <= '0;
    end else begin
      out_write <= out_write + out_push;
      out_read  <= out_read + OUT_AW'(out_pop);
      out_count <= out_count + (OUT_AW + 1)'(out_push) - (OUT_AW + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      for (int b = 0; b < ROW_BEATS; b++) begin
        if (3'(unsigned'(b)) < row_beats) begin
          out_slot[out_write+OUT_AW'(unsigned'(b))] <= '{
              last: LEN_W'(unsigned'(b + 1)) == beats_left,
              keep: (LEN_W'(unsigned'(b + 1)) == beats_left) ? last_keep : '1,
              data: read_data[port][b*AXIS_DW+:AXIS_DW]
          };
        end
      end
    end else if (out_push != '0) begin
      out_slot[out_write] <= header_beat;
    end
  end

  assign m_axis_tvalid = !rst && out_count != '0;
  assign m_axis_tdata  = out_slot[out_read].data;
  assign m_axis_tkeep  = out_slot[out_read].keep;
  assign m_axis_tlast  = out_slot[out_read].last;

  // counters
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_done <= 1'b0;
      drop_count <= '0;
    end else begin
      frame_done <= out_pop && m_axis_tlast;
      drop_count <= DROP_W'(unsigned'($countones(dropped)));
    end
  end

endmodule
