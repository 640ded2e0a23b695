// =============================================================================
// tb_slices.sv
// Variant I slices sharing the system port
// =============================================================================

module tb_slices
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 64
);

  localparam int NS = 2;
  localparam int NSRC = 4;
  localparam int TXN_COUNT = 1 << XTXN_W;
  localparam longint HC_BASE = 64'h80_0000_0000;
  localparam int WAIT_LIMIT = 40000;

  // ===========================================================================
  // Clock, reset, slices, port and models
  // ===========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                         rst_n;
  logic       [        NS-1:0][SLICE_LANES-1:0] req_valid;
  xreq_flit_t [        NS-1:0][SLICE_LANES-1:0] req_flit;
  logic       [        NS-1:0][   NUM_PART-1:0] req_credit;
  logic       [        NS-1:0]                  rsp_valid;
  xrsp_flit_t [        NS-1:0]                  rsp_flit;
  logic       [        NS-1:0]                  rsp_ready;
  logic       [        NS-1:0]                  mem_awvalid;
  mem_ax_t    [        NS-1:0]                  mem_aw;
  logic       [        NS-1:0]                  mem_awready;
  logic       [        NS-1:0]                  mem_wvalid;
  mem_w_t     [        NS-1:0]                  mem_w;
  logic       [        NS-1:0]                  mem_wready;
  logic       [        NS-1:0]                  mem_bvalid;
  mem_b_t     [        NS-1:0]                  mem_b;
  logic       [        NS-1:0]                  mem_bready;
  logic       [        NS-1:0]                  mem_arvalid;
  mem_ax_t    [        NS-1:0]                  mem_ar;
  logic       [        NS-1:0]                  mem_arready;
  logic       [        NS-1:0]                  mem_rvalid;
  mem_r_t     [        NS-1:0]                  mem_r;
  logic       [        NS-1:0]                  mem_rready;
  logic       [        NS-1:0]                  slc_arvalid;
  sys_ax_t    [        NS-1:0]                  slc_ar;
  logic       [        NS-1:0]                  slc_arready;
  logic       [        NS-1:0]                  slc_awvalid;
  sys_ax_t    [        NS-1:0]                  slc_aw;
  logic       [        NS-1:0]                  slc_awready;
  logic       [        NS-1:0]                  slc_wvalid;
  mem_w_t     [        NS-1:0]                  slc_w;
  logic       [        NS-1:0]                  slc_wready;
  logic       [        NS-1:0]                  slc_bvalid;
  sys_b_t     [        NS-1:0]                  slc_b;
  logic       [        NS-1:0]                  slc_bready;
  logic       [        NS-1:0]                  slc_rvalid;
  sys_r_t     [        NS-1:0]                  slc_r;
  logic       [        NS-1:0]                  slc_rready;
  logic       [        NS-1:0]                  init_done;
  logic       [  NUM_PART-1:0][    L2_WAYS-1:0] way_mask;
  logic       [  NUM_PART-1:0][    QUOTA_W-1:0] quota;

  logic                                         awvalid;
  logic                                         awready;
  logic       [  SYS_ID_W-1:0]                  awid;
  logic       [      PA_W-1:0]                  awaddr;
  logic       [           7:0]                  awlen;
  logic       [           2:0]                  awsize;
  logic       [           1:0]                  awburst;
  logic       [           3:0]                  awsnoop;
  logic       [           5:0]                  awatop;
  logic                                         wvalid;
  logic                                         wready;
  logic       [AXI_DATA_W-1:0]                  wdata;
  logic       [AXI_STRB_W-1:0]                  wstrb;
  logic                                         wlast;
  logic                                         bvalid;
  logic                                         bready;
  logic       [  SYS_ID_W-1:0]                  bid;
  logic       [           1:0]                  bresp;
  logic                                         arvalid;
  logic                                         arready;
  logic       [  SYS_ID_W-1:0]                  arid;
  logic       [      PA_W-1:0]                  araddr;
  logic       [           7:0]                  arlen;
  logic       [           2:0]                  arsize;
  logic       [           1:0]                  arburst;
  logic       [           3:0]                  arsnoop;
  logic                                         rvalid;
  logic                                         rready;
  logic       [  SYS_ID_W-1:0]                  rid;
  logic       [AXI_DATA_W-1:0]                  rdata;
  logic       [           1:0]                  rresp;
  logic                                         rlast;

  for (genvar s = 0; s < NS; s++) begin : g_slice
    pbl_l2_slice #(
        .VARIANT   (VARIANT_I),
        .SLICE_SETS(SLICE_SETS)
    ) u_slice (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_slice_id   (SLICE_W'(s)),
        .i_req_valid  (req_valid[s]),
        .i_req_flit   (req_flit[s]),
        .o_req_credit (req_credit[s]),
        .o_rsp_valid  (rsp_valid[s]),
        .o_rsp_flit   (rsp_flit[s]),
        .i_rsp_ready  (rsp_ready[s]),
        .o_mem_awvalid(mem_awvalid[s]),
        .o_mem_aw     (mem_aw[s]),
        .i_mem_awready(mem_awready[s]),
        .o_mem_wvalid (mem_wvalid[s]),
        .o_mem_w      (mem_w[s]),
        .i_mem_wready (mem_wready[s]),
        .i_mem_bvalid (mem_bvalid[s]),
        .i_mem_b      (mem_b[s]),
        .o_mem_bready (mem_bready[s]),
        .o_mem_arvalid(mem_arvalid[s]),
        .o_mem_ar     (mem_ar[s]),
        .i_mem_arready(mem_arready[s]),
        .i_mem_rvalid (mem_rvalid[s]),
        .i_mem_r      (mem_r[s]),
        .o_mem_rready (mem_rready[s]),
        .o_sys_arvalid(slc_arvalid[s]),
        .o_sys_ar     (slc_ar[s]),
        .i_sys_arready(slc_arready[s]),
        .o_sys_awvalid(slc_awvalid[s]),
        .o_sys_aw     (slc_aw[s]),
        .i_sys_awready(slc_awready[s]),
        .o_sys_wvalid (slc_wvalid[s]),
        .o_sys_w      (slc_w[s]),
        .i_sys_wready (slc_wready[s]),
        .i_sys_bvalid (slc_bvalid[s]),
        .i_sys_b      (slc_b[s]),
        .o_sys_bready (slc_bready[s]),
        .i_sys_rvalid (slc_rvalid[s]),
        .i_sys_r      (slc_r[s]),
        .o_sys_rready (slc_rready[s]),
        .i_maint_start(1'b0),
        .i_maint_cmd  ('0),
        .o_maint_busy (),
        .i_way_mask   (way_mask),
        .i_quota      (quota),
        .i_frozen_ways('0),
        .o_init_done  (init_done[s]),
        .o_evt        (),
        .o_bucket_busy(),
        .o_drain_seen ()
    );

    pbl_l2_axi_mem u_mem (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_awvalid(mem_awvalid[s]),
        .i_aw     (mem_aw[s]),
        .o_awready(mem_awready[s]),
        .i_wvalid (mem_wvalid[s]),
        .i_w      (mem_w[s]),
        .o_wready (mem_wready[s]),
        .o_bvalid (mem_bvalid[s]),
        .o_b      (mem_b[s]),
        .i_bready (mem_bready[s]),
        .i_arvalid(mem_arvalid[s]),
        .i_ar     (mem_ar[s]),
        .o_arready(mem_arready[s]),
        .o_rvalid (mem_rvalid[s]),
        .o_r      (mem_r[s]),
        .i_rready (mem_rready[s])
    );
  end

  pbl_sys_i #(
      .NUM_SLICE(NS)
  ) u_sys (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .o_sys_awvalid (awvalid),
      .i_sys_awready (awready),
      .o_sys_awid    (awid),
      .o_sys_awaddr  (awaddr),
      .o_sys_awlen   (awlen),
      .o_sys_awsize  (awsize),
      .o_sys_awburst (awburst),
      .o_sys_awlock  (),
      .o_sys_awcache (),
      .o_sys_awprot  (),
      .o_sys_awsnoop (awsnoop),
      .o_sys_awdomain(),
      .o_sys_awatop  (awatop),
      .o_sys_wvalid  (wvalid),
      .i_sys_wready  (wready),
      .o_sys_wdata   (wdata),
      .o_sys_wstrb   (wstrb),
      .o_sys_wlast   (wlast),
      .i_sys_bvalid  (bvalid),
      .o_sys_bready  (bready),
      .i_sys_bid     (bid),
      .i_sys_bresp   (bresp),
      .o_sys_arvalid (arvalid),
      .i_sys_arready (arready),
      .o_sys_arid    (arid),
      .o_sys_araddr  (araddr),
      .o_sys_arlen   (arlen),
      .o_sys_arsize  (arsize),
      .o_sys_arburst (arburst),
      .o_sys_arlock  (),
      .o_sys_arcache (),
      .o_sys_arprot  (),
      .o_sys_arsnoop (arsnoop),
      .o_sys_ardomain(),
      .i_sys_rvalid  (rvalid),
      .o_sys_rready  (rready),
      .i_sys_rid     (rid),
      .i_sys_rdata   (rdata),
      .i_sys_rresp   (rresp),
      .i_sys_rlast   (rlast)
  );

  pbl_sysi_host #(
      .NUM_SLICE(NS)
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awsnoop(awsnoop),
      .i_awatop (awatop),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arsnoop(arsnoop),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  string           test_name;
  int              seed;
  longint unsigned rng_state;
  longint          cycle = 0;
  bit              finished = 1'b0;
  bit              hold             [  NS];
  int              credit           [  NS];
  xreq_flit_t      send_q           [  NS] [$];
  int              next_txn         [NSRC];
  xrsp_flit_t      rsp_log          [int]  [$];
  int              checks = 0;
  int              r_waits = 0;
  int              r_beats_held     [  NS];
  int              fill_pressed = 0;

  function automatic void fail(string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("TEST FAILED %s: %s (seed %0d, cycle %0d)", test_name, reason, seed, cycle);
    end
    $finish;
  endfunction

  function automatic void expect_eq(logic [63:0] got, logic [63:0] want, string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (range == 0) ? 0 : int'(rng_state[43:12] % range);
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF)};
  endfunction

  // Slices read disjoint lines, so each host model serves one slice
  function automatic longint hc_line(int slice, int index, int set);
    return (HC_BASE >> LINE_OFF_W) + longint'(slice * 64 + index) * SLICE_SETS + longint'(set);
  endfunction

  function automatic longint dev_line(int slice, int index, int set);
    return 64'h100 * SLICE_SETS + longint'(slice * 64 + index) * SLICE_SETS + longint'(set);
  endfunction

  // ===========================================================================
  // Flits
  // ===========================================================================
  function automatic xreq_flit_t base_flit(int src, longint line, bit hc);
    xreq_flit_t flit;
    flit            = '0;
    flit.hdr.src    = SRC_W'(src);
    flit.hdr.line   = LINE_ADDR_W'(line);
    flit.hdr.bucket = bucket_of(LINE_ADDR_W'(line));
    flit.hdr.hc     = hc;
    flit.hdr.scope  = SCOPE_GPU;
    flit.hdr.txn    = XTXN_W'(next_txn[src]);
    next_txn[src]   = (next_txn[src] + 1) % TXN_COUNT;
    return flit;
  endfunction

  function automatic xreq_flit_t load_flit(int src, longint line, logic [3:0] mask, bit hc);
    xreq_flit_t flit;
    flit                 = base_flit(src, line, hc);
    flit.hdr.kind        = XREQ_LOAD;
    flit.hdr.sector_mask = mask;
    return flit;
  endfunction

  function automatic xreq_flit_t amo_flit(int src, longint line, int offset, amo_op_e op, bit is64,
                                          logic [63:0] operand, logic [63:0] compare);
    xreq_flit_t flit;
    flit                 = base_flit(src, line, 1'b1);
    flit.hdr.kind        = XREQ_ATOMIC;
    flit.hdr.sector_mask = 4'b0010;
    flit.hdr.byte_mask   = 32'(is64 ? 8'hFF : 8'h0F) << offset;
    flit.hdr.amo_op      = op;
    flit.hdr.amo_64      = is64;
    flit.data[63:0]      = operand;
    flit.data[127:64]    = compare;
    return flit;
  endfunction

  function automatic int key_of(int slice, int src, int txn);
    return (slice * NSRC + src) * TXN_COUNT + txn;
  endfunction

  function automatic int flit_key(int slice, xreq_flit_t flit);
    return key_of(slice, int'(flit.hdr.src), int'(flit.hdr.txn));
  endfunction

  // SM result of the three atomics that leave as AtomicLoad, AtomicSwap and
  // AtomicCompare
  function automatic logic [63:0] sm_amo(amo_op_e op, bit is64, logic [63:0] old,
                                         logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    mask = is64 ? '1 : 64'hFFFF_FFFF;
    case (op)
      AMO_ADD:  return (old + operand) & mask;
      AMO_EXCH: return operand & mask;
      default:  return (((old & mask) == (compare & mask)) ? operand : old) & mask;
    endcase
  endfunction

  // ===========================================================================
  // Drivers, response sinks and the shared R channel monitor
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < NS; s++) begin
      if (!rst_n) begin
        credit[s] = PARTQ_DEPTH;
        req_valid[s] <= '0;
        rsp_ready[s] <= 1'b0;
      end else begin
        if (req_credit[s][0]) credit[s]++;
        req_valid[s] <= '0;
        if (send_q[s].size() > 0 && credit[s] > 0 && init_done[s]) begin
          req_valid[s][0] <= 1'b1;
          req_flit[s][0]  <= send_q[s].pop_front();
          credit[s]--;
        end
        if (rsp_valid[s] && rsp_ready[s]) begin
          int key;
          key = key_of(s, int'(rsp_flit[s].hdr.dst), int'(rsp_flit[s].hdr.txn));
          if (rsp_flit[s].hdr.slice != SLICE_W'(s)) fail("response names another slice");
          rsp_log[key].push_back(rsp_flit[s]);
        end
        rsp_ready[s] <= !hold[s];
      end
    end
    if (rst_n) begin
      if (rvalid && !rready) r_waits++;
      for (int s = 0; s < NS; s++) begin
        if (slc_rvalid[s] && slc_rready[s] && hold[s]) r_beats_held[s]++;
      end
      if (slc_rvalid[0] && (g_slice[0].u_slice.u_back.fill_space != '1)) fill_pressed++;
      if (u_host.g_host[0].u_host.error_count != 0) fail(u_host.g_host[0].u_host.error_text);
      if (u_host.g_host[1].u_host.error_count != 0) fail(u_host.g_host[1].u_host.error_text);
      if (g_slice[0].u_mem.error_count != 0) fail(g_slice[0].u_mem.error_text);
      if (g_slice[1].u_mem.error_count != 0) fail(g_slice[1].u_mem.error_text);
    end
  end

  task automatic send(int slice, xreq_flit_t flit);
    rsp_log.delete(flit_key(slice, flit));
    send_q[slice].push_back(flit);
  endtask

  function automatic bit answered(int slice, xreq_flit_t flit, int count);
    int key;
    key = flit_key(slice, flit);
    return rsp_log.exists(key) && (rsp_log[key].size() >= count);
  endfunction

  function automatic int flits_of(xreq_flit_t flit);
    return (flit.hdr.kind == XREQ_LOAD) ? $countones(flit.hdr.sector_mask) : 1;
  endfunction

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Checks of one slice's requests once they are all answered
  // ===========================================================================
  task automatic check_answers(int slice, xreq_flit_t flits[$], logic [63:0] prior[$],
                               longint addrs[$]);
    int index;
    index = 0;
    foreach (flits[k]) begin
      int waited;
      int key;
      key    = flit_key(slice, flits[k]);
      waited = 0;
      while (!answered(
          slice, flits[k], flits_of(flits[k])
      )) begin
        @(posedge clk);
        waited++;
        if (waited > WAIT_LIMIT)
          fail($sformatf(
               "slice %0d: no answer for source %0d txn %0d",
               slice,
               flits[k].hdr.src,
               flits[k].hdr.txn
               ));
      end
      if (flits[k].hdr.kind == XREQ_LOAD) begin
        for (int m = 0; m < rsp_log[key].size(); m++) begin
          xrsp_flit_t rsp;
          rsp = rsp_log[key][m];
          if (rsp.hdr.err != ERR_NONE) fail("load answered with an error");
          for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
            longint addr;
            addr = longint'(flits[k].hdr.line) * LINE_BYTES + rsp.hdr.sector * SECTOR_BYTES + idx;
            expect_eq(rsp.data[8*idx+:8], flits[k].hdr.hc ? host_peek(slice, addr) : mem_peek(
                      slice, addr), $sformatf("slice %0d load byte %h", slice, addr));
          end
        end
      end else begin
        xrsp_flit_t rsp;
        logic [63:0] want;
        rsp = rsp_log[key][0];
        if (rsp.hdr.kind != XRSP_ATOMIC) fail("atomic answered with another kind");
        if (rsp.hdr.err != ERR_NONE) fail("atomic answered with an error");
        expect_eq(rsp.data[63:0], prior[index], $sformatf(
                  "old value of %s", flits[k].hdr.amo_op.name()));
        want = sm_amo(
            flits[k].hdr.amo_op,
            flits[k].hdr.amo_64,
            prior[index],
            flits[k].data[63:0],
            flits[k].data[127:64]
        );
        expect_eq(host_word(slice, addrs[index], flits[k].hdr.amo_64 ? 8 : 4), want, $sformatf(
                  "host word after %s", flits[k].hdr.amo_op.name()));
        index++;
      end
    end
  endtask

  // ===========================================================================
  // Model access by slice
  // ===========================================================================
  function automatic byte unsigned host_peek(int slice, longint addr);
    case (slice)
      0:       return u_host.g_host[0].u_host.peek(addr);
      default: return u_host.g_host[1].u_host.peek(addr);
    endcase
  endfunction

  function automatic logic [63:0] host_word(int slice, longint addr, int bytes);
    case (slice)
      0:       return u_host.g_host[0].u_host.peek_word(addr, bytes);
      default: return u_host.g_host[1].u_host.peek_word(addr, bytes);
    endcase
  endfunction

  function automatic byte unsigned mem_peek(int slice, longint addr);
    case (slice)
      0:       return g_slice[0].u_mem.peek(addr);
      default: return g_slice[1].u_mem.peek(addr);
    endcase
  endfunction

  function automatic bit models_idle();
    return u_host.g_host[0].u_host.idle() && u_host.g_host[1].u_host.idle() &&
        g_slice[0].u_mem.idle() && g_slice[1].u_mem.idle() && (send_q[0].size() == 0) &&
        (send_q[1].size() == 0);
  endfunction

  // ===========================================================================
  // Slice 0: memory fills fill its fill path and its responses are held,
  // while its ReadOnce and AXI5 atomic data return. Slice 1: ReadOnce loads
  // that must be answered while slice 0 stays held.
  // ===========================================================================
  task automatic test_shared_r();
    amo_op_e ops[3];
    ops = '{AMO_ADD, AMO_EXCH, AMO_CAS};
    u_host.g_host[0].u_host.lat_min   = 40;
    u_host.g_host[0].u_host.lat_max   = 160;
    u_host.g_host[0].u_host.valid_pct = 100;
    u_host.g_host[0].u_host.ready_pct = 100;
    u_host.g_host[1].u_host.lat_min   = 40;
    u_host.g_host[1].u_host.lat_max   = 160;
    u_host.g_host[1].u_host.valid_pct = 100;
    u_host.g_host[1].u_host.ready_pct = 100;
    g_slice[0].u_mem.read_lat_min = 20;
    g_slice[0].u_mem.read_lat_max = 40;
    g_slice[0].u_mem.valid_pct    = 100;
    g_slice[0].u_mem.ready_pct    = 100;

    for (int round = 0; round < 3; round++) begin
      xreq_flit_t        flits0      [$];
      xreq_flit_t        flits1      [$];
      logic       [63:0] prior       [$];
      longint            addrs       [$];
      int                waited;
      int                held_before;

      // Slice 0 backs up
      hold[0] = 1'b1;
      held_before = r_beats_held[0];
      for (int n = 0; n < 64; n++) begin
        xreq_flit_t flit;
        int         set;
        set = n % SLICE_SETS;
        case (n % 4)
          0, 1: flit = load_flit(n % NSRC, dev_line(0, round, set), 4'b1111, 1'b0);
          2: flit = load_flit(n % NSRC, hc_line(0, 2 * round, set), 4'(1 + rnd(15)), 1'b1);
          default: begin
            amo_op_e op;
            bit      wide;
            int      offset;
            longint  line;
            longint  addr;
            op     = ops[(n/4)%3];
            wide   = rnd(2);
            offset = wide ? 8 * rnd(4) : 4 * rnd(8);
            line   = hc_line(0, 2 * round + 1, set);
            addr   = line * LINE_BYTES + SECTOR_BYTES + offset;
            addrs.push_back(addr);
            prior.push_back(host_word(0, addr, wide ? 8 : 4));
            flit = amo_flit(n % NSRC, line, offset, op, wide, rnd64(), rnd(2) ? prior[$] : rnd64());
          end
        endcase
        flits0.push_back(flit);
        send(0, flit);
      end
      settle(300);

      // Slice 1 streams ReadOnce loads and must see all of them answered
      for (int n = 0; n < 48; n++) begin
        xreq_flit_t flit;
        flit = load_flit(n % NSRC, hc_line(1, round, n % SLICE_SETS), 4'(1 + rnd(15)), 1'b1);
        flits1.push_back(flit);
        send(1, flit);
        settle(rnd(8));
      end
      waited = 0;
      foreach (flits1[k]) begin
        while (!answered(
            1, flits1[k], flits_of(flits1[k])
        )) begin
          @(posedge clk);
          waited++;
          if (waited > 6000)
            fail($sformatf("round %0d: slice 1 ReadOnce loads wait behind held slice 0", round));
        end
      end
      settle(200);
      if (r_beats_held[0] == held_before)
        fail($sformatf("round %0d: no R beat reached slice 0 while it was held", round));

      // Slice 0 drains
      hold[0] = 1'b0;
      check_answers(1, flits1, prior, addrs);
      check_answers(0, flits0, prior, addrs);
      waited = 0;
      while (!models_idle() && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      settle(20);
    end
    $display(
        "R beats taken by slice 0 while held: %0d; slice 0 R valid with its fill path full: %0d",
        r_beats_held[0], fill_pressed);
    $display("cycles with the shared R valid and not ready: %0d", r_waits);
    if (fill_pressed < 10) fail("too few R beats met a full fill path in slice 0");
    if (r_waits != 0) fail($sformatf("the shared R channel waited %0d cycles", r_waits));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "shared_r";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h0F1E_2D3C_4B5A_6978 ^ (longint'(seed) << 20);
    u_host.g_host[0].u_host.rng_state ^= longint'(seed) << 8;
    u_host.g_host[1].u_host.rng_state ^= longint'(seed + 1) << 8;
    for (int s = 0; s < NS; s++) begin
      hold[s] = 1'b0;
      r_beats_held[s] = 0;
    end
    g_slice[0].u_mem.rng_state ^= longint'(seed) << 12;
    g_slice[1].u_mem.rng_state ^= longint'(seed + 1) << 12;
    for (int src = 0; src < NSRC; src++) next_txn[src] = 0;
    way_mask = '0;
    way_mask[0] = '1;
    quota = '0;
    quota[0] = QUOTA_W'(L2_MSHRS);
    req_flit = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (init_done != '1) @(posedge clk);

    case (test_name)
      "shared_r": test_shared_r();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (checks == 0) fail("nothing was checked");
    finished = 1'b1;
    $display("checks: %0d", checks);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
