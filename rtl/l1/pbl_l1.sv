// =============================================================================
// pbl_l1.sv
// L1 data cache of one SM
// =============================================================================

module pbl_l1
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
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

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic       [       L1_WAY_W:0] carve_ways;

  logic       [     NUM_WARP-1:0] phase;
  logic                           release_ok;
  logic       [        GEN_W-1:0] cur_gen;
  logic                           acc_load;
  logic                           acc_store;
  logic                           fence_offer;
  logic                           store_p3;
  logic       [       WARP_W-1:0] store_p3_warp;
  logic                           store_p3_phase;
  logic       [      EPOCH_W-1:0] epoch;
  logic                           bump;
  logic       [SCRUB_GROUP_W-1:0] scrub_group;
  logic                           tok_valid;
  logic       [       WARP_W-1:0] tok_warp;
  logic                           tok_ready;
  logic                           tok_answer;
  logic       [       WARP_W-1:0] tok_answer_warp;
  logic                           store_acked;
  logic       [        GEN_W-1:0] store_acked_gen;

  logic                           slot_wr;
  logic       [       SLOT_W-1:0] slot_wr_idx;
  logic       [  SLOT_DATA_W-1:0] slot_wdata;
  logic                           slot_release;
  logic       [  STORE_IDX_W-1:0] store_free_idx;
  logic                           store_alloc;
  logic       [   NUM_SECTOR-1:0] store_sectors;
  logic       [        GEN_W-1:0] store_gen;
  logic                           store_release;
  logic       [ ATOMIC_IDX_W-1:0] atomic_free_idx;
  logic                           atomic_alloc;
  logic                           atomic_64;
  logic                           atomic_release;
  logic       [       WARP_W-1:0] alloc_warp;
  logic       [    REQ_TAG_W-1:0] alloc_tag;
  logic                           alloc_phase;
  logic       [      L1_WAYS-1:0] way_clear;
  logic                           open_valid;
  logic       [     L1_SET_W-1:0] open_set;
  logic       [     L1_WAY_W-1:0] open_way;
  logic       [     L1_SET_W-1:0] rd_set;
  logic       [      L1_WAYS-1:0] rd_valid;
  way_epoch_t                     rd_epoch;
  logic                           enq_valid;
  l1_outq_t                       enq;
  logic                           outq_pop;

  logic       [  LINE_ADDR_W-1:0] lu_line;
  logic       [   NUM_SECTOR-1:0] lu_mask;
  logic       [     L1_MSHRS-1:0] lu_match;
  logic                           lu_open_valid;
  logic       [   MSHR_IDX_W-1:0] lu_open_idx;
  logic                           lu_subset;
  logic       [     L1_MSHRS-1:0] mshr_open;
  logic       [     L1_MSHRS-1:0] mshr_complete;
  logic       [     L1_MSHRS-1:0] mshr_full;
  logic                           mshr_free_valid;
  logic       [   MSHR_IDX_W-1:0] mshr_free_idx;
  logic       [     MSHR_IDX_W:0] mshr_free_cnt;
  logic                           alloc_valid;
  logic       [   MSHR_IDX_W-1:0] alloc_idx;
  logic       [  LINE_ADDR_W-1:0] alloc_line;
  logic                           merge_valid;
  logic       [   MSHR_IDX_W-1:0] merge_idx;
  l1_target_t                     target;
  logic       [     L1_MSHRS-1:0] close_mask;
  logic                           inst_valid;
  logic       [   MSHR_IDX_W-1:0] inst_idx;
  logic       [  LINE_ADDR_W-1:0] inst_line;
  logic       [   NUM_SECTOR-1:0] inst_mask;
  logic                           inst_pop;
  logic                           inst_rd;
  logic       [   MSHR_IDX_W-1:0] inst_rd_idx;
  logic       [       LINE_W-1:0] inst_rdata;
  logic                           inst_done;
  logic       [   MSHR_IDX_W-1:0] inst_done_idx;
  logic                           fill_valid;

  logic       [   NUM_SECTOR-1:0] data_rd;
  logic       [   NUM_SECTOR-1:0] data_wr;
  logic       [     L1_WAY_W-1:0] data_way;
  logic       [     L1_SET_W-1:0] data_set;
  logic       [       LINE_W-1:0] data_wdata;
  logic       [       LINE_W-1:0] data_rdata;

  logic                           fence_rsp_valid;
  l1_rsp_t                        fence_rsp;
  logic                           fence_rsp_grant;
  logic                           atomic_rsp_valid;
  l1_rsp_t                        atomic_rsp;
  logic                           atomic_rsp_grant;
  logic                           store_rsp_valid;
  l1_rsp_t                        store_rsp;
  logic                           store_rsp_grant;
  logic                           ans_valid;
  l1_rsp_t                        ans_rsp;
  logic                           ans_grant;
  logic                           hit_valid;
  l1_rsp_t                        hit_rsp;
  logic                           hit_release;
  logic                           rsp_fire;
  logic       [       WARP_W-1:0] rsp_fire_warp;
  logic                           rsp_fire_phase;
  logic                           rsp_fire_counted;

  logic                           pipe_idle;
  logic                           mshr_idle;
  logic                           out_idle;
  logic                           fence_idle;
  logic                           rsp_idle;
  logic                           xrsp_valid_r;
  xrsp_flit_t                     xrsp_r;
  logic                           idle_req_r;
  logic                           quiesced_r;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  pbl_l1_pipe u_pipe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sm_req_valid   (i_sm_req_valid),
      .i_sm_req         (i_sm_req),
      .o_sm_req_ready   (o_sm_req_ready),
      .o_init_done      (o_init_done),
      .i_carveout       (i_carveout),
      .i_quiesced       (quiesced_r),
      .o_carve_ways     (carve_ways),
      .i_phase          (phase),
      .i_release_ok     (release_ok),
      .o_acc_load       (acc_load),
      .o_acc_store      (acc_store),
      .o_fence_offer    (fence_offer),
      .o_store_p3       (store_p3),
      .o_store_p3_warp  (store_p3_warp),
      .o_store_p3_phase (store_p3_phase),
      .i_epoch          (epoch),
      .i_bump           (bump),
      .i_cur_gen        (cur_gen),
      .o_slot_wr        (slot_wr),
      .o_slot_wr_idx    (slot_wr_idx),
      .o_slot_wdata     (slot_wdata),
      .i_slot_release   (slot_release),
      .i_store_free_idx (store_free_idx),
      .o_store_alloc    (store_alloc),
      .o_store_sectors  (store_sectors),
      .o_store_gen      (store_gen),
      .i_store_release  (store_release),
      .i_atomic_free_idx(atomic_free_idx),
      .o_atomic_alloc   (atomic_alloc),
      .o_atomic_64      (atomic_64),
      .i_atomic_release (atomic_release),
      .o_alloc_warp     (alloc_warp),
      .o_alloc_tag      (alloc_tag),
      .o_alloc_phase    (alloc_phase),
      .o_enq_valid      (enq_valid),
      .o_enq            (enq),
      .i_outq_pop       (outq_pop),
      .i_tok_valid      (tok_valid),
      .i_tok_warp       (tok_warp),
      .o_tok_ready      (tok_ready),
      .o_lu_line        (lu_line),
      .o_lu_mask        (lu_mask),
      .i_lu_match       (lu_match),
      .i_lu_open_valid  (lu_open_valid),
      .i_lu_open_idx    (lu_open_idx),
      .i_lu_subset      (lu_subset),
      .i_mshr_open      (mshr_open),
      .i_mshr_complete  (mshr_complete),
      .i_mshr_full      (mshr_full),
      .i_mshr_free_valid(mshr_free_valid),
      .i_mshr_free_idx  (mshr_free_idx),
      .i_mshr_free_cnt  (mshr_free_cnt),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_idx      (alloc_idx),
      .o_alloc_line     (alloc_line),
      .o_merge_valid    (merge_valid),
      .o_merge_idx      (merge_idx),
      .o_target         (target),
      .o_close_mask     (close_mask),
      .i_inst_valid     (inst_valid),
      .i_inst_idx       (inst_idx),
      .i_inst_line      (inst_line),
      .i_inst_mask      (inst_mask),
      .o_inst_pop       (inst_pop),
      .o_inst_rd        (inst_rd),
      .o_inst_rd_idx    (inst_rd_idx),
      .i_inst_rdata     (inst_rdata),
      .o_inst_done      (inst_done),
      .o_inst_done_idx  (inst_done_idx),
      .o_way_clear      (way_clear),
      .o_open_valid     (open_valid),
      .o_open_set       (open_set),
      .o_open_way       (open_way),
      .o_rd_set         (rd_set),
      .i_rd_valid       (rd_valid),
      .i_rd_epoch       (rd_epoch),
      .o_data_rd        (data_rd),
      .o_data_wr        (data_wr),
      .o_data_way       (data_way),
      .o_data_set       (data_set),
      .o_data_wdata     (data_wdata),
      .i_data_rdata     (data_rdata),
      .o_rsp_valid      (hit_valid),
      .o_rsp            (hit_rsp),
      .i_rsp_release    (hit_release),
      .o_idle           (pipe_idle)
  );

  pbl_l1_lines u_lines (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch      (epoch),
      .i_scrub_group(scrub_group),
      .i_way_clear  (way_clear),
      .i_open_valid (open_valid),
      .i_open_set   (open_set),
      .i_open_way   (open_way),
      .i_rd_set     (rd_set),
      .o_rd_valid   (rd_valid),
      .o_rd_epoch   (rd_epoch)
  );

  // ---------------------------------------------------------------------------
  // Data array and shared memory
  // ---------------------------------------------------------------------------
  pbl_l1_data u_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_carve_ways(carve_ways),
      .i_rd        (data_rd),
      .i_wr        (data_wr),
      .i_way       (data_way),
      .i_set       (data_set),
      .i_wdata     (data_wdata),
      .o_rdata     (data_rdata),
      .i_smem_en   (i_smem_en),
      .i_smem_we   (i_smem_we),
      .i_smem_addr (i_smem_addr),
      .i_smem_wdata(i_smem_wdata),
      .o_smem_rdata(o_smem_rdata)
  );

  // ---------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------
  // Crossbar responses are registered before any decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xrsp_valid_r <= 1'b0;
    end else begin
      xrsp_valid_r <= i_xrsp_valid && o_xrsp_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_xrsp_valid) xrsp_r <= i_xrsp;
  end

  assign fill_valid = xrsp_valid_r && (xrsp_r.hdr.kind == XRSP_DATA);

  pbl_l1_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lu_line      (lu_line),
      .i_lu_mask      (lu_mask),
      .o_lu_match     (lu_match),
      .o_lu_open_valid(lu_open_valid),
      .o_lu_open_idx  (lu_open_idx),
      .o_lu_subset    (lu_subset),
      .o_open         (mshr_open),
      .o_complete     (mshr_complete),
      .o_full         (mshr_full),
      .o_free_valid   (mshr_free_valid),
      .o_free_idx     (mshr_free_idx),
      .o_free_cnt     (mshr_free_cnt),
      .i_alloc_valid  (alloc_valid),
      .i_alloc_idx    (alloc_idx),
      .i_alloc_line   (alloc_line),
      .i_alloc_mask   (target.sector_mask),
      .i_merge_valid  (merge_valid),
      .i_merge_idx    (merge_idx),
      .i_target       (target),
      .i_close_mask   (close_mask),
      .i_bump         (bump),
      .i_fill_valid   (fill_valid),
      .i_fill_idx     (xrsp_r.hdr.txn[MSHR_IDX_W-1:0]),
      .i_fill_sector  (xrsp_r.hdr.sector),
      .i_fill_err     (xrsp_r.hdr.err != ERR_NONE),
      .i_fill_data    (xrsp_r.data),
      .o_inst_valid   (inst_valid),
      .o_inst_idx     (inst_idx),
      .o_inst_line    (inst_line),
      .o_inst_mask    (inst_mask),
      .i_inst_pop     (inst_pop),
      .i_inst_rd      (inst_rd),
      .i_inst_rd_idx  (inst_rd_idx),
      .o_inst_rdata   (inst_rdata),
      .i_inst_done    (inst_done),
      .i_inst_done_idx(inst_done_idx),
      .o_ans_valid    (ans_valid),
      .o_ans          (ans_rsp),
      .i_ans_grant    (ans_grant),
      .o_idle         (mshr_idle)
  );

  // ---------------------------------------------------------------------------
  // Outbound flits and write tracking
  // ---------------------------------------------------------------------------
  pbl_l1_out u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_wr         (slot_wr),
      .i_slot_wr_idx     (slot_wr_idx),
      .i_slot_wdata      (slot_wdata),
      .o_slot_release    (slot_release),
      .o_store_free_idx  (store_free_idx),
      .i_store_alloc     (store_alloc),
      .i_store_sectors   (store_sectors),
      .i_store_gen       (store_gen),
      .o_store_release   (store_release),
      .o_atomic_free_idx (atomic_free_idx),
      .i_atomic_alloc    (atomic_alloc),
      .i_atomic_64       (atomic_64),
      .o_atomic_release  (atomic_release),
      .i_alloc_warp      (alloc_warp),
      .i_alloc_tag       (alloc_tag),
      .i_alloc_phase     (alloc_phase),
      .i_enq_valid       (enq_valid),
      .i_enq             (enq),
      .o_pop             (outq_pop),
      .o_xreq_valid      (o_xreq_valid),
      .o_xreq            (o_xreq),
      .i_xreq_credit     (i_xreq_credit),
      .i_xrsp_valid      (xrsp_valid_r),
      .i_xrsp            (xrsp_r),
      .o_store_acked     (store_acked),
      .o_store_acked_gen (store_acked_gen),
      .o_tok_answer      (tok_answer),
      .o_tok_answer_warp (tok_answer_warp),
      .o_store_rsp_valid (store_rsp_valid),
      .o_store_rsp       (store_rsp),
      .i_store_rsp_grant (store_rsp_grant),
      .o_atomic_rsp_valid(atomic_rsp_valid),
      .o_atomic_rsp      (atomic_rsp),
      .i_atomic_rsp_grant(atomic_rsp_grant),
      .o_idle            (out_idle)
  );

  // ---------------------------------------------------------------------------
  // Fence engine
  // ---------------------------------------------------------------------------
  pbl_l1_fence #(
      .VARIANT  (VARIANT),
      .NUM_SLICE(NUM_SLICE)
  ) u_fence (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_acc_load       (acc_load),
      .i_acc_store      (acc_store),
      .i_fence_offer    (fence_offer),
      .i_acc_warp       (i_sm_req.warp),
      .i_acc_tag        (i_sm_req.tag),
      .i_acc_scope      (i_sm_req.scope),
      .i_acc_type       (i_sm_req.fence),
      .o_phase          (phase),
      .o_release_ok     (release_ok),
      .o_cur_gen        (cur_gen),
      .i_store_p3       (store_p3),
      .i_store_p3_warp  (store_p3_warp),
      .i_store_p3_phase (store_p3_phase),
      .i_rsp_fire       (rsp_fire),
      .i_rsp_warp       (rsp_fire_warp),
      .i_rsp_phase      (rsp_fire_phase),
      .i_rsp_counted    (rsp_fire_counted),
      .i_store_acked    (store_acked),
      .i_store_acked_gen(store_acked_gen),
      .o_tok_valid      (tok_valid),
      .o_tok_warp       (tok_warp),
      .i_tok_ready      (tok_ready),
      .i_tok_answer     (tok_answer),
      .i_tok_answer_warp(tok_answer_warp),
      .o_epoch          (epoch),
      .o_bump           (bump),
      .o_scrub_group    (scrub_group),
      .o_rsp_valid      (fence_rsp_valid),
      .o_rsp            (fence_rsp),
      .i_rsp_grant      (fence_rsp_grant),
      .o_idle           (fence_idle)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  pbl_l1_rsp u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fence_valid (fence_rsp_valid),
      .i_fence       (fence_rsp),
      .i_atomic_valid(atomic_rsp_valid),
      .i_atomic      (atomic_rsp),
      .i_store_valid (store_rsp_valid),
      .i_store       (store_rsp),
      .i_ans_valid   (ans_valid),
      .i_ans         (ans_rsp),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit_rsp),
      .o_fence_grant (fence_rsp_grant),
      .o_atomic_grant(atomic_rsp_grant),
      .o_store_grant (store_rsp_grant),
      .o_ans_grant   (ans_grant),
      .o_hit_release (hit_release),
      .o_sm_rsp_valid(o_sm_rsp_valid),
      .o_sm_rsp      (o_sm_rsp),
      .i_sm_rsp_ready(i_sm_rsp_ready),
      .o_fire        (rsp_fire),
      .o_fire_warp   (rsp_fire_warp),
      .o_fire_phase  (rsp_fire_phase),
      .o_fire_counted(rsp_fire_counted),
      .o_idle        (rsp_idle)
  );

  // Fills, acks, atomic results and token answers all land in reserved space,
  // so the port is ready whenever the L1 is out of reset.
  assign o_xrsp_ready = o_init_done && i_rst_n;

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_req_r <= 1'b0;
      quiesced_r <= 1'b0;
    end else begin
      idle_req_r <= i_quiesce_req;
      quiesced_r <= i_quiesce_req && idle_req_r && i_sm_idle_ack && pipe_idle && mshr_idle &&
          out_idle && fence_idle && rsp_idle;
    end
  end

  assign o_sm_idle_req = idle_req_r;
  assign o_quiesced    = quiesced_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // Requests accepted and not yet answered, to check one response per request
  logic [9:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 10'(i_sm_req_valid && o_sm_req_ready) -
          10'(o_sm_rsp_valid && i_sm_rsp_ready);
    end
  end

  a_rsp_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sm_rsp_valid |-> (outstanding_r != '0));
  a_quiesced_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiesced |-> (outstanding_r == '0));
  a_req_ready_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sm_req_ready |-> o_init_done);
  a_xreq_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_xreq_valid));
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sm_rsp_valid && !i_sm_rsp_ready) |=> (o_sm_rsp_valid && $stable(
      o_sm_rsp
  )));
  a_xrsp_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid |-> (xrsp_r.hdr.txn[XTXN_W-1-:2] == TXN_LOAD));
`endif

endmodule
