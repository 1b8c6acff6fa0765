// =============================================================================
// tol_msgmem_pkg.sv : types shared by the tol_msgmem blocks
// =============================================================================

package tol_msgmem_pkg;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned SUBSET_W = 6;  // subset of a slot, 0 .. NLANE-1
  localparam int unsigned COUNT_W = 7;  // subsets of a slot, 1 .. NLANE
  localparam int unsigned GAP_W = 8;  // idle cycles before a slot in its layer

  // ===========================================================================
  // Operations through the bank arbiter
  // ===========================================================================
  typedef enum logic [2:0] {
    KIND_SLOT       = 3'd0,  // engine slot from tol_graph
    KIND_LOAD       = 3'd1,  // load beat
    KIND_READ       = 3'd2,  // readout beat
    KIND_FIX        = 3'd3,  // restart fix of one word
    KIND_POST_READ  = 3'd4,  // post-processing read of one word
    KIND_POST_WRITE = 3'd5   // post-processing write of one word
  } op_kind_e;

  // load data of one lane
  typedef struct packed {
    tol_pkg::llr_t prior;
    logic          det;
  } load_data_t;

  // logged lane of a slot
  typedef struct packed {
    logic                          valid;
    logic [tol_pkg::BANK_W-1:0]    bank;
    logic [tol_pkg::BANKADR_W-1:0] addr;
    logic [SUBSET_W-1:0]           subset;
  } log_lane_t;

  // bank word of one lane
  typedef struct packed {
    logic [tol_pkg::BANK_W-1:0]    bank;
    logic [tol_pkg::BANKADR_W-1:0] addr;
  } bank_addr_t;

endpackage
