module dzh_host_tb;
  import dzh_pkg::*;
  import dzh_regs_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [15:0] STUB_BASE = 16'h4000;
  localparam logic [15:0] STUB_STRIDE = 16'h0010;
  localparam logic [15:0] UNOWNED_BASE = 16'h7000;
  localparam logic [7:0] LOG_STATUS_TYPE = 8'h02;

  logic        clk = 1'b0;
  logic        rst;
  int unsigned cycle = 0;
  int unsigned watchdog_limit = 400000;
  int unsigned errors = 0;
  string       test_name;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  bit finished = 1'b0;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("watchdog expired at cycle %0d", cycle);
      finished = 1'b1;
      $display("TEST FAILED");
      $finish;
    end
  end

  // every bound checker counts its own failed assertions
  function automatic int unsigned checker_failures();
    int unsigned total = u_dut.u_chk.failures;
    total += u_dut.u_slow.g_port[0].u_port.u_chk.failures;
    return total;
  endfunction

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port_checker
    always @(posedge clk) begin
      if (u_dut.u_slow.g_port[p].u_port.u_chk.failures != 0 && !finished) begin
        $display("assertion failed in the slow-path checker of port %0d", p);
        finished = 1'b1;
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // an assertion stops the run before the verdict
  final begin
    if (!finished) begin
      $display("TEST FAILED");
    end
  end

  always @(posedge clk) begin
    if (checker_failures() != 0 && !finished) begin
      $display("assertion failed in the host checker");
      finished = 1'b1;
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // device under test
  logic                s_axil_awvalid;
  logic                s_axil_awready;
  logic [  CSR_AW-1:0] s_axil_awaddr;
  logic [         2:0] s_axil_awprot;
  logic                s_axil_wvalid;
  logic                s_axil_wready;
  logic [  CSR_DW-1:0] s_axil_wdata;
  logic [CSR_DW/8-1:0] s_axil_wstrb;
  logic                s_axil_bvalid;
  logic                s_axil_bready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_arvalid;
  logic                s_axil_arready;
  logic [  CSR_AW-1:0] s_axil_araddr;
  logic [         2:0] s_axil_arprot;
  logic                s_axil_rvalid;
  logic                s_axil_rready;
  logic [  CSR_DW-1:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axis_txi_tvalid;
  logic                s_axis_txi_tready;
  logic [ AXIS_DW-1:0] s_axis_txi_tdata;
  logic [ AXIS_KW-1:0] s_axis_txi_tkeep;
  logic                s_axis_txi_tlast;
  logic                m_axis_slow_tvalid;
  logic                m_axis_slow_tready;
  logic [ AXIS_DW-1:0] m_axis_slow_tdata;
  logic [ AXIS_KW-1:0] m_axis_slow_tkeep;
  logic                m_axis_slow_tlast;
  logic                m_axis_log_tvalid;
  logic                m_axis_log_tready;
  logic [ AXIS_DW-1:0] m_axis_log_tdata;
  logic [ AXIS_KW-1:0] m_axis_log_tkeep;
  logic                m_axis_log_tlast;
  logic                m_axis_event_tvalid;
  logic                m_axis_event_tready;
  logic [ AXIS_DW-1:0] m_axis_event_tdata;
  logic [ AXIS_KW-1:0] m_axis_event_tkeep;
  logic                m_axis_event_tlast;
  logic                m_axis_reject_tvalid;
  logic                m_axis_reject_tready;
  logic [ AXIS_DW-1:0] m_axis_reject_tdata;
  logic [ AXIS_KW-1:0] m_axis_reject_tkeep;
  logic                m_axis_reject_tlast;

  dzh_csr_if u_csr ();
  dzh_tbl_if u_tbl ();
  dzh_hostq_if u_hostq ();
  dzh_ts_if u_ts ();

  dzh_host u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axis_txi_tvalid   (s_axis_txi_tvalid),
      .s_axis_txi_tready   (s_axis_txi_tready),
      .s_axis_txi_tdata    (s_axis_txi_tdata),
      .s_axis_txi_tkeep    (s_axis_txi_tkeep),
      .s_axis_txi_tlast    (s_axis_txi_tlast),
      .m_axis_slow_tvalid  (m_axis_slow_tvalid),
      .m_axis_slow_tready  (m_axis_slow_tready),
      .m_axis_slow_tdata   (m_axis_slow_tdata),
      .m_axis_slow_tkeep   (m_axis_slow_tkeep),
      .m_axis_slow_tlast   (m_axis_slow_tlast),
      .m_axis_log_tvalid   (m_axis_log_tvalid),
      .m_axis_log_tready   (m_axis_log_tready),
      .m_axis_log_tdata    (m_axis_log_tdata),
      .m_axis_log_tkeep    (m_axis_log_tkeep),
      .m_axis_log_tlast    (m_axis_log_tlast),
      .m_axis_event_tvalid (m_axis_event_tvalid),
      .m_axis_event_tready (m_axis_event_tready),
      .m_axis_event_tdata  (m_axis_event_tdata),
      .m_axis_event_tkeep  (m_axis_event_tkeep),
      .m_axis_event_tlast  (m_axis_event_tlast),
      .m_axis_reject_tvalid(m_axis_reject_tvalid),
      .m_axis_reject_tready(m_axis_reject_tready),
      .m_axis_reject_tdata (m_axis_reject_tdata),
      .m_axis_reject_tkeep (m_axis_reject_tkeep),
      .m_axis_reject_tlast (m_axis_reject_tlast),
      .csr                 (u_csr),
      .tbl                 (u_tbl),
      .hostq               (u_hostq),
      .ts                  (u_ts)
  );

  // bus functional models
  dzh_axil_master_bfm u_axil (
      .clk    (clk),
      .cycle  (cycle),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  dzh_axis_src_bfm #(
      .NAME("txi")
  ) u_txi_src (
      .clk   (clk),
      .tvalid(s_axis_txi_tvalid),
      .tready(s_axis_txi_tready),
      .tdata (s_axis_txi_tdata),
      .tkeep (s_axis_txi_tkeep),
      .tlast (s_axis_txi_tlast)
  );

  logic               txi_ready;
  logic               log_valid;
  logic [AXIS_DW-1:0] log_data;
  logic [AXIS_KW-1:0] log_keep;
  logic               log_last;

  assign u_hostq.txi_ready = txi_ready;
  assign u_hostq.log_beat = '{
          tvalid: log_valid,
          tlast: log_last,
          tkeep: log_keep,
          tdata: log_data
      };

  // order unit stand-in: takes host frames, sends log records
  dzh_axis_snk_bfm u_txi_snk (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(u_hostq.txi_beat.tvalid),
      .tready(txi_ready),
      .tdata (u_hostq.txi_beat.tdata),
      .tkeep (u_hostq.txi_beat.tkeep),
      .tlast (u_hostq.txi_beat.tlast)
  );

  dzh_axis_src_bfm #(
      .NAME("log")
  ) u_log_src (
      .clk   (clk),
      .tvalid(log_valid),
      .tready(1'b1),
      .tdata (log_data),
      .tkeep (log_keep),
      .tlast (log_last)
  );

  dzh_axis_snk_bfm u_log_snk (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(m_axis_log_tvalid),
      .tready(m_axis_log_tready),
      .tdata (m_axis_log_tdata),
      .tkeep (m_axis_log_tkeep),
      .tlast (m_axis_log_tlast)
  );

  dzh_axis_snk_bfm u_slow_snk (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(m_axis_slow_tvalid),
      .tready(m_axis_slow_tready),
      .tdata (m_axis_slow_tdata),
      .tkeep (m_axis_slow_tkeep),
      .tlast (m_axis_slow_tlast)
  );

  dzh_axis_snk_bfm u_event_snk (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(m_axis_event_tvalid),
      .tready(m_axis_event_tready),
      .tdata (m_axis_event_tdata),
      .tkeep (m_axis_event_tkeep),
      .tlast (m_axis_event_tlast)
  );

  dzh_axis_snk_bfm u_reject_snk (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(m_axis_reject_tvalid),
      .tready(m_axis_reject_tready),
      .tdata (m_axis_reject_tdata),
      .tkeep (m_axis_reject_tkeep),
      .tlast (m_axis_reject_tlast)
  );

  // decision path sources, quiet unless a test drives them
  dzh_reject_t     reject_in [  RISK_LANES];
  dzh_feed_event_t event_in  [NUM_VENUES+1];
  dzh_frame_beat_t slow_in   [   NUM_PORTS];
  dzh_verdict_t    verdict_in[   NUM_PORTS];
  dzh_settle_t     settle_in [   NUM_PORTS];
  logic            mark_in   [   NUM_PORTS];
  logic [TS_W-1:0] stamp_in  [   NUM_PORTS];

  initial begin
    foreach (mark_in[i]) mark_in[i] = 1'b0;
    foreach (stamp_in[i]) stamp_in[i] = '0;
    foreach (reject_in[i]) reject_in[i] = '0;
    foreach (event_in[i]) event_in[i] = '0;
    foreach (slow_in[i]) slow_in[i] = '0;
    foreach (verdict_in[i]) verdict_in[i] = '0;
    foreach (settle_in[i]) settle_in[i] = '0;
  end

  for (genvar i = 0; i < RISK_LANES; i++) begin : g_reject_in
    assign u_hostq.reject[i] = reject_in[i];
  end
  for (genvar i = 0; i < NUM_VENUES + 1; i++) begin : g_event_in
    assign u_hostq.event_in[i] = event_in[i];
  end
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_slow_in
    assign u_hostq.slow[i] = slow_in[i];
    assign u_hostq.verdict[i] = verdict_in[i];
    assign u_hostq.settle[i] = settle_in[i];
    assign u_ts.rx_mark[i] = mark_in[i];
    assign u_ts.rx_ts[i] = stamp_in[i];
    assign u_ts.tx_ts[i] = '0;
    assign u_ts.rx_sof[i] = 1'b0;
    assign u_ts.tx_sof[i] = 1'b0;
  end
  assign u_ts.now = '0;

  // csr target stand-ins: target t owns four registers from STUB_BASE + t * STUB_STRIDE, returns
  // a fresh random value for each read of them and random noise in cycles that carry no read data
  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } csr_access_t;

  csr_access_t csr_requests[$];
  logic [31:0] csr_read_values[$];

  function automatic int csr_owner(input logic [15:0] addr);
    if (addr >= STUB_BASE && addr < STUB_BASE + 16'(CSR_TARGETS) * STUB_STRIDE) begin
      return int'((addr - STUB_BASE) / STUB_STRIDE);
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst && u_csr.req.valid) begin
      csr_requests.push_back('{u_csr.req.write, u_csr.req.addr, u_csr.req.wdata});
    end
  end

  for (genvar t = 0; t < CSR_TARGETS; t++) begin : g_csr_target
    dzh_csr_req_t stage[CSR_READ_LAT];
    logic [31:0] value[CSR_READ_LAT];
    logic [31:0] noise;

    always @(posedge clk) begin
      stage[0] <= rst ? '0 : u_csr.req;
      value[0] <= $urandom;
      for (int s = 1; s < CSR_READ_LAT; s++) begin
        stage[s] <= rst ? '0 : stage[s-1];
        value[s] <= value[s-1];
      end
      noise <= $urandom;
      if (!rst && stage[CSR_READ_LAT-1].valid && !stage[CSR_READ_LAT-1].write && csr_owner(
              stage[CSR_READ_LAT-1].addr
          ) == t) begin
        csr_read_values.push_back(value[CSR_READ_LAT-1]);
      end
    end

    always_comb begin
      if (stage[CSR_READ_LAT-1].valid && !stage[CSR_READ_LAT-1].write) begin
        u_csr.rdata[t] = (csr_owner(stage[CSR_READ_LAT-1].addr) == t) ? value[CSR_READ_LAT-1] : '0;
      end else begin
        u_csr.rdata[t] = noise;
      end
    end
  end

  // table target stand-ins: target t owns table id t + 1, answers after a random delay, and
  // drives random rdata whenever it does not ack
  logic         [TBL_DW-1:0] tbl_mem              [bit [TBL_ID_W+TBL_IDX_W-1:0]];
  int unsigned               tbl_delay_min = 0;
  int unsigned               tbl_delay_max = 20;
  int                        tbl_delay_fixed = -1;
  int unsigned               tbl_requests = 0;
  bit                        tbl_stray = 1'b0;
  dzh_tbl_req_t              tbl_seen;

  function automatic logic [TBL_DW-1:0] random_entry();
    logic [TBL_DW-1:0] entry;
    for (int w = 0; w < TBL_DW / 32; w++) begin
      entry[w*32+:32] = $urandom;
    end
    return entry;
  endfunction

  function automatic logic [TBL_DW-1:0] tbl_entry(input logic [TBL_ID_W-1:0] table_id,
                                                  input logic [TBL_IDX_W-1:0] index);
    if (!tbl_mem.exists({table_id, index})) begin
      tbl_mem[{table_id, index}] = random_entry();
    end
    return tbl_mem[{table_id, index}];
  endfunction

  for (genvar t = 0; t < TBL_TARGETS; t++) begin : g_tbl_target
    bit           pending;
    int unsigned  countdown;
    dzh_tbl_req_t held;

    initial pending = 1'b0;

    always @(negedge clk) begin
      u_tbl.rsp[t].ack   = 1'b0;
      u_tbl.rsp[t].rdata = random_entry();
      if (rst) begin
        pending = 1'b0;
      end else begin
        if (u_tbl.req.valid && int'(u_tbl.req.table_id) == t + 1) begin
          if (pending) begin
            fail($sformatf("table target %0d got a request while one was pending", t));
          end
          tbl_requests++;
          tbl_seen = u_tbl.req;
          held = u_tbl.req;
          pending = 1'b1;
          countdown = (tbl_delay_fixed >= 0) ? tbl_delay_fixed :
              $urandom_range(tbl_delay_max, tbl_delay_min);
        end
        if (pending) begin
          if (countdown == 0) begin
            u_tbl.rsp[t].ack = 1'b1;
            if (held.write) begin
              tbl_mem[{held.table_id, held.index}] = held.wdata;
            end else begin
              u_tbl.rsp[t].rdata = tbl_entry(held.table_id, held.index);
            end
            pending = 1'b0;
          end else begin
            countdown--;
          end
        end else if (t == 0 && tbl_stray) begin
          u_tbl.rsp[t].ack = 1'b1;
          tbl_stray = 1'b0;
        end
      end
    end
  end

  // host register model, from the generated register map
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_WO
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     mask;
    logic [31:0]     reset;
  } reg_desc_t;

  reg_desc_t          reg_map                [$];
  logic        [31:0] reg_model              [logic [15:0]];
  int unsigned        model_log_records = 0;
  int unsigned        model_log_credits = 0;
  int unsigned        model_txi_frames = 0;
  int unsigned        model_rej_records = 0;
  int unsigned        model_rej_lost = 0;
  int unsigned        model_evt_records = 0;
  int unsigned        model_evt_merged = 0;
  int unsigned        model_evt_lost = 0;
  int unsigned        model_slow_frames = 0;
  int unsigned        model_slow_dropped = 0;
  int unsigned        model_tbl_dropped = 0;
  int unsigned        model_tbl_timeouts = 0;
  bit                 model_tbl_error = 1'b0;

  function automatic logic [31:0] build_value();
    logic [31:0] value = '0;
    value[HOST_BUILD_VENUES_LSB+:HOST_BUILD_VENUES_W] = HOST_BUILD_VENUES_W'(BUILD.venues);
    value[HOST_BUILD_ORDER_PORTS_LSB+:HOST_BUILD_ORDER_PORTS_W] =
        HOST_BUILD_ORDER_PORTS_W'(BUILD.order_ports);
    value[HOST_BUILD_SESSIONS_LSB+:HOST_BUILD_SESSIONS_W] = HOST_BUILD_SESSIONS_W'(BUILD.sessions);
    value[HOST_BUILD_RATE_25G_LSB] = BUILD.rate_25g != 0;
    return value;
  endfunction

  function automatic void model_reset();
    reg_map.delete();
    reg_map.push_back('{HOST_ID, ACC_RO, '1, HOST_ID_RESET});
    reg_map.push_back('{HOST_VERSION, ACC_RO, '1, HOST_VERSION_RESET});
    reg_map.push_back('{HOST_BUILD, ACC_RO, '1, build_value()});
    reg_map.push_back('{HOST_SCRATCH, ACC_RW, '1, HOST_SCRATCH_RESET});
    reg_map.push_back('{HOST_TBL_DATA0, ACC_RW, '1, HOST_TBL_DATA0_RESET});
    reg_map.push_back('{HOST_TBL_DATA1, ACC_RW, '1, HOST_TBL_DATA1_RESET});
    reg_map.push_back('{HOST_TBL_DATA2, ACC_RW, '1, HOST_TBL_DATA2_RESET});
    reg_map.push_back('{HOST_TBL_DATA3, ACC_RW, '1, HOST_TBL_DATA3_RESET});
    reg_map.push_back('{HOST_TBL_DATA4, ACC_RW, '1, HOST_TBL_DATA4_RESET});
    reg_map.push_back('{HOST_TBL_DATA5, ACC_RW, '1, HOST_TBL_DATA5_RESET});
    reg_map.push_back('{HOST_TBL_DATA6, ACC_RW, '1, HOST_TBL_DATA6_RESET});
    reg_map.push_back('{HOST_TBL_DATA7, ACC_RW, '1, HOST_TBL_DATA7_RESET});
    reg_map.push_back('{HOST_TBL_CMD, ACC_WO, '0, HOST_TBL_CMD_RESET});
    reg_map.push_back('{HOST_TBL_STATUS, ACC_RO, '1, HOST_TBL_STATUS_RESET});
    reg_map.push_back('{HOST_TBL_TIMEOUT, ACC_RW,
                      32'((64'd1 << HOST_TBL_TIMEOUT_CYCLES_W) - 1) << HOST_TBL_TIMEOUT_CYCLES_LSB,
                      HOST_TBL_TIMEOUT_RESET});
    reg_map.push_back('{HOST_LOG_RECORDS, ACC_RO, '1, HOST_LOG_RECORDS_RESET});
    reg_map.push_back('{HOST_LOG_CREDITS, ACC_RO, '1, HOST_LOG_CREDITS_RESET});
    reg_map.push_back('{HOST_TXI_FRAMES, ACC_RO, '1, HOST_TXI_FRAMES_RESET});
    reg_map.push_back('{HOST_REJ_RECORDS, ACC_RO, '1, HOST_REJ_RECORDS_RESET});
    reg_map.push_back('{HOST_REJ_LOST, ACC_RO, '1, HOST_REJ_LOST_RESET});
    reg_map.push_back('{HOST_EVT_RECORDS, ACC_RO, '1, HOST_EVT_RECORDS_RESET});
    reg_map.push_back('{HOST_EVT_MERGED, ACC_RO, '1, HOST_EVT_MERGED_RESET});
    reg_map.push_back('{HOST_EVT_LOST, ACC_RO, '1, HOST_EVT_LOST_RESET});
    reg_map.push_back('{HOST_SLOW_FRAMES, ACC_RO, '1, HOST_SLOW_FRAMES_RESET});
    reg_map.push_back('{HOST_SLOW_DROPPED, ACC_RO, '1, HOST_SLOW_DROPPED_RESET});
    reg_model.delete();
    foreach (reg_map[i]) reg_model[reg_map[i].addr] = reg_map[i].reset;
    model_log_records = 0;
    model_log_credits = 0;
    model_txi_frames = 0;
    model_rej_records = 0;
    model_rej_lost = 0;
    model_evt_records = 0;
    model_evt_merged = 0;
    model_evt_lost = 0;
    model_slow_frames = 0;
    model_slow_dropped = 0;
    model_tbl_dropped = 0;
    model_tbl_timeouts = 0;
    model_tbl_error = 1'b0;
  endfunction

  function automatic int reg_index(input logic [15:0] addr);
    foreach (reg_map[i]) begin
      if (reg_map[i].addr == addr) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned saturate(input int unsigned value);
    return (value > 255) ? 255 : value;
  endfunction

  // expected read value of a host register, with the live fields the model follows
  function automatic logic [31:0] model_read(input logic [15:0] addr);
    int index = reg_index(addr);
    if (index < 0 || reg_map[index].access == ACC_WO) return '0;
    case (addr)
      HOST_LOG_RECORDS: return model_log_records;
      HOST_LOG_CREDITS: return model_log_credits;
      HOST_TXI_FRAMES: return model_txi_frames;
      HOST_REJ_RECORDS: return model_rej_records;
      HOST_REJ_LOST: return model_rej_lost;
      HOST_EVT_RECORDS: return model_evt_records;
      HOST_EVT_MERGED: return model_evt_merged;
      HOST_EVT_LOST: return model_evt_lost;
      HOST_SLOW_FRAMES: return model_slow_frames;
      HOST_SLOW_DROPPED: return model_slow_dropped;
      HOST_TBL_STATUS: begin
        logic [31:0] value = '0;
        value[HOST_TBL_STATUS_ERROR_LSB] = model_tbl_error;
        value[HOST_TBL_STATUS_DROPPED_LSB+:HOST_TBL_STATUS_DROPPED_W] =
            HOST_TBL_STATUS_DROPPED_W'(saturate(model_tbl_dropped));
        value[HOST_TBL_STATUS_TIMEOUTS_LSB+:HOST_TBL_STATUS_TIMEOUTS_W] =
            HOST_TBL_STATUS_TIMEOUTS_W'(saturate(model_tbl_timeouts));
        return value;
      end
      default: return reg_model[addr];
    endcase
  endfunction

  function automatic logic [1:0] model_write(input logic [15:0] addr, input logic [31:0] data);
    int index;
    if (addr >= HOST_BLOCK + 16'h0100) return OKAY;
    index = reg_index(addr);
    if (index < 0 || reg_map[index].access == ACC_RO) return SLVERR;
    if (reg_map[index].access == ACC_RW) reg_model[addr] = data & reg_map[index].mask;
    return OKAY;
  endfunction

  // register access helpers
  // requests on the CSR and table buses against the accesses the tasks made. An access cut short
  // by a reset or a disabled thread may or may not have reached the bus, so it only widens the
  // range allowed.
  int unsigned csr_taken = 0;
  int unsigned tbl_taken = 0;
  int unsigned csr_expected = 0;
  int unsigned csr_unsure = 0;
  int unsigned tbl_commands = 0;
  int unsigned tbl_unsure = 0;
  int unsigned tbl_dropped_total = 0;

  always @(posedge clk) begin
    if (!rst && u_csr.req.valid === 1'b1) csr_taken++;
    if (!rst && u_tbl.req.valid === 1'b1) tbl_taken++;
  end

  function automatic bit is_tbl_cmd(input logic [15:0] addr);
    return addr[15:2] == HOST_TBL_CMD[15:2];
  endfunction

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    csr_unsure++;
    if (is_tbl_cmd(addr)) tbl_unsure++;
    u_axil.write(addr, data, resp);
    csr_unsure--;
    if (is_tbl_cmd(addr)) tbl_unsure--;
    if (resp === OKAY) begin
      csr_expected++;
      if (is_tbl_cmd(addr)) tbl_commands++;
    end
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    csr_unsure++;
    u_axil.read(addr, data, resp);
    csr_unsure--;
    csr_expected++;
  endtask

  task automatic check_bus_counts();
    int unsigned tbl_expected = tbl_commands - tbl_dropped_total;
    $display("csr requests expected %0d (%0d more possible), taken %0d", csr_expected, csr_unsure,
             csr_taken);
    $display("table requests expected %0d (%0d more possible), taken %0d", tbl_expected,
             tbl_unsure, tbl_taken);
    if (csr_taken < csr_expected || csr_taken > csr_expected + csr_unsure) begin
      fail("csr requests taken differ from the accesses made");
    end
    if (tbl_taken < tbl_expected || tbl_taken > tbl_expected + tbl_unsure) begin
      fail("table requests taken differ from the commands accepted");
    end
    if (u_txi_src.differences() + u_log_src.differences() != 0) begin
      fail("stream beats taken differ from the beats sent");
    end
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp = OKAY);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    if (resp !== expect_resp) begin
      fail($sformatf("write %h: bresp %b, expected %b", addr, resp, expect_resp));
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY) begin
      fail($sformatf("read %h: rresp %b", addr, resp));
    end
  endtask

  task automatic reg_check(input logic [15:0] addr, input logic [31:0] expect_data);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expect_data) begin
      fail($sformatf("read %h: %h, expected %h", addr, data, expect_data));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst = 1'b1;
    repeat (length) @(negedge clk);
    rst = 1'b0;
  endtask

  // tests
  `include "dzh_host_tests.svh"

  initial begin
    rst = 1'b1;
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "none";
    end
    repeat (4) @(negedge clk);
    case (test_name)
      "regs": test_regs();
      "csr": test_csr();
      "tbl": test_tbl();
      "tbl_timeout": test_tbl_timeout();
      "log": test_log();
      "txi": test_txi();
      "reset": test_reset();
      "reject": test_reject();
      "event": test_event();
      "slow": test_slow();
      "slow_settle": test_slow_settle();
      "slow_same_cycle": test_slow_same_cycle();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    finished = 1'b1;
    errors += checker_failures();
    check_bus_counts();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
