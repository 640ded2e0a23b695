// =============================================================================
// pbl_l1_pkg.sv
// L1 internal sizes and pipeline types
// =============================================================================

package pbl_l1_pkg;

  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int L1_TAG_W = LINE_ADDR_W - L1_SET_W;
  localparam int TAG_ENTRY_W = L1_TAG_W + NUM_SECTOR;
  localparam int MSHR_IDX_W = 5;
  localparam int MERGE_CNT_W = 4;
  localparam int TARGET_IDX_W = 3;
  localparam int NUM_SLOT = 8;
  localparam int SLOT_W = 3;
  localparam int SLOT_DATA_W = LINE_W + LINE_BYTES;
  localparam int NUM_STORE = 16;
  localparam int STORE_IDX_W = 4;
  localparam int NUM_ATOMIC = 8;
  localparam int ATOMIC_IDX_W = 3;
  localparam int NUM_GEN = 4;
  localparam int GEN_W = 2;
  localparam int LOAD_CNT_W = 9;
  localparam int STORE_CNT_W = 3;
  localparam int OUTQ_DEPTH = 8;
  localparam int OUTQ_CNT_W = 4;
  localparam int SCRUB_GROUPS = 8;
  localparam int SCRUB_GROUP_W = 3;
  localparam int SCRUB_SETS = L1_SETS / SCRUB_GROUPS;
  localparam int SLICE_CNT_W = 5;
  localparam int NUM_PAIR = L1_WAYS / 2;
  localparam int PAIR_W = L1_WAY_W - 1;
  localparam int BANK_ROWS = 2 * L1_SETS;
  localparam int BANK_ROW_W = L1_SET_W + 1;
  localparam int RSP_DEPTH = 8;
  localparam int RSP_PTR_W = 3;
  localparam int RSP_CNT_W = 4;

  // ---------------------------------------------------------------------------
  // Crossbar transaction ids
  // ---------------------------------------------------------------------------
  // The top two bits name the table that issued the request, the rest index it.
  localparam logic [1:0] TXN_LOAD = 2'd0;
  localparam logic [1:0] TXN_STORE = 2'd1;
  localparam logic [1:0] TXN_ATOMIC = 2'd2;
  localparam logic [1:0] TXN_TOKEN = 2'd3;

  // ---------------------------------------------------------------------------
  // Pipeline operation
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_LOAD      = 3'd0,
    OP_STORE     = 3'd1,
    OP_ATOMIC    = 3'd2,
    OP_INSTALL   = 3'd3,
    OP_MALFORMED = 3'd4,
    OP_TOKEN     = 3'd5
  } l1_op_e;

  typedef struct packed {
    l1_op_e                  op;
    sm_op_e                  sm_op;
    logic [WARP_W-1:0]       warp;
    logic [REQ_TAG_W-1:0]    tag;
    logic                    phase;
    scope_e                  scope;
    logic                    hc;
    logic [LINE_ADDR_W-1:0]  line;
    logic [NUM_SECTOR-1:0]   sector_mask;
    logic [SLOT_W-1:0]       slot;
    logic [STORE_IDX_W-1:0]  store_id;
    logic [ATOMIC_IDX_W-1:0] atomic_id;
    logic [MSHR_IDX_W-1:0]   mshr;
    logic [SECTOR_BYTES-1:0] amo_bytes;
    amo_op_e                 amo_op;
    logic                    amo_64;
    logic                    merge;
  } l1_op_t;

  // ---------------------------------------------------------------------------
  // MSHR target and outbound queue entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [WARP_W-1:0]     warp;
    logic [REQ_TAG_W-1:0]  tag;
    logic                  phase;
    logic [NUM_SECTOR-1:0] sector_mask;
  } l1_target_t;

  typedef struct packed {
    xreq_kind_e              kind;
    logic [XTXN_W-1:0]       txn;
    scope_e                  scope;
    logic                    hc;
    logic [LINE_ADDR_W-1:0]  line;
    logic [NUM_SECTOR-1:0]   sector_mask;
    logic [SLOT_W-1:0]       slot;
    logic [SECTOR_BYTES-1:0] amo_bytes;
    amo_op_e                 amo_op;
    logic                    amo_64;
  } l1_outq_t;

  // Epochs of the eight ways of one set
  typedef logic [L1_WAYS-1:0][EPOCH_W-1:0] way_epoch_t;

  // ---------------------------------------------------------------------------
  // Response candidate
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sm_rsp_t rsp;
    logic    counted;
    logic    phase;
  } l1_rsp_t;

  // Carveout code to number of shared-memory ways
  function automatic logic [L1_WAY_W:0] carve_way_count(input logic [CARVE_W-1:0] code);
    return {1'b0, code, 1'b0};
  endfunction

endpackage
