// =============================================================================
// tb.sv
// Top-level testbench: memory model, litmus and targets
// =============================================================================

module tb
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_top_cfg_pkg::*;
  import pbl_ref_model::*;
#(
    parameter int NUM_SM     = 1,
    parameter int NUM_SLICE  = 1,
    parameter int SLICE_SETS = 64,
    parameter int VARIANT    = 0
);

  // ===========================================================================
  // Clock, reset and time
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 begin
    clk     = ~clk;
    seq_clk = clk;
  end
  always @(negedge clk) cycle++;

  // ===========================================================================
  // Block ports
  // ===========================================================================
  logic    [      NUM_SM-1:0]                  sm_req_valid;
  sm_req_t [      NUM_SM-1:0]                  sm_req;
  logic    [      NUM_SM-1:0]                  sm_req_ready;
  logic    [      NUM_SM-1:0]                  sm_rsp_valid;
  sm_rsp_t [      NUM_SM-1:0]                  sm_rsp;
  logic    [      NUM_SM-1:0]                  sm_rsp_ready;
  logic    [      NUM_SM-1:0]                  smem_en;
  logic    [      NUM_SM-1:0][ NUM_SECTOR-1:0] smem_we;
  logic    [      NUM_SM-1:0][SMEM_ADDR_W-1:0] smem_addr;
  logic    [      NUM_SM-1:0][     LINE_W-1:0] smem_wdata;
  logic    [      NUM_SM-1:0][     LINE_W-1:0] smem_rdata;
  logic    [      NUM_SM-1:0]                  sm_idle_req;
  logic    [      NUM_SM-1:0]                  sm_idle_ack;

  logic    [   NUM_SLICE-1:0]                  mem_awvalid;
  logic    [   NUM_SLICE-1:0]                  mem_awready;
  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_awid;
  logic    [   NUM_SLICE-1:0][       PA_W-1:0] mem_awaddr;
  logic    [   NUM_SLICE-1:0][            7:0] mem_awlen;
  logic    [   NUM_SLICE-1:0][            2:0] mem_awsize;
  logic    [   NUM_SLICE-1:0][            1:0] mem_awburst;
  logic    [   NUM_SLICE-1:0]                  mem_wvalid;
  logic    [   NUM_SLICE-1:0]                  mem_wready;
  logic    [   NUM_SLICE-1:0][ AXI_DATA_W-1:0] mem_wdata;
  logic    [   NUM_SLICE-1:0][ AXI_STRB_W-1:0] mem_wstrb;
  logic    [   NUM_SLICE-1:0]                  mem_wlast;
  logic    [   NUM_SLICE-1:0]                  mem_bvalid;
  logic    [   NUM_SLICE-1:0]                  mem_bready;
  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_bid;
  logic    [   NUM_SLICE-1:0][            1:0] mem_bresp;
  logic    [   NUM_SLICE-1:0]                  mem_arvalid;
  logic    [   NUM_SLICE-1:0]                  mem_arready;
  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_arid;
  logic    [   NUM_SLICE-1:0][       PA_W-1:0] mem_araddr;
  logic    [   NUM_SLICE-1:0][            7:0] mem_arlen;
  logic    [   NUM_SLICE-1:0][            2:0] mem_arsize;
  logic    [   NUM_SLICE-1:0][            1:0] mem_arburst;
  logic    [   NUM_SLICE-1:0]                  mem_rvalid;
  logic    [   NUM_SLICE-1:0]                  mem_rready;
  logic    [   NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_rid;
  logic    [   NUM_SLICE-1:0][ AXI_DATA_W-1:0] mem_rdata;
  logic    [   NUM_SLICE-1:0][            1:0] mem_rresp;
  logic    [   NUM_SLICE-1:0]                  mem_rlast;

  logic                                        apb_psel;
  logic                                        apb_penable;
  logic                                        apb_pwrite;
  logic    [  APB_ADDR_W-1:0]                  apb_paddr;
  logic    [  APB_DATA_W-1:0]                  apb_pwdata;
  logic    [APB_DATA_W/8-1:0]                  apb_pstrb;
  logic    [             2:0]                  apb_pprot;
  logic    [  APB_DATA_W-1:0]                  apb_prdata;
  logic                                        apb_pready;
  logic                                        apb_pslverr;
  logic                                        irq;

  // ===========================================================================
  // Reset-time port checks
  // ===========================================================================
  logic                                        ports_open;
  logic                                        reset_armed = 1'b0;
  int                                          since_reset = 0;

  always @(posedge clk) begin
    since_reset <= !rst_n ? 0 : since_reset + 1;
    if (!rst_n) reset_armed <= 1'b1;
    if (!rst_n) ports_open <= 1'b0;
    else if (sm_req_ready != '0) ports_open <= 1'b1;
  end

  // ===========================================================================
  // Host port of variant D, idle in variant I
  // ===========================================================================
  logic                  host_awvalid;
  logic                  host_awready;
  logic [ HOST_ID_W-1:0] host_awid;
  logic [      PA_W-1:0] host_awaddr;
  logic [           7:0] host_awlen;
  logic [           2:0] host_awsize;
  logic [           1:0] host_awburst;
  logic                  host_awlock;
  logic                  host_wvalid;
  logic                  host_wready;
  logic [AXI_DATA_W-1:0] host_wdata;
  logic [AXI_STRB_W-1:0] host_wstrb;
  logic                  host_wlast;
  logic                  host_bvalid;
  logic                  host_bready;
  logic [ HOST_ID_W-1:0] host_bid;
  logic [           1:0] host_bresp;
  logic                  host_arvalid;
  logic                  host_arready;
  logic [ HOST_ID_W-1:0] host_arid;
  logic [      PA_W-1:0] host_araddr;
  logic [           7:0] host_arlen;
  logic [           2:0] host_arsize;
  logic [           1:0] host_arburst;
  logic                  host_arlock;
  logic                  host_rvalid;
  logic                  host_rready;
  logic [ HOST_ID_W-1:0] host_rid;
  logic [AXI_DATA_W-1:0] host_rdata;
  logic [           1:0] host_rresp;
  logic                  host_rlast;

  pbl_host_axi_bfm u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (VARIANT == 0),
      .o_awvalid(host_awvalid),
      .i_awready(host_awready),
      .o_awid   (host_awid),
      .o_awaddr (host_awaddr),
      .o_awlen  (host_awlen),
      .o_awsize (host_awsize),
      .o_awburst(host_awburst),
      .o_awlock (host_awlock),
      .o_wvalid (host_wvalid),
      .i_wready (host_wready),
      .o_wdata  (host_wdata),
      .o_wstrb  (host_wstrb),
      .o_wlast  (host_wlast),
      .i_bvalid (host_bvalid),
      .o_bready (host_bready),
      .i_bid    (host_bid),
      .i_bresp  (host_bresp),
      .o_arvalid(host_arvalid),
      .i_arready(host_arready),
      .o_arid   (host_arid),
      .o_araddr (host_araddr),
      .o_arlen  (host_arlen),
      .o_arsize (host_arsize),
      .o_arburst(host_arburst),
      .o_arlock (host_arlock),
      .i_rvalid (host_rvalid),
      .o_rready (host_rready),
      .i_rid    (host_rid),
      .i_rdata  (host_rdata),
      .i_rresp  (host_rresp),
      .i_rlast  (host_rlast)
  );

  // ===========================================================================
  // Block under test
  // ===========================================================================
  if (VARIANT == 0) begin : g_variant_d
    // The host port's ready signals stay low in reset and until the tag
    // walks end, which is no earlier than the L1 walk (128 cycles) and the
    // slice walk
    logic host_probe;
    assign host_probe = reset_armed && since_reset < ((SLICE_SETS > 128) ? SLICE_SETS : 128) - 4;

    always @(posedge clk) begin
      if (host_probe && (host_awready || host_wready || host_arready))
        tb_error("host port ready high before reset and init ended");
    end

    pbl_top_d #(
        .NUM_SM    (NUM_SM),
        .NUM_SLICE (NUM_SLICE),
        .SLICE_SETS(SLICE_SETS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_sm_req_valid(sm_req_valid),
        .i_sm_req      (sm_req),
        .o_sm_req_ready(sm_req_ready),
        .o_sm_rsp_valid(sm_rsp_valid),
        .o_sm_rsp      (sm_rsp),
        .i_sm_rsp_ready(sm_rsp_ready),
        .i_smem_en     (smem_en),
        .i_smem_we     (smem_we),
        .i_smem_addr   (smem_addr),
        .i_smem_wdata  (smem_wdata),
        .o_smem_rdata  (smem_rdata),
        .o_sm_idle_req (sm_idle_req),
        .i_sm_idle_ack (sm_idle_ack),
        .o_mem_awvalid (mem_awvalid),
        .i_mem_awready (mem_awready),
        .o_mem_awid    (mem_awid),
        .o_mem_awaddr  (mem_awaddr),
        .o_mem_awlen   (mem_awlen),
        .o_mem_awsize  (mem_awsize),
        .o_mem_awburst (mem_awburst),
        .o_mem_wvalid  (mem_wvalid),
        .i_mem_wready  (mem_wready),
        .o_mem_wdata   (mem_wdata),
        .o_mem_wstrb   (mem_wstrb),
        .o_mem_wlast   (mem_wlast),
        .i_mem_bvalid  (mem_bvalid),
        .o_mem_bready  (mem_bready),
        .i_mem_bid     (mem_bid),
        .i_mem_bresp   (mem_bresp),
        .o_mem_arvalid (mem_arvalid),
        .i_mem_arready (mem_arready),
        .o_mem_arid    (mem_arid),
        .o_mem_araddr  (mem_araddr),
        .o_mem_arlen   (mem_arlen),
        .o_mem_arsize  (mem_arsize),
        .o_mem_arburst (mem_arburst),
        .i_mem_rvalid  (mem_rvalid),
        .o_mem_rready  (mem_rready),
        .i_mem_rid     (mem_rid),
        .i_mem_rdata   (mem_rdata),
        .i_mem_rresp   (mem_rresp),
        .i_mem_rlast   (mem_rlast),
        .i_host_awvalid(host_awvalid),
        .o_host_awready(host_awready),
        .i_host_awid   (host_awid),
        .i_host_awaddr (host_awaddr),
        .i_host_awlen  (host_awlen),
        .i_host_awsize (host_awsize),
        .i_host_awburst(host_awburst),
        .i_host_awlock (host_awlock),
        .i_host_awcache('0),
        .i_host_awprot ('0),
        .i_host_wvalid (host_wvalid),
        .o_host_wready (host_wready),
        .i_host_wdata  (host_wdata),
        .i_host_wstrb  (host_wstrb),
        .i_host_wlast  (host_wlast),
        .o_host_bvalid (host_bvalid),
        .i_host_bready (host_bready),
        .o_host_bid    (host_bid),
        .o_host_bresp  (host_bresp),
        .i_host_arvalid(host_arvalid),
        .o_host_arready(host_arready),
        .i_host_arid   (host_arid),
        .i_host_araddr (host_araddr),
        .i_host_arlen  (host_arlen),
        .i_host_arsize (host_arsize),
        .i_host_arburst(host_arburst),
        .i_host_arlock (host_arlock),
        .i_host_arcache('0),
        .i_host_arprot ('0),
        .o_host_rvalid (host_rvalid),
        .i_host_rready (host_rready),
        .o_host_rid    (host_rid),
        .o_host_rdata  (host_rdata),
        .o_host_rresp  (host_rresp),
        .o_host_rlast  (host_rlast),
        .i_apb_psel    (apb_psel),
        .i_apb_penable (apb_penable),
        .i_apb_pwrite  (apb_pwrite),
        .i_apb_paddr   (apb_paddr),
        .i_apb_pwdata  (apb_pwdata),
        .i_apb_pstrb   (apb_pstrb),
        .i_apb_pprot   (apb_pprot),
        .o_apb_prdata  (apb_prdata),
        .o_apb_pready  (apb_pready),
        .o_apb_pslverr (apb_pslverr),
        .o_irq         (irq)
    );
  end else begin : g_variant_i
    assign host_awready = 1'b0;
    assign host_wready  = 1'b0;
    assign host_bvalid  = 1'b0;
    assign host_bid     = '0;
    assign host_bresp   = '0;
    assign host_arready = 1'b0;
    assign host_rvalid  = 1'b0;
    assign host_rid     = '0;
    assign host_rdata   = '0;
    assign host_rresp   = '0;
    assign host_rlast   = 1'b0;

    logic                  sys_awvalid;
    logic                  sys_awready;
    logic [  SYS_ID_W-1:0] sys_awid;
    logic [      PA_W-1:0] sys_awaddr;
    logic [           7:0] sys_awlen;
    logic [           2:0] sys_awsize;
    logic [           1:0] sys_awburst;
    logic [           5:0] sys_awatop;
    logic [           3:0] sys_awsnoop;
    logic [           3:0] sys_arsnoop;
    logic                  sys_awlock;
    logic [           3:0] sys_awcache;
    logic [           2:0] sys_awprot;
    logic [           1:0] sys_awdomain;
    logic                  sys_arlock;
    logic [           3:0] sys_arcache;
    logic [           2:0] sys_arprot;
    logic [           1:0] sys_ardomain;
    logic                  sys_wvalid;
    logic                  sys_wready;
    logic [AXI_DATA_W-1:0] sys_wdata;
    logic [AXI_STRB_W-1:0] sys_wstrb;
    logic                  sys_wlast;
    logic                  sys_bvalid;
    logic                  sys_bready;
    logic [  SYS_ID_W-1:0] sys_bid;
    logic [           1:0] sys_bresp;
    logic                  sys_arvalid;
    logic                  sys_arready;
    logic [  SYS_ID_W-1:0] sys_arid;
    logic [      PA_W-1:0] sys_araddr;
    logic [           7:0] sys_arlen;
    logic [           2:0] sys_arsize;
    logic [           1:0] sys_arburst;
    logic                  sys_rvalid;
    logic                  sys_rready;
    logic [  SYS_ID_W-1:0] sys_rid;
    logic [AXI_DATA_W-1:0] sys_rdata;
    logic [           1:0] sys_rresp;
    logic                  sys_rlast;

    pbl_top_i #(
        .NUM_SM    (NUM_SM),
        .NUM_SLICE (NUM_SLICE),
        .SLICE_SETS(SLICE_SETS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_sm_req_valid(sm_req_valid),
        .i_sm_req      (sm_req),
        .o_sm_req_ready(sm_req_ready),
        .o_sm_rsp_valid(sm_rsp_valid),
        .o_sm_rsp      (sm_rsp),
        .i_sm_rsp_ready(sm_rsp_ready),
        .i_smem_en     (smem_en),
        .i_smem_we     (smem_we),
        .i_smem_addr   (smem_addr),
        .i_smem_wdata  (smem_wdata),
        .o_smem_rdata  (smem_rdata),
        .o_sm_idle_req (sm_idle_req),
        .i_sm_idle_ack (sm_idle_ack),
        .o_mem_awvalid (mem_awvalid),
        .i_mem_awready (mem_awready),
        .o_mem_awid    (mem_awid),
        .o_mem_awaddr  (mem_awaddr),
        .o_mem_awlen   (mem_awlen),
        .o_mem_awsize  (mem_awsize),
        .o_mem_awburst (mem_awburst),
        .o_mem_wvalid  (mem_wvalid),
        .i_mem_wready  (mem_wready),
        .o_mem_wdata   (mem_wdata),
        .o_mem_wstrb   (mem_wstrb),
        .o_mem_wlast   (mem_wlast),
        .i_mem_bvalid  (mem_bvalid),
        .o_mem_bready  (mem_bready),
        .i_mem_bid     (mem_bid),
        .i_mem_bresp   (mem_bresp),
        .o_mem_arvalid (mem_arvalid),
        .i_mem_arready (mem_arready),
        .o_mem_arid    (mem_arid),
        .o_mem_araddr  (mem_araddr),
        .o_mem_arlen   (mem_arlen),
        .o_mem_arsize  (mem_arsize),
        .o_mem_arburst (mem_arburst),
        .i_mem_rvalid  (mem_rvalid),
        .o_mem_rready  (mem_rready),
        .i_mem_rid     (mem_rid),
        .i_mem_rdata   (mem_rdata),
        .i_mem_rresp   (mem_rresp),
        .i_mem_rlast   (mem_rlast),
        .o_sys_awvalid (sys_awvalid),
        .i_sys_awready (sys_awready),
        .o_sys_awid    (sys_awid),
        .o_sys_awaddr  (sys_awaddr),
        .o_sys_awlen   (sys_awlen),
        .o_sys_awsize  (sys_awsize),
        .o_sys_awburst (sys_awburst),
        .o_sys_awlock  (sys_awlock),
        .o_sys_awcache (sys_awcache),
        .o_sys_awprot  (sys_awprot),
        .o_sys_awsnoop (sys_awsnoop),
        .o_sys_awdomain(sys_awdomain),
        .o_sys_awatop  (sys_awatop),
        .o_sys_wvalid  (sys_wvalid),
        .i_sys_wready  (sys_wready),
        .o_sys_wdata   (sys_wdata),
        .o_sys_wstrb   (sys_wstrb),
        .o_sys_wlast   (sys_wlast),
        .i_sys_bvalid  (sys_bvalid),
        .o_sys_bready  (sys_bready),
        .i_sys_bid     (sys_bid),
        .i_sys_bresp   (sys_bresp),
        .o_sys_arvalid (sys_arvalid),
        .i_sys_arready (sys_arready),
        .o_sys_arid    (sys_arid),
        .o_sys_araddr  (sys_araddr),
        .o_sys_arlen   (sys_arlen),
        .o_sys_arsize  (sys_arsize),
        .o_sys_arburst (sys_arburst),
        .o_sys_arlock  (sys_arlock),
        .o_sys_arcache (sys_arcache),
        .o_sys_arprot  (sys_arprot),
        .o_sys_arsnoop (sys_arsnoop),
        .o_sys_ardomain(sys_ardomain),
        .i_sys_rvalid  (sys_rvalid),
        .o_sys_rready  (sys_rready),
        .i_sys_rid     (sys_rid),
        .i_sys_rdata   (sys_rdata),
        .i_sys_rresp   (sys_rresp),
        .i_sys_rlast   (sys_rlast),
        .i_apb_psel    (apb_psel),
        .i_apb_penable (apb_penable),
        .i_apb_pwrite  (apb_pwrite),
        .i_apb_paddr   (apb_paddr),
        .i_apb_pwdata  (apb_pwdata),
        .i_apb_pstrb   (apb_pstrb),
        .i_apb_pprot   (apb_pprot),
        .o_apb_prdata  (apb_prdata),
        .o_apb_pready  (apb_pready),
        .o_apb_pslverr (apb_pslverr),
        .o_irq         (irq)
    );

    pbl_ace_slave_model u_host_mem (
        .i_clk     (clk),
        .i_rst_n   (rst_n),
        .i_awvalid (sys_awvalid),
        .o_awready (sys_awready),
        .i_awid    (sys_awid),
        .i_awaddr  (sys_awaddr),
        .i_awlen   (sys_awlen),
        .i_awsize  (sys_awsize),
        .i_awburst (sys_awburst),
        .i_awsnoop (sys_awsnoop),
        .i_awatop  (sys_awatop),
        .i_awlock  (sys_awlock),
        .i_awcache (sys_awcache),
        .i_awprot  (sys_awprot),
        .i_awdomain(sys_awdomain),
        .i_wvalid  (sys_wvalid),
        .o_wready  (sys_wready),
        .i_wdata   (sys_wdata),
        .i_wstrb   (sys_wstrb),
        .i_wlast   (sys_wlast),
        .o_bvalid  (sys_bvalid),
        .i_bready  (sys_bready),
        .o_bid     (sys_bid),
        .o_bresp   (sys_bresp),
        .i_arvalid (sys_arvalid),
        .o_arready (sys_arready),
        .i_arid    (sys_arid),
        .i_araddr  (sys_araddr),
        .i_arlen   (sys_arlen),
        .i_arsize  (sys_arsize),
        .i_arburst (sys_arburst),
        .i_arsnoop (sys_arsnoop),
        .i_arlock  (sys_arlock),
        .i_arcache (sys_arcache),
        .i_arprot  (sys_arprot),
        .i_ardomain(sys_ardomain),
        .o_rvalid  (sys_rvalid),
        .i_rready  (sys_rready),
        .o_rid     (sys_rid),
        .o_rdata   (sys_rdata),
        .o_rresp   (sys_rresp),
        .o_rlast   (sys_rlast)
    );

    // R channel never waits on one slice
    always @(posedge clk) begin
      if (rst_n && sys_rvalid) begin
        sys_rvalid_cycles++;
        if (!sys_rready) begin
          sys_rwait_cycles++;
          if (sys_rready_check) tb_error("system port R valid with R ready low");
        end
      end
    end
  end

  // ===========================================================================
  // Models
  // ===========================================================================
  for (genvar sm = 0; sm < NUM_SM; sm++) begin : g_sm
    pbl_sm_bfm #(
        .SM_ID(sm)
    ) u_sm (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .o_req_valid (sm_req_valid[sm]),
        .o_req       (sm_req[sm]),
        .i_req_ready (sm_req_ready[sm]),
        .i_rsp_valid (sm_rsp_valid[sm]),
        .i_rsp       (sm_rsp[sm]),
        .o_rsp_ready (sm_rsp_ready[sm]),
        .o_smem_en   (smem_en[sm]),
        .o_smem_we   (smem_we[sm]),
        .o_smem_addr (smem_addr[sm]),
        .o_smem_wdata(smem_wdata[sm]),
        .i_smem_rdata(smem_rdata[sm]),
        .i_idle_req  (sm_idle_req[sm]),
        .o_idle_ack  (sm_idle_ack[sm])
    );
  end

  for (genvar port = 0; port < NUM_SLICE; port++) begin : g_mem
    pbl_mem_model #(
        .PORT(port)
    ) u_mem (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_awvalid(mem_awvalid[port]),
        .o_awready(mem_awready[port]),
        .i_awid   (mem_awid[port]),
        .i_awaddr (mem_awaddr[port]),
        .i_awlen  (mem_awlen[port]),
        .i_awsize (mem_awsize[port]),
        .i_awburst(mem_awburst[port]),
        .i_wvalid (mem_wvalid[port]),
        .o_wready (mem_wready[port]),
        .i_wdata  (mem_wdata[port]),
        .i_wstrb  (mem_wstrb[port]),
        .i_wlast  (mem_wlast[port]),
        .o_bvalid (mem_bvalid[port]),
        .i_bready (mem_bready[port]),
        .o_bid    (mem_bid[port]),
        .o_bresp  (mem_bresp[port]),
        .i_arvalid(mem_arvalid[port]),
        .o_arready(mem_arready[port]),
        .i_arid   (mem_arid[port]),
        .i_araddr (mem_araddr[port]),
        .i_arlen  (mem_arlen[port]),
        .i_arsize (mem_arsize[port]),
        .i_arburst(mem_arburst[port]),
        .o_rvalid (mem_rvalid[port]),
        .i_rready (mem_rready[port]),
        .o_rid    (mem_rid[port]),
        .o_rdata  (mem_rdata[port]),
        .o_rresp  (mem_rresp[port]),
        .o_rlast  (mem_rlast[port])
    );
  end

  // ===========================================================================
  // Memory R channel watch
  // ===========================================================================
  // Every R beat must belong to the oldest open read of its ID and RLAST
  // must mark exactly beat ARLEN + 1, so a lost or repeated beat of the
  // memory model fails here. The run of cycles with R valid and R ready low
  // is bounded by mem_rwait_limit when a test sets it.
  longint mem_open_beats           [NUM_SLICE];
  int     mem_open_reads           [NUM_SLICE];
  int     mem_id_reads_peak        [NUM_SLICE];

  // MSHR quota watch: from quota_watch_from on, a read on a watched port
  // must find fewer than quota_watch_limit reads open there, which holds
  // while one partition makes every read of the port, one per line
  longint quota_watch_from = NEVER;
  int     quota_watch_limit = 0;
  int     quota_watch_peak = 0;
  bit     quota_watch_port         [NUM_SLICE];

  for (genvar port = 0; port < NUM_SLICE; port++) begin : g_rwatch
    int     open_reads[1<<MEM_ID_W][$];
    longint wait_run;

    always @(posedge clk) begin
      if (!rst_n) begin
        foreach (open_reads[id]) open_reads[id].delete();
        mem_open_beats[port] = 0;
        mem_open_reads[port] = 0;
        wait_run = 0;
      end else begin
        if (mem_arvalid[port] && mem_arready[port]) begin
          if (quota_watch_port[port] && cycle >= quota_watch_from &&
              mem_open_reads[port] > quota_watch_peak)
            quota_watch_peak = mem_open_reads[port];
          if (quota_watch_port[port] && cycle >= quota_watch_from &&
              mem_open_reads[port] >= quota_watch_limit)
            tb_error($sformatf(
                     "port %0d opened a read of line 0x%010x with %0d open, quota %0d",
                     port,
                     mem_araddr[port],
                     mem_open_reads[port],
                     quota_watch_limit
                     ));
          mem_open_reads[port]++;
          open_reads[mem_arid[port]].push_back(int'(mem_arlen[port]) + 1);
          if (open_reads[mem_arid[port]].size() > mem_id_reads_peak[port])
            mem_id_reads_peak[port] = open_reads[mem_arid[port]].size();
          mem_open_beats[port] += longint'(mem_arlen[port]) + 1;
        end
        if (mem_rvalid[port] && mem_rready[port]) begin
          if (open_reads[mem_rid[port]].size() == 0) begin
            tb_error($sformatf("port %0d R beat on ID %0d with no read open", port, mem_rid[port]));
          end else begin
            open_reads[mem_rid[port]][0]--;
            mem_open_beats[port]--;
            if ((open_reads[mem_rid[port]][0] == 0) != mem_rlast[port])
              tb_error($sformatf(
                       "port %0d RLAST %0d with %0d beats of ID %0d still due",
                       port,
                       mem_rlast[port],
                       open_reads[mem_rid[port]][0],
                       mem_rid[port]
                       ));
            if (open_reads[mem_rid[port]][0] == 0) begin
              void'(open_reads[mem_rid[port]].pop_front());
              mem_open_reads[port]--;
            end
          end
        end
        if (mem_rvalid[port] && !mem_rready[port]) begin
          wait_run++;
          mem_rwait_cycles[port]++;
          if (wait_run > mem_rwait_longest[port]) mem_rwait_longest[port] = wait_run;
          if (mem_rwait_limit != 0 && wait_run == mem_rwait_limit)
            tb_error($sformatf(
                     "port %0d R ready low for %0d cycles with R valid", port, mem_rwait_limit));
        end else begin
          wait_run = 0;
        end
      end
    end
  end

  pbl_apb_bfm u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  // ===========================================================================
  // Test scenarios
  // ===========================================================================
  `include "pbl_top_tests.svh"
  `include "pbl_top_host_tests.svh"
  `include "pbl_top_reconf_tests.svh"
  `include "pbl_top_cover_tests.svh"
  `include "pbl_top_order_tests.svh"
  `include "pbl_top_edge_tests.svh"
  `include "pbl_top_reset_tests.svh"

endmodule
