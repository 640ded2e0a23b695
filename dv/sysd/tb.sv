// =============================================================================
// tb.sv
// Host port testbench: AXI master, crossbar and L2 model
// =============================================================================

module tb
  import pbl_pkg::*;
  import pbl_sysd_tb_pkg::*;
;

  localparam int RD_SLOTS_TB = pbl_sys_d_pkg::RD_SLOTS;
  localparam int WR_BURSTS_TB = pbl_sys_d_pkg::WR_BURSTS;

  // ===========================================================================
  // Clock, reset and init
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic rst_d_n = 1'b0;
  logic init_d = 1'b0;
  int   init_delay = 40;

  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic                        awvalid;
  logic                        awready;
  logic       [ HOST_ID_W-1:0] awid;
  logic       [      PA_W-1:0] awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic                        awlock;
  logic                        wvalid;
  logic                        wready;
  logic       [AXI_DATA_W-1:0] wdata;
  logic       [AXI_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic       [ HOST_ID_W-1:0] bid;
  logic       [           1:0] bresp;
  logic                        arvalid;
  logic                        arready;
  logic       [ HOST_ID_W-1:0] arid;
  logic       [      PA_W-1:0] araddr;
  logic       [           7:0] arlen;
  logic       [           2:0] arsize;
  logic       [           1:0] arburst;
  logic                        arlock;
  logic                        rvalid;
  logic                        rready;
  logic       [ HOST_ID_W-1:0] rid;
  logic       [AXI_DATA_W-1:0] rdata;
  logic       [           1:0] rresp;
  logic                        rlast;
  logic                        req_valid;
  xreq_flit_t                  req;
  logic                        req_credit;
  logic                        rsp_valid;
  xrsp_flit_t                  rsp;
  logic                        rsp_ready;
  logic                        hold = 1'b0;
  logic                        idle;

  // ===========================================================================
  // Block under test and models
  // ===========================================================================
  pbl_sys_d u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_init_done (init_done),
      .i_hold      (hold),
      .o_idle      (idle),
      .i_awvalid   (awvalid),
      .o_awready   (awready),
      .i_awid      (awid),
      .i_awaddr    (awaddr),
      .i_awlen     (awlen),
      .i_awsize    (awsize),
      .i_awburst   (awburst),
      .i_wvalid    (wvalid),
      .o_wready    (wready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .o_bvalid    (bvalid),
      .i_bready    (bready),
      .o_bid       (bid),
      .o_bresp     (bresp),
      .i_arvalid   (arvalid),
      .o_arready   (arready),
      .i_arid      (arid),
      .i_araddr    (araddr),
      .i_arlen     (arlen),
      .i_arsize    (arsize),
      .i_arburst   (arburst),
      .o_rvalid    (rvalid),
      .i_rready    (rready),
      .o_rid       (rid),
      .o_rdata     (rdata),
      .o_rresp     (rresp),
      .o_rlast     (rlast),
      .o_req_valid (req_valid),
      .o_req       (req),
      .i_req_credit(req_credit),
      .i_rsp_valid (rsp_valid),
      .i_rsp       (rsp),
      .o_rsp_ready (rsp_ready)
  );

  pbl_sysd_xbar_model u_xbar (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .i_req       (req),
      .o_req_credit(req_credit),
      .o_rsp_valid (rsp_valid),
      .o_rsp       (rsp),
      .i_rsp_ready (rsp_ready)
  );

  pbl_sysd_axi_bfm u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awlock (awlock),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arlock (arlock),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast)
  );

  // ===========================================================================
  // Port checks
  // ===========================================================================
  longint first_open = -1;
  longint first_aw = -1;
  longint first_ar = -1;

  always @(posedge clk) begin
    rst_d_n <= rst_n;
    init_d  <= init_done && rst_n;
    if ((awready || wready || arready) && !(rst_n && rst_d_n && init_d))
      tb_error("host port ready while in reset or before init done");
    if (rsp_ready && !rst_n) tb_error("crossbar response ready while in reset");
    if (rst_n && init_d && first_open < 0) first_open = cycle;
    if (awvalid && awready && first_aw < 0) first_aw = cycle;
    if (arvalid && arready && first_ar < 0) first_ar = cycle;
    if (!rst_n) begin
      first_open = -1;
      first_aw   = -1;
      first_ar   = -1;
    end
  end

  // B only after the last W beat of some burst was accepted
  int w_bursts_done;
  int b_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      w_bursts_done = 0;
      b_seen        = 0;
    end else begin
      if (bvalid && bready) b_seen++;
      if (b_seen > w_bursts_done) tb_error("B before the last W beat of its burst");
      if (wvalid && wready && wlast) w_bursts_done++;
    end
  end

  // ===========================================================================
  // Occupancy and the idle handshake, seen at the ports
  // ===========================================================================
  // Loads issued and not yet handed to R, write bursts accepted and not yet
  // answered, and bursts accepted and not yet completed
  longint loads_sent;
  longint r_taken;
  longint aw_taken;
  longint ar_taken;
  longint b_taken;
  longint reads_at_reset;
  longint writes_at_reset;
  int     read_fill_max;
  int     write_fill_max;
  int     accepted_open;
  longint complete_since;
  longint held_cycles;
  longint idle_cycles;

  always @(posedge clk) begin
    int read_fill;
    int write_fill;
    if (!rst_n) begin
      loads_sent      = 0;
      r_taken         = 0;
      aw_taken        = 0;
      ar_taken        = 0;
      b_taken         = 0;
      reads_at_reset  = u_host.reads_done;
      writes_at_reset = u_host.writes_done;
      complete_since  = -1;
      if (idle) tb_error("idle reported in reset");
    end else begin
      if (req_valid && req.hdr.kind == XREQ_LOAD) loads_sent++;
      if (rvalid && rready) r_taken++;
      if (awvalid && awready) aw_taken++;
      if (arvalid && arready) ar_taken++;
      if (bvalid && bready) b_taken++;
      read_fill  = int'(loads_sent - r_taken) - int'(rvalid);
      write_fill = int'(aw_taken - b_taken);
      if (read_fill > read_fill_max) read_fill_max = read_fill;
      if (write_fill > write_fill_max) write_fill_max = write_fill;
      if (read_fill > RD_SLOTS_TB) tb_error($sformatf("%0d loads in flight", read_fill));
      if (write_fill > WR_BURSTS_TB) tb_error($sformatf("%0d write bursts awaiting B", write_fill));

      // Bursts accepted and not completed; a burst completes at its last R
      // beat or its B
      accepted_open = int'(ar_taken + aw_taken) -
          int'(u_host.reads_done - reads_at_reset + u_host.writes_done - writes_at_reset);
      if (hold && (awready || arready)) tb_error("AR or AW ready while the port is held");
      if (idle && !hold) tb_error("idle reported without the hold");
      if (idle && accepted_open != 0)
        tb_error($sformatf("idle reported with %0d accepted bursts open", accepted_open));
      if (hold && accepted_open == 0) begin
        if (complete_since < 0) complete_since = cycle;
        if (!idle && cycle - complete_since > 4)
          tb_error(
              $sformatf(
              "idle not reported %0d cycles after the last burst completed", cycle - complete_since
              ));
      end else begin
        complete_since = -1;
      end
      if (hold) held_cycles++;
      if (idle) idle_cycles++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  localparam longint WINDOW_BASE = 64'h12_3456_7000;

  function automatic ax_t rand_ax(int num_ids, longint base, longint window);
    ax_t ax;
    int  kind;
    ax.id   = $urandom % num_ids;
    ax.size = $urandom % 6;
    ax.lock = ($urandom % 8) == 0;
    kind    = $urandom % 10;
    ax.addr = base + ($urandom % window);
    if (kind < 6) begin
      ax.burst = AXI_BURST_INCR;
      ax.len   = (($urandom % 6) == 0) ? $urandom % 64 : $urandom % 8;
      if (($urandom % 100) == 0) ax.len = 255;
    end else if (kind < 8) begin
      ax.burst = AXI_BURST_WRAP;
      ax.len   = (2 << ($urandom % 4)) - 1;
      ax.addr  = (ax.addr >> ax.size) << ax.size;
    end else begin
      ax.burst = AXI_BURST_FIXED;
      ax.len   = $urandom % 8;
    end
    return ax;
  endfunction

  bit stop_traffic;
  int traffic_left;

  task automatic random_traffic(int count, int num_ids, longint window, int write_pct = 50);
    ax_t ax;
    for (int n = 0; n < count && !stop_traffic; n++) begin
      ax = rand_ax(num_ids, WINDOW_BASE, window);
      while (u_host.outstanding > 48 && !stop_traffic) @(posedge clk);
      if (stop_traffic) break;
      if (($urandom % 100) < write_pct) u_host.write_burst(ax);
      else u_host.read_burst(ax);
      if (($urandom % 4) == 0) @(posedge clk);
    end
  endtask

  // The hold falls with the reset, as the sequencer's does
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    hold      = 1'b0;
    repeat (cycles) @(posedge clk);
    u_host.abandon();
    @(negedge clk) rst_n = 1'b1;
    fork
      begin
        repeat (init_delay) @(posedge clk);
        @(negedge clk) init_done = 1'b1;
      end
    join_none
  endtask

  // Whatever the reset left in memory is the new expected state
  function automatic void resync_memory();
    ref_mem.delete();
    foreach (l2_mem[addr]) ref_mem[addr] = l2_mem[addr];
  endfunction

  function automatic void check_memory();
    int mismatches;
    foreach (ref_mem[addr]) begin
      if (l2_read(addr) != ref_mem[addr]) begin
        mismatches++;
        if (mismatches <= 5)
          tb_error($sformatf(
                   "memory 0x%0h holds %02x, expected %02x", addr, l2_read(addr), ref_mem[addr]));
      end
    end
    foreach (l2_mem[addr]) begin
      if (!ref_mem.exists(addr) && l2_mem[addr] != init_byte(addr)) begin
        mismatches++;
        if (mismatches <= 5) tb_error($sformatf("memory 0x%0h written unexpectedly", addr));
      end
    end
    $display("memory check: %0d bytes expected, %0d written, %0d mismatches", ref_mem.size(),
             l2_mem.size(), mismatches);
  endfunction

  function automatic ax_t make_ax(int id, longint addr, int len, int size, logic [1:0] burst,
                                  bit lock = 0);
    ax_t ax;
    ax.id    = id;
    ax.addr  = addr;
    ax.len   = len;
    ax.size  = size;
    ax.burst = burst;
    ax.lock  = lock;
    return ax;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "pbl_sysd_tests.svh"

  string test_name;
  int    seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    do_reset(8);
    run_test(test_name);
    repeat (20) @(posedge clk);
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, error_count);
    end
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $display("TEST FAILED %s: time-out at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
