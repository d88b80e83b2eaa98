module dzh_book_chk
  import dzh_pkg::*;
#(
    parameter int BANKS = 4,
    parameter int WB_ENTRIES = 8,
    parameter int COUNT_W = 4
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              init_done,
    input logic [MSG_SLOTS-1:0]              key_slot,
    input logic                              key_now,
    input logic [MSG_TAG_W-1:0]              key_tag,
    input logic                              result_valid,
    input logic [MSG_TAG_W-1:0]              result_tag,
    input logic                              result_hit,
    input logic                              state_valid,
    input logic [          2:0]              state_tag,
    input logic                              pending_valid,
    input logic                              direct_update,
    input logic                              pending_fire,
    input logic [    BANKS-1:0]              bank_push,
    input logic [    BANKS-1:0][COUNT_W-1:0] bank_occupancy,
    input logic [    BANKS-1:0][        2:0] known_bank,
    input logic [          2:0]              unknown_bank,
    input logic                              stall
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // message interface contract
  a_one_key_per_cycle :
  assert property ($onehot0(key_slot));

  a_no_key_after_stall :
  assert property (init_done && stall |=> ##1 !(|key_slot));

  // fixed lookup latency, one lookup per cycle
  a_lookup_latency :
  assert property (key_now |-> ##3 (result_valid && result_tag == $past(key_tag, 3)));

  a_lookup_source :
  assert property (result_valid |-> $past(key_now, 3));

  a_state_after_hit :
  assert property (result_valid && result_hit |=> state_valid && state_tag == $past(
      result_tag[2:0]
  ));

  a_state_only_after_hit :
  assert property (state_valid |-> $past(result_valid && result_hit));

  // one update per cycle, and no wait outlives the next message
  a_one_update :
  assert property (!(direct_update && pending_fire));

  a_pending_alone :
  assert property (!(state_valid && pending_valid));

  // Entries in use, the pushes the stall rule counts, and the keys the feed can still show (next
  // cycle unless stall was high last cycle, the cycle after unless it is high now) fit the buffer.
  logic stall_last;

  always_ff @(posedge clk) begin
    stall_last <= stall;
  end

  // write buffers never overflow
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_bank_demand :
    assert property (32'(bank_occupancy[b]) + 32'(known_bank[b]) + 32'(unknown_bank) +
        32'(!stall_last) + 32'(!stall) <= WB_ENTRIES);

    a_push_has_room :
    assert property (bank_push[b] |-> 32'(bank_occupancy[b]) < WB_ENTRIES);

    a_occupancy_bound :
    assert property (32'(bank_occupancy[b]) <= WB_ENTRIES);
  end

endmodule
