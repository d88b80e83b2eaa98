// staging registers as the testbench last wrote or read them
logic [TBL_DW/32-1:0][31:0] stage_model;

// order log bookkeeping, with the longest copy record the host allows
localparam int LOG_COPY_BEATS = 6;
typedef struct packed {
  logic [AXIS_DW-1:0] data;
  logic [AXIS_KW-1:0] keep;
  logic               last;
} beat_t;

beat_t       log_expect                    [$];
int unsigned log_credit_edges              [$];
int          log_credits_free = LOG_ORDERS;
int unsigned log_next_order = 0;
int unsigned log_open                      [$];
beat_t       txi_expect                    [$];

always @(negedge clk) begin
  if (!rst && u_hostq.log_credit) begin
    log_credit_edges.push_back(cycle);
    log_credits_free++;
    if (log_credits_free > LOG_ORDERS) begin
      fail("more log credits returned than orders sent");
    end
  end
end

task automatic release_reset();
  @(negedge clk);
  rst = 1'b0;
  @(negedge clk);
endtask

function automatic logic [15:0] host_offset(input int unsigned ofs);
  return HOST_BLOCK + 16'(ofs);
endfunction

// every register of the host block, and every hole in it
task automatic test_regs();
  logic [31:0] data;
  logic [15:0] addr;
  logic [1:0] resp;
  int unsigned count_before;

  release_reset();
  for (int ofs = 0; ofs < 'h100; ofs += 4) begin
    reg_check(host_offset(ofs), model_read(host_offset(ofs)));
  end

  for (int pass = 0; pass < 4; pass++) begin
    u_axil.max_delay = pass;
    for (int ofs = 0; ofs < 'h100; ofs += 4) begin
      addr = host_offset(ofs);
      if (addr == HOST_TBL_CMD) continue;
      data = $urandom;
      count_before = csr_requests.size();
      resp = model_write(addr, data);
      reg_write(addr, data, resp);
      if (resp == OKAY) begin
        if (csr_requests.size() != count_before + 1 || csr_requests[$] != {1'b1, addr, data}) begin
          fail($sformatf("write %h did not reach the csr bus once", addr));
        end
      end else if (csr_requests.size() != count_before) begin
        fail($sformatf("refused write %h reached the csr bus", addr));
      end
    end
    for (int ofs = 0; ofs < 'h100; ofs += 4) begin
      reg_check(host_offset(ofs), model_read(host_offset(ofs)));
    end
  end

  // low address bits are ignored
  data = $urandom;
  void'(model_write(HOST_SCRATCH, data));
  reg_write(HOST_SCRATCH | 16'h3, data);
  reg_check(HOST_SCRATCH | 16'h1, data);
endtask

// requests and read data through the stand-in targets
task automatic test_csr();
  logic [31:0] data;
  logic [31:0] expect_data;
  logic [15:0] addr;
  int unsigned count_before;
  int unsigned read_latency_min = '1;
  int unsigned read_latency_max = 0;

  release_reset();
  for (int i = 0; i < 600; i++) begin
    u_axil.max_delay = $urandom_range(4);
    addr = STUB_BASE + 16'($urandom_range(CSR_TARGETS - 1)) * STUB_STRIDE +
        16'($urandom_range(3) * 4);
    case ($urandom_range(
        3
    ))
      0: begin
        data = $urandom;
        count_before = csr_requests.size();
        reg_write(addr, data);
        if (csr_requests.size() != count_before + 1 || csr_requests[$] != {1'b1, addr, data}) begin
          fail($sformatf("write %h: csr request missing or wrong", addr));
        end
        if (u_axil.b_first != ((u_axil.aw_edge > u_axil.w_edge) ? u_axil.aw_edge : u_axil.w_edge) + 1) begin
          fail($sformatf(
               "write %h: bvalid from edge %0d, aw %0d w %0d",
               addr,
               u_axil.b_first,
               u_axil.aw_edge,
               u_axil.w_edge
               ));
        end
      end
      1, 2: begin
        count_before = csr_read_values.size();
        reg_read(addr, data);
        if (csr_read_values.size() != count_before + 1) begin
          fail($sformatf(
               "read %h: the owner saw %0d reads", addr, csr_read_values.size() - count_before));
        end else begin
          expect_data = csr_read_values.pop_front();
          if (data !== expect_data) begin
            fail($sformatf("read %h: %h, expected %h", addr, data, expect_data));
          end
        end
        if (u_axil.r_first - u_axil.ar_edge < read_latency_min) begin
          read_latency_min = u_axil.r_first - u_axil.ar_edge;
        end
        if (u_axil.r_first - u_axil.ar_edge > read_latency_max) begin
          read_latency_max = u_axil.r_first - u_axil.ar_edge;
        end
      end
      default: begin
        addr = UNOWNED_BASE + 16'($urandom_range(255) * 4);
        reg_check(addr, '0);
      end
    endcase
  end
  $display("read latency, AR handshake to rvalid: %0d to %0d cycles", read_latency_min,
           read_latency_max);
  if (read_latency_min != 4 || read_latency_max != 4) begin
    fail("read latency differs from 4 cycles");
  end

  // a write and a read of one register at once: the read sees the write if its address was
  // taken no earlier than the later of the write's address and data
  for (int i = 0; i < 200; i++) begin
    logic [31:0] old_value = reg_model[HOST_SCRATCH];
    logic [31:0] new_value = $urandom;
    logic [1:0] resp;
    int unsigned write_edge;
    u_axil.max_delay = $urandom_range(3);
    fork
      axil_write(HOST_SCRATCH, new_value, resp);
      axil_read(HOST_SCRATCH, data, resp);
    join
    void'(model_write(HOST_SCRATCH, new_value));
    write_edge  = (u_axil.aw_edge > u_axil.w_edge) ? u_axil.aw_edge : u_axil.w_edge;
    expect_data = (u_axil.ar_edge >= write_edge) ? new_value : old_value;
    if (data !== expect_data) begin
      fail($sformatf(
           "scratch read %h, expected %h (ar %0d, write %0d)",
           data,
           expect_data,
           u_axil.ar_edge,
           write_edge
           ));
    end
  end
endtask

task automatic stage_write_all();
  for (int w = 0; w < TBL_DW / 32; w++) begin
    stage_model[w] = $urandom;
    reg_write(HOST_TBL_DATA0 + 16'(4 * w), stage_model[w]);
  end
endtask

task automatic stage_check_all();
  for (int w = 0; w < TBL_DW / 32; w++) begin
    reg_check(HOST_TBL_DATA0 + 16'(4 * w), stage_model[w]);
  end
endtask

function automatic logic [31:0] tbl_command(input logic [TBL_ID_W-1:0] table_id,
                                            input logic [TBL_IDX_W-1:0] index, input bit write);
  logic [31:0] value = '0;
  value[HOST_TBL_CMD_TABLE_LSB+:HOST_TBL_CMD_TABLE_W] = HOST_TBL_CMD_TABLE_W'(table_id);
  value[HOST_TBL_CMD_WRITE_LSB] = write;
  value[HOST_TBL_CMD_INDEX_LSB+:HOST_TBL_CMD_INDEX_W] = index;
  return value;
endfunction

task automatic tbl_wait_idle(output logic [31:0] status);
  int unsigned polls = 0;
  do begin
    reg_read(HOST_TBL_STATUS, status);
    polls++;
  end while (status[HOST_TBL_STATUS_BUSY_LSB] && polls < 20000);
  if (status[HOST_TBL_STATUS_BUSY_LSB]) begin
    fail("table engine stays busy");
  end
endtask

task automatic tbl_status_check();
  reg_check(HOST_TBL_STATUS, model_read(HOST_TBL_STATUS));
endtask

// one command to an owned table, checked against the stand-in's memory
task automatic tbl_access(input bit write, input logic [TBL_ID_W-1:0] table_id,
                          input logic [TBL_IDX_W-1:0] index);
  logic [31:0] status;
  int unsigned count_before = tbl_requests;
  if (write) begin
    stage_write_all();
  end
  reg_write(HOST_TBL_CMD, tbl_command(table_id, index, write));
  tbl_wait_idle(status);
  model_tbl_error = 1'b0;
  if (status !== model_read(HOST_TBL_STATUS)) begin
    fail($sformatf("TBL_STATUS %h, expected %h", status, model_read(HOST_TBL_STATUS)));
  end
  if (tbl_requests != count_before + 1) begin
    fail($sformatf("%0d table requests for one command", tbl_requests - count_before));
  end
  if (tbl_seen.table_id != table_id || tbl_seen.index != index || tbl_seen.write != write) begin
    fail("table request fields differ from the command");
  end
  if (write) begin
    if (tbl_seen.wdata !== stage_model || tbl_mem[{table_id, index}] !== stage_model) begin
      fail($sformatf("table %0d index %0d: written entry differs from staging", table_id, index));
    end
  end else begin
    stage_model = tbl_mem[{table_id, index}];
    stage_check_all();
  end
endtask

task automatic test_tbl();
  logic [31:0] status;
  logic [TBL_ID_W-1:0] table_id;
  logic [TBL_IDX_W-1:0] index;
  logic [TBL_DW/32-1:0][31:0] sent;

  release_reset();
  stage_model = '0;
  stage_check_all();

  // random commands with random ack delays
  for (int i = 0; i < 300; i++) begin
    u_axil.max_delay = $urandom_range(2);
    tbl_delay_max = $urandom_range(40);
    table_id = TBL_ID_W'($urandom_range(TBL_TARGETS, 1));
    index = ($urandom_range(1)) ? TBL_IDX_W'($urandom_range(7)) : TBL_IDX_W'($urandom);
    tbl_access($urandom_range(1), table_id, index);
  end

  // commands while busy are dropped and counted, staging writes while busy are not sent
  tbl_delay_fixed = 150;
  for (int i = 0; i < 3; i++) begin
    int unsigned count_before = tbl_requests;
    table_id = TBL_ID_W'($urandom_range(TBL_TARGETS, 1));
    index = TBL_IDX_W'($urandom);
    stage_write_all();
    sent = stage_model;
    reg_write(HOST_TBL_CMD, tbl_command(table_id, index, 1'b1));
    reg_read(HOST_TBL_STATUS, status);
    if (!status[HOST_TBL_STATUS_BUSY_LSB]) begin
      fail("BUSY clear right after a command");
    end
    reg_write(HOST_TBL_CMD, tbl_command(table_id, index + 1'b1, 1'b0));
    model_tbl_dropped++;
    tbl_dropped_total++;
    stage_write_all();
    tbl_wait_idle(status);
    if (status !== model_read(HOST_TBL_STATUS)) begin
      fail($sformatf("TBL_STATUS %h, expected %h", status, model_read(HOST_TBL_STATUS)));
    end
    if (tbl_requests != count_before + 1) begin
      fail("a command while busy reached the table bus");
    end
    if (tbl_mem[{table_id, index}] !== sent) begin
      fail("a staging write while busy changed the entry being written");
    end
    stage_check_all();
  end
  tbl_delay_fixed = -1;

  // acks while idle change nothing
  stage_write_all();
  for (int i = 0; i < 5; i++) begin
    tbl_stray = 1'b1;
    wait_cycles(4);
  end
  tbl_status_check();
  stage_check_all();
  tbl_access(1'b0, 1, 3);
endtask

task automatic test_tbl_timeout();
  logic [31:0] status;
  logic [15:0] timeout;
  logic [TBL_ID_W-1:0] table_id;
  bit late;
  int late_commands = 0;

  release_reset();
  stage_model = '0;

  for (int i = 0; i < 20; i++) begin
    timeout = 16'($urandom_range(60, 20));
    void'(model_write(HOST_TBL_TIMEOUT, 32'(timeout)));
    reg_write(HOST_TBL_TIMEOUT, 32'(timeout));
    reg_check(HOST_TBL_TIMEOUT, 32'(timeout));

    // no owner
    // The random stalls of the AXI4-Lite BFM can hold the command's write response and the
    // status read past the timeout. The command is then sent again until the read's AR
    // handshake falls at least four cycles inside the ack window, and every command that timed
    // out first is checked as a timeout.
    do table_id = TBL_ID_W'($urandom); while (table_id >= 1 && table_id <= TBL_TARGETS);
    stage_write_all();
    do begin
      int unsigned command_edge;
      reg_write(HOST_TBL_CMD, tbl_command(table_id, TBL_IDX_W'($urandom), $urandom_range(1)));
      command_edge = (u_axil.aw_edge > u_axil.w_edge) ? u_axil.aw_edge : u_axil.w_edge;
      reg_read(HOST_TBL_STATUS, status);
      late = u_axil.ar_edge - command_edge + 4 > int'(timeout);
      if (late) begin
        $display("status read %0d cycles after the command against a timeout of %0d, sent again",
                 u_axil.ar_edge - command_edge, timeout);
        late_commands++;
        tbl_wait_idle(status);
        model_tbl_error = 1'b1;
        model_tbl_timeouts++;
        if (status !== model_read(HOST_TBL_STATUS)) begin
          fail($sformatf("TBL_STATUS %h after a timeout, expected %h", status,
                         model_read(HOST_TBL_STATUS)));
        end
      end
    end while (late);
    if (!status[HOST_TBL_STATUS_BUSY_LSB]) begin
      fail("BUSY clear right after a command");
    end
    tbl_wait_idle(status);
    model_tbl_error = 1'b1;
    model_tbl_timeouts++;
    if (status !== model_read(HOST_TBL_STATUS)) begin
      fail($sformatf(
           "TBL_STATUS %h after a timeout, expected %h", status, model_read(HOST_TBL_STATUS)));
    end
    stage_check_all();

    // an ack on the last accepted cycle
    tbl_delay_fixed = int'(timeout);
    tbl_access(1'b0, TBL_ID_W'($urandom_range(TBL_TARGETS, 1)), TBL_IDX_W'($urandom));

    // one cycle late: a timeout, and the late ack is ignored
    tbl_delay_fixed = int'(timeout) + 1;
    table_id = TBL_ID_W'($urandom_range(TBL_TARGETS, 1));
    reg_write(HOST_TBL_CMD, tbl_command(table_id, TBL_IDX_W'($urandom), 1'b0));
    tbl_wait_idle(status);
    wait_cycles(4);
    model_tbl_error = 1'b1;
    model_tbl_timeouts++;
    tbl_status_check();
    stage_check_all();
    tbl_delay_fixed = -1;
  end
  $display("%0d commands without an owner sent again after a status read late for BUSY",
           late_commands);

  // counters saturate
  void'(model_write(HOST_TBL_TIMEOUT, 32'd0));
  reg_write(HOST_TBL_TIMEOUT, 32'd0);
  u_axil.max_delay = 0;
  for (int i = 0; i < 260; i++) begin
    reg_write(HOST_TBL_CMD, tbl_command(TBL_ID_W'(TBL_TARGETS + 1), 0, 1'b0));
    model_tbl_timeouts++;
  end
  wait_cycles(4);
  tbl_status_check();

  void'(model_write(HOST_TBL_TIMEOUT, 32'hffff));
  reg_write(HOST_TBL_TIMEOUT, 32'hffff);
  tbl_delay_fixed = 3000;
  reg_write(HOST_TBL_CMD, tbl_command(1, 0, 1'b0));
  for (int i = 0; i < 260; i++) begin
    reg_write(HOST_TBL_CMD, tbl_command(1, 0, 1'b0));
    model_tbl_dropped++;
    tbl_dropped_total++;
  end
  tbl_wait_idle(status);
  model_tbl_error = 1'b0;
  tbl_status_check();
  tbl_delay_fixed = -1;
endtask

// order log
task automatic log_send_record(input bit status, input int unsigned beats);
  for (int unsigned b = 0; b < beats; b++) begin
    beat_t beat;
    beat.data = {$urandom, $urandom};
    if (b == 0) begin
      if (status) begin
        beat.data[7:0] = LOG_STATUS_TYPE;
      end else begin
        do beat.data[7:0] = 8'($urandom); while (beat.data[7:0] == LOG_STATUS_TYPE);
      end
    end
    beat.last = b == beats - 1;
    beat.keep = beat.last ? AXIS_KW'({AXIS_KW{1'b1}} >> $urandom_range(AXIS_KW - 1)) : '1;
    log_expect.push_back(beat);
    u_log_src.send(beat.data, beat.keep, beat.last);
  end
endtask

task automatic log_start_order(input int unsigned beats);
  while (log_credits_free == 0) @(negedge clk);
  log_credits_free--;
  log_next_order++;
  log_open.push_back(log_next_order);
  log_send_record(1'b0, beats);
endtask

task automatic log_finish_order(input int unsigned beats);
  int unsigned pick = $urandom_range(log_open.size() - 1);
  log_open.delete(pick);
  log_send_record(1'b1, beats);
endtask

task automatic log_traffic(input int unsigned orders);
  int unsigned started = 0;
  while (started < orders || log_open.size() > 0) begin
    if (started < orders && (log_open.size() == 0 || ($urandom_range(
            1
        ) && log_credits_free > 0))) begin
      log_start_order($urandom_range(LOG_COPY_BEATS, 1));
      started++;
    end else begin
      log_finish_order($urandom_range(2, 1));
    end
    if ($urandom_range(3) == 0) begin
      wait_cycles($urandom_range(6));
    end
  end
endtask

// compares the log stream with what was sent and the credits with the status records
task automatic log_check(input int unsigned wait_limit);
  int unsigned waited = 0;
  int unsigned status_edges[$];
  bit first = 1'b1;
  bit status = 1'b0;
  while (u_log_snk.beats.size() < log_expect.size() && waited < wait_limit) begin
    @(negedge clk);
    waited++;
  end
  wait_cycles(4);
  if (u_log_snk.beats.size() != log_expect.size()) begin
    fail($sformatf("log: %0d beats out, %0d sent", u_log_snk.beats.size(), log_expect.size()));
  end
  foreach (u_log_snk.beats[i]) begin
    if (i >= log_expect.size()) break;
    if (u_log_snk.beats[i].data !== log_expect[i].data ||
        u_log_snk.beats[i].keep !== log_expect[i].keep ||
        u_log_snk.beats[i].last !== log_expect[i].last) begin
      fail($sformatf("log beat %0d differs", i));
      break;
    end
    if (first) begin
      status = u_log_snk.beats[i].data[7:0] == LOG_STATUS_TYPE;
    end
    if (u_log_snk.beats[i].last) begin
      model_log_records++;
      if (status) begin
        status_edges.push_back(u_log_snk.beats[i].edge_index);
      end
    end
    first = u_log_snk.beats[i].last;
  end
  if (status_edges != log_credit_edges) begin
    fail($sformatf("log credits at %p, status records left at %p", log_credit_edges, status_edges));
  end
  model_log_credits += log_credit_edges.size();
  if (log_credits_free != LOG_ORDERS) begin
    fail($sformatf("%0d log credits free at the end", log_credits_free));
  end
  log_expect.delete();
  log_credit_edges.delete();
  u_log_snk.clear();
endtask

task automatic test_log();
  release_reset();

  // full rate in, slow out
  u_log_src.valid_pct = 100;
  u_log_snk.ready_pct = 30;
  log_traffic(200);
  log_check(20000);

  // every order at its largest with the host stalled
  u_log_snk.enable = 1'b0;
  for (int i = 0; i < LOG_ORDERS; i++) log_start_order(LOG_COPY_BEATS);
  for (int i = 0; i < LOG_ORDERS; i++) log_finish_order(2);
  wait_cycles(50);
  if (u_log_snk.beats.size() != 0) begin
    fail("log beats left with tready low");
  end
  u_log_snk.enable = 1'b1;
  u_log_snk.ready_pct = 100;
  log_check(20000);

  // random mixes
  for (int phase = 0; phase < 6; phase++) begin
    u_log_src.valid_pct = $urandom_range(100, 20);
    u_log_snk.ready_pct = $urandom_range(100, 5);
    log_traffic(100);
    log_check(20000);
  end

  reg_check(HOST_LOG_RECORDS, model_read(HOST_LOG_RECORDS));
  reg_check(HOST_LOG_CREDITS, model_read(HOST_LOG_CREDITS));
endtask

// tx injection
task automatic txi_send_frame(input int unsigned beats);
  for (int unsigned b = 0; b < beats; b++) begin
    beat_t beat;
    beat.data = {$urandom, $urandom};
    beat.last = b == beats - 1;
    beat.keep = beat.last ? AXIS_KW'({AXIS_KW{1'b1}} >> $urandom_range(AXIS_KW - 1)) : '1;
    txi_expect.push_back(beat);
    u_txi_src.send(beat.data, beat.keep, beat.last);
  end
endtask

task automatic txi_check(input int unsigned wait_limit);
  int unsigned waited = 0;
  while (u_txi_snk.beats.size() < txi_expect.size() && waited < wait_limit) begin
    @(negedge clk);
    waited++;
  end
  wait_cycles(4);
  if (u_txi_snk.beats.size() != txi_expect.size()) begin
    fail($sformatf("txi: %0d beats out, %0d sent", u_txi_snk.beats.size(), txi_expect.size()));
  end
  foreach (u_txi_snk.beats[i]) begin
    if (i >= txi_expect.size()) break;
    if (u_txi_snk.beats[i].data !== txi_expect[i].data ||
        u_txi_snk.beats[i].keep !== txi_expect[i].keep ||
        u_txi_snk.beats[i].last !== txi_expect[i].last) begin
      fail($sformatf("txi beat %0d differs", i));
      break;
    end
    if (u_txi_snk.beats[i].last) model_txi_frames++;
  end
  txi_expect.delete();
  u_txi_snk.clear();
endtask

task automatic test_txi();
  release_reset();
  for (int phase = 0; phase < 8; phase++) begin
    u_txi_src.valid_pct = (phase == 0) ? 100 : $urandom_range(100, 10);
    u_txi_snk.ready_pct = (phase == 0) ? 100 : $urandom_range(100, 5);
    for (int f = 0; f < 40; f++) begin
      txi_send_frame($urandom_range(32, 1));
    end
    txi_check(10000);
  end
  reg_check(HOST_TXI_FRAMES, model_read(HOST_TXI_FRAMES));
endtask


// reject records
typedef struct {
  dzh_reject_t rec;
  int unsigned cycle;
} offered_reject_t;

offered_reject_t reject_offered[$];

function automatic dzh_reject_t random_reject();
  logic [$bits(dzh_reject_t)-1:0] bits;
  dzh_reject_t rec;
  for (int i = 0; i < $bits(dzh_reject_t); i += 32) begin
    bits[i+:32] = $urandom;
  end
  rec = dzh_reject_t'(bits);
  rec.valid = 1'b1;
  rec.reason = dzh_reject_e'($urandom_range(14, 1));
  return rec;
endfunction

// the record as the specification lays it out
function automatic logic [4*AXIS_DW-1:0] reject_record(input dzh_reject_t rec);
  logic [3:0][AXIS_DW-1:0] beat = '0;
  beat[0][4:0] = rec.reason;
  beat[0][8] = rec.dec.venue;
  beat[0][11:9] = rec.dec.session;
  beat[0][12] = rec.dec.side;
  beat[0][15:13] = rec.dec.trig_port;
  beat[0][31:16] = rec.dec.trig_frame;
  beat[0][45:32] = rec.dec.instr;
  beat[0][57:48] = rec.dec.rule;
  beat[0][61:58] = rec.dec.tag;
  beat[1][31:0] = rec.dec.price;
  beat[1][63:32] = rec.dec.qty;
  beat[2] = rec.dec.seq;
  beat[3][31:0] = rec.dec.key;
  beat[3][63:32] = rec.dec.rx_ts[31:0];
  return beat;
endfunction

task automatic reject_drive(input int unsigned cycles, input int unsigned pct);
  repeat (cycles) begin
    @(negedge clk);
    for (int l = 0; l < RISK_LANES; l++) begin
      if ($urandom_range(99) < pct) begin
        reject_in[l] = random_reject();
        reject_offered.push_back('{reject_in[l], cycle});
      end else begin
        reject_in[l] = '0;
      end
    end
  end
  @(negedge clk);
  foreach (reject_in[l]) reject_in[l] = '0;
endtask

// records out must be the offered ones in order with some left out, and within a cycle only the
// highest lanes may be left out
task automatic reject_check(input bit no_loss, input int expect_kept);
  logic [4*AXIS_DW-1:0] records[$];
  logic [3:0][AXIS_DW-1:0] record;
  int unsigned matched = 0;
  int unsigned lost = 0;
  int unsigned idle = 0;
  int unsigned seen = 0;
  int unsigned lost_cycle = '1;

  // drain with the host always ready, so a quiet stream means an empty queue
  u_reject_snk.ready_pct = 100;
  while (idle < 100) begin
    @(negedge clk);
    idle = (u_reject_snk.beats.size() == seen) ? idle + 1 : 0;
    seen = u_reject_snk.beats.size();
  end
  if (seen % 4 != 0) begin
    fail($sformatf("reject stream ends inside a record (%0d beats)", seen));
  end
  for (int i = 0; i + 3 < seen; i += 4) begin
    for (int b = 0; b < 4; b++) begin
      record[b] = u_reject_snk.beats[i+b].data;
      if (u_reject_snk.beats[i+b].keep !== '1 || u_reject_snk.beats[i+b].last !== (b == 3)) begin
        fail("reject record framing");
      end
    end
    records.push_back(record);
  end
  foreach (reject_offered[i]) begin
    if (matched < records.size() && records[matched] === reject_record(reject_offered[i].rec)) begin
      if (lost_cycle == reject_offered[i].cycle) begin
        fail("a reject kept after a lower lane of its cycle was lost");
      end
      matched++;
    end else begin
      lost++;
      lost_cycle = reject_offered[i].cycle;
    end
  end
  if (matched != records.size()) begin
    fail($sformatf(
         "%0d reject records out, only %0d match the offered ones", records.size(), matched));
  end
  if (no_loss && lost != 0) begin
    fail($sformatf("%0d reject records lost without pressure", lost));
  end
  if (expect_kept >= 0 && matched != expect_kept) begin
    fail($sformatf("%0d reject records kept, expected %0d", matched, expect_kept));
  end
  model_rej_records += matched;
  model_rej_lost += lost;
  reject_offered.delete();
  u_reject_snk.clear();
endtask

task automatic test_reject();
  release_reset();

  // light load, host always ready
  u_reject_snk.ready_pct = 100;
  reject_drive(3000, 3);
  reject_check(1'b1, -1);

  // host stalled: the queue fills and keeps exactly its capacity
  u_reject_snk.enable = 1'b0;
  reject_drive(40, 100);
  wait_cycles(20);
  u_reject_snk.enable = 1'b1;
  reject_check(1'b0, 18);

  for (int phase = 0; phase < 8; phase++) begin
    u_reject_snk.ready_pct = $urandom_range(100, 5);
    reject_drive(1500, $urandom_range(60, 1));
    reject_check(1'b0, -1);
  end
  reg_check(HOST_REJ_RECORDS, model_read(HOST_REJ_RECORDS));
  reg_check(HOST_REJ_LOST, model_read(HOST_REJ_LOST));
  $display("reject records kept %0d, lost %0d", model_rej_records, model_rej_lost);
endtask

// feed events
dzh_feed_event_t event_offered[$];
logic [SEQ_W-1:0] event_next_seq[NUM_VENUES+1];

task automatic event_drive(input int unsigned cycles, input int unsigned pct, input bit adjacent,
                           input int sources);
  dzh_feed_event_t ev;
  repeat (cycles) begin
    @(negedge clk);
    for (int s = 0; s < NUM_VENUES + 1; s++) begin
      ev = '0;
      if (s < sources && $urandom_range(99) < pct) begin
        ev.valid = 1'b1;
        ev.count = $urandom_range(1000, 1);
        if (s < NUM_VENUES) begin
          ev.kind = adjacent ? FEV_GAP : dzh_feed_event_e'($urandom_range(3, 1));
          ev.venue = VENUE_W'(s);
          ev.first_seq = adjacent ? event_next_seq[s] : {$urandom, $urandom};
        end else begin
          ev.kind = $urandom_range(1) ? FEV_SESSION_DOWN : FEV_HOST_REFUSED;
          ev.session = SESSION_W'($urandom);
          ev.first_seq = {$urandom, $urandom};
        end
        event_next_seq[s] = ev.first_seq + SEQ_W'(ev.count);
        event_offered.push_back(ev);
      end
      event_in[s] = ev;
    end
  end
  @(negedge clk);
  foreach (event_in[s]) event_in[s] = '0;
endtask

// every record starts with an offered event and may be extended by later adjacent events of the
// same kind, venue and session before the next record starts
task automatic event_check(output int unsigned records_out, output int unsigned merged,
                           output int unsigned lost);
  dzh_feed_event_t records[$];
  dzh_feed_event_t rec;
  int unsigned idle = 0;
  int unsigned seen = 0;
  int k = -1;
  logic [31:0] remaining = 0;
  logic [SEQ_W-1:0] range_end = 0;

  merged = 0;
  lost = 0;
  // drain with the host always ready, so a quiet stream means an empty queue
  u_event_snk.ready_pct = 100;
  while (idle < 100) begin
    @(negedge clk);
    idle = (u_event_snk.beats.size() == seen) ? idle + 1 : 0;
    seen = u_event_snk.beats.size();
  end
  if (seen % 2 != 0) begin
    fail("event stream ends inside a record");
  end
  for (int i = 0; i + 1 < seen; i += 2) begin
    logic [AXIS_DW-1:0] beat0 = u_event_snk.beats[i].data;
    rec = '0;
    rec.kind = dzh_feed_event_e'(beat0[3:0]);
    rec.venue = beat0[8];
    rec.session = beat0[11:9];
    rec.count = beat0[63:32];
    rec.first_seq = u_event_snk.beats[i+1].data;
    if ((beat0 & 64'h0000_0000_ffff_f0f0) != 0 || u_event_snk.beats[i].last ||
        !u_event_snk.beats[i+1].last || u_event_snk.beats[i].keep !== '1 ||
        u_event_snk.beats[i+1].keep !== '1) begin
      fail("event record framing or reserved bits");
    end
    records.push_back(rec);
  end

  foreach (event_offered[i]) begin
    dzh_feed_event_t ev = event_offered[i];
    if (k >= 0 && remaining != 0) begin
      if (ev.kind == records[k].kind && ev.venue == records[k].venue &&
          ev.session == records[k].session && ev.first_seq == range_end &&
          ev.count <= remaining) begin
        remaining -= ev.count;
        range_end += SEQ_W'(ev.count);
        merged++;
      end else begin
        lost++;
      end
    end else if (k + 1 < records.size() && ev.kind == records[k+1].kind &&
                 ev.venue == records[k+1].venue && ev.session == records[k+1].session &&
                 ev.first_seq == records[k+1].first_seq && ev.count <= records[k+1].count) begin
      k++;
      remaining = records[k].count - ev.count;
      range_end = ev.first_seq + SEQ_W'(ev.count);
    end else begin
      lost++;
    end
  end
  if (k + 1 != records.size() || remaining != 0) begin
    fail($sformatf(
         "event records do not match the offered events (%0d of %0d explained)",
         k + 1,
         records.size()
         ));
  end
  records_out = records.size();
  model_evt_records += records_out;
  model_evt_merged += merged;
  model_evt_lost += lost;
  event_offered.delete();
  u_event_snk.clear();
endtask

task automatic test_event();
  int unsigned records_out;
  int unsigned merged;
  int unsigned lost;

  release_reset();
  foreach (event_next_seq[s]) event_next_seq[s] = {$urandom, $urandom};

  // rare events, host always ready
  u_event_snk.ready_pct = 100;
  event_drive(3000, 2, 1'b0, NUM_VENUES + 1);
  event_check(records_out, merged, lost);
  if (merged != 0 || lost != 0) begin
    fail($sformatf("%0d merged and %0d lost without pressure", merged, lost));
  end

  // host stalled with adjacent gaps from one venue: they merge and none is lost
  u_event_snk.enable = 1'b0;
  event_drive(60, 100, 1'b1, 1);
  wait_cycles(20);
  u_event_snk.enable = 1'b1;
  event_check(records_out, merged, lost);
  if (records_out != 14 || merged == 0 || lost != 0) begin
    fail($sformatf(
         "adjacent events stalled: %0d records, %0d merged, %0d lost", records_out, merged, lost));
  end

  // host stalled with unrelated events: the queue keeps its capacity and counts the rest
  u_event_snk.enable = 1'b0;
  event_drive(60, 100, 1'b0, NUM_VENUES + 1);
  wait_cycles(20);
  u_event_snk.enable = 1'b1;
  event_check(records_out, merged, lost);
  if (records_out != 18 || lost == 0 || merged != 0) begin
    fail($sformatf(
         "unrelated events stalled: %0d records, %0d merged, %0d lost", records_out, merged, lost));
  end

  for (int phase = 0; phase < 8; phase++) begin
    u_event_snk.ready_pct = $urandom_range(100, 5);
    event_drive(1500, $urandom_range(60, 1), $urandom_range(1), NUM_VENUES + 1);
    event_check(records_out, merged, lost);
  end
  reg_check(HOST_EVT_RECORDS, model_read(HOST_EVT_RECORDS));
  reg_check(HOST_EVT_MERGED, model_read(HOST_EVT_MERGED));
  reg_check(HOST_EVT_LOST, model_read(HOST_EVT_LOST));
  $display("event records %0d, merged %0d, lost %0d", model_evt_records, model_evt_merged,
           model_evt_lost);
endtask

// slow path
typedef struct {
  logic [FRAME_ID_W-1:0] frame_id;
  bit                    good;
  dzh_verdict_e          reason;
  bit                    discard;
  logic [TS_W-1:0]       stamp;
  logic [7:0]            bytes[$];
} slow_frame_t;

slow_frame_t slow_sent[NUM_PORTS][$];
logic [FRAME_ID_W-1:0] slow_next_id[NUM_PORTS];

// one port's frames laid out cycle by cycle, each verdict one cycle before to two cycles after
// the frame's last beat and after the verdict of the frame before
dzh_frame_beat_t slow_beats[NUM_PORTS][$];
dzh_verdict_t    slow_verdicts[NUM_PORTS][$];

// Settle events of waiting verdicts. Good frames wait with settle_pct, and runs of up to
// settle_group of them are settled by one event at most settle_delay cycles after the last
// verdict of the run. The ranges of a port follow each other, so the frames with a final verdict
// between two runs lie inside a range and must keep their verdict.
dzh_settle_t     slow_settles[NUM_PORTS][$];
int unsigned     slow_settle_pct = 0;
int unsigned     slow_settle_delay = 0;
int unsigned     slow_settle_group = 1;
bit              slow_settle_seen[NUM_PORTS];
logic [FRAME_ID_W-1:0] slow_settle_last[NUM_PORTS];
int unsigned     slow_settle_count[2];

// RX stamp marks as the time unit gives them, one per frame start and counted from reset, so a
// frame's stamp sits in the slot of its frame id; a mark comes at least one cycle before the
// frame's first beat
bit              slow_marks[NUM_PORTS][$];
logic [TS_W-1:0] slow_stamps[NUM_PORTS][$];
int unsigned     slow_mark_count[NUM_PORTS];
localparam int SLOW_STAMP_SLOTS = 4;

task automatic slow_build(input int port, input int unsigned frames, input int unsigned gap_max,
                          input int unsigned long_pct, input int unsigned discard_pct);
  dzh_frame_beat_t beats       [$];
  dzh_verdict_t    verdicts    [$];
  dzh_frame_beat_t beat;
  dzh_verdict_t    verdict;
  slow_frame_t     frame;
  int unsigned     length;
  int unsigned     sent;
  int unsigned     last_index;
  int unsigned     at;
  bit              opened;
  int unsigned     previous_at;
  logic [TS_W-1:0] frame_stamps[$];
  dzh_settle_t     settles     [$];
  int unsigned     waiting_sent[$];
  int unsigned     waiting_at  [$];
  int unsigned     group_size;
  int unsigned     settle_at;
  int unsigned     previous_settle;
  bit              settle_placed;

  for (int unsigned f = 0; f < frames; f++) begin
    frame.bytes.delete();
    frame.frame_id = slow_next_id[port]++;
    frame.good = $urandom_range(1);
    frame.reason = frame.good ? VERDICT_GOOD : dzh_verdict_e'($urandom_range(6, 1));
    frame.discard = $urandom_range(99) < discard_pct;
    frame.stamp = {32'($urandom), 32'($urandom)};
    frame_stamps.push_back(frame.stamp);
    case ($urandom_range(
        19
    ))
      0: length = 0;
      1: length = $urandom_range(16, 1);
      default:
      length = ($urandom_range(99) < long_pct) ? $urandom_range(2200, 1500) :
          $urandom_range(300, 40);
    endcase
    for (int unsigned i = 0; i < length; i++) frame.bytes.push_back(8'($urandom));

    repeat ($urandom_range(
        gap_max
    )) begin
      beats.push_back('0);
      verdicts.push_back('0);
    end
    sent   = 0;
    opened = 1'b0;
    do begin
      int unsigned lane = $urandom_range(LANES - 1);
      int unsigned count = ($urandom_range(9) == 0) ? 0 : $urandom_range(LANES - lane, 1);
      if (count > length - sent) count = length - sent;
      if (opened && $urandom_range(7) == 0) begin
        beats.push_back('0);
        verdicts.push_back('0);
      end
      beat = '0;
      beat.valid = 1'b1;
      beat.first = !opened;
      beat.frame_id = frame.frame_id;
      beat.port = PORT_W'(port);
      for (int l = 0; l < LANES; l++) beat.data[l] = 8'($urandom);
      for (int unsigned k = 0; k < count; k++) begin
        beat.keep[lane+k] = 1'b1;
        beat.data[lane+k] = frame.bytes[sent+k];
      end
      sent += count;
      opened = 1'b1;
      beats.push_back(beat);
      verdicts.push_back('0);
    end while (sent < length);
    if (frame.discard) begin
      beat = '0;
      beat.valid = 1'b1;
      beat.last = 1'b1;
      beat.discard = 1'b1;
      beat.frame_id = frame.frame_id;
      beats.push_back(beat);
      verdicts.push_back('0);
    end else begin
      beats[$].last = 1'b1;
    end
    last_index = beats.size() - 1;

    verdict = '0;
    verdict.valid = 1'b1;
    verdict.good = frame.good;
    verdict.reason = frame.reason;
    verdict.port = PORT_W'(port);
    verdict.frame_id = frame.frame_id;
    verdict.length = OFS_W'(length);
    verdict.waiting = frame.good && $urandom_range(99) < slow_settle_pct;
    at = (last_index == 0) ? $urandom_range(2) : last_index - 1 + $urandom_range(3);
    if (f != 0 && at <= previous_at) at = previous_at + 1;
    previous_at = at;
    while (verdicts.size() <= at) begin
      beats.push_back('0);
      verdicts.push_back('0);
    end
    verdicts[at] = verdict;
    if (verdict.waiting) begin
      waiting_sent.push_back(slow_sent[port].size());
      waiting_at.push_back(at);
    end
    slow_sent[port].push_back(frame);
  end

  // settle runs of waiting frames, each event after the last verdict it covers and after the
  // event before it, with the frames of a cancelled run turned bad
  foreach (beats[i]) settles.push_back('0);
  group_size = 0;
  settle_placed = 1'b0;
  previous_settle = 0;
  foreach (waiting_sent[w]) begin
    group_size++;
    if (w == waiting_sent.size() - 1 || group_size >= slow_settle_group || $urandom_range(1) == 0)
    begin
      dzh_settle_t settle;
      settle = '0;
      settle.valid = 1'b1;
      settle.cancel = $urandom_range(99) < 40;
      settle.port = PORT_W'(port);
      settle.last_id = slow_sent[port][waiting_sent[w]].frame_id;
      settle.first_id = slow_settle_seen[port] ? slow_settle_last[port] + 1'b1 :
          slow_sent[port][waiting_sent[w-group_size+1]].frame_id;
      slow_settle_seen[port] = 1'b1;
      slow_settle_last[port] = settle.last_id;
      for (int unsigned m = w - group_size + 1; m <= w; m++) begin
        if (settle.cancel) begin
          slow_sent[port][waiting_sent[m]].good = 1'b0;
          slow_sent[port][waiting_sent[m]].reason = VERDICT_CANCEL;
        end
      end
      settle_at = waiting_at[w] + 1 + $urandom_range(slow_settle_delay);
      if (settle_placed && settle_at <= previous_settle) settle_at = previous_settle + 1;
      while (settles.size() <= settle_at) begin
        beats.push_back('0);
        verdicts.push_back('0);
        settles.push_back('0);
      end
      settles[settle_at] = settle;
      previous_settle = settle_at;
      settle_placed = 1'b1;
      slow_settle_count[settle.cancel]++;
      group_size = 0;
    end
  end

  slow_queue(port, beats, verdicts, settles, frame_stamps);
endtask

// Marks in the cycle before each first beat, or in cycles of their own when that one is taken
// or when marks of frames that never reach the host must come first. The stamps are given in the
// order of the first beats.
task automatic slow_queue(input int port, input dzh_frame_beat_t beats[$],
                          input dzh_verdict_t verdicts[$], input dzh_settle_t settles[$],
                          input logic [TS_W-1:0] frame_stamps[$]);
  int unsigned next_frame = 0;
  foreach (beats[i]) begin
    if (beats[i].valid && beats[i].first) begin
      int unsigned slot = beats[i].frame_id % SLOW_STAMP_SLOTS;
      while (slow_mark_count[port] % SLOW_STAMP_SLOTS != slot) begin
        slow_beats[port].push_back('0);
        slow_verdicts[port].push_back('0);
        slow_settles[port].push_back('0);
        slow_marks[port].push_back(1'b1);
        slow_stamps[port].push_back(TS_W'({$urandom, $urandom}));
        slow_mark_count[port]++;
      end
      if (slow_marks[port].size() == 0 || slow_marks[port][$]) begin
        slow_beats[port].push_back('0);
        slow_verdicts[port].push_back('0);
        slow_settles[port].push_back('0);
        slow_marks[port].push_back(1'b0);
        slow_stamps[port].push_back('0);
      end
      slow_marks[port][$]  = 1'b1;
      slow_stamps[port][$] = frame_stamps[next_frame++];
      slow_mark_count[port]++;
    end
    slow_beats[port].push_back(beats[i]);
    slow_verdicts[port].push_back(verdicts[i]);
    slow_settles[port].push_back(settles[i]);
    slow_marks[port].push_back(1'b0);
    slow_stamps[port].push_back(TS_W'({$urandom, $urandom}));
  end
endtask

// all ports at once, cycle by cycle
task automatic slow_drive();
  bit busy;
  do begin
    @(negedge clk);
    busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      slow_in[p] = '0;
      verdict_in[p] = '0;
      settle_in[p] = '0;
      mark_in[p] = 1'b0;
      if (slow_beats[p].size() != 0) begin
        slow_in[p] = slow_beats[p].pop_front();
        verdict_in[p] = slow_verdicts[p].pop_front();
        settle_in[p] = slow_settles[p].pop_front();
        mark_in[p] = slow_marks[p].pop_front();
        stamp_in[p] = slow_stamps[p].pop_front();
        busy = 1'b1;
      end
    end
  end while (busy);
endtask

// every record must be the next frame of its port or a later one, the frames in between dropped
task automatic slow_check(input bit no_loss);
  int unsigned idle = 0;
  int unsigned seen = 0;
  int unsigned i = 0;
  int unsigned next[NUM_PORTS];
  int unsigned records_out = 0;
  int unsigned dropped = 0;

  // drain with the host always ready, so a quiet stream means an empty queue
  u_slow_snk.ready_pct = 100;
  while (idle < 200) begin
    @(negedge clk);
    idle = (u_slow_snk.beats.size() == seen) ? idle + 1 : 0;
    seen = u_slow_snk.beats.size();
  end
  foreach (next[p]) next[p] = 0;

  while (i < seen) begin
    logic [AXIS_DW-1:0] header = u_slow_snk.beats[i].data;
    int port = int'(header[2:0]);
    int unsigned length = header[31:16];
    int unsigned data_beats = (length + 7) / 8;
    bit found = 1'b0;

    if (port >= NUM_PORTS || (header & 64'hffff_0000_0000_70f8) != 0 ||
        i + 1 + data_beats >= seen + 1) begin
      fail($sformatf("slow record at beat %0d: bad header %h", i, header));
      break;
    end
    while (next[port] < slow_sent[port].size() && !found) begin
      slow_frame_t frame = slow_sent[port][next[port]];
      next[port]++;
      if (frame.discard) continue;
      if (frame.frame_id == header[47:32] && frame.bytes.size() == length &&
          frame.good == header[15] && frame.reason == dzh_verdict_e'(header[11:8])) begin
        found = 1'b1;
        if (length > 2048) begin
          fail(
              $sformatf(
              "port %0d frame %0d of %0d bytes sent, above the buffer", port, frame.frame_id, length
              ));
        end
        if (u_slow_snk.beats[i+1].data !== frame.stamp) begin
          fail($sformatf("port %0d frame %0d stamp %h, expected %h", port, frame.frame_id,
                         u_slow_snk.beats[i+1].data, frame.stamp));
        end
        if (u_slow_snk.beats[i].last ||
            u_slow_snk.beats[i+1].last !== (length == 0)) begin
          fail("slow header framing");
        end
        for (int unsigned b = 0; b < data_beats; b++) begin
          slow_beat_check(i + 2 + b, frame, b, data_beats);
        end
      end else begin
        dropped++;
        if (no_loss && frame.bytes.size() <= 2048) begin
          fail($sformatf("port %0d frame %0d dropped without pressure", port, frame.frame_id));
        end
      end
    end
    if (!found) begin
      fail($sformatf("slow record at beat %0d matches no frame of port %0d", i, port));
      break;
    end
    records_out++;
    i += 2 + data_beats;
  end
  foreach (next[p]) begin
    while (next[p] < slow_sent[p].size()) begin
      if (!slow_sent[p][next[p]].discard) begin
        dropped++;
        if (no_loss && slow_sent[p][next[p]].bytes.size() <= 2048) begin
          fail($sformatf("port %0d frame %0d never sent", p, slow_sent[p][next[p]].frame_id));
        end
      end
      next[p]++;
    end
    slow_sent[p].delete();
  end
  model_slow_frames += records_out;
  model_slow_dropped += dropped;
  u_slow_snk.clear();
endtask

task automatic slow_beat_check(input int unsigned index, input slow_frame_t frame,
                               input int unsigned b, input int unsigned beats);
  logic [AXIS_DW-1:0] data = u_slow_snk.beats[index].data;
  int unsigned count = (b == beats - 1) ? frame.bytes.size() - 8 * b : 8;
  for (int unsigned k = 0; k < count; k++) begin
    if (data[8*k+:8] !== frame.bytes[8*b+k]) begin
      fail($sformatf("slow frame %0d byte %0d differs", frame.frame_id, 8 * b + k));
      return;
    end
  end
  if (u_slow_snk.beats[index].keep !== AXIS_KW'((1 << count) - 1) ||
      u_slow_snk.beats[index].last !== (b == beats - 1)) begin
    fail($sformatf("slow frame %0d beat %0d keep or last", frame.frame_id, b));
  end
endtask

task automatic test_slow();
  release_reset();
  foreach (slow_next_id[p]) slow_next_id[p] = FRAME_ID_W'($urandom);

  // light load, one port at a time and then all, host always ready
  u_slow_snk.ready_pct = 100;
  for (int p = 0; p < NUM_PORTS; p++) begin
    slow_build(p, 20, 60, 0, 10);
    slow_drive();
  end
  slow_check(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 30, 600, 0, 10);
  slow_drive();
  slow_check(1'b1);

  // long frames from every port into a slow host
  for (int phase = 0; phase < 6; phase++) begin
    u_slow_snk.ready_pct = $urandom_range(100, 10);
    for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 25, $urandom_range(10), 30, 10);
    slow_drive();
    slow_check(1'b0);
  end
  reg_check(HOST_SLOW_FRAMES, model_read(HOST_SLOW_FRAMES));
  reg_check(HOST_SLOW_DROPPED, model_read(HOST_SLOW_DROPPED));
  $display("slow frames sent %0d, dropped %0d", model_slow_frames, model_slow_dropped);
endtask

// Waiting verdicts and their settle events. A run settled good is sent with its good verdict and
// a cancelled one as bad with VERDICT_CANCEL, and the frames between runs keep their own.
task automatic test_slow_settle();
  release_reset();
  foreach (slow_next_id[p]) slow_next_id[p] = FRAME_ID_W'($urandom);
  foreach (slow_settle_seen[p]) slow_settle_seen[p] = 1'b0;
  slow_settle_count = '{0, 0};

  // each waiting frame settled within a few cycles, so every frame finds room
  u_slow_snk.ready_pct = 100;
  slow_settle_pct = 70;
  slow_settle_delay = 6;
  slow_settle_group = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    slow_build(p, 20, 60, 0, 10);
    slow_drive();
  end
  slow_check(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 30, 600, 0, 10);
  slow_drive();
  slow_check(1'b1);

  // settles right after the verdict, some of them before the frame's last beat is packed
  slow_settle_pct = 100;
  slow_settle_delay = 0;
  for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 30, 600, 0, 10);
  slow_drive();
  slow_check(1'b1);

  // long runs and late settles hold frames back and fill the queues
  for (int phase = 0; phase < 8; phase++) begin
    u_slow_snk.ready_pct = $urandom_range(100, 10);
    slow_settle_pct = $urandom_range(100, 30);
    slow_settle_delay = $urandom_range(200);
    slow_settle_group = $urandom_range(8, 1);
    for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 25, $urandom_range(40), 30, 10);
    slow_drive();
    slow_check(1'b0);
  end
  reg_check(HOST_SLOW_FRAMES, model_read(HOST_SLOW_FRAMES));
  reg_check(HOST_SLOW_DROPPED, model_read(HOST_SLOW_DROPPED));
  if (slow_settle_count[0] == 0 || slow_settle_count[1] == 0) begin
    fail("no good or no cancelled settle event was driven");
  end
  $display("slow frames sent %0d, dropped %0d, settle events %0d good and %0d cancelled",
           model_slow_frames, model_slow_dropped, slow_settle_count[0], slow_settle_count[1]);
endtask

// Directed cases of a verdict or a settle event in the cycles around the load of a frame's record.
// A case holds a leader frame with a final verdict, the subject frame of one to three beats and a
// follower frame of one beat. The subject's verdict comes from two cycles before its last beat to
// four cycles after it. A waiting subject is settled one to four cycles after its verdict, and a
// subject with a final verdict lies inside the range of the settle event of a waiting follower,
// as does the leader in every case.
typedef enum int unsigned {
  CASE_GOOD,
  CASE_BAD,
  CASE_SETTLED,
  CASE_CANCELLED
} slow_case_e;

// a case takes at least as long as the host needs to send its frames
localparam int SLOW_CASE_CYCLES = 20;

typedef struct {
  int unsigned beats;
  int          offset;
  slow_case_e  kind;
  int unsigned delay;
} slow_case_t;

// subject kinds by frame id, and how often each case was met at the port
slow_case_e  slow_case_kind       [NUM_PORTS] [logic [FRAME_ID_W-1:0]];
bit          slow_case_waits      [NUM_PORTS] [logic [FRAME_ID_W-1:0]];
int unsigned slow_reach_verdict   [        4];
int unsigned slow_reach_settle    [        2];
int unsigned slow_reach_final = 0;
int unsigned slow_reach_ready = 0;
int unsigned slow_reach_read = 0;

// The load cycle of a record is taken from the port itself, only to count the cases met. The
// verdicts the frames must carry come from the case alone.
for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slow_reach
  always @(negedge clk) begin
    logic [FRAME_ID_W-1:0] id;
    dzh_settle_t settle;
    bit case_frame;
    id = u_dut.u_slow.g_port[p].u_port.new_frame.frame_id;
    settle = u_dut.u_slow.g_port[p].u_port.in_settle;
    case_frame = slow_case_kind[p].exists(id);
    if (!rst && u_dut.u_slow.g_port[p].u_port.frame_end &&
        u_dut.u_slow.g_port[p].u_port.frame_keep && case_frame) begin
      if (u_dut.u_slow.g_port[p].u_port.in_verdict &&
          u_dut.u_slow.g_port[p].u_port.in_verdict_id == id) begin
        slow_reach_verdict[slow_case_kind[p][id]]++;
      end
      if (settle_covers(settle, PORT_W'(p), id)) begin
        if (slow_case_waits[p].exists(id)) begin
          slow_reach_settle[settle.cancel]++;
        end else begin
          slow_reach_final++;
        end
      end
    end
    id = u_dut.u_slow.head_frame_id[p];
    if (!rst && u_dut.u_slow.head_ready[p] && settle_covers(settle, PORT_W'(p), id)) begin
      slow_reach_ready++;
    end
    if (!rst && u_dut.u_slow.head_done[p] && settle_covers(settle, PORT_W'(p), id)) begin
      slow_reach_read++;
    end
  end
end

task automatic slow_case_frame(input int port, input int unsigned beats, input int unsigned at,
                               inout dzh_frame_beat_t cycles[$], output slow_frame_t frame);
  frame.bytes.delete();
  frame.frame_id = slow_next_id[port]++;
  frame.good = 1'b1;
  frame.reason = VERDICT_GOOD;
  frame.discard = 1'b0;
  frame.stamp = {32'($urandom), 32'($urandom)};
  for (int unsigned b = 0; b < beats; b++) begin
    dzh_frame_beat_t beat;
    int unsigned lane = $urandom_range(LANES - 1);
    int unsigned count = $urandom_range(LANES - lane, 1);
    if (b == beats - 1 && $urandom_range(7) == 0) count = 0;
    beat = '0;
    beat.valid = 1'b1;
    beat.first = b == 0;
    beat.last = b == beats - 1;
    beat.frame_id = frame.frame_id;
    beat.port = PORT_W'(port);
    for (int l = 0; l < LANES; l++) beat.data[l] = 8'($urandom);
    for (int unsigned k = 0; k < count; k++) begin
      beat.keep[lane+k] = 1'b1;
      frame.bytes.push_back(beat.data[lane+k]);
    end
    cycles[at+b] = beat;
  end
endtask

function automatic dzh_verdict_t slow_case_verdict(input int port, input slow_frame_t frame,
                                                   input bit waiting);
  dzh_verdict_t verdict = '0;
  verdict.valid = 1'b1;
  verdict.good = frame.good;
  verdict.reason = frame.reason;
  verdict.port = PORT_W'(port);
  verdict.frame_id = frame.frame_id;
  verdict.length = OFS_W'(frame.bytes.size());
  verdict.waiting = waiting;
  return verdict;
endfunction

// a random final verdict
function automatic void slow_case_final(inout slow_frame_t frame);
  frame.good   = $urandom_range(1);
  frame.reason = frame.good ? VERDICT_GOOD : dzh_verdict_e'($urandom_range(6, 1));
endfunction

task automatic slow_case(input int port, input slow_case_t test_case, input int unsigned tail);
  dzh_frame_beat_t            beats            [$];
  dzh_verdict_t               verdicts         [$];
  dzh_settle_t                settles          [$];
  logic            [TS_W-1:0] stamps           [$];
  slow_frame_t                leader;
  slow_frame_t                subject;
  slow_frame_t                follower;
  dzh_settle_t                settle;
  bit                         subject_waits;
  int                         subject_at;
  int                         subject_last;
  int                         follower_at;
  int                         leader_verdict;
  int                         subject_verdict;
  int                         follower_verdict;
  int                         settle_at;
  int                         cycles;

  subject_waits = test_case.kind == CASE_SETTLED || test_case.kind == CASE_CANCELLED;
  subject_at = 5 + $urandom_range(2);
  subject_last = subject_at + int'(test_case.beats) - 1;
  follower_at = subject_last + 1 + $urandom_range(2);
  subject_verdict = subject_last + test_case.offset;
  leader_verdict = 4 + $urandom_range(1);
  if (leader_verdict >= subject_verdict) leader_verdict = subject_verdict - 1;
  follower_verdict = follower_at - 2 + $urandom_range(3);
  if (follower_verdict <= subject_verdict) follower_verdict = subject_verdict + 1;
  settle_at = (subject_waits ? subject_verdict : follower_verdict) + int'(test_case.delay);
  cycles = SLOW_CASE_CYCLES;
  if (follower_at >= cycles) cycles = follower_at + 1;
  if (follower_verdict >= cycles) cycles = follower_verdict + 1;
  if (settle_at >= cycles) cycles = settle_at + 1;
  cycles += int'(tail);
  repeat (cycles) begin
    beats.push_back('0);
    verdicts.push_back('0);
    settles.push_back('0);
  end

  // frames, the leader one cycle before the subject's earliest start
  slow_case_frame(port, 1, 4, beats, leader);
  slow_case_frame(port, test_case.beats, subject_at, beats, subject);
  slow_case_frame(port, 1, follower_at, beats, follower);
  slow_case_final(leader);
  if (test_case.kind == CASE_BAD) begin
    subject.good   = 1'b0;
    subject.reason = dzh_verdict_e'($urandom_range(6, 1));
  end
  if (subject_waits) slow_case_final(follower);
  verdicts[leader_verdict] = slow_case_verdict(port, leader, 1'b0);
  verdicts[subject_verdict] = slow_case_verdict(port, subject, subject_waits);
  verdicts[follower_verdict] = slow_case_verdict(port, follower, !subject_waits);

  // one settle event from the end of the last range through the waiting frame
  settle = '0;
  settle.valid = 1'b1;
  settle.port = PORT_W'(port);
  settle.cancel = subject_waits ? test_case.kind == CASE_CANCELLED : $urandom_range(1);
  settle.first_id = slow_settle_seen[port] ? slow_settle_last[port] + 1'b1 : leader.frame_id;
  settle.last_id = subject_waits ? subject.frame_id : follower.frame_id;
  settles[settle_at] = settle;
  slow_settle_seen[port] = 1'b1;
  slow_settle_last[port] = settle.last_id;
  slow_settle_count[settle.cancel]++;
  if (settle.cancel) begin
    if (subject_waits) begin
      subject.good   = 1'b0;
      subject.reason = VERDICT_CANCEL;
    end else begin
      follower.good   = 1'b0;
      follower.reason = VERDICT_CANCEL;
    end
  end

  slow_case_kind[port][subject.frame_id] = test_case.kind;
  if (subject_waits) begin
    slow_case_waits[port][subject.frame_id] = 1'b1;
  end else begin
    slow_case_waits[port][follower.frame_id] = 1'b1;
  end
  slow_sent[port].push_back(leader);
  slow_sent[port].push_back(subject);
  slow_sent[port].push_back(follower);
  stamps = '{leader.stamp, subject.stamp, follower.stamp};
  slow_queue(port, beats, verdicts, settles, stamps);
endtask

task automatic test_slow_same_cycle();
  slow_case_t cases   [$];
  slow_case_t order   [$];
  bit         reached;

  release_reset();
  foreach (slow_settle_seen[p]) slow_settle_seen[p] = 1'b0;
  slow_settle_count  = '{0, 0};
  slow_reach_verdict = '{0, 0, 0, 0};
  slow_reach_settle  = '{0, 0};

  // ids follow the mark count, so no mark needs a cycle of its own
  foreach (slow_next_id[p]) begin
    slow_next_id[p] = (FRAME_ID_W'($urandom) & ~FRAME_ID_W'(SLOW_STAMP_SLOTS - 1)) |
        FRAME_ID_W'(slow_mark_count[p] % SLOW_STAMP_SLOTS);
  end

  for (int unsigned beats = 1; beats <= 3; beats++) begin
    for (int offset = -2; offset <= 4; offset++) begin
      for (int kind = CASE_GOOD; kind <= CASE_CANCELLED; kind++) begin
        for (int unsigned delay = 1; delay <= 4; delay++) begin
          cases.push_back('{beats, offset, slow_case_e'(kind), delay});
        end
      end
    end
  end

  // one port at a time, with the host always ready
  u_slow_snk.ready_pct = 100;
  for (int p = 0; p < NUM_PORTS; p++) begin
    order = cases;
    order.shuffle();
    foreach (order[c]) slow_case(p, order[c], $urandom_range(8));
    slow_drive();
    slow_check(1'b1);
  end

  // every port at once, spaced so that the output keeps up and no frame is dropped
  for (int p = 0; p < NUM_PORTS; p++) begin
    order = cases;
    order.shuffle();
    foreach (order[c]) begin
      slow_case(p, order[c], SLOW_CASE_CYCLES * (NUM_PORTS - 1) + $urandom_range(8));
    end
  end
  slow_drive();
  slow_check(1'b1);

  reg_check(HOST_SLOW_FRAMES, model_read(HOST_SLOW_FRAMES));
  reg_check(HOST_SLOW_DROPPED, model_read(HOST_SLOW_DROPPED));
  $display("slow frames sent %0d, dropped %0d", model_slow_frames, model_slow_dropped);
  $display("verdict in the load cycle: %0d good, %0d bad, %0d waiting settled, %0d cancelled",
           slow_reach_verdict[CASE_GOOD], slow_reach_verdict[CASE_BAD],
           slow_reach_verdict[CASE_SETTLED], slow_reach_verdict[CASE_CANCELLED]);
  $display("settle in the load cycle: %0d good, %0d cancelled, %0d over a final verdict",
           slow_reach_settle[0], slow_reach_settle[1], slow_reach_final);
  $display("settle over a head ready to send: %0d cycles, in the cycle it is sent: %0d",
           slow_reach_ready, slow_reach_read);
  reached = slow_reach_settle[0] != 0 && slow_reach_settle[1] != 0 && slow_reach_final != 0 &&
      slow_reach_ready != 0 && slow_reach_read != 0;
  foreach (slow_reach_verdict[k]) reached &= slow_reach_verdict[k] != 0;
  if (!reached) begin
    fail("a same-cycle case was never met");
  end
endtask

// an access in the first cycle after reset, and a reset in mid-traffic
task automatic reset_bfms();
  u_axil.awvalid = 1'b0;
  u_axil.wvalid = 1'b0;
  u_axil.arvalid = 1'b0;
  u_axil.bready = 1'b0;
  u_axil.rready = 1'b0;
  u_txi_src.restart();
  u_log_src.restart();
endtask

task automatic first_cycle_access();
  logic [31:0] data;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] value = $urandom;
  int unsigned release_edge;

  u_axil.max_delay = 0;
  u_txi_src.valid_pct = 100;
  u_txi_snk.ready_pct = 100;
  @(negedge clk);
  rst = 1'b0;
  release_edge = cycle + 1;
  #1;
  if (!s_axil_awready || !s_axil_wready || !s_axil_arready || !s_axis_txi_tready) begin
    fail("a ready is low in the first cycle after reset");
  end
  fork
    axil_write(HOST_SCRATCH, value, write_resp);
    axil_read(HOST_ID, data, read_resp);
    txi_send_frame(1);
  join
  void'(model_write(HOST_SCRATCH, value));
  if (u_axil.aw_edge != release_edge || u_axil.w_edge != release_edge ||
      u_axil.ar_edge != release_edge) begin
    fail($sformatf(
         "first transfers at edges aw %0d w %0d ar %0d, reset released count_before %0d",
         u_axil.aw_edge,
         u_axil.w_edge,
         u_axil.ar_edge,
         release_edge
         ));
  end
  if (write_resp !== OKAY || read_resp !== OKAY || data !== HOST_ID_RESET) begin
    fail("first access after reset answered wrongly");
  end
  reg_check(HOST_SCRATCH, value);
  txi_check(100);
endtask

task automatic test_reset();
  logic [31:0] status;
  int unsigned records_out;
  int unsigned merged;
  int unsigned lost;

  first_cycle_access();

  for (int round = 0; round < 6; round++) begin
    // traffic everywhere, then a reset at a random cycle
    u_axil.max_delay = 2;
    u_log_src.valid_pct = 80;
    u_log_snk.ready_pct = 40;
    u_txi_src.valid_pct = 80;
    u_txi_snk.ready_pct = 40;
    tbl_delay_fixed = 80;
    fork
      log_traffic(1000);
      for (int f = 0; f < 1000; f++) txi_send_frame($urandom_range(8, 1));
      reject_drive(100000, 20);
      event_drive(100000, 10, 1'b0, NUM_VENUES + 1);
      begin
        for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 200, 4, 10, 10);
        slow_drive();
      end
      begin
        reg_write(HOST_SCRATCH, $urandom);
        stage_write_all();
        reg_write(HOST_TBL_CMD, tbl_command(1, 5, 1'b1));
        forever reg_read(HOST_TBL_STATUS, status);
      end
      wait_cycles($urandom_range(400, 40));
    join_any
    disable fork;

    rst = 1'b1;
    reset_bfms();
    foreach (reject_in[l]) reject_in[l] = '0;
    foreach (event_in[e]) event_in[e] = '0;
    foreach (slow_in[p]) begin
      slow_in[p] = '0;
      verdict_in[p] = '0;
      settle_in[p] = '0;
      mark_in[p] = 1'b0;
      slow_beats[p].delete();
      slow_verdicts[p].delete();
      slow_settles[p].delete();
      slow_settle_seen[p] = 1'b0;
      slow_marks[p].delete();
      slow_stamps[p].delete();
      slow_sent[p].delete();
      slow_mark_count[p] = 0;
    end
    wait_cycles($urandom_range(4, 1));
    u_reject_snk.clear();
    u_event_snk.clear();
    u_slow_snk.clear();
    reject_offered.delete();
    event_offered.delete();
    u_log_snk.clear();
    u_txi_snk.clear();
    log_expect.delete();
    txi_expect.delete();
    log_credit_edges.delete();
    log_open.delete();
    log_credits_free = LOG_ORDERS;
    tbl_delay_fixed  = -1;
    model_reset();
    stage_model = '0;

    // everything back at its reset value and working
    first_cycle_access();
    for (int ofs = 0; ofs < 'h100; ofs += 4) begin
      reg_check(host_offset(ofs), model_read(host_offset(ofs)));
    end
    log_traffic(40);
    log_check(5000);
    tbl_access(1'b1, TBL_ID_W'($urandom_range(TBL_TARGETS, 1)), TBL_IDX_W'($urandom));
    for (int f = 0; f < 10; f++) txi_send_frame($urandom_range(8, 1));
    txi_check(2000);
    reg_check(HOST_LOG_RECORDS, model_read(HOST_LOG_RECORDS));
    reg_check(HOST_TXI_FRAMES, model_read(HOST_TXI_FRAMES));

    // the receive queues hold nothing from before the reset
    u_reject_snk.ready_pct = 100;
    reject_drive(300, 3);
    reject_check(1'b1, -1);
    u_event_snk.ready_pct = 100;
    event_drive(300, 2, 1'b0, NUM_VENUES + 1);
    event_check(records_out, merged, lost);
    u_slow_snk.ready_pct = 100;
    for (int p = 0; p < NUM_PORTS; p++) slow_build(p, 5, 100, 0, 0);
    slow_drive();
    slow_check(1'b1);
    if (merged != 0 || lost != 0) begin
      fail("events merged or lost after reset");
    end
    for (int ofs = 'h80; ofs < 'h100; ofs += 4) begin
      reg_check(host_offset(ofs), model_read(host_offset(ofs)));
    end
  end
endtask
