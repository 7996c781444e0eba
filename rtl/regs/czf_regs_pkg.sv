// Register unit definitions

package czf_regs_pkg;

  import czf_pkg::*;

  // Profile window field widths
  localparam int unsigned P_Z_W = 9;
  localparam int unsigned P_MB_W = 5;
  localparam int unsigned P_NB_W = 7;
  localparam int unsigned P_ITER_W = 5;
  localparam int unsigned P_OFFSET_W = 4;
  localparam int unsigned P_ROW_W = 4;
  localparam int unsigned P_WEIGHT_W = 6;
  localparam int unsigned P_COLUMN_W = 6;
  localparam int unsigned P_SHIFT_W = 9;
  localparam int unsigned P_INDEX_W = 5;
  localparam int unsigned P_ROWS = 16;
  localparam int unsigned P_ENTRIES = 32;
  localparam int unsigned P_TABLE_DEPTH = P_ROWS * P_ENTRIES;
  localparam int unsigned P_TABLE_ADDR_W = P_ROW_W + P_INDEX_W;
  localparam int unsigned P_K_W = 16;
  localparam int unsigned P_OFFSET_ADDR_W = 12;

  // Validation limits
  localparam int unsigned P_Z_MIN = 16;
  localparam int unsigned P_MB_MIN = 4;
  localparam int unsigned P_ITER_MAX = 16;
  localparam int unsigned P_COL_WEIGHT_W = 4;

  // Framer setting limits
  localparam int unsigned AW_LEN_MAX = 128;

  // Profile header as held in the table
  typedef struct packed {
    logic [P_Z_W-1:0] z;
    logic [P_MB_W-1:0] mb;
    logic [P_NB_W-1:0] nb;
    logic [P_ITER_W-1:0] iter_limit;
    logic [P_OFFSET_W-1:0] offset;
    logic [P_ROWS-1:0][P_ROW_W-1:0] order;
    logic [P_ROWS-1:0][P_WEIGHT_W-1:0] weight;
  } czf_prof_hdr_t;

  // One circulant of a base row
  typedef struct packed {
    logic [P_SHIFT_W-1:0]  shift;
    logic [P_COLUMN_W-1:0] column;
  } czf_prof_entry_t;

  // APB access forwarded to the profile unit (window access or select write)
  typedef struct packed {
    logic valid;
    logic write;
    logic select;
    logic select_rx;
    logic [PROFILE_W-1:0] profile;
    logic [P_OFFSET_ADDR_W-1:0] offset;
    logic [APB_DATA_W-1:0] wdata;
  } czf_prof_req_t;

  typedef struct packed {
    logic stall;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
    czf_sel_e select_code;
  } czf_prof_rsp_t;

  // Profile state seen by the registers
  typedef struct packed {
    logic ready;
    logic validator_busy;
    logic validation_done;
    logic tx_switch_done;
    logic rx_switch_done;
    logic tx_pending_valid;
    logic rx_pending_valid;
    logic tx_loaded;
    logic rx_loaded;
    logic [PROFILE_W-1:0] tx_active;
    logic [PROFILE_W-1:0] rx_active;
    logic [PROFILE_W-1:0] tx_pending;
    logic [PROFILE_W-1:0] rx_pending;
    logic [P_K_W-1:0] tx_active_k;
    logic [P_K_W-1:0] rx_active_k;
    logic [P_K_W-1:0] tx_pending_k;
    logic [P_K_W-1:0] rx_pending_k;
  } czf_prof_state_t;

endpackage
