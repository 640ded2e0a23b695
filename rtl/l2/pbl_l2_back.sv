// =============================================================================
// pbl_l2_back.sv
// Slice back end: data banks, write-back and memory port
// =============================================================================

module pbl_l2_back
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int SLICE_ID   = 0
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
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
    output logic                                         o_mrd_ready,
    output logic                                         o_fill_valid,
    output fill_done_t                                   o_fill,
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
    // Status
    output logic       [NUM_BUCKET-1:0]                  o_bucket_busy,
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
      .o_fill_valid (o_fill_valid),
      .o_fill       (o_fill),
      .o_evict_valid(evict_valid),
      .o_evict      (evict),
      .i_drsp_valid (i_drsp_valid),
      .i_drsp       (i_drsp),
      .o_drsp_afull (o_drsp_afull),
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
      .i_mrd_valid    (i_mrd_valid),
      .i_mrd          (i_mrd),
      .o_mrd_ready    (o_mrd_ready),
      .o_fill_valid   (fill_beat_valid),
      .o_fill         (fill_beat),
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
  // Events
  // ===========================================================================
  always_comb begin
    o_evt              = '0;
    o_evt.data_corr    = ecc.corr;
    o_evt.data_uncorr  = ecc.uncorr;
    o_evt.ecc_addr     = {ecc.line, ecc.sector, ecc.word, 3'b000};
    o_evt.ecc_syndrome = ecc.syndrome;
    o_evt.mem_rd_err   = rd_err;
    o_evt.mem_wr_err   = wr_err;
    o_evt.mem_err_addr = wr_err ? wr_err_addr : rd_err_addr;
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
        i_bank_valid[bank] |-> (i_bank_cmd[bank].rsp.slice == SLICE_W'(SLICE_ID)));
  end
  a_drsp_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drsp_valid |-> (i_drsp.hdr.slice == SLICE_W'(SLICE_ID)));
  a_fill_pulse_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_fill_valid));
`endif

endmodule
