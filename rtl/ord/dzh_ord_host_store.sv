module dzh_ord_host_store
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
#(
    parameter int STAGE_ROWS = 4
) (
    input logic clk,
    input logic rst,

    // buffer writes from txi
    input logic [NUM_PORTS-1:0] write_en,
    input logic [          5:0] write_addr,
    input logic [         63:0] write_data,
    input logic                 write_last,
    input logic                 write_empty,

    // buffer states from txi
    input logic [NUM_PORTS-1:0]      head_buf,
    input logic [NUM_PORTS-1:0][1:0] buf_held,
    input logic [NUM_PORTS-1:0][1:0] buf_ready,
    input logic [NUM_PORTS-1:0][1:0] buf_drop,
    input logic [NUM_PORTS-1:0]      release_en,
    input logic [NUM_PORTS-1:0]      release_buf,

    // beats to the ports
    output logic [NUM_PORTS-1:0]             beat_valid,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] beat_data,
    input  logic [NUM_PORTS-1:0]             beat_pop
);

  localparam int ROW_BEATS = 4;
  localparam int ROW_WORDS = 2 * ROW_BEATS;
  localparam int ROW_DATA_W = ROW_BEATS * BEAT_W;
  localparam int BUF_ROWS = HOST_BEATS / ROW_BEATS;
  localparam int ROW_IDX_W = $clog2(BUF_ROWS);
  localparam int LANE_W = $clog2(ROW_WORDS);
  localparam int SUB_W = $clog2(ROW_BEATS);
  localparam int DEPTH = NUM_PORTS * 2 * BUF_ROWS;
  localparam int RAM_AW = $clog2(DEPTH);
  localparam int STAGE_W = (STAGE_ROWS > 1) ? $clog2(STAGE_ROWS) : 1;
  localparam int USED_W = $clog2(STAGE_ROWS + 1);
  localparam int FILL_W = $clog2(STAGE_ROWS * ROW_BEATS + 1);
  localparam int BUF_BEATS_W = $clog2(HOST_BEATS + 1);

  function automatic logic [RAM_AW-1:0] row_addr(logic [PORT_W-1:0] port, logic buffer,
                                                 logic [ROW_IDX_W-1:0] row);
    return RAM_AW'({port, buffer, row});
  endfunction

  // write gather
  logic                            any_write;
  logic [   PORT_W-1:0]            write_port;
  logic [   LANE_W-1:0]            write_lane;
  logic [ROW_WORDS-1:0][     63:0] gather;
  logic                            flush;
  logic                            flush_last;
  logic                            flush_counts;
  logic [   PORT_W-1:0]            flush_port;
  logic                            flush_buf;
  logic [ ROW_IDX_W-1:0]           flush_row;
  logic [NUM_PORTS-1:0][1:0][ 4:0] last_word;

  assign any_write  = write_en != '0;
  assign write_lane = write_addr[LANE_W-1:0];

  always_comb begin
    write_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (write_en[p]) begin
        write_port = PORT_W'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      flush <= 1'b0;
    end else begin
      flush <= any_write && (write_lane == LANE_W'(ROW_WORDS - 1) || write_last);
    end
  end

  // The row is written in the cycle after its last word, from the gather register, while the
  // first word of the next row lands in the register at the end of that cycle. An empty last
  // word (tkeep of zero) ends the data one word earlier, and a row holding only that word is
  // written but not counted.
  always_ff @(posedge clk) begin
    if (any_write) begin
      gather[write_lane] <= write_data;
      flush_port <= write_port;
      flush_buf <= write_addr[5];
      flush_row <= write_addr[4:LANE_W];
      flush_last <= write_last;
      flush_counts <= !(write_last && write_empty && write_lane == '0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (write_en[p] && write_last) begin
        last_word[p][write_addr[5]] <= write_addr[4:0] - 5'(write_empty);
      end
    end
  end

  // Rows are read as soon as they are written, from the older buffer first. The other buffer
  // is read only once the older one is ready to send and wholly read, so a buffer that txi
  // drops while it fills or waits for its grant holds the newest staging rows.
  logic [NUM_PORTS-1:0][1:0][ROW_IDX_W:0]     written;
  logic [NUM_PORTS-1:0][1:0]                  complete;
  logic [NUM_PORTS-1:0][1:0][ROW_IDX_W:0]     fetched;
  logic [NUM_PORTS-1:0][1:0][BUF_BEATS_W-1:0] fetched_beats;
  logic [NUM_PORTS-1:0]                       fetch_buf;
  logic [NUM_PORTS-1:0][ROW_IDX_W-1:0]        fetch_row;
  logic [NUM_PORTS-1:0][SUB_W:0]              fetch_beats;
  logic [NUM_PORTS-1:0]                       request;
  logic [NUM_PORTS-1:0][USED_W-1:0]           stage_used;
  logic [NUM_PORTS-1:0][FILL_W-1:0]           stage_beats;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fetch
    logic       head_done;
    logic [3:0] tail_beat;

    assign head_done = buf_ready[p][head_buf[p]] && complete[p][head_buf[p]] &&
        fetched[p][head_buf[p]] == written[p][head_buf[p]];
    assign fetch_buf[p] = head_done ? !head_buf[p] : head_buf[p];
    assign fetch_row[p] = fetched[p][fetch_buf[p]][ROW_IDX_W-1:0];
    assign tail_beat = last_word[p][fetch_buf[p]][4:1];
    assign fetch_beats[p] = (complete[p][fetch_buf[p]] && fetch_row[p] == tail_beat[3:SUB_W]) ?
        (SUB_W + 1)'(tail_beat[SUB_W-1:0]) + 1'b1 : (SUB_W + 1)'(ROW_BEATS);
    assign request[p] = (buf_ready[p][fetch_buf[p]] || buf_held[p][fetch_buf[p]]) &&
        fetched[p][fetch_buf[p]] != written[p][fetch_buf[p]] &&
        32'(stage_used[p]) < STAGE_ROWS && buf_drop[p] == '0;
  end

  // fewest staged beats first, writes ahead of reads
  logic                 grant_valid;
  logic [   PORT_W-1:0] grant_port;
  logic                 grant_buf;
  logic [ROW_IDX_W-1:0] grant_row;
  logic [   FILL_W-1:0] grant_fill;

  always_comb begin
    grant_valid = 1'b0;
    grant_port  = '0;
    grant_buf   = 1'b0;
    grant_row   = '0;
    grant_fill  = '1;
    if (!flush) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (request[p] && (!grant_valid || stage_beats[p] < grant_fill)) begin
          grant_valid = 1'b1;
          grant_port  = PORT_W'(p);
          grant_buf   = fetch_buf[p];
          grant_row   = fetch_row[p];
          grant_fill  = stage_beats[p];
        end
      end
    end
  end

  // row storage
  logic                  ram_en;
  logic [    RAM_AW-1:0] ram_addr;
  logic [ROW_DATA_W-1:0] ram_rdata;

  assign ram_en = flush || grant_valid;
  assign ram_addr = flush ? row_addr(flush_port, flush_buf, flush_row) :
      row_addr(grant_port, grant_buf, grant_row);

  dzh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk  (clk),
      .en   (ram_en),
      .we   (flush),
      .addr (ram_addr),
      .wdata(gather),
      .rdata(ram_rdata)
  );

  // read data is taken in the cycle after the read, because a write in the next cycle spoils it
  logic              read_valid;
  logic [PORT_W-1:0] read_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= grant_valid;
    end
    read_port <= grant_port;
  end

  // staging rows
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stage
    logic [STAGE_ROWS-1:0][ROW_DATA_W-1:0] row_data;
    logic [STAGE_ROWS-1:0][       SUB_W:0] row_beats;
    logic [STAGE_ROWS-1:0]                 row_buf;
    logic [STAGE_ROWS-1:0]                 row_full;
    logic [   STAGE_W-1:0]                 reserve_index;
    logic [   STAGE_W-1:0]                 fill_index;
    logic [   STAGE_W-1:0]                 head_index;
    logic [     SUB_W-1:0]                 beat_index;
    logic                                  granted;
    logic                                  filled;
    logic                                  flushed;
    logic                                  row_done;
    logic [   ROW_IDX_W+1:0]               drop_rows;
    logic [   BUF_BEATS_W:0]               drop_beats;

    assign granted  = grant_valid && grant_port == PORT_W'(p);
    assign filled   = read_valid && read_port == PORT_W'(p);
    assign flushed  = flush && flush_port == PORT_W'(p);
    assign row_done = beat_pop[p] && (SUB_W + 1)'(beat_index) + 1'b1 == row_beats[head_index];

    // txi can refuse one buffer of a port and drop the other in the same cycle
    always_comb begin
      drop_rows  = '0;
      drop_beats = '0;
      for (int b = 0; b < 2; b++) begin
        if (buf_drop[p][b]) begin
          drop_rows += (ROW_IDX_W + 2)'(fetched[p][b]);
          drop_beats += (BUF_BEATS_W + 1)'(fetched_beats[p][b]);
        end
      end
    end

    function automatic logic [STAGE_W-1:0] next(logic [STAGE_W-1:0] index);
      return (32'(index) == STAGE_ROWS - 1) ? '0 : index + 1'b1;
    endfunction

    function automatic logic [STAGE_W-1:0] back(logic [STAGE_W-1:0] index,
                                                logic [ROW_IDX_W+1:0] rows);
      return STAGE_W'((32'(index) + STAGE_ROWS - 32'(rows)) % STAGE_ROWS);
    endfunction

    always_ff @(posedge clk) begin
      if (rst) begin
        reserve_index <= '0;
        head_index <= '0;
        beat_index <= '0;
        row_full <= '0;
        stage_used[p] <= '0;
        stage_beats[p] <= '0;
        fetched[p] <= '0;
        fetched_beats[p] <= '0;
        written[p] <= '0;
        complete[p] <= '0;
      end else begin
        if (granted) begin
          reserve_index <= next(reserve_index);
          fetched[p][fetch_buf[p]] <= fetched[p][fetch_buf[p]] + 1'b1;
          fetched_beats[p][fetch_buf[p]] <= fetched_beats[p][fetch_buf[p]] +
              BUF_BEATS_W'(fetch_beats[p]);
        end
        if (flushed) begin
          written[p][flush_buf]  <= written[p][flush_buf] + (ROW_IDX_W + 1)'(flush_counts);
          complete[p][flush_buf] <= flush_last;
        end
        if (filled) begin
          row_full[fill_index] <= 1'b1;
        end
        if (beat_pop[p]) begin
          beat_index <= row_done ? '0 : beat_index + 1'b1;
        end
        if (row_done) begin
          row_full[head_index] <= 1'b0;
          head_index <= next(head_index);
        end
        if (release_en[p]) begin
          fetched[p][release_buf[p]] <= '0;
          fetched_beats[p][release_buf[p]] <= '0;
          written[p][release_buf[p]] <= '0;
          complete[p][release_buf[p]] <= 1'b0;
        end

        // a dropped buffer has had nothing popped, and its rows are the newest ones
        if (buf_drop[p] != '0) begin
          reserve_index <= back(reserve_index, drop_rows);
        end
        for (int b = 0; b < 2; b++) begin
          if (buf_drop[p][b]) begin
            fetched[p][b] <= '0;
            fetched_beats[p][b] <= '0;
            written[p][b] <= '0;
            complete[p][b] <= 1'b0;
            for (int e = 0; e < STAGE_ROWS; e++) begin
              if (row_buf[e] == 1'(b)) begin
                row_full[e] <= 1'b0;
              end
            end
          end
        end
        stage_used[p] <= stage_used[p] + USED_W'(granted) - USED_W'(row_done) -
            USED_W'(drop_rows);
        stage_beats[p] <= stage_beats[p] + (granted ? FILL_W'(fetch_beats[p]) : '0) -
            FILL_W'(beat_pop[p]) - FILL_W'(drop_beats);
      end
    end

    always_ff @(posedge clk) begin
      if (granted) begin
        fill_index <= reserve_index;
        row_beats[reserve_index] <= fetch_beats[p];
        row_buf[reserve_index] <= fetch_buf[p];
      end
      if (filled) begin
        row_data[fill_index] <= ram_rdata;
      end
    end

    assign beat_valid[p] = row_full[head_index];
    assign beat_data[p]  = row_data[head_index][BEAT_W*beat_index+:BEAT_W];
  end

endmodule
