// =============================================================================
// pbl_l1_cover.sv
// SM port cover points of one L1
// =============================================================================

module pbl_l1_cover
  import pbl_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_sm_req_valid,
    input sm_req_t                  i_sm_req,
    input logic                     o_sm_req_ready,
    input logic                     o_sm_rsp_valid,
    input sm_rsp_t                  o_sm_rsp,
    input logic                     i_sm_rsp_ready,
    input logic                     i_smem_en,
    input logic       [CARVE_W-1:0] i_carveout,
    input logic                     i_xrsp_valid,
    input xrsp_flit_t               i_xrsp,
    input logic                     o_xrsp_ready
);

  localparam int WINDOW = 32;

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic                   take;
  logic                   rsp_take;
  logic                   take_load;
  logic                   take_store;
  logic                   take_atomic;
  logic                   take_acquire;
  logic                   take_gpu_acquire;
  logic [LINE_ADDR_W-1:0] line;

  assign take = i_sm_req_valid && o_sm_req_ready;
  assign rsp_take = o_sm_rsp_valid && i_sm_rsp_ready;
  assign take_load = take && (i_sm_req.op == SM_LOAD);
  assign take_store = take && (i_sm_req.op == SM_STORE);
  assign take_atomic = take && (i_sm_req.op == SM_ATOMIC);
  assign take_acquire = take && (i_sm_req.op == SM_FENCE) && (i_sm_req.fence == FENCE_ACQ);
  assign take_gpu_acquire = take_acquire &&
      ((i_sm_req.scope == SCOPE_GPU) || (i_sm_req.scope == SCOPE_SYS));
  assign line = i_sm_req.addr[PA_W-1:LINE_OFF_W];

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------
  // Declaration values, not reset, so that the first reset after time zero
  // is not mistaken for a reset in mid-traffic
  bit              rst_prev = 1'b0;
  int              outstanding = 0;
  int              fills_since_acquire = 0;
  bit [WINDOW-1:0] acquire_history = '0;
  bit [WINDOW-1:0] load_history = '0;
  bit              stored                  [logic [LINE_ADDR_W-1:0]];

  always @(posedge i_clk) begin
    rst_prev <= i_rst_n;
    if (!i_rst_n) begin
      outstanding <= 0;
      fills_since_acquire <= 0;
      acquire_history <= '0;
      load_history <= '0;
      stored.delete();
    end else begin
      outstanding <= outstanding + int'(take) - int'(rsp_take);
      if (take_gpu_acquire) fills_since_acquire <= 0;
      else if (i_xrsp_valid && o_xrsp_ready && (i_xrsp.hdr.kind == XRSP_DATA))
        fills_since_acquire <= fills_since_acquire + 1;
      acquire_history <= {acquire_history[WINDOW-2:0], take_gpu_acquire};
      load_history <= {load_history[WINDOW-2:0], take_load};
      if (take_store && (i_sm_req.scope != 2'd3)) stored[line] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Load of own store, scope by extent
  // ---------------------------------------------------------------------------
  covergroup cg_own_load with function sample (scope_e scope, bit full);
    cp_scope: coverpoint scope {
      bins cta = {SCOPE_CTA}; bins gpu = {SCOPE_GPU}; bins sys = {SCOPE_SYS};
    }
    cp_extent: coverpoint full {bins partial = {1'b0}; bins full = {1'b1};}
    x_scope_extent: cross cp_scope, cp_extent;
  endgroup

  // ---------------------------------------------------------------------------
  // Stale copy when an acquire invalidates
  // ---------------------------------------------------------------------------
  covergroup cg_stale_acquire with function sample (scope_e scope);
    cp_scope: coverpoint scope {bins gpu = {SCOPE_GPU}; bins sys = {SCOPE_SYS};}
  endgroup

  // ---------------------------------------------------------------------------
  // Carveout code beside cache traffic
  // ---------------------------------------------------------------------------
  covergroup cg_carveout with function sample (logic [CARVE_W-1:0] code);
    cp_code: coverpoint code {
      bins ways_0 = {2'd0}; bins ways_2 = {2'd1}; bins ways_4 = {2'd2}; bins ways_6 = {2'd3};
    }
  endgroup

  cg_own_load      u_own_load = new;
  cg_stale_acquire u_stale_acquire = new;
  cg_carveout      u_carveout = new;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (take_load && (i_sm_req.scope != 2'd3) && stored.exists(line))
        u_own_load.sample(i_sm_req.scope, i_sm_req.sector_mask == '1);
      if (take_gpu_acquire && (fills_since_acquire != 0)) u_stale_acquire.sample(i_sm_req.scope);
      if (i_smem_en && take) u_carveout.sample(i_carveout);
    end
  end

  // ---------------------------------------------------------------------------
  // Malformed request kinds
  // ---------------------------------------------------------------------------
  c_malformed_scope :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && (i_sm_req.scope == 2'd3));
  c_malformed_sectors :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_load && (i_sm_req.sector_mask == '0));
  c_malformed_bytes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_store && (i_sm_req.byte_mask == '0));
  c_malformed_align_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_atomic && !i_sm_req.amo_64 && (i_sm_req.addr[1:0] != 2'd0));
  c_malformed_align_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_atomic && i_sm_req.amo_64 && (i_sm_req.addr[2:0] != 3'd0));
  c_malformed_fp_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_atomic && i_sm_req.amo_64 &&
      ((i_sm_req.amo_op == AMO_FADD32) || (i_sm_req.amo_op == AMO_FADD16X2)));
  c_malformed_amo_op :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_atomic && (i_sm_req.amo_op > AMO_FADD16X2));
  c_malformed_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && (o_sm_rsp.err == ERR_MALFORMED));

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, request in the first cycle after reset
  // ---------------------------------------------------------------------------
  c_reset_mid_traffic :
  cover property (@(posedge i_clk) rst_prev && !i_rst_n && (outstanding != 0));
  c_request_after_reset :
  cover property (@(posedge i_clk) !rst_prev && i_rst_n && i_sm_req_valid);

  // ---------------------------------------------------------------------------
  // Acquire storm: 16 GPU or SYS acquires within 32 cycles beside loads
  // ---------------------------------------------------------------------------
  c_acquire_storm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      acquire_history
  ) >= 16) && ($countones(
      load_history
  ) >= 4));

endmodule

bind pbl_l1 pbl_l1_cover u_cover (.*);
