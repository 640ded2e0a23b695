// =============================================================================
// pbl_l2_tag_front.sv
// Tag pipeline stages T0 to T2 and tag RAM
// =============================================================================

module pbl_l2_tag_front
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SLICE_SETS = 256
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Input queues
    input  logic       [          NUM_PART-1:0]               i_head_valid,
    input  xreq_hdr_t  [          NUM_PART-1:0]               i_head_hdr,
    input  logic       [          NUM_PART-1:0][NUM_PART-1:0] i_head_same,
    input  logic       [          NUM_PART-1:0]               i_replay_same,
    input  logic       [          NUM_PART-1:0]               i_walk_same,
    input  logic       [          SECTOR_W-1:0]               i_issue_data,
    output logic                                              o_issue_valid,
    output logic       [            PART_W-1:0]               o_issue_part,
    output logic       [$clog2(SLICE_SETS)-1:0]               o_walk_set,
    // MSHRs
    output logic       [       LINE_ADDR_W-1:0]               o_look_line,
    input  logic       [          L2_MSHRS-1:0]               i_look_match,
    output logic       [$clog2(SLICE_SETS)-1:0]               o_look_set,
    input  logic       [           L2_WAYS-1:0]               i_look_ways,
    input  logic       [         L2_MSHR_W-1:0]               i_free_idx,
    input  logic       [           L2_MSHR_W:0]               i_free_cnt,
    input  logic       [         TGT_CNT_W-1:0]               i_tgt_free_cnt,
    input  logic       [          NUM_PART-1:0][ L2_MSHR_W:0] i_part_cnt,
    input  logic                                              i_freed,
    input  logic                                              i_stage_valid,
    input  op_t                                               i_stage_op,
    input  logic       [          SECTOR_W-1:0]               i_stage_data,
    output logic                                              o_stage_accept,
    // Back end
    input  logic       [        NUM_SECTOR-1:0]               i_bank_afull,
    input  logic                                              i_drsp_afull,
    input  logic       [           WBB_IDX_W:0]               i_wb_free_cnt,
    input  logic                                              i_pw_release,
    // Partition configuration
    input  logic       [          NUM_PART-1:0][ L2_WAYS-1:0] i_way_mask,
    input  logic       [          NUM_PART-1:0][ QUOTA_W-1:0] i_quota,
    input  logic       [           L2_WAYS-1:0]               i_frozen_ways,
    // Maintenance command
    input  logic                                              i_maint_start,
    input  maint_cmd_t                                        i_maint_cmd,
    output logic                                              o_maint_busy,
    input  logic       [          PW_DEPTH-1:0]               i_pw_valid,
    input  logic                                              i_answer_hold,
    // Stage T3 to the decision
    output logic                                              o_t3_valid,
    output op_t                                               o_t3_op,
    output logic       [          L2_MSHRS-1:0]               o_t3_match,
    output tag_row_t                                          o_t3_row,
    output logic                                              o_t3_corr,
    output logic       [           L2_WAYS-1:0]               o_t3_uncorr,
    output logic       [            SYND_W-1:0]               o_t3_synd,
    output logic       [           L2_WAYS-1:0]               o_t3_bad,
    output logic       [           L2_WAYS-1:0]               o_t3_hit,
    output logic                                              o_t3_victim_valid,
    output logic       [          L2_WAY_W-1:0]               o_t3_victim,
    output logic       [             LRU_W-1:0]               o_t3_lru,
    output logic       [           L2_WAYS-1:0]               o_t3_msel,
    output logic       [           L2_WAYS-1:0]               o_t3_owned,
    output logic       [           QUOTA_W-1:0]               o_t3_quota,
    output maint_act_e                                        o_maint_act,
    output logic                                              o_wait_valid,
    output logic       [           L2_WAYS-1:0]               o_wait_ways,
    output logic                                              o_sys_swept,
    output logic       [         TOK_CNT_W-1:0]               o_tok_count,
    output logic       [             SRC_W-1:0]               o_tok_dst,
    output logic       [            XTXN_W-1:0]               o_tok_txn,
    // Stage T4 from the decision
    input  logic                                              i_t4_valid,
    // Only some fields of the T4 operation and action are read here
    // verilator lint_off UNUSEDSIGNAL
    input  op_t                                               i_t4_op,
    input  t4_act_t                                           i_t4_act,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [             LRU_W-1:0]               i_t4_lru,
    input  logic       [             ROW_W-1:0]               i_t4_code,
    output logic       [          SECTOR_W-1:0]               o_t4_data,
    input  logic                                              i_squash,
    input  logic       [            PART_W-1:0]               i_squash_part,
    input  logic                                              i_walk_squash,
    input  logic                                              i_replay_squash,
    // Status
    output logic                                              o_init_done,
    output logic       [          NUM_PART-1:0]               o_paused
);

  localparam int SET_W = $clog2(SLICE_SETS);

  // Address helpers take whole line addresses and use only some bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return SET_W'(line);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [TAG_W-1:0] tag_of(input logic [LINE_ADDR_W-1:0] line);
    return TAG_W'(line >> SET_W);
  endfunction

  // Tokens pass through without touching a set
  function automatic logic uses_set(input op_src_e src, input xreq_kind_e kind);
    return !((kind == XREQ_TOKEN) && ((src == OPSRC_QUEUE) || (src == OPSRC_WALK)));
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                      t1_valid_r;
  op_t                       t1_op_r;
  logic       [SECTOR_W-1:0] t1_data_r;

  logic                      t2_valid_r;
  op_t                       t2_op_r;
  logic       [SECTOR_W-1:0] t2_data_r;
  logic       [L2_MSHRS-1:0] t2_match_r;
  logic       [ L2_WAYS-1:0] t2_owned_r;
  logic       [ L2_WAYS-1:0] t2_mask_r;
  logic       [ L2_WAYS-1:0] t2_frozen_r;
  logic                      t2_bypass_r1_r;
  logic                      t2_near_t4_r;

  logic                      t3_valid_r;
  op_t                       t3_op_r;
  logic       [SECTOR_W-1:0] t3_data_r;
  logic       [SECTOR_W-1:0] t4_data_r;
  logic       [L2_MSHRS-1:0] t3_match_r;
  tag_row_t                  t3_row_r;
  logic                      t3_corr_r;
  logic       [ L2_WAYS-1:0] t3_uncorr_r;
  logic       [  SYND_W-1:0] t3_synd_r;
  logic       [ L2_WAYS-1:0] t3_bad_r;
  logic       [ L2_WAYS-1:0] t3_hit_r;
  logic                      t3_victim_valid_r;
  logic       [L2_WAY_W-1:0] t3_victim_r;
  logic       [   LRU_W-1:0] t3_lru_r;
  logic       [ L2_WAYS-1:0] t3_msel_r;
  logic       [ L2_WAYS-1:0] t3_owned_r;
  logic       [ QUOTA_W-1:0] t3_quota_r;

  tag_row_t                  r1_row_r;

  // Set walker for maintenance and system acquire
  logic                      walk_ready;
  logic                      walk_set_want;
  logic                      walk_answer_want;
  logic       [   SET_W-1:0] walk_set;
  logic       [  WALK_N-1:0] walk_tags;
  logic                      walk_turn;
  logic                      tok_push;
  logic                      tok_pop;
  logic                      t4_walk_pass;
  logic                      t4_sys_sweep;
  maint_cmd_t                maint_cmd;
  logic       [   SET_W-1:0] t4_set;
  tag_row_t                  t4_row;

  // The coded row from T4 carries each entry below its check bits
  assign t4_set = set_of(i_t4_op.hdr.line);

  for (genvar w = 0; w < L2_WAYS; w++) begin : g_t4_row
    assign t4_row[w] = i_t4_code[w*CODE_W+:ENTRY_W];
  end

  // ---------------------------------------------------------------------------
  // Init walk
  // ---------------------------------------------------------------------------
  logic             init_busy_r;
  logic [SET_W-1:0] init_set_r;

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
  // Only the source, partition, kind and MSHR of an operation decide
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic squashed(input logic valid, input op_t op);
    return valid && ((i_squash && (op.src == OPSRC_QUEUE) && (op.hdr.part == i_squash_part)) ||
                     (i_walk_squash && (op.src == OPSRC_WALK) && (op.hdr.kind != XREQ_TOKEN)) ||
                     (i_replay_squash && (op.src == OPSRC_REPLAY) && (op.mshr == i_t4_op.mshr)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Park state per partition
  // ---------------------------------------------------------------------------
  logic [NUM_PART-1:0] paused;

  pbl_l2_tag_park u_park (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_park_valid  (i_t4_valid && (i_t4_op.src == OPSRC_QUEUE) && (i_t4_act.qact == QACT_PARK)),
      .i_park_part   (i_t4_op.hdr.part),
      .i_park_reason (i_t4_act.park),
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
  logic                     can_issue;
  logic                     issue_walk;
  logic                     stage_set_ok;
  logic                     stage_pick;
  logic      [NUM_PART-1:0] eligible;
  logic      [NUM_PART-1:0] head_clear;
  logic      [NUM_PART-1:0] issued_part_r;
  logic                     issued_replay_r;
  logic                     issued_walk_r;
  logic      [NUM_PART-1:0] part_grant;
  logic      [  PART_W-1:0] part_idx;
  xreq_hdr_t                part_hdr;
  logic                     part_any;
  logic      [  PART_W-1:0] part_next_r;
  logic      [NUM_PART-1:0] part_upper;
  logic                     upper_any;
  logic      [  PART_W-1:0] upper_idx;
  logic      [  PART_W-1:0] lowest_idx;
  logic                     issue_mshr;
  logic                     issue_queue;
  op_t                      t0_op;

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

  // The queues compare their heads with every set that may issue and
  // register the results, and the grant registered here picks one. The set
  // compares therefore stay off the path from the replay offer and the T0
  // grant back into the queues.
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      head_clear[p] = ((issued_part_r & i_head_same[p]) == '0) &&
          !(issued_replay_r && i_replay_same[p]) && !(issued_walk_r && i_walk_same[p]);
      eligible[p] = i_head_valid[p] && head_clear[p] && !paused[p] &&
          !(i_squash && (i_squash_part == PART_W'(p)));
    end
  end

  // Round-robin from the queue after the last one issued. The index is found
  // straight from the requests and the one-hot grant is decoded from it, so
  // the wide header select hangs off the end of the path to o_issue_part
  // rather than lying on it.
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      part_upper[p] = (PART_W'(p) >= part_next_r);
    end
  end

  pbl_lowest_set #(
      .N(NUM_PART)
  ) u_upper_pick (
      .i_vec  (eligible & part_upper),
      .o_valid(upper_any),
      .o_idx  (upper_idx)
  );

  pbl_lowest_set #(
      .N(NUM_PART)
  ) u_lowest_pick (
      .i_vec  (eligible),
      .o_valid(part_any),
      .o_idx  (lowest_idx)
  );

  assign part_idx = upper_any ? upper_idx : lowest_idx;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      part_grant[p] = part_any && (part_idx == PART_W'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_next_r <= '0;
    end else if (issue_queue) begin
      part_next_r <= (part_idx == PART_W'(NUM_PART - 1)) ? '0 : part_idx + 1'b1;
    end
  end

  // Walk and queues take turns when both are ready. Each issue is written out
  // from the offers rather than from the issue above it, so o_issue_valid
  // does not wait for the walk decision.
  assign stage_pick = i_stage_valid && stage_set_ok && !squashed(i_stage_valid, i_stage_op);
  assign issue_mshr = can_issue && stage_pick;
  assign issue_walk = can_issue && !stage_pick && walk_ready && (!part_any || walk_turn);
  assign issue_queue = can_issue && !stage_pick && part_any && !(walk_ready && walk_turn);
  assign o_stage_accept = issue_mshr;
  assign o_issue_valid = issue_queue;
  assign o_issue_part = part_idx;

  // Source issued now, for the same-set check of the next cycle. A walk
  // answer is a token and uses no set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_part_r   <= '0;
      issued_replay_r <= 1'b0;
      issued_walk_r   <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        issued_part_r[p] <= issue_queue && part_grant[p];
      end
      issued_replay_r <= issue_mshr;
      issued_walk_r   <= issue_walk && !walk_answer_want;
    end
  end

  assign o_walk_set = walk_set;

  always_comb begin
    part_hdr = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      part_hdr = part_hdr | (i_head_hdr[p] & {$bits(xreq_hdr_t) {part_grant[p]}});
    end
  end

  always_comb begin
    t0_op     = '0;
    t0_op.src = OPSRC_QUEUE;
    t0_op.hdr = part_hdr;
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
  assign walk_ready = !i_walk_squash && ((walk_set_want && set_clear(
      LINE_ADDR_W'(walk_set), 1'b0
  )) || walk_answer_want);
  assign tok_push = i_t4_valid && i_t4_act.tok_push;
  assign tok_pop = i_t4_valid && i_t4_act.tok_pop;
  assign t4_walk_pass = i_t4_valid && (i_t4_op.src == OPSRC_WALK) &&
      (i_t4_op.hdr.kind != XREQ_TOKEN) && !i_t4_act.walk_again;

  // A tag scrub pass clears no pending line, so it is not the set's visit
  assign t4_sys_sweep = i_t4_valid && (i_t4_op.src == OPSRC_WALK) && i_t4_op.walk[WALK_SYS] &&
      !i_t4_act.tag_corr && !i_t4_act.tag_uncorr;

  pbl_l2_maint #(
      .SLICE_SETS(SLICE_SETS)
  ) u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tok_push   (tok_push),
      .i_tok_src    (i_t4_op.hdr.src),
      .i_tok_txn    (i_t4_op.hdr.txn),
      .i_tok_pop    (tok_pop),
      .o_tok_src    (o_tok_dst),
      .o_tok_txn    (o_tok_txn),
      .o_tok_count  (o_tok_count),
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
      .i_again      (i_walk_squash),
      .i_again_wait (i_t4_act.walk_wait),
      .i_again_set  (t4_set),
      .i_again_ways (i_t4_act.wait_ways),
      .i_look_set   (set_of(t3_op_r.hdr.line)),
      .o_wait_valid (o_wait_valid),
      .o_wait_ways  (o_wait_ways),
      .i_sweep      (t4_sys_sweep),
      .o_swept      (o_sys_swept),
      .i_pass       (t4_walk_pass),
      .i_pass_walk  (i_t4_op.walk)
  );

  assign o_maint_act = maint_cmd.act;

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
  logic                t4_row_write;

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

  // Row writes come coded from T4; the init walk writes zero rows
  assign t4_row_write = i_t4_valid && i_t4_act.row_write;
  assign ram_wen      = init_busy_r || t4_row_write;
  assign ram_waddr    = init_busy_r ? init_set_r : t4_set;
  assign ram_wdata    = init_busy_r ? '0 : i_t4_code;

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
  assign t4_alloc = i_t4_valid && i_t4_act.mcmd_valid && (i_t4_act.mcmd.kind == MCMD_ALLOC);

  always_comb begin
    alloc_vec = '0;
    free_vec  = '0;
    if (t4_alloc) alloc_vec[i_free_idx] = 1'b1;
    if (i_freed) free_vec[i_t4_act.mcmd.mshr] = 1'b1;
  end

  function automatic logic [L2_MSHRS-1:0] match_update(input logic [L2_MSHRS-1:0] match,
                                                       input logic [LINE_ADDR_W-1:0] line);
    logic [L2_MSHRS-1:0] next;
    next = match & ~free_vec;
    if (t4_alloc && (i_t4_act.mcmd.line == line)) next = next | alloc_vec;
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r     <= 1'b0;
      t2_bypass_r1_r <= 1'b0;
    end else begin
      t2_valid_r     <= t1_valid_r && !squashed(t1_valid_r, t1_op_r);
      t2_bypass_r1_r <= t4_row_write && (t4_set == set_of(t1_op_r.hdr.line));
    end
  end

  // The way mask and the freeze are sampled here, so an allocation sees a
  // change one cycle late. The install changes both in the same cycle and the
  // freeze lasts 4 cycles, which keeps allocation inside the new masks. The
  // set compare with T4 is made here for the same reason, because the
  // operation now in T3 is the one in T4 next cycle.
  always_ff @(posedge i_clk) begin
    t2_op_r      <= t1_op_r;
    t2_data_r    <= (t1_op_r.src == OPSRC_QUEUE) ? i_issue_data : t1_data_r;
    t2_match_r   <= match_update(i_look_match, t1_op_r.hdr.line);
    t2_owned_r   <= i_look_ways;
    t2_mask_r    <= i_way_mask[t1_op_r.hdr.part];
    t2_frozen_r  <= i_frozen_ways;
    t2_near_t4_r <= (set_of(t3_op_r.hdr.line) == set_of(t1_op_r.hdr.line));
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
  logic     [   L2_WAYS-1:0]            t2_bad;
  logic     [   L2_WAYS-1:0]            t2_hit;
  logic                                 t2_victim_valid;
  logic     [  L2_WAY_W-1:0]            t2_victim;
  logic     [SLICE_SETS-1:0][LRU_W-1:0] lru_r;
  tag_row_t                             t2_compare_row;
  logic     [   L2_WAYS-1:0]            t2_msel;

  assign t2_set        = set_of(t2_op_r.hdr.line);
  assign t2_bypass_t4  = t4_row_write && t2_near_t4_r;
  assign t2_bypass_r1  = t2_bypass_r1_r;
  assign t2_bypass_row = t2_bypass_t4 ? t4_row : r1_row_r;
  assign t2_allowed    = t2_mask_r & ~t2_frozen_r & ~t2_owned_r;

  always_comb begin
    t2_lru = lru_r[t2_set];
    if (i_t4_valid && i_t4_act.lru_write && t2_near_t4_r) begin
      t2_lru = i_t4_lru;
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
      .o_bad         (t2_bad),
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
    t3_bad_r          <= t2_bad;
    t3_hit_r          <= t2_hit;
    t3_victim_valid_r <= t2_victim_valid;
    t3_victim_r       <= t2_victim;
    t3_lru_r          <= t2_lru;
    t3_msel_r         <= t2_msel;
    t3_owned_r        <= t2_owned_r;
    t3_quota_r        <= i_quota[t2_op_r.hdr.part];
  end

  assign o_t3_valid        = t3_valid_r;
  assign o_t3_op           = t3_op_r;
  assign o_t3_match        = t3_match_r;
  assign o_t3_row          = t3_row_r;
  assign o_t3_corr         = t3_corr_r;
  assign o_t3_uncorr       = t3_uncorr_r;
  assign o_t3_synd         = t3_synd_r;
  assign o_t3_bad          = t3_bad_r;
  assign o_t3_hit          = t3_hit_r;
  assign o_t3_victim_valid = t3_victim_valid_r;
  assign o_t3_victim       = t3_victim_r;
  assign o_t3_lru          = t3_lru_r;
  assign o_t3_msel         = t3_msel_r;
  assign o_t3_owned        = t3_owned_r;
  assign o_t3_quota        = t3_quota_r;

  // Store and atomic data wait in T4 for the bank commands and the MSHR
  always_ff @(posedge i_clk) begin
    t4_data_r <= t3_data_r;
  end

  assign o_t4_data = t4_data_r;

  // ---------------------------------------------------------------------------
  // LRU and row bypass after T4
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lru_r <= '0;
    end else if (i_t4_valid && i_t4_act.lru_write) begin
      lru_r[t4_set] <= i_t4_lru;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_row_r <= t4_row;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The result picked from the queues' registered compares equals the check
  // made here
  for (genvar p = 0; p < NUM_PART; p++) begin : g_head_clear
    a_head_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_valid[p] |-> (head_clear[p] == set_clear(
        i_head_hdr[p].line, i_head_hdr[p].kind == XREQ_TOKEN
    )));
  end
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_mshr, issue_walk, issue_queue}
  ));

  // The queue picked is the first eligible one at or after the pointer
  function automatic logic [PART_W-1:0] part_distance(input logic [PART_W-1:0] part);
    return (part >= part_next_r) ? part - part_next_r : PART_W'(NUM_PART) - part_next_r + part;
  endfunction

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_order
    a_part_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        eligible[p] |-> (part_any && (part_distance(
        PART_W'(p)
    ) >= part_distance(
        part_idx
    ))));
  end
  a_part_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      part_grant
  ) && ((part_grant & ~eligible) == '0));
  // The set compare made at T1 against T3 matches the operation now in T4
  a_near_t4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t2_valid_r |-> (t2_near_t4_r == (t4_set == t2_set)));
  a_no_issue_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !(o_issue_valid || o_stage_accept));
  a_no_issue_afull :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_bank_afull != '0) || i_drsp_afull) |-> !(o_issue_valid || o_stage_accept));

  // Masks as T2 used them, carried to T4 for the checks below
  logic     [L2_WAYS-1:0] t3_mask_r;
  logic     [L2_WAYS-1:0] t4_mask_r;
  logic     [L2_WAYS-1:0] t3_frozen_r;
  logic     [L2_WAYS-1:0] t4_frozen_r;
  tag_row_t               t4_old_row_r;

  always_ff @(posedge i_clk) begin
    t3_mask_r    <= t2_mask_r;
    t4_mask_r    <= t3_mask_r;
    t3_frozen_r  <= t2_frozen_r;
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

  // A replay rebuilds the entry of the way its MSHR owned before any freeze,
  // when a tag error has lost it, so that way is not a placement
  logic [L2_WAYS-1:0] t4_rebuilt;

  always_comb begin
    t4_rebuilt = '0;
    if (i_t4_op.src == OPSRC_REPLAY) t4_rebuilt[i_t4_op.mway] = 1'b1;
  end

  // A partition places lines only in its own ways and never in a frozen way
  a_place_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_t4_valid && (i_t4_op.src == OPSRC_QUEUE) && i_t4_act.row_write) |->
      ((placed(
      t4_old_row_r, t4_row
  ) & ~t4_mask_r) == '0));
  a_place_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_t4_valid && i_t4_act.row_write) |-> ((placed(
      t4_old_row_r, t4_row
  ) & t4_frozen_r & ~t4_rebuilt) == '0));
  a_victim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_t4_valid && i_t4_act.fresh) |-> t4_mask_r[i_t4_act.victim]);
  a_victim_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_t4_valid && i_t4_act.fresh) |-> !t4_frozen_r[i_t4_act.victim]);
`endif

endmodule
