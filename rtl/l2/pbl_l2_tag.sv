// =============================================================================
// pbl_l2_tag.sv
// Slice tag pipeline, stages T0 to T4
// =============================================================================

module pbl_l2_tag
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int SLICE_SETS = 256,
    parameter int SLICE_ID   = 0
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // Input queues
    input  logic       [          NUM_PART-1:0]                  i_head_valid,
    input  xreq_hdr_t  [          NUM_PART-1:0]                  i_head_hdr,
    input  logic       [          NUM_PART-1:0]                  i_head_clear,
    input  logic       [          SECTOR_W-1:0]                  i_issue_data,
    output logic                                                 o_issue_valid,
    output logic       [            PART_W-1:0]                  o_issue_part,
    output logic                                                 o_other_valid,
    output logic       [$clog2(SLICE_SETS)-1:0]                  o_other_set,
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

  localparam int SET_W = $clog2(SLICE_SETS);

  // Address helpers take whole line addresses and use only some bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return SET_W'(line);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [TAG_W-1:0] tag,
                                                     input logic [SET_W-1:0] set);
    logic [TAG_W+SET_W-1:0] full;
    full = {tag, set};
    return full[LINE_ADDR_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [TAG_W-1:0] tag_of(input logic [LINE_ADDR_W-1:0] line);
    return TAG_W'(line >> SET_W);
  endfunction

  function automatic logic [L2_ROW_W-1:0] row_of(input logic [SET_W-1:0] set,
                                                 input logic [L2_WAY_W-1:0] way);
    logic [L2_ROW_W-1:0] row;
    row                  = '0;
    row[L2_WAY_W+:SET_W] = set;
    row[L2_WAY_W-1:0]    = way;
    return row;
  endfunction

  // Tokens pass through without touching a set
  function automatic logic uses_set(input op_src_e src, input xreq_kind_e kind);
    return !((kind == XREQ_TOKEN) && ((src == OPSRC_QUEUE) || (src == OPSRC_WALK)));
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                     t1_valid_r;
  op_t                      t1_op_r;
  logic     [ SECTOR_W-1:0] t1_data_r;

  logic                     t2_valid_r;
  op_t                      t2_op_r;
  logic     [ SECTOR_W-1:0] t2_data_r;
  logic     [ L2_MSHRS-1:0] t2_match_r;
  logic     [  L2_WAYS-1:0] t2_owned_r;

  logic                     t3_valid_r;
  op_t                      t3_op_r;
  logic     [ SECTOR_W-1:0] t3_data_r;
  logic     [ L2_MSHRS-1:0] t3_match_r;
  tag_row_t                 t3_row_r;
  logic                     t3_corr_r;
  logic     [  L2_WAYS-1:0] t3_uncorr_r;
  logic     [   SYND_W-1:0] t3_synd_r;
  logic     [    TAG_W-1:0] t3_bad_tag_r;
  logic     [  L2_WAYS-1:0] t3_hit_r;
  logic                     t3_victim_valid_r;
  logic     [ L2_WAY_W-1:0] t3_victim_r;
  logic     [    LRU_W-1:0] t3_lru_r;
  logic     [  L2_WAYS-1:0] t3_msel_r;

  logic                     t4_valid_r;
  // The MSHR fields are consumed by the decision in T3
  // verilator lint_off UNUSEDSIGNAL
  op_t                      t4_op_r;
  // verilator lint_on UNUSEDSIGNAL
  logic     [ SECTOR_W-1:0] t4_data_r;
  t4_act_t                  t4_act_r;
  tag_row_t                 t4_row_r;
  logic     [    LRU_W-1:0] t4_lru_r;
  logic     [   SYND_W-1:0] t4_synd_r;
  logic     [    TAG_W-1:0] t4_bad_tag_r;

  logic                     r1_valid_r;
  logic     [    SET_W-1:0] r1_set_r;
  tag_row_t                 r1_row_r;

  // Set walker for maintenance and system acquire
  logic                     walk_ready;
  logic                     walk_set_want;
  logic                     walk_answer_want;
  logic     [    SET_W-1:0] walk_set;
  logic     [   WALK_N-1:0] walk_tags;
  logic                     walk_turn;
  logic                     tok_push;
  logic                     tok_pop;
  logic     [    SRC_W-1:0] tok_dst;
  logic     [   XTXN_W-1:0] tok_txn;
  logic     [TOK_CNT_W-1:0] tok_count;
  logic                     t4_walk_pass;
  maint_cmd_t               maint_cmd;
  logic                     walk_wait_valid;
  logic     [  L2_WAYS-1:0] walk_wait_ways;

  // ---------------------------------------------------------------------------
  // Init walk
  // ---------------------------------------------------------------------------
  logic                     init_busy_r;
  logic     [    SET_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_set_r  <= '0;
    end else if (init_busy_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == SET_W'(SLICE_SETS - 1)) init_busy_r <= 1'b0;
    end
  end

  assign o_init_done = !init_busy_r;

  // ---------------------------------------------------------------------------
  // Squash from T4
  // ---------------------------------------------------------------------------
  logic              squash;
  logic [PART_W-1:0] squash_part;
  logic              walk_squash;
  logic              replay_squash;

  assign squash = t4_valid_r && (t4_op_r.src == OPSRC_QUEUE) &&
      ((t4_act_r.qact == QACT_REWIND) || (t4_act_r.qact == QACT_PARK));
  assign squash_part = t4_op_r.hdr.part;

  // A walk pass that must run again restarts the walk at its own set. Token
  // answers from the walker are not squashed.
  assign walk_squash = t4_valid_r && t4_act_r.walk_again;

  // A replayed target that cannot act stops its MSHR's stream, and the later
  // targets of that MSHR already issued are squashed
  assign replay_squash = t4_valid_r && (t4_op_r.src == OPSRC_REPLAY) && t4_act_r.mcmd_valid &&
      ((t4_act_r.mcmd.kind == MCMD_AGAIN) || (t4_act_r.mcmd.kind == MCMD_REARM));

  // Only the source, partition, kind and MSHR of an operation decide
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic squashed(input logic valid, input op_t op);
    return valid && ((squash && (op.src == OPSRC_QUEUE) && (op.hdr.part == squash_part)) ||
                     (walk_squash && (op.src == OPSRC_WALK) && (op.hdr.kind != XREQ_TOKEN)) ||
                     (replay_squash && (op.src == OPSRC_REPLAY) && (op.mshr == t4_op_r.mshr)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Park state per partition
  // ---------------------------------------------------------------------------
  logic [NUM_PART-1:0] paused;

  pbl_l2_tag_park u_park (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_park_valid  (t4_valid_r && (t4_op_r.src == OPSRC_QUEUE) && (t4_act_r.qact == QACT_PARK)),
      .i_park_part   (t4_op_r.hdr.part),
      .i_park_reason (t4_act_r.park),
      .i_part_cnt    (i_part_cnt),
      .i_quota       (i_quota),
      .i_free_cnt    (i_free_cnt),
      .i_tgt_free_cnt(i_tgt_free_cnt),
      .i_wb_free_cnt (i_wb_free_cnt),
      .i_freed       (i_freed),
      .i_pw_release  (i_pw_release),
      .i_way_mask    (i_way_mask),
      .i_frozen_ways (i_frozen_ways),
      .o_paused      (paused)
  );

  assign o_paused = paused;

  // ---------------------------------------------------------------------------
  // T0 select
  // ---------------------------------------------------------------------------
  logic                can_issue;
  logic                issue_walk;
  logic                stage_set_ok;
  logic [NUM_PART-1:0] eligible;
  logic [  PART_W-1:0] part_idx;
  logic                part_any;
  logic                issue_mshr;
  logic                issue_queue;
  op_t                 t0_op;

  function automatic logic set_clear(input logic [LINE_ADDR_W-1:0] line, input logic token);
    return token || !t1_valid_r || !uses_set(t1_op_r.src, t1_op_r.hdr.kind) ||
        (set_of(line) != set_of(t1_op_r.hdr.line));
  endfunction

  // A replay may follow a load replay of its own MSHR directly. That load
  // changes only the valid bits, pend and LRU of the pinned way, and the
  // replay behind it computes the same valid bits and LRU touch, so the
  // stale row it reads loses nothing. A load that stops its stream squashes
  // the replay behind it.
  logic replay_follow;

  assign replay_follow = t1_valid_r && (t1_op_r.src == OPSRC_REPLAY) &&
      (t1_op_r.hdr.kind == XREQ_LOAD) && (t1_op_r.mshr == i_stage_op.mshr);

  assign can_issue = !init_busy_r && (i_bank_afull == '0) && !i_drsp_afull;
  assign stage_set_ok = set_clear(i_stage_op.hdr.line, 1'b0) || replay_follow;

  // The queues check their heads against the operation issued last cycle
  // themselves and hand over the result in a flop (i_head_clear), which
  // keeps the set compare off the path from the heads to the issue outputs
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      eligible[p] = i_head_valid[p] && i_head_clear[p] && !paused[p] &&
          !(squash && (squash_part == PART_W'(p)));
    end
  end

  pbl_rr_arb #(
      .N(NUM_PART)
  ) u_part_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (issue_queue),
      .o_grant    (),
      .o_grant_idx(part_idx),
      .o_valid    (part_any)
  );

  // Walk and queues take turns when both are ready
  assign issue_mshr     = can_issue && i_stage_valid && stage_set_ok &&
      !squashed(i_stage_valid, i_stage_op);
  assign issue_walk     = can_issue && !issue_mshr && walk_ready && (!part_any || walk_turn);
  assign issue_queue    = can_issue && !issue_mshr && !issue_walk && part_any;
  assign o_stage_accept = issue_mshr;
  assign o_issue_valid  = issue_queue;
  assign o_issue_part   = part_idx;

  // Replays and walk passes issued now, for the queues' same-set check
  assign o_other_valid  = issue_mshr || (issue_walk && !walk_answer_want);
  assign o_other_set    = issue_mshr ? set_of(i_stage_op.hdr.line) : walk_set;

  always_comb begin
    t0_op     = '0;
    t0_op.src = OPSRC_QUEUE;
    t0_op.hdr = i_head_hdr[part_idx];
    if (issue_mshr) begin
      t0_op = i_stage_op;
    end else if (issue_walk) begin
      t0_op           = '0;
      t0_op.src       = OPSRC_WALK;
      t0_op.hdr.line  = LINE_ADDR_W'(walk_set);
      t0_op.hdr.kind  = walk_answer_want ? XREQ_TOKEN : XREQ_LOAD;
      t0_op.hdr.token = TOKEN_SYS_ACQ;
      t0_op.walk      = walk_answer_want ? '0 : walk_tags;
    end
  end

  // ---------------------------------------------------------------------------
  // Set walker
  // ---------------------------------------------------------------------------
  // SYS_ACQ tokens (variant I) are queued at T4; a walk then drops the
  // host-coherent lines and the tokens queued before it are answered after
  // it. A maintenance command walks the same sets, sharing each operation.
  assign walk_ready = !walk_squash && ((walk_set_want && set_clear(
      LINE_ADDR_W'(walk_set), 1'b0
  )) || walk_answer_want);
  assign tok_push = t4_valid_r && t4_act_r.tok_push;
  assign tok_pop = t4_valid_r && t4_act_r.tok_pop;
  assign t4_walk_pass = t4_valid_r && (t4_op_r.src == OPSRC_WALK) &&
      (t4_op_r.hdr.kind != XREQ_TOKEN) && !t4_act_r.walk_again;

  pbl_l2_maint #(
      .SLICE_SETS(SLICE_SETS)
  ) u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tok_push   (tok_push),
      .i_tok_src    (t4_op_r.hdr.src),
      .i_tok_txn    (t4_op_r.hdr.txn),
      .i_tok_pop    (tok_pop),
      .o_tok_src    (tok_dst),
      .o_tok_txn    (tok_txn),
      .o_tok_count  (tok_count),
      .i_start      (i_maint_start),
      .i_cmd        (i_maint_cmd),
      .i_way_mask   (i_way_mask),
      .o_cmd        (maint_cmd),
      .o_busy       (o_maint_busy),
      .i_pw_valid   (i_pw_valid),
      .i_answer_hold(i_answer_hold),
      .i_issue_walk (issue_walk),
      .i_issue_queue(issue_queue),
      .o_set_want   (walk_set_want),
      .o_answer_want(walk_answer_want),
      .o_set        (walk_set),
      .o_walk       (walk_tags),
      .o_turn       (walk_turn),
      .i_again      (walk_squash),
      .i_again_wait (t4_act_r.walk_wait),
      .i_again_set  (set_of(t4_op_r.hdr.line)),
      .i_again_ways (t4_act_r.wait_ways),
      .i_look_set   (set_of(t3_op_r.hdr.line)),
      .o_wait_valid (walk_wait_valid),
      .o_wait_ways  (walk_wait_ways),
      .i_pass       (t4_walk_pass),
      .i_pass_walk  (t4_op_r.walk)
  );

  // ---------------------------------------------------------------------------
  // T1 tag read and lookups
  // ---------------------------------------------------------------------------
  logic [   ROW_W-1:0] ram_rdata;
  logic [   ROW_W-1:0] ram_wdata;
  logic                ram_wen;
  logic [   SET_W-1:0] ram_waddr;
  logic [L2_MSHRS-1:0] alloc_vec;
  logic [L2_MSHRS-1:0] free_vec;
  logic                t4_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= issue_mshr || issue_queue || issue_walk;
    end
  end

  always_ff @(posedge i_clk) begin
    t1_op_r   <= t0_op;
    t1_data_r <= i_stage_data;
  end

  assign o_look_line  = t1_op_r.hdr.line;
  assign o_look_set   = set_of(t1_op_r.hdr.line);
  assign o_pw_line[0] = t1_op_r.hdr.line;

  pbl_sram_2p #(
      .DEPTH(SLICE_SETS),
      .WIDTH(ROW_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_ren  (t1_valid_r),
      .i_raddr(set_of(t1_op_r.hdr.line)),
      .o_rdata(ram_rdata),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // MSHR entries made or freed in T4 are folded into the lookups in flight
  assign t4_alloc = t4_valid_r && t4_act_r.mcmd_valid && (t4_act_r.mcmd.kind == MCMD_ALLOC);

  always_comb begin
    alloc_vec = '0;
    free_vec  = '0;
    if (t4_alloc) alloc_vec[i_free_idx] = 1'b1;
    if (i_freed) free_vec[t4_act_r.mcmd.mshr] = 1'b1;
  end

  function automatic logic [L2_MSHRS-1:0] match_update(input logic [L2_MSHRS-1:0] match,
                                                       input logic [LINE_ADDR_W-1:0] line);
    logic [L2_MSHRS-1:0] next;
    next = match & ~free_vec;
    if (t4_alloc && (t4_act_r.mcmd.line == line)) next = next | alloc_vec;
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r <= 1'b0;
    end else begin
      t2_valid_r <= t1_valid_r && !squashed(t1_valid_r, t1_op_r);
    end
  end

  always_ff @(posedge i_clk) begin
    t2_op_r    <= t1_op_r;
    t2_data_r  <= (t1_op_r.src == OPSRC_QUEUE) ? i_issue_data : t1_data_r;
    t2_match_r <= match_update(i_look_match, t1_op_r.hdr.line);
    t2_owned_r <= i_look_ways;
  end

  // ---------------------------------------------------------------------------
  // T2 check, compare and victim
  // ---------------------------------------------------------------------------
  logic     [     SET_W-1:0]            t2_set;
  logic                                 t2_bypass_t4;
  logic                                 t2_bypass_r1;
  tag_row_t                             t2_bypass_row;
  logic     [     LRU_W-1:0]            t2_lru;
  logic     [   L2_WAYS-1:0]            t2_allowed;
  tag_row_t                             t2_row;
  logic                                 t2_corr;
  logic     [   L2_WAYS-1:0]            t2_uncorr;
  logic     [    SYND_W-1:0]            t2_synd;
  logic     [     TAG_W-1:0]            t2_bad_tag;
  logic     [   L2_WAYS-1:0]            t2_hit;
  logic                                 t2_victim_valid;
  logic     [  L2_WAY_W-1:0]            t2_victim;
  logic     [SLICE_SETS-1:0][LRU_W-1:0] lru_r;
  tag_row_t                             t2_compare_row;
  logic     [   L2_WAYS-1:0]            t2_msel;

  assign t2_set        = set_of(t2_op_r.hdr.line);
  assign t2_bypass_t4  = t4_valid_r && t4_act_r.row_write && (set_of(t4_op_r.hdr.line) == t2_set);
  assign t2_bypass_r1  = r1_valid_r && (r1_set_r == t2_set);
  assign t2_bypass_row = t2_bypass_t4 ? t4_row_r : r1_row_r;
  assign t2_allowed    = i_way_mask[t2_op_r.hdr.part] & ~i_frozen_ways & ~t2_owned_r;

  always_comb begin
    t2_lru = lru_r[t2_set];
    if (t4_valid_r && t4_act_r.lru_write && (set_of(t4_op_r.hdr.line) == t2_set)) begin
      t2_lru = t4_lru_r;
    end
  end

  pbl_l2_tag_lookup u_lookup (
      .i_raw         (ram_rdata),
      .i_bypass_valid(t2_bypass_t4 || t2_bypass_r1),
      .i_bypass_row  (t2_bypass_row),
      .i_tag         (tag_of(t2_op_r.hdr.line)),
      .i_allowed     (t2_allowed),
      .i_lru         (t2_lru),
      .o_row         (t2_row),
      .o_compare_row (t2_compare_row),
      .o_corr_any    (t2_corr),
      .o_uncorr      (t2_uncorr),
      .o_syndrome    (t2_synd),
      .o_bad_tag     (t2_bad_tag),
      .o_hit         (t2_hit),
      .o_victim_valid(t2_victim_valid),
      .o_victim      (t2_victim)
  );

  pbl_l2_maint_sel #(
      .SET_W(SET_W)
  ) u_maint_sel (
      .i_row(t2_compare_row),
      .i_set(t2_set),
      .i_cmd(maint_cmd),
      .o_sel(t2_msel)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
    end else begin
      t3_valid_r <= t2_valid_r && !squashed(t2_valid_r, t2_op_r);
    end
  end

  always_ff @(posedge i_clk) begin
    t3_op_r           <= t2_op_r;
    t3_data_r         <= t2_data_r;
    t3_match_r        <= match_update(t2_match_r, t2_op_r.hdr.line);
    t3_row_r          <= t2_row;
    t3_corr_r         <= t2_corr;
    t3_uncorr_r       <= t2_uncorr;
    t3_synd_r         <= t2_synd;
    t3_bad_tag_r      <= t2_bad_tag;
    t3_hit_r          <= t2_hit;
    t3_victim_valid_r <= t2_victim_valid;
    t3_victim_r       <= t2_victim;
    t3_lru_r          <= t2_lru;
    t3_msel_r         <= t2_msel;
  end

  // ---------------------------------------------------------------------------
  // T3 decide
  // ---------------------------------------------------------------------------
  logic                       t3_pw_hit;
  logic                       t3_mshr_free;
  logic                       t3_tgt_free;
  logic                       t3_quota_ok;
  logic                       t3_wbb_free;
  logic                       t4_tgt_take;
  logic     [    L2_MSHR_W:0] t3_part_cnt;
  t4_act_t                    t3_act;
  logic                       t3_tok_full;
  tag_row_t                   t3_new_row;
  logic     [      LRU_W-1:0] t3_new_lru;
  logic     [LINE_ADDR_W-1:0] t4_evict_line;

  assign o_pw_line[1] = t3_op_r.hdr.line;
  assign o_query_mshr = t3_op_r.mshr;
  assign t4_evict_line = line_of(t4_act_r.victim_tag, set_of(t4_op_r.hdr.line));

  // Resources taken by the operation now in T4 are not yet counted
  assign t4_tgt_take = t4_valid_r && t4_act_r.mcmd_valid &&
      ((t4_act_r.mcmd.kind == MCMD_ALLOC) || (t4_act_r.mcmd.kind == MCMD_JOIN));
  assign t3_part_cnt = i_part_cnt[t3_op_r.hdr.part] +
      (L2_MSHR_W + 1)'(t4_alloc && (t4_op_r.hdr.part == t3_op_r.hdr.part));
  assign t3_quota_ok = t3_part_cnt < (L2_MSHR_W + 1)'(i_quota[t3_op_r.hdr.part]);
  assign t3_mshr_free = i_free_cnt > (L2_MSHR_W + 1)'(t4_alloc);
  assign t3_tgt_free = i_tgt_free_cnt > TGT_CNT_W'(t4_tgt_take);
  assign t3_wbb_free = i_wb_free_cnt > (WBB_IDX_W + 1)'(t4_valid_r && t4_act_r.wb_alloc);
  assign t3_pw_hit = i_pw_hit[1] ||
      (t4_valid_r && t4_act_r.wb_alloc && (t4_evict_line == t3_op_r.hdr.line));

  assign t3_tok_full = (tok_count + TOK_CNT_W'(tok_push)) >= TOK_CNT_W'(TOK_DEPTH);

  pbl_l2_tag_decide #(
      .VARIANT(VARIANT)
  ) u_decide (
      .i_op          (t3_op_r),
      .i_tag         (tag_of(t3_op_r.hdr.line)),
      .i_row         (t3_row_r),
      .i_corr_any    (t3_corr_r),
      .i_uncorr      (t3_uncorr_r),
      .i_hit         (t3_hit_r),
      .i_victim_valid(t3_victim_valid_r),
      .i_victim      (t3_victim_r),
      .i_lru         (t3_lru_r),
      .i_match       (t3_match_r),
      .i_pw_hit      (t3_pw_hit),
      .i_mshr_free   (t3_mshr_free),
      .i_tgt_free    (t3_tgt_free),
      .i_quota_ok    (t3_quota_ok),
      .i_wbb_free    (t3_wbb_free),
      .i_last        (i_query_last),
      .i_tok_full    (t3_tok_full),
      .i_msel        (t3_msel_r),
      .i_mact        (maint_cmd.act),
      .i_wait_valid  (walk_wait_valid),
      .i_wait_ways   (walk_wait_ways),
      .o_act         (t3_act),
      .o_row         (t3_new_row),
      .o_lru         (t3_new_lru)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_valid_r <= 1'b0;
    end else begin
      t4_valid_r <= t3_valid_r && !squashed(t3_valid_r, t3_op_r);
    end
  end

  always_ff @(posedge i_clk) begin
    t4_op_r      <= t3_op_r;
    t4_data_r    <= t3_data_r;
    t4_act_r     <= t3_act;
    t4_row_r     <= t3_new_row;
    t4_lru_r     <= t3_new_lru;
    t4_synd_r    <= t3_synd_r;
    t4_bad_tag_r <= t3_bad_tag_r;
  end

  // ---------------------------------------------------------------------------
  // T4 tag and LRU write
  // ---------------------------------------------------------------------------
  logic [  SET_W-1:0]            t4_set;
  logic                          t4_row_write;
  logic [L2_WAYS-1:0][ECC_W-1:0] enc_check;

  assign t4_set       = set_of(t4_op_r.hdr.line);
  assign t4_row_write = t4_valid_r && t4_act_r.row_write;

  always_comb begin
    ram_wen   = init_busy_r || t4_row_write;
    ram_waddr = init_busy_r ? init_set_r : t4_set;
    ram_wdata = '0;
    if (!init_busy_r) begin
      for (int w = 0; w < L2_WAYS; w++) ram_wdata[w*CODE_W+:CODE_W] = {enc_check[w], t4_row_r[w]};
    end
  end

  for (genvar w = 0; w < L2_WAYS; w++) begin : g_enc
    pbl_secded_enc #(
        .DATA_W(ENTRY_W),
        .CHK_W (ECC_W)
    ) u_enc (
        .i_data (t4_row_r[w]),
        .o_check(enc_check[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lru_r <= '0;
    end else if (t4_valid_r && t4_act_r.lru_write) begin
      lru_r[t4_set] <= t4_lru_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= t4_row_write;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_set_r <= t4_set;
    r1_row_r <= t4_row_r;
  end

  // ---------------------------------------------------------------------------
  // T4 bank commands and write-back
  // ---------------------------------------------------------------------------
  xrsp_hdr_t rsp_base;

  always_comb begin
    rsp_base       = '0;
    rsp_base.dst   = t4_op_r.hdr.src;
    rsp_base.slice = SLICE_W'(SLICE_ID);
    rsp_base.txn   = t4_op_r.hdr.txn;
    rsp_base.err   = ERR_NONE;
    rsp_base.token = t4_op_r.hdr.token;
  end

  always_comb begin
    for (int b = 0; b < NUM_SECTOR; b++) begin
      o_bank_valid[b]            = t4_valid_r && (t4_act_r.access[b] || t4_act_r.evict[b]);
      o_bank_cmd[b]              = '0;
      o_bank_cmd[b].row          = row_of(t4_set, t4_act_r.way);
      o_bank_cmd[b].op           = t4_act_r.access_op;
      o_bank_cmd[b].line         = t4_op_r.hdr.line;
      o_bank_cmd[b].sector_valid = t4_act_r.sector_valid[b];
      o_bank_cmd[b].dirty_valid  = t4_act_r.dirty_valid[b];
      o_bank_cmd[b].byte_mask    = t4_op_r.hdr.byte_mask;
      o_bank_cmd[b].amo_op       = t4_op_r.hdr.amo_op;
      o_bank_cmd[b].amo_64       = t4_op_r.hdr.amo_64;
      o_bank_cmd[b].rsp          = rsp_base;
      o_bank_cmd[b].rsp.sector   = SECTOR_IDX_W'(b);
      o_bank_cmd[b].wdata        = t4_data_r;
      case (t4_act_r.access_op)
        BANK_WRITE:  o_bank_cmd[b].rsp.kind = XRSP_ACK;
        BANK_ATOMIC: o_bank_cmd[b].rsp.kind = XRSP_ATOMIC;
        default:     o_bank_cmd[b].rsp.kind = XRSP_DATA;
      endcase
      if (t4_act_r.evict[b]) begin
        o_bank_cmd[b].op           = BANK_EVICT;
        o_bank_cmd[b].row          = row_of(t4_set, t4_act_r.victim);
        o_bank_cmd[b].line         = t4_evict_line;
        o_bank_cmd[b].sector_valid = 1'b1;
        o_bank_cmd[b].dirty_valid  = 1'b1;
        o_bank_cmd[b].wbb_idx      = i_wb_alloc_idx;
      end
    end
  end

  assign o_wb_alloc_valid       = t4_valid_r && t4_act_r.wb_alloc;
  assign o_wb_alloc.line        = t4_evict_line;
  assign o_wb_alloc.sector_mask = t4_act_r.evict;
  assign o_wb_alloc.bucket      = bucket_of(t4_evict_line);

  // ---------------------------------------------------------------------------
  // T4 direct responses, MSHR commands and queue actions
  // ---------------------------------------------------------------------------
  always_comb begin
    o_drsp            = '0;
    o_drsp.hdr        = rsp_base;
    o_drsp.hdr.kind   = t4_act_r.drsp_kind;
    o_drsp.hdr.sector = t4_act_r.drsp_sector;
    o_drsp.hdr.err    = (t4_act_r.drsp_kind == XRSP_TOKEN) ? ERR_NONE : ERR_DATA;
    if (t4_act_r.tok_pop) begin
      o_drsp.hdr.dst   = tok_dst;
      o_drsp.hdr.txn   = tok_txn;
      o_drsp.hdr.token = TOKEN_SYS_ACQ;
    end
  end

  assign o_drsp_valid = t4_valid_r && t4_act_r.drsp;

  always_comb begin
    o_mcmd           = t4_act_r.mcmd;
    o_mcmd.line      = t4_op_r.hdr.line;
    o_mcmd.part      = t4_op_r.hdr.part;
    o_mcmd_flit.hdr  = t4_op_r.hdr;
    o_mcmd_flit.data = t4_data_r;
  end

  assign o_mcmd_valid   = t4_valid_r && t4_act_r.mcmd_valid;
  assign o_pop_valid    = t4_valid_r && (t4_op_r.src == OPSRC_QUEUE) && (t4_act_r.qact == QACT_POP);
  assign o_pop_part     = t4_op_r.hdr.part;
  assign o_rewind_valid = squash;
  assign o_rewind_part  = squash_part;
  assign o_done_valid   = t4_valid_r && t4_act_r.done;
  assign o_done_bucket  = t4_op_r.hdr.bucket;
  assign o_drain_seen   = t4_valid_r && t4_act_r.drain;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    o_evt            = '0;
    o_evt.tag_corr   = t4_valid_r && t4_act_r.tag_corr;
    o_evt.tag_uncorr = t4_valid_r && t4_act_r.tag_uncorr;
    o_evt.hit        = t4_valid_r && t4_act_r.hit;
    o_evt.miss       = t4_valid_r && t4_act_r.miss;
    if (o_evt.tag_corr || o_evt.tag_uncorr) begin
      o_evt.ecc_addr     = {line_of(t4_bad_tag_r, t4_set), LINE_OFF_W'(0)};
      o_evt.ecc_syndrome = 8'(t4_synd_r);
    end
    if (o_evt.hit || o_evt.miss) o_evt.part = t4_op_r.hdr.part;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic t4_set_user;
  assign t4_set_user = t4_valid_r && uses_set(t4_op_r.src, t4_op_r.hdr.kind);

  // Same-set rule: the operations in T3 and T4 never share a set, except a
  // replay directly behind a load replay of its own MSHR
  logic t3_follows_t4;
  assign t3_follows_t4 = (t3_op_r.src == OPSRC_REPLAY) && (t4_op_r.src == OPSRC_REPLAY) &&
      (t4_op_r.hdr.kind == XREQ_LOAD) && (t3_op_r.mshr == t4_op_r.mshr);

  a_same_set_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (t3_valid_r && uses_set(
      t3_op_r.src, t3_op_r.hdr.kind
  ) && t4_set_user && !t3_follows_t4) |-> (set_of(
      t3_op_r.hdr.line
  ) != t4_set));
  // The load ahead either pops, leaving the row the follower computes, or
  // squashes it
  a_follow_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t3_valid_r && t4_valid_r && t3_follows_t4) |->
      (t4_act_r.mcmd_valid && ((t4_act_r.mcmd.kind == MCMD_POP) || replay_squash)));
  // The queues' registered same-set result equals the check made here
  for (genvar p = 0; p < NUM_PART; p++) begin : g_head_clear
    a_head_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_valid[p] |-> (i_head_clear[p] == set_clear(
        i_head_hdr[p].line, i_head_hdr[p].kind == XREQ_TOKEN
    )));
  end
  a_no_issue_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !(o_issue_valid || o_stage_accept));
  a_bank_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t4_valid_r |-> ((t4_act_r.access & t4_act_r.evict) == '0));
  a_wb_idx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_alloc_valid |-> (i_wb_free_cnt != '0));
  a_no_issue_afull :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_bank_afull != '0) || i_drsp_afull) |-> !(o_issue_valid || o_stage_accept));

  // A finished request answers every sector it asked for
  a_one_response_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && t4_act_r.done && (t4_op_r.hdr.kind == XREQ_LOAD) &&
       (t4_op_r.src == OPSRC_QUEUE)) |->
      ((t4_act_r.access == t4_op_r.hdr.sector_mask) && !t4_act_r.drsp));
  // A host-coherent store whose write-through failed is answered directly
  a_one_response_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && t4_act_r.done && (t4_op_r.hdr.kind == XREQ_STORE)) |->
      (((t4_act_r.access == t4_op_r.hdr.sector_mask) && !t4_act_r.drsp) ||
       ((VARIANT == VARIANT_I) && t4_op_r.hdr.hc && (t4_act_r.access == '0) && t4_act_r.drsp)));
  a_answer_means_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && (t4_act_r.access != '0) && (t4_op_r.hdr.kind != XREQ_LOAD)) |->
      t4_act_r.done);

  // No two ways of a set hold the same line
  function automatic logic row_tags_unique(input tag_row_t row);
    for (int a = 0; a < L2_WAYS; a++) begin
      for (int b = a + 1; b < L2_WAYS; b++) begin
        if (row[a].lv && row[b].lv && (row[a].tag == row[b].tag)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t4_row_write |-> row_tags_unique(
      t4_row_r
  ));

  // Allocation stays off pending ways
  a_alloc_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t3_valid_r && t3_act.fresh) |->
      !(t3_row_r[t3_act.victim].lv && t3_row_r[t3_act.victim].pend));

  // Masks as T2 used them, carried to T4 for the checks below
  logic     [L2_WAYS-1:0] t3_mask_r;
  logic     [L2_WAYS-1:0] t4_mask_r;
  logic     [L2_WAYS-1:0] t3_frozen_r;
  logic     [L2_WAYS-1:0] t4_frozen_r;
  tag_row_t               t4_old_row_r;

  always_ff @(posedge i_clk) begin
    t3_mask_r    <= i_way_mask[t2_op_r.hdr.part];
    t4_mask_r    <= t3_mask_r;
    t3_frozen_r  <= i_frozen_ways;
    t4_frozen_r  <= t3_frozen_r;
    t4_old_row_r <= t3_row_r;
  end

  // Ways where a row write places a line that the way did not hold before
  function automatic logic [L2_WAYS-1:0] placed(input tag_row_t old_row, input tag_row_t new_row);
    logic [L2_WAYS-1:0] ways;
    for (int w = 0; w < L2_WAYS; w++) begin
      ways[w] = new_row[w].lv && !(old_row[w].lv && (old_row[w].tag == new_row[w].tag));
    end
    return ways;
  endfunction

  // A partition places lines only in its own ways and never in a frozen way
  a_place_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && (t4_op_r.src == OPSRC_QUEUE) && t4_act_r.row_write) |->
      ((placed(t4_old_row_r, t4_row_r) & ~t4_mask_r) == '0));
  a_place_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && t4_act_r.row_write) |-> ((placed(t4_old_row_r, t4_row_r) & t4_frozen_r) == '0));
  a_victim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && t4_act_r.fresh) |-> t4_mask_r[t4_act_r.victim]);
  a_victim_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_valid_r && t4_act_r.fresh) |-> !t4_frozen_r[t4_act_r.victim]);
`endif

endmodule
