package dzh_pcs_tx_pkg;

  localparam int BLOCK_W = 66;
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;

  // one encoded block waiting for the gearbox
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic               start;
    logic               last_fcs;
    logic               ends;
    logic [2:0]         term_bytes;
  } dzh_pcs_tx_entry_t;

endpackage
