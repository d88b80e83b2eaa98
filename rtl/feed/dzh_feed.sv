module dzh_feed
  import dzh_pkg::*;
  import dzh_feed_pkg::*;
#(
    parameter int VENUE = 0
) (
    input logic             clk,
    input logic             rst,
          dzh_csr_if.target csr,
          dzh_tbl_if.target tbl,
          dzh_parse_if.snk  line_a,
          dzh_parse_if.snk  line_b,
          dzh_ts_if.user    ts,
          dzh_msg_if.src    msg,
          dzh_hostq_if.feed hostq
);

  localparam int PORT_A = 2 * VENUE;
  localparam int PORT_B = 2 * VENUE + 1;
  localparam int EVENT_SOURCES = 5;

  typedef enum int {
    CNT_DUPLICATES,
    CNT_GAPS,
    CNT_MALFORMED,
    CNT_UNKNOWN,
    CNT_DROPPED,
    CNT_TAINTED,
    CNT_EVENTS_LOST,
    CNT_MESSAGES,
    CNT_PACKETS,
    CNT_TOTAL
  } counter_e;

  // lines
  dzh_feed_beat_t head_line[2];
  logic [1:0] take_line;
  logic [1:0] done_line;
  logic [1:0] drop_line;
  logic [1:0] full_line;
  logic [1:0] empty_line;
  dzh_verdict_t verdict_line[2];
  dzh_settle_t settle_line[2];
  dzh_link_t link_line[2];

  assign verdict_line[0] = line_a.verdict;
  assign verdict_line[1] = line_b.verdict;
  assign settle_line[0] = line_a.settle;
  assign settle_line[1] = line_b.settle;
  assign link_line[0] = line_a.link;
  assign link_line[1] = line_b.link;

  dzh_feed_line u_line_a (
      .clk    (clk),
      .rst    (rst),
      .payload(line_a.payload),
      .verdict(line_a.verdict),
      .settle (line_a.settle),
      .rx_ts  (ts.rx_ts[PORT_A]),
      .head   (head_line[0]),
      .take   (take_line[0]),
      .done   (done_line[0]),
      .drop   (drop_line[0]),
      .full   (full_line[0]),
      .empty  (empty_line[0])
  );

  dzh_feed_line u_line_b (
      .clk    (clk),
      .rst    (rst),
      .payload(line_b.payload),
      .verdict(line_b.verdict),
      .settle (line_b.settle),
      .rx_ts  (ts.rx_ts[PORT_B]),
      .head   (head_line[1]),
      .take   (take_line[1]),
      .done   (done_line[1]),
      .drop   (drop_line[1]),
      .full   (full_line[1]),
      .empty  (empty_line[1])
  );

  // arbitration
  logic enable;
  logic [CSR_DW-1:0] hold;
  logic busy;
  logic [SEQ_W-1:0] expected;
  logic walk_take;
  logic walk_done;
  logic sel;
  dzh_feed_beat_t head;
  logic accept;
  logic accept_gap;
  logic [1:0] arb_duplicate;
  logic [1:0] arb_drop;
  logic [1:0] arb_short;
  logic [1:0] waiting;

  dzh_feed_arb u_arb (
      .clk            (clk),
      .rst            (rst),
      .head_line      (head_line),
      .link           (link_line),
      .full           (full_line),
      .empty          (empty_line),
      .enable         (enable),
      .hold           (hold),
      .expected       (expected),
      .busy           (busy),
      .walk_take      (walk_take),
      .walk_done      (walk_done),
      .sel            (sel),
      .head           (head),
      .accept         (accept),
      .accept_gap     (accept_gap),
      .take           (take_line),
      .done           (done_line),
      .count_duplicate(arb_duplicate),
      .count_drop     (arb_drop),
      .count_short    (arb_short),
      .waiting        (waiting)
  );

  // templates
  logic commit;
  logic commit_pending;
  logic [TYPE_W-1:0] lookup_type;
  dzh_msg_type_t type_entry;
  dzh_field_desc_t [NUM_SLOTS-1:0] desc;

  dzh_feed_tbl #(
      .VENUE(VENUE)
  ) u_tbl (
      .clk        (clk),
      .rst        (rst),
      .req        (tbl.req),
      .rsp        (tbl.rsp[TBL_T_FEED+VENUE]),
      .commit     (commit),
      .lookup_type(lookup_type),
      .type_entry (type_entry),
      .desc       (desc)
  );

  // decoder
  logic expected_load;
  logic [SEQ_W-1:0] expected_value;
  dzh_feed_entry_t entry;
  logic entry_valid;
  logic pop;
  logic walk_active;
  dzh_feed_walk_t walk;
  dzh_feed_event_t events[EVENT_SOURCES];
  logic count_malformed;
  logic count_unknown;
  logic count_message;
  logic count_packet;

  dzh_feed_intake u_intake (
      .clk           (clk),
      .rst           (rst),
      .head          (head),
      .take          (walk_take),
      .done          (walk_done),
      .accept        (accept),
      .accept_gap    (accept_gap),
      .commit_pending(commit_pending),
      .commit        (commit),
      .busy          (busy),
      .walk_active   (walk_active),
      .pop           (pop),
      .verdict       (verdict_line),
      .settle        (settle_line),
      .entry         (entry),
      .entry_valid   (entry_valid)
  );

  dzh_feed_walk #(
      .VENUE(VENUE)
  ) u_walk (
      .clk               (clk),
      .rst               (rst),
      .entry             (entry),
      .entry_valid       (entry_valid),
      .pop               (pop),
      .active            (walk_active),
      .stall             (msg.stall),
      .lookup_type       (lookup_type),
      .type_entry        (type_entry),
      .desc              (desc),
      .verdict           (verdict_line),
      .settle            (settle_line),
      .expected_load     (expected_load),
      .expected_value    (expected_value),
      .expected          (expected),
      .walk              (walk),
      .gap_event         (events[0]),
      .malformed_event   (events[1]),
      .tainted_event     (events[2]),
      .late_tainted_event(events[3:4]),
      .count_malformed   (count_malformed),
      .count_unknown     (count_unknown),
      .count_message     (count_message),
      .count_packet      (count_packet)
  );

  dzh_feed_extract u_extract (
      .clk (clk),
      .rst (rst),
      .walk(walk),
      .msg (msg.msg)
  );

  logic [$clog2(EVENT_SOURCES+1)-1:0] events_lost;

  dzh_feed_event_queue #(
      .SOURCES(EVENT_SOURCES)
  ) u_event_queue (
      .clk (clk),
      .rst (rst),
      .push(events),
      .out (hostq.event_in[VENUE]),
      .lost(events_lost)
  );

  // registers
  logic [CSR_AW-1:0] reg_ofs;
  logic reg_hit;
  logic reg_write;
  logic [CSR_DW-1:0] staged_lo;
  logic [CSR_DW-1:0] snapshot_hi;
  logic expected_read;
  logic [CSR_AW-1:0] read_addr;
  logic [CSR_AW-1:0] read_ofs;
  logic [CSR_DW-1:0] read_value;
  logic [CSR_DW-1:0] counter[CNT_TOTAL];
  logic [CNT_TOTAL-1:0][2:0] counter_add;
  logic [CNT_TOTAL-1:0][2:0] counter_add_q;
  logic [CNT_TOTAL-1:0][2:0] walk_add;

  assign reg_ofs = csr.req.addr - dzh_regs_pkg::venue_addr(8'(VENUE), dzh_regs_pkg::FEED_BLOCK);
  assign reg_hit = csr.req.valid && csr.req.addr >= dzh_regs_pkg::venue_addr(
      8'(VENUE), dzh_regs_pkg::FEED_BLOCK
  ) && reg_ofs[CSR_AW-1:7] == '0;
  assign reg_write = reg_hit && csr.req.write;
  assign expected_load = reg_write && reg_ofs == dzh_regs_pkg::FEED_EXPECTED_HI;
  assign expected_value = {csr.req.wdata, staged_lo};

  always_ff @(posedge clk) begin
    if (rst) begin
      enable <= 1'b0;
      hold <= dzh_regs_pkg::FEED_HOLD_RESET;
      commit_pending <= 1'b0;
      staged_lo <= '0;
    end else begin
      if (reg_write && reg_ofs == dzh_regs_pkg::FEED_CTRL) begin
        enable <= csr.req.wdata[dzh_regs_pkg::FEED_CTRL_ENABLE_LSB];
      end
      if (reg_write && reg_ofs == dzh_regs_pkg::FEED_HOLD) begin
        hold <= csr.req.wdata;
      end
      if (reg_write && reg_ofs == dzh_regs_pkg::FEED_EXPECTED_LO) begin
        staged_lo <= csr.req.wdata;
      end
      if (reg_write && reg_ofs == dzh_regs_pkg::FEED_COMMIT &&
          csr.req.wdata[dzh_regs_pkg::FEED_COMMIT_GO_LSB]) begin
        commit_pending <= 1'b1;
      end else if (commit) begin
        commit_pending <= 1'b0;
      end
    end
  end

  // Counter steps are registered once, to keep the counter adders off the arbiter and line
  // paths. The walker's steps and events arrive registered already.
  always_comb begin
    counter_add = '0;
    counter_add[CNT_DUPLICATES] = 3'(arb_duplicate[0]) + 3'(arb_duplicate[1]);
    counter_add[CNT_MALFORMED] = 3'(arb_short[0]) + 3'(arb_short[1]);
    counter_add[CNT_DROPPED] = 3'(arb_drop[0]) + 3'(arb_drop[1]) + 3'(drop_line[0]) +
        3'(drop_line[1]);
    counter_add[CNT_EVENTS_LOST] = events_lost;

    walk_add = '0;
    walk_add[CNT_GAPS] = 3'(events[0].valid);
    walk_add[CNT_MALFORMED] = 3'(count_malformed);
    walk_add[CNT_UNKNOWN] = 3'(count_unknown);
    walk_add[CNT_TAINTED] = 3'(events[2].valid) + 3'(events[3].valid) + 3'(events[4].valid);
    walk_add[CNT_MESSAGES] = 3'(count_message);
    walk_add[CNT_PACKETS] = 3'(count_packet);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(CNT_TOTAL); i++) begin
      if (rst) begin
        counter[i] <= '0;
        counter_add_q[i] <= '0;
      end else begin
        counter[i] <= counter[i] + CSR_DW'(counter_add_q[i]) + CSR_DW'(walk_add[i]);
        counter_add_q[i] <= counter_add[i];
      end
    end
  end

  dzh_csr_read u_csr_read (
      .clk       (clk),
      .rst       (rst),
      .req       (csr.req),
      .read_addr (read_addr),
      .read_value(read_value),
      .rdata     (csr.rdata[CSR_T_FEED+VENUE])
  );

  assign read_ofs = read_addr - dzh_regs_pkg::venue_addr(8'(VENUE), dzh_regs_pkg::FEED_BLOCK);

  // Take the upper half of E in the cycle that EXPECTED_LO is decoded, so that both halves come
  // from one value of E.
  always_ff @(posedge clk) begin
    if (rst) begin
      expected_read <= 1'b0;
      snapshot_hi   <= '0;
    end else begin
      expected_read <= reg_hit && !csr.req.write && reg_ofs == dzh_regs_pkg::FEED_EXPECTED_LO;
      if (expected_read) begin
        snapshot_hi <= expected[63:32];
      end
    end
  end

  always_comb begin
    read_value = '0;
    case (read_ofs)
      dzh_regs_pkg::FEED_CTRL: read_value[dzh_regs_pkg::FEED_CTRL_ENABLE_LSB] = enable;
      dzh_regs_pkg::FEED_STATUS: begin
        read_value[dzh_regs_pkg::FEED_STATUS_COMMIT_PENDING_LSB] = commit_pending;
        read_value[dzh_regs_pkg::FEED_STATUS_WAITING_A_LSB] = waiting[0];
        read_value[dzh_regs_pkg::FEED_STATUS_WAITING_B_LSB] = waiting[1];
        read_value[dzh_regs_pkg::FEED_STATUS_LINE_LSB] = sel;
      end
      dzh_regs_pkg::FEED_HOLD: read_value = hold;
      dzh_regs_pkg::FEED_EXPECTED_LO: read_value = expected[31:0];
      dzh_regs_pkg::FEED_EXPECTED_HI: read_value = snapshot_hi;
      dzh_regs_pkg::FEED_DUPLICATES: read_value = counter[CNT_DUPLICATES];
      dzh_regs_pkg::FEED_GAPS: read_value = counter[CNT_GAPS];
      dzh_regs_pkg::FEED_MALFORMED: read_value = counter[CNT_MALFORMED];
      dzh_regs_pkg::FEED_UNKNOWN: read_value = counter[CNT_UNKNOWN];
      dzh_regs_pkg::FEED_DROPPED: read_value = counter[CNT_DROPPED];
      dzh_regs_pkg::FEED_TAINTED: read_value = counter[CNT_TAINTED];
      dzh_regs_pkg::FEED_EVENTS_LOST: read_value = counter[CNT_EVENTS_LOST];
      dzh_regs_pkg::FEED_MESSAGES: read_value = counter[CNT_MESSAGES];
      dzh_regs_pkg::FEED_PACKETS: read_value = counter[CNT_PACKETS];
      default: ;
    endcase
  end

endmodule
