// Symbol table definitions

package sng_symbol_pkg;

  import sng_pkg::*;

  localparam int unsigned SYM_WAYS = 2;
  localparam int unsigned SYM_SLOTS = 2;
  localparam int unsigned SYM_MAX_MOVES = 32;
  localparam int unsigned SYM_MOVES_W = 6;

  // One slot of a bucket
  typedef struct packed {
    logic             valid;
    logic [LEG_W-1:0] leg;
    logic [ID_W-1:0]  id;
  } sym_entry_t;

  typedef sym_entry_t [SYM_SLOTS-1:0] sym_bucket_t;

  // Stored code word of one place, and a bucket row of two
  typedef logic [SYM_SLOT_CODE_W-1:0] sym_code_t;

  typedef sym_code_t [SYM_SLOTS-1:0] sym_row_t;

  localparam int unsigned SYM_BUCKET_BITS = $bits(sym_row_t);

  // Place of one entry in the table
  typedef struct packed {
    logic                way;
    logic [BUCKET_W-1:0] bucket;
    logic                slot;
  } sym_loc_t;

  // Host address: a table place, or a search by the ID in the data word
  typedef struct packed {
    logic       by_id;
    logic [2:0] reserved;
    sym_loc_t   loc;
  } sym_host_addr_t;

  // Host write data for insert, delete and search
  typedef struct packed {
    logic [LEG_W-1:0] leg;
    logic [ID_W-1:0]  id;
  } sym_host_wdata_t;

  // Host read data
  typedef struct packed {
    logic                   existed;
    logic [SYM_MOVES_W-1:0] moves;
    sym_loc_t               loc;
    sym_entry_t             entry;
  } sym_host_rdata_t;

endpackage
