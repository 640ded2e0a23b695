// =============================================================================
// pbl_xbar.sv
// Request and response crossbar between SMs and slices
// =============================================================================

module pbl_xbar
  import pbl_pkg::*;
#(
    parameter int NUM_SM    = 16,
    parameter int NUM_SLICE = 16,
    parameter bit HOST_PORT = 1'b1,
    parameter int NUM_SRC   = NUM_SM + (HOST_PORT ? 1 : 0)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Sources: SMs 0..NUM_SM-1, then the host port
    input  logic       [   NUM_SRC-1:0]                  i_src_valid,
    input  xreq_flit_t [   NUM_SRC-1:0]                  i_src_flit,
    output logic       [   NUM_SRC-1:0]                  o_src_credit,
    // Slice request outputs, two lanes each, credits per partition queue
    output logic       [ NUM_SLICE-1:0][SLICE_LANES-1:0] o_slice_valid,
    output xreq_flit_t [ NUM_SLICE-1:0][SLICE_LANES-1:0] o_slice_flit,
    input  logic       [ NUM_SLICE-1:0][   NUM_PART-1:0] i_slice_credit,
    // Slice responses in
    input  logic       [ NUM_SLICE-1:0]                  i_rsp_valid,
    input  xrsp_flit_t [ NUM_SLICE-1:0]                  i_rsp_flit,
    output logic       [ NUM_SLICE-1:0]                  o_rsp_ready,
    // Responses out to SMs and the host port
    output logic       [   NUM_SRC-1:0]                  o_dst_valid,
    output xrsp_flit_t [   NUM_SRC-1:0]                  o_dst_flit,
    input  logic       [   NUM_SRC-1:0]                  i_dst_ready,
    // Routing configuration
    input  logic       [NUM_BUCKET-1:0][    SLICE_W-1:0] i_bucket_slice,
    input  logic       [    MAX_SM-1:0][     PART_W-1:0] i_sm_part,
    input  logic       [    PART_W-1:0]                  i_host_part,
    // Bucket migration control from the reconfiguration sequencer
    input  logic       [NUM_BUCKET-1:0]                  i_hold_mask,
    input  logic                                         i_drain_req,
    input  logic       [   SLICE_W-1:0]                  i_drain_slice,
    output logic                                         o_drain_sent,
    input  logic                                         i_release,
    output logic                                         o_hold_empty
);

endmodule
