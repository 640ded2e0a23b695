// =============================================================================
// pbl_l2_maint.sv
// Maintenance and system acquire set walker
// =============================================================================

module pbl_l2_maint
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int SET_W      = $clog2(SLICE_SETS)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Token queue
    input  logic                                    i_tok_push,
    input  logic       [    SRC_W-1:0]              i_tok_src,
    input  logic       [   XTXN_W-1:0]              i_tok_txn,
    input  logic                                    i_tok_pop,
    output logic       [    SRC_W-1:0]              o_tok_src,
    output logic       [   XTXN_W-1:0]              o_tok_txn,
    output logic       [TOK_CNT_W-1:0]              o_tok_count,
    // Maintenance command
    input  logic                                    i_start,
    input  maint_cmd_t                              i_cmd,
    input  logic       [ NUM_PART-1:0][L2_WAYS-1:0] i_way_mask,
    output maint_cmd_t                              o_cmd,
    output logic                                    o_busy,
    input  logic       [ PW_DEPTH-1:0]              i_pw_valid,
    input  logic                                    i_answer_hold,
    // Issue at T0
    input  logic                                    i_issue_walk,
    input  logic                                    i_issue_queue,
    output logic                                    o_set_want,
    output logic                                    o_answer_want,
    output logic       [    SET_W-1:0]              o_set,
    output logic       [   WALK_N-1:0]              o_walk,
    output logic                                    o_turn,
    // Results from T4
    input  logic                                    i_again,
    input  logic                                    i_again_wait,
    input  logic       [    SET_W-1:0]              i_again_set,
    input  logic       [  L2_WAYS-1:0]              i_again_ways,
    input  logic       [    SET_W-1:0]              i_look_set,
    output logic                                    o_wait_valid,
    output logic       [  L2_WAYS-1:0]              o_wait_ways,
    input  logic                                    i_sweep,
    output logic                                    o_swept,
    input  logic                                    i_pass,
    input  logic       [   WALK_N-1:0]              i_pass_walk
);

  localparam int CNT_W = SET_W + 1;
  localparam int BACKOFF = 15;
  localparam int BACKOFF_W = 4;

  typedef enum logic [1:0] {
    SYS_IDLE   = 2'd0,
    SYS_WALK   = 2'd1,
    SYS_ANSWER = 2'd2
  } sys_state_e;

  typedef enum logic [1:0] {
    MNT_IDLE  = 2'd0,
    MNT_WALK  = 2'd1,
    MNT_DRAIN = 2'd2
  } mnt_state_e;

  // Set pointer shared by both walks
  logic       [       SET_W-1:0]            set_r;
  logic       [   BACKOFF_W-1:0]            backoff_r;
  logic                                     turn_r;
  logic       [      WALK_N-1:0]            active;
  logic       [      WALK_N-1:0][CNT_W-1:0] issued_r;
  logic       [      WALK_N-1:0][CNT_W-1:0] passed_r;
  logic       [      WALK_N-1:0]            finish;
  logic                                     issue_set;
  logic                                     wait_valid_r;
  logic       [       SET_W-1:0]            wait_set_r;
  logic       [     L2_WAYS-1:0]            wait_ways_r;
  logic                                     swept_valid_r;
  logic       [       SET_W-1:0]            swept_set_r;

  // System acquire tokens
  sys_state_e                               sys_state_r;
  logic       [   TOK_CNT_W-1:0]            cover_r;
  logic       [   TOK_CNT_W-1:0]            answer_issue_r;
  logic       [   TOK_CNT_W-1:0]            answer_left_r;
  logic       [SRC_W+XTXN_W-1:0]            tok_head;
  logic                                     tok_empty;
  logic                                     tok_full;

  // Maintenance command
  mnt_state_e                               mnt_state_r;
  maint_cmd_t                               cmd_r;
  logic       [    PW_DEPTH-1:0]            drain_r;

  // ---------------------------------------------------------------------------
  // Token queue
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(SRC_W + XTXN_W),
      .DEPTH(TOK_DEPTH)
  ) u_tokq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_tok_push),
      .i_data ({i_tok_src, i_tok_txn}),
      .i_pop  (i_tok_pop),
      .o_data (tok_head),
      .o_empty(tok_empty),
      .o_full (tok_full),
      .o_count(o_tok_count)
  );

  assign o_tok_src = tok_head[XTXN_W+:SRC_W];
  assign o_tok_txn = tok_head[XTXN_W-1:0];

  // ---------------------------------------------------------------------------
  // Set walk
  // ---------------------------------------------------------------------------
  // A walk joins the pointer where it stands and ends after SLICE_SETS sets
  // have passed T4 for it. A pass that must run again restarts the pointer at
  // its own set; every later walk operation is squashed, so the passes of a
  // walk are consecutive sets and the issue count restarts from the passes.
  assign active[WALK_SYS] = (sys_state_r == SYS_WALK);
  assign active[WALK_MAINT] = (mnt_state_r == MNT_WALK);

  always_comb begin
    for (int walk = 0; walk < WALK_N; walk++) begin
      o_walk[walk] = active[walk] && (issued_r[walk] != CNT_W'(SLICE_SETS));
      finish[walk] = active[walk] && i_pass && i_pass_walk[walk] &&
          (passed_r[walk] == CNT_W'(SLICE_SETS - 1));
    end
  end

  assign o_set_want    = (o_walk != '0) && (backoff_r == '0) && !i_again;
  assign o_answer_want = (sys_state_r == SYS_ANSWER) && (answer_issue_r != '0) && !i_answer_hold;
  assign o_set         = set_r;
  assign o_turn        = turn_r;
  assign issue_set     = i_issue_walk && !o_answer_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r     <= '0;
      backoff_r <= '0;
      turn_r    <= 1'b0;
      issued_r  <= '0;
      passed_r  <= '0;
    end else begin
      if (i_issue_walk || i_issue_queue) turn_r <= i_issue_queue;

      if (i_again) begin
        set_r     <= i_again_set;
        issued_r  <= passed_r;
        backoff_r <= i_again_wait ? BACKOFF_W'(BACKOFF) : '0;
      end else begin
        if (backoff_r != '0) backoff_r <= backoff_r - 1'b1;
        if (issue_set) begin
          set_r <= set_r + 1'b1;
          for (int walk = 0; walk < WALK_N; walk++) begin
            if (o_walk[walk]) issued_r[walk] <= issued_r[walk] + 1'b1;
          end
        end
      end

      for (int walk = 0; walk < WALK_N; walk++) begin
        if (i_pass && i_pass_walk[walk]) passed_r[walk] <= passed_r[walk] + 1'b1;
      end

      // A walk starting now counts from zero
      if ((sys_state_r == SYS_IDLE) && !tok_empty) begin
        issued_r[WALK_SYS] <= '0;
        passed_r[WALK_SYS] <= '0;
      end
      if ((mnt_state_r == MNT_IDLE) && i_start) begin
        issued_r[WALK_MAINT] <= '0;
        passed_r[WALK_MAINT] <= '0;
      end
    end
  end

  // A set held by pending ways waits only for the ways pending at its first
  // visit, so fills allocated while the walk waits cannot hold it forever
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= 1'b0;
    end else if (i_again && i_again_wait && (i_again_ways != '0)) begin
      wait_valid_r <= 1'b1;
    end else if (i_pass || (i_again && (i_again_set != wait_set_r))) begin
      wait_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_again && i_again_wait && (i_again_ways != '0)) begin
      wait_set_r  <= i_again_set;
      wait_ways_r <= i_again_ways;
    end
  end

  assign o_wait_valid = wait_valid_r && (i_look_set == wait_set_r);
  assign o_wait_ways  = wait_ways_r;

  // A system acquire walk clears the pending host-coherent lines of a set at
  // its first visit only. A set is visited again only through a restart,
  // which squashes every later pass, so the last swept set is enough.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_valid_r <= 1'b0;
    end else if ((sys_state_r == SYS_IDLE) && !tok_empty) begin
      swept_valid_r <= 1'b0;
    end else if (i_sweep) begin
      swept_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sweep) swept_set_r <= i_again_set;
  end

  assign o_swept = swept_valid_r && (i_look_set == swept_set_r);

  // ---------------------------------------------------------------------------
  // System acquire
  // ---------------------------------------------------------------------------
  // Tokens queued before a walk starts are answered when it ends; later ones
  // wait for the next walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_state_r    <= SYS_IDLE;
      cover_r        <= '0;
      answer_issue_r <= '0;
      answer_left_r  <= '0;
    end else begin
      case (sys_state_r)
        SYS_IDLE: begin
          if (!tok_empty) begin
            sys_state_r <= SYS_WALK;
            cover_r     <= o_tok_count;
          end
        end
        SYS_WALK: begin
          if (finish[WALK_SYS]) begin
            sys_state_r    <= SYS_ANSWER;
            answer_issue_r <= cover_r;
            answer_left_r  <= cover_r;
          end
        end
        default: begin
          if (i_issue_walk && o_answer_want) answer_issue_r <= answer_issue_r - 1'b1;
          if (i_tok_pop) begin
            answer_left_r <= answer_left_r - 1'b1;
            if (answer_left_r == TOK_CNT_W'(1)) sys_state_r <= SYS_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance command
  // ---------------------------------------------------------------------------
  // A partition selection becomes the way mask it had at the start. After the
  // walk, the engine waits for every pending write that existed when the walk
  // ended; an entry counts as ended once its valid bit has dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_state_r <= MNT_IDLE;
      drain_r     <= '0;
    end else begin
      case (mnt_state_r)
        MNT_IDLE: begin
          if (i_start) mnt_state_r <= MNT_WALK;
        end
        MNT_WALK: begin
          if (finish[WALK_MAINT]) begin
            mnt_state_r <= MNT_DRAIN;
            drain_r     <= i_pw_valid;
          end
        end
        default: begin
          drain_r <= drain_r & i_pw_valid;
          if ((drain_r & i_pw_valid) == '0) mnt_state_r <= MNT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((mnt_state_r == MNT_IDLE) && i_start) begin
      cmd_r <= i_cmd;
      if (i_cmd.sel == MSEL_PART) begin
        cmd_r.sel  <= MSEL_WAYS;
        cmd_r.ways <= i_way_mask[i_cmd.part];
      end
    end
  end

  assign o_cmd  = cmd_r;
  assign o_busy = (mnt_state_r != MNT_IDLE);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tok_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_push |-> !tok_full);
  a_tok_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_pop |-> !tok_empty);
  a_pop_only_answering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_pop |-> (sys_state_r == SYS_ANSWER));
  a_start_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (mnt_state_r == MNT_IDLE));
  a_pass_or_again :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pass && i_again));
  a_sweep_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> active[WALK_SYS]);
  for (genvar walk = 0; walk < WALK_N; walk++) begin : g_walk_check
    a_pass_in_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pass && i_pass_walk[walk]) |-> active[walk]);
    a_pass_not_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[walk] <= issued_r[walk]);
  end
`endif

endmodule
