module dzh_risk_bank
  import dzh_pkg::*;
  import dzh_risk_pkg::*;
#(
    parameter int BANK = 0,
    parameter int WB_DEPTH = 8
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           sweep,
    input  logic             [  ROW_W-1:0] sweep_row,
    input  logic                           rd_en,
    input  logic             [  ROW_W-1:0] rd_row,
    output risk_instr_t                    rd_state,
    input  logic             [INSTR_W-1:0] lookup_instr,
    output logic                           lookup_hit,
    output risk_instr_t                    lookup_state,
    input  risk_commit_bus_t               commit,
    output logic                           overflow
);

  localparam int WAIT_W = $clog2(WB_DEPTH + 1);

  // write buffer, an entry lives while a copy still lacks it
  logic        [WB_DEPTH-1:0][        1:0] pending;
  logic        [WB_DEPTH-1:0][INSTR_W-1:0] entry_instr;
  risk_instr_t [WB_DEPTH-1:0]              entry_state;
  logic        [WB_DEPTH-1:0]              in_use;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      in_use[e] = |pending[e];
    end
  end

  // read steering, to the copy with fewer writes waiting
  logic [WAIT_W-1:0] waiting   [2];
  logic              read_copy;
  logic              tie_copy;

  always_comb begin
    waiting[0] = '0;
    waiting[1] = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      waiting[0] += WAIT_W'(pending[e][0]);
      waiting[1] += WAIT_W'(pending[e][1]);
    end
    if (waiting[0] == waiting[1]) begin
      read_copy = tie_copy;
    end else begin
      read_copy = waiting[1] < waiting[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tie_copy <= 1'b0;
    end else if (rd_en) begin
      tie_copy <= !read_copy;
    end
  end

  // drain, each copy writes its lowest waiting entry when not read
  logic        [1:0][WB_DEPTH-1:0] drain;
  logic        [1:0]               drain_any;
  logic        [1:0][   ROW_W-1:0] drain_row;
  risk_instr_t [1:0]               drain_state;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      drain[c] = '0;
      drain_row[c] = '0;
      drain_state[c] = '0;
      for (int e = WB_DEPTH - 1; e >= 0; e--) begin
        if (pending[e][c]) begin
          drain[c] = '0;
          drain[c][e] = 1'b1;
          drain_row[c] = ROW_W'(entry_instr[e] >> 2);
          drain_state[c] = entry_state[e];
        end
      end
      drain_any[c] = |drain[c] && !(rd_en && read_copy == c[0]) && !sweep;
    end
  end

  // entry taken by each commit in trigger order, on control bits only
  logic [WB_DEPTH-1:0][         1:0] pending_next;
  logic [WB_DEPTH-1:0][ INSTR_W-1:0] instr_next;
  logic [ COMMITS-1:0][WB_DEPTH-1:0] take;
  logic                              full_hit;

  always_comb begin
    pending_next = pending;
    instr_next = entry_instr;
    take = '0;
    full_hit = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (drain_any[c]) begin
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (drain[c][e]) begin
            pending_next[e][c] = 1'b0;
          end
        end
      end
    end
    for (int c = 0; c < COMMITS; c++) begin
      if (commit[c].valid && int'(commit[c].instr[1:0]) == BANK) begin
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (take[c] == '0 && |pending_next[e] && instr_next[e] == commit[c].instr) begin
            take[c][e] = 1'b1;
          end
        end
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (take[c] == '0 && !(|pending_next[e])) begin
            take[c][e] = 1'b1;
            instr_next[e] = commit[c].instr;
          end
        end
        for (int e = 0; e < WB_DEPTH; e++) begin
          if (take[c][e]) begin
            pending_next[e] = 2'b11;
          end
        end
        if (take[c] == '0) begin
          full_hit = 1'b1;
        end
      end
    end
  end

  // one state mux per entry, the youngest commit that took it wins
  risk_instr_t [WB_DEPTH-1:0] state_next;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      state_next[e] = entry_state[e];
      for (int c = 0; c < COMMITS; c++) begin
        if (take[c][e]) begin
          state_next[e] = commit[c].state;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      pending <= pending_next;
    end
  end

  always_ff @(posedge clk) begin
    entry_instr <= instr_next;
    entry_state <= state_next;
  end

  assign overflow = full_hit;

  // lookup for the prefetch read of the previous cycle
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_state = entry_state[0];
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (in_use[e] && entry_instr[e] == lookup_instr) begin
        lookup_hit   = 1'b1;
        lookup_state = entry_state[e];
      end
    end
  end

  // two copies with the same contents
  logic        [1:0]            ram_en;
  logic        [1:0]            ram_we;
  logic        [1:0][ROW_W-1:0] ram_addr;
  risk_instr_t [1:0]            ram_wdata;
  risk_instr_t                  ram_rdata   [2];
  logic                         read_copy_q;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (sweep) begin
        ram_en[c]    = 1'b1;
        ram_we[c]    = 1'b1;
        ram_addr[c]  = sweep_row;
        ram_wdata[c] = '0;
      end else if (rd_en && read_copy == c[0]) begin
        ram_en[c]    = 1'b1;
        ram_we[c]    = 1'b0;
        ram_addr[c]  = rd_row;
        ram_wdata[c] = '0;
      end else begin
        ram_en[c]    = drain_any[c];
        ram_we[c]    = 1'b1;
        ram_addr[c]  = drain_row[c];
        ram_wdata[c] = drain_state[c];
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    dzh_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH($bits(risk_instr_t))
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[c]),
        .we   (ram_we[c]),
        .addr (ram_addr[c]),
        .wdata(ram_wdata[c]),
        .rdata(ram_rdata[c])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_copy_q <= read_copy;
    end
  end

  // an entry leaves only when both copies hold it, so a read that misses the
  // buffer finds the latest state in either copy
  assign rd_state = read_copy_q ? ram_rdata[1] : ram_rdata[0];

endmodule
