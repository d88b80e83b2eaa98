module dzh_pcs_rx_fifo
  import dzh_pcs_rx_pkg::*;
(
    input  logic                 rx_clk,
    input  logic                 rx_rst,
    input  logic                 write,
    input  entry_t               write_entry,
    output logic                 write_open,
    output logic   [FIFO_PW-1:0] fill,
    output logic   [FIFO_PW-1:0] write_gray,

    input  logic                 clk,
    input  logic                 rst,
    input  logic   [        1:0] take,
    output logic                 read_ok,
    output logic                 read_reset,
    output logic   [FIFO_PW-1:0] avail,
    output entry_t               head,
    output entry_t               next,
    output logic   [FIFO_PW-1:0] read_gray
);

  typedef enum logic [1:0] {
    W_HOLD,
    W_WAIT,
    W_ACTIVE
  } write_state_e;

  entry_t                        storage           [FIFO_DEPTH];
  write_state_e                  write_state;
  logic                          write_active;
  logic         [           2:0] write_timer;
  logic         [   FIFO_PW-1:0] write_bin;
  logic         [   FIFO_PW-1:0] read_gray_rx;
  logic                          read_active_rx;
  logic         [   FIFO_PW-1:0] read_bin;
  logic         [FIFO_DEPTH-1:0] read_slot;
  logic         [FIFO_DEPTH-1:0] write_slot;
  logic         [   FIFO_PW-1:0] read_bin_next;
  logic         [   FIFO_PW-1:0] read_gray_bin;
  logic                          read_active;
  logic         [   FIFO_PW-1:0] write_gray_core;
  logic                          write_active_core;

  // write side
  // The free slot is loaded in every cycle and only the pointer waits for
  // the write decision, which keeps the decode off the write enables.
  // Loads stop with write_open, because rx_rst clears the synchronized read
  // pointer while the reader may still be taking the entries of a full FIFO.
  always_ff @(posedge rx_clk) begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (write_slot[i] && write_open && fill < FIFO_PW'(FIFO_DEPTH)) begin
        storage[i] <= write_entry;
      end
    end
  end

  dzh_sync_bits #(
      .WIDTH(FIFO_PW + 1)
  ) u_sync_read (
      .clk(rx_clk),
      .rst(rx_rst),
      .d  ({read_active, read_gray}),
      .q  ({read_active_rx, read_gray_rx})
  );

  assign fill       = write_bin - gray_to_bin(read_gray_rx);
  assign write_open = write_active && read_active_rx;

  // restart handshake
  // The pointer is cleared only after the reader has seen write_active low,
  // and write_active rises only after the reader is out of reset with its
  // pointer at zero. Neither side then sees a pointer jump while it reads.
  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      write_state  <= W_HOLD;
      write_timer  <= '0;
      write_active <= 1'b0;
    end else begin
      case (write_state)
        W_HOLD: begin
          write_timer <= write_timer + 3'd1;
          if (write_timer == 3'd7) begin
            write_state <= W_WAIT;
            write_timer <= '0;
          end
        end
        W_WAIT: begin
          if (write_timer != 3'd7) begin
            write_timer <= write_timer + 3'd1;
          end
          if (write_timer >= 3'd3 && read_active_rx && read_gray_rx == '0) begin
            write_state  <= W_ACTIVE;
            write_active <= 1'b1;
          end
        end
        default: begin
          if (!read_active_rx) begin
            write_state  <= W_HOLD;
            write_timer  <= '0;
            write_active <= 1'b0;
          end
        end
      endcase
    end
  end

  // rx_rst leaves the pointer alone, as the reader may still be looking at it
  always_ff @(posedge rx_clk) begin
    if (write_state == W_HOLD && write_timer == 3'd7) begin
      write_bin  <= '0;
      write_gray <= '0;
      write_slot <= FIFO_DEPTH'(1);
    end else if (write) begin
      write_bin  <= write_bin + FIFO_PW'(1);
      write_gray <= bin_to_gray(write_bin + FIFO_PW'(1));
      write_slot <= {write_slot[FIFO_DEPTH-2:0], write_slot[FIFO_DEPTH-1]};
    end
  end

  // read side
  // The reader must not start before it has seen write_active low, so the
  // synchronizer comes out of reset showing it high.
  dzh_sync_bits #(
      .WIDTH(FIFO_PW + 1),
      .RESET_VALUE({1'b1, FIFO_PW'(0)})
  ) u_sync_write (
      .clk(clk),
      .rst(rst),
      .d  ({write_active, write_gray}),
      .q  ({write_active_core, write_gray_core})
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      read_active <= 1'b0;
    end else if (!write_active_core) begin
      read_active <= 1'b1;
    end
  end

  assign read_ok       = read_active && write_active_core;
  assign read_reset    = !write_active_core;
  assign avail         = gray_to_bin(write_gray_core) - read_bin;
  assign read_bin_next = read_bin + FIFO_PW'(take);

  // slots are selected by a one-hot copy of the pointer to keep the address
  // fanout out of the read path
  always_comb begin
    head = '0;
    next = '0;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      head = head | (storage[i] & {$bits(entry_t) {read_slot[i]}});
      next = next | (storage[(i+1)%FIFO_DEPTH] & {$bits(entry_t) {read_slot[i]}});
    end
  end

  // the published pointer moves by at most one entry per cycle
  always_ff @(posedge clk) begin
    if (rst || !read_ok) begin
      read_bin      <= '0;
      read_slot     <= FIFO_DEPTH'(1);
      read_gray_bin <= '0;
      read_gray     <= '0;
    end else begin
      read_bin <= read_bin_next;
      case (take)
        2'd1: read_slot <= {read_slot[FIFO_DEPTH-2:0], read_slot[FIFO_DEPTH-1]};
        2'd2: read_slot <= {read_slot[FIFO_DEPTH-3:0], read_slot[FIFO_DEPTH-1:FIFO_DEPTH-2]};
        default: ;
      endcase
      if (read_gray_bin != read_bin_next) begin
        read_gray_bin <= read_gray_bin + FIFO_PW'(1);
        read_gray     <= bin_to_gray(read_gray_bin + FIFO_PW'(1));
      end
    end
  end

endmodule
