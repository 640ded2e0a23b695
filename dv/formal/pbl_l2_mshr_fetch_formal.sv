// =============================================================================
// pbl_l2_mshr_fetch_formal.sv
// Formal harness: fetches and widenings that T3 sends
// =============================================================================

module pbl_l2_mshr_fetch_formal
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input op_t                       i_op,
    input logic       [   TAG_W-1:0] i_tag,
    input tag_row_t                  i_row,
    input logic                      i_corr_any,
    input logic       [ L2_WAYS-1:0] i_uncorr,
    input logic       [ L2_WAYS-1:0] i_hit,
    input logic                      i_victim_valid,
    input logic       [L2_WAY_W-1:0] i_victim,
    input logic       [   LRU_W-1:0] i_lru,
    input logic       [L2_MSHRS-1:0] i_match,
    input logic                      i_pw_hit,
    input logic                      i_mshr_free,
    input logic                      i_tgt_free,
    input logic                      i_quota_ok,
    input logic                      i_wbb_free,
    input logic                      i_last,
    input logic                      i_tok_full,
    input logic       [ L2_WAYS-1:0] i_msel,
    input maint_act_e                i_mact,
    input logic                      i_wait_valid,
    input logic       [ L2_WAYS-1:0] i_wait_ways,
    input logic                      i_sys_swept,
    input logic       [ L2_WAYS-1:0] i_owned
);

  t4_act_t  act;
  tag_row_t row;
  logic     fetch_cmd;
  logic     join_cmd;
  logic     direct_op;

  pbl_l2_tag_decide #(
      .VARIANT(VARIANT)
  ) u_dut (
      .i_op          (i_op),
      .i_tag         (i_tag),
      .i_row         (i_row),
      .i_corr_any    (i_corr_any),
      .i_uncorr      (i_uncorr),
      .i_hit         (i_hit),
      .i_victim_valid(i_victim_valid),
      .i_victim      (i_victim),
      .i_lru         (i_lru),
      .i_match       (i_match),
      .i_pw_hit      (i_pw_hit),
      .i_mshr_free   (i_mshr_free),
      .i_tgt_free    (i_tgt_free),
      .i_quota_ok    (i_quota_ok),
      .i_wbb_free    (i_wbb_free),
      .i_last        (i_last),
      .i_tok_full    (i_tok_full),
      .i_msel        (i_msel),
      .i_mact        (i_mact),
      .i_wait_valid  (i_wait_valid),
      .i_wait_ways   (i_wait_ways),
      .i_sys_swept   (i_sys_swept),
      .i_owned       (i_owned),
      .o_act         (act),
      .o_row         (row),
      .o_lru         ()
  );

  assign fetch_cmd = act.mcmd_valid && ((act.mcmd.kind == MCMD_ALLOC) ||
                                        (act.mcmd.kind == MCMD_REARM));
  assign join_cmd = act.mcmd_valid && (act.mcmd.kind == MCMD_JOIN);
  assign direct_op = (VARIANT == VARIANT_I) && i_op.hdr.hc &&
      ((i_op.hdr.kind == XREQ_STORE) || (i_op.hdr.kind == XREQ_ATOMIC));

  // ---------------------------------------------------------------------------
  // Environment: every request names at least one sector, and a hit or a
  // match names one way or one MSHR
  // ---------------------------------------------------------------------------
  always_comb begin
    assume (i_op.hdr.sector_mask != '0);
    assume ((i_hit & (i_hit - 1'b1)) == '0);
    assume ((i_match & (i_match - 1'b1)) == '0);
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  always_comb begin
    a_fetch_not_empty : assert (!fetch_cmd || (act.mcmd.fetch != '0));
    // A join asks only for its own sectors that are not valid, with their
    // dirty bits, and a store or a direct request asks for none
    a_join_own_sectors : assert (!join_cmd || ((act.mcmd.fetch & ~i_op.hdr.sector_mask) == '0));
    a_join_dirty : assert (!join_cmd || ((act.mcmd.dirty & ~act.mcmd.fetch) == '0));
    a_join_store : assert (!join_cmd || (i_op.hdr.kind != XREQ_STORE) || (act.mcmd.fetch == '0));
    a_join_direct : assert (!join_cmd || !direct_op || (act.mcmd.fetch == '0));
  end

endmodule
