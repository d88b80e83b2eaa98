// Host accesses go through one server process. Tasks that call them are
// inlined at every call site, so keeping the bus handling in one place keeps
// the generated code small.
typedef enum int {
  OP_WRITE,
  OP_READ,
  OP_TBL_WRITE,
  OP_TBL_READ
} host_op_e;

class host_op;
  host_op_e         kind;
  logic     [ 15:0] addr;
  logic     [ 31:0] data;
  logic     [  1:0] resp;
  int               table_id;
  int               index;
  logic     [255:0] entry;
  bit               done;
endclass

host_op host_ops[$];

initial begin
  forever begin
    host_op op;
    @(posedge core_clk);
    while (host_ops.size() > 0) begin
      op = host_ops[0];
      case (op.kind)
        OP_WRITE: u_axil.write(op.addr, op.data, op.resp);
        OP_READ:  u_axil.read(op.addr, op.data, op.resp);
        default:  table_access(op);
      endcase
      op.done = 1;
      void'(host_ops.pop_front());
    end
  end
end

task automatic table_access(input host_op op);
  logic [1:0] resp;
  logic [31:0] word;
  bit write = op.kind == OP_TBL_WRITE;
  int tries = 0;
  if (write)
    for (int i = 0; i < 8; i++) begin
      u_axil.write(HOST_TBL_DATA0 + 16'(4 * i), op.entry[32*i+:32], resp);
      if (resp != 0) tb_error($sformatf("staging write bresp %0d", resp));
    end
  u_axil.write(HOST_TBL_CMD, {16'(op.index), 7'd0, write, 2'd0, 6'(op.table_id)}, resp);
  do begin
    repeat (4) @(posedge core_clk);
    u_axil.read(HOST_TBL_STATUS, word, resp);
    tries++;
  end while (word[0] && tries < 2000);
  if (word[1:0] != 0)
    tb_error(
        $sformatf(
        "table %0d %s %0d: TBL_STATUS %h", op.table_id, write ? "write" : "read", op.index, word));
  if (!write)
    for (int i = 0; i < 8; i++) begin
      u_axil.read(HOST_TBL_DATA0 + 16'(4 * i), word, resp);
      op.entry[32*i+:32] = word;
    end
endtask

task automatic host_do(input host_op op);
  host_ops.push_back(op);
  while (!op.done) @(posedge core_clk);
endtask

// register access
task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                         input logic [1:0] expect_resp = 2'b00);
  host_op op = new();
  op.kind = OP_WRITE;
  op.addr = addr;
  op.data = data;
  host_do(op);
  if (op.resp !== expect_resp)
    tb_error($sformatf("write %04h: bresp %0d, expected %0d", addr, op.resp, expect_resp));
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  host_op op = new();
  op.kind = OP_READ;
  op.addr = addr;
  host_do(op);
  data = op.data;
  if (op.resp !== 2'b00) tb_error($sformatf("read %04h: rresp %0d", addr, op.resp));
  if ($isunknown(data)) tb_error($sformatf("read %04h: data %h has unknown bits", addr, data));
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected, input string what,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error($sformatf(
             "%s (%04h): read %0d (%h), expected %0d (%h)",
             what,
             addr,
             data & mask,
             data & mask,
             expected & mask,
             expected & mask
             ));
endtask

task automatic poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                    input int tries, input string what);
  logic [31:0] data;
  for (int i = 0; i < tries; i++) begin
    reg_read(addr, data);
    if ((data & mask) == value) return;
    repeat (8) @(posedge core_clk);
  end
  tb_error($sformatf("%s: %04h reads %h after %0d polls", what, addr, data, tries));
endtask

// table engine
task automatic tbl_write(input int table_id, input int index, input logic [255:0] data);
  host_op op = new();
  op.kind = OP_TBL_WRITE;
  op.table_id = table_id;
  op.index = index;
  op.entry = data;
  host_do(op);
endtask

task automatic tbl_read(input int table_id, input int index, output logic [255:0] data);
  host_op op = new();
  op.kind = OP_TBL_READ;
  op.table_id = table_id;
  op.index = index;
  host_do(op);
  data = op.entry;
endtask

// resets
task automatic core_reset(input int cycles);
  @(posedge core_clk);
  core_rst <= 1;
  repeat (cycles) @(posedge core_clk);
  core_rst <= 0;
endtask

task automatic rx_reset(input int port, input int cycles);
  rx_rst_cycles[port] = cycles;
  wait (rx_rst[port] === 1'b1);
  wait (rx_rst[port] === 1'b0);
endtask

task automatic wait_init();
  for (int v = 0; v < NUM_VENUES; v++) begin
    poll(venue_addr(8'(v), BOOK_STATUS), 32'h1, 32'h1, 2000, "book sweep");
    poll(venue_addr(8'(v), TRIG_STATUS), 32'h1, 32'h1, 2000, "rule sweep");
  end
  poll(RISK_STATUS, 32'h1, 32'h1, 2000, "risk sweep");
endtask

task automatic wait_links(input int tries = 200);
  for (int p = 0; p < NUM_PORTS; p++)
    poll(port_addr(8'(p), PCS_RX_STATUS), 32'h10, 32'h10, tries, $sformatf("port %0d link", p));
endtask

// The time counter is zero in the cycle of the first edge that samples core_rst low and steps
// by the reset increment of 3 ns and 0x1a6031a6 units of 2^-32 ns from then on.
// Host writes split it into segments, each with its start cycle, its time there in units of
// 2^-32 ns and its increment. RX_CORR is kept with the cycle from which it holds.
longint time_start;
longint segment_start[$];
logic [95:0] segment_value[$];
logic [63:0] segment_increment[$];
longint correction_start[$];
logic [31:0] correction_value[$];
logic [63:0] increment_register;
logic [95:0] load_register;

function automatic void time_reset(longint release_edge);
  time_start = release_edge;
  increment_register = {32'd3, 32'h1a6031a6};
  segment_start.delete();
  segment_value.delete();
  segment_increment.delete();
  correction_start.delete();
  correction_value.delete();
  segment_start.push_back(release_edge);
  segment_value.push_back(96'd0);
  segment_increment.push_back(increment_register);
  correction_start.push_back(release_edge);
  correction_value.push_back(32'd0);
  load_register = '0;
endfunction

function automatic logic [95:0] time_units(longint cycle);
  int k = segment_start.size() - 1;
  if (k < 0 || cycle <= time_start) return '0;
  while (k > 0 && segment_start[k] > cycle) k--;
  return segment_value[k] + 96'(cycle - segment_start[k]) * 96'(segment_increment[k]);
endfunction

function automatic logic [63:0] time_at(longint cycle);
  logic [95:0] units = time_units(cycle);
  return units[95:32];
endfunction

function automatic logic [63:0] rx_stamp(longint cycle);
  int k = correction_start.size() - 1;
  while (k > 0 && correction_start[k] > cycle) k--;
  return time_at(cycle) + ((k < 0) ? 64'd0 : 64'($signed(correction_value[k])));
endfunction

// a write to the time unit, applied to the segments from its request cycle w
task automatic time_write(input logic [15:0] addr, input logic [31:0] data);
  longint w;
  logic [95:0] value;
  reg_write(addr, data);
  w = ((u_axil.aw_edge > u_axil.w_edge) ? u_axil.aw_edge : u_axil.w_edge) + 1;
  case (addr)
    TS_INCR_NS, TS_INCR_FRAC: begin
      if (addr == TS_INCR_NS) increment_register[63:32] = {24'd0, data[7:0]};
      else increment_register[31:0] = data;
      value = time_units(w + 2);
      segment_start.push_back(w + 2);
      segment_value.push_back(value);
      segment_increment.push_back(increment_register);
    end
    TS_LOAD_LO: load_register[63:32] = data;
    TS_LOAD_HI: load_register[95:64] = data;
    TS_LOAD_FRAC: load_register[31:0] = data;
    TS_CMD: begin
      if (data[0]) value = load_register;
      else if (data[1]) value = time_units(w + 3) + {load_register[95:32], 32'd0};
      if (data[1:0] != 0) begin
        segment_start.push_back(w + 3);
        segment_value.push_back(value);
        segment_increment.push_back(increment_register);
      end
    end
    TS_RX_CORR: begin
      correction_start.push_back(w + 1);
      correction_value.push_back(data);
    end
    default: ;
  endcase
endtask

// reset, table sweeps and RX lock before every test
task automatic start_up();
  model = new();
  core_rst <= 1;
  for (int p = 0; p < NUM_PORTS; p++) rx_rst_cycles[p] = 16;
  repeat (32) @(posedge core_clk);
  core_rst <= 0;
  time_reset(longint'(core_edge) + 1);
  repeat (4) @(posedge core_clk);
  wait_init();
  wait_links();
endtask

// feed templates
task automatic prog_msg_type(input int venue, input int type_index, input bit enable,
                             input int book_op);
  logic [255:0] entry = '0;
  entry[0] = enable;
  entry[6:4] = 3'(book_op);
  model.types[venue][type_index] = '{enable: enable, book_op: book_op};
  tbl_write(TBL_MSG_TYPE, venue * 32 + type_index, entry);
endtask

task automatic prog_field(input int venue, input int type_index, input int desc_index,
                          input field_desc_t desc);
  logic [255:0] entry = '0;
  entry[0] = desc.enable;
  entry[1] = desc.little;
  entry[2] = desc.is_signed;
  entry[5:4] = (desc.width == 1) ? 2'd0 : (desc.width == 2) ? 2'd1 : (desc.width == 4) ? 2'd2 : 2'd3;
  entry[10:8] = 3'(desc.slot);
  entry[23:16] = 8'(desc.offset);
  model.descs[venue][type_index][desc_index] = desc;
  tbl_write(TBL_FIELD_DESC, venue * 256 + type_index * 8 + desc_index, entry);
endtask

task automatic feed_commit(input int venue);
  reg_write(venue_addr(8'(venue), FEED_COMMIT), 1);
  poll(venue_addr(8'(venue), FEED_STATUS), 32'h1, 32'h0, 200, "feed commit");
  model.commit_feed(venue);
endtask

task automatic feed_start(input int venue, input logic [63:0] first_seq);
  reg_write(venue_addr(8'(venue), FEED_EXPECTED_LO), first_seq[31:0]);
  reg_write(venue_addr(8'(venue), FEED_EXPECTED_HI), first_seq[63:32]);
  reg_write(venue_addr(8'(venue), FEED_CTRL), 1);
  model.expected[venue] = first_seq;
  model.feed_enable[venue] = 1;
endtask

// instruments and rules
task automatic add_instrument(input int venue, input logic [31:0] key, input int instr,
                              input int rule);
  int table_number, bucket;
  if (!model.place_key(venue, key, instr, rule, table_number, bucket)) begin
    tb_error($sformatf("no free hash slot for key %h", key));
    return;
  end
  tbl_write(table_number == 0 ? TBL_HASH0 : TBL_HASH1, venue * 16384 + bucket, model.bucket_entry(
            venue, table_number, bucket));
endtask

task automatic prog_rule(input int venue, input int index, input rule_t rule);
  logic [255:0] entry = '0;
  entry[31:0] = rule.type_mask;
  entry[32]   = rule.enable;
  for (int j = 0; j < 4; j++) begin
    entry[43*j+33] = rule.cond[j].en;
    entry[43*j+34+:4] = 4'(rule.cond[j].lhs);
    entry[43*j+38+:3] = 3'(rule.cond[j].op);
    entry[43*j+41+:3] = 3'(rule.cond[j].rhs);
    entry[43*j+44+:32] = rule.cond[j].value;
  end
  entry[207:205] = 3'(rule.session);
  entry[208] = rule.side;
  entry[212:209] = 4'(rule.price_src);
  entry[228:213] = rule.price_ofs;
  entry[231:229] = 3'(rule.qty_src);
  entry[255:232] = rule.qty;
  model.rules[venue][index] = rule;
  tbl_write(TBL_RULE, venue * 16384 + index, entry);
endtask

task automatic prog_book(input int venue, input int instr, input book_t state);
  logic [255:0] entry = '0;
  entry[31:0] = state.bid_px;
  entry[63:32] = state.bid_qty;
  entry[95:64] = state.ask_px;
  entry[127:96] = state.ask_qty;
  entry[159:128] = state.last_px;
  entry[191:160] = state.last_qty;
  model.book[venue][instr] = state;
  tbl_write(TBL_BOOK_STATE, venue * 16384 + instr, entry);
endtask

// risk
task automatic prog_limit(input int venue, input int profile, input limit_t limit);
  logic [255:0] entry = '0;
  entry[31:0] = limit.max_long;
  entry[63:32] = limit.max_short;
  entry[95:64] = limit.max_qty;
  entry[159:96] = limit.max_notional;
  entry[191:160] = limit.collar;
  model.limits[venue][profile] = limit;
  tbl_write(TBL_LIMIT, venue * 256 + profile, entry);
  note_risk_item(venue * 256 + profile, entry, 1);
endtask

task automatic prog_risk_instr(input int venue, input int instr, input risk_instr_t state);
  logic [255:0] entry = '0;
  entry[31:0] = state.position;
  entry[95:32] = state.notional;
  entry[127:96] = state.ref_px;
  entry[135:128] = state.profile;
  model.risk_instr[venue][instr] = state;
  tbl_write(TBL_RISK_INSTR, venue * 16384 + instr, entry);

  // the replay takes a whole-entry write as an adjustment that sets every field
  entry[141:136] = 6'b110101;
  note_risk_item(venue * 16384 + instr, entry);
endtask

task automatic prog_risk_session(input int session, input risk_session_t rs);
  logic [255:0] entry = '0;
  entry[0] = rs.enable;
  entry[1] = rs.kill;
  entry[2] = rs.mode;
  entry[4] = 1'(rs.port);
  entry[27:16] = 12'(rs.order_bytes);
  entry[47:32] = 16'(rs.depth);
  entry[63:48] = 16'(rs.refill);
  entry[79:64] = 16'(rs.interval);
  entry[95:80] = 16'(rs.tokens);
  model.risk_sess[session] = rs;
  tbl_write(TBL_RISK_SESSION, session, entry);
  model.session_written(session, longint'(core_edge));
endtask

// TCP sessions and templates
task automatic prog_session(input int session, input session_t sess);
  logic [255:0] entry = '0;
  entry[0] = sess.enable;
  entry[3:1] = 3'(sess.port);
  entry[7:4] = 4'(sess.wscale);
  entry[63:32] = sess.local_ip;
  entry[95:64] = sess.remote_ip;
  entry[111:96] = sess.local_port;
  entry[127:112] = sess.remote_port;
  entry[159:128] = sess.iss;
  entry[175:160] = sess.ipid;
  entry[207:176] = sess.peer_wnd;
  model.sessions[session] = sess;
  model.snd_nxt[session] = sess.iss;
  model.ipid[session] = sess.ipid;
  tbl_write(TBL_SESSION, session, entry);
endtask

task automatic prog_template(input int session, input template_t t);
  logic [255:0] entry;
  for (int row = 0; row < 4; row++) begin
    entry = '0;
    for (int k = 0; k < 32; k++)
    if (32 * row + k < t.frame.size()) entry[8*k+:8] = t.frame[32*row+k];
    tbl_write(TBL_TEMPLATE, session * 4 + row, entry);
  end
  entry = '0;
  entry[7:0] = 8'(t.frame.size());
  entry[15:8] = 8'(t.ip_ofs);
  entry[23:16] = 8'(t.tcp_ofs);
  for (int f = 0; f < TF_COUNT; f++) entry[24+8*f+:8] = 8'(t.field[f]);
  entry[119:112] = t.buy_byte;
  entry[127:120] = t.sell_byte;
  tbl_write(TBL_TEMPLATE_FMT, session, entry);
  model.shadow[session] = t;
endtask

task automatic commit_template(input int session);
  reg_write(session_addr(8'(session), ORD_SESSION_COMMIT), 1);
  poll(session_addr(8'(session), ORD_SESSION_STATUS), 32'h1, 32'h0, 200, "template commit");
  model.templates[session] = model.shadow[session];
  model.committed[session] = 1;
endtask

task automatic set_ack(input int session, input logic [31:0] ack, input logic [15:0] window);
  reg_write(session_addr(8'(session), ORD_SESSION_ACK), ack);
  reg_write(session_addr(8'(session), ORD_SESSION_WINDOW), {16'd0, window});
  model.ack_reg[session] = ack;
  model.window_reg[session] = window;
endtask

// multicast filter of a feed port
task automatic prog_filter(input int port, input int entry_index, input logic [31:0] group,
                           input logic [15:0] udp_port);
  logic [255:0] entry = '0;
  entry[0] = 1;
  entry[47:16] = group;
  entry[63:48] = udp_port;
  if (model.filter_group[port].size() <= entry_index) begin
    model.filter_group[port].push_back(group);
    model.filter_port[port].push_back(udp_port);
  end else begin
    model.filter_group[port][entry_index] = group;
    model.filter_port[port][entry_index]  = udp_port;
  end
  tbl_write(TBL_FILTER, port * 16 + entry_index, entry);
endtask
