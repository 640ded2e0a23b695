// =============================================================================
// pbl_l1_fence_formal.sv
// Formal harness for the fence engine and line epochs
// =============================================================================

module pbl_l1_fence_formal
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       NUM_SLICE  = 2,
    parameter int       WARP_COUNT = 2,
    parameter int       WARP_IDX_W = 1,
    parameter int       NUM_ST     = 2,
    parameter int       NUM_SETS   = 8,
    parameter int       SET_W      = 3
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    // Request accepted at P0: none, load, store or fence (a fence is offered
    // and taken only when its warp has none)
    input logic   [               1:0] i_acc_kind,
    input logic   [    WARP_IDX_W-1:0] i_acc_warp,
    input scope_e                      i_acc_scope,
    input fence_e                      i_acc_type,
    // Load answers, store acknowledges, token answers
    input logic                        i_rsp_fire,
    input logic   [    WARP_IDX_W-1:0] i_rsp_warp,
    input logic                        i_rsp_phase,
    input logic                        i_ack,
    input logic   [$clog2(NUM_ST)-1:0] i_ack_slot,
    input logic                        i_tok_ready,
    input logic                        i_tok_answer,
    input logic   [    WARP_IDX_W-1:0] i_tok_answer_warp,
    input logic                        i_rsp_grant,
    // Line installs and carveout clears
    input logic                        i_open_valid,
    input logic   [         SET_W-1:0] i_open_set,
    input logic                        i_way_clear
);

  localparam int ST_W = $clog2(NUM_ST);
  localparam int LOAD_MAX = 3;
  localparam int CNT_W = 2;
  localparam int TOK_W = SLICE_CNT_W;
  localparam bit HAS_TOKEN = (VARIANT == VARIANT_I);

  // Request kinds of the harness
  localparam logic [1:0] ACC_LOAD = 2'd1;
  localparam logic [1:0] ACC_STORE = 2'd2;
  localparam logic [1:0] ACC_FENCE = 2'd3;

  // Fence state bits of the engine
  localparam int F_IDLE = 0;
  localparam int F_WAIT = 1;
  localparam int F_BUMP = 2;
  localparam int F_TOKEN = 3;
  localparam int F_TOKWAIT = 4;
  localparam int F_DONE = 5;
  localparam int F_SENT = 6;
  localparam int F_TOKSENT = 7;

  logic                        acc_load;
  logic                        acc_store;
  logic                        fence_offer;
  logic                        acc_fence;
  logic    [   WARP_COUNT-1:0] phase;
  logic                        release_ok;
  logic    [        GEN_W-1:0] cur_gen;
  logic                        store_p3;
  logic    [   WARP_IDX_W-1:0] store_p3_warp;
  logic                        store_p3_phase;
  logic                        tok_valid;
  logic    [   WARP_IDX_W-1:0] tok_warp;
  logic    [      EPOCH_W-1:0] epoch;
  logic                        bump;
  logic    [SCRUB_GROUP_W-1:0] scrub_group;
  logic                        rsp_valid;
  l1_rsp_t                     rsp;
  logic    [   WARP_IDX_W-1:0] rsp_warp;
  logic                        fence_fire;

  assign acc_load = (i_acc_kind == ACC_LOAD);
  assign acc_store = (i_acc_kind == ACC_STORE);
  assign fence_offer = (i_acc_kind == ACC_FENCE);
  assign rsp_warp = WARP_IDX_W'(rsp.rsp.warp);
  assign fence_fire = rsp_valid && i_rsp_grant;

  // ---------------------------------------------------------------------------
  // Store pipeline and slot model
  // ---------------------------------------------------------------------------
  // A store reaches P3 three cycles after acceptance. Each store has a slot
  // until its acknowledge, with its warp, phase and generation, and a bit per
  // warp set while that warp has a release accepted after it.
  logic [       2:0]                 st_pipe_r;
  logic [       2:0][WARP_IDX_W-1:0] st_pipe_warp_r;
  logic [       2:0]                 st_pipe_phase_r;
  logic [       2:0][      ST_W-1:0] st_pipe_slot_r;
  logic [NUM_ST-1:0]                 slot_valid_r;
  logic [NUM_ST-1:0]                 slot_p3_r;
  logic [NUM_ST-1:0][WARP_IDX_W-1:0] slot_warp_r;
  logic [NUM_ST-1:0]                 slot_phase_r;
  logic [NUM_ST-1:0][     GEN_W-1:0] slot_gen_r;
  logic [NUM_ST-1:0][WARP_COUNT-1:0] slot_older_r;
  logic                              slot_free;
  logic [  ST_W-1:0]                 slot_new;

  always_comb begin
    slot_free = 1'b0;
    slot_new  = '0;
    for (int slot = NUM_ST - 1; slot >= 0; slot--) begin
      if (!slot_valid_r[slot]) begin
        slot_free = 1'b1;
        slot_new  = ST_W'(slot);
      end
    end
  end

  assign store_p3       = st_pipe_r[2];
  assign store_p3_warp  = st_pipe_warp_r[2];
  assign store_p3_phase = st_pipe_phase_r[2];

  // ---------------------------------------------------------------------------
  // Reference state per warp
  // ---------------------------------------------------------------------------
  logic [WARP_COUNT-1:0]                       ref_phase_r;
  logic [WARP_COUNT-1:0][      1:0][CNT_W-1:0] loads_r;
  logic [WARP_COUNT-1:0]                       pend_r;
  logic [WARP_COUNT-1:0]                       pend_acq_r;
  logic [WARP_COUNT-1:0]                       pend_cta_r;
  logic [WARP_COUNT-1:0]                       pend_token_r;
  logic [WARP_COUNT-1:0]                       bumped_r;
  logic [WARP_COUNT-1:0][TOK_W-1:0]            answers_due_r;

  assign acc_fence = fence_offer && !pend_r[i_acc_warp];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_pipe_r     <= '0;
      slot_valid_r  <= '0;
      ref_phase_r   <= '0;
      loads_r       <= '0;
      pend_r        <= '0;
      bumped_r      <= '0;
      answers_due_r <= '0;
    end else begin
      // stores through P3 and to their acknowledge
      st_pipe_r <= {st_pipe_r[1:0], acc_store};
      st_pipe_warp_r <= {st_pipe_warp_r[1:0], i_acc_warp};
      st_pipe_phase_r <= {st_pipe_phase_r[1:0], ref_phase_r[i_acc_warp]};
      st_pipe_slot_r <= {st_pipe_slot_r[1:0], slot_new};
      if (st_pipe_r[2]) slot_p3_r[st_pipe_slot_r[2]] <= 1'b1;
      if (i_ack) slot_valid_r[i_ack_slot] <= 1'b0;
      if (acc_store) begin
        slot_valid_r[slot_new] <= 1'b1;
        slot_p3_r[slot_new]    <= 1'b0;
        slot_warp_r[slot_new]  <= i_acc_warp;
        slot_phase_r[slot_new] <= ref_phase_r[i_acc_warp];
        slot_gen_r[slot_new]   <= cur_gen;
        slot_older_r[slot_new] <= '0;
      end

      // loads by warp and phase
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        for (int ph = 0; ph < 2; ph++) begin
          loads_r[warp][ph] <= loads_r[warp][ph]
              + CNT_W'(acc_load && (i_acc_warp == WARP_IDX_W'(warp)) &&
                       (ref_phase_r[warp] == 1'(ph)))
              - CNT_W'(i_rsp_fire && (i_rsp_warp == WARP_IDX_W'(warp)) &&
                       (i_rsp_phase == 1'(ph)));
        end
      end

      // fences
      if (bump) bumped_r <= '1;
      if (i_tok_answer) begin
        answers_due_r[i_tok_answer_warp] <= answers_due_r[i_tok_answer_warp] - 1'b1;
        bumped_r[i_tok_answer_warp]      <= 1'b0;
      end
      if (tok_valid && i_tok_ready) answers_due_r[tok_warp] <= TOK_W'(NUM_SLICE);
      if (fence_fire) pend_r[rsp_warp] <= 1'b0;
      if (acc_fence) begin
        ref_phase_r[i_acc_warp] <= !ref_phase_r[i_acc_warp];
        pend_r[i_acc_warp] <= 1'b1;
        pend_acq_r[i_acc_warp] <= (i_acc_type == FENCE_ACQ);
        pend_cta_r[i_acc_warp] <= (i_acc_scope == SCOPE_CTA);
        pend_token_r[i_acc_warp] <= HAS_TOKEN && (i_acc_type == FENCE_ACQ) &&
            (i_acc_scope == SCOPE_SYS);
        bumped_r[i_acc_warp] <= 1'b0;
        for (int slot = 0; slot < NUM_ST; slot++) begin
          slot_older_r[slot][i_acc_warp] <= (i_acc_type == FENCE_REL) && slot_valid_r[slot] &&
              !(i_ack && (i_ack_slot == ST_W'(slot)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  logic [NUM_SETS-1:0] lines_valid;
  logic [NUM_SETS-1:0][EPOCH_W-1:0] lines_epoch;
  logic [NUM_SETS-1:0] fresh_r;

  pbl_l1_fence #(
      .VARIANT   (VARIANT),
      .NUM_SLICE (NUM_SLICE),
      .WARP_COUNT(WARP_COUNT),
      .WARP_IDX_W(WARP_IDX_W)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_acc_load       (acc_load),
      .i_acc_store      (acc_store),
      .i_fence_offer    (fence_offer),
      .i_acc_warp       (i_acc_warp),
      .i_acc_tag        ('0),
      .i_acc_scope      (i_acc_scope),
      .i_acc_type       (i_acc_type),
      .o_phase          (phase),
      .o_release_ok     (release_ok),
      .o_cur_gen        (cur_gen),
      .i_store_p3       (store_p3),
      .i_store_p3_warp  (store_p3_warp),
      .i_store_p3_phase (store_p3_phase),
      .i_rsp_fire       (i_rsp_fire),
      .i_rsp_warp       (i_rsp_warp),
      .i_rsp_phase      (i_rsp_phase),
      .i_rsp_counted    (1'b1),
      .i_store_acked    (i_ack),
      .i_store_acked_gen(slot_gen_r[i_ack_slot]),
      .o_tok_valid      (tok_valid),
      .o_tok_warp       (tok_warp),
      .i_tok_ready      (i_tok_ready),
      .i_tok_answer     (i_tok_answer),
      .i_tok_answer_warp(i_tok_answer_warp),
      .o_epoch          (epoch),
      .o_bump           (bump),
      .o_scrub_group    (scrub_group),
      .o_rsp_valid      (rsp_valid),
      .o_rsp            (rsp),
      .i_rsp_grant      (i_rsp_grant),
      .o_idle           ()
  );

  pbl_l1_lines #(
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (1),
      .SET_W     (SET_W),
      .WAY_W     (1),
      .GROUP_SETS(NUM_SETS / SCRUB_GROUPS)
  ) u_lines (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch      (epoch),
      .i_scrub_group(scrub_group),
      .i_way_clear  (i_way_clear),
      .i_open_valid (i_open_valid),
      .i_open_set   (i_open_set),
      .i_open_way   ('0),
      .i_rd_set     ('0),
      .o_rd_valid   (),
      .o_rd_epoch   ()
  );

  // A line is fresh when it was opened after the last bump
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      if (bump) fresh_r <= '0;
      if (i_open_valid) fresh_r[i_open_set] <= 1'b1;
    end
  end

  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      lines_valid[set] = u_lines.valid_r[set][0];
      lines_epoch[set] = u_lines.epoch_r[set][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: the pipeline and crossbar contract
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_comb begin
    if (check) begin
      assume (i_acc_scope != scope_e'(2'd3));
      assume (!acc_load || (loads_r[i_acc_warp][ref_phase_r[i_acc_warp]] != CNT_W'(LOAD_MAX)));
      assume (!acc_store || slot_free);
      assume (!fence_offer || (i_acc_type == FENCE_ACQ) || (i_acc_scope == SCOPE_CTA) ||
              release_ok);
      assume (!i_rsp_fire || (loads_r[i_rsp_warp][i_rsp_phase] != '0));
      assume (!i_ack || (slot_valid_r[i_ack_slot] && slot_p3_r[i_ack_slot]));
      assume (!(i_ack && acc_store && (i_ack_slot == slot_new)));
      assume (!i_tok_answer || (answers_due_r[i_tok_answer_warp] != '0));
      assume (!(i_tok_answer && tok_valid && i_tok_ready && (tok_warp == i_tok_answer_warp)));
      assume (!i_rsp_grant || rsp_valid);
      assume (!(i_open_valid && i_way_clear));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [WARP_COUNT-1:0] older_unacked;
  logic [WARP_COUNT-1:0] older_before_p3;

  always_comb begin
    older_unacked   = '0;
    older_before_p3 = '0;
    for (int slot = 0; slot < NUM_ST; slot++) begin
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        if (slot_valid_r[slot] && slot_older_r[slot][warp]) older_unacked[warp] = 1'b1;
        if (slot_valid_r[slot] && slot_older_r[slot][warp] && !slot_p3_r[slot] &&
            (slot_warp_r[slot] == WARP_IDX_W'(warp)))
          older_before_p3[warp] = 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      a_fence_owned : assert (!fence_fire || pend_r[rsp_warp]);
      a_fence_op : assert (!rsp_valid || (rsp.rsp.op == SM_FENCE));
      // a fence is answered after the warp's earlier loads
      a_loads_first : assert (!fence_fire || (loads_r[rsp_warp][!ref_phase_r[rsp_warp]] == '0));
      // a GPU or SYS release after every earlier store of the SM is acknowledged
      a_release_acked :
      assert (!(fence_fire && !pend_acq_r[rsp_warp] && !pend_cta_r[rsp_warp]) ||
              !older_unacked[rsp_warp]);
      // a CTA release after the warp's earlier stores are past P3
      a_cta_release :
      assert (!(fence_fire && !pend_acq_r[rsp_warp] && pend_cta_r[rsp_warp]) ||
              !older_before_p3[rsp_warp]);
      // a GPU or SYS acquire after its bump, and a token acquire after its answers
      a_acquire_bumped :
      assert (!(fence_fire && pend_acq_r[rsp_warp] && !pend_cta_r[rsp_warp]) ||
              (bumped_r[rsp_warp] && (answers_due_r[rsp_warp] == '0)));
      a_phase : assert (phase == ref_phase_r);
      a_busy : assert (u_dut.busy == pend_r);
    end
  end

  // an epoch value is current again only after the scrub cleared its old lines
  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    always_comb begin
      if (check) begin
        a_epoch_fresh : assert (!(lines_valid[set] && (lines_epoch[set] == epoch)) || fresh_r[set]);
        a_epoch_scrubbed :
        assert (!lines_valid[set] || (lines_epoch[set] == epoch) ||
                !u_dut.visited_r[lines_epoch[set]][set/(NUM_SETS/SCRUB_GROUPS)]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Structure invariants
  // ---------------------------------------------------------------------------
  localparam int GEN_CNT_W_H = STORE_IDX_W + 1;

  logic [WARP_COUNT-1:0][            1:0][STORE_CNT_W-1:0] stores_before_p3;
  logic [   NUM_GEN-1:0][GEN_CNT_W_H-1:0]                  gen_stores;
  logic [WARP_COUNT-1:0]                                   gen_wait_good;
  logic [WARP_COUNT-1:0]                                   sent;
  logic [WARP_COUNT-1:0]                                   tok_sent;

  always_comb begin
    stores_before_p3 = '0;
    gen_stores       = '0;
    gen_wait_good    = '1;
    for (int slot = 0; slot < NUM_ST; slot++) begin
      if (slot_valid_r[slot] && !slot_p3_r[slot]) begin
        stores_before_p3[slot_warp_r[slot]][slot_phase_r[slot]] =
            stores_before_p3[slot_warp_r[slot]][slot_phase_r[slot]] + 1'b1;
      end
      if (slot_valid_r[slot]) gen_stores[slot_gen_r[slot]] = gen_stores[slot_gen_r[slot]] + 1'b1;
      for (int warp = 0; warp < WARP_COUNT; warp++) begin
        if (slot_valid_r[slot] && slot_older_r[slot][warp] && pend_r[warp] &&
            !pend_acq_r[warp] && !pend_cta_r[warp] &&
            u_dut.fstate_r[warp][F_WAIT] && !u_dut.gen_wait_r[warp][slot_gen_r[slot]])
          gen_wait_good[warp] = 1'b0;
      end
    end
    for (int warp = 0; warp < WARP_COUNT; warp++) begin
      sent[warp]     = u_dut.fstate_r[warp][F_SENT];
      tok_sent[warp] = u_dut.fstate_r[warp][F_TOKSENT];
    end
  end

  always_comb begin
    if (check) begin
      a_rsp_register :
      assert ((sent == (u_dut.rsp_valid_r ? u_dut.rsp_warp_r : '0)) &&
              (!u_dut.rsp_valid_r || ($countones(
          u_dut.rsp_warp_r
      ) == 1)));
      a_tok_register :
      assert (($countones(
          tok_sent
      ) <= 1) && ((tok_sent != '0) == u_dut.tok_valid_r) &&
          (!u_dut.tok_valid_r || tok_sent[u_dut.tok_warp_r]));
      a_bump_allowed :
      assert (u_dut.bump_allowed_r == (!u_dut.bump_last_r &&
                                       (u_dut.visited_r[u_dut.next_epoch] == '1)));
      a_st_pipe_slots :
      assert (!(st_pipe_r[0] && st_pipe_r[1] && (st_pipe_slot_r[0] == st_pipe_slot_r[1])) &&
              !(st_pipe_r[0] && st_pipe_r[2] && (st_pipe_slot_r[0] == st_pipe_slot_r[2])) &&
              !(st_pipe_r[1] && st_pipe_r[2] && (st_pipe_slot_r[1] == st_pipe_slot_r[2])));
    end
  end

  for (genvar stage = 0; stage < 3; stage++) begin : g_stage
    always_comb begin
      if (check) begin
        a_st_pipe :
        assert (!st_pipe_r[stage] || (slot_valid_r[st_pipe_slot_r[stage]] &&
                                      !slot_p3_r[st_pipe_slot_r[stage]] &&
                                      (slot_warp_r[st_pipe_slot_r[stage]] == st_pipe_warp_r[stage]) &&
                                      (slot_phase_r[st_pipe_slot_r[stage]] == st_pipe_phase_r[stage])));
      end
    end
  end

  for (genvar slot = 0; slot < NUM_ST; slot++) begin : g_slot
    logic [1:0] stage_hits;
    always_comb begin
      stage_hits = '0;
      for (int stage = 0; stage < 3; stage++) begin
        if (st_pipe_r[stage] && (st_pipe_slot_r[stage] == ST_W'(slot)))
          stage_hits = stage_hits + 1'b1;
      end
      if (check) begin
        a_slot_p3 : assert (!slot_valid_r[slot] || (slot_p3_r[slot] == (stage_hits == '0)));
      end
    end
  end

  for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen
    always_comb begin
      if (check) begin
        a_gen_count : assert (u_dut.gen_cnt_r[gen] == GEN_CNT_W_H'(gen_stores[gen]));
        a_gen_busy : assert (u_dut.gen_busy_r[gen] == (u_dut.gen_cnt_r[gen] != '0));
      end
    end
  end

  for (genvar warp = 0; warp < WARP_COUNT; warp++) begin : g_warp
    for (genvar ph = 0; ph < 2; ph++) begin : g_phase
      always_comb begin
        if (check) begin
          a_load_count : assert (u_dut.load_cnt_r[warp][ph] == LOAD_CNT_W'(loads_r[warp][ph]));
          a_store_count : assert (u_dut.store_cnt_r[warp][ph] == stores_before_p3[warp][ph]);
        end
      end
    end

    always_comb begin
      if (check) begin
        a_wait_phase : assert (!pend_r[warp] || (u_dut.wait_phase_r[warp] == !ref_phase_r[warp]));
        // zero flags of the waiting phase
        a_load_zero :
        assert (u_dut.load_zero_r[warp] ==
                (u_dut.load_cnt_r[warp][u_dut.wait_phase_r[warp]] == '0));
        a_store_zero :
        assert (u_dut.store_zero_r[warp] ==
                (u_dut.store_cnt_r[warp][u_dut.wait_phase_r[warp]] == '0));
        a_kind :
        assert (!pend_r[warp] || ((u_dut.acq_r[warp] == pend_acq_r[warp]) &&
                                  (u_dut.cta_r[warp] == pend_cta_r[warp]) &&
                                  (u_dut.sys_token_r[warp] == pend_token_r[warp]) &&
                                  (u_dut.gpu_acq_r[warp] == (pend_acq_r[warp] && !pend_cta_r[warp] &&
                                                             !pend_token_r[warp]))));
        a_gen_wait : assert (gen_wait_good[warp]);
        // a waiting release never waits for the current generation, so its
        // clear flag follows acknowledges alone
        a_gen_wait_cur :
        assert (!(pend_r[warp] && !pend_acq_r[warp] && !pend_cta_r[warp]) ||
                !u_dut.gen_wait_r[warp][u_dut.cur_gen_r]);
        a_gen_clear :
        assert (!(pend_r[warp] && !pend_acq_r[warp] && !pend_cta_r[warp]) ||
                (u_dut.gen_clear_r[warp] == ((u_dut.gen_wait_r[warp] & u_dut.gen_busy_r) == '0)));
        a_done_clear :
        assert (!(pend_r[warp] && !pend_acq_r[warp] && !pend_cta_r[warp] &&
                  (u_dut.fstate_r[warp][F_DONE] || u_dut.fstate_r[warp][F_SENT])) ||
                !older_unacked[warp]);
        a_cta_done_clear :
        assert (!(pend_r[warp] && !pend_acq_r[warp] && pend_cta_r[warp] &&
                  (u_dut.fstate_r[warp][F_DONE] || u_dut.fstate_r[warp][F_SENT])) ||
                !older_before_p3[warp]);
        a_loads_done :
        assert (!(pend_r[warp] && !u_dut.fstate_r[warp][F_WAIT]) ||
                (loads_r[warp][!ref_phase_r[warp]] == '0));
        a_acq_bumped :
        assert (!(pend_r[warp] && pend_acq_r[warp] && !pend_cta_r[warp] &&
                  (u_dut.fstate_r[warp][F_DONE] || u_dut.fstate_r[warp][F_SENT])) ||
                (bumped_r[warp] && (answers_due_r[warp] == '0)));
        a_states :
        assert (HAS_TOKEN || (!u_dut.fstate_r[warp][F_TOKEN] &&
                              !u_dut.fstate_r[warp][F_TOKSENT] &&
                              !u_dut.fstate_r[warp][F_TOKWAIT]));
        a_token_kind :
        assert (!(pend_r[warp] && pend_token_r[warp]) || (pend_acq_r[warp] && !pend_cta_r[warp]));
        a_no_token : assert (!pend_r[warp] || HAS_TOKEN || !u_dut.sys_token_r[warp]);
        a_token_state :
        assert (!(u_dut.fstate_r[warp][F_TOKEN] || u_dut.fstate_r[warp][F_TOKSENT] ||
                  u_dut.fstate_r[warp][F_TOKWAIT]) || (pend_r[warp] && pend_token_r[warp]));
        a_token_count :
        assert (!u_dut.fstate_r[warp][F_TOKWAIT] ||
                ((u_dut.token_cnt_r[warp] == answers_due_r[warp]) &&
                 (u_dut.tok_done_r[warp] == (answers_due_r[warp] == '0))));
        a_one_state : assert ($countones(u_dut.fstate_r[warp]) == 1);
        a_answers_idle : assert (u_dut.fstate_r[warp][F_TOKWAIT] || (answers_due_r[warp] == '0));
        a_bump_state :
        assert (!u_dut.fstate_r[warp][F_BUMP] ||
                (pend_r[warp] && pend_acq_r[warp] && !pend_cta_r[warp]));
      end
    end
  end

endmodule
