// =============================================================================
// pbl_l2_mshr_lists.sv
// Slice MSHR target pool, target lists and stream pointer
// =============================================================================

module pbl_l2_mshr_lists
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int NUM_MSHR  = L2_MSHRS,
    parameter int NUM_TGT   = 128,
    parameter int MSHR_W    = $clog2(NUM_MSHR),
    parameter int TGT_IDX_W = $clog2(NUM_TGT)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic       [NUM_MSHR-1:0] i_busy,
    // Commands from T4, decoded here so that no command path crosses the
    // table first
    input  logic                      i_cmd_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  mshr_cmd_t                 i_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  xreq_flit_t                i_cmd_flit,
    input  logic       [  MSHR_W-1:0] i_free_idx,
    // Target count query at T3
    input  logic       [  MSHR_W-1:0] i_query_idx,
    output logic                      o_query_last,
    output logic       [ TGT_IDX_W:0] o_tgt_free_cnt,
    // Stream state from the table flops, and the marks of a SYS_ACQ token
    input  logic                      i_start,
    input  logic                      i_cur_valid,
    input  logic       [  MSHR_W-1:0] i_cur_idx,
    input  logic                      i_staged,
    input  logic       [  MSHR_W-1:0] i_staged_idx,
    input  logic                      i_stage_accept,
    input  logic       [NUM_MSHR-1:0] i_mark_set,
    output logic                      o_cur_ptr_valid,
    output logic       [NUM_MSHR-1:0] o_count_one,
    output xreq_flit_t                o_tgt_flit,
    output logic                      o_tgt_early
);

  localparam int TCNT_W = TGT_IDX_W + 1;
  localparam int FLIT_W = $bits(xreq_flit_t);

  // ---------------------------------------------------------------------------
  // Lists and pool
  // ---------------------------------------------------------------------------
  logic [ NUM_MSHR-1:0][TGT_IDX_W-1:0] head_r;
  logic [ NUM_MSHR-1:0][TGT_IDX_W-1:0] tail_r;
  logic [ NUM_MSHR-1:0][   TCNT_W-1:0] tcount_r;
  logic [  NUM_TGT-1:0]                tgt_free_r;
  logic [  NUM_TGT-1:0][TGT_IDX_W-1:0] next_r;
  logic [TGT_IDX_W-1:0]                tgt_free_idx;
  logic [TGT_IDX_W-1:0]                tgt_pick;
  logic [TGT_IDX_W-1:0]                pick_any;
  logic [TGT_IDX_W-1:0]                pick_other;
  logic [  NUM_TGT-1:0]                pick_vec        [2];
  logic [TGT_IDX_W-1:0]                pick_idx        [2];
  logic [ NUM_MSHR-1:0]                count_one;
  logic [ NUM_MSHR-1:0]                count_two;
  logic                                tgt_take;
  logic [   TCNT_W-1:0]                tgt_free_cnt_r;

  // Pop of the previous cycle, applied to the head and the pool now
  logic                                pop_valid_r;
  logic [   MSHR_W-1:0]                pop_mshr_r;
  logic [TGT_IDX_W-1:0]                pop_slot;

  // Command decode
  logic                                cmd_alloc;
  logic                                cmd_join;
  logic                                cmd_pop;
  logic                                cmd_stop;
  logic [   MSHR_W-1:0]                cmd_mshr;
  logic [   MSHR_W-1:0]                cmd_idx;

  // Stream pointer
  logic [TGT_IDX_W-1:0]                cur_ptr_r;
  logic                                cur_ptr_valid_r;
  logic [TGT_IDX_W-1:0]                load_ptr;
  logic [   FLIT_W-1:0]                tgt_rdata;
  logic                                cur_end;
  logic                                stage_free;
  logic                                stage_load;

  // Targets recorded by a SYS_ACQ mark, and the place of the next load
  logic [ NUM_MSHR-1:0][   TCNT_W-1:0] pre_r;
  logic [   TCNT_W-1:0]                place_r;
  logic [   TCNT_W-1:0]                load_place;
  logic [   TCNT_W-1:0]                load_pre;
  logic                                early_r;

  assign cmd_alloc = i_cmd_valid && (i_cmd.kind == MCMD_ALLOC);
  assign cmd_join = i_cmd_valid && (i_cmd.kind == MCMD_JOIN);
  assign cmd_pop = i_cmd_valid && (i_cmd.kind == MCMD_POP);
  assign cmd_stop = i_cmd_valid && ((i_cmd.kind == MCMD_AGAIN) || (i_cmd.kind == MCMD_REARM));
  assign cmd_mshr = MSHR_W'(i_cmd.mshr);
  assign cmd_idx = cmd_alloc ? i_free_idx : cmd_mshr;
  assign tgt_take = cmd_alloc || cmd_join;

  // A free slot is found one cycle ahead, skipping the slot taken now, so that
  // T4 uses a registered index. Both candidates come from flops, and the take
  // from T4 only selects between them.

  // Lowest free slot, zero when none is free
  assign pick_vec[0] = tgt_free_r;
  assign pick_vec[1] = tgt_free_r & ~(NUM_TGT'(1) << tgt_free_idx);

  for (genvar tree = 0; tree < 2; tree++) begin : g_pick
    pbl_lowest_set #(
        .N    (NUM_TGT),
        .IDX_W(TGT_IDX_W)
    ) u_pick (
        .i_vec  (pick_vec[tree]),
        .o_valid(),
        .o_idx  (pick_idx[tree])
    );
  end

  assign pick_any   = pick_idx[0];
  assign pick_other = pick_idx[1];

  assign tgt_pick   = tgt_take ? pick_other : pick_any;

  always_ff @(posedge i_clk) begin
    tgt_free_idx <= tgt_pick;
  end

  // The count of a pop changes at once, because the table frees the MSHR
  // from it. The head and the pool follow a cycle later, which keeps the two
  // list lookups of a pop off the path from T4. No later read of the head
  // needs it sooner, because an MSHR that pops starts no stream in the next
  // cycle.
  assign pop_slot = head_r[pop_mshr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_valid_r <= 1'b0;
    end else begin
      pop_valid_r <= cmd_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_pop) pop_mshr_r <= cmd_mshr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tgt_free_r     <= '1;
      tgt_free_cnt_r <= TCNT_W'(NUM_TGT);
      for (int m = 0; m < NUM_MSHR; m++) tcount_r[m] <= '0;
    end else begin
      tgt_free_cnt_r <= tgt_free_cnt_r - TCNT_W'(tgt_take) + TCNT_W'(pop_valid_r);
      if (pop_valid_r) begin
        head_r[pop_mshr_r]   <= next_r[pop_slot];
        tgt_free_r[pop_slot] <= 1'b1;
      end
      if (cmd_alloc) begin
        head_r[cmd_idx]          <= tgt_free_idx;
        tail_r[cmd_idx]          <= tgt_free_idx;
        tcount_r[cmd_idx]        <= TCNT_W'(1);
        tgt_free_r[tgt_free_idx] <= 1'b0;
      end
      if (cmd_join) begin
        next_r[tail_r[cmd_idx]]  <= tgt_free_idx;
        tail_r[cmd_idx]          <= tgt_free_idx;
        tcount_r[cmd_idx]        <= tcount_r[cmd_idx] + 1'b1;
        tgt_free_r[tgt_free_idx] <= 1'b0;
      end
      if (cmd_pop) tcount_r[cmd_idx] <= tcount_r[cmd_idx] - 1'b1;
    end
  end

  // Counts are compared before the index select, so that the ports from T3
  // and T4 pass only a one-bit select
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      count_one[m] = (tcount_r[m] == TCNT_W'(1));
      count_two[m] = (tcount_r[m] == TCNT_W'(2));
    end
  end

  assign o_count_one = count_one;
  assign o_tgt_free_cnt = tgt_free_cnt_r;

  // A replay in T3 can sit directly behind a target of its own MSHR that
  // pops in T4 now
  assign o_query_last = count_one[i_query_idx] ||
      (count_two[i_query_idx] && cmd_pop && (cmd_mshr == i_query_idx));

  pbl_sram_2p #(
      .DEPTH(NUM_TGT),
      .WIDTH(FLIT_W)
  ) u_tgt_ram (
      .i_clk  (i_clk),
      .i_ren  (stage_load),
      .i_raddr(load_ptr),
      .o_rdata(tgt_rdata),
      .i_wen  (tgt_take),
      .i_waddr(tgt_free_idx),
      .i_wdata(i_cmd_flit)
  );

  assign o_tgt_flit = tgt_rdata;

  // ---------------------------------------------------------------------------
  // Stream pointer
  // ---------------------------------------------------------------------------
  // The table makes the same stream decisions from the same terms. Both
  // sides compute them, so that no path crosses between the two twice.
  assign cur_end = i_cur_valid && (cmd_mshr == i_cur_idx) &&
      (cmd_stop || (cmd_pop && count_one[cmd_mshr]));
  assign stage_free = !i_staged || i_stage_accept || (cmd_stop && (cmd_mshr == i_staged_idx));
  assign stage_load = i_start || (stage_free && i_cur_valid && !cur_end && cur_ptr_valid_r);

  // The registered start reads the head of the stream's list. A target
  // joining the list behind the last staged one becomes the next to stage.
  assign load_ptr = i_start ? head_r[i_cur_idx] : cur_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_ptr_valid_r <= 1'b0;
    end else begin
      if (stage_load) begin
        cur_ptr_valid_r <= (load_ptr != tail_r[i_cur_idx]);
        cur_ptr_r       <= next_r[load_ptr];
      end
      if (cmd_join && (cmd_idx == i_cur_idx) && stage_load && (load_ptr == tail_r[i_cur_idx])) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
      if (cmd_join && i_cur_valid && !cur_end && (cmd_idx == i_cur_idx) && !stage_load &&
          !cur_ptr_valid_r) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
    end
  end

  assign o_cur_ptr_valid = cur_ptr_valid_r;

  // ---------------------------------------------------------------------------
  // Targets before a SYS_ACQ mark
  // ---------------------------------------------------------------------------
  // A token reaches T4 alone, so no target joins or pops in the cycle of its
  // mark, and the count then is the number of targets that joined before it.
  // Pops take from the head, so the recorded targets stay the first ones.
  // The place of a loaded target counts the stream's targets loaded and not
  // yet popped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHR; m++) pre_r[m] <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (i_mark_set[m]) pre_r[m] <= tcount_r[m];
      end
      if (cmd_pop && (pre_r[cmd_mshr] != '0)) pre_r[cmd_mshr] <= pre_r[cmd_mshr] - 1'b1;
      if (cmd_alloc) pre_r[cmd_idx] <= '0;
    end
  end

  assign load_place = i_start ? '0 : place_r;
  assign load_pre   = i_mark_set[i_cur_idx] ? tcount_r[i_cur_idx] : pre_r[i_cur_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r <= '0;
    end else begin
      place_r <= load_place + TCNT_W'(stage_load) -
          TCNT_W'(i_cur_valid && cmd_pop && (cmd_mshr == i_cur_idx) && !i_start);
    end
  end

  // A staged target is in the list, so a token that marks its MSHR while it
  // waits for T0 comes after it
  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      early_r <= (load_place < load_pre);
    end else if (i_staged && i_mark_set[i_staged_idx]) begin
      early_r <= 1'b1;
    end
  end

  assign o_tgt_early = early_r || (i_staged && i_mark_set[i_staged_idx]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tgt_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tgt_take |-> tgt_free_r[tgt_free_idx]);
  a_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tgt_take |-> (tgt_free_cnt_r != '0));
  a_join_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_join |-> i_busy[cmd_idx]);
  a_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_mark_set != '0) |-> !i_cmd_valid);
  a_place_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_load && i_cur_valid) |-> (load_place < tcount_r[i_cur_idx]));

  // Nothing lost or duplicated: the target count matches the table
  localparam int HELD_W = TCNT_W + MSHR_W;

  logic [HELD_W-1:0] held_count;

  always_comb begin
    held_count = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (i_busy[m]) held_count = held_count + HELD_W'(tcount_r[m]);
    end
  end

  a_tgt_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tgt_free_cnt_r) == $countones(
      tgt_free_r
  ));
  a_tgt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(tgt_free_cnt_r) + int'(held_count) + int'(pop_valid_r)) == NUM_TGT);
  a_pop_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r |-> !tgt_free_r[pop_slot]);
  a_pop_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !(pop_valid_r && (pop_mshr_r == i_cur_idx)));
  a_pop_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pop_valid_r && cmd_alloc) |-> (cmd_idx != pop_mshr_r));
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_tcount
    a_busy_has_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy[m] == (tcount_r[m] != '0));
    a_pre_in_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_r[m] <= tcount_r[m]);
  end
`endif

endmodule
