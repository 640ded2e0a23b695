// =============================================================================
// pbl_l1.sv
// L1 data cache of one SM
// =============================================================================

module pbl_l1
  import pbl_pkg::*;
#(
    parameter variant_e VARIANT   = VARIANT_D,
    parameter int       NUM_SLICE = 16
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // SM requests and responses
    input  logic                         i_sm_req_valid,
    input  sm_req_t                      i_sm_req,
    output logic                         o_sm_req_ready,
    output logic                         o_sm_rsp_valid,
    output sm_rsp_t                      o_sm_rsp,
    input  logic                         i_sm_rsp_ready,
    // Shared-memory port over the carveout ways
    input  logic                         i_smem_en,
    input  logic       [ NUM_SECTOR-1:0] i_smem_we,
    input  logic       [SMEM_ADDR_W-1:0] i_smem_addr,
    input  logic       [     LINE_W-1:0] i_smem_wdata,
    output logic       [     LINE_W-1:0] o_smem_rdata,
    // Crossbar request (credits) and response (valid/ready)
    output logic                         o_xreq_valid,
    output xreq_flit_t                   o_xreq,
    input  logic                         i_xreq_credit,
    input  logic                         i_xrsp_valid,
    input  xrsp_flit_t                   i_xrsp,
    output logic                         o_xrsp_ready,
    // Carveout and quiesce handshake
    input  logic       [    CARVE_W-1:0] i_carveout,
    input  logic                         i_quiesce_req,
    output logic                         o_sm_idle_req,
    input  logic                         i_sm_idle_ack,
    output logic                         o_quiesced,
    output logic                         o_init_done
);

endmodule
