// =============================================================================
// pbl_l1_fence.sv
// L1 fence engine, epoch and scrub
// =============================================================================

module pbl_l1_fence
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
#(
    parameter variant_e VARIANT   = VARIANT_D,
    parameter int       NUM_SLICE = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Accepted SM requests
    input  logic                        i_acc_load,
    input  logic                        i_acc_store,
    input  logic                        i_acc_fence,
    input  logic    [       WARP_W-1:0] i_acc_warp,
    input  logic    [    REQ_TAG_W-1:0] i_acc_tag,
    input  scope_e                      i_acc_scope,
    input  fence_e                      i_acc_type,
    output logic    [     NUM_WARP-1:0] o_phase,
    output logic    [     NUM_WARP-1:0] o_fence_busy,
    output logic                        o_release_ok,
    output logic    [        GEN_W-1:0] o_cur_gen,
    // Progress of earlier requests
    input  logic                        i_store_p3,
    input  logic    [       WARP_W-1:0] i_store_p3_warp,
    input  logic                        i_store_p3_phase,
    input  logic                        i_rsp_fire,
    input  logic    [       WARP_W-1:0] i_rsp_warp,
    input  logic                        i_rsp_phase,
    input  logic                        i_rsp_counted,
    input  logic                        i_store_acked,
    input  logic    [        GEN_W-1:0] i_store_acked_gen,
    // System acquire tokens
    output logic                        o_tok_valid,
    output logic    [       WARP_W-1:0] o_tok_warp,
    input  logic                        i_tok_ready,
    input  logic                        i_tok_answer,
    input  logic    [       WARP_W-1:0] i_tok_answer_warp,
    // Epoch and scrub
    output logic    [      EPOCH_W-1:0] o_epoch,
    output logic                        o_bump,
    output logic    [SCRUB_GROUP_W-1:0] o_scrub_group,
    // Fence responses
    output logic                        o_rsp_valid,
    output l1_rsp_t                     o_rsp,
    input  logic                        i_rsp_grant,
    output logic                        o_idle
);

  localparam int NUM_EPOCH = 1 << EPOCH_W;
  localparam int GEN_CNT_W = STORE_IDX_W + 1;
  localparam int AGE_W = 3;

  typedef enum logic [2:0] {
    F_IDLE    = 3'd0,
    F_WAIT    = 3'd1,
    F_BUMP    = 3'd2,
    F_TOKEN   = 3'd3,
    F_TOKWAIT = 3'd4,
    F_DONE    = 3'd5
  } fstate_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  fstate_e [     NUM_WARP-1:0]                                    fstate_r;
  logic    [     NUM_WARP-1:0]                                    phase_r;
  logic    [     NUM_WARP-1:0]                                    wait_phase_r;
  logic    [     NUM_WARP-1:0][   REQ_TAG_W-1:0]                  ftag_r;
  scope_e  [     NUM_WARP-1:0]                                    fscope_r;
  fence_e  [     NUM_WARP-1:0]                                    ftype_r;
  logic    [     NUM_WARP-1:0][     NUM_GEN-1:0]                  gen_wait_r;
  logic    [     NUM_WARP-1:0][ SLICE_CNT_W-1:0]                  token_cnt_r;
  logic    [     NUM_WARP-1:0][             1:0][ LOAD_CNT_W-1:0] load_cnt_r;
  logic    [     NUM_WARP-1:0][             1:0][STORE_CNT_W-1:0] store_cnt_r;
  logic    [      NUM_GEN-1:0][   GEN_CNT_W-1:0]                  gen_cnt_r;
  logic    [        GEN_W-1:0]                                    cur_gen_r;
  logic    [      EPOCH_W-1:0]                                    epoch_r;
  logic                                                           bump_last_r;
  logic    [    NUM_EPOCH-1:0][SCRUB_GROUPS-1:0]                  visited_r;
  logic    [SCRUB_GROUP_W-1:0]                                    scrub_group_r;

  logic    [     NUM_WARP-1:0]                                    load_zero;
  logic    [     NUM_WARP-1:0]                                    store_zero;
  logic    [     NUM_WARP-1:0]                                    is_gpu_acq;
  logic    [     NUM_WARP-1:0]                                    is_sys_token;
  logic    [     NUM_WARP-1:0]                                    cond_met;
  logic    [     NUM_WARP-1:0]                                    bump_eligible;
  logic    [     NUM_WARP-1:0]                                    done_req;
  logic    [     NUM_WARP-1:0]                                    acq_kind;
  logic    [     NUM_WARP-1:0]                                    acq_req;
  logic    [     NUM_WARP-1:0]                                    acq_oldest;
  logic    [     NUM_WARP-1:0][       AGE_W-1:0]                  age_r;
  logic    [        AGE_W-1:0]                                    acq_top_age;
  logic    [        AGE_W-1:0]                                    other_top_age;
  logic    [     NUM_WARP-1:0]                                    other_oldest;
  logic    [     NUM_WARP-1:0]                                    acq_grant;
  logic    [       WARP_W-1:0]                                    acq_idx;
  logic                                                           acq_valid;
  logic    [     NUM_WARP-1:0]                                    other_req;
  logic    [     NUM_WARP-1:0]                                    other_grant;
  logic    [       WARP_W-1:0]                                    other_idx;
  logic                                                           other_valid;
  logic    [     NUM_WARP-1:0]                                    done_grant;
  logic    [       WARP_W-1:0]                                    done_idx;
  logic                                                           done_valid;
  logic    [     NUM_WARP-1:0]                                    token_req;
  logic    [     NUM_WARP-1:0]                                    token_grant;
  logic                                                           token_any;
  logic    [      NUM_GEN-1:0]                                    gen_busy;
  logic                                                           bump_allowed;
  logic                                                           bump;
  logic                                                           gen_advance;
  logic    [        GEN_W-1:0]                                    next_gen;
  logic    [      EPOCH_W-1:0]                                    next_epoch;

  // ---------------------------------------------------------------------------
  // Per-warp conditions
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int gen = 0; gen < NUM_GEN; gen++) begin
      gen_busy[gen] = (gen_cnt_r[gen] != '0);
    end
    for (int warp = 0; warp < NUM_WARP; warp++) begin
      load_zero[warp] = (load_cnt_r[warp][wait_phase_r[warp]] == '0);
      store_zero[warp] = (store_cnt_r[warp][wait_phase_r[warp]] == '0);
      is_gpu_acq[warp] = (ftype_r[warp] == FENCE_ACQ) && (fscope_r[warp] != SCOPE_CTA) &&
          !((VARIANT == VARIANT_I) && (fscope_r[warp] == SCOPE_SYS));
      is_sys_token[warp] = (ftype_r[warp] == FENCE_ACQ) && (fscope_r[warp] == SCOPE_SYS) &&
          (VARIANT == VARIANT_I);
      if (ftype_r[warp] == FENCE_ACQ) begin
        cond_met[warp] = load_zero[warp];
      end else if (fscope_r[warp] == SCOPE_CTA) begin
        cond_met[warp] = load_zero[warp] && store_zero[warp];
      end else begin
        cond_met[warp] = load_zero[warp] && ((gen_wait_r[warp] & gen_busy) == '0);
      end
      bump_eligible[warp] = (fstate_r[warp] == F_BUMP) ||
          ((fstate_r[warp] == F_TOKWAIT) && (token_cnt_r[warp] == '0)) ||
          ((fstate_r[warp] == F_WAIT) && is_gpu_acq[warp] && cond_met[warp]);
      // A fence can answer in the cycle its condition is met or its bump is made,
      // because the epoch register changes on the same edge as the response.
      acq_kind[warp] = (ftype_r[warp] == FENCE_ACQ) && (fscope_r[warp] != SCOPE_CTA);
      done_req[warp] = (fstate_r[warp] == F_DONE) || (bump_eligible[warp] && bump) ||
          ((fstate_r[warp] == F_WAIT) && cond_met[warp] && !is_gpu_acq[warp] &&
           !is_sys_token[warp]);
      token_req[warp] = (fstate_r[warp] == F_TOKEN);
      o_fence_busy[warp] = (fstate_r[warp] != F_IDLE);
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch bump
  // ---------------------------------------------------------------------------
  assign next_epoch   = epoch_r + 1'b1;
  assign bump_allowed = !bump_last_r && (visited_r[next_epoch] == '1);
  assign bump         = (bump_eligible != '0) && bump_allowed;

  // ---------------------------------------------------------------------------
  // Arbiters
  // ---------------------------------------------------------------------------
  // Acquires with a latency target answer ahead of releases and CTA fences,
  // which can become ready in large groups on one acknowledgement.
  assign acq_req      = done_req & acq_kind;
  assign other_req    = done_req & ~acq_kind;

  // Fences that become ready together answer oldest first. Each counts the
  // cycles since its condition was met, so the one whose loads or
  // acknowledgements finished first goes ahead.
  always_comb begin
    acq_top_age   = '0;
    other_top_age = '0;
    for (int age = 0; age < (1 << AGE_W); age++) begin
      for (int warp = 0; warp < NUM_WARP; warp++) begin
        if (acq_req[warp] && (age_r[warp] == AGE_W'(age))) acq_top_age = AGE_W'(age);
        if (other_req[warp] && (age_r[warp] == AGE_W'(age))) other_top_age = AGE_W'(age);
      end
    end
    for (int warp = 0; warp < NUM_WARP; warp++) begin
      acq_oldest[warp]   = acq_req[warp] && (age_r[warp] == acq_top_age);
      other_oldest[warp] = other_req[warp] && (age_r[warp] == other_top_age);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARP; warp++) begin
        if (!(bump_eligible[warp] || done_req[warp])) begin
          age_r[warp] <= '0;
        end else if (age_r[warp] != '1) begin
          age_r[warp] <= age_r[warp] + 1'b1;
        end
      end
    end
  end

  pbl_rr_arb #(
      .N(NUM_WARP)
  ) u_acq_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (acq_oldest),
      .i_advance  (i_rsp_grant),
      .o_grant    (acq_grant),
      .o_grant_idx(acq_idx),
      .o_valid    (acq_valid)
  );

  pbl_rr_arb #(
      .N(NUM_WARP)
  ) u_other_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (other_oldest),
      .i_advance  (i_rsp_grant && !acq_valid),
      .o_grant    (other_grant),
      .o_grant_idx(other_idx),
      .o_valid    (other_valid)
  );

  assign done_valid = acq_valid || other_valid;
  assign done_grant = acq_valid ? acq_grant : other_grant;
  assign done_idx   = acq_valid ? acq_idx : other_idx;

  pbl_rr_arb #(
      .N(NUM_WARP)
  ) u_token_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (token_req),
      .i_advance  (i_tok_ready),
      .o_grant    (token_grant),
      .o_grant_idx(o_tok_warp),
      .o_valid    (token_any)
  );

  assign o_tok_valid = token_any;

  // ---------------------------------------------------------------------------
  // Fence table
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int warp = 0; warp < NUM_WARP; warp++) begin
        fstate_r[warp] <= F_IDLE;
      end
      phase_r <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARP; warp++) begin
        if (done_grant[warp] && i_rsp_grant) begin
          fstate_r[warp] <= F_IDLE;
        end else begin
          case (fstate_r[warp])
            F_WAIT: begin
              if (cond_met[warp]) begin
                if (is_gpu_acq[warp]) begin
                  fstate_r[warp] <= bump ? F_DONE : F_BUMP;
                end else if (is_sys_token[warp]) begin
                  fstate_r[warp] <= F_TOKEN;
                end else begin
                  fstate_r[warp] <= F_DONE;
                end
              end
            end
            F_BUMP: begin
              if (bump) fstate_r[warp] <= F_DONE;
            end
            F_TOKEN: begin
              if (token_grant[warp] && i_tok_ready) fstate_r[warp] <= F_TOKWAIT;
            end
            F_TOKWAIT: begin
              if (token_cnt_r[warp] == '0) fstate_r[warp] <= bump ? F_DONE : F_BUMP;
            end
            F_IDLE: begin
              if (i_acc_fence && (i_acc_warp == WARP_W'(warp))) fstate_r[warp] <= F_WAIT;
            end
            default: begin
            end
          endcase
        end
      end
      if (i_acc_fence) phase_r[i_acc_warp] <= !phase_r[i_acc_warp];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int warp = 0; warp < NUM_WARP; warp++) begin
      gen_wait_r[warp] <= gen_wait_r[warp] & gen_busy;
      if (token_grant[warp] && i_tok_ready) begin
        token_cnt_r[warp] <= SLICE_CNT_W'(NUM_SLICE);
      end else if (i_tok_answer && (i_tok_answer_warp == WARP_W'(warp))) begin
        token_cnt_r[warp] <= token_cnt_r[warp] - 1'b1;
      end
    end
    if (i_acc_fence) begin
      wait_phase_r[i_acc_warp] <= phase_r[i_acc_warp];
      ftag_r[i_acc_warp]       <= i_acc_tag;
      fscope_r[i_acc_warp]     <= i_acc_scope;
      ftype_r[i_acc_warp]      <= i_acc_type;
      gen_wait_r[i_acc_warp]   <= gen_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding counts per warp and phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_cnt_r  <= '0;
      store_cnt_r <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARP; warp++) begin
        for (int ph = 0; ph < 2; ph++) begin
          load_cnt_r[warp][ph] <= load_cnt_r[warp][ph]
              + LOAD_CNT_W'(i_acc_load && (i_acc_warp == WARP_W'(warp)) &&
                            (phase_r[warp] == 1'(ph)))
              - LOAD_CNT_W'(i_rsp_fire && i_rsp_counted && (i_rsp_warp == WARP_W'(warp)) &&
                            (i_rsp_phase == 1'(ph)));
          store_cnt_r[warp][ph] <= store_cnt_r[warp][ph]
              + STORE_CNT_W'(i_acc_store && (i_acc_warp == WARP_W'(warp)) &&
                             (phase_r[warp] == 1'(ph)))
              - STORE_CNT_W'(i_store_p3 && (i_store_p3_warp == WARP_W'(warp)) &&
                             (i_store_p3_phase == 1'(ph)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write generations
  // ---------------------------------------------------------------------------
  // A GPU or SYS release closes the current generation if it holds stores, so
  // stores accepted after the release are never waited for.
  assign next_gen = cur_gen_r + 1'b1;
  assign o_release_ok = !gen_busy[cur_gen_r] || !gen_busy[next_gen];
  assign gen_advance  = i_acc_fence && (i_acc_type == FENCE_REL) && (i_acc_scope != SCOPE_CTA) &&
      gen_busy[cur_gen_r];
  assign o_cur_gen = cur_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_cnt_r <= '0;
      cur_gen_r <= '0;
    end else begin
      for (int gen = 0; gen < NUM_GEN; gen++) begin
        gen_cnt_r[gen] <= gen_cnt_r[gen]
            + GEN_CNT_W'(i_acc_store && (cur_gen_r == GEN_W'(gen)))
            - GEN_CNT_W'(i_store_acked && (i_store_acked_gen == GEN_W'(gen)));
      end
      if (gen_advance) cur_gen_r <= next_gen;
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch and scrub walk
  // ---------------------------------------------------------------------------
  // A value is free again once every set group has been scrubbed while it was
  // not current, so no line can still carry it as valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r       <= '0;
      bump_last_r   <= 1'b0;
      visited_r     <= '1;
      scrub_group_r <= '0;
    end else begin
      bump_last_r   <= bump;
      scrub_group_r <= scrub_group_r + 1'b1;
      if (bump) epoch_r <= next_epoch;
      for (int value = 0; value < NUM_EPOCH; value++) begin
        if (epoch_r == EPOCH_W'(value)) begin
          visited_r[value] <= '0;
        end else begin
          visited_r[value][scrub_group_r] <= 1'b1;
        end
      end
    end
  end

  assign o_epoch        = epoch_r;
  assign o_bump         = bump;
  assign o_scrub_group  = scrub_group_r;
  assign o_phase        = phase_r;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign o_rsp_valid    = done_valid;
  assign o_rsp.rsp.op   = SM_FENCE;
  assign o_rsp.rsp.warp = done_idx;
  assign o_rsp.rsp.tag  = ftag_r[done_idx];
  assign o_rsp.rsp.err  = ERR_NONE;
  assign o_rsp.rsp.data = '0;
  assign o_rsp.counted  = 1'b0;
  assign o_rsp.phase    = 1'b0;

  assign o_idle         = (o_fence_busy == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fence_one_per_warp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_fence |-> (fstate_r[i_acc_warp] == F_IDLE));
  a_load_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rsp_fire && i_rsp_counted) |-> (load_cnt_r[i_rsp_warp][i_rsp_phase] != '0));
  a_store_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_p3 |-> (store_cnt_r[i_store_p3_warp][i_store_p3_phase] != '0));
  a_gen_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_acked |-> gen_busy[i_store_acked_gen]);
  a_release_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_advance |-> !gen_busy[next_gen]);
  a_token_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_answer |-> ((fstate_r[i_tok_answer_warp] == F_TOKWAIT) &&
                        (token_cnt_r[i_tok_answer_warp] != '0)));
  a_bump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bump |=> !bump);
  a_epoch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bump |-> (visited_r[next_epoch] == '1));
`endif

endmodule
