// =============================================================================
// pbl_l2_mshr.sv
// Slice MSHRs, target lists and replay source
// =============================================================================

module pbl_l2_mshr
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int NUM_MSHR   = L2_MSHRS,
    parameter int NUM_TGT    = TGT_DEPTH
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // Line lookup at T1
    input  logic       [       LINE_ADDR_W-1:0]                i_look_line,
    output logic       [          L2_MSHRS-1:0]                o_look_match,
    input  logic       [$clog2(SLICE_SETS)-1:0]                i_look_set,
    output logic       [           L2_WAYS-1:0]                o_look_ways,
    // Target count query at T3
    input  logic       [         L2_MSHR_W-1:0]                i_query_mshr,
    output logic                                               o_query_last,
    // Resources
    output logic       [         L2_MSHR_W-1:0]                o_free_idx,
    output logic       [           L2_MSHR_W:0]                o_free_cnt,
    output logic       [         TGT_CNT_W-1:0]                o_tgt_free_cnt,
    output logic       [          NUM_PART-1:0][  L2_MSHR_W:0] o_part_cnt,
    output logic                                               o_freed,
    // Commands from T4
    input  logic                                               i_cmd_valid,
    input  mshr_cmd_t                                          i_cmd,
    input  xreq_flit_t                                         i_cmd_flit,
    // Host-coherent path (variant I): the command is sent through the
    // system port, and a SYS_ACQ token has reached T4
    input  logic                                               i_cmd_direct,
    input  logic                                               i_tok_arrive,
    // Replays and fill completions toward T0
    output logic                                               o_stage_valid,
    output op_t                                                o_stage_op,
    output logic       [          SECTOR_W-1:0]                o_stage_data,
    input  logic                                               i_stage_accept,
    // Memory reads and fills
    output logic                                               o_mrd_valid,
    output mem_rd_t                                            o_mrd,
    output logic                                               o_mrd_hc,
    output logic                                               o_hc_wait,
    input  logic                                               i_mrd_ready,
    input  logic       [                   1:0]                i_rd_done_valid,
    input  logic       [                   1:0][L2_MSHR_W-1:0] i_rd_done_mshr,
    input  logic                                               i_fill_valid,
    input  fill_done_t                                         i_fill
);

  localparam int SET_W = $clog2(SLICE_SETS);
  localparam int MSHR_W = $clog2(NUM_MSHR);
  localparam int TGT_IDX_W = $clog2(NUM_TGT);

  // ---------------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------------
  logic       [   NUM_MSHR-1:0]             busy;
  logic       [   NUM_MSHR-1:0]             look_match;
  logic       [     MSHR_W-1:0]             free_idx;
  logic       [       MSHR_W:0]             free_cnt;
  logic       [    TGT_IDX_W:0]             tgt_free_cnt;
  logic       [   NUM_PART-1:0][  MSHR_W:0] part_cnt;
  logic                                     start;
  logic                                     cur_valid;
  logic       [     MSHR_W-1:0]             cur_idx;
  logic                                     staged;
  logic       [     MSHR_W-1:0]             staged_idx;
  logic       [   NUM_MSHR-1:0]             mark_set;
  logic                                     cur_ptr_valid;
  logic       [   NUM_MSHR-1:0]             count_one;
  logic       [     MSHR_W-1:0]             stage_idx;
  logic       [ NUM_SECTOR-1:0]             stage_arrived;
  logic       [ NUM_SECTOR-1:0]             stage_err;
  logic       [ NUM_SECTOR-1:0]             stage_done;
  logic                                     stage_hc;
  logic                                     stage_mark;
  logic                                     stage_early;
  logic       [   L2_WAY_W-1:0]             stage_way;
  xreq_flit_t                               stage_flit;
  logic       [     MSHR_W-1:0]             read_idx;
  logic       [     MSHR_W-1:0]             mrd_idx;
  logic       [ NUM_SECTOR-1:0]             mrd_fetch;
  logic       [ NUM_SECTOR-1:0]             mrd_dirty;
  logic       [LINE_ADDR_W-1:0]             mrd_line;
  logic       [   L2_WAY_W-1:0]             mrd_way;
  logic       [            1:0][MSHR_W-1:0] rd_done_mshr;

  logic                                     cmd_alloc;
  logic       [     MSHR_W-1:0]             cmd_idx;
  logic                                     freed;

  // Allocation for the lines; the table and the lists decode the command
  // themselves
  assign cmd_alloc = i_cmd_valid && (i_cmd.kind == MCMD_ALLOC);
  assign cmd_idx = cmd_alloc ? free_idx : MSHR_W'(i_cmd.mshr);

  assign rd_done_mshr[0] = MSHR_W'(i_rd_done_mshr[0]);
  assign rd_done_mshr[1] = MSHR_W'(i_rd_done_mshr[1]);

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  pbl_l2_mshr_table #(
      .NUM_MSHR(NUM_MSHR)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_busy         (busy),
      .o_free_idx     (free_idx),
      .o_free_cnt     (free_cnt),
      .o_part_cnt     (part_cnt),
      .o_freed        (freed),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_cmd_direct   (i_cmd_direct),
      .i_tok_arrive   (i_tok_arrive),
      .o_start        (start),
      .o_cur_valid    (cur_valid),
      .o_cur_idx      (cur_idx),
      .o_staged       (staged),
      .o_staged_idx   (staged_idx),
      .o_mark_set     (mark_set),
      .i_cur_ptr_valid(cur_ptr_valid),
      .i_count_one    (count_one),
      .o_stage_valid  (o_stage_valid),
      .o_stage_idx    (stage_idx),
      .o_stage_arrived(stage_arrived),
      .o_stage_err    (stage_err),
      .o_stage_done   (stage_done),
      .o_stage_hc     (stage_hc),
      .o_stage_mark   (stage_mark),
      .i_stage_accept (i_stage_accept),
      .o_read_idx     (read_idx),
      .o_mrd_valid    (o_mrd_valid),
      .o_mrd_idx      (mrd_idx),
      .o_mrd_fetch    (mrd_fetch),
      .o_mrd_dirty    (mrd_dirty),
      .o_mrd_hc       (o_mrd_hc),
      .o_hc_wait      (o_hc_wait),
      .i_mrd_ready    (i_mrd_ready),
      .i_rd_done_valid(i_rd_done_valid),
      .i_rd_done_mshr (rd_done_mshr),
      .i_fill_valid   (i_fill_valid),
      .i_fill         (i_fill)
  );

  // ---------------------------------------------------------------------------
  // Line lookup
  // ---------------------------------------------------------------------------
  pbl_l2_mshr_lines #(
      .SLICE_SETS(SLICE_SETS),
      .NUM_MSHR  (NUM_MSHR)
  ) u_lines (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_busy      (busy),
      .i_look_line (i_look_line),
      .o_look_match(look_match),
      .i_look_set  (i_look_set),
      .o_look_ways (o_look_ways),
      .i_alloc     (cmd_alloc),
      .i_alloc_idx (cmd_idx),
      .i_alloc_line(i_cmd.line),
      .i_alloc_way (i_cmd.way),
      .i_free      (freed),
      .i_free_idx  (MSHR_W'(i_cmd.mshr)),
      .i_stage_idx (stage_idx),
      .o_stage_way (stage_way),
      .i_read_idx  (read_idx),
      .i_read_valid(o_mrd_valid),
      .i_read_ready(i_mrd_ready),
      .o_read_line (mrd_line),
      .o_read_way  (mrd_way)
  );

  // ---------------------------------------------------------------------------
  // Target pool and lists
  // ---------------------------------------------------------------------------
  pbl_l2_mshr_lists #(
      .NUM_MSHR(NUM_MSHR),
      .NUM_TGT (NUM_TGT)
  ) u_lists (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (busy),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_cmd_flit     (i_cmd_flit),
      .i_free_idx     (free_idx),
      .i_query_idx    (MSHR_W'(i_query_mshr)),
      .o_query_last   (o_query_last),
      .o_tgt_free_cnt (tgt_free_cnt),
      .i_start        (start),
      .i_cur_valid    (cur_valid),
      .i_cur_idx      (cur_idx),
      .i_staged       (staged),
      .i_staged_idx   (staged_idx),
      .i_stage_accept (i_stage_accept),
      .i_mark_set     (mark_set),
      .o_cur_ptr_valid(cur_ptr_valid),
      .o_count_one    (count_one),
      .o_tgt_flit     (stage_flit),
      .o_tgt_early    (stage_early)
  );

  // ---------------------------------------------------------------------------
  // Outputs at the full-size widths
  // ---------------------------------------------------------------------------
  assign o_look_match   = L2_MSHRS'(look_match);
  assign o_freed        = freed;
  assign o_free_idx     = L2_MSHR_W'(free_idx);
  assign o_free_cnt     = (L2_MSHR_W + 1)'(free_cnt);
  assign o_tgt_free_cnt = TGT_CNT_W'(tgt_free_cnt);

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_cnt
    assign o_part_cnt[p] = (L2_MSHR_W + 1)'(part_cnt[p]);
  end

  always_comb begin
    o_stage_op          = '0;
    o_stage_op.src      = OPSRC_REPLAY;
    o_stage_op.hdr      = stage_flit.hdr;
    o_stage_op.mshr     = L2_MSHR_W'(stage_idx);
    o_stage_op.mway     = stage_way;
    o_stage_op.marrived = stage_arrived;
    o_stage_op.merr     = stage_err;
    o_stage_op.mdone    = stage_done;
    o_stage_op.mhc      = stage_hc;
    o_stage_op.mmark    = stage_mark;
    o_stage_op.mearly   = stage_mark && stage_early;
    o_stage_data        = stage_flit.data;
  end

  always_comb begin
    o_mrd                      = '0;
    o_mrd.mshr                 = L2_MSHR_W'(mrd_idx);
    o_mrd.line                 = mrd_line;
    o_mrd.sector_mask          = mrd_fetch;
    o_mrd.dirty_mask           = mrd_dirty;
    o_mrd.row[L2_WAY_W+:SET_W] = mrd_line[SET_W-1:0];
    o_mrd.row[L2_WAY_W-1:0]    = mrd_way;
  end

endmodule
