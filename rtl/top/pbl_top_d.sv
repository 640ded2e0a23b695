// =============================================================================
// pbl_top_d.sv
// Discrete-die top with AXI4 slave system port
// =============================================================================

module pbl_top_d
  import pbl_pkg::*;
#(
    parameter int NUM_SM     = 16,
    parameter int NUM_SLICE  = 16,
    parameter int SLICE_SETS = 256
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // SM ports
    input  logic    [      NUM_SM-1:0]                  i_sm_req_valid,
    input  sm_req_t [      NUM_SM-1:0]                  i_sm_req,
    output logic    [      NUM_SM-1:0]                  o_sm_req_ready,
    output logic    [      NUM_SM-1:0]                  o_sm_rsp_valid,
    output sm_rsp_t [      NUM_SM-1:0]                  o_sm_rsp,
    input  logic    [      NUM_SM-1:0]                  i_sm_rsp_ready,
    input  logic    [      NUM_SM-1:0]                  i_smem_en,
    input  logic    [      NUM_SM-1:0][ NUM_SECTOR-1:0] i_smem_we,
    input  logic    [      NUM_SM-1:0][SMEM_ADDR_W-1:0] i_smem_addr,
    input  logic    [      NUM_SM-1:0][     LINE_W-1:0] i_smem_wdata,
    output logic    [      NUM_SM-1:0][     LINE_W-1:0] o_smem_rdata,
    output logic    [      NUM_SM-1:0]                  o_sm_idle_req,
    input  logic    [      NUM_SM-1:0]                  i_sm_idle_ack,
    // Memory masters, AXI4 256-bit, one per slice
    output logic    [   NUM_SLICE-1:0]                  o_mem_awvalid,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_awready,
    output logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] o_mem_awid,
    output logic    [   NUM_SLICE-1:0][       PA_W-1:0] o_mem_awaddr,
    output logic    [   NUM_SLICE-1:0][            7:0] o_mem_awlen,
    output logic    [   NUM_SLICE-1:0][            2:0] o_mem_awsize,
    output logic    [   NUM_SLICE-1:0][            1:0] o_mem_awburst,
    output logic    [   NUM_SLICE-1:0]                  o_mem_wvalid,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_wready,
    output logic    [   NUM_SLICE-1:0][ AXI_DATA_W-1:0] o_mem_wdata,
    output logic    [   NUM_SLICE-1:0][ AXI_STRB_W-1:0] o_mem_wstrb,
    output logic    [   NUM_SLICE-1:0]                  o_mem_wlast,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_bvalid,
    output logic    [   NUM_SLICE-1:0]                  o_mem_bready,
    input  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] i_mem_bid,
    input  logic    [   NUM_SLICE-1:0][            1:0] i_mem_bresp,
    output logic    [   NUM_SLICE-1:0]                  o_mem_arvalid,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_arready,
    output logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] o_mem_arid,
    output logic    [   NUM_SLICE-1:0][       PA_W-1:0] o_mem_araddr,
    output logic    [   NUM_SLICE-1:0][            7:0] o_mem_arlen,
    output logic    [   NUM_SLICE-1:0][            2:0] o_mem_arsize,
    output logic    [   NUM_SLICE-1:0][            1:0] o_mem_arburst,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_rvalid,
    output logic    [   NUM_SLICE-1:0]                  o_mem_rready,
    input  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] i_mem_rid,
    input  logic    [   NUM_SLICE-1:0][ AXI_DATA_W-1:0] i_mem_rdata,
    input  logic    [   NUM_SLICE-1:0][            1:0] i_mem_rresp,
    input  logic    [   NUM_SLICE-1:0]                  i_mem_rlast,
    // System port: AXI4 256-bit slave for host and peer traffic
    input  logic                                        i_host_awvalid,
    output logic                                        o_host_awready,
    input  logic    [   HOST_ID_W-1:0]                  i_host_awid,
    input  logic    [        PA_W-1:0]                  i_host_awaddr,
    input  logic    [             7:0]                  i_host_awlen,
    input  logic    [             2:0]                  i_host_awsize,
    input  logic    [             1:0]                  i_host_awburst,
    input  logic                                        i_host_awlock,
    input  logic    [             3:0]                  i_host_awcache,
    input  logic    [             2:0]                  i_host_awprot,
    input  logic                                        i_host_wvalid,
    output logic                                        o_host_wready,
    input  logic    [  AXI_DATA_W-1:0]                  i_host_wdata,
    input  logic    [  AXI_STRB_W-1:0]                  i_host_wstrb,
    input  logic                                        i_host_wlast,
    output logic                                        o_host_bvalid,
    input  logic                                        i_host_bready,
    output logic    [   HOST_ID_W-1:0]                  o_host_bid,
    output logic    [             1:0]                  o_host_bresp,
    input  logic                                        i_host_arvalid,
    output logic                                        o_host_arready,
    input  logic    [   HOST_ID_W-1:0]                  i_host_arid,
    input  logic    [        PA_W-1:0]                  i_host_araddr,
    input  logic    [             7:0]                  i_host_arlen,
    input  logic    [             2:0]                  i_host_arsize,
    input  logic    [             1:0]                  i_host_arburst,
    input  logic                                        i_host_arlock,
    input  logic    [             3:0]                  i_host_arcache,
    input  logic    [             2:0]                  i_host_arprot,
    output logic                                        o_host_rvalid,
    input  logic                                        i_host_rready,
    output logic    [   HOST_ID_W-1:0]                  o_host_rid,
    output logic    [  AXI_DATA_W-1:0]                  o_host_rdata,
    output logic    [             1:0]                  o_host_rresp,
    output logic                                        o_host_rlast,
    // APB4 slave
    input  logic                                        i_apb_psel,
    input  logic                                        i_apb_penable,
    input  logic                                        i_apb_pwrite,
    input  logic    [  APB_ADDR_W-1:0]                  i_apb_paddr,
    input  logic    [  APB_DATA_W-1:0]                  i_apb_pwdata,
    input  logic    [APB_DATA_W/8-1:0]                  i_apb_pstrb,
    input  logic    [             2:0]                  i_apb_pprot,
    output logic    [  APB_DATA_W-1:0]                  o_apb_prdata,
    output logic                                        o_apb_pready,
    output logic                                        o_apb_pslverr,
    // Interrupt
    output logic                                        o_irq
);

  localparam variant_e VARIANT = VARIANT_D;


  // ---------------------------------------------------------------------------
  // Memory port channels
  // ---------------------------------------------------------------------------
  mem_ax_t    [NUM_SLICE-1:0] mem_aw;
  mem_w_t     [NUM_SLICE-1:0] mem_w;
  mem_b_t     [NUM_SLICE-1:0] mem_b;
  mem_ax_t    [NUM_SLICE-1:0] mem_ar;
  mem_r_t     [NUM_SLICE-1:0] mem_r;

  // ---------------------------------------------------------------------------
  // Host source of the crossbar
  // ---------------------------------------------------------------------------
  logic                       init_done;
  logic                       host_req_valid;
  xreq_flit_t                 host_req;
  logic                       host_req_credit;
  logic                       host_rsp_valid;
  xrsp_flit_t                 host_rsp;
  logic                       host_rsp_ready;
  logic                       host_hold;
  logic                       host_idle;

  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_mem
    assign o_mem_awid[slice]    = mem_aw[slice].id;
    assign o_mem_awaddr[slice]  = mem_aw[slice].addr;
    assign o_mem_awlen[slice]   = mem_aw[slice].len;
    assign o_mem_awsize[slice]  = mem_aw[slice].size;
    assign o_mem_awburst[slice] = mem_aw[slice].burst;
    assign o_mem_wdata[slice]   = mem_w[slice].data;
    assign o_mem_wstrb[slice]   = mem_w[slice].strb;
    assign o_mem_wlast[slice]   = mem_w[slice].last;
    assign mem_b[slice].id      = i_mem_bid[slice];
    assign mem_b[slice].resp    = i_mem_bresp[slice];
    assign o_mem_arid[slice]    = mem_ar[slice].id;
    assign o_mem_araddr[slice]  = mem_ar[slice].addr;
    assign o_mem_arlen[slice]   = mem_ar[slice].len;
    assign o_mem_arsize[slice]  = mem_ar[slice].size;
    assign o_mem_arburst[slice] = mem_ar[slice].burst;
    assign mem_r[slice].id      = i_mem_rid[slice];
    assign mem_r[slice].data    = i_mem_rdata[slice];
    assign mem_r[slice].resp    = i_mem_rresp[slice];
    assign mem_r[slice].last    = i_mem_rlast[slice];
  end

  // ---------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------
  pbl_core #(
      .VARIANT   (VARIANT),
      .NUM_SM    (NUM_SM),
      .NUM_SLICE (NUM_SLICE),
      .SLICE_SETS(SLICE_SETS)
  ) u_core (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sm_req_valid   (i_sm_req_valid),
      .i_sm_req         (i_sm_req),
      .o_sm_req_ready   (o_sm_req_ready),
      .o_sm_rsp_valid   (o_sm_rsp_valid),
      .o_sm_rsp         (o_sm_rsp),
      .i_sm_rsp_ready   (i_sm_rsp_ready),
      .i_smem_en        (i_smem_en),
      .i_smem_we        (i_smem_we),
      .i_smem_addr      (i_smem_addr),
      .i_smem_wdata     (i_smem_wdata),
      .o_smem_rdata     (o_smem_rdata),
      .o_sm_idle_req    (o_sm_idle_req),
      .i_sm_idle_ack    (i_sm_idle_ack),
      .o_mem_awvalid    (o_mem_awvalid),
      .o_mem_aw         (mem_aw),
      .i_mem_awready    (i_mem_awready),
      .o_mem_wvalid     (o_mem_wvalid),
      .o_mem_w          (mem_w),
      .i_mem_wready     (i_mem_wready),
      .i_mem_bvalid     (i_mem_bvalid),
      .i_mem_b          (mem_b),
      .o_mem_bready     (o_mem_bready),
      .o_mem_arvalid    (o_mem_arvalid),
      .o_mem_ar         (mem_ar),
      .i_mem_arready    (i_mem_arready),
      .i_mem_rvalid     (i_mem_rvalid),
      .i_mem_r          (mem_r),
      .o_mem_rready     (o_mem_rready),
      .o_sys_arvalid    (),
      .o_sys_ar         (),
      .i_sys_arready    ('0),
      .o_sys_awvalid    (),
      .o_sys_aw         (),
      .i_sys_awready    ('0),
      .o_sys_wvalid     (),
      .o_sys_w          (),
      .i_sys_wready     ('0),
      .i_sys_bvalid     ('0),
      .i_sys_b          ('0),
      .o_sys_bready     (),
      .i_sys_rvalid     ('0),
      .i_sys_r          ('0),
      .o_sys_rready     (),
      .i_host_req_valid (host_req_valid),
      .i_host_req       (host_req),
      .o_host_req_credit(host_req_credit),
      .o_host_rsp_valid (host_rsp_valid),
      .o_host_rsp       (host_rsp),
      .i_host_rsp_ready (host_rsp_ready),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pready     (o_apb_pready),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_irq            (o_irq),
      .o_init_done      (init_done),
      .o_host_hold      (host_hold),
      .i_host_idle      (host_idle)
  );

  // ---------------------------------------------------------------------------
  // System port
  // ---------------------------------------------------------------------------
  pbl_sys_d u_sys (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done),
      .i_hold      (host_hold),
      .o_idle      (host_idle),
      .i_awvalid   (i_host_awvalid),
      .o_awready   (o_host_awready),
      .i_awid      (i_host_awid),
      .i_awaddr    (i_host_awaddr),
      .i_awlen     (i_host_awlen),
      .i_awsize    (i_host_awsize),
      .i_awburst   (i_host_awburst),
      .i_wvalid    (i_host_wvalid),
      .o_wready    (o_host_wready),
      .i_wdata     (i_host_wdata),
      .i_wstrb     (i_host_wstrb),
      .o_bvalid    (o_host_bvalid),
      .i_bready    (i_host_bready),
      .o_bid       (o_host_bid),
      .o_bresp     (o_host_bresp),
      .i_arvalid   (i_host_arvalid),
      .o_arready   (o_host_arready),
      .i_arid      (i_host_arid),
      .i_araddr    (i_host_araddr),
      .i_arlen     (i_host_arlen),
      .i_arsize    (i_host_arsize),
      .i_arburst   (i_host_arburst),
      .o_rvalid    (o_host_rvalid),
      .i_rready    (i_host_rready),
      .o_rid       (o_host_rid),
      .o_rdata     (o_host_rdata),
      .o_rresp     (o_host_rresp),
      .o_rlast     (o_host_rlast),
      .o_req_valid (host_req_valid),
      .o_req       (host_req),
      .i_req_credit(host_req_credit),
      .i_rsp_valid (host_rsp_valid),
      .i_rsp       (host_rsp),
      .o_rsp_ready (host_rsp_ready)
  );
endmodule
