// =============================================================================
// pbl_l2_data_pkg.sv
// Slice back-end internal types
// =============================================================================

package pbl_l2_data_pkg;

  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Data array geometry
  // ---------------------------------------------------------------------------
  localparam int MASK_PER_WORD = WORD_W / 8;
  localparam int WORD_ECC_IN_W = WORD_W + MASK_PER_WORD;
  localparam int WORD_CHK_W = secded_check_w(WORD_ECC_IN_W);
  localparam int GRANULE_W = WORD_ECC_IN_W + WORD_CHK_W;
  localparam int ROW_W = GRANULE_W * WORDS_PER_SEC;
  localparam int WORD_IDX_W = 2;

  localparam int BANK_QDEPTH = 16;
  localparam int BANK_QPTR_W = 4;
  localparam int BANK_AFULL = 4;
  localparam int FILL_DEPTH = 8;
  localparam int FILL_PTR_W = 3;
  localparam int FILL_STAGE_DEPTH = 2;
  localparam int PAY_DEPTH = BANK_QDEPTH + FILL_DEPTH;
  localparam int PAY_ADDR_W = 5;
  localparam int RSPBUF_DEPTH = 8;
  localparam int FDONE_DEPTH = 4;
  localparam int DRSP_DEPTH = 8;
  localparam int AMO_WRITE_C = 6;
  localparam int XRSP_HDR_W = $bits(xrsp_hdr_t);
  localparam int RSP_OUT_DEPTH = 3;

  // ---------------------------------------------------------------------------
  // Bank queue entry
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DOP_READ   = 3'd0,
    DOP_WRITE  = 3'd1,
    DOP_EVICT  = 3'd2,
    DOP_ATOMIC = 3'd3,
    DOP_FILL   = 3'd4
  } data_op_e;

  typedef struct packed {
    data_op_e                kind;
    logic [L2_ROW_W-1:0]     row;
    logic [LINE_ADDR_W-1:0]  line;
    logic                    sector_valid;
    logic                    dirty_valid;
    logic [SECTOR_BYTES-1:0] byte_mask;
    amo_op_e                 amo_op;
    logic                    amo_64;
    logic [WBB_IDX_W-1:0]    wbb_idx;
    xrsp_hdr_t               rsp;
  } bank_entry_t;

  // ---------------------------------------------------------------------------
  // Bank pipeline stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    data_op_e                 kind;
    logic [L2_ROW_W-1:0]      row;
    logic [LINE_ADDR_W-1:0]   line;
    logic                     zero_old;
    logic [WORDS_PER_SEC-1:0] touch;
    logic [WORDS_PER_SEC-1:0] lock;
    logic                     rmw;
    logic                     direct;
    logic                     sram_rd;
    logic                     rsp;
    logic                     fill;
    logic                     int_amo;
    logic                     fwd;
    logic [WORD_IDX_W-1:0]    amo_word;
    logic                     dirty_valid;
    logic [SECTOR_BYTES-1:0]  byte_mask;
    amo_op_e                  amo_op;
    logic                     amo_64;
    logic [WBB_IDX_W-1:0]     wbb_idx;
    xrsp_hdr_t                rsp_hdr;
    logic [L2_MSHR_W-1:0]     mshr;
    logic                     fill_err;
  } bank_stage_t;

  // ---------------------------------------------------------------------------
  // Memory fill beat, one sector
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SECTOR_IDX_W-1:0] sector;
    logic [L2_MSHR_W-1:0]    mshr;
    logic                    err;
    logic [L2_ROW_W-1:0]     row;
    logic [LINE_ADDR_W-1:0]  line;
    logic                    dirty;
    logic [SECTOR_W-1:0]     data;
  } fill_beat_t;

  typedef struct packed {
    logic [L2_MSHR_W-1:0]   mshr;
    logic                   err;
    logic [L2_ROW_W-1:0]    row;
    logic [LINE_ADDR_W-1:0] line;
    logic                   dirty;
  } fill_hdr_t;

  // Fill sector waiting for the payload RAM write port
  typedef struct packed {
    logic [FILL_PTR_W-1:0] slot;
    logic [SECTOR_W-1:0]   data;
  } fill_stage_t;

  // ---------------------------------------------------------------------------
  // Eviction data into the write-back buffer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [WBB_IDX_W-1:0]    idx;
    logic [SECTOR_BYTES-1:0] mask;
    logic [SECTOR_W-1:0]     data;
  } evict_beat_t;

  // ---------------------------------------------------------------------------
  // Data error report from a bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    corr;
    logic                    uncorr;
    logic [LINE_ADDR_W-1:0]  line;
    logic [SECTOR_IDX_W-1:0] sector;
    logic [WORD_IDX_W-1:0]   word;
    logic [WORD_CHK_W-1:0]   syndrome;
  } ecc_evt_t;

  // ---------------------------------------------------------------------------
  // Write-back request to the memory port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [WBB_IDX_W-1:0]   idx;
    logic [LINE_ADDR_W-1:0] line;
    logic [NUM_SECTOR-1:0]  sector_mask;
    logic [MEM_ID_W-1:0]    id;
  } wr_req_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SECTOR_IDX_W-1:0] lowest_sector(input logic [NUM_SECTOR-1:0] mask);
    logic [SECTOR_IDX_W-1:0] idx;
    idx = '0;
    for (int sec = NUM_SECTOR - 1; sec >= 0; sec--) begin
      if (mask[sec]) idx = SECTOR_IDX_W'(sec);
    end
    return idx;
  endfunction

  function automatic logic [SECTOR_IDX_W-1:0] highest_sector(input logic [NUM_SECTOR-1:0] mask);
    logic [SECTOR_IDX_W-1:0] idx;
    idx = '0;
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      if (mask[sec]) idx = SECTOR_IDX_W'(sec);
    end
    return idx;
  endfunction

  // Words of a sector that a byte mask touches
  function automatic logic [WORDS_PER_SEC-1:0] words_of(input logic [SECTOR_BYTES-1:0] mask);
    logic [WORDS_PER_SEC-1:0] words;
    for (int word = 0; word < WORDS_PER_SEC; word++) begin
      words[word] = |mask[word*MASK_PER_WORD+:MASK_PER_WORD];
    end
    return words;
  endfunction

  function automatic logic [WORD_IDX_W-1:0] first_word(input logic [SECTOR_BYTES-1:0] mask);
    logic [WORD_IDX_W-1:0] idx;
    idx = '0;
    for (int word = WORDS_PER_SEC - 1; word >= 0; word--) begin
      if (|mask[word*MASK_PER_WORD+:MASK_PER_WORD]) idx = WORD_IDX_W'(word);
    end
    return idx;
  endfunction

endpackage
