// =============================================================================
// pbl_l1_mshr.sv
// L1 miss status registers, fill buffers and answers
// =============================================================================

module pbl_l1_mshr
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
#(
    parameter int NUM_MSHR = L1_MSHRS,
    parameter int IDX_W    = MSHR_IDX_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Lookup from P1, answered in P2
    input  logic       [ LINE_ADDR_W-1:0] i_lu_line,
    input  logic       [  NUM_SECTOR-1:0] i_lu_mask,
    output logic       [    NUM_MSHR-1:0] o_lu_match,
    output logic                          o_lu_open_valid,
    output logic       [       IDX_W-1:0] o_lu_open_idx,
    output logic                          o_lu_subset,
    // Entry state for P0 and P3
    output logic       [    NUM_MSHR-1:0] o_open,
    output logic       [    NUM_MSHR-1:0] o_complete,
    output logic       [    NUM_MSHR-1:0] o_full,
    output logic                          o_free_valid,
    output logic       [       IDX_W-1:0] o_free_idx,
    output logic       [         IDX_W:0] o_free_cnt,
    // Allocate, merge and close from P3
    input  logic                          i_alloc_valid,
    input  logic       [       IDX_W-1:0] i_alloc_idx,
    input  logic       [ LINE_ADDR_W-1:0] i_alloc_line,
    input  logic       [  NUM_SECTOR-1:0] i_alloc_mask,
    input  logic                          i_merge_valid,
    input  logic       [       IDX_W-1:0] i_merge_idx,
    input  l1_target_t                    i_target,
    input  logic       [    NUM_MSHR-1:0] i_close_mask,
    input  logic                          i_bump,
    // Fill flits
    input  logic                          i_fill_valid,
    input  logic       [       IDX_W-1:0] i_fill_idx,
    input  logic       [SECTOR_IDX_W-1:0] i_fill_sector,
    input  logic                          i_fill_err,
    input  logic       [    SECTOR_W-1:0] i_fill_data,
    // Install requests to P0, fill read at P2, done at P3
    output logic                          o_inst_valid,
    output logic       [       IDX_W-1:0] o_inst_idx,
    output logic       [ LINE_ADDR_W-1:0] o_inst_line,
    output logic       [  NUM_SECTOR-1:0] o_inst_mask,
    input  logic                          i_inst_pop,
    input  logic                          i_inst_rd,
    input  logic       [       IDX_W-1:0] i_inst_rd_idx,
    output logic       [      LINE_W-1:0] o_inst_rdata,
    input  logic                          i_inst_done,
    input  logic       [       IDX_W-1:0] i_inst_done_idx,
    // Answers to waiting warps
    output logic                          o_ans_valid,
    output l1_rsp_t                       o_ans,
    input  logic                          i_ans_grant,
    output logic                          o_idle
);

  localparam int TGT_ADDR_W = IDX_W + TARGET_IDX_W;
  localparam int TGT_W = $bits(l1_target_t);

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic       [    NUM_MSHR-1:0]                  valid_r;
  logic       [    NUM_MSHR-1:0]                  open_r;
  logic       [    NUM_MSHR-1:0]                  complete_r;
  logic       [    NUM_MSHR-1:0]                  answered_r;
  logic       [    NUM_MSHR-1:0]                  installed_r;
  logic       [    NUM_MSHR-1:0][LINE_ADDR_W-1:0] line_r;
  logic       [    NUM_MSHR-1:0][ NUM_SECTOR-1:0] req_r;
  logic       [    NUM_MSHR-1:0][ NUM_SECTOR-1:0] arrived_r;
  logic       [    NUM_MSHR-1:0][ NUM_SECTOR-1:0] err_r;
  logic       [    NUM_MSHR-1:0][MERGE_CNT_W-1:0] count_r;
  logic       [         IDX_W:0]                  free_cnt_r;

  logic       [    NUM_MSHR-1:0]                  valid_nxt;
  logic       [    NUM_MSHR-1:0]                  free_now;
  logic       [  NUM_SECTOR-1:0]                  fill_onehot;
  logic       [    NUM_MSHR-1:0][ NUM_SECTOR-1:0] missing;
  logic       [    NUM_MSHR-1:0][ NUM_SECTOR-1:0] last_sector;
  logic       [    NUM_MSHR-1:0]                  fill_done;
  logic                                           fill_last;
  logic       [         IDX_W:0]                  free_cnt_nxt;

  // Answer engine
  logic                                           ans_busy_r;
  logic       [       IDX_W-1:0]                  ans_idx_r;
  logic       [TARGET_IDX_W-1:0]                  ans_t_r;
  logic       [ MERGE_CNT_W-1:0]                  ans_cnt_r;
  logic                                           a1_valid_r;
  logic       [  NUM_SECTOR-1:0]                  a1_err_r;
  l1_rsp_t                                        a1_ans;
  logic                                           skid_valid_r;
  l1_rsp_t                                        skid_r;
  logic                                           ans_issue;
  logic                                           ans_last;
  logic                                           ans_free;
  logic                                           ans_load;
  logic                                           take_ok;
  logic                                           fill_take;
  logic                                           done_push;
  logic       [       IDX_W-1:0]                  load_idx;
  logic       [ MERGE_CNT_W-1:0]                  load_cnt;

  // Queues
  logic                                           done_empty;
  logic                                           done_full;
  logic       [       IDX_W-1:0]                  done_head;
  logic                                           done_pop;
  logic                                           inst_empty;
  logic                                           inst_full;
  logic       [         IDX_W:0]                  done_count;
  logic       [         IDX_W:0]                  inst_count;

  // RAM ports
  logic                                           tgt_wen;
  logic       [  TGT_ADDR_W-1:0]                  tgt_waddr;
  logic       [  TGT_ADDR_W-1:0]                  tgt_raddr;
  logic       [       TGT_W-1:0]                  tgt_rdata;
  l1_target_t                                     a1_target;
  logic       [      LINE_W-1:0]                  ans_rdata;
  logic       [      LINE_W-1:0]                  ans_masked;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // The compare runs in P1 and its result is registered for P2. The allocation
  // made in this cycle is included, and the match vector is masked with the
  // valid bits in P2, so an entry freed meanwhile does not match.
  logic       [    NUM_MSHR-1:0]                  lu_present;
  logic       [    NUM_MSHR-1:0]                  lu_match;
  logic       [    NUM_MSHR-1:0]                  lu_open;
  logic       [    NUM_MSHR-1:0]                  lu_subset;
  logic                                           lu_alloc_hit;
  logic       [    NUM_MSHR-1:0]                  lu_match_r;
  logic                                           lu_open_valid_r;
  logic       [       IDX_W-1:0]                  lu_open_idx_r;
  logic                                           lu_subset_r;
  logic       [       IDX_W-1:0]                  lu_open_idx;

  assign lu_alloc_hit = i_alloc_valid && (i_alloc_line == i_lu_line);

  always_comb begin
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      lu_present[idx] = valid_r[idx] && (line_r[idx] == i_lu_line);
      lu_match[idx]   = lu_present[idx];
      lu_open[idx]    = lu_present[idx] && open_r[idx] && !complete_r[idx];
      lu_subset[idx]  = ((i_lu_mask & ~req_r[idx]) == '0);
    end

    // The allocation closes every older entry of its line, so it is the only
    // open candidate.
    if (lu_alloc_hit) begin
      lu_match[i_alloc_idx]  = 1'b1;
      lu_open                = '0;
      lu_open[i_alloc_idx]   = 1'b1;
      lu_subset[i_alloc_idx] = ((i_lu_mask & ~i_alloc_mask) == '0);
    end

    // at most one open candidate, so the index is an OR of the set bits
    lu_open_idx = '0;
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      if (lu_open[idx]) lu_open_idx = lu_open_idx | IDX_W'(idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lu_match_r      <= '0;
      lu_open_valid_r <= 1'b0;
    end else begin
      lu_match_r      <= lu_match;
      lu_open_valid_r <= (lu_open != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    lu_open_idx_r <= lu_open_idx;
    lu_subset_r   <= ((lu_open & lu_subset) != '0);
  end

  assign o_lu_match      = lu_match_r & valid_r;
  assign o_lu_open_valid = lu_open_valid_r;
  assign o_lu_open_idx   = lu_open_idx_r;
  assign o_lu_subset     = lu_subset_r;

  always_comb begin
    o_free_valid = 1'b0;
    o_free_idx   = '0;
    for (int idx = NUM_MSHR - 1; idx >= 0; idx--) begin
      if (!valid_r[idx]) begin
        o_free_valid = 1'b1;
        o_free_idx   = IDX_W'(idx);
      end
    end
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      o_full[idx] = (count_r[idx] == MERGE_CNT_W'(L1_MERGE));
    end
  end

  assign o_open      = open_r;
  assign o_complete  = complete_r;
  assign o_free_cnt  = free_cnt_r;

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------
  assign fill_onehot = NUM_SECTOR'(1) << i_fill_sector;
  assign free_now    = valid_r & answered_r & installed_r;

  // The sector whose fill would complete each entry is worked out from the
  // registers, so the fill port only decodes its index and picks one bit.
  // The queue pushes hang off the OR of the picked bits.
  always_comb begin
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      missing[idx] = req_r[idx] & ~arrived_r[idx];
      for (int sec = 0; sec < NUM_SECTOR; sec++) begin
        last_sector[idx][sec] = ((missing[idx] & ~(NUM_SECTOR'(1) << sec)) == '0);
      end
      fill_done[idx] = i_fill_valid && (i_fill_idx == IDX_W'(idx)) &&
          last_sector[idx][i_fill_sector];
    end
  end

  assign fill_last = (fill_done != '0);

  always_comb begin
    valid_nxt = valid_r & ~free_now;
    if (i_alloc_valid) valid_nxt[i_alloc_idx] = 1'b1;
    free_cnt_nxt = '0;
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      free_cnt_nxt = free_cnt_nxt + (IDX_W + 1)'(!valid_nxt[idx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      open_r      <= '0;
      complete_r  <= '0;
      answered_r  <= '0;
      installed_r <= '0;
      free_cnt_r  <= (IDX_W + 1)'(NUM_MSHR);
    end else begin
      valid_r    <= valid_nxt;
      free_cnt_r <= free_cnt_nxt;

      // close and bump
      if (i_bump) begin
        open_r <= '0;
      end else begin
        open_r <= open_r & ~i_close_mask;
      end

      // fill arrival
      complete_r <= complete_r | fill_done;

      // answers and install
      if (ans_issue && ans_last) answered_r[ans_idx_r] <= 1'b1;
      if (i_inst_done) installed_r[i_inst_done_idx] <= 1'b1;

      // allocation
      if (i_alloc_valid) begin
        open_r[i_alloc_idx]      <= !i_bump;
        complete_r[i_alloc_idx]  <= 1'b0;
        answered_r[i_alloc_idx]  <= 1'b0;
        installed_r[i_alloc_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      arrived_r[i_fill_idx] <= arrived_r[i_fill_idx] | fill_onehot;
      err_r[i_fill_idx]     <= err_r[i_fill_idx] | (i_fill_err ? fill_onehot : '0);
    end
    if (i_merge_valid) begin
      count_r[i_merge_idx] <= count_r[i_merge_idx] + 1'b1;
    end
    if (i_alloc_valid) begin
      line_r[i_alloc_idx]    <= i_alloc_line;
      req_r[i_alloc_idx]     <= i_alloc_mask;
      arrived_r[i_alloc_idx] <= '0;
      err_r[i_alloc_idx]     <= '0;
      count_r[i_alloc_idx]   <= MERGE_CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Target lists
  // ---------------------------------------------------------------------------
  assign tgt_wen = i_alloc_valid || i_merge_valid;
  assign tgt_waddr = i_alloc_valid ? {i_alloc_idx, TARGET_IDX_W'(0)}
                                   : {i_merge_idx, count_r[i_merge_idx][TARGET_IDX_W-1:0]};
  assign tgt_raddr = {ans_idx_r, ans_t_r};

  pbl_sram_2p #(
      .DEPTH(NUM_MSHR * L1_MERGE),
      .WIDTH(TGT_W)
  ) u_targets (
      .i_clk  (i_clk),
      .i_ren  (ans_issue),
      .i_raddr(tgt_raddr),
      .o_rdata(tgt_rdata),
      .i_wen  (tgt_wen),
      .i_waddr(tgt_waddr),
      .i_wdata(i_target)
  );

  // ---------------------------------------------------------------------------
  // Fill buffers
  // ---------------------------------------------------------------------------
  // Answers and installs each read a whole line in one cycle, so the buffer is
  // kept twice and neither reader can disturb the other's held output.
  for (genvar col = 0; col < NUM_SECTOR; col++) begin : g_fill
    pbl_sram_2p #(
        .DEPTH(NUM_MSHR),
        .WIDTH(SECTOR_W)
    ) u_fill_ans (
        .i_clk  (i_clk),
        .i_ren  (ans_issue),
        .i_raddr(ans_idx_r),
        .o_rdata(ans_rdata[col*SECTOR_W+:SECTOR_W]),
        .i_wen  (i_fill_valid && (i_fill_sector == SECTOR_IDX_W'(col))),
        .i_waddr(i_fill_idx),
        .i_wdata(i_fill_data)
    );

    pbl_sram_2p #(
        .DEPTH(NUM_MSHR),
        .WIDTH(SECTOR_W)
    ) u_fill_inst (
        .i_clk  (i_clk),
        .i_ren  (i_inst_rd),
        .i_raddr(i_inst_rd_idx),
        .o_rdata(o_inst_rdata[col*SECTOR_W+:SECTOR_W]),
        .i_wen  (i_fill_valid && (i_fill_sector == SECTOR_IDX_W'(col))),
        .i_waddr(i_fill_idx),
        .i_wdata(i_fill_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Completion queues
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(NUM_MSHR)
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (done_push),
      .i_data (i_fill_idx),
      .i_pop  (done_pop),
      .o_data (done_head),
      .o_empty(done_empty),
      .o_full (done_full),
      .o_count(done_count)
  );

  pbl_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(NUM_MSHR)
  ) u_inst_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fill_last),
      .i_data (i_fill_idx),
      .i_pop  (i_inst_pop),
      .o_data (o_inst_idx),
      .o_empty(inst_empty),
      .o_full (inst_full),
      .o_count(inst_count)
  );

  assign o_inst_valid = !inst_empty;
  assign o_inst_line = line_r[o_inst_idx];
  assign o_inst_mask = req_r[o_inst_idx] & ~err_r[o_inst_idx];

  // ---------------------------------------------------------------------------
  // Answer engine
  // ---------------------------------------------------------------------------
  // The engine holds the MSHR being answered and its count in registers, so
  // the RAM reads come from local state alone and the SM ready and response
  // grant never reach them. An MSHR completed by the current fill is taken
  // straight from the fill when the done queue is empty, to save a cycle.
  // An answer in a1 that is not granted in the cycle of the next read moves
  // to the skid register, and no read is made while the skid register is full.
  assign ans_issue = ans_busy_r && !skid_valid_r;
  assign ans_last = ((MERGE_CNT_W'(ans_t_r) + 1'b1) == ans_cnt_r);
  assign ans_free = !ans_busy_r || (ans_issue && ans_last);
  assign done_pop = ans_free && !done_empty;
  assign take_ok = ans_free && done_empty;

  // fill_last arrives late, so it is the last term of each gate
  assign fill_take = take_ok && fill_last;
  assign done_push = !take_ok && fill_last;
  assign ans_load = done_pop || fill_take;
  assign load_idx = done_empty ? i_fill_idx : done_head;

  // A load that merges in the cycle of the last fill is answered from it.
  // While the done queue is empty the count is loaded only by fill_take, so
  // the increment needs done_empty alone and stays off the completion decode.
  assign load_cnt  = count_r[load_idx] +
      MERGE_CNT_W'(done_empty && i_merge_valid && (i_merge_idx == i_fill_idx));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_busy_r   <= 1'b0;
      a1_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (ans_load) begin
        ans_busy_r <= 1'b1;
      end else if (ans_issue && ans_last) begin
        ans_busy_r <= 1'b0;
      end

      if (ans_issue) begin
        a1_valid_r <= 1'b1;
      end else if (i_ans_grant && !skid_valid_r) begin
        a1_valid_r <= 1'b0;
      end

      if (skid_valid_r) begin
        skid_valid_r <= !i_ans_grant;
      end else begin
        skid_valid_r <= ans_issue && a1_valid_r && !i_ans_grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ans_load) begin
      ans_idx_r <= load_idx;
      ans_t_r   <= '0;
      ans_cnt_r <= load_cnt;
    end else if (ans_issue) begin
      ans_t_r <= ans_t_r + 1'b1;
    end
    if (ans_issue) a1_err_r <= err_r[ans_idx_r];
    // The skid register follows a1 while it is empty, so that its enables
    // hang off one flop rather than the issue and grant logic.
    if (!skid_valid_r) skid_r <= a1_ans;
  end

  // a1 answer from the RAM outputs
  assign a1_target = l1_target_t'(tgt_rdata);

  always_comb begin
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      ans_masked[sec*SECTOR_W+:SECTOR_W] =
          a1_target.sector_mask[sec] ? ans_rdata[sec*SECTOR_W+:SECTOR_W] : '0;
    end
  end

  assign a1_ans.rsp.op = SM_LOAD;
  assign a1_ans.rsp.warp = a1_target.warp;
  assign a1_ans.rsp.tag = a1_target.tag;
  assign a1_ans.rsp.err = ((a1_err_r & a1_target.sector_mask) != '0) ? ERR_DATA : ERR_NONE;
  assign a1_ans.rsp.data = ans_masked;
  assign a1_ans.counted = 1'b1;
  assign a1_ans.phase = a1_target.phase;

  // The skid register is only ever full beside a full a1, and it is older.
  assign o_ans_valid = a1_valid_r;
  assign o_ans = skid_valid_r ? skid_r : a1_ans;

  assign o_idle = (valid_r == '0) && !a1_valid_r && (done_count == '0) && (inst_count == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[i_alloc_idx]);
  a_alloc_merge_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_merge_valid));
  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid |-> (valid_r[i_merge_idx] && open_r[i_merge_idx] &&
                         !complete_r[i_merge_idx] && !o_full[i_merge_idx]));
  a_fill_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (valid_r[i_fill_idx] && !complete_r[i_fill_idx]));
  a_fill_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> ((req_r[i_fill_idx] & ~arrived_r[i_fill_idx] & fill_onehot) != '0));
  a_one_open_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      lu_present & open_r & ~complete_r
  ));
  a_inst_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_done |-> (valid_r[i_inst_done_idx] && complete_r[i_inst_done_idx]));
  a_ans_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_issue |-> (valid_r[ans_idx_r] && complete_r[ans_idx_r] && !answered_r[ans_idx_r]));
  a_queues_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_last |->
      (!done_full && !inst_full));
  a_ans_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (a1_valid_r && !i_ans_grant) |=> (a1_valid_r && $stable(
      o_ans
  )));
  a_skid_beside_a1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> a1_valid_r);
  a_ans_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_busy_r |-> (ans_cnt_r == count_r[ans_idx_r]));
  a_ans_no_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ans_busy_r && i_merge_valid) |-> (i_merge_idx != ans_idx_r));

  // Answers issued and not yet granted, in issue order. Each is copied from
  // a1 in the cycle after its issue and must reach the port once, unchanged.
  localparam int EXP_DEPTH = 4;

  l1_rsp_t       exp_q_r   [EXP_DEPTH];
  logic    [1:0] exp_rd_r;
  logic    [1:0] exp_wr_r;
  logic    [2:0] exp_cnt_r;
  logic          exp_new_r;
  logic    [2:0] exp_held;
  l1_rsp_t       exp_head;

  assign exp_held = exp_cnt_r + 3'(exp_new_r);
  assign exp_head = (exp_cnt_r != '0) ? exp_q_r[exp_rd_r] : a1_ans;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_rd_r  <= '0;
      exp_wr_r  <= '0;
      exp_cnt_r <= '0;
      exp_new_r <= 1'b0;
    end else begin
      exp_new_r <= ans_issue;
      if (exp_new_r) exp_wr_r <= exp_wr_r + 1'b1;
      if (i_ans_grant) exp_rd_r <= exp_rd_r + 1'b1;
      exp_cnt_r <= exp_held - 3'(i_ans_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (exp_new_r) exp_q_r[exp_wr_r] <= a1_ans;
  end

  a_ans_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exp_held <= 3'd2);
  a_ans_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_valid == (exp_held != '0));
  a_ans_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_grant |-> (o_ans == exp_head));

  // Line ownership, merge limit, stale fills and answer counts. An entry is
  // stale once a bump has passed it since its allocation.
  logic [NUM_MSHR-1:0]                  stale_r;
  logic [NUM_MSHR-1:0][MERGE_CNT_W-1:0] issued_r;
  logic                                 open_lines_ok;
  logic                                 merge_limit_ok;
  logic                                 answers_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (i_bump) stale_r <= '1;
      if (i_alloc_valid) stale_r[i_alloc_idx] <= i_bump;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ans_issue) issued_r[ans_idx_r] <= issued_r[ans_idx_r] + 1'b1;
    if (i_alloc_valid) issued_r[i_alloc_idx] <= '0;
  end

  always_comb begin
    open_lines_ok  = 1'b1;
    merge_limit_ok = 1'b1;
    answers_ok     = 1'b1;
    for (int idx = 0; idx < NUM_MSHR; idx++) begin
      if (free_now[idx] && (issued_r[idx] != count_r[idx])) answers_ok = 1'b0;
      if (valid_r[idx] && (count_r[idx] > MERGE_CNT_W'(L1_MERGE))) merge_limit_ok = 1'b0;
      for (int other = idx + 1; other < NUM_MSHR; other++) begin
        if (valid_r[idx] && open_r[idx] && !complete_r[idx] && valid_r[other] &&
            open_r[other] && !complete_r[other] && (line_r[idx] == line_r[other]))
          open_lines_ok = 1'b0;
      end
    end
  end

  a_open_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_lines_ok);
  a_merge_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_limit_ok);
  a_stale_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stale_r & open_r) == '0);
  a_stale_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_done |-> !(stale_r[i_inst_done_idx] && open_r[i_inst_done_idx]));
  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_issue |-> (issued_r[ans_idx_r] < count_r[ans_idx_r]));
  a_answer_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answers_ok);
`endif

endmodule
