// =============================================================================
// pbl_reconfig.sv
// Commit sequencer and maintenance command arbiter
// =============================================================================

module pbl_reconfig
  import pbl_pkg::*;
  import pbl_reconfig_pkg::*;
#(
    parameter variant_e VARIANT   = VARIANT_D,
    parameter int       NUM_SM    = 16,
    parameter int       NUM_SLICE = 16
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Requests from the register block
    input  logic                                        i_commit_req,
    input  shadow_t                                     i_shadow,
    input  logic                                        i_maint_req,
    input  sw_maint_t                                   i_maint,
    // Live configuration and status
    output cfg_t                                        o_cfg,
    output logic                                        o_busy,
    output logic                                        o_commit_busy,
    output step_e                                       o_step,
    output rc_err_e                                     o_err,
    output logic                                        o_commit_done,
    output logic                                        o_maint_done,
    output logic                                        o_reject,
    // Crossbar hold and drain
    output logic       [NUM_BUCKET-1:0]                 o_hold_mask,
    output logic                                        o_drain_req,
    output logic       [   SLICE_W-1:0]                 o_drain_slice,
    input  logic                                        i_drain_sent,
    output logic                                        o_release,
    input  logic                                        i_hold_empty,
    // Slices
    output logic       [ NUM_SLICE-1:0]                 o_maint_start,
    output maint_cmd_t                                  o_maint_cmd,
    input  logic       [ NUM_SLICE-1:0]                 i_maint_busy,
    output logic       [   L2_WAYS-1:0]                 o_frozen_ways,
    input  logic       [ NUM_SLICE-1:0][NUM_BUCKET-1:0] i_bucket_busy,
    input  logic       [ NUM_SLICE-1:0]                 i_drain_seen,
    // L1 quiesce
    output logic       [    NUM_SM-1:0]                 o_quiesce_req,
    input  logic       [    NUM_SM-1:0]                 i_quiesced,
    // Host port hold, variant D
    output logic                                        o_host_hold,
    input  logic                                        i_host_idle
);

  localparam bit HOST_PORT = (VARIANT == VARIANT_D);
  localparam int NUM_SRC = NUM_SM + (HOST_PORT ? 1 : 0);
  localparam int SEEN_W = $clog2(NUM_SRC + 1);
  // Operations that picked a victim before the freeze act within the tag
  // pipeline depth, so the walk starts after they have written their lines
  localparam int FREEZE_SETTLE = 4;
  localparam int SETTLE_W = 3;
  // The L1 keeps i_quiesce_req for this many cycles after the new carveout
  localparam int SM_HOLD = 2;

  typedef enum logic [3:0] {
    S_IDLE        = 4'd0,
    S_START       = 4'd1,
    S_QUIESCE     = 4'd2,
    S_WAY_FREEZE  = 4'd3,
    S_WAY_MAINT   = 4'd4,
    S_WAY_INSTALL = 4'd5,
    S_BKT_DRAIN   = 4'd6,
    S_BKT_SEEN    = 4'd7,
    S_BKT_MAINT   = 4'd8,
    S_BKT_IDLE    = 4'd9,
    S_BKT_EMPTY   = 4'd10,
    S_SM_QUIESCE  = 4'd11,
    S_SM_HOLD     = 4'd12,
    S_SM_RELEASE  = 4'd13,
    S_MAINT_START = 4'd14,
    S_MAINT_RUN   = 4'd15
  } state_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e                                  state_r;
  state_e                                  state_nxt;
  cfg_t                                    cfg_r;
  rc_err_e                                 err_r;

  logic       [   L2_WAYS-1:0]             move_ways_r;
  logic       [NUM_BUCKET-1:0]             move_buckets_r;
  logic       [ NUM_SLICE-1:0]             old_slices_r;
  logic       [    NUM_SM-1:0]             sm_move_r;
  logic       [    NUM_SM-1:0]             sm_carve_r;

  logic       [   L2_WAYS-1:0]             frozen_r;
  logic       [  SETTLE_W-1:0]             settle_r;
  logic       [NUM_BUCKET-1:0]             hold_mask_r;
  logic       [ NUM_SLICE-1:0]             drain_todo_r;
  logic                                    drain_pending_r;
  logic                                    drain_req_r;
  logic       [   SLICE_W-1:0]             drain_slice_r;
  logic                                    release_r;
  logic       [ NUM_SLICE-1:0][SEEN_W-1:0] seen_cnt_r;
  logic       [ NUM_SLICE-1:0]             drain_seen_r;
  logic       [ NUM_SLICE-1:0]             bucket_busy_r;
  logic       [ NUM_SLICE-1:0]             maint_start_r;
  maint_cmd_t                              maint_cmd_r;
  logic       [    NUM_SM-1:0]             quiesce_r;
  logic       [    NUM_SM-1:0]             released_r;
  logic                                    host_hold_r;

  // ---------------------------------------------------------------------------
  // Check stage
  // ---------------------------------------------------------------------------
  rc_err_e                                 check_code;
  logic       [   L2_WAYS-1:0]             check_ways;
  logic       [NUM_BUCKET-1:0]             check_buckets;
  logic       [ NUM_SLICE-1:0]             check_old_slices;
  logic       [    NUM_SM-1:0]             check_sm_move;
  logic       [    NUM_SM-1:0]             check_sm_carve;
  logic                                    check_host_move;

  pbl_reconfig_check #(
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE),
      .HOST_PORT(HOST_PORT)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_shadow      (i_shadow),
      .i_live        (cfg_r),
      .o_code        (check_code),
      .o_move_ways   (check_ways),
      .o_move_buckets(check_buckets),
      .o_old_slices  (check_old_slices),
      .o_sm_move     (check_sm_move),
      .o_sm_carve    (check_sm_carve),
      .o_host_move   (check_host_move)
  );

  // ---------------------------------------------------------------------------
  // Slice status, registered at the boundary
  // ---------------------------------------------------------------------------
  logic [NUM_SLICE-1:0] bucket_busy_any;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      bucket_busy_any[slice] = ((i_bucket_busy[slice] & move_buckets_r) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_seen_r  <= '0;
      bucket_busy_r <= '0;
    end else begin
      drain_seen_r  <= i_drain_seen;
      bucket_busy_r <= bucket_busy_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Conditions
  // ---------------------------------------------------------------------------
  logic                 request;
  logic                 check_ok;
  logic                 maint_sel_ok;
  logic                 maint_done;
  logic                 quiesce_done;
  logic                 host_done;
  logic                 start_done;
  logic                 release_done;
  logic [NUM_SLICE-1:0] seen_all;
  logic                 drained;
  logic                 old_idle;
  logic [NUM_SLICE-1:0] drain_pick;
  logic [  SLICE_W-1:0] drain_pick_idx;

  assign request      = i_commit_req || i_maint_req;
  // The check stage samples the shadow set in every cycle. A shadow write ends
  // at least one cycle (the setup phase) before the COMMIT access, so the
  // result registered in that cycle covers the set being committed.
  assign check_ok     = (check_code == RC_OK);
  assign maint_sel_ok = (32'(i_maint.sel) <= SW_SEL_MAX);
  assign maint_done   = (maint_start_r == '0) && (i_maint_busy == '0);
  assign quiesce_done = ((quiesce_r & ~i_quiesced) == '0);
  assign host_done    = !host_hold_r || i_host_idle;
  assign start_done   = quiesce_done && host_done;
  assign release_done = ((released_r & i_quiesced) == '0);
  assign old_idle     = ((old_slices_r & bucket_busy_r) == '0);

  always_comb begin
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      seen_all[slice] = (seen_cnt_r[slice] == SEEN_W'(NUM_SRC));
    end
    drained = ((old_slices_r & ~seen_all) == '0) && !drain_pending_r && (drain_todo_r == '0);
  end

  // Lowest slice still to drain
  assign drain_pick = drain_todo_r & (~drain_todo_r + 1'b1);
  always_comb begin
    drain_pick_idx = '0;
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      if (drain_pick[slice]) drain_pick_idx = SLICE_W'(slice);
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (i_commit_req) begin
          if (check_ok) state_nxt = S_START;
        end else if (i_maint_req && maint_sel_ok) begin
          state_nxt = S_MAINT_START;
        end
      end
      S_START: state_nxt = S_QUIESCE;
      S_QUIESCE: begin
        if (start_done) state_nxt = S_WAY_FREEZE;
      end
      S_WAY_FREEZE: begin
        if (move_ways_r == '0) state_nxt = S_WAY_INSTALL;
        else if (settle_r == '0 && i_maint_busy == '0) state_nxt = S_WAY_MAINT;
      end
      S_WAY_MAINT: begin
        if (maint_done) state_nxt = S_WAY_INSTALL;
      end
      S_WAY_INSTALL: state_nxt = S_BKT_DRAIN;
      S_BKT_DRAIN: begin
        if (drained && old_idle) begin
          if (old_slices_r == '0) state_nxt = S_BKT_IDLE;
          else if ((old_slices_r & i_maint_busy) == '0) state_nxt = S_BKT_MAINT;
        end
      end
      S_BKT_MAINT: begin
        if (maint_done) state_nxt = S_BKT_IDLE;
      end
      S_BKT_IDLE: begin
        if (old_idle) state_nxt = S_BKT_EMPTY;
      end
      S_BKT_EMPTY: begin
        if (!release_r && i_hold_empty) state_nxt = S_SM_QUIESCE;
      end
      S_SM_QUIESCE: begin
        if (quiesce_done) state_nxt = S_SM_HOLD;
      end
      S_SM_HOLD: begin
        if (settle_r == '0) state_nxt = S_SM_RELEASE;
      end
      S_SM_RELEASE: begin
        if (release_done) state_nxt = S_IDLE;
      end
      S_MAINT_START: begin
        if (i_maint_busy == '0) state_nxt = S_MAINT_RUN;
      end
      S_MAINT_RUN: begin
        if (maint_done) state_nxt = S_IDLE;
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome and events
  // ---------------------------------------------------------------------------
  // The pulses come with the state change, so the interrupt status, ERROR
  // and BUSY move in the same cycle
  logic    commit_done;
  logic    maint_end;
  logic    reject;
  rc_err_e err_nxt;

  assign commit_done = (state_r == S_SM_RELEASE) && release_done;
  assign maint_end   = (state_r == S_MAINT_RUN) && maint_done;

  always_comb begin
    err_nxt = err_r;
    reject  = 1'b0;
    if (state_r == S_IDLE && i_commit_req) begin
      err_nxt = check_code;
      reject  = !check_ok;
    end else if (state_r == S_IDLE && i_maint_req) begin
      err_nxt = maint_sel_ok ? RC_OK : RC_MAINT_SEL;
      reject  = !maint_sel_ok;
    end else if (request) begin
      err_nxt = i_commit_req ? RC_COMMIT_BUSY : RC_MAINT_BUSY;
      reject  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= RC_OK;
    end else begin
      err_r <= err_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Moving sets, latched when the commit is accepted
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_ways_r    <= '0;
      move_buckets_r <= '0;
      old_slices_r   <= '0;
      sm_move_r      <= '0;
      sm_carve_r     <= '0;
    end else if (state_r == S_START) begin
      move_ways_r    <= check_ways;
      move_buckets_r <= check_buckets;
      old_slices_r   <= check_old_slices;
      sm_move_r      <= check_sm_move;
      sm_carve_r     <= check_sm_carve;
    end
  end

  // ---------------------------------------------------------------------------
  // Live configuration
  // ---------------------------------------------------------------------------
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.way_mask[0] = '1;
    cfg.quota[0]    = QUOTA_W'(L2_MSHRS);
    for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
      cfg.bucket_slice[bucket] = SLICE_W'(bucket % NUM_SLICE);
    end
    return cfg;
  endfunction

  logic host_apply;
  logic ways_apply;
  logic table_apply;
  logic sm_apply;

  // The host partition changes only while the host port is idle, so no host
  // request is left in a partition that loses its ways
  assign host_apply  = (state_r == S_QUIESCE) && start_done;
  assign ways_apply  = (state_r == S_WAY_INSTALL);
  assign table_apply = (state_r == S_BKT_IDLE) && old_idle;
  assign sm_apply    = (state_r == S_SM_QUIESCE) && quiesce_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= cfg_reset();
    end else begin
      if (host_apply) cfg_r.host_part <= i_shadow.host_part;
      if (ways_apply) begin
        cfg_r.way_mask <= i_shadow.way_mask;
        cfg_r.quota    <= i_shadow.quota;
      end
      if (table_apply) cfg_r.bucket_slice <= i_shadow.bucket_slice;
      if (sm_apply) begin
        for (int sm = 0; sm < NUM_SM; sm++) begin
          cfg_r.sm_part[sm]  <= i_shadow.sm_part[sm];
          cfg_r.carveout[sm] <= CARVE_W'(i_shadow.carveout[sm]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ways: freeze, settle, clean-invalidate
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r <= '0;
      settle_r <= '0;
    end else begin
      if (state_r == S_QUIESCE && start_done) begin
        frozen_r <= move_ways_r;
        settle_r <= SETTLE_W'(FREEZE_SETTLE);
      end else if (ways_apply) begin
        frozen_r <= '0;
      end else if (sm_apply) begin
        settle_r <= SETTLE_W'(SM_HOLD - 1);
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buckets: hold, drain, release
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_mask_r     <= '0;
      drain_todo_r    <= '0;
      drain_pending_r <= 1'b0;
      drain_req_r     <= 1'b0;
      drain_slice_r   <= '0;
      release_r       <= 1'b0;
    end else begin
      drain_req_r <= 1'b0;
      release_r   <= 1'b0;
      if (ways_apply) begin
        hold_mask_r  <= move_buckets_r;
        drain_todo_r <= old_slices_r;
      end else if (state_r == S_BKT_DRAIN && !drain_pending_r && drain_todo_r != '0) begin
        drain_req_r     <= 1'b1;
        drain_slice_r   <= drain_pick_idx;
        drain_pending_r <= 1'b1;
        drain_todo_r    <= drain_todo_r & ~drain_pick;
      end else if (drain_pending_r && i_drain_sent) begin
        drain_pending_r <= 1'b0;
      end
      if (table_apply) begin
        hold_mask_r <= '0;
        release_r   <= (move_buckets_r != '0);
      end
    end
  end

  // One count per source's drain token at each slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_cnt_r <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        if (state_r == S_START) begin
          seen_cnt_r[slice] <= '0;
        end else if (drain_seen_r[slice]) begin
          seen_cnt_r[slice] <= seen_cnt_r[slice] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance starts
  // ---------------------------------------------------------------------------
  maint_cmd_t sw_cmd;
  maint_cmd_t ways_cmd;
  maint_cmd_t bucket_cmd;

  always_comb begin
    sw_cmd             = '0;
    sw_cmd.sel         = maint_sel_e'(i_maint.sel);
    sw_cmd.act         = i_maint.act;
    sw_cmd.part        = i_maint.part;
    sw_cmd.line_lo     = i_maint.line_lo;
    sw_cmd.line_hi     = i_maint.line_hi;

    ways_cmd           = '0;
    ways_cmd.sel       = MSEL_WAYS;
    ways_cmd.act       = MACT_CLEAN_INV;
    ways_cmd.ways      = move_ways_r;

    bucket_cmd         = '0;
    bucket_cmd.sel     = MSEL_BUCKET;
    bucket_cmd.act     = MACT_CLEAN_INV;
    bucket_cmd.buckets = move_buckets_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_start_r <= '0;
      maint_cmd_r   <= '0;
    end else begin
      maint_start_r <= '0;
      if (state_r == S_IDLE && !i_commit_req && i_maint_req && maint_sel_ok) begin
        maint_cmd_r <= sw_cmd;
      end else if (state_r == S_MAINT_START && state_nxt == S_MAINT_RUN) begin
        maint_start_r <= '1;
      end else if (state_r == S_WAY_FREEZE && state_nxt == S_WAY_MAINT) begin
        maint_start_r <= '1;
        maint_cmd_r   <= ways_cmd;
      end else if (state_r == S_BKT_DRAIN && state_nxt == S_BKT_MAINT) begin
        maint_start_r <= old_slices_r;
        maint_cmd_r   <= bucket_cmd;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SM quiesce
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_r  <= '0;
      released_r <= '0;
    end else begin
      if (state_r == S_START) begin
        quiesce_r <= check_sm_move;
      end else if (state_r == S_BKT_EMPTY && state_nxt == S_SM_QUIESCE) begin
        quiesce_r <= quiesce_r | sm_carve_r;
      end else if (state_r == S_SM_HOLD && settle_r == '0) begin
        quiesce_r  <= '0;
        released_r <= quiesce_r;
      end
      if (state_r == S_SM_RELEASE && release_done) released_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Host port hold, from the start of the commit to its end
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_hold_r <= 1'b0;
    end else if (state_r == S_START) begin
      host_hold_r <= check_host_move;
    end else if (commit_done) begin
      host_hold_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    case (state_r)
      S_START, S_QUIESCE:                       o_step = STEP_QUIESCE;
      S_WAY_FREEZE, S_WAY_MAINT, S_WAY_INSTALL: o_step = STEP_WAYS;
      S_BKT_DRAIN:                              o_step = STEP_DRAIN;
      S_BKT_MAINT, S_BKT_IDLE:                  o_step = STEP_BUCKET_CLEAN;
      S_BKT_EMPTY:                              o_step = STEP_RELEASE;
      S_SM_QUIESCE, S_SM_HOLD, S_SM_RELEASE:    o_step = STEP_SMS;
      S_MAINT_START, S_MAINT_RUN:               o_step = STEP_MAINT;
      default:                                  o_step = STEP_IDLE;
    endcase
  end

  assign o_cfg = cfg_r;
  assign o_busy = (state_r != S_IDLE);
  assign o_commit_busy = (state_r != S_IDLE) && (state_r != S_MAINT_START) &&
      (state_r != S_MAINT_RUN);
  assign o_err = err_r;
  assign o_commit_done = commit_done;
  assign o_maint_done = maint_end;
  assign o_reject = reject;
  assign o_hold_mask = hold_mask_r;
  assign o_drain_req = drain_req_r;
  assign o_drain_slice = drain_slice_r;
  assign o_release = release_r;
  assign o_maint_start = maint_start_r;
  assign o_maint_cmd = maint_cmd_r;
  assign o_frozen_ways = frozen_r;
  assign o_quiesce_req = quiesce_r;
  assign o_host_hold = host_hold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // Requests are at least two cycles apart on APB
  a_no_request_in_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == S_START) |-> !request);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit_req && i_maint_req));

  // Slice maintenance handshake
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_slice_assert
    a_start_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        maint_start_r[slice] |-> !i_maint_busy[slice]);
    a_seen_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_cnt_r[slice] <= SEEN_W'(NUM_SRC));
  end
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_maint_busy != '0) |-> $stable(
      maint_cmd_r
  ));

  // Crossbar hold and drain
  a_one_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) drain_req_r |-> !$past(
      drain_pending_r
  ));
  a_hold_before_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_req_r |-> ((hold_mask_r & move_buckets_r) == move_buckets_r) && (hold_mask_r != '0));
  a_release_no_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_r |-> !drain_pending_r && (drain_todo_r == '0));
  a_drain_slice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_req_r |-> (32'(drain_slice_r) < NUM_SLICE));

  // The table changes only for held buckets
  for (genvar bucket = 0; bucket < NUM_BUCKET; bucket++) begin : g_bucket_assert
    a_flip_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (cfg_r.bucket_slice[bucket] != $past(
        cfg_r.bucket_slice[bucket]
    )) |-> $past(
        hold_mask_r[bucket]
    ) && release_r);
  end

  // Masks change only while the moving SMs and a held host port are idle and
  // the ways are clean
  a_ways_after_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ways_apply |-> ((sm_move_r & ~i_quiesced) == '0) && host_done && (i_maint_busy == '0));

  // The host is held only by a commit, and its partition changes only while
  // it is idle
  if (HOST_PORT) begin : g_host_assert
    a_host_hold_in_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        host_hold_r |-> o_commit_busy && (state_r != S_START));
    a_host_part_while_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (cfg_r.host_part != $past(
        cfg_r.host_part
    )) |-> $past(
        host_hold_r && i_host_idle
    ));
  end else begin : g_no_host_assert
    a_no_host_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !host_hold_r);
  end
  a_frozen_during_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_WAY_MAINT) |-> (frozen_r == move_ways_r));

  // An SM changes partition or carveout only while quiesced
  for (genvar sm = 0; sm < NUM_SM; sm++) begin : g_sm_assert
    a_map_while_quiesced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sm_apply && (sm_move_r[sm] || sm_carve_r[sm]) |-> i_quiesced[sm] && quiesce_r[sm]);
    a_hold_after_apply :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) $past(
        sm_apply
    ) && quiesce_r[sm] |=> quiesce_r[sm]);
  end
`endif

endmodule
