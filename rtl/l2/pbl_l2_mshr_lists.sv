// =============================================================================
// pbl_l2_mshr_lists.sv
// Slice MSHR target pool, target lists and stream pointer
// =============================================================================

module pbl_l2_mshr_lists
  import pbl_pkg::*;
#(
    parameter int NUM_MSHR  = L2_MSHRS,
    parameter int NUM_TGT   = 128,
    parameter int MSHR_W    = $clog2(NUM_MSHR),
    parameter int TGT_IDX_W = $clog2(NUM_TGT)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic       [NUM_MSHR-1:0] i_busy,
    // Commands from T4
    input  logic                      i_alloc,
    input  logic                      i_join,
    input  logic                      i_pop,
    input  logic       [  MSHR_W-1:0] i_cmd_idx,
    input  xreq_flit_t                i_cmd_flit,
    output logic                      o_pop_last,
    // Target count query at T3
    input  logic       [  MSHR_W-1:0] i_query_idx,
    output logic                      o_query_last,
    output logic       [ TGT_IDX_W:0] o_tgt_free_cnt,
    // Stream of the MSHR whose targets replay
    input  logic                      i_start_stream,
    input  logic       [  MSHR_W-1:0] i_start_idx,
    input  logic                      i_stage_load,
    input  logic       [  MSHR_W-1:0] i_load_idx,
    input  logic                      i_cur_valid,
    input  logic                      i_cur_end,
    input  logic       [  MSHR_W-1:0] i_cur_idx,
    output logic                      o_cur_ptr_valid,
    output logic                      o_cur_one,
    output xreq_flit_t                o_tgt_flit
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

  // Stream pointer
  logic [TGT_IDX_W-1:0]                cur_ptr_r;
  logic                                cur_ptr_valid_r;
  logic [TGT_IDX_W-1:0]                load_ptr;
  logic [   FLIT_W-1:0]                tgt_rdata;
  logic [   MSHR_W-1:0]                one_idx;
  logic [   TCNT_W-1:0]                one_count;
  logic                                cur_one_r;

  assign tgt_take = i_alloc || i_join;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tgt_free_r     <= '1;
      tgt_free_cnt_r <= TCNT_W'(NUM_TGT);
      for (int m = 0; m < NUM_MSHR; m++) tcount_r[m] <= '0;
    end else begin
      if (i_alloc) begin
        head_r[i_cmd_idx]        <= tgt_free_idx;
        tail_r[i_cmd_idx]        <= tgt_free_idx;
        tcount_r[i_cmd_idx]      <= TCNT_W'(1);
        tgt_free_r[tgt_free_idx] <= 1'b0;
        tgt_free_cnt_r           <= tgt_free_cnt_r - 1'b1;
      end
      if (i_join) begin
        next_r[tail_r[i_cmd_idx]] <= tgt_free_idx;
        tail_r[i_cmd_idx]         <= tgt_free_idx;
        tcount_r[i_cmd_idx]       <= tcount_r[i_cmd_idx] + 1'b1;
        tgt_free_r[tgt_free_idx]  <= 1'b0;
        tgt_free_cnt_r            <= tgt_free_cnt_r - 1'b1;
      end
      if (i_pop) begin
        head_r[i_cmd_idx]             <= next_r[head_r[i_cmd_idx]];
        tcount_r[i_cmd_idx]           <= tcount_r[i_cmd_idx] - 1'b1;
        tgt_free_r[head_r[i_cmd_idx]] <= 1'b1;
        tgt_free_cnt_r                <= tgt_free_cnt_r + 1'b1;
      end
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

  assign o_pop_last = count_one[i_cmd_idx];
  assign o_tgt_free_cnt = tgt_free_cnt_r;

  // A replay in T3 can sit directly behind a target of its own MSHR that
  // pops in T4 now
  assign o_query_last = count_one[i_query_idx] ||
      (count_two[i_query_idx] && i_pop && (i_cmd_idx == i_query_idx));

  pbl_sram_2p #(
      .DEPTH(NUM_TGT),
      .WIDTH(FLIT_W)
  ) u_tgt_ram (
      .i_clk  (i_clk),
      .i_ren  (i_stage_load),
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
  // A target joining the list behind the last staged one becomes the next to
  // stage
  assign load_ptr   = i_start_stream ? head_r[i_start_idx] : cur_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_ptr_valid_r <= 1'b0;
    end else begin
      if (i_stage_load) begin
        cur_ptr_valid_r <= (load_ptr != tail_r[i_load_idx]);
        cur_ptr_r       <= next_r[load_ptr];
      end
      if (i_join && (i_cmd_idx == i_load_idx) && i_stage_load &&
          (load_ptr == tail_r[i_load_idx])) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
      if (i_join && i_cur_valid && !i_cur_end && (i_cmd_idx == i_cur_idx) && !i_stage_load &&
          !cur_ptr_valid_r) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
    end
  end

  assign o_cur_ptr_valid = cur_ptr_valid_r;

  // The stream's MSHR holds one target. The flag is computed one cycle ahead
  // so that the count lookup by stream index stays off the path from the
  // table's release to the stream start and the target RAM address.
  always_comb begin
    one_idx   = i_start_stream ? i_start_idx : i_cur_idx;
    one_count = tcount_r[one_idx];
    if (i_cmd_idx == one_idx) begin
      if (i_alloc) one_count = TCNT_W'(1);
      if (i_join) one_count = one_count + 1'b1;
      if (i_pop) one_count = one_count - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_one_r <= 1'b0;
    end else begin
      cur_one_r <= (one_count == TCNT_W'(1));
    end
  end

  assign o_cur_one = cur_one_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tgt_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tgt_take |-> tgt_free_r[tgt_free_idx]);
  a_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tgt_take |-> (tgt_free_cnt_r != '0));
  a_join_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join |-> i_busy[i_cmd_idx]);
  a_cur_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cur_valid |-> (cur_one_r == (tcount_r[i_cur_idx] == TCNT_W'(1))));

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
      (int'(tgt_free_cnt_r) + int'(held_count)) == NUM_TGT);
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_tcount
    a_busy_has_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy[m] == (tcount_r[m] != '0));
  end
`endif

endmodule
