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

endmodule
