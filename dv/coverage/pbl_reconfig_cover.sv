// =============================================================================
// pbl_reconfig_cover.sv
// Commit steps and error codes reached
// =============================================================================

module pbl_reconfig_cover
  import pbl_reconfig_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input step_e   o_step,
    input rc_err_e o_err,
    input logic    o_busy,
    input logic    o_commit_busy
);

  // Not reset, so that the first reset is not taken for one in mid-commit
  bit rst_prev = 1'b0;

  always @(posedge i_clk) rst_prev <= i_rst_n;

  // Steps
  c_step_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_QUIESCE);
  c_step_ways :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_WAYS);
  c_step_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_DRAIN);
  c_step_bucket_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_BUCKET_CLEAN);
  c_step_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_RELEASE);
  c_step_sms :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_SMS);
  c_step_maint :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step == STEP_MAINT);

  // Error codes, one cover each because Verilator merges a generate loop's covers
  c_err_commit_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_COMMIT_BUSY);
  c_err_way_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_WAY_OVERLAP);
  c_err_empty_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_EMPTY_MASK);
  c_err_quota_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_QUOTA_RANGE);
  c_err_quota_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_QUOTA_ZERO);
  c_err_bucket_slice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_BUCKET_SLICE);
  c_err_carveout_code :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_CARVEOUT_CODE);
  c_err_maint_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_MAINT_BUSY);
  c_err_maint_sel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_MAINT_SEL);
  c_err_host_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err == RC_HOST_EMPTY);

  // Reset in mid-commit and in mid-maintenance
  c_reset_mid_commit :
  cover property (@(posedge i_clk) rst_prev && !i_rst_n && o_commit_busy);
  c_reset_mid_maint :
  cover property (@(posedge i_clk) rst_prev && !i_rst_n && o_busy && !o_commit_busy);

endmodule

bind pbl_reconfig pbl_reconfig_cover u_cover (.*);
