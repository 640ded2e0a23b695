// =============================================================================
// tb.sv
// Host port through the whole block
// =============================================================================

module tb
  import pbl_pkg::*;
  import pbl_sysd_tb_pkg::*;
#(
    parameter int NUM_SM     = 1,
    parameter int NUM_SLICE  = 1,
    parameter int SLICE_SETS = 64
);

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;
  always @(negedge clk) begin
    pbl_sysd_tb_pkg::cycle++;
    pbl_tb_pkg::cycle++;
  end

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic    [    NUM_SM-1:0]                  sm_req_valid;
  sm_req_t [    NUM_SM-1:0]                  sm_req;
  logic    [    NUM_SM-1:0]                  sm_req_ready;
  logic    [    NUM_SM-1:0]                  sm_rsp_valid;
  sm_rsp_t [    NUM_SM-1:0]                  sm_rsp;
  logic    [    NUM_SM-1:0]                  sm_rsp_ready;
  logic    [    NUM_SM-1:0]                  smem_en;
  logic    [    NUM_SM-1:0][ NUM_SECTOR-1:0] smem_we;
  logic    [    NUM_SM-1:0][SMEM_ADDR_W-1:0] smem_addr;
  logic    [    NUM_SM-1:0][     LINE_W-1:0] smem_wdata;
  logic    [    NUM_SM-1:0][     LINE_W-1:0] smem_rdata;
  logic    [    NUM_SM-1:0]                  sm_idle_req;
  logic    [    NUM_SM-1:0]                  sm_idle_ack;
  logic    [ NUM_SLICE-1:0]                  mem_awvalid;
  logic    [ NUM_SLICE-1:0]                  mem_awready;
  logic    [ NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_awid;
  logic    [ NUM_SLICE-1:0][       PA_W-1:0] mem_awaddr;
  logic    [ NUM_SLICE-1:0][            7:0] mem_awlen;
  logic    [ NUM_SLICE-1:0][            2:0] mem_awsize;
  logic    [ NUM_SLICE-1:0][            1:0] mem_awburst;
  logic    [ NUM_SLICE-1:0]                  mem_wvalid;
  logic    [ NUM_SLICE-1:0]                  mem_wready;
  logic    [ NUM_SLICE-1:0][ AXI_DATA_W-1:0] mem_wdata;
  logic    [ NUM_SLICE-1:0][ AXI_STRB_W-1:0] mem_wstrb;
  logic    [ NUM_SLICE-1:0]                  mem_wlast;
  logic    [ NUM_SLICE-1:0]                  mem_bvalid;
  logic    [ NUM_SLICE-1:0]                  mem_bready;
  logic    [ NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_bid;
  logic    [ NUM_SLICE-1:0][            1:0] mem_bresp;
  logic    [ NUM_SLICE-1:0]                  mem_arvalid;
  logic    [ NUM_SLICE-1:0]                  mem_arready;
  logic    [ NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_arid;
  logic    [ NUM_SLICE-1:0][       PA_W-1:0] mem_araddr;
  logic    [ NUM_SLICE-1:0][            7:0] mem_arlen;
  logic    [ NUM_SLICE-1:0][            2:0] mem_arsize;
  logic    [ NUM_SLICE-1:0][            1:0] mem_arburst;
  logic    [ NUM_SLICE-1:0]                  mem_rvalid;
  logic    [ NUM_SLICE-1:0]                  mem_rready;
  logic    [ NUM_SLICE-1:0][   MEM_ID_W-1:0] mem_rid;
  logic    [ NUM_SLICE-1:0][ AXI_DATA_W-1:0] mem_rdata;
  logic    [ NUM_SLICE-1:0][            1:0] mem_rresp;
  logic    [ NUM_SLICE-1:0]                  mem_rlast;
  logic                                      host_awvalid;
  logic                                      host_awready;
  logic    [ HOST_ID_W-1:0]                  host_awid;
  logic    [      PA_W-1:0]                  host_awaddr;
  logic    [           7:0]                  host_awlen;
  logic    [           2:0]                  host_awsize;
  logic    [           1:0]                  host_awburst;
  logic                                      host_awlock;
  logic                                      host_wvalid;
  logic                                      host_wready;
  logic    [AXI_DATA_W-1:0]                  host_wdata;
  logic    [AXI_STRB_W-1:0]                  host_wstrb;
  logic                                      host_wlast;
  logic                                      host_bvalid;
  logic                                      host_bready;
  logic    [ HOST_ID_W-1:0]                  host_bid;
  logic    [           1:0]                  host_bresp;
  logic                                      host_arvalid;
  logic                                      host_arready;
  logic    [ HOST_ID_W-1:0]                  host_arid;
  logic    [      PA_W-1:0]                  host_araddr;
  logic    [           7:0]                  host_arlen;
  logic    [           2:0]                  host_arsize;
  logic    [           1:0]                  host_arburst;
  logic                                      host_arlock;
  logic                                      host_rvalid;
  logic                                      host_rready;
  logic    [ HOST_ID_W-1:0]                  host_rid;
  logic    [AXI_DATA_W-1:0]                  host_rdata;
  logic    [           1:0]                  host_rresp;
  logic                                      host_rlast;
  logic    [APB_DATA_W-1:0]                  apb_prdata;
  logic                                      apb_pready;
  logic                                      apb_pslverr;
  logic                                      irq;

  // ===========================================================================
  // Block under test
  // ===========================================================================
  pbl_top_d #(
      .NUM_SM    (NUM_SM),
      .NUM_SLICE (NUM_SLICE),
      .SLICE_SETS(SLICE_SETS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_sm_req_valid(sm_req_valid),
      .i_sm_req(sm_req),
      .o_sm_req_ready(sm_req_ready),
      .o_sm_rsp_valid(sm_rsp_valid),
      .o_sm_rsp(sm_rsp),
      .i_sm_rsp_ready(sm_rsp_ready),
      .i_smem_en(smem_en),
      .i_smem_we(smem_we),
      .i_smem_addr(smem_addr),
      .i_smem_wdata(smem_wdata),
      .o_smem_rdata(smem_rdata),
      .o_sm_idle_req(sm_idle_req),
      .i_sm_idle_ack(sm_idle_ack),
      .o_mem_awvalid(mem_awvalid),
      .i_mem_awready(mem_awready),
      .o_mem_awid(mem_awid),
      .o_mem_awaddr(mem_awaddr),
      .o_mem_awlen(mem_awlen),
      .o_mem_awsize(mem_awsize),
      .o_mem_awburst(mem_awburst),
      .o_mem_wvalid(mem_wvalid),
      .i_mem_wready(mem_wready),
      .o_mem_wdata(mem_wdata),
      .o_mem_wstrb(mem_wstrb),
      .o_mem_wlast(mem_wlast),
      .i_mem_bvalid(mem_bvalid),
      .o_mem_bready(mem_bready),
      .i_mem_bid(mem_bid),
      .i_mem_bresp(mem_bresp),
      .o_mem_arvalid(mem_arvalid),
      .i_mem_arready(mem_arready),
      .o_mem_arid(mem_arid),
      .o_mem_araddr(mem_araddr),
      .o_mem_arlen(mem_arlen),
      .o_mem_arsize(mem_arsize),
      .o_mem_arburst(mem_arburst),
      .i_mem_rvalid(mem_rvalid),
      .o_mem_rready(mem_rready),
      .i_mem_rid(mem_rid),
      .i_mem_rdata(mem_rdata),
      .i_mem_rresp(mem_rresp),
      .i_mem_rlast(mem_rlast),
      .i_host_awvalid(host_awvalid),
      .o_host_awready(host_awready),
      .i_host_awid(host_awid),
      .i_host_awaddr(host_awaddr),
      .i_host_awlen(host_awlen),
      .i_host_awsize(host_awsize),
      .i_host_awburst(host_awburst),
      .i_host_awlock(host_awlock),
      .i_host_wvalid(host_wvalid),
      .o_host_wready(host_wready),
      .i_host_wdata(host_wdata),
      .i_host_wstrb(host_wstrb),
      .i_host_wlast(host_wlast),
      .o_host_bvalid(host_bvalid),
      .i_host_bready(host_bready),
      .o_host_bid(host_bid),
      .o_host_bresp(host_bresp),
      .i_host_arvalid(host_arvalid),
      .o_host_arready(host_arready),
      .i_host_arid(host_arid),
      .i_host_araddr(host_araddr),
      .i_host_arlen(host_arlen),
      .i_host_arsize(host_arsize),
      .i_host_arburst(host_arburst),
      .i_host_arlock(host_arlock),
      .o_host_rvalid(host_rvalid),
      .i_host_rready(host_rready),
      .o_host_rid(host_rid),
      .o_host_rdata(host_rdata),
      .o_host_rresp(host_rresp),
      .o_host_rlast(host_rlast),
      .i_host_awcache('0),
      .i_host_awprot('0),
      .i_host_arcache('0),
      .i_host_arprot('0),
      .i_apb_psel(1'b0),
      .i_apb_penable(1'b0),
      .i_apb_pwrite(1'b0),
      .i_apb_paddr('0),
      .i_apb_pwdata('0),
      .i_apb_pstrb('0),
      .i_apb_pprot('0),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

  for (genvar port = 0; port < NUM_SLICE; port++) begin : g_mem
    pbl_mem_model #(
        .PORT(port)
    ) u_mem (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_awvalid(mem_awvalid[port]),
        .o_awready(mem_awready[port]),
        .i_awid(mem_awid[port]),
        .i_awaddr(mem_awaddr[port]),
        .i_awlen(mem_awlen[port]),
        .i_awsize(mem_awsize[port]),
        .i_awburst(mem_awburst[port]),
        .i_wvalid(mem_wvalid[port]),
        .o_wready(mem_wready[port]),
        .i_wdata(mem_wdata[port]),
        .i_wstrb(mem_wstrb[port]),
        .i_wlast(mem_wlast[port]),
        .o_bvalid(mem_bvalid[port]),
        .i_bready(mem_bready[port]),
        .o_bid(mem_bid[port]),
        .o_bresp(mem_bresp[port]),
        .i_arvalid(mem_arvalid[port]),
        .o_arready(mem_arready[port]),
        .i_arid(mem_arid[port]),
        .i_araddr(mem_araddr[port]),
        .i_arlen(mem_arlen[port]),
        .i_arsize(mem_arsize[port]),
        .i_arburst(mem_arburst[port]),
        .o_rvalid(mem_rvalid[port]),
        .i_rready(mem_rready[port]),
        .o_rid(mem_rid[port]),
        .o_rdata(mem_rdata[port]),
        .o_rresp(mem_rresp[port]),
        .o_rlast(mem_rlast[port])
    );
  end

  // ===========================================================================
  // Host masters
  // ===========================================================================
  // The unit master checks against its own byte image. The model master
  // reports to the scoped memory model, so SM loads can be checked against
  // host writes. One of them drives the port for the whole test.
  bit                    model_host = 1'b0;

  logic                  unit_awvalid;
  logic [ HOST_ID_W-1:0] unit_awid;
  logic [      PA_W-1:0] unit_awaddr;
  logic [           7:0] unit_awlen;
  logic [           2:0] unit_awsize;
  logic [           1:0] unit_awburst;
  logic                  unit_awlock;
  logic                  unit_wvalid;
  logic [AXI_DATA_W-1:0] unit_wdata;
  logic [AXI_STRB_W-1:0] unit_wstrb;
  logic                  unit_wlast;
  logic                  unit_bready;
  logic                  unit_arvalid;
  logic [ HOST_ID_W-1:0] unit_arid;
  logic [      PA_W-1:0] unit_araddr;
  logic [           7:0] unit_arlen;
  logic [           2:0] unit_arsize;
  logic [           1:0] unit_arburst;
  logic                  unit_arlock;
  logic                  unit_rready;

  logic                  model_awvalid;
  logic [ HOST_ID_W-1:0] model_awid;
  logic [      PA_W-1:0] model_awaddr;
  logic [           7:0] model_awlen;
  logic [           2:0] model_awsize;
  logic [           1:0] model_awburst;
  logic                  model_awlock;
  logic                  model_wvalid;
  logic [AXI_DATA_W-1:0] model_wdata;
  logic [AXI_STRB_W-1:0] model_wstrb;
  logic                  model_wlast;
  logic                  model_bready;
  logic                  model_arvalid;
  logic [ HOST_ID_W-1:0] model_arid;
  logic [      PA_W-1:0] model_araddr;
  logic [           7:0] model_arlen;
  logic [           2:0] model_arsize;
  logic [           1:0] model_arburst;
  logic                  model_arlock;
  logic                  model_rready;

  assign host_awvalid = model_host ? model_awvalid : unit_awvalid;
  assign host_awid    = model_host ? model_awid : unit_awid;
  assign host_awaddr  = model_host ? model_awaddr : unit_awaddr;
  assign host_awlen   = model_host ? model_awlen : unit_awlen;
  assign host_awsize  = model_host ? model_awsize : unit_awsize;
  assign host_awburst = model_host ? model_awburst : unit_awburst;
  assign host_awlock  = model_host ? model_awlock : unit_awlock;
  assign host_wvalid  = model_host ? model_wvalid : unit_wvalid;
  assign host_wdata   = model_host ? model_wdata : unit_wdata;
  assign host_wstrb   = model_host ? model_wstrb : unit_wstrb;
  assign host_wlast   = model_host ? model_wlast : unit_wlast;
  assign host_bready  = model_host ? model_bready : unit_bready;
  assign host_arvalid = model_host ? model_arvalid : unit_arvalid;
  assign host_arid    = model_host ? model_arid : unit_arid;
  assign host_araddr  = model_host ? model_araddr : unit_araddr;
  assign host_arlen   = model_host ? model_arlen : unit_arlen;
  assign host_arsize  = model_host ? model_arsize : unit_arsize;
  assign host_arburst = model_host ? model_arburst : unit_arburst;
  assign host_arlock  = model_host ? model_arlock : unit_arlock;
  assign host_rready  = model_host ? model_rready : unit_rready;

  pbl_sysd_axi_bfm u_host (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_awvalid(unit_awvalid),
      .i_awready(host_awready && !model_host),
      .o_awid(unit_awid),
      .o_awaddr(unit_awaddr),
      .o_awlen(unit_awlen),
      .o_awsize(unit_awsize),
      .o_awburst(unit_awburst),
      .o_awlock(unit_awlock),
      .o_wvalid(unit_wvalid),
      .i_wready(host_wready && !model_host),
      .o_wdata(unit_wdata),
      .o_wstrb(unit_wstrb),
      .o_wlast(unit_wlast),
      .i_bvalid(host_bvalid && !model_host),
      .o_bready(unit_bready),
      .i_bid(host_bid),
      .i_bresp(host_bresp),
      .o_arvalid(unit_arvalid),
      .i_arready(host_arready && !model_host),
      .o_arid(unit_arid),
      .o_araddr(unit_araddr),
      .o_arlen(unit_arlen),
      .o_arsize(unit_arsize),
      .o_arburst(unit_arburst),
      .o_arlock(unit_arlock),
      .i_rvalid(host_rvalid && !model_host),
      .o_rready(unit_rready),
      .i_rid(host_rid),
      .i_rdata(host_rdata),
      .i_rresp(host_rresp),
      .i_rlast(host_rlast)
  );

  pbl_host_axi_bfm u_model_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (model_host),
      .o_awvalid(model_awvalid),
      .i_awready(host_awready && model_host),
      .o_awid   (model_awid),
      .o_awaddr (model_awaddr),
      .o_awlen  (model_awlen),
      .o_awsize (model_awsize),
      .o_awburst(model_awburst),
      .o_awlock (model_awlock),
      .o_wvalid (model_wvalid),
      .i_wready (host_wready && model_host),
      .o_wdata  (model_wdata),
      .o_wstrb  (model_wstrb),
      .o_wlast  (model_wlast),
      .i_bvalid (host_bvalid && model_host),
      .o_bready (model_bready),
      .i_bid    (host_bid),
      .i_bresp  (host_bresp),
      .o_arvalid(model_arvalid),
      .i_arready(host_arready && model_host),
      .o_arid   (model_arid),
      .o_araddr (model_araddr),
      .o_arlen  (model_arlen),
      .o_arsize (model_arsize),
      .o_arburst(model_arburst),
      .o_arlock (model_arlock),
      .i_rvalid (host_rvalid && model_host),
      .o_rready (model_rready),
      .i_rid    (host_rid),
      .i_rdata  (host_rdata),
      .i_rresp  (host_rresp),
      .i_rlast  (host_rlast)
  );

  // ===========================================================================
  // SM models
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

  // ===========================================================================
  // Port checks
  // ===========================================================================
  logic   init_d = 1'b0;
  longint first_open = -1;
  longint first_aw = -1;
  longint first_ar = -1;
  longint last_open = -1;
  bit     was_open = 1'b0;

  always @(posedge clk) begin
    init_d <= rst_n && u_dut.u_core.o_init_done;
    if ((host_awready || host_wready || host_arready) && !(rst_n && init_d))
      tb_error("host port ready while in reset or before init done");
    if (rst_n && init_d && first_open < 0) first_open = cycle;
    if (rst_n && init_d && !was_open) last_open = cycle;
    was_open = rst_n && init_d;
    if (host_awvalid && host_awready && first_aw < 0) first_aw = cycle;
    if (host_arvalid && host_arready && first_ar < 0) first_ar = cycle;
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  localparam longint WINDOW_BASE = 64'h4_2000_0000;

  `include "pbl_sysd_top_tests.svh"

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    pbl_tb_pkg::mem_lat_min = 40;
    pbl_tb_pkg::mem_lat_max = 120;
    repeat (8) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    run_test(test_name);
    repeat (20) @(posedge clk);
    if (error_count == 0 && pbl_tb_pkg::error_count == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, error_count + pbl_tb_pkg::error_count);
    end
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $display("TEST FAILED %s: time-out at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
