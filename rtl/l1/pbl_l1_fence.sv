// =============================================================================
// pbl_l1_fence.sv
// L1 fence engine, epoch and scrub
// =============================================================================

module pbl_l1_fence
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       NUM_SLICE  = 16,
    parameter int       WARP_COUNT = NUM_WARP,
    parameter int       WARP_IDX_W = WARP_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Accepted SM requests
    input  logic                        i_acc_load,
    input  logic                        i_acc_store,
    input  logic                        i_fence_offer,
    input  logic    [   WARP_IDX_W-1:0] i_acc_warp,
    input  logic    [    REQ_TAG_W-1:0] i_acc_tag,
    input  scope_e                      i_acc_scope,
    input  fence_e                      i_acc_type,
    output logic    [   WARP_COUNT-1:0] o_phase,
    output logic                        o_release_ok,
    output logic    [        GEN_W-1:0] o_cur_gen,
    // Progress of earlier requests
    input  logic                        i_store_p3,
    input  logic    [   WARP_IDX_W-1:0] i_store_p3_warp,
    input  logic                        i_store_p3_phase,
    input  logic                        i_rsp_fire,
    input  logic    [   WARP_IDX_W-1:0] i_rsp_warp,
    input  logic                        i_rsp_phase,
    input  logic                        i_rsp_counted,
    input  logic                        i_store_acked,
    input  logic    [        GEN_W-1:0] i_store_acked_gen,
    // System acquire tokens
    output logic                        o_tok_valid,
    output logic    [   WARP_IDX_W-1:0] o_tok_warp,
    input  logic                        i_tok_ready,
    input  logic                        i_tok_answer,
    input  logic    [   WARP_IDX_W-1:0] i_tok_answer_warp,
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
  localparam int NUM_AGE = 1 << AGE_W;
  localparam bit HAS_TOKEN = (VARIANT == VARIANT_I);
  localparam int NUM_ARB = 4;
  localparam int ARB_ACQ = 0;
  localparam int ARB_OTHER = 1;
  localparam int ARB_TOKEN = 2;
  localparam int ARB_HELD = 3;

  // Fence states, one-hot by bit position
  localparam int NUM_FSTATE = 8;
  localparam int F_IDLE = 0;
  localparam int F_WAIT = 1;
  localparam int F_BUMP = 2;
  localparam int F_TOKEN = 3;
  localparam int F_TOKWAIT = 4;
  localparam int F_DONE = 5;
  localparam int F_SENT = 6;
  localparam int F_TOKSENT = 7;

  typedef logic [NUM_FSTATE-1:0] fstate_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  fstate_t [   WARP_COUNT-1:0]                                    fstate_r;
  logic    [   WARP_COUNT-1:0]                                    phase_r;
  logic    [   WARP_COUNT-1:0]                                    wait_phase_r;
  logic    [   WARP_COUNT-1:0][   REQ_TAG_W-1:0]                  ftag_r;
  logic    [   WARP_COUNT-1:0]                                    acq_r;
  logic    [   WARP_COUNT-1:0]                                    cta_r;
  logic    [   WARP_COUNT-1:0]                                    gpu_acq_r;
  logic    [   WARP_COUNT-1:0]                                    sys_token_r;
  logic    [   WARP_COUNT-1:0][     NUM_GEN-1:0]                  gen_wait_r;
  logic    [   WARP_COUNT-1:0]                                    gen_clear_r;
  logic    [   WARP_COUNT-1:0][ SLICE_CNT_W-1:0]                  token_cnt_r;
  logic    [   WARP_COUNT-1:0]                                    tok_done_r;
  logic    [   WARP_COUNT-1:0][             1:0][ LOAD_CNT_W-1:0] load_cnt_r;
  logic    [   WARP_COUNT-1:0][             1:0][STORE_CNT_W-1:0] store_cnt_r;
  logic    [   WARP_COUNT-1:0]                                    load_zero_r;
  logic    [   WARP_COUNT-1:0]                                    store_zero_r;
  logic    [      NUM_GEN-1:0][   GEN_CNT_W-1:0]                  gen_cnt_r;
  logic    [      NUM_GEN-1:0]                                    gen_busy_r;
  logic    [        GEN_W-1:0]                                    cur_gen_r;
  logic    [      EPOCH_W-1:0]                                    epoch_r;
  logic                                                           bump_last_r;
  logic                                                           bump_allowed_r;
  logic    [    NUM_EPOCH-1:0][SCRUB_GROUPS-1:0]                  visited_r;
  logic    [SCRUB_GROUP_W-1:0]                                    scrub_group_r;
  logic    [   WARP_COUNT-1:0][       AGE_W-1:0]                  age_r;
  logic    [   WARP_COUNT-1:0]                                    age_plane      [AGE_W];
  logic    [      ARB_TOKEN:0][  WARP_COUNT-1:0]                  mask_r;
  logic                                                           rsp_valid_r;
  logic    [   WARP_COUNT-1:0]                                    rsp_warp_r;
  logic                                                           tok_valid_r;
  logic    [   WARP_IDX_W-1:0]                                    tok_warp_r;

  logic    [   WARP_COUNT-1:0]                                    fence_take;
  logic    [   WARP_COUNT-1:0]                                    busy;
  fstate_t [   WARP_COUNT-1:0]                                    fstate_nxt;
  logic    [   WARP_COUNT-1:0][ SLICE_CNT_W-1:0]                  token_cnt_nxt;
  logic                                                           acc_fence;
  logic    [   WARP_COUNT-1:0][     NUM_GEN-1:0]                  gen_wait_nxt;
  logic    [      NUM_GEN-1:0]                                    gen_drain_nxt;
  logic    [   WARP_COUNT-1:0]                                    wait_phase_nxt;
  logic    [   WARP_COUNT-1:0]                                    fast;
  logic    [   WARP_COUNT-1:0]                                    cond_met;
  logic    [   WARP_COUNT-1:0]                                    bump_eligible;
  logic    [   WARP_COUNT-1:0]                                    done_req;
  logic    [   WARP_COUNT-1:0]                                    done_held;
  logic    [   WARP_COUNT-1:0]                                    token_req;
  logic    [      NUM_ARB-1:0][  WARP_COUNT-1:0]                  arb_req;
  logic    [      NUM_ARB-1:0][  WARP_COUNT-1:0]                  arb_grant;
  logic    [      NUM_ARB-1:0][  WARP_COUNT-1:0]                  mask_nxt;
  logic    [      NUM_ARB-1:0]                                    arb_any;
  logic    [   WARP_COUNT-1:0]                                    rsp_grant;
  logic    [   WARP_COUNT-1:0]                                    acq_grant;
  logic    [   WARP_COUNT-1:0]                                    acq_mask_nxt;
  logic                                                           acq_any;
  logic                                                           rsp_load;
  logic                                                           tok_load;
  logic    [    REQ_TAG_W-1:0]                                    rsp_tag;
  logic    [   WARP_COUNT-1:0][             1:0][ LOAD_CNT_W-1:0] load_cnt_nxt;
  logic    [   WARP_COUNT-1:0][             1:0][STORE_CNT_W-1:0] store_cnt_nxt;
  logic    [      NUM_GEN-1:0][   GEN_CNT_W-1:0]                  gen_cnt_nxt;
  logic    [    NUM_EPOCH-1:0][SCRUB_GROUPS-1:0]                  visited_nxt;
  logic                                                           bump;
  logic                                                           gen_advance;
  logic    [        GEN_W-1:0]                                    next_gen;
  logic    [      EPOCH_W-1:0]                                    next_epoch;

  // ---------------------------------------------------------------------------
  // Arbitration helpers
  // ---------------------------------------------------------------------------
  // Bit i of the result is set when any bit at or below i is set. The doubling
  // spans keep the depth logarithmic in the warp count.
  function automatic logic [WARP_COUNT-1:0] prefix_or(input logic [WARP_COUNT-1:0] bits);
    logic [WARP_COUNT-1:0] acc;
    acc = bits;
    for (int span = 1; span < WARP_COUNT; span = span * 2) acc = acc | (acc << span);
    return acc;
  endfunction

  function automatic logic [WARP_IDX_W-1:0] onehot_idx(input logic [WARP_COUNT-1:0] onehot);
    logic [WARP_IDX_W-1:0] idx;
    idx = '0;
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      if (onehot[warp]) idx = idx | WARP_IDX_W'(warp);
    end
    return idx;
  endfunction

  // Warps whose age is at least level, from the age bit planes. The compare
  // runs from the low bit up: a set bit of level needs the age bit and the
  // lower result, a clear bit takes either.
  function automatic logic [WARP_COUNT-1:0] at_least(input logic [WARP_COUNT-1:0] plane[AGE_W],
                                                     input int level);
    logic [WARP_COUNT-1:0] result;
    result = '1;
    for (int age_bit = 0; age_bit < AGE_W; age_bit++) begin
      if (((level >> age_bit) & 1) != 0) result = plane[age_bit] & result;
      else result = plane[age_bit] | result;
    end
    return result;
  endfunction

  // Among the requests, those whose age equals the largest requesting age
  function automatic logic [WARP_COUNT-1:0] oldest(input logic [WARP_COUNT-1:0] req,
                                                   input logic [WARP_COUNT-1:0] plane[AGE_W]);
    logic [WARP_COUNT-1:0] keep;
    keep = req;
    for (int level = 1; level < NUM_AGE; level++) begin
      if ((req & at_least(plane, level)) != '0) keep = keep & at_least(plane, level);
    end
    return keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Fence acceptance
  // ---------------------------------------------------------------------------
  // The pipeline offers a fence without checking its warp, because the SM
  // issues nothing on a warp whose fence is unanswered. A warp takes a fence
  // only when idle, so a fence that breaks the rule is dropped and leaves the
  // table intact.
  always_comb begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      fence_take[warp] = i_fence_offer && (i_acc_warp == WARP_IDX_W'(warp)) &&
          fstate_r[warp][F_IDLE];
    end
  end

  assign acc_fence = (fence_take != '0);

  // ---------------------------------------------------------------------------
  // Per-warp conditions
  // ---------------------------------------------------------------------------
  // The zero flags of the waiting phase, the token flags and the generation
  // clear flags are registered copies of their counters, to keep the counter
  // compares and the phase select off the response arbitration.
  always_comb begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      fast[warp] = gpu_acq_r[warp] || sys_token_r[warp];
      if (acq_r[warp]) begin
        cond_met[warp] = load_zero_r[warp];
      end else if (cta_r[warp]) begin
        cond_met[warp] = load_zero_r[warp] && store_zero_r[warp];
      end else begin
        cond_met[warp] = load_zero_r[warp] && gen_clear_r[warp];
      end
      // A GPU acquire waits for its loads only, so its bump takes the load
      // flag directly rather than the condition select.
      bump_eligible[warp] = fstate_r[warp][F_BUMP] ||
          (HAS_TOKEN && fstate_r[warp][F_TOKWAIT] && tok_done_r[warp]) ||
          (fstate_r[warp][F_WAIT] && gpu_acq_r[warp] && load_zero_r[warp]);
      // An eligible acquire requests in the cycle of its bump, because the
      // epoch register changes on the edge that captures the response.
      done_held[warp] = fstate_r[warp][F_DONE] ||
          (fstate_r[warp][F_WAIT] && cond_met[warp] && !fast[warp]);
      done_req[warp] = done_held[warp] || (bump_eligible[warp] && bump_allowed_r);
      token_req[warp] = HAS_TOKEN && fstate_r[warp][F_TOKEN];
      busy[warp] = !fstate_r[warp][F_IDLE];
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch bump
  // ---------------------------------------------------------------------------
  // The next epoch value must have been scrubbed in every group, and bumps are
  // at least two cycles apart. The permission is registered because it gates
  // the request of every warp.
  assign next_epoch = epoch_r + 1'b1;
  assign bump       = (bump_eligible != '0) && bump_allowed_r;

  // ---------------------------------------------------------------------------
  // Arbiters
  // ---------------------------------------------------------------------------
  // Acquires with a latency target answer ahead of releases and CTA fences,
  // which can become ready in large groups on one acknowledgement. Within each
  // class the fence whose condition was met first goes ahead, and round robin
  // breaks ties. The mask of an arbiter covers the warps at or above its
  // pointer, and the prefix of the chosen request vector is the next mask.
  // Age bit planes
  for (genvar age_bit = 0; age_bit < AGE_W; age_bit++) begin : g_age_plane
    for (genvar warp = 0; warp < WARP_COUNT; warp++) begin : g_warp
      assign age_plane[age_bit][warp] = age_r[warp][age_bit];
    end
  end

  // The acquire class is arbitrated both with and without the bump-eligible
  // warps, and the bump permission picks one at the end. It fans out to every
  // warp, which put it at the head of the arbitration path.
  assign arb_req[ARB_ACQ]   = oldest((done_held | bump_eligible) & fast, age_plane);
  assign arb_req[ARB_OTHER] = oldest(done_held & ~fast, age_plane);
  assign arb_req[ARB_TOKEN] = token_req;
  assign arb_req[ARB_HELD]  = oldest(done_held & fast, age_plane);

  always_comb begin
    for (int arb = 0; arb < NUM_ARB; arb++) begin
      logic [WARP_COUNT-1:0] masked_seen;
      logic [WARP_COUNT-1:0] plain_seen;
      logic [WARP_COUNT-1:0] mask;
      mask         = mask_r[(arb==ARB_HELD)?ARB_ACQ : arb];
      masked_seen  = prefix_or(arb_req[arb] & mask);
      plain_seen   = prefix_or(arb_req[arb]);
      arb_any[arb] = plain_seen[WARP_COUNT-1];
      if (masked_seen[WARP_COUNT-1]) begin
        arb_grant[arb] = arb_req[arb] & mask & ~(masked_seen << 1);
        mask_nxt[arb]  = masked_seen << 1;
      end else begin
        arb_grant[arb] = arb_req[arb] & ~(plain_seen << 1);
        mask_nxt[arb]  = plain_seen << 1;
      end
    end
  end

  assign acq_any      = bump_allowed_r ? arb_any[ARB_ACQ] : arb_any[ARB_HELD];
  assign acq_grant    = bump_allowed_r ? arb_grant[ARB_ACQ] : arb_grant[ARB_HELD];
  assign acq_mask_nxt = bump_allowed_r ? mask_nxt[ARB_ACQ] : mask_nxt[ARB_HELD];
  assign rsp_grant    = acq_any ? acq_grant : arb_grant[ARB_OTHER];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        if (!(bump_eligible[warp] || done_req[warp])) begin
          age_r[warp] <= '0;
        end else if (age_r[warp] != '1) begin
          age_r[warp] <= age_r[warp] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response and token registers
  // ---------------------------------------------------------------------------
  // A winner waits here, in F_SENT or F_TOKSENT, until its port takes it, so
  // the arbitration never reaches a port in the same cycle. The response warp
  // is held one-hot and encoded after the register.
  assign rsp_load = !rsp_valid_r || i_rsp_grant;
  assign tok_load = !tok_valid_r || i_tok_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      tok_valid_r <= 1'b0;
      mask_r      <= '1;
    end else begin
      if (rsp_load) begin
        rsp_valid_r <= acq_any || arb_any[ARB_OTHER];
        if (acq_any) begin
          mask_r[ARB_ACQ] <= acq_mask_nxt;
        end else if (arb_any[ARB_OTHER]) begin
          mask_r[ARB_OTHER] <= mask_nxt[ARB_OTHER];
        end
      end
      if (tok_load) begin
        tok_valid_r <= arb_any[ARB_TOKEN];
        if (arb_any[ARB_TOKEN]) mask_r[ARB_TOKEN] <= mask_nxt[ARB_TOKEN];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load) rsp_warp_r <= rsp_grant;
    if (tok_load) tok_warp_r <= onehot_idx(arb_grant[ARB_TOKEN]);
  end

  assign o_tok_valid = tok_valid_r;
  assign o_tok_warp  = tok_warp_r;

  // ---------------------------------------------------------------------------
  // Fence table
  // ---------------------------------------------------------------------------
  // F_SENT and F_TOKSENT each hold at most the one warp in their register, so
  // a port grant needs no warp compare. A grant overrides the state terms
  // below, which stay off the arbitration.
  always_comb begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      logic wait_go;
      logic acq_go;
      wait_go = fstate_r[warp][F_WAIT] && cond_met[warp];
      acq_go  = (wait_go && gpu_acq_r[warp]) || fstate_r[warp][F_BUMP] ||
          (fstate_r[warp][F_TOKWAIT] && tok_done_r[warp]);

      fstate_nxt[warp] = '0;
      if (rsp_load && rsp_grant[warp]) begin
        fstate_nxt[warp][F_SENT] = 1'b1;
      end else if (tok_load && arb_grant[ARB_TOKEN][warp]) begin
        fstate_nxt[warp][F_TOKSENT] = 1'b1;
      end else begin
        fstate_nxt[warp][F_IDLE] = (fstate_r[warp][F_IDLE] && !fence_take[warp]) ||
            (fstate_r[warp][F_SENT] && i_rsp_grant);
        fstate_nxt[warp][F_WAIT] = fence_take[warp] || (fstate_r[warp][F_WAIT] && !cond_met[warp]);
        fstate_nxt[warp][F_BUMP] = acq_go && !bump_allowed_r;
        fstate_nxt[warp][F_TOKEN] = (wait_go && sys_token_r[warp]) || fstate_r[warp][F_TOKEN];
        fstate_nxt[warp][F_TOKWAIT] = (fstate_r[warp][F_TOKSENT] && i_tok_ready) ||
            (fstate_r[warp][F_TOKWAIT] && !tok_done_r[warp]);
        fstate_nxt[warp][F_DONE] = (acq_go && bump_allowed_r) || fstate_r[warp][F_DONE] ||
            (wait_go && !gpu_acq_r[warp] && !sys_token_r[warp]);
        fstate_nxt[warp][F_SENT] = fstate_r[warp][F_SENT] && !i_rsp_grant;
        fstate_nxt[warp][F_TOKSENT] = fstate_r[warp][F_TOKSENT] && !i_tok_ready;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        fstate_r[warp] <= fstate_t'(1) << F_IDLE;
      end
      phase_r      <= '0;
      wait_phase_r <= '0;
    end else begin
      fstate_r     <= fstate_nxt;
      wait_phase_r <= wait_phase_nxt;
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        if (fence_take[warp]) phase_r[warp] <= !phase_r[warp];
      end
    end
  end

  // Token answers
  // The done flag is registered from the next count, so the count compare
  // stays off the bump eligibility.
  always_comb begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      token_cnt_nxt[warp] = token_cnt_r[warp];
      if (fstate_r[warp][F_TOKSENT] && i_tok_ready) begin
        token_cnt_nxt[warp] = SLICE_CNT_W'(NUM_SLICE);
      end else if (i_tok_answer && (i_tok_answer_warp == WARP_IDX_W'(warp))) begin
        token_cnt_nxt[warp] = token_cnt_r[warp] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      gen_wait_r[warp]  <= gen_wait_nxt[warp];
      token_cnt_r[warp] <= token_cnt_nxt[warp];
      tok_done_r[warp]  <= (token_cnt_nxt[warp] == '0);
      if (fence_take[warp]) begin
        ftag_r[warp] <= i_acc_tag;
        acq_r[warp] <= (i_acc_type == FENCE_ACQ);
        cta_r[warp] <= (i_acc_scope == SCOPE_CTA);
        gpu_acq_r[warp]    <= (i_acc_type == FENCE_ACQ) && (i_acc_scope != SCOPE_CTA) &&
            !(HAS_TOKEN && (i_acc_scope == SCOPE_SYS));
        sys_token_r[warp] <= HAS_TOKEN && (i_acc_type == FENCE_ACQ) && (i_acc_scope == SCOPE_SYS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding counts per warp and phase
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      for (int ph = 0; ph < 2; ph++) begin
        load_cnt_nxt[warp][ph] = load_cnt_r[warp][ph]
            + LOAD_CNT_W'(i_acc_load && (i_acc_warp == WARP_IDX_W'(warp)) &&
                          (phase_r[warp] == 1'(ph)))
            - LOAD_CNT_W'(i_rsp_fire && i_rsp_counted && (i_rsp_warp == WARP_IDX_W'(warp)) &&
                          (i_rsp_phase == 1'(ph)));
        store_cnt_nxt[warp][ph] = store_cnt_r[warp][ph]
            + STORE_CNT_W'(i_acc_store && (i_acc_warp == WARP_IDX_W'(warp)) &&
                           (phase_r[warp] == 1'(ph)))
            - STORE_CNT_W'(i_store_p3 && (i_store_p3_warp == WARP_IDX_W'(warp)) &&
                           (i_store_p3_phase == 1'(ph)));
      end
      wait_phase_nxt[warp] = fence_take[warp] ? phase_r[warp] : wait_phase_r[warp];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_cnt_r   <= '0;
      store_cnt_r  <= '0;
      load_zero_r  <= '1;
      store_zero_r <= '1;
    end else begin
      load_cnt_r  <= load_cnt_nxt;
      store_cnt_r <= store_cnt_nxt;
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        load_zero_r[warp]  <= (load_cnt_nxt[warp][wait_phase_nxt[warp]] == '0);
        store_zero_r[warp] <= (store_cnt_nxt[warp][wait_phase_nxt[warp]] == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write generations
  // ---------------------------------------------------------------------------
  // A GPU or SYS release closes the current generation if it holds stores, so
  // stores accepted after the release are never waited for.
  assign next_gen = cur_gen_r + 1'b1;
  assign o_release_ok = !gen_busy_r[cur_gen_r] || !gen_busy_r[next_gen];
  assign gen_advance  = acc_fence && (i_acc_type == FENCE_REL) && (i_acc_scope != SCOPE_CTA) &&
      gen_busy_r[cur_gen_r];
  assign o_cur_gen = cur_gen_r;

  always_comb begin
    for (int gen = 0; gen < NUM_GEN; gen++) begin
      gen_cnt_nxt[gen] = gen_cnt_r[gen]
          + GEN_CNT_W'(i_acc_store && (cur_gen_r == GEN_W'(gen)))
          - GEN_CNT_W'(i_store_acked && (i_store_acked_gen == GEN_W'(gen)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_cnt_r  <= '0;
      gen_busy_r <= '0;
      cur_gen_r  <= '0;
    end else begin
      gen_cnt_r <= gen_cnt_nxt;
      for (int gen = 0; gen < NUM_GEN; gen++) begin
        gen_busy_r[gen] <= (gen_cnt_nxt[gen] != '0);
      end
      if (gen_advance) cur_gen_r <= next_gen;
    end
  end

  // Release condition per warp
  // A waiting release never includes the current generation, the only one that
  // stores enter, so its clear flag follows acknowledges alone and stays off
  // the store acceptance path.
  always_comb begin
    for (int gen = 0; gen < NUM_GEN; gen++) begin
      gen_drain_nxt[gen] = gen_busy_r[gen] && !(i_store_acked &&
          (i_store_acked_gen == GEN_W'(gen)) && (gen_cnt_r[gen] == GEN_CNT_W'(1)));
    end
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      gen_wait_nxt[warp] = fence_take[warp] ? gen_busy_r : (gen_wait_r[warp] & gen_busy_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_clear_r <= '1;
    end else begin
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        gen_clear_r[warp] <= ((gen_wait_nxt[warp] & gen_drain_nxt) == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch and scrub walk
  // ---------------------------------------------------------------------------
  // A value is free again once every set group has been scrubbed while it was
  // not current, so no line can still carry it as valid.
  always_comb begin
    for (int value = 0; value < NUM_EPOCH; value++) begin
      visited_nxt[value] = visited_r[value];
      if (epoch_r == EPOCH_W'(value)) begin
        visited_nxt[value] = '0;
      end else begin
        visited_nxt[value][scrub_group_r] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r        <= '0;
      bump_last_r    <= 1'b0;
      bump_allowed_r <= 1'b1;
      visited_r      <= '1;
      scrub_group_r  <= '0;
    end else begin
      bump_last_r    <= bump;
      bump_allowed_r <= !bump && (visited_nxt[next_epoch] == '1);
      visited_r      <= visited_nxt;
      scrub_group_r  <= scrub_group_r + 1'b1;
      if (bump) epoch_r <= next_epoch;
    end
  end

  assign o_epoch       = epoch_r;
  assign o_bump        = bump;
  assign o_scrub_group = scrub_group_r;
  assign o_phase       = phase_r;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_comb begin
    rsp_tag = '0;
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      if (rsp_warp_r[warp]) rsp_tag = rsp_tag | ftag_r[warp];
    end
  end

  assign o_rsp_valid    = rsp_valid_r;
  assign o_rsp.rsp.op   = SM_FENCE;
  assign o_rsp.rsp.warp = onehot_idx(rsp_warp_r);
  assign o_rsp.rsp.tag  = rsp_tag;
  assign o_rsp.rsp.err  = ERR_NONE;
  assign o_rsp.rsp.data = '0;
  assign o_rsp.counted  = 1'b0;
  assign o_rsp.phase    = 1'b0;

  assign o_idle         = (busy == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic [WARP_COUNT-1:0] sent;
  logic [WARP_COUNT-1:0] tok_sent;
  logic                  zero_flags_ok;
  logic                  gen_clear_ok;
  logic                  states_ok;

  always_comb begin
    zero_flags_ok = 1'b1;
    gen_clear_ok  = 1'b1;
    states_ok     = 1'b1;
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      sent[warp]     = fstate_r[warp][F_SENT];
      tok_sent[warp] = fstate_r[warp][F_TOKSENT];
      if (!$onehot(fstate_r[warp])) states_ok = 1'b0;
      if (fstate_r[warp][F_TOKWAIT] && (tok_done_r[warp] != (token_cnt_r[warp] == '0)))
        states_ok = 1'b0;
      if (busy[warp] && !acq_r[warp] && !cta_r[warp] &&
          (gen_clear_r[warp] != ((gen_wait_r[warp] & gen_busy_r) == '0)))
        gen_clear_ok = 1'b0;
      if ((load_zero_r[warp] != (load_cnt_r[warp][wait_phase_r[warp]] == '0)) ||
          (store_zero_r[warp] != (store_cnt_r[warp][wait_phase_r[warp]] == '0)))
        zero_flags_ok = 1'b0;
    end
    for (int gen = 0; gen < NUM_GEN; gen++) begin
      if (gen_busy_r[gen] != (gen_cnt_r[gen] != '0)) zero_flags_ok = 1'b0;
    end
  end

  // SM rule: no fence on a warp whose fence is unanswered
  a_fence_warp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_offer |-> fstate_r[i_acc_warp][F_IDLE]);
  a_fence_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) states_ok);
  a_fence_one_per_warp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      fence_take
  ) && (!acc_fence || fstate_r[i_acc_warp][F_IDLE]));
  a_gen_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_clear_ok);
  a_load_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rsp_fire && i_rsp_counted) |-> (load_cnt_r[i_rsp_warp][i_rsp_phase] != '0));
  a_store_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_p3 |-> (store_cnt_r[i_store_p3_warp][i_store_p3_phase] != '0));
  a_gen_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_acked |-> gen_busy_r[i_store_acked_gen]);
  a_release_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_advance |-> !gen_busy_r[next_gen]);
  a_token_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tok_answer |-> (fstate_r[i_tok_answer_warp][F_TOKWAIT] &&
                        (token_cnt_r[i_tok_answer_warp] != '0)));
  a_bump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) bump |=> !bump);
  a_epoch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bump |-> (visited_r[next_epoch] == '1));
  a_bump_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bump_allowed_r == (!bump_last_r && (visited_r[next_epoch] == '1)));
  a_zero_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_flags_ok);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      arb_grant[ARB_ACQ]
  ) && $onehot0(
      arb_grant[ARB_OTHER]
  ) && $onehot0(
      arb_grant[ARB_TOKEN]
  ) && $onehot0(
      arb_grant[ARB_HELD]
  ) && ((arb_grant & ~arb_req) == '0) && (arb_any == {(arb_grant[3] != '0), (arb_grant[2] != '0),
                                                      (arb_grant[1] != '0), (arb_grant[0] != '0)}));
  a_rsp_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sent == (rsp_valid_r ? rsp_warp_r : '0)) && (!rsp_valid_r || $onehot(
      rsp_warp_r
  )));
  a_tok_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      tok_sent
  ) && ((tok_sent != '0) == tok_valid_r) && (!tok_valid_r || tok_sent[tok_warp_r]));
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_rsp_valid && !i_rsp_grant) |=> (o_rsp_valid && $stable(
      o_rsp
  )));
  a_tok_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_tok_valid && !i_tok_ready) |=> (o_tok_valid && $stable(
      o_tok_warp
  )));

  // Fence answers against what came before the fence. A GPU or SYS release
  // keeps the store count of every generation at its acceptance and counts
  // acknowledges down; an acquire that bumps records the bump after its
  // acceptance and after its last token answer.
  logic [WARP_COUNT-1:0][NUM_GEN-1:0][GEN_CNT_W-1:0] older_left_r;
  logic [WARP_COUNT-1:0]                             bumped_r;
  logic [WARP_COUNT-1:0]                             fence_answered;
  logic                                              answers_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_left_r <= '0;
      bumped_r     <= '0;
    end else begin
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        for (int gen = 0; gen < NUM_GEN; gen++) begin
          if (i_store_acked && (i_store_acked_gen == GEN_W'(gen)) &&
              (older_left_r[warp][gen] != '0))
            older_left_r[warp][gen] <= older_left_r[warp][gen] - 1'b1;
        end
      end
      if (bump) bumped_r <= '1;
      if (i_tok_answer) bumped_r[i_tok_answer_warp] <= 1'b0;
      if (acc_fence) begin
        bumped_r[i_acc_warp] <= 1'b0;
        for (int gen = 0; gen < NUM_GEN; gen++) begin
          older_left_r[i_acc_warp][gen] <= ((i_acc_type == FENCE_REL) &&
                                            (i_acc_scope != SCOPE_CTA)) ?
              (gen_cnt_r[gen] - GEN_CNT_W'(i_store_acked && (i_store_acked_gen == GEN_W'(gen)))) :
              '0;
        end
      end
    end
  end

  assign fence_answered = (rsp_valid_r && i_rsp_grant) ? rsp_warp_r : '0;

  always_comb begin
    answers_ok = 1'b1;
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      if (fence_answered[warp]) begin
        if (!load_zero_r[warp]) answers_ok = 1'b0;
        if (older_left_r[warp] != '0) answers_ok = 1'b0;
        if (acq_r[warp] && !cta_r[warp] && !bumped_r[warp]) answers_ok = 1'b0;
      end
    end
  end

  a_fence_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answers_ok);
`endif

endmodule
