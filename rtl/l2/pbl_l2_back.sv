// =============================================================================
// pbl_l2_back.sv
// Slice back end: data banks, write-back and memory port
// =============================================================================

module pbl_l2_back
  import pbl_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       SLICE_SETS = 256
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic       [   SLICE_W-1:0]                  i_slice_id,
    // Bank commands from T4, one per sector bank
    input  logic       [NUM_SECTOR-1:0]                  i_bank_valid,
    input  bank_cmd_t  [NUM_SECTOR-1:0]                  i_bank_cmd,
    output logic       [NUM_SECTOR-1:0]                  o_bank_afull,
    output logic       [NUM_SECTOR-1:0]                  o_bank_issue,
    // Responses made by T4 without a bank access
    input  logic                                         i_drsp_valid,
    input  xrsp_flit_t                                   i_drsp,
    output logic                                         o_drsp_afull,
    // Write-back allocation from T4
    input  logic                                         i_wb_alloc_valid,
    input  wb_alloc_t                                    i_wb_alloc,
    output logic       [ WBB_IDX_W-1:0]                  o_wb_alloc_idx,
    output logic       [   WBB_IDX_W:0]                  o_wb_free_cnt,
    // Pending-write lookups from T1 and T3
    input  logic       [           1:0][LINE_ADDR_W-1:0] i_pw_line,
    output logic       [           1:0]                  o_pw_hit,
    output logic                                         o_pw_release,
    output logic       [  PW_DEPTH-1:0]                  o_pw_valid,
    // Memory reads from the MSHRs and sector fills back
    input  logic                                         i_mrd_valid,
    input  mem_rd_t                                      i_mrd,
    input  logic                                         i_mrd_hc,
    input  logic                                         i_hc_wait,
    output logic                                         o_mrd_ready,
    output logic                                         o_fill_valid,
    output fill_done_t                                   o_fill,
    output logic       [           1:0]                  o_rd_done_valid,
    output logic       [           1:0][  L2_MSHR_W-1:0] o_rd_done_mshr,
    // Responses to the crossbar
    output logic                                         o_rsp_valid,
    output xrsp_flit_t                                   o_rsp_flit,
    input  logic                                         i_rsp_ready,
    // Memory port
    output logic                                         o_mem_awvalid,
    output mem_ax_t                                      o_mem_aw,
    input  logic                                         i_mem_awready,
    output logic                                         o_mem_wvalid,
    output mem_w_t                                       o_mem_w,
    input  logic                                         i_mem_wready,
    input  logic                                         i_mem_bvalid,
    input  mem_b_t                                       i_mem_b,
    output logic                                         o_mem_bready,
    output logic                                         o_mem_arvalid,
    output mem_ax_t                                      o_mem_ar,
    input  logic                                         i_mem_arready,
    input  logic                                         i_mem_rvalid,
    input  mem_r_t                                       i_mem_r,
    output logic                                         o_mem_rready,
    // Write-throughs and atomics for the system port (variant I)
    input  logic                                         i_sys_op_valid,
    input  logic       [ L2_MSHR_W-1:0]                  i_sys_op_mshr,
    input  xreq_flit_t                                   i_sys_op_flit,
    // System port (variant I)
    output logic                                         o_sys_arvalid,
    output sys_ax_t                                      o_sys_ar,
    input  logic                                         i_sys_arready,
    output logic                                         o_sys_awvalid,
    output sys_ax_t                                      o_sys_aw,
    input  logic                                         i_sys_awready,
    output logic                                         o_sys_wvalid,
    output mem_w_t                                       o_sys_w,
    input  logic                                         i_sys_wready,
    input  logic                                         i_sys_bvalid,
    input  sys_b_t                                       i_sys_b,
    output logic                                         o_sys_bready,
    input  logic                                         i_sys_rvalid,
    input  sys_r_t                                       i_sys_r,
    output logic                                         o_sys_rready,
    // Status
    output logic       [NUM_BUCKET-1:0]                  o_bucket_busy,
    output logic       [NUM_BUCKET-1:0]                  o_sys_bucket_busy,
    output l2_evt_t                                      o_evt
);

  import pbl_l2_data_pkg::*;

  logic                           fill_beat_valid;
  fill_beat_t                     fill_beat;
  logic        [  NUM_SECTOR-1:0] fill_space;
  logic        [  NUM_SECTOR-1:0] evict_valid;
  evict_beat_t [  NUM_SECTOR-1:0] evict;
  ecc_evt_t                       ecc;
  logic                           wr_valid;
  wr_req_t                        wr_req;
  logic                           wr_ready;
  logic                           wbb_rd_en;
  logic        [SECTOR_IDX_W-1:0] wbb_rd_sector;
  logic        [   WBB_IDX_W-1:0] wbb_rd_idx;
  logic        [    SECTOR_W-1:0] wbb_rd_data;
  logic        [SECTOR_BYTES-1:0] wbb_rd_mask;
  logic                           sent_valid;
  logic        [   WBB_IDX_W-1:0] sent_idx;
  logic                           b_valid;
  logic        [    MEM_ID_W-1:0] b_id;
  logic                           b_err;
  logic                           rd_err;
  logic        [        PA_W-1:0] rd_err_addr;
  logic                           wr_err;
  logic        [        PA_W-1:0] wr_err_addr;
  logic                           mem_fill_valid;
  fill_beat_t                     mem_fill;
  logic                           mem_r_take;
  logic                           mem_mrd_ready;
  logic                           data_fill_valid;
  fill_done_t                     data_fill;
  logic                           sys_rd_ready;
  logic                           sys_fill_valid;
  fill_beat_t                     sys_fill;
  logic                           sys_done_valid;
  fill_done_t                     sys_done;
  logic                           sys_rsp_valid;
  xrsp_flit_t                     sys_rsp;
  logic                           sys_rsp_ready;
  logic                           sys_rd_err;
  logic                           sys_wr_err;
  logic        [        PA_W-1:0] sys_err_addr;
  logic                           mrd_to_sys;

  // ===========================================================================
  // Data banks and responses
  // ===========================================================================
  pbl_l2_data #(
      .SLICE_SETS(SLICE_SETS)
  ) u_data (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank_valid (i_bank_valid),
      .i_bank_cmd   (i_bank_cmd),
      .o_bank_afull (o_bank_afull),
      .i_fill_valid (fill_beat_valid),
      .i_fill       (fill_beat),
      .o_fill_space (fill_space),
      .o_fill_valid (data_fill_valid),
      .o_fill       (data_fill),
      .o_evict_valid(evict_valid),
      .o_evict      (evict),
      .i_drsp_valid (i_drsp_valid),
      .i_drsp       (i_drsp),
      .o_drsp_afull (o_drsp_afull),
      .i_srsp_valid (sys_rsp_valid),
      .i_srsp       (sys_rsp),
      .o_srsp_ready (sys_rsp_ready),
      .i_token_hold (i_hc_wait),
      .o_rsp_valid  (o_rsp_valid),
      .o_rsp_flit   (o_rsp_flit),
      .i_rsp_ready  (i_rsp_ready),
      .o_cmd_issue  (o_bank_issue),
      .o_ecc        (ecc)
  );

  // ===========================================================================
  // Write-back buffer and pending writes
  // ===========================================================================
  pbl_l2_wbb u_wbb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(i_wb_alloc_valid),
      .i_alloc      (i_wb_alloc),
      .o_alloc_idx  (o_wb_alloc_idx),
      .o_free_cnt   (o_wb_free_cnt),
      .i_evict_valid(evict_valid),
      .i_evict      (evict),
      .i_pw_line    (i_pw_line),
      .o_pw_hit     (o_pw_hit),
      .o_pw_release (o_pw_release),
      .o_pw_valid   (o_pw_valid),
      .o_wr_valid   (wr_valid),
      .o_wr         (wr_req),
      .i_wr_ready   (wr_ready),
      .i_rd_en      (wbb_rd_en),
      .i_rd_sector  (wbb_rd_sector),
      .i_rd_idx     (wbb_rd_idx),
      .o_rd_data    (wbb_rd_data),
      .o_rd_mask    (wbb_rd_mask),
      .i_sent_valid (sent_valid),
      .i_sent_idx   (sent_idx),
      .i_b_valid    (b_valid),
      .i_b_id       (b_id),
      .i_b_err      (b_err),
      .o_bucket_busy(o_bucket_busy),
      .o_wr_err     (wr_err),
      .o_wr_err_addr(wr_err_addr)
  );

  // ===========================================================================
  // Memory port
  // ===========================================================================
  pbl_l2_mem_axi u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mrd_valid    (i_mrd_valid && !mrd_to_sys),
      .i_mrd          (i_mrd),
      .o_mrd_ready    (mem_mrd_ready),
      .o_fill_valid   (mem_fill_valid),
      .o_fill         (mem_fill),
      .o_r_take       (mem_r_take),
      .o_rd_done_valid(o_rd_done_valid[0]),
      .o_rd_done_mshr (o_rd_done_mshr[0]),
      .i_fill_space   (fill_space),
      .i_wr_valid     (wr_valid),
      .i_wr           (wr_req),
      .o_wr_ready     (wr_ready),
      .o_wbb_rd_en    (wbb_rd_en),
      .o_wbb_rd_sector(wbb_rd_sector),
      .o_wbb_rd_idx   (wbb_rd_idx),
      .i_wbb_rd_data  (wbb_rd_data),
      .i_wbb_rd_mask  (wbb_rd_mask),
      .o_sent_valid   (sent_valid),
      .o_sent_idx     (sent_idx),
      .o_b_valid      (b_valid),
      .o_b_id         (b_id),
      .o_b_err        (b_err),
      .o_rd_err       (rd_err),
      .o_rd_err_addr  (rd_err_addr),
      .o_mem_awvalid  (o_mem_awvalid),
      .o_mem_aw       (o_mem_aw),
      .i_mem_awready  (i_mem_awready),
      .o_mem_wvalid   (o_mem_wvalid),
      .o_mem_w        (o_mem_w),
      .i_mem_wready   (i_mem_wready),
      .i_mem_bvalid   (i_mem_bvalid),
      .i_mem_b        (i_mem_b),
      .o_mem_bready   (o_mem_bready),
      .o_mem_arvalid  (o_mem_arvalid),
      .o_mem_ar       (o_mem_ar),
      .i_mem_arready  (i_mem_arready),
      .i_mem_rvalid   (i_mem_rvalid),
      .i_mem_r        (i_mem_r),
      .o_mem_rready   (o_mem_rready)
  );

  // ===========================================================================
  // System port engine (variant I)
  // ===========================================================================
  if (VARIANT == VARIANT_I) begin : g_sys
    assign mrd_to_sys = i_mrd_hc;

    pbl_l2_sys u_sys (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_slice_id     (i_slice_id),
        .i_rd_valid     (i_mrd_valid && i_mrd_hc),
        .i_rd           (i_mrd),
        .o_rd_ready     (sys_rd_ready),
        .i_op_valid     (i_sys_op_valid),
        .i_op_mshr      (i_sys_op_mshr),
        .i_op_flit      (i_sys_op_flit),
        .o_fill_valid   (sys_fill_valid),
        .o_fill         (sys_fill),
        .i_fill_space   (fill_space),
        .i_mem_r_take   (mem_r_take),
        .o_rd_done_valid(o_rd_done_valid[1]),
        .o_rd_done_mshr (o_rd_done_mshr[1]),
        .o_done_valid   (sys_done_valid),
        .o_done         (sys_done),
        .i_done_ready   (!data_fill_valid),
        .o_rsp_valid    (sys_rsp_valid),
        .o_rsp          (sys_rsp),
        .i_rsp_ready    (sys_rsp_ready),
        .o_sys_arvalid  (o_sys_arvalid),
        .o_sys_ar       (o_sys_ar),
        .i_sys_arready  (i_sys_arready),
        .o_sys_awvalid  (o_sys_awvalid),
        .o_sys_aw       (o_sys_aw),
        .i_sys_awready  (i_sys_awready),
        .o_sys_wvalid   (o_sys_wvalid),
        .o_sys_w        (o_sys_w),
        .i_sys_wready   (i_sys_wready),
        .i_sys_bvalid   (i_sys_bvalid),
        .i_sys_b        (i_sys_b),
        .o_sys_bready   (o_sys_bready),
        .i_sys_rvalid   (i_sys_rvalid),
        .i_sys_r        (i_sys_r),
        .o_sys_rready   (o_sys_rready),
        .o_bucket_busy  (o_sys_bucket_busy),
        .o_rd_err       (sys_rd_err),
        .o_wr_err       (sys_wr_err),
        .o_err_addr     (sys_err_addr)
    );
  end else begin : g_no_sys
    // The hc attribute is ignored in variant D
    // verilator lint_off UNUSEDSIGNAL
    logic sys_unused;
    assign sys_unused = i_mrd_hc ^ i_sys_op_valid ^ (^i_sys_op_mshr) ^ (^i_sys_op_flit) ^
        i_sys_arready ^ i_sys_awready ^ i_sys_wready ^ i_sys_bvalid ^ (^i_sys_b) ^
        i_sys_rvalid ^ (^i_sys_r) ^ mem_r_take ^ sys_rsp_ready;
    // verilator lint_on UNUSEDSIGNAL
    assign mrd_to_sys = 1'b0;
    assign sys_rd_ready = 1'b0;
    assign sys_fill_valid = 1'b0;
    assign sys_fill = '0;
    assign sys_done_valid = 1'b0;
    assign sys_done = '0;
    assign o_rd_done_valid[1] = 1'b0;
    assign o_rd_done_mshr[1] = '0;
    assign sys_rsp_valid = 1'b0;
    assign sys_rsp = '0;
    assign sys_rd_err = 1'b0;
    assign sys_wr_err = 1'b0;
    assign sys_err_addr = '0;
    assign o_sys_arvalid = 1'b0;
    assign o_sys_ar = '0;
    assign o_sys_awvalid = 1'b0;
    assign o_sys_aw = '0;
    assign o_sys_wvalid = 1'b0;
    assign o_sys_w = '0;
    assign o_sys_bready = 1'b1;
    assign o_sys_rready = 1'b1;
    assign o_sys_bucket_busy = '0;
  end

  // Memory and system beats never land in the same cycle, and bank fill
  // completions go ahead of system-port completions
  assign o_mrd_ready     = mrd_to_sys ? sys_rd_ready : mem_mrd_ready;
  assign fill_beat_valid = mem_fill_valid || sys_fill_valid;
  assign fill_beat       = sys_fill_valid ? sys_fill : mem_fill;
  assign o_fill_valid    = data_fill_valid || sys_done_valid;
  assign o_fill          = ((VARIANT == VARIANT_I) && !data_fill_valid) ? sys_done : data_fill;

  // ===========================================================================
  // Events
  // ===========================================================================
  always_comb begin
    o_evt              = '0;
    o_evt.data_corr    = ecc.corr;
    o_evt.data_uncorr  = ecc.uncorr;
    o_evt.ecc_addr     = {ecc.line, ecc.sector, ecc.word, 3'b000};
    o_evt.ecc_syndrome = ecc.syndrome;
    o_evt.mem_rd_err   = rd_err || sys_rd_err;
    o_evt.mem_wr_err   = wr_err || sys_wr_err;
    // A read error wins, as in the register log's read/write flag
    if (rd_err) o_evt.mem_err_addr = rd_err_addr;
    else if (sys_rd_err) o_evt.mem_err_addr = sys_err_addr;
    else if (wr_err) o_evt.mem_err_addr = wr_err_addr;
    else o_evt.mem_err_addr = sys_err_addr;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_alloc_valid |-> (o_wb_free_cnt != '0));
  a_evict_with_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_alloc_valid |-> ((i_bank_valid & i_wb_alloc.sector_mask) == i_wb_alloc.sector_mask));
  for (genvar bank = 0; bank < NUM_SECTOR; bank++) begin : g_cmd_check
    a_rsp_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bank_valid[bank] |-> (i_bank_cmd[bank].rsp.slice == i_slice_id));
  end
  a_drsp_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drsp_valid |-> (i_drsp.hdr.slice == i_slice_id));
  a_fill_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mem_fill_valid && sys_fill_valid));
  a_fill_pulse_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_fill_valid));
`endif

endmodule
