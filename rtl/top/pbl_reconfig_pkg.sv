// =============================================================================
// pbl_reconfig_pkg.sv
// Shadow configuration, commit steps and error codes
// =============================================================================

package pbl_reconfig_pkg;
  import pbl_pkg::*;

  localparam int CARVE_CODE_W = 4;
  localparam int STEP_W = 4;
  localparam int RC_ERR_W = 4;
  localparam int MAINT_SEL_W = 3;

  // ---------------------------------------------------------------------------
  // Shadow configuration, as software wrote it
  // ---------------------------------------------------------------------------
  // Carveout codes are wider than the live field, so an unknown code can be
  // written and rejected at commit
  typedef struct packed {
    logic [NUM_BUCKET-1:0][SLICE_W-1:0]  bucket_slice;
    logic [NUM_PART-1:0][L2_WAYS-1:0]    way_mask;
    logic [NUM_PART-1:0][QUOTA_W-1:0]    quota;
    logic [MAX_SM-1:0][PART_W-1:0]       sm_part;
    logic [MAX_SM-1:0][CARVE_CODE_W-1:0] carveout;
    logic [PART_W-1:0]                   host_part;
  } shadow_t;

  // ---------------------------------------------------------------------------
  // Software maintenance request
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MAINT_SEL_W-1:0] sel;
    maint_act_e             act;
    logic [PART_W-1:0]      part;
    logic [LINE_ADDR_W-1:0] line_lo;
    logic [LINE_ADDR_W-1:0] line_hi;
  } sw_maint_t;

  // ---------------------------------------------------------------------------
  // STATUS.STEP
  // ---------------------------------------------------------------------------
  typedef enum logic [STEP_W-1:0] {
    STEP_IDLE         = 4'd0,
    STEP_QUIESCE      = 4'd1,
    STEP_WAYS         = 4'd2,
    STEP_DRAIN        = 4'd3,
    STEP_BUCKET_CLEAN = 4'd4,
    STEP_RELEASE      = 4'd5,
    STEP_SMS          = 4'd6,
    STEP_MAINT        = 4'd7
  } step_e;

  // ---------------------------------------------------------------------------
  // STATUS.ERROR
  // ---------------------------------------------------------------------------
  typedef enum logic [RC_ERR_W-1:0] {
    RC_OK            = 4'd0,
    RC_COMMIT_BUSY   = 4'd1,
    RC_WAY_OVERLAP   = 4'd2,
    RC_EMPTY_MASK    = 4'd3,
    RC_QUOTA_RANGE   = 4'd4,
    RC_QUOTA_ZERO    = 4'd5,
    RC_BUCKET_SLICE  = 4'd6,
    RC_CARVEOUT_CODE = 4'd7,
    RC_MAINT_BUSY    = 4'd8,
    RC_MAINT_SEL     = 4'd9,
    RC_HOST_EMPTY    = 4'd10
  } rc_err_e;

  // Highest carveout code and software selector accepted
  localparam int CARVE_CODE_MAX = 3;
  localparam int SW_SEL_MAX = 2;

endpackage
