// =============================================================================
// pbl_l2_slice.sv
// One L2 slice: input queues, tag pipeline, MSHRs and back end
// =============================================================================

module pbl_l2_slice
  import pbl_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       SLICE_SETS = 256,
    parameter int       SLICE_ID   = 0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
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

endmodule
