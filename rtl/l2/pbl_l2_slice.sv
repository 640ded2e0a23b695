// =============================================================================
// pbl_l2_slice.sv
// One L2 slice: input queues, tag pipeline, MSHRs and back end
// =============================================================================

module pbl_l2_slice
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       SLICE_SETS = 256
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic       [    SLICE_W-1:0]              i_slice_id,
    // Requests from the crossbar, credits per partition queue
    input  logic       [SLICE_LANES-1:0]              i_req_valid,
    input  xreq_flit_t [SLICE_LANES-1:0]              i_req_flit,
    output logic       [   NUM_PART-1:0]              o_req_credit,
    // Responses to the crossbar
    output logic                                      o_rsp_valid,
    output xrsp_flit_t                                o_rsp_flit,
    input  logic                                      i_rsp_ready,
    // Memory port
    output logic                                      o_mem_awvalid,
    output mem_ax_t                                   o_mem_aw,
    input  logic                                      i_mem_awready,
    output logic                                      o_mem_wvalid,
    output mem_w_t                                    o_mem_w,
    input  logic                                      i_mem_wready,
    input  logic                                      i_mem_bvalid,
    input  mem_b_t                                    i_mem_b,
    output logic                                      o_mem_bready,
    output logic                                      o_mem_arvalid,
    output mem_ax_t                                   o_mem_ar,
    input  logic                                      i_mem_arready,
    input  logic                                      i_mem_rvalid,
    input  mem_r_t                                    i_mem_r,
    output logic                                      o_mem_rready,
    // System port, variant I only
    output logic                                      o_sys_arvalid,
    output sys_ax_t                                   o_sys_ar,
    input  logic                                      i_sys_arready,
    output logic                                      o_sys_awvalid,
    output sys_ax_t                                   o_sys_aw,
    input  logic                                      i_sys_awready,
    output logic                                      o_sys_wvalid,
    output mem_w_t                                    o_sys_w,
    input  logic                                      i_sys_wready,
    input  logic                                      i_sys_bvalid,
    input  sys_b_t                                    i_sys_b,
    output logic                                      o_sys_bready,
    input  logic                                      i_sys_rvalid,
    input  sys_r_t                                    i_sys_r,
    output logic                                      o_sys_rready,
    // Maintenance command
    input  logic                                      i_maint_start,
    input  maint_cmd_t                                i_maint_cmd,
    output logic                                      o_maint_busy,
    // Partition configuration
    input  logic       [   NUM_PART-1:0][L2_WAYS-1:0] i_way_mask,
    input  logic       [   NUM_PART-1:0][QUOTA_W-1:0] i_quota,
    input  logic       [    L2_WAYS-1:0]              i_frozen_ways,
    // Status
    output logic                                      o_init_done,
    output l2_evt_t                                   o_evt,
    output logic       [ NUM_BUCKET-1:0]              o_bucket_busy,
    output logic                                      o_drain_seen
);

  localparam int BUSY_CNT_W = 9;
  localparam int QUEUED_CNT_W = 5;

  // Input queues
  logic       [          NUM_PART-1:0]                  head_valid;
  xreq_hdr_t  [          NUM_PART-1:0]                  head_hdr;
  logic       [          NUM_PART-1:0][   NUM_PART-1:0] head_same;
  logic       [          NUM_PART-1:0]                  replay_same;
  logic       [          NUM_PART-1:0]                  walk_same;
  logic       [          SECTOR_W-1:0]                  issue_data;
  logic       [$clog2(SLICE_SETS)-1:0]                  replay_set;
  logic       [$clog2(SLICE_SETS)-1:0]                  walk_set;
  logic                                                 issue_valid;
  logic       [            PART_W-1:0]                  issue_part;
  logic                                                 pop_valid;
  logic       [            PART_W-1:0]                  pop_part;
  logic                                                 rewind_valid;
  logic       [            PART_W-1:0]                  rewind_part;
  logic       [          NUM_PART-1:0]                  queue_nonempty;

  // MSHRs
  logic       [       LINE_ADDR_W-1:0]                  look_line;
  logic       [          L2_MSHRS-1:0]                  look_match;
  logic       [$clog2(SLICE_SETS)-1:0]                  look_set;
  logic       [           L2_WAYS-1:0]                  look_ways;
  logic       [         L2_MSHR_W-1:0]                  query_mshr;
  logic                                                 query_last;
  logic       [         L2_MSHR_W-1:0]                  free_idx;
  logic       [           L2_MSHR_W:0]                  free_cnt;
  logic       [         TGT_CNT_W-1:0]                  tgt_free_cnt;
  logic       [          NUM_PART-1:0][    L2_MSHR_W:0] part_cnt;
  logic                                                 freed;
  logic                                                 mcmd_valid;
  mshr_cmd_t                                            mcmd;
  xreq_flit_t                                           mcmd_flit;
  logic                                                 stage_valid;
  op_t                                                  stage_op;
  logic       [          SECTOR_W-1:0]                  stage_data;
  logic                                                 stage_accept;
  logic                                                 mrd_valid;
  mem_rd_t                                              mrd;
  logic                                                 mrd_hc;
  logic                                                 hc_wait;
  logic                                                 mrd_ready;
  logic                                                 fill_valid;
  fill_done_t                                           fill;
  logic       [                   1:0]                  rd_done_valid;
  logic       [                   1:0][  L2_MSHR_W-1:0] rd_done_mshr;

  // Back end
  logic       [        NUM_SECTOR-1:0]                  bank_valid;
  bank_cmd_t  [        NUM_SECTOR-1:0]                  bank_cmd;
  logic       [        NUM_SECTOR-1:0]                  bank_afull;
  logic       [        NUM_SECTOR-1:0]                  bank_issue;
  logic                                                 drsp_valid;
  xrsp_flit_t                                           drsp;
  logic                                                 drsp_afull;
  logic                                                 wb_alloc_valid;
  wb_alloc_t                                            wb_alloc;
  logic       [         WBB_IDX_W-1:0]                  wb_alloc_idx;
  logic       [           WBB_IDX_W:0]                  wb_free_cnt;
  logic       [                   1:0][LINE_ADDR_W-1:0] pw_line;
  logic       [                   1:0]                  pw_hit;
  logic                                                 pw_release;
  logic       [          PW_DEPTH-1:0]                  pw_valid;
  logic       [        NUM_BUCKET-1:0]                  back_bucket_busy;
  l2_evt_t                                              back_evt;
  // The data and memory fields of the front-end record are always zero
  // verilator lint_off UNUSEDSIGNAL
  l2_evt_t                                              tag_evt;
  // verilator lint_on UNUSEDSIGNAL

  // Host-coherent path (variant I)
  logic                                                 cmd_direct;
  logic                                                 tok_arrive;
  logic                                                 sys_op_valid;
  logic       [         L2_MSHR_W-1:0]                  sys_op_mshr;
  logic       [        NUM_BUCKET-1:0]                  sys_bucket_busy;

  // Status
  logic                                                 done_valid;
  logic       [          BUCKET_W-1:0]                  done_bucket;
  logic       [          NUM_PART-1:0]                  paused;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  // The queues take the replay set from the MSHR stage and not from T0, so
  // the target RAM read reaches their set compares through no other unit
  assign replay_set = stage_op.hdr.line[$clog2(SLICE_SETS)-1:0];

  pbl_l2_inq #(
      .SLICE_SETS(SLICE_SETS)
  ) u_inq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (i_req_valid),
      .i_push_flit   (i_req_flit),
      .o_req_credit  (o_req_credit),
      .o_head_valid  (head_valid),
      .o_head_hdr    (head_hdr),
      .o_head_same   (head_same),
      .o_replay_same (replay_same),
      .o_walk_same   (walk_same),
      .i_issue_valid (issue_valid),
      .i_issue_part  (issue_part),
      .o_issue_data  (issue_data),
      .i_replay_set  (replay_set),
      .i_walk_set    (walk_set),
      .i_pop_valid   (pop_valid),
      .i_pop_part    (pop_part),
      .i_rewind_valid(rewind_valid),
      .i_rewind_part (rewind_part),
      .o_nonempty    (queue_nonempty)
  );

  pbl_l2_tag #(
      .VARIANT   (VARIANT),
      .SLICE_SETS(SLICE_SETS)
  ) u_tag (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slice_id      (i_slice_id),
      .i_head_valid    (head_valid),
      .i_head_hdr      (head_hdr),
      .i_head_same     (head_same),
      .i_replay_same   (replay_same),
      .i_walk_same     (walk_same),
      .i_issue_data    (issue_data),
      .o_issue_valid   (issue_valid),
      .o_issue_part    (issue_part),
      .o_walk_set      (walk_set),
      .o_pop_valid     (pop_valid),
      .o_pop_part      (pop_part),
      .o_rewind_valid  (rewind_valid),
      .o_rewind_part   (rewind_part),
      .o_look_line     (look_line),
      .i_look_match    (look_match),
      .o_look_set      (look_set),
      .i_look_ways     (look_ways),
      .o_query_mshr    (query_mshr),
      .i_query_last    (query_last),
      .i_free_idx      (free_idx),
      .i_free_cnt      (free_cnt),
      .i_tgt_free_cnt  (tgt_free_cnt),
      .i_part_cnt      (part_cnt),
      .i_freed         (freed),
      .o_mcmd_valid    (mcmd_valid),
      .o_mcmd          (mcmd),
      .o_mcmd_flit     (mcmd_flit),
      .i_stage_valid   (stage_valid),
      .i_stage_op      (stage_op),
      .i_stage_data    (stage_data),
      .o_stage_accept  (stage_accept),
      .o_bank_valid    (bank_valid),
      .o_bank_cmd      (bank_cmd),
      .i_bank_afull    (bank_afull),
      .o_drsp_valid    (drsp_valid),
      .o_drsp          (drsp),
      .i_drsp_afull    (drsp_afull),
      .o_wb_alloc_valid(wb_alloc_valid),
      .o_wb_alloc      (wb_alloc),
      .i_wb_alloc_idx  (wb_alloc_idx),
      .i_wb_free_cnt   (wb_free_cnt),
      .o_pw_line       (pw_line),
      .i_pw_hit        (pw_hit),
      .i_pw_release    (pw_release),
      .i_way_mask      (i_way_mask),
      .i_quota         (i_quota),
      .i_frozen_ways   (i_frozen_ways),
      .i_maint_start   (i_maint_start),
      .i_maint_cmd     (i_maint_cmd),
      .o_maint_busy    (o_maint_busy),
      .i_pw_valid      (pw_valid),
      .i_answer_hold   (hc_wait),
      .o_init_done     (o_init_done),
      .o_done_valid    (done_valid),
      .o_done_bucket   (done_bucket),
      .o_paused        (paused),
      .o_evt           (tag_evt),
      .o_drain_seen    (o_drain_seen)
  );

  pbl_l2_mshr #(
      .SLICE_SETS(SLICE_SETS)
  ) u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_line    (look_line),
      .o_look_match   (look_match),
      .i_look_set     (look_set),
      .o_look_ways    (look_ways),
      .i_query_mshr   (query_mshr),
      .o_query_last   (query_last),
      .o_free_idx     (free_idx),
      .o_free_cnt     (free_cnt),
      .o_tgt_free_cnt (tgt_free_cnt),
      .o_part_cnt     (part_cnt),
      .o_freed        (freed),
      .i_cmd_valid    (mcmd_valid),
      .i_cmd          (mcmd),
      .i_cmd_flit     (mcmd_flit),
      .i_cmd_direct   (cmd_direct),
      .i_tok_arrive   (tok_arrive),
      .o_stage_valid  (stage_valid),
      .o_stage_op     (stage_op),
      .o_stage_data   (stage_data),
      .i_stage_accept (stage_accept),
      .o_mrd_valid    (mrd_valid),
      .o_mrd          (mrd),
      .o_mrd_hc       (mrd_hc),
      .o_hc_wait      (hc_wait),
      .i_mrd_ready    (mrd_ready),
      .i_rd_done_valid(rd_done_valid),
      .i_rd_done_mshr (rd_done_mshr),
      .i_fill_valid   (fill_valid),
      .i_fill         (fill)
  );

  pbl_l2_back #(
      .VARIANT   (VARIANT),
      .SLICE_SETS(SLICE_SETS)
  ) u_back (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slice_id       (i_slice_id),
      .i_bank_valid     (bank_valid),
      .i_bank_cmd       (bank_cmd),
      .o_bank_afull     (bank_afull),
      .o_bank_issue     (bank_issue),
      .i_drsp_valid     (drsp_valid),
      .i_drsp           (drsp),
      .o_drsp_afull     (drsp_afull),
      .i_wb_alloc_valid (wb_alloc_valid),
      .i_wb_alloc       (wb_alloc),
      .o_wb_alloc_idx   (wb_alloc_idx),
      .o_wb_free_cnt    (wb_free_cnt),
      .i_pw_line        (pw_line),
      .o_pw_hit         (pw_hit),
      .o_pw_release     (pw_release),
      .o_pw_valid       (pw_valid),
      .i_mrd_valid      (mrd_valid),
      .i_mrd            (mrd),
      .i_mrd_hc         (mrd_hc),
      .i_hc_wait        (hc_wait),
      .o_mrd_ready      (mrd_ready),
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_rd_done_valid  (rd_done_valid),
      .o_rd_done_mshr   (rd_done_mshr),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp_flit       (o_rsp_flit),
      .i_rsp_ready      (i_rsp_ready),
      .o_mem_awvalid    (o_mem_awvalid),
      .o_mem_aw         (o_mem_aw),
      .i_mem_awready    (i_mem_awready),
      .o_mem_wvalid     (o_mem_wvalid),
      .o_mem_w          (o_mem_w),
      .i_mem_wready     (i_mem_wready),
      .i_mem_bvalid     (i_mem_bvalid),
      .i_mem_b          (i_mem_b),
      .o_mem_bready     (o_mem_bready),
      .o_mem_arvalid    (o_mem_arvalid),
      .o_mem_ar         (o_mem_ar),
      .i_mem_arready    (i_mem_arready),
      .i_mem_rvalid     (i_mem_rvalid),
      .i_mem_r          (i_mem_r),
      .o_mem_rready     (o_mem_rready),
      .i_sys_op_valid   (sys_op_valid),
      .i_sys_op_mshr    (sys_op_mshr),
      .i_sys_op_flit    (mcmd_flit),
      .o_sys_arvalid    (o_sys_arvalid),
      .o_sys_ar         (o_sys_ar),
      .i_sys_arready    (i_sys_arready),
      .o_sys_awvalid    (o_sys_awvalid),
      .o_sys_aw         (o_sys_aw),
      .i_sys_awready    (i_sys_awready),
      .o_sys_wvalid     (o_sys_wvalid),
      .o_sys_w          (o_sys_w),
      .i_sys_wready     (i_sys_wready),
      .i_sys_bvalid     (i_sys_bvalid),
      .i_sys_b          (i_sys_b),
      .o_sys_bready     (o_sys_bready),
      .i_sys_rvalid     (i_sys_rvalid),
      .i_sys_r          (i_sys_r),
      .o_sys_rready     (o_sys_rready),
      .o_bucket_busy    (back_bucket_busy),
      .o_sys_bucket_busy(sys_bucket_busy),
      .o_evt            (back_evt)
  );

  // ---------------------------------------------------------------------------
  // Host-coherent path (variant I)
  // ---------------------------------------------------------------------------
  // Stores and atomics to host-coherent lines leave through the system port
  // when T4 allocates or rearms their MSHR. A SYS_ACQ token acts when T4 pops
  // it, and the MSHR command flit always carries the T4 header.
  assign cmd_direct = (VARIANT == VARIANT_I) && mcmd_flit.hdr.hc &&
      ((mcmd_flit.hdr.kind == XREQ_STORE) || (mcmd_flit.hdr.kind == XREQ_ATOMIC));
  assign sys_op_valid = mcmd_valid && cmd_direct &&
      ((mcmd.kind == MCMD_ALLOC) || (mcmd.kind == MCMD_REARM));
  assign sys_op_mshr = (mcmd.kind == MCMD_ALLOC) ? free_idx : mcmd.mshr;
  assign tok_arrive = (VARIANT == VARIANT_I) && pop_valid &&
      (mcmd_flit.hdr.kind == XREQ_TOKEN) && (mcmd_flit.hdr.token == TOKEN_SYS_ACQ);


  // ---------------------------------------------------------------------------
  // Work held per bucket
  // ---------------------------------------------------------------------------
  // A request counts from its arrival until T4 issues its last bank command or
  // direct response, including time spent on an MSHR target list.
  logic [NUM_BUCKET-1:0][BUSY_CNT_W-1:0] busy_cnt_r;

  function automatic logic counted(input logic valid, input xreq_kind_e kind,
                                   input logic [BUCKET_W-1:0] bucket, input int index);
    return valid && (kind != XREQ_TOKEN) && (int'(bucket) == index);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cnt_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BUCKET; b++) begin
        busy_cnt_r[b] <= busy_cnt_r[b] + BUSY_CNT_W
            '(counted(i_req_valid[0], i_req_flit[0].hdr.kind, i_req_flit[0].hdr.bucket, b)) +
            BUSY_CNT_W'(counted(i_req_valid[1], i_req_flit[1].hdr.kind, i_req_flit[1].hdr.bucket,
                                b)) - BUSY_CNT_W'(done_valid && (int'(done_bucket) == b));
      end
    end
  end

  // Its bank commands are then followed through the bank queues in two
  // epochs. A request finished in the open epoch keeps its bucket busy until
  // that epoch closes and every T4 command queued at the close has left its
  // bank queue. An epoch closes as soon as the other one has drained.
  logic                                    epoch_r;
  logic [           1:0][  NUM_BUCKET-1:0] epoch_busy_r;
  logic [NUM_SECTOR-1:0][QUEUED_CNT_W-1:0] queued_r;
  logic [NUM_SECTOR-1:0][QUEUED_CNT_W-1:0] queued_nxt;
  logic [NUM_SECTOR-1:0][QUEUED_CNT_W-1:0] closing_r;
  logic                                    closing_done;

  always_comb begin
    for (int b = 0; b < NUM_SECTOR; b++) begin
      queued_nxt[b] = queued_r[b] + QUEUED_CNT_W'(bank_valid[b]) - QUEUED_CNT_W'(bank_issue[b]);
    end
  end

  assign closing_done = (closing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r      <= 1'b0;
      epoch_busy_r <= '0;
      queued_r     <= '0;
      closing_r    <= '0;
    end else begin
      queued_r <= queued_nxt;
      if (closing_done) begin
        epoch_r                <= !epoch_r;
        epoch_busy_r[!epoch_r] <= '0;
        closing_r              <= queued_nxt;
      end else begin
        for (int b = 0; b < NUM_SECTOR; b++) begin
          if (bank_issue[b] && (closing_r[b] != '0)) closing_r[b] <= closing_r[b] - 1'b1;
        end
      end
      if (done_valid) epoch_busy_r[epoch_r][done_bucket] <= 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BUCKET; b++) begin
      o_bucket_busy[b] = back_bucket_busy[b] || (busy_cnt_r[b] != '0) || epoch_busy_r[0][b] ||
          epoch_busy_r[1][b] || sys_bucket_busy[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    o_evt            = back_evt;
    o_evt.tag_corr   = tag_evt.tag_corr;
    o_evt.tag_uncorr = tag_evt.tag_uncorr;
    o_evt.hit        = tag_evt.hit;
    o_evt.miss       = tag_evt.miss;
    o_evt.part       = tag_evt.part;
    if (!(back_evt.data_corr || back_evt.data_uncorr)) begin
      o_evt.ecc_addr     = tag_evt.ecc_addr;
      o_evt.ecc_syndrome = tag_evt.ecc_syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_only_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> (o_req_credit == '0));
  a_busy_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> (busy_cnt_r[done_bucket] != '0));
  a_paused_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (paused & ~queue_nonempty) == '0);
  for (genvar b = 0; b < NUM_SECTOR; b++) begin : g_queued_check
    a_issue_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_issue[b] |-> (queued_r[b] != '0));
    a_closing_within_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) closing_r[b] <= queued_r[b]);
  end
  a_variant_known :
  assert property (@(posedge i_clk) (VARIANT == VARIANT_D) || (VARIANT == VARIANT_I));
`endif

endmodule
