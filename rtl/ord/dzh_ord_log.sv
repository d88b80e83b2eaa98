module dzh_ord_log
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic           [NUM_ORDER_PORTS-1:0] ready,
    input  hold_entry_t    [NUM_ORDER_PORTS-1:0] entry,
    input  dzh_tx_status_e [NUM_ORDER_PORTS-1:0] status,
    output logic           [NUM_ORDER_PORTS-1:0] pop,
    output dzh_axis_t                            log_beat,
    output logic                                 order_done
);

  localparam int LAST_BEAT = 6;
  // the hold of each port has room for every order risk can have reserved, so the queue only
  // keeps the hold read off the record path
  localparam int BACKLOG_DEPTH = 2;
  localparam int BACKLOG_AW = $clog2(BACKLOG_DEPTH);

  typedef struct packed {
    hold_entry_t    entry;
    dzh_tx_status_e status;
  } queued_t;

  // one queue per order port, filled from its hold in any cycle
  queued_t [NUM_ORDER_PORTS-1:0]               queue_front;
  logic    [NUM_ORDER_PORTS-1:0][BACKLOG_AW-1:0] queue_head;
  logic    [NUM_ORDER_PORTS-1:0][BACKLOG_AW-1:0] queue_tail;
  logic    [NUM_ORDER_PORTS-1:0][  BACKLOG_AW:0] queue_count;
  logic    [NUM_ORDER_PORTS-1:0]               queue_room;
  logic    [NUM_ORDER_PORTS-1:0]               queue_ready;
  logic    [NUM_ORDER_PORTS-1:0]               queue_take;

  for (genvar p = 0; p < NUM_ORDER_PORTS; p++) begin : g_queue
    queued_t queue[BACKLOG_DEPTH];

    assign queue_room[p]  = queue_count[p] != (BACKLOG_AW + 1)'(BACKLOG_DEPTH);
    assign queue_ready[p] = queue_count[p] != '0;
    assign pop[p]         = ready[p] && queue_room[p];

    always_ff @(posedge clk) begin
      if (rst) begin
        queue_head[p]  <= '0;
        queue_tail[p]  <= '0;
        queue_count[p] <= '0;
      end else begin
        queue_head[p] <= queue_head[p] + BACKLOG_AW'(queue_take[p]);
        queue_tail[p] <= queue_tail[p] + BACKLOG_AW'(pop[p]);
        queue_count[p] <= queue_count[p] + (BACKLOG_AW + 1)'(pop[p]) - (BACKLOG_AW + 1)'(queue_take[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (pop[p]) begin
        queue[queue_tail[p]] <= '{entry: entry[p], status: status[p]};
      end
    end

    assign queue_front[p] = queue[queue_head[p]];
  end

  // records leave one beat per cycle, ports taken in turn
  logic                              busy;
  logic           [             2:0] beat;
  hold_entry_t                       record;
  dzh_tx_status_e                    record_status;
  logic           [      PORT_W-1:0] record_port;
  logic           [ORDER_PORT_W-1:0] turn;
  logic           [ORDER_PORT_W-1:0] pick;
  logic                              any;
  logic                              take;

  always_comb begin
    any  = 1'b0;
    pick = '0;
    for (int k = NUM_ORDER_PORTS - 1; k >= 0; k--) begin
      if (queue_ready[(int'(turn)+k)%NUM_ORDER_PORTS]) begin
        any  = 1'b1;
        pick = ORDER_PORT_W'((int'(turn) + k) % NUM_ORDER_PORTS);
      end
    end
  end

  assign take = any && (!busy || beat == 3'(LAST_BEAT));

  always_comb begin
    queue_take = '0;
    if (take) begin
      queue_take[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      beat <= '0;
      turn <= '0;
    end else if (take) begin
      busy <= 1'b1;
      beat <= '0;
      turn <= (32'(pick) + 1 == NUM_ORDER_PORTS) ? '0 : pick + ORDER_PORT_W'(1);
    end else if (busy) begin
      if (beat == 3'(LAST_BEAT)) begin
        busy <= 1'b0;
      end else begin
        beat <= beat + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      record <= queue_front[pick].entry;
      record_status <= queue_front[pick].status;
      record_port <= PORT_W'(NUM_FEED_PORTS + 32'(pick));
    end
  end

  logic unused;
  assign unused = ^{record.ended, record.aborted};

  // beats of the copy and status records
  logic [63:0] data;

  always_comb begin
    data = '0;
    case (beat)
      3'd0: begin
        data[7:0] = 8'h01;
        data[10:8] = 3'(record.session);
        data[14:12] = 3'(record_port);
        data[16] = record.entry.mode;
        data[17] = record.entry.side;
        data[18] = 1'(record.entry.venue);
        data[22:20] = 3'(record.entry.trig_port);
        data[63:32] = record.entry.order_id;
      end
      3'd1: begin
        data[31:0]  = record.seq;
        data[47:32] = record.ipid;
        data[63:48] = record.bytes;
      end
      3'd2: begin
        data[31:0]  = record.entry.price;
        data[63:32] = record.entry.qty;
      end
      3'd3: begin
        data[31:0]  = record.entry.key;
        data[47:32] = record.entry.trig_frame;
        data[61:48] = record.entry.instr;
      end
      3'd4: begin
        data = record.entry.rx_ts;
      end
      3'd5: begin
        data[7:0]   = 8'h02;
        data[10:8]  = 3'(record.session);
        data[14:12] = 3'(record_port);
        data[17:16] = record_status;
        data[63:32] = record.entry.order_id;
      end
      default: begin
        data = record.dropped ? '0 : record.tx_ts;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      log_beat   <= '0;
      order_done <= 1'b0;
    end else begin
      log_beat.tvalid <= busy;
      log_beat.tlast <= busy && (beat == 3'd4 || beat == 3'(LAST_BEAT));
      log_beat.tkeep <= busy ? '1 : '0;
      log_beat.tdata <= busy ? data : '0;
      order_done <= busy && beat == 3'(LAST_BEAT);
    end
  end

endmodule
