// =============================================================================
// pbl_l2_tag_pkg.sv
// Slice front-end types shared by pipeline and MSHRs
// =============================================================================

package pbl_l2_tag_pkg;

  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Tags are sized for the smallest slice (64 sets), zero-extended above that
  localparam int TAG_W = LINE_ADDR_W - 6;
  localparam int TGT_DEPTH = 128;
  localparam int TGT_W = 7;
  localparam int TGT_CNT_W = TGT_W + 1;
  localparam int LRU_W = L2_WAYS - 1;
  localparam int ENTRY_W = TAG_W + 3 + 2 * NUM_SECTOR;
  localparam int ECC_W = secded_check_w(ENTRY_W);
  localparam int CODE_W = ENTRY_W + ECC_W;
  localparam int ROW_W = L2_WAYS * CODE_W;
  localparam int SYND_W = ECC_W;
  localparam int TOK_DEPTH = 16;
  localparam int TOK_CNT_W = $clog2(TOK_DEPTH + 1);
  // Bank command without its write data, which is the low field
  localparam int BANK_CTL_W = $bits(bank_cmd_t) - SECTOR_W;

  // Walks sharing the set walker
  localparam int WALK_N = 2;
  localparam int WALK_SYS = 0;
  localparam int WALK_MAINT = 1;

  // ---------------------------------------------------------------------------
  // Tag entry, one per way
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  hc;
    logic                  lv;
    logic                  pend;
    logic [NUM_SECTOR-1:0] valid;
    logic [NUM_SECTOR-1:0] dirty;
  } tag_entry_t;

  typedef tag_entry_t [L2_WAYS-1:0] tag_row_t;

  // ---------------------------------------------------------------------------
  // Pipeline operation
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OPSRC_QUEUE  = 2'd0,
    OPSRC_REPLAY = 2'd1,
    OPSRC_WALK   = 2'd3
  } op_src_e;

  typedef struct packed {
    op_src_e               src;
    xreq_hdr_t             hdr;
    logic [L2_MSHR_W-1:0]  mshr;
    logic [L2_WAY_W-1:0]   mway;
    logic [NUM_SECTOR-1:0] marrived;
    logic [NUM_SECTOR-1:0] merr;
    logic [NUM_SECTOR-1:0] mdone;
    logic                  mhc;
    logic                  mmark;
    logic                  mearly;
    logic [WALK_N-1:0]     walk;
  } op_t;

  // ---------------------------------------------------------------------------
  // Park reasons
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PARK_QUOTA = 3'd0,
    PARK_MSHR  = 3'd1,
    PARK_POOL  = 3'd2,
    PARK_WBB   = 3'd3,
    PARK_NOWAY = 3'd4,
    PARK_PW    = 3'd5
  } park_e;

  typedef enum logic [1:0] {
    QACT_NONE   = 2'd0,
    QACT_POP    = 2'd1,
    QACT_REWIND = 2'd2,
    QACT_PARK   = 2'd3
  } qact_e;

  // ---------------------------------------------------------------------------
  // MSHR commands from T4
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MCMD_ALLOC = 3'd0,
    MCMD_JOIN  = 3'd1,
    MCMD_POP   = 3'd2,
    MCMD_REARM = 3'd3,
    MCMD_AGAIN = 3'd4
  } mcmd_e;

  typedef struct packed {
    mcmd_e                  kind;
    logic [L2_MSHR_W-1:0]   mshr;
    logic [LINE_ADDR_W-1:0] line;
    logic [L2_WAY_W-1:0]    way;
    logic [PART_W-1:0]      part;
    logic [NUM_SECTOR-1:0]  fetch;
    logic [NUM_SECTOR-1:0]  dirty;
    logic [NUM_SECTOR-1:0]  done;
    logic                   hc;
  } mshr_cmd_t;

  // ---------------------------------------------------------------------------
  // T3 decision, carried into T4
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          row_write;
    logic                          lru_write;
    logic [L2_WAY_W-1:0]           way;
    logic [NUM_SECTOR-1:0] access;
    bank_op_e                      access_op;
    logic [NUM_SECTOR-1:0]         dirty_valid;
    logic [NUM_SECTOR-1:0]         sector_valid;
    logic [L2_WAY_W-1:0]           victim;
    logic                          fresh;
    logic [TAG_W-1:0]              victim_tag;
    logic [NUM_SECTOR-1:0]         evict;
    logic                          wb_alloc;
    logic                          drsp;
    xrsp_kind_e                    drsp_kind;
    logic [SECTOR_IDX_W-1:0]       drsp_sector;
    logic                          mcmd_valid;
    mshr_cmd_t                     mcmd;
    qact_e                         qact;
    park_e                         park;
    logic                          done;
    logic                          hit;
    logic                          miss;
    logic                          tag_corr;
    logic                          tag_uncorr;
    logic                          drain;
    logic                          tok_push;
    logic                          tok_pop;
    logic                          walk_again;
    logic                          walk_wait;
    logic [L2_WAYS-1:0]            wait_ways;
  } t4_act_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SECTOR_IDX_W-1:0] sector_idx(input logic [NUM_SECTOR-1:0] mask);
    logic [SECTOR_IDX_W-1:0] idx;
    idx = '0;
    for (int s = NUM_SECTOR - 1; s >= 0; s--) begin
      if (mask[s]) idx = SECTOR_IDX_W'(s);
    end
    return idx;
  endfunction

  function automatic logic [NUM_SECTOR-1:0] lowest_bit(input logic [NUM_SECTOR-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Tree pseudo-LRU with node n above nodes 2n+1 and 2n+2. A set bit marks
  // the right half as the older one.
  function automatic logic [LRU_W-1:0] lru_touch(input logic [LRU_W-1:0] lru,
                                                 input logic [L2_WAY_W-1:0] way);
    logic [LRU_W-1:0] next;
    int node;
    next = lru;
    node = 0;
    for (int level = L2_WAY_W - 1; level >= 0; level--) begin
      next[node] = !way[level];
      node = 2 * node + 1 + int'(way[level]);
    end
    return next;
  endfunction

  // Each node decides its side from the LRU bit and the allowed ways below
  // it, all in parallel, and the victim then follows the decisions from the
  // root
  function automatic logic [L2_WAY_W-1:0] lru_victim(input logic [LRU_W-1:0] lru,
                                                     input logic [L2_WAYS-1:0] allowed);
    logic [   LRU_W-1:0] go_right;
    logic [L2_WAY_W-1:0] way;
    logic [L2_WAY_W-1:0] node;
    for (int depth = 0; depth < L2_WAY_W; depth++) begin
      for (int k = 0; k < (1 << depth); k++) begin
        int   span;
        logic left_any;
        logic right_any;
        span      = L2_WAYS >> depth;
        left_any  = 1'b0;
        right_any = 1'b0;
        for (int w = 0; w < L2_WAYS; w++) begin
          if (w >= k * span && w < k * span + span / 2) left_any = left_any | allowed[w];
          if (w >= k * span + span / 2 && w < (k + 1) * span) right_any = right_any | allowed[w];
        end
        go_right[(1<<depth)-1+k] = lru[(1<<depth)-1+k] ? right_any || !left_any : !left_any;
      end
    end
    // Decisions taken along the path from the root
    way  = '0;
    node = '0;
    for (int level = L2_WAY_W - 1; level >= 0; level--) begin
      way[level] = go_right[node];
      node       = L2_WAY_W'(2 * int'(node) + 1 + int'(go_right[node]));
    end
    return way;
  endfunction

  // One-hot of the lowest set bit
  function automatic logic [L2_WAYS-1:0] lowest_way(input logic [L2_WAYS-1:0] mask);
    logic [L2_WAYS-1:0] first;
    for (int w = 0; w < L2_WAYS; w++) begin
      first[w] = mask[w] && ((mask & L2_WAYS'((1 << w) - 1)) == '0);
    end
    return first;
  endfunction

endpackage
