// =============================================================================
// pbl_l2_tag.sv
// Slice tag pipeline, stages T0 to T4
// =============================================================================

module pbl_l2_tag
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int SLICE_SETS = 256
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic       [           SLICE_W-1:0]                  i_slice_id,
    // Input queues
    input  logic       [          NUM_PART-1:0]                  i_head_valid,
    input  xreq_hdr_t  [          NUM_PART-1:0]                  i_head_hdr,
    input  logic       [          NUM_PART-1:0][   NUM_PART-1:0] i_head_same,
    input  logic       [          NUM_PART-1:0]                  i_replay_same,
    input  logic       [          NUM_PART-1:0]                  i_walk_same,
    input  logic       [          SECTOR_W-1:0]                  i_issue_data,
    output logic                                                 o_issue_valid,
    output logic       [            PART_W-1:0]                  o_issue_part,
    output logic       [$clog2(SLICE_SETS)-1:0]                  o_walk_set,
    output logic                                                 o_pop_valid,
    output logic       [            PART_W-1:0]                  o_pop_part,
    output logic                                                 o_rewind_valid,
    output logic       [            PART_W-1:0]                  o_rewind_part,
    // MSHRs
    output logic       [       LINE_ADDR_W-1:0]                  o_look_line,
    input  logic       [          L2_MSHRS-1:0]                  i_look_match,
    output logic       [$clog2(SLICE_SETS)-1:0]                  o_look_set,
    input  logic       [           L2_WAYS-1:0]                  i_look_ways,
    output logic       [         L2_MSHR_W-1:0]                  o_query_mshr,
    input  logic                                                 i_query_last,
    input  logic       [         L2_MSHR_W-1:0]                  i_free_idx,
    input  logic       [           L2_MSHR_W:0]                  i_free_cnt,
    input  logic       [         TGT_CNT_W-1:0]                  i_tgt_free_cnt,
    input  logic       [          NUM_PART-1:0][    L2_MSHR_W:0] i_part_cnt,
    input  logic                                                 i_freed,
    output logic                                                 o_mcmd_valid,
    output mshr_cmd_t                                            o_mcmd,
    output xreq_flit_t                                           o_mcmd_flit,
    input  logic                                                 i_stage_valid,
    input  op_t                                                  i_stage_op,
    input  logic       [          SECTOR_W-1:0]                  i_stage_data,
    output logic                                                 o_stage_accept,
    // Back end
    output logic       [        NUM_SECTOR-1:0]                  o_bank_valid,
    output bank_cmd_t  [        NUM_SECTOR-1:0]                  o_bank_cmd,
    input  logic       [        NUM_SECTOR-1:0]                  i_bank_afull,
    output logic                                                 o_drsp_valid,
    output xrsp_flit_t                                           o_drsp,
    input  logic                                                 i_drsp_afull,
    output logic                                                 o_wb_alloc_valid,
    output wb_alloc_t                                            o_wb_alloc,
    input  logic       [         WBB_IDX_W-1:0]                  i_wb_alloc_idx,
    input  logic       [           WBB_IDX_W:0]                  i_wb_free_cnt,
    output logic       [                   1:0][LINE_ADDR_W-1:0] o_pw_line,
    // The T1 result is left unused because a pending write can end before T3,
    // which repeats the lookup and decides alone
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [                   1:0]                  i_pw_hit,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                 i_pw_release,
    // Partition configuration
    input  logic       [          NUM_PART-1:0][    L2_WAYS-1:0] i_way_mask,
    input  logic       [          NUM_PART-1:0][    QUOTA_W-1:0] i_quota,
    input  logic       [           L2_WAYS-1:0]                  i_frozen_ways,
    // Maintenance command
    input  logic                                                 i_maint_start,
    input  maint_cmd_t                                           i_maint_cmd,
    output logic                                                 o_maint_busy,
    input  logic       [          PW_DEPTH-1:0]                  i_pw_valid,
    // Host-coherent reads still in flight hold the SYS_ACQ answers
    input  logic                                                 i_answer_hold,
    // Status
    output logic                                                 o_init_done,
    output logic                                                 o_done_valid,
    output logic       [          BUCKET_W-1:0]                  o_done_bucket,
    output logic       [          NUM_PART-1:0]                  o_paused,
    output l2_evt_t                                              o_evt,
    output logic                                                 o_drain_seen
);

  // ---------------------------------------------------------------------------
  // Stage T3 and T4 links
  // ---------------------------------------------------------------------------
  logic                                        t3_valid;
  op_t                                         t3_op;
  logic       [  L2_MSHRS-1:0]                 t3_match;
  tag_row_t                                    t3_row;
  logic                                        t3_corr;
  logic       [   L2_WAYS-1:0]                 t3_uncorr;
  logic       [    SYND_W-1:0]                 t3_synd;
  logic       [   L2_WAYS-1:0]                 t3_bad;
  logic       [   L2_WAYS-1:0]                 t3_hit;
  logic                                        t3_victim_valid;
  logic       [  L2_WAY_W-1:0]                 t3_victim;
  logic       [     LRU_W-1:0]                 t3_lru;
  logic       [   L2_WAYS-1:0]                 t3_msel;
  logic       [   L2_WAYS-1:0]                 t3_owned;
  logic       [   QUOTA_W-1:0]                 t3_quota;
  maint_act_e                                  maint_act;
  logic                                        wait_valid;
  logic       [   L2_WAYS-1:0]                 wait_ways;
  logic                                        sys_swept;
  logic       [ TOK_CNT_W-1:0]                 tok_count;
  logic       [     SRC_W-1:0]                 tok_dst;
  logic       [    XTXN_W-1:0]                 tok_txn;

  logic                                        t4_valid;
  op_t                                         t4_op;
  t4_act_t                                     t4_act;
  logic       [     LRU_W-1:0]                 t4_lru;
  logic       [     ROW_W-1:0]                 t4_code;
  logic       [  SECTOR_W-1:0]                 t4_data;
  logic       [NUM_SECTOR-1:0][BANK_CTL_W-1:0] bank_ctl;
  xrsp_hdr_t                                   drsp_hdr;
  logic                                        squash;
  logic       [    PART_W-1:0]                 squash_part;
  logic                                        walk_squash;
  logic                                        replay_squash;

  assign o_pw_line[0] = o_look_line;
  assign o_pw_line[1] = t3_op.hdr.line;
  assign o_query_mshr = t3_op.mshr;

  // Write data from T4 joins the bank commands and the MSHR command
  for (genvar b = 0; b < NUM_SECTOR; b++) begin : g_bank_cmd
    assign o_bank_cmd[b] = {bank_ctl[b], t4_data};
  end

  assign o_drsp      = {drsp_hdr, SECTOR_W'(0)};
  assign o_mcmd_flit = {t4_op.hdr, t4_data};

  // ---------------------------------------------------------------------------
  // Stages T0 to T2
  // ---------------------------------------------------------------------------
  pbl_l2_tag_front #(
      .SLICE_SETS(SLICE_SETS)
  ) u_front (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_head_valid     (i_head_valid),
      .i_head_hdr       (i_head_hdr),
      .i_head_same      (i_head_same),
      .i_replay_same    (i_replay_same),
      .i_walk_same      (i_walk_same),
      .i_issue_data     (i_issue_data),
      .o_issue_valid    (o_issue_valid),
      .o_issue_part     (o_issue_part),
      .o_walk_set       (o_walk_set),
      .o_look_line      (o_look_line),
      .i_look_match     (i_look_match),
      .o_look_set       (o_look_set),
      .i_look_ways      (i_look_ways),
      .i_free_idx       (i_free_idx),
      .i_free_cnt       (i_free_cnt),
      .i_tgt_free_cnt   (i_tgt_free_cnt),
      .i_part_cnt       (i_part_cnt),
      .i_freed          (i_freed),
      .i_stage_valid    (i_stage_valid),
      .i_stage_op       (i_stage_op),
      .i_stage_data     (i_stage_data),
      .o_stage_accept   (o_stage_accept),
      .i_bank_afull     (i_bank_afull),
      .i_drsp_afull     (i_drsp_afull),
      .i_wb_free_cnt    (i_wb_free_cnt),
      .i_pw_release     (i_pw_release),
      .i_way_mask       (i_way_mask),
      .i_quota          (i_quota),
      .i_frozen_ways    (i_frozen_ways),
      .i_maint_start    (i_maint_start),
      .i_maint_cmd      (i_maint_cmd),
      .o_maint_busy     (o_maint_busy),
      .i_pw_valid       (i_pw_valid),
      .i_answer_hold    (i_answer_hold),
      .o_t3_valid       (t3_valid),
      .o_t3_op          (t3_op),
      .o_t3_match       (t3_match),
      .o_t3_row         (t3_row),
      .o_t3_corr        (t3_corr),
      .o_t3_uncorr      (t3_uncorr),
      .o_t3_synd        (t3_synd),
      .o_t3_bad         (t3_bad),
      .o_t3_hit         (t3_hit),
      .o_t3_victim_valid(t3_victim_valid),
      .o_t3_victim      (t3_victim),
      .o_t3_lru         (t3_lru),
      .o_t3_msel        (t3_msel),
      .o_t3_owned       (t3_owned),
      .o_t3_quota       (t3_quota),
      .o_maint_act      (maint_act),
      .o_wait_valid     (wait_valid),
      .o_wait_ways      (wait_ways),
      .o_sys_swept      (sys_swept),
      .o_tok_count      (tok_count),
      .o_tok_dst        (tok_dst),
      .o_tok_txn        (tok_txn),
      .i_t4_valid       (t4_valid),
      .i_t4_op          (t4_op),
      .i_t4_act         (t4_act),
      .i_t4_lru         (t4_lru),
      .i_t4_code        (t4_code),
      .o_t4_data        (t4_data),
      .i_squash         (squash),
      .i_squash_part    (squash_part),
      .i_walk_squash    (walk_squash),
      .i_replay_squash  (replay_squash),
      .o_init_done      (o_init_done),
      .o_paused         (o_paused)
  );

  // ---------------------------------------------------------------------------
  // Stages T3 and T4
  // ---------------------------------------------------------------------------
  pbl_l2_tag_back #(
      .VARIANT   (VARIANT),
      .SLICE_SETS(SLICE_SETS)
  ) u_back (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slice_id       (i_slice_id),
      .i_t3_valid       (t3_valid),
      .i_t3_op          (t3_op),
      .i_t3_match       (t3_match),
      .i_t3_row         (t3_row),
      .i_t3_corr        (t3_corr),
      .i_t3_uncorr      (t3_uncorr),
      .i_t3_synd        (t3_synd),
      .i_t3_bad         (t3_bad),
      .i_t3_hit         (t3_hit),
      .i_t3_victim_valid(t3_victim_valid),
      .i_t3_victim      (t3_victim),
      .i_t3_lru         (t3_lru),
      .i_t3_msel        (t3_msel),
      .i_t3_owned       (t3_owned),
      .i_t3_quota       (t3_quota),
      .i_maint_act      (maint_act),
      .i_wait_valid     (wait_valid),
      .i_wait_ways      (wait_ways),
      .i_sys_swept      (sys_swept),
      .i_tok_count      (tok_count),
      .i_tok_dst        (tok_dst),
      .i_tok_txn        (tok_txn),
      .o_t4_valid       (t4_valid),
      .o_t4_op          (t4_op),
      .o_t4_act         (t4_act),
      .o_t4_lru         (t4_lru),
      .o_t4_code        (t4_code),
      .o_squash         (squash),
      .o_squash_part    (squash_part),
      .o_walk_squash    (walk_squash),
      .o_replay_squash  (replay_squash),
      .o_pop_valid      (o_pop_valid),
      .o_pop_part       (o_pop_part),
      .o_rewind_valid   (o_rewind_valid),
      .o_rewind_part    (o_rewind_part),
      .i_query_last     (i_query_last),
      .i_free_cnt       (i_free_cnt),
      .i_tgt_free_cnt   (i_tgt_free_cnt),
      .i_part_cnt       (i_part_cnt),
      .o_mcmd_valid     (o_mcmd_valid),
      .o_mcmd           (o_mcmd),
      .o_bank_valid     (o_bank_valid),
      .o_bank_ctl       (bank_ctl),
      .o_drsp_valid     (o_drsp_valid),
      .o_drsp_hdr       (drsp_hdr),
      .o_wb_alloc_valid (o_wb_alloc_valid),
      .o_wb_alloc       (o_wb_alloc),
      .i_wb_alloc_idx   (i_wb_alloc_idx),
      .i_wb_free_cnt    (i_wb_free_cnt),
      .i_pw_hit         (i_pw_hit[1]),
      .o_done_valid     (o_done_valid),
      .o_done_bucket    (o_done_bucket),
      .o_evt            (o_evt),
      .o_drain_seen     (o_drain_seen)
  );

endmodule
