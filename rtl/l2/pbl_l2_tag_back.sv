// =============================================================================
// pbl_l2_tag_back.sv
// Tag pipeline stages T3 and T4
// =============================================================================

module pbl_l2_tag_back
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       SLICE_SETS = 256
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic       [   SLICE_W-1:0]                 i_slice_id,
    // Stage T3 from the lookup
    input  logic                                        i_t3_valid,
    input  op_t                                         i_t3_op,
    input  logic       [  L2_MSHRS-1:0]                 i_t3_match,
    input  tag_row_t                                    i_t3_row,
    input  logic                                        i_t3_corr,
    input  logic       [   L2_WAYS-1:0]                 i_t3_uncorr,
    input  logic       [    SYND_W-1:0]                 i_t3_synd,
    input  logic       [   L2_WAYS-1:0]                 i_t3_bad,
    input  logic       [   L2_WAYS-1:0]                 i_t3_hit,
    input  logic                                        i_t3_victim_valid,
    input  logic       [  L2_WAY_W-1:0]                 i_t3_victim,
    input  logic       [     LRU_W-1:0]                 i_t3_lru,
    input  logic       [   L2_WAYS-1:0]                 i_t3_msel,
    input  logic       [   L2_WAYS-1:0]                 i_t3_owned,
    input  logic       [   QUOTA_W-1:0]                 i_t3_quota,
    input  maint_act_e                                  i_maint_act,
    input  logic                                        i_wait_valid,
    input  logic       [   L2_WAYS-1:0]                 i_wait_ways,
    input  logic                                        i_sys_swept,
    input  logic       [ TOK_CNT_W-1:0]                 i_tok_count,
    input  logic       [     SRC_W-1:0]                 i_tok_dst,
    input  logic       [    XTXN_W-1:0]                 i_tok_txn,
    // Stage T4 to the lookup
    output logic                                        o_t4_valid,
    output op_t                                         o_t4_op,
    output t4_act_t                                     o_t4_act,
    output logic       [     LRU_W-1:0]                 o_t4_lru,
    output logic       [     ROW_W-1:0]                 o_t4_code,
    output logic                                        o_squash,
    output logic       [    PART_W-1:0]                 o_squash_part,
    output logic                                        o_walk_squash,
    output logic                                        o_replay_squash,
    // Input queues
    output logic                                        o_pop_valid,
    output logic       [    PART_W-1:0]                 o_pop_part,
    output logic                                        o_rewind_valid,
    output logic       [    PART_W-1:0]                 o_rewind_part,
    // MSHRs
    input  logic                                        i_query_last,
    input  logic       [   L2_MSHR_W:0]                 i_free_cnt,
    input  logic       [ TGT_CNT_W-1:0]                 i_tgt_free_cnt,
    input  logic       [  NUM_PART-1:0][   L2_MSHR_W:0] i_part_cnt,
    output logic                                        o_mcmd_valid,
    output mshr_cmd_t                                   o_mcmd,
    // Back end
    output logic       [NUM_SECTOR-1:0]                 o_bank_valid,
    output logic       [NUM_SECTOR-1:0][BANK_CTL_W-1:0] o_bank_ctl,
    output logic                                        o_drsp_valid,
    output xrsp_hdr_t                                   o_drsp_hdr,
    output logic                                        o_wb_alloc_valid,
    output wb_alloc_t                                   o_wb_alloc,
    input  logic       [ WBB_IDX_W-1:0]                 i_wb_alloc_idx,
    input  logic       [   WBB_IDX_W:0]                 i_wb_free_cnt,
    input  logic                                        i_pw_hit,
    // Status
    output logic                                        o_done_valid,
    output logic       [  BUCKET_W-1:0]                 o_done_bucket,
    output l2_evt_t                                     o_evt,
    output logic                                        o_drain_seen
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
  logic                  t4_valid_r;
  op_t                   t4_op_r;
  t4_act_t               t4_act_r;
  tag_row_t              t4_row_r;
  logic     [ LRU_W-1:0] t4_lru_r;
  logic     [SYND_W-1:0] t4_synd_r;
  logic     [ TAG_W-1:0] t4_bad_tag_r;

  assign o_t4_valid = t4_valid_r;
  assign o_t4_op    = t4_op_r;
  assign o_t4_act   = t4_act_r;
  assign o_t4_lru   = t4_lru_r;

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

  assign o_squash = squash;
  assign o_squash_part = squash_part;
  assign o_walk_squash = walk_squash;
  assign o_replay_squash = replay_squash;

  // Only the source, partition, kind and MSHR of an operation decide
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic squashed(input logic valid, input op_t op);
    return valid && ((squash && (op.src == OPSRC_QUEUE) && (op.hdr.part == squash_part)) ||
                     (walk_squash && (op.src == OPSRC_WALK) && (op.hdr.kind != XREQ_TOKEN)) ||
                     (replay_squash && (op.src == OPSRC_REPLAY) && (op.mshr == t4_op_r.mshr)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // T3 decide
  // ---------------------------------------------------------------------------
  logic                       t3_pw_hit;
  logic                       t3_mshr_free;
  logic                       t3_tgt_free;
  logic                       t3_quota_ok;
  logic                       t3_wbb_free;
  logic                       t4_alloc;
  logic                       t4_tgt_take;
  logic     [    L2_MSHR_W:0] t3_part_cnt;
  t4_act_t                    t3_act;
  logic                       t3_tok_full;
  tag_row_t                   t3_new_row;
  logic     [      LRU_W-1:0] t3_new_lru;
  logic     [LINE_ADDR_W-1:0] t4_evict_line;
  logic                       tok_push;
  logic     [    L2_WAYS-1:0] t3_first_bad;
  logic     [      TAG_W-1:0] t3_bad_tag;

  assign t4_evict_line = line_of(t4_act_r.victim_tag, set_of(t4_op_r.hdr.line));

  // Resources taken by the operation now in T4 are not yet counted
  assign t4_alloc = t4_valid_r && t4_act_r.mcmd_valid && (t4_act_r.mcmd.kind == MCMD_ALLOC);
  assign t4_tgt_take = t4_valid_r && t4_act_r.mcmd_valid &&
      ((t4_act_r.mcmd.kind == MCMD_ALLOC) || (t4_act_r.mcmd.kind == MCMD_JOIN));
  assign t3_part_cnt = i_part_cnt[i_t3_op.hdr.part] +
      (L2_MSHR_W + 1)'(t4_alloc && (t4_op_r.hdr.part == i_t3_op.hdr.part));
  assign t3_quota_ok = t3_part_cnt < (L2_MSHR_W + 1)'(i_t3_quota);
  assign t3_mshr_free = i_free_cnt > (L2_MSHR_W + 1)'(t4_alloc);
  assign t3_tgt_free = i_tgt_free_cnt > TGT_CNT_W'(t4_tgt_take);
  assign t3_wbb_free = i_wb_free_cnt > (WBB_IDX_W + 1)'(t4_valid_r && t4_act_r.wb_alloc);
  assign t3_pw_hit = i_pw_hit ||
      (t4_valid_r && t4_act_r.wb_alloc && (t4_evict_line == i_t3_op.hdr.line));

  assign tok_push = t4_valid_r && t4_act_r.tok_push;

  // Tag of the lowest failing way, for the error event
  assign t3_first_bad = lowest_way(i_t3_bad);

  always_comb begin
    t3_bad_tag = '0;
    for (int w = 0; w < L2_WAYS; w++) begin
      t3_bad_tag = t3_bad_tag | (t3_first_bad[w] ? i_t3_row[w].tag : '0);
    end
  end
  assign t3_tok_full = (i_tok_count + TOK_CNT_W'(tok_push)) >= TOK_CNT_W'(TOK_DEPTH);

  pbl_l2_tag_decide #(
      .VARIANT(VARIANT)
  ) u_decide (
      .i_op          (i_t3_op),
      .i_tag         (tag_of(i_t3_op.hdr.line)),
      .i_row         (i_t3_row),
      .i_corr_any    (i_t3_corr),
      .i_uncorr      (i_t3_uncorr),
      .i_hit         (i_t3_hit),
      .i_victim_valid(i_t3_victim_valid),
      .i_victim      (i_t3_victim),
      .i_lru         (i_t3_lru),
      .i_match       (i_t3_match),
      .i_pw_hit      (t3_pw_hit),
      .i_mshr_free   (t3_mshr_free),
      .i_tgt_free    (t3_tgt_free),
      .i_quota_ok    (t3_quota_ok),
      .i_wbb_free    (t3_wbb_free),
      .i_last        (i_query_last),
      .i_tok_full    (t3_tok_full),
      .i_msel        (i_t3_msel),
      .i_mact        (i_maint_act),
      .i_wait_valid  (i_wait_valid),
      .i_wait_ways   (i_wait_ways),
      .i_sys_swept   (i_sys_swept),
      .i_owned       (i_t3_owned),
      .o_act         (t3_act),
      .o_row         (t3_new_row),
      .o_lru         (t3_new_lru)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_valid_r <= 1'b0;
    end else begin
      t4_valid_r <= i_t3_valid && !squashed(i_t3_valid, i_t3_op);
    end
  end

  always_ff @(posedge i_clk) begin
    t4_op_r      <= i_t3_op;
    t4_act_r     <= t3_act;
    t4_row_r     <= t3_new_row;
    t4_lru_r     <= t3_new_lru;
    t4_synd_r    <= i_t3_synd;
    t4_bad_tag_r <= t3_bad_tag;
  end

  // ---------------------------------------------------------------------------
  // T4 row coding
  // ---------------------------------------------------------------------------
  logic [  SET_W-1:0]            t4_set;
  logic                          t4_row_write;
  logic [L2_WAYS-1:0][ECC_W-1:0] enc_check;

  assign t4_set       = set_of(t4_op_r.hdr.line);
  assign t4_row_write = t4_valid_r && t4_act_r.row_write;

  for (genvar w = 0; w < L2_WAYS; w++) begin : g_enc
    pbl_secded_enc #(
        .DATA_W(ENTRY_W),
        .CHK_W (ECC_W)
    ) u_enc (
        .i_data (t4_row_r[w]),
        .o_check(enc_check[w])
    );

    assign o_t4_code[w*CODE_W+:CODE_W] = {enc_check[w], t4_row_r[w]};
  end

  // ---------------------------------------------------------------------------
  // T4 bank commands and write-back
  // ---------------------------------------------------------------------------
  xrsp_hdr_t                  rsp_base;
  bank_cmd_t [NUM_SECTOR-1:0] bank_cmd;

  always_comb begin
    rsp_base       = '0;
    rsp_base.dst   = t4_op_r.hdr.src;
    rsp_base.slice = i_slice_id;
    rsp_base.txn   = t4_op_r.hdr.txn;
    rsp_base.err   = ERR_NONE;
    rsp_base.token = t4_op_r.hdr.token;
  end

  always_comb begin
    for (int b = 0; b < NUM_SECTOR; b++) begin
      o_bank_valid[b]          = t4_valid_r && (t4_act_r.access[b] || t4_act_r.evict[b]);
      bank_cmd[b]              = '0;
      bank_cmd[b].row          = row_of(t4_set, t4_act_r.way);
      bank_cmd[b].op           = t4_act_r.access_op;
      bank_cmd[b].line         = t4_op_r.hdr.line;
      bank_cmd[b].sector_valid = t4_act_r.sector_valid[b];
      bank_cmd[b].dirty_valid  = t4_act_r.dirty_valid[b];
      bank_cmd[b].byte_mask    = t4_op_r.hdr.byte_mask;
      bank_cmd[b].amo_op       = t4_op_r.hdr.amo_op;
      bank_cmd[b].amo_64       = t4_op_r.hdr.amo_64;
      bank_cmd[b].rsp          = rsp_base;
      bank_cmd[b].rsp.sector   = SECTOR_IDX_W'(b);
      case (t4_act_r.access_op)
        BANK_WRITE:  bank_cmd[b].rsp.kind = XRSP_ACK;
        BANK_ATOMIC: bank_cmd[b].rsp.kind = XRSP_ATOMIC;
        default:     bank_cmd[b].rsp.kind = XRSP_DATA;
      endcase
      if (t4_act_r.evict[b]) begin
        bank_cmd[b].op           = BANK_EVICT;
        bank_cmd[b].row          = row_of(t4_set, t4_act_r.victim);
        bank_cmd[b].line         = t4_evict_line;
        bank_cmd[b].sector_valid = 1'b1;
        bank_cmd[b].dirty_valid  = 1'b1;
        bank_cmd[b].wbb_idx      = i_wb_alloc_idx;
      end
    end
  end

  // Write data joins the commands outside this stage
  for (genvar b = 0; b < NUM_SECTOR; b++) begin : g_bank_ctl
    assign o_bank_ctl[b] = bank_cmd[b][$bits(bank_cmd_t)-1:SECTOR_W];
  end

  assign o_wb_alloc_valid       = t4_valid_r && t4_act_r.wb_alloc;
  assign o_wb_alloc.line        = t4_evict_line;
  assign o_wb_alloc.sector_mask = t4_act_r.evict;
  assign o_wb_alloc.bucket      = bucket_of(t4_evict_line);

  // ---------------------------------------------------------------------------
  // T4 direct responses, MSHR commands and queue actions
  // ---------------------------------------------------------------------------
  always_comb begin
    o_drsp_hdr        = rsp_base;
    o_drsp_hdr.kind   = t4_act_r.drsp_kind;
    o_drsp_hdr.sector = t4_act_r.drsp_sector;
    o_drsp_hdr.err    = (t4_act_r.drsp_kind == XRSP_TOKEN) ? ERR_NONE : ERR_DATA;
    if (t4_act_r.tok_pop) begin
      o_drsp_hdr.dst   = i_tok_dst;
      o_drsp_hdr.txn   = i_tok_txn;
      o_drsp_hdr.token = TOKEN_SYS_ACQ;
    end
  end

  assign o_drsp_valid = t4_valid_r && t4_act_r.drsp;

  always_comb begin
    o_mcmd      = t4_act_r.mcmd;
    o_mcmd.line = t4_op_r.hdr.line;
    o_mcmd.part = t4_op_r.hdr.part;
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
  assign t3_follows_t4 = (i_t3_op.src == OPSRC_REPLAY) && (t4_op_r.src == OPSRC_REPLAY) &&
      (t4_op_r.hdr.kind == XREQ_LOAD) && (i_t3_op.mshr == t4_op_r.mshr);

  a_same_set_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_t3_valid && uses_set(
      i_t3_op.src, i_t3_op.hdr.kind
  ) && t4_set_user && !t3_follows_t4) |-> (set_of(
      i_t3_op.hdr.line
  ) != t4_set));
  // The load ahead either pops, leaving the row the follower computes, or
  // squashes it
  a_follow_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_t3_valid && t4_valid_r && t3_follows_t4) |->
      (t4_act_r.mcmd_valid && ((t4_act_r.mcmd.kind == MCMD_POP) || replay_squash)));
  a_bank_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t4_valid_r |-> ((t4_act_r.access & t4_act_r.evict) == '0));
  a_wb_idx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_alloc_valid |-> (i_wb_free_cnt != '0));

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
      (i_t3_valid && t3_act.fresh) |->
      !(i_t3_row[t3_act.victim].lv && i_t3_row[t3_act.victim].pend));
`endif

endmodule
