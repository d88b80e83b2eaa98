module dzh_ord_txi_chk
  import dzh_pkg::*;
  import dzh_ord_pkg::*;
(
    input logic                             clk,
    input logic                             rst,
    input logic             [NUM_PORTS-1:0] head_start,
    input logic             [NUM_PORTS-1:0] head_buf,
    input host_desc_t       [NUM_PORTS-1:0] head_desc,
    input logic             [NUM_PORTS-1:0] release_en,
    input logic             [NUM_PORTS-1:0] release_buf,
    input dzh_hostres_req_t                 hostres_req,
    input dzh_hostres_rsp_t                 hostres_rsp,
    input logic                             event_push,
    input dzh_reject_e                      event_reason,
    input logic                             refuse,
    input logic                             port_refuse
);

  // grants as risk gave them, per buffer
  logic [NUM_PORTS-1:0][1:0] granted;
  logic                      outstanding;
  logic [   PORT_W-1:0]      req_port;
  logic                      req_buf;
  logic                      refused;

  assign refused = hostres_rsp.valid && outstanding && !hostres_rsp.granted;

  always_ff @(posedge clk) begin
    if (rst) begin
      granted <= '0;
      outstanding <= 1'b0;
    end else begin
      if (hostres_req.valid) begin
        outstanding <= 1'b1;
      end else if (hostres_rsp.valid) begin
        outstanding <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int b = 0; b < 2; b++) begin
          if (hostres_rsp.valid && outstanding && hostres_rsp.granted &&
              req_port == PORT_W'(p) && req_buf == 1'(b)) begin
            granted[p][b] <= 1'b1;
          end
          if (release_en[p] && release_buf[p] == 1'(b)) begin
            granted[p][b] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hostres_req.valid) begin
      req_port <= hostres_req.port;
      req_buf  <= hostres_req.buffer;
    end
  end

  // a session frame leaves only with its grant, so a refused one never does
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_session_frame_granted :
    assert property (@(posedge clk) disable iff (rst)
        head_start[p] && head_desc[p].session_mode |-> granted[p][head_buf[p]]);
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (rst) hostres_req.valid |-> !outstanding);

  // every refusal is counted once by its reason and reported with it
  a_refusal_counted :
  assert property (@(posedge clk) disable iff (rst)
      refused == (refuse || port_refuse) && !(refuse && port_refuse));
  a_port_refusal_reason :
  assert property (@(posedge clk) disable iff (rst)
      port_refuse |-> hostres_rsp.reason == REJ_WRONG_PORT);
  a_refusal_reported :
  assert property (@(posedge clk) disable iff (rst)
      refused |-> event_push && event_reason == hostres_rsp.reason);

endmodule
