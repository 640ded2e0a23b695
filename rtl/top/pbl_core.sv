// =============================================================================
// pbl_core.sv
// L1s, crossbar, L2 slices and registers
// =============================================================================

module pbl_core
  import pbl_pkg::*;
  import pbl_reconfig_pkg::*;
#(
    parameter variant_e VARIANT    = VARIANT_D,
    parameter int       NUM_SM     = 16,
    parameter int       NUM_SLICE  = 16,
    parameter int       SLICE_SETS = 256
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // SM ports
    input  logic       [      NUM_SM-1:0]                  i_sm_req_valid,
    input  sm_req_t    [      NUM_SM-1:0]                  i_sm_req,
    output logic       [      NUM_SM-1:0]                  o_sm_req_ready,
    output logic       [      NUM_SM-1:0]                  o_sm_rsp_valid,
    output sm_rsp_t    [      NUM_SM-1:0]                  o_sm_rsp,
    input  logic       [      NUM_SM-1:0]                  i_sm_rsp_ready,
    input  logic       [      NUM_SM-1:0]                  i_smem_en,
    input  logic       [      NUM_SM-1:0][ NUM_SECTOR-1:0] i_smem_we,
    input  logic       [      NUM_SM-1:0][SMEM_ADDR_W-1:0] i_smem_addr,
    input  logic       [      NUM_SM-1:0][     LINE_W-1:0] i_smem_wdata,
    output logic       [      NUM_SM-1:0][     LINE_W-1:0] o_smem_rdata,
    output logic       [      NUM_SM-1:0]                  o_sm_idle_req,
    input  logic       [      NUM_SM-1:0]                  i_sm_idle_ack,
    // Memory masters, one per slice
    output logic       [   NUM_SLICE-1:0]                  o_mem_awvalid,
    output mem_ax_t    [   NUM_SLICE-1:0]                  o_mem_aw,
    input  logic       [   NUM_SLICE-1:0]                  i_mem_awready,
    output logic       [   NUM_SLICE-1:0]                  o_mem_wvalid,
    output mem_w_t     [   NUM_SLICE-1:0]                  o_mem_w,
    input  logic       [   NUM_SLICE-1:0]                  i_mem_wready,
    input  logic       [   NUM_SLICE-1:0]                  i_mem_bvalid,
    input  mem_b_t     [   NUM_SLICE-1:0]                  i_mem_b,
    output logic       [   NUM_SLICE-1:0]                  o_mem_bready,
    output logic       [   NUM_SLICE-1:0]                  o_mem_arvalid,
    output mem_ax_t    [   NUM_SLICE-1:0]                  o_mem_ar,
    input  logic       [   NUM_SLICE-1:0]                  i_mem_arready,
    input  logic       [   NUM_SLICE-1:0]                  i_mem_rvalid,
    input  mem_r_t     [   NUM_SLICE-1:0]                  i_mem_r,
    output logic       [   NUM_SLICE-1:0]                  o_mem_rready,
    // System port channels per slice, used by the I system port
    output logic       [   NUM_SLICE-1:0]                  o_sys_arvalid,
    output sys_ax_t    [   NUM_SLICE-1:0]                  o_sys_ar,
    input  logic       [   NUM_SLICE-1:0]                  i_sys_arready,
    output logic       [   NUM_SLICE-1:0]                  o_sys_awvalid,
    output sys_ax_t    [   NUM_SLICE-1:0]                  o_sys_aw,
    input  logic       [   NUM_SLICE-1:0]                  i_sys_awready,
    output logic       [   NUM_SLICE-1:0]                  o_sys_wvalid,
    output mem_w_t     [   NUM_SLICE-1:0]                  o_sys_w,
    input  logic       [   NUM_SLICE-1:0]                  i_sys_wready,
    input  logic       [   NUM_SLICE-1:0]                  i_sys_bvalid,
    input  sys_b_t     [   NUM_SLICE-1:0]                  i_sys_b,
    output logic       [   NUM_SLICE-1:0]                  o_sys_bready,
    input  logic       [   NUM_SLICE-1:0]                  i_sys_rvalid,
    input  sys_r_t     [   NUM_SLICE-1:0]                  i_sys_r,
    output logic       [   NUM_SLICE-1:0]                  o_sys_rready,
    // Host source on the crossbar, used by the D system port
    // Variant I has no host source, so these inputs are unread there
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           i_host_req_valid,
    input  xreq_flit_t                                     i_host_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                           o_host_req_credit,
    output logic                                           o_host_rsp_valid,
    output xrsp_flit_t                                     o_host_rsp,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           i_host_rsp_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // APB4 slave
    input  logic                                           i_apb_psel,
    input  logic                                           i_apb_penable,
    input  logic                                           i_apb_pwrite,
    input  logic       [  APB_ADDR_W-1:0]                  i_apb_paddr,
    input  logic       [  APB_DATA_W-1:0]                  i_apb_pwdata,
    input  logic       [APB_DATA_W/8-1:0]                  i_apb_pstrb,
    input  logic       [             2:0]                  i_apb_pprot,
    output logic       [  APB_DATA_W-1:0]                  o_apb_prdata,
    output logic                                           o_apb_pready,
    output logic                                           o_apb_pslverr,
    output logic                                           o_irq,
    output logic                                           o_init_done,
    // Host port hold during a commit, used by the D system port
    output logic                                           o_host_hold,
    input  logic                                           i_host_idle
);

  localparam bit HOST_PORT = (VARIANT == VARIANT_D);
  localparam int NUM_SRC = NUM_SM + (HOST_PORT ? 1 : 0);

  // ---------------------------------------------------------------------------
  // Registers and reconfiguration sequencer
  // ---------------------------------------------------------------------------
  cfg_t                                        cfg;
  l2_evt_t    [ NUM_SLICE-1:0]                 slice_evt;
  logic       [    NUM_SM-1:0]                 l1_init_done;
  logic       [ NUM_SLICE-1:0]                 slice_init_done;
  shadow_t                                     shadow;
  logic                                        commit_req;
  logic                                        maint_req;
  sw_maint_t                                   maint_sw;
  logic                                        rc_busy;
  logic                                        rc_commit_busy;
  step_e                                       rc_step;
  rc_err_e                                     rc_err;
  logic                                        rc_commit_done;
  logic                                        rc_maint_done;
  logic                                        rc_reject;
  logic       [NUM_BUCKET-1:0]                 hold_mask;
  logic                                        drain_req;
  logic       [   SLICE_W-1:0]                 drain_slice;
  logic                                        drain_sent;
  logic                                        hold_release;
  logic                                        hold_empty;
  logic       [ NUM_SLICE-1:0]                 maint_start;
  maint_cmd_t                                  maint_cmd;
  logic       [ NUM_SLICE-1:0]                 maint_busy;
  logic       [   L2_WAYS-1:0]                 frozen_ways;
  logic       [ NUM_SLICE-1:0][NUM_BUCKET-1:0] bucket_busy;
  logic       [ NUM_SLICE-1:0]                 drain_seen;
  logic       [    NUM_SM-1:0]                 quiesce_req;
  logic       [    NUM_SM-1:0]                 quiesced;
  logic                                        host_hold;
  logic                                        host_idle;

  // Variant I has no host port to hold
  assign host_idle   = HOST_PORT && i_host_idle;
  assign o_host_hold = host_hold;

  assign o_init_done = (&l1_init_done) && (&slice_init_done);

  pbl_regs #(
      .VARIANT   (VARIANT),
      .NUM_SM    (NUM_SM),
      .NUM_SLICE (NUM_SLICE),
      .SLICE_SETS(SLICE_SETS)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_shadow     (shadow),
      .o_commit_req (commit_req),
      .o_maint_req  (maint_req),
      .o_maint      (maint_sw),
      .i_live       (cfg),
      .i_busy       (rc_busy),
      .i_commit_busy(rc_commit_busy),
      .i_step       (rc_step),
      .i_err        (rc_err),
      .i_commit_done(rc_commit_done),
      .i_maint_done (rc_maint_done),
      .i_reject     (rc_reject),
      .i_host_hold  (host_hold),
      .i_host_idle  (host_idle),
      .i_init_done  (o_init_done),
      .i_slice_evt  (slice_evt),
      .o_irq        (o_irq)
  );

  pbl_reconfig #(
      .VARIANT  (VARIANT),
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE)
  ) u_reconfig (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_commit_req (commit_req),
      .i_shadow     (shadow),
      .i_maint_req  (maint_req),
      .i_maint      (maint_sw),
      .o_cfg        (cfg),
      .o_busy       (rc_busy),
      .o_commit_busy(rc_commit_busy),
      .o_step       (rc_step),
      .o_err        (rc_err),
      .o_commit_done(rc_commit_done),
      .o_maint_done (rc_maint_done),
      .o_reject     (rc_reject),
      .o_hold_mask  (hold_mask),
      .o_drain_req  (drain_req),
      .o_drain_slice(drain_slice),
      .i_drain_sent (drain_sent),
      .o_release    (hold_release),
      .i_hold_empty (hold_empty),
      .o_maint_start(maint_start),
      .o_maint_cmd  (maint_cmd),
      .i_maint_busy (maint_busy),
      .o_frozen_ways(frozen_ways),
      .i_bucket_busy(bucket_busy),
      .i_drain_seen (drain_seen),
      .o_quiesce_req(quiesce_req),
      .i_quiesced   (quiesced),
      .o_host_hold  (host_hold),
      .i_host_idle  (host_idle)
  );

  // ---------------------------------------------------------------------------
  // Crossbar sources and destinations
  // ---------------------------------------------------------------------------
  logic       [  NUM_SRC-1:0]                  src_valid;
  xreq_flit_t [  NUM_SRC-1:0]                  src_flit;
  logic       [  NUM_SRC-1:0]                  src_credit;
  logic       [  NUM_SRC-1:0]                  dst_valid;
  xrsp_flit_t [  NUM_SRC-1:0]                  dst_flit;
  logic       [  NUM_SRC-1:0]                  dst_ready;
  logic       [NUM_SLICE-1:0][SLICE_LANES-1:0] slice_req_valid;
  xreq_flit_t [NUM_SLICE-1:0][SLICE_LANES-1:0] slice_req_flit;
  logic       [NUM_SLICE-1:0][   NUM_PART-1:0] slice_req_credit;
  logic       [NUM_SLICE-1:0]                  slice_rsp_valid;
  xrsp_flit_t [NUM_SLICE-1:0]                  slice_rsp_flit;
  logic       [NUM_SLICE-1:0]                  slice_rsp_ready;

  // ---------------------------------------------------------------------------
  // L1 caches
  // ---------------------------------------------------------------------------
  for (genvar sm = 0; sm < NUM_SM; sm++) begin : g_l1
    pbl_l1 #(
        .VARIANT  (VARIANT),
        .NUM_SLICE(NUM_SLICE)
    ) u_l1 (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_sm_req_valid(i_sm_req_valid[sm]),
        .i_sm_req      (i_sm_req[sm]),
        .o_sm_req_ready(o_sm_req_ready[sm]),
        .o_sm_rsp_valid(o_sm_rsp_valid[sm]),
        .o_sm_rsp      (o_sm_rsp[sm]),
        .i_sm_rsp_ready(i_sm_rsp_ready[sm]),
        .i_smem_en     (i_smem_en[sm]),
        .i_smem_we     (i_smem_we[sm]),
        .i_smem_addr   (i_smem_addr[sm]),
        .i_smem_wdata  (i_smem_wdata[sm]),
        .o_smem_rdata  (o_smem_rdata[sm]),
        .o_xreq_valid  (src_valid[sm]),
        .o_xreq        (src_flit[sm]),
        .i_xreq_credit (src_credit[sm]),
        .i_xrsp_valid  (dst_valid[sm]),
        .i_xrsp        (dst_flit[sm]),
        .o_xrsp_ready  (dst_ready[sm]),
        .i_carveout    (cfg.carveout[sm]),
        .i_quiesce_req (quiesce_req[sm]),
        .o_sm_idle_req (o_sm_idle_req[sm]),
        .i_sm_idle_ack (i_sm_idle_ack[sm]),
        .o_quiesced    (quiesced[sm]),
        .o_init_done   (l1_init_done[sm])
    );
  end

  // ---------------------------------------------------------------------------
  // Host source
  // ---------------------------------------------------------------------------
  if (HOST_PORT) begin : g_host
    assign src_valid[NUM_SM] = i_host_req_valid;
    assign src_flit[NUM_SM]  = i_host_req;
    assign o_host_req_credit = src_credit[NUM_SM];
    assign o_host_rsp_valid  = dst_valid[NUM_SM];
    assign o_host_rsp        = dst_flit[NUM_SM];
    assign dst_ready[NUM_SM] = i_host_rsp_ready;
  end else begin : g_no_host
    assign o_host_req_credit = 1'b0;
    assign o_host_rsp_valid  = 1'b0;
    assign o_host_rsp        = '0;
  end

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------
  pbl_xbar #(
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE),
      .HOST_PORT(HOST_PORT)
  ) u_xbar (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_src_valid   (src_valid),
      .i_src_flit    (src_flit),
      .o_src_credit  (src_credit),
      .o_slice_valid (slice_req_valid),
      .o_slice_flit  (slice_req_flit),
      .i_slice_credit(slice_req_credit),
      .i_rsp_valid   (slice_rsp_valid),
      .i_rsp_flit    (slice_rsp_flit),
      .o_rsp_ready   (slice_rsp_ready),
      .o_dst_valid   (dst_valid),
      .o_dst_flit    (dst_flit),
      .i_dst_ready   (dst_ready),
      .i_bucket_slice(cfg.bucket_slice),
      .i_sm_part     (cfg.sm_part),
      .i_host_part   (cfg.host_part),
      .i_hold_mask   (hold_mask),
      .i_drain_req   (drain_req),
      .i_drain_slice (drain_slice),
      .o_drain_sent  (drain_sent),
      .i_release     (hold_release),
      .o_hold_empty  (hold_empty)
  );

  // ---------------------------------------------------------------------------
  // L2 slices
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_slice
    pbl_l2_slice #(
        .VARIANT   (VARIANT),
        .SLICE_SETS(SLICE_SETS)
    ) u_slice (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_slice_id   (SLICE_W'(slice)),
        .i_req_valid  (slice_req_valid[slice]),
        .i_req_flit   (slice_req_flit[slice]),
        .o_req_credit (slice_req_credit[slice]),
        .o_rsp_valid  (slice_rsp_valid[slice]),
        .o_rsp_flit   (slice_rsp_flit[slice]),
        .i_rsp_ready  (slice_rsp_ready[slice]),
        .o_mem_awvalid(o_mem_awvalid[slice]),
        .o_mem_aw     (o_mem_aw[slice]),
        .i_mem_awready(i_mem_awready[slice]),
        .o_mem_wvalid (o_mem_wvalid[slice]),
        .o_mem_w      (o_mem_w[slice]),
        .i_mem_wready (i_mem_wready[slice]),
        .i_mem_bvalid (i_mem_bvalid[slice]),
        .i_mem_b      (i_mem_b[slice]),
        .o_mem_bready (o_mem_bready[slice]),
        .o_mem_arvalid(o_mem_arvalid[slice]),
        .o_mem_ar     (o_mem_ar[slice]),
        .i_mem_arready(i_mem_arready[slice]),
        .i_mem_rvalid (i_mem_rvalid[slice]),
        .i_mem_r      (i_mem_r[slice]),
        .o_mem_rready (o_mem_rready[slice]),
        .o_sys_arvalid(o_sys_arvalid[slice]),
        .o_sys_ar     (o_sys_ar[slice]),
        .i_sys_arready(i_sys_arready[slice]),
        .o_sys_awvalid(o_sys_awvalid[slice]),
        .o_sys_aw     (o_sys_aw[slice]),
        .i_sys_awready(i_sys_awready[slice]),
        .o_sys_wvalid (o_sys_wvalid[slice]),
        .o_sys_w      (o_sys_w[slice]),
        .i_sys_wready (i_sys_wready[slice]),
        .i_sys_bvalid (i_sys_bvalid[slice]),
        .i_sys_b      (i_sys_b[slice]),
        .o_sys_bready (o_sys_bready[slice]),
        .i_sys_rvalid (i_sys_rvalid[slice]),
        .i_sys_r      (i_sys_r[slice]),
        .o_sys_rready (o_sys_rready[slice]),
        .i_maint_start(maint_start[slice]),
        .i_maint_cmd  (maint_cmd),
        .o_maint_busy (maint_busy[slice]),
        .i_way_mask   (cfg.way_mask),
        .i_quota      (cfg.quota),
        .i_frozen_ways(frozen_ways),
        .o_init_done  (slice_init_done[slice]),
        .o_evt        (slice_evt[slice]),
        .o_bucket_busy(bucket_busy[slice]),
        .o_drain_seen (drain_seen[slice])
    );
  end

endmodule
