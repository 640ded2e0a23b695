// =============================================================================
// pbl_pkg.sv
// Shared sizes, request types and flit formats
// =============================================================================

package pbl_pkg;

  // ---------------------------------------------------------------------------
  // Address and line geometry
  // ---------------------------------------------------------------------------
  localparam int PA_W = 40;
  localparam int LINE_BYTES = 128;
  localparam int SECTOR_BYTES = 32;
  localparam int NUM_SECTOR = 4;
  localparam int SECTOR_IDX_W = 2;
  localparam int LINE_OFF_W = 7;
  localparam int SECTOR_OFF_W = 5;
  localparam int LINE_ADDR_W = PA_W - LINE_OFF_W;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int SECTOR_W = SECTOR_BYTES * 8;
  localparam int WORD_W = 64;
  localparam int WORDS_PER_SEC = SECTOR_W / WORD_W;

  // ---------------------------------------------------------------------------
  // Block sizes
  // ---------------------------------------------------------------------------
  localparam int MAX_SM = 16;
  localparam int MAX_SLICE = 16;
  localparam int NUM_PART = 8;
  localparam int NUM_BUCKET = 64;
  localparam int NUM_WARP = 64;

  localparam int SRC_W = 5;
  localparam int HOST_SRC = 16;
  localparam int SM_W = 4;
  localparam int SLICE_W = 4;
  localparam int PART_W = 3;
  localparam int BUCKET_W = 6;
  localparam int WARP_W = 6;
  localparam int REQ_TAG_W = 8;
  localparam int XTXN_W = 8;

  // ---------------------------------------------------------------------------
  // L1
  // ---------------------------------------------------------------------------
  localparam int L1_WAYS = 8;
  localparam int L1_WAY_W = 3;
  localparam int L1_SETS = 128;
  localparam int L1_SET_W = 7;
  localparam int L1_MSHRS = 32;
  localparam int L1_MERGE = 8;
  localparam int EPOCH_W = 3;
  localparam int SMEM_ADDR_W = L1_WAY_W + L1_SET_W;
  localparam int SMEM_LATENCY = 2;
  localparam int CARVE_W = 2;

  // ---------------------------------------------------------------------------
  // L2 slice
  // ---------------------------------------------------------------------------
  localparam int L2_WAYS = 16;
  localparam int L2_WAY_W = 4;
  localparam int L2_SETS_MAX = 256;
  localparam int L2_SET_W_MAX = 8;
  localparam int L2_ROW_W = L2_SET_W_MAX + L2_WAY_W;
  localparam int L2_MSHRS = 96;
  localparam int L2_MSHR_W = 7;
  localparam int QUOTA_W = 7;
  localparam int WBB_DEPTH = 16;
  localparam int WBB_IDX_W = 4;
  localparam int PW_DEPTH = 64;

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------
  localparam int XBAR_IN_DEPTH = 8;
  localparam int PARTQ_DEPTH = 16;
  localparam int SLICE_LANES = 2;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int MEM_ID_W = 8;
  localparam int HOST_ID_W = 8;
  localparam int SYS_ID_W = 8;
  localparam int SYS_LID_W = SYS_ID_W - SLICE_W;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // Build variant
  // ---------------------------------------------------------------------------
  typedef enum logic {
    VARIANT_D = 1'b0,
    VARIANT_I = 1'b1
  } variant_e;

  // ---------------------------------------------------------------------------
  // SM request and response
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SM_LOAD   = 2'd0,
    SM_STORE  = 2'd1,
    SM_ATOMIC = 2'd2,
    SM_FENCE  = 2'd3
  } sm_op_e;

  typedef enum logic [1:0] {
    SCOPE_CTA = 2'd0,
    SCOPE_GPU = 2'd1,
    SCOPE_SYS = 2'd2
  } scope_e;

  typedef enum logic {
    FENCE_ACQ = 1'b0,
    FENCE_REL = 1'b1
  } fence_e;

  typedef enum logic [3:0] {
    AMO_ADD      = 4'd0,
    AMO_SMIN     = 4'd1,
    AMO_SMAX     = 4'd2,
    AMO_UMIN     = 4'd3,
    AMO_UMAX     = 4'd4,
    AMO_AND      = 4'd5,
    AMO_OR       = 4'd6,
    AMO_XOR      = 4'd7,
    AMO_EXCH     = 4'd8,
    AMO_CAS      = 4'd9,
    AMO_FADD32   = 4'd10,
    AMO_FADD16X2 = 4'd11
  } amo_op_e;

  typedef enum logic [1:0] {
    ERR_NONE      = 2'd0,
    ERR_DATA      = 2'd1,
    ERR_MALFORMED = 2'd2
  } err_e;

  typedef struct packed {
    sm_op_e                op;
    logic [WARP_W-1:0]     warp;
    logic [REQ_TAG_W-1:0]  tag;
    scope_e                scope;
    fence_e                fence;
    logic                  hc;
    logic [PA_W-1:0]       addr;
    logic [NUM_SECTOR-1:0] sector_mask;
    logic [LINE_BYTES-1:0] byte_mask;
    amo_op_e               amo_op;
    logic                  amo_64;
    logic [WORD_W-1:0]     amo_operand;
    logic [WORD_W-1:0]     amo_compare;
    logic [LINE_W-1:0]     data;
  } sm_req_t;

  typedef struct packed {
    sm_op_e               op;
    logic [WARP_W-1:0]    warp;
    logic [REQ_TAG_W-1:0] tag;
    err_e                 err;
    logic [LINE_W-1:0]    data;
  } sm_rsp_t;

  // ---------------------------------------------------------------------------
  // Crossbar request flit
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    XREQ_LOAD   = 2'd0,
    XREQ_STORE  = 2'd1,
    XREQ_ATOMIC = 2'd2,
    XREQ_TOKEN  = 2'd3
  } xreq_kind_e;

  typedef enum logic {
    TOKEN_SYS_ACQ = 1'b0,
    TOKEN_DRAIN   = 1'b1
  } token_e;

  typedef struct packed {
    xreq_kind_e              kind;
    logic [SRC_W-1:0]        src;
    logic [PART_W-1:0]       part;
    logic [BUCKET_W-1:0]     bucket;
    logic [XTXN_W-1:0]       txn;
    scope_e                  scope;
    logic                    hc;
    logic [LINE_ADDR_W-1:0]  line;
    logic [NUM_SECTOR-1:0]   sector_mask;
    logic [SECTOR_BYTES-1:0] byte_mask;
    amo_op_e                 amo_op;
    logic                    amo_64;
    token_e                  token;
  } xreq_hdr_t;

  typedef struct packed {
    xreq_hdr_t           hdr;
    logic [SECTOR_W-1:0] data;
  } xreq_flit_t;

  // ---------------------------------------------------------------------------
  // Crossbar response flit
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    XRSP_DATA   = 2'd0,
    XRSP_ACK    = 2'd1,
    XRSP_ATOMIC = 2'd2,
    XRSP_TOKEN  = 2'd3
  } xrsp_kind_e;

  typedef struct packed {
    xrsp_kind_e              kind;
    logic [SRC_W-1:0]        dst;
    logic [SLICE_W-1:0]      slice;
    logic [XTXN_W-1:0]       txn;
    logic [SECTOR_IDX_W-1:0] sector;
    err_e                    err;
    token_e                  token;
  } xrsp_hdr_t;

  typedef struct packed {
    xrsp_hdr_t           hdr;
    logic [SECTOR_W-1:0] data;
  } xrsp_flit_t;

  // ---------------------------------------------------------------------------
  // AXI4 channels
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } mem_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } mem_w_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    logic [1:0]          resp;
  } mem_b_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } mem_r_t;

  // ---------------------------------------------------------------------------
  // System port channels of one slice (variant I)
  // ---------------------------------------------------------------------------
  // The slice uses local IDs; the block-level master prefixes the slice number
  localparam logic [3:0] ACE_ARSNOOP_READ_ONCE = 4'b0000;
  localparam logic [3:0] ACE_AWSNOOP_WRITE_UNIQUE_PTL = 4'b0000;
  localparam logic [3:0] ACE_AWSNOOP_WRITE_UNIQUE_FULL = 4'b0001;
  localparam logic [1:0] ACE_DOMAIN_INNER = 2'b01;

  typedef struct packed {
    logic [SYS_LID_W-1:0] id;
    logic [PA_W-1:0]      addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           snoop;
    logic [5:0]           atop;
  } sys_ax_t;

  typedef struct packed {
    logic [SYS_LID_W-1:0] id;
    logic [1:0]           resp;
  } sys_b_t;

  typedef struct packed {
    logic [SYS_LID_W-1:0]  id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } sys_r_t;

  // ---------------------------------------------------------------------------
  // Maintenance command, broadcast to every slice
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MSEL_PART   = 3'd0,
    MSEL_RANGE  = 3'd1,
    MSEL_HC     = 3'd2,
    MSEL_BUCKET = 3'd3,
    MSEL_WAYS   = 3'd4
  } maint_sel_e;

  typedef enum logic {
    MACT_CLEAN     = 1'b0,
    MACT_CLEAN_INV = 1'b1
  } maint_act_e;

  // Range bounds are line addresses, both inclusive
  typedef struct packed {
    maint_sel_e             sel;
    maint_act_e             act;
    logic [PART_W-1:0]      part;
    logic [LINE_ADDR_W-1:0] line_lo;
    logic [LINE_ADDR_W-1:0] line_hi;
    logic [NUM_BUCKET-1:0]  buckets;
    logic [L2_WAYS-1:0]     ways;
  } maint_cmd_t;

  // ---------------------------------------------------------------------------
  // L2 slice internal: tag pipeline to data banks
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BANK_READ   = 2'd0,
    BANK_WRITE  = 2'd1,
    BANK_EVICT  = 2'd2,
    BANK_ATOMIC = 2'd3
  } bank_op_e;

  typedef struct packed {
    bank_op_e                op;
    logic [L2_ROW_W-1:0]     row;
    logic [LINE_ADDR_W-1:0]  line;
    logic                    sector_valid;
    logic                    dirty_valid;
    logic [SECTOR_BYTES-1:0] byte_mask;
    amo_op_e                 amo_op;
    logic                    amo_64;
    logic [WBB_IDX_W-1:0]    wbb_idx;
    xrsp_hdr_t               rsp;
    logic [SECTOR_W-1:0]     wdata;
  } bank_cmd_t;

  // ---------------------------------------------------------------------------
  // L2 slice internal: write-back, memory reads and fills
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [NUM_SECTOR-1:0]  sector_mask;
    logic [BUCKET_W-1:0]    bucket;
  } wb_alloc_t;

  typedef struct packed {
    logic [L2_MSHR_W-1:0]   mshr;
    logic [LINE_ADDR_W-1:0] line;
    logic [NUM_SECTOR-1:0]  sector_mask;
    logic [NUM_SECTOR-1:0]  dirty_mask;
    logic [L2_ROW_W-1:0]    row;
  } mem_rd_t;

  typedef struct packed {
    logic [L2_MSHR_W-1:0]    mshr;
    logic [SECTOR_IDX_W-1:0] sector;
    logic                    err;
  } fill_done_t;

  // ---------------------------------------------------------------------------
  // Live configuration from the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_BUCKET-1:0][SLICE_W-1:0] bucket_slice;
    logic [NUM_PART-1:0][L2_WAYS-1:0]   way_mask;
    logic [NUM_PART-1:0][QUOTA_W-1:0]   quota;
    logic [MAX_SM-1:0][PART_W-1:0]      sm_part;
    logic [MAX_SM-1:0][CARVE_W-1:0]     carveout;
    logic [PART_W-1:0]                  host_part;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Slice events to the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              data_corr;
    logic              data_uncorr;
    logic              tag_corr;
    logic              tag_uncorr;
    logic [PA_W-1:0]   ecc_addr;
    logic [7:0]        ecc_syndrome;
    logic              mem_rd_err;
    logic              mem_wr_err;
    logic [PA_W-1:0]   mem_err_addr;
    logic              hit;
    logic              miss;
    logic [PART_W-1:0] part;
  } l2_evt_t;

  // ---------------------------------------------------------------------------
  // Address hash
  // ---------------------------------------------------------------------------
  // XOR fold of the line address into 64 buckets
  function automatic logic [BUCKET_W-1:0] bucket_of(input logic [LINE_ADDR_W-1:0] line);
    logic [BUCKET_W-1:0] hash;
    hash = '0;
    for (int bit_idx = 0; bit_idx < LINE_ADDR_W; bit_idx++) begin
      hash[bit_idx%BUCKET_W] = hash[bit_idx%BUCKET_W] ^ line[bit_idx];
    end
    return hash;
  endfunction

  // Check bits of an extended Hamming code over data_w bits
  function automatic int secded_check_w(input int data_w);
    int hamming_bits;
    hamming_bits = 1;
    while ((1 << hamming_bits) < (data_w + hamming_bits + 1)) hamming_bits++;
    return hamming_bits + 1;
  endfunction

  // Codeword position of data bit idx, skipping powers of two
  function automatic int secded_data_pos(input int idx);
    int pos;
    pos = idx + 1;
    for (int power = 0; power < 16; power++) begin
      if ((1 << power) <= pos) pos++;
    end
    return pos;
  endfunction

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

endpackage
