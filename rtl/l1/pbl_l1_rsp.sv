// =============================================================================
// pbl_l1_rsp.sv
// L1 response select toward the SM
// =============================================================================

module pbl_l1_rsp
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_fence_valid,
    input  l1_rsp_t              i_fence,
    input  logic                 i_atomic_valid,
    input  l1_rsp_t              i_atomic,
    input  logic                 i_store_valid,
    input  l1_rsp_t              i_store,
    input  logic                 i_ans_valid,
    input  l1_rsp_t              i_ans,
    input  logic                 i_hit_valid,
    input  l1_rsp_t              i_hit,
    output logic                 o_fence_grant,
    output logic                 o_atomic_grant,
    output logic                 o_store_grant,
    output logic                 o_ans_grant,
    output logic                 o_hit_grant,
    output logic                 o_sm_rsp_valid,
    output sm_rsp_t              o_sm_rsp,
    input  logic                 i_sm_rsp_ready,
    output logic                 o_fire,
    output logic    [WARP_W-1:0] o_fire_warp,
    output logic                 o_fire_phase,
    output logic                 o_fire_counted
);

  l1_rsp_t sel;
  logic    sel_valid;
  logic    load;
  logic    out_valid_r;
  l1_rsp_t out_r;

  // ---------------------------------------------------------------------------
  // Fixed priority into the output register
  // ---------------------------------------------------------------------------
  // Fences go first to hold the acquire latency under a full hit stream. The
  // pipeline goes last and stalls, which the SM port allows.
  assign load = !out_valid_r || i_sm_rsp_ready;
  assign sel_valid = i_fence_valid || i_atomic_valid || i_store_valid || i_ans_valid || i_hit_valid;

  always_comb begin
    o_fence_grant  = 1'b0;
    o_atomic_grant = 1'b0;
    o_store_grant  = 1'b0;
    o_ans_grant    = 1'b0;
    o_hit_grant    = 1'b0;
    if (i_fence_valid) begin
      sel           = i_fence;
      o_fence_grant = load;
    end else if (i_atomic_valid) begin
      sel            = i_atomic;
      o_atomic_grant = load;
    end else if (i_store_valid) begin
      sel           = i_store;
      o_store_grant = load;
    end else if (i_ans_valid) begin
      sel         = i_ans;
      o_ans_grant = load;
    end else begin
      sel         = i_hit;
      o_hit_grant = load && i_hit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= sel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && sel_valid) out_r <= sel;
  end

  assign o_sm_rsp_valid = out_valid_r;
  assign o_sm_rsp       = out_r.rsp;
  assign o_fire         = out_valid_r && i_sm_rsp_ready;
  assign o_fire_warp    = out_r.rsp.warp;
  assign o_fire_phase   = out_r.phase;
  assign o_fire_counted = out_r.counted;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fence_grant, o_atomic_grant, o_store_grant, o_ans_grant, o_hit_grant}
  ));
  a_grant_is_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && sel_valid) == (o_fence_grant || o_atomic_grant || o_store_grant || o_ans_grant ||
                              o_hit_grant));
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sm_rsp_valid && !i_sm_rsp_ready) |=> (o_sm_rsp_valid && $stable(
      o_sm_rsp
  )));
`endif

endmodule
