// =============================================================================
// pbl_top_i.sv
// Integrated-die top with ACE5-Lite master system port
// =============================================================================

module pbl_top_i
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
    // System port: ACE5-Lite 256-bit master to the coherent host fabric
    output logic                                        o_sys_awvalid,
    input  logic                                        i_sys_awready,
    output logic    [    SYS_ID_W-1:0]                  o_sys_awid,
    output logic    [        PA_W-1:0]                  o_sys_awaddr,
    output logic    [             7:0]                  o_sys_awlen,
    output logic    [             2:0]                  o_sys_awsize,
    output logic    [             1:0]                  o_sys_awburst,
    output logic                                        o_sys_awlock,
    output logic    [             3:0]                  o_sys_awcache,
    output logic    [             2:0]                  o_sys_awprot,
    output logic    [             3:0]                  o_sys_awsnoop,
    output logic    [             1:0]                  o_sys_awdomain,
    output logic    [             5:0]                  o_sys_awatop,
    output logic                                        o_sys_wvalid,
    input  logic                                        i_sys_wready,
    output logic    [  AXI_DATA_W-1:0]                  o_sys_wdata,
    output logic    [  AXI_STRB_W-1:0]                  o_sys_wstrb,
    output logic                                        o_sys_wlast,
    input  logic                                        i_sys_bvalid,
    output logic                                        o_sys_bready,
    input  logic    [    SYS_ID_W-1:0]                  i_sys_bid,
    input  logic    [             1:0]                  i_sys_bresp,
    output logic                                        o_sys_arvalid,
    input  logic                                        i_sys_arready,
    output logic    [    SYS_ID_W-1:0]                  o_sys_arid,
    output logic    [        PA_W-1:0]                  o_sys_araddr,
    output logic    [             7:0]                  o_sys_arlen,
    output logic    [             2:0]                  o_sys_arsize,
    output logic    [             1:0]                  o_sys_arburst,
    output logic                                        o_sys_arlock,
    output logic    [             3:0]                  o_sys_arcache,
    output logic    [             2:0]                  o_sys_arprot,
    output logic    [             3:0]                  o_sys_arsnoop,
    output logic    [             1:0]                  o_sys_ardomain,
    input  logic                                        i_sys_rvalid,
    output logic                                        o_sys_rready,
    input  logic    [    SYS_ID_W-1:0]                  i_sys_rid,
    input  logic    [  AXI_DATA_W-1:0]                  i_sys_rdata,
    input  logic    [             1:0]                  i_sys_rresp,
    input  logic                                        i_sys_rlast,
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

  localparam variant_e VARIANT = VARIANT_I;

  // ---------------------------------------------------------------------------
  // Memory port channels
  // ---------------------------------------------------------------------------
  mem_ax_t [NUM_SLICE-1:0] mem_aw;
  mem_w_t  [NUM_SLICE-1:0] mem_w;
  mem_b_t  [NUM_SLICE-1:0] mem_b;
  mem_ax_t [NUM_SLICE-1:0] mem_ar;
  mem_r_t  [NUM_SLICE-1:0] mem_r;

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
  // System port channels per slice
  // ---------------------------------------------------------------------------
  logic    [NUM_SLICE-1:0] slc_arvalid;
  sys_ax_t [NUM_SLICE-1:0] slc_ar;
  logic    [NUM_SLICE-1:0] slc_arready;
  logic    [NUM_SLICE-1:0] slc_awvalid;
  sys_ax_t [NUM_SLICE-1:0] slc_aw;
  logic    [NUM_SLICE-1:0] slc_awready;
  logic    [NUM_SLICE-1:0] slc_wvalid;
  mem_w_t  [NUM_SLICE-1:0] slc_w;
  logic    [NUM_SLICE-1:0] slc_wready;
  logic    [NUM_SLICE-1:0] slc_bvalid;
  sys_b_t  [NUM_SLICE-1:0] slc_b;
  logic    [NUM_SLICE-1:0] slc_bready;
  logic    [NUM_SLICE-1:0] slc_rvalid;
  sys_r_t  [NUM_SLICE-1:0] slc_r;
  logic    [NUM_SLICE-1:0] slc_rready;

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
      .o_sys_arvalid    (slc_arvalid),
      .o_sys_ar         (slc_ar),
      .i_sys_arready    (slc_arready),
      .o_sys_awvalid    (slc_awvalid),
      .o_sys_aw         (slc_aw),
      .i_sys_awready    (slc_awready),
      .o_sys_wvalid     (slc_wvalid),
      .o_sys_w          (slc_w),
      .i_sys_wready     (slc_wready),
      .i_sys_bvalid     (slc_bvalid),
      .i_sys_b          (slc_b),
      .o_sys_bready     (slc_bready),
      .i_sys_rvalid     (slc_rvalid),
      .i_sys_r          (slc_r),
      .o_sys_rready     (slc_rready),
      .i_host_req_valid (1'b0),
      .i_host_req       ('0),
      .o_host_req_credit(),
      .o_host_rsp_valid (),
      .o_host_rsp       (),
      .i_host_rsp_ready (1'b1),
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
      .o_init_done      (),
      .o_host_hold      (),
      .i_host_idle      (1'b0)
  );

  // ---------------------------------------------------------------------------
  // System port
  // ---------------------------------------------------------------------------
  pbl_sys_i #(
      .NUM_SLICE(NUM_SLICE)
  ) u_sys (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slc_arvalid (slc_arvalid),
      .i_slc_ar      (slc_ar),
      .o_slc_arready (slc_arready),
      .i_slc_awvalid (slc_awvalid),
      .i_slc_aw      (slc_aw),
      .o_slc_awready (slc_awready),
      .i_slc_wvalid  (slc_wvalid),
      .i_slc_w       (slc_w),
      .o_slc_wready  (slc_wready),
      .o_slc_bvalid  (slc_bvalid),
      .o_slc_b       (slc_b),
      .i_slc_bready  (slc_bready),
      .o_slc_rvalid  (slc_rvalid),
      .o_slc_r       (slc_r),
      .i_slc_rready  (slc_rready),
      .o_sys_awvalid (o_sys_awvalid),
      .i_sys_awready (i_sys_awready),
      .o_sys_awid    (o_sys_awid),
      .o_sys_awaddr  (o_sys_awaddr),
      .o_sys_awlen   (o_sys_awlen),
      .o_sys_awsize  (o_sys_awsize),
      .o_sys_awburst (o_sys_awburst),
      .o_sys_awlock  (o_sys_awlock),
      .o_sys_awcache (o_sys_awcache),
      .o_sys_awprot  (o_sys_awprot),
      .o_sys_awsnoop (o_sys_awsnoop),
      .o_sys_awdomain(o_sys_awdomain),
      .o_sys_awatop  (o_sys_awatop),
      .o_sys_wvalid  (o_sys_wvalid),
      .i_sys_wready  (i_sys_wready),
      .o_sys_wdata   (o_sys_wdata),
      .o_sys_wstrb   (o_sys_wstrb),
      .o_sys_wlast   (o_sys_wlast),
      .i_sys_bvalid  (i_sys_bvalid),
      .o_sys_bready  (o_sys_bready),
      .i_sys_bid     (i_sys_bid),
      .i_sys_bresp   (i_sys_bresp),
      .o_sys_arvalid (o_sys_arvalid),
      .i_sys_arready (i_sys_arready),
      .o_sys_arid    (o_sys_arid),
      .o_sys_araddr  (o_sys_araddr),
      .o_sys_arlen   (o_sys_arlen),
      .o_sys_arsize  (o_sys_arsize),
      .o_sys_arburst (o_sys_arburst),
      .o_sys_arlock  (o_sys_arlock),
      .o_sys_arcache (o_sys_arcache),
      .o_sys_arprot  (o_sys_arprot),
      .o_sys_arsnoop (o_sys_arsnoop),
      .o_sys_ardomain(o_sys_ardomain),
      .i_sys_rvalid  (i_sys_rvalid),
      .o_sys_rready  (o_sys_rready),
      .i_sys_rid     (i_sys_rid),
      .i_sys_rdata   (i_sys_rdata),
      .i_sys_rresp   (i_sys_rresp),
      .i_sys_rlast   (i_sys_rlast)
  );
endmodule
