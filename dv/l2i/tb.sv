// =============================================================================
// tb.sv
// L2 slice testbench for the host-coherent path
// =============================================================================

module tb
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 64
);

  localparam int SLICE_ID = 5;
  localparam int SET_W = $clog2(SLICE_SETS);
  localparam int NSRC = 4;
  localparam int TXN_COUNT = 1 << XTXN_W;
  localparam longint HC_BASE = 64'h80_0000_0000;
  localparam int WAIT_LIMIT = 40000;

  // ===========================================================================
  // Clock, reset, slice and models
  // ===========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                      rst_n;
  logic       [SLICE_LANES-1:0]              req_valid;
  xreq_flit_t [SLICE_LANES-1:0]              req_flit;
  logic       [   NUM_PART-1:0]              req_credit;
  logic                                      rsp_valid;
  xrsp_flit_t                                rsp_flit;
  logic                                      rsp_ready;
  logic                                      mem_awvalid;
  mem_ax_t                                   mem_aw;
  logic                                      mem_awready;
  logic                                      mem_wvalid;
  mem_w_t                                    mem_w;
  logic                                      mem_wready;
  logic                                      mem_bvalid;
  mem_b_t                                    mem_b;
  logic                                      mem_bready;
  logic                                      mem_arvalid;
  mem_ax_t                                   mem_ar;
  logic                                      mem_arready;
  logic                                      mem_rvalid;
  mem_r_t                                    mem_r;
  logic                                      mem_rready;
  logic                                      sys_arvalid;
  sys_ax_t                                   sys_ar;
  logic                                      sys_arready;
  logic                                      sys_awvalid;
  sys_ax_t                                   sys_aw;
  logic                                      sys_awready;
  logic                                      sys_wvalid;
  mem_w_t                                    sys_w;
  logic                                      sys_wready;
  logic                                      sys_bvalid;
  sys_b_t                                    sys_b;
  logic                                      sys_bready;
  logic                                      sys_rvalid;
  sys_r_t                                    sys_r;
  logic                                      sys_rready;
  logic       [   NUM_PART-1:0][L2_WAYS-1:0] way_mask;
  logic       [   NUM_PART-1:0][QUOTA_W-1:0] quota;
  logic                                      init_done;
  l2_evt_t                                   evt;
  logic       [ NUM_BUCKET-1:0]              bucket_busy;
  logic                                      maint_start;
  maint_cmd_t                                maint_cmd;
  logic                                      maint_busy;

  pbl_l2_slice #(
      .VARIANT   (VARIANT_I),
      .SLICE_SETS(SLICE_SETS)
  ) u_slice (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slice_id   (SLICE_W'(SLICE_ID)),
      .i_req_valid  (req_valid),
      .i_req_flit   (req_flit),
      .o_req_credit (req_credit),
      .o_rsp_valid  (rsp_valid),
      .o_rsp_flit   (rsp_flit),
      .i_rsp_ready  (rsp_ready),
      .o_mem_awvalid(mem_awvalid),
      .o_mem_aw     (mem_aw),
      .i_mem_awready(mem_awready),
      .o_mem_wvalid (mem_wvalid),
      .o_mem_w      (mem_w),
      .i_mem_wready (mem_wready),
      .i_mem_bvalid (mem_bvalid),
      .i_mem_b      (mem_b),
      .o_mem_bready (mem_bready),
      .o_mem_arvalid(mem_arvalid),
      .o_mem_ar     (mem_ar),
      .i_mem_arready(mem_arready),
      .i_mem_rvalid (mem_rvalid),
      .i_mem_r      (mem_r),
      .o_mem_rready (mem_rready),
      .o_sys_arvalid(sys_arvalid),
      .o_sys_ar     (sys_ar),
      .i_sys_arready(sys_arready),
      .o_sys_awvalid(sys_awvalid),
      .o_sys_aw     (sys_aw),
      .i_sys_awready(sys_awready),
      .o_sys_wvalid (sys_wvalid),
      .o_sys_w      (sys_w),
      .i_sys_wready (sys_wready),
      .i_sys_bvalid (sys_bvalid),
      .i_sys_b      (sys_b),
      .o_sys_bready (sys_bready),
      .i_sys_rvalid (sys_rvalid),
      .i_sys_r      (sys_r),
      .o_sys_rready (sys_rready),
      .i_maint_start(maint_start),
      .i_maint_cmd  (maint_cmd),
      .o_maint_busy (maint_busy),
      .i_way_mask   (way_mask),
      .i_quota      (quota),
      .i_frozen_ways('0),
      .o_init_done  (init_done),
      .o_evt        (evt),
      .o_bucket_busy(bucket_busy),
      .o_drain_seen ()
  );

  pbl_l2_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(mem_awvalid),
      .i_aw     (mem_aw),
      .o_awready(mem_awready),
      .i_wvalid (mem_wvalid),
      .i_w      (mem_w),
      .o_wready (mem_wready),
      .o_bvalid (mem_bvalid),
      .o_b      (mem_b),
      .i_bready (mem_bready),
      .i_arvalid(mem_arvalid),
      .i_ar     (mem_ar),
      .o_arready(mem_arready),
      .o_rvalid (mem_rvalid),
      .o_r      (mem_r),
      .i_rready (mem_rready)
  );

  bind pbl_sram_2p pbl_l2_tag_inject #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_tag_inject (.i_clk(i_clk));

  pbl_l2i_ace_slave u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(sys_arvalid),
      .i_ar     (sys_ar),
      .o_arready(sys_arready),
      .i_awvalid(sys_awvalid),
      .i_aw     (sys_aw),
      .o_awready(sys_awready),
      .i_wvalid (sys_wvalid),
      .i_w      (sys_w),
      .o_wready (sys_wready),
      .o_bvalid (sys_bvalid),
      .o_b      (sys_b),
      .i_bready (sys_bready),
      .o_rvalid (sys_rvalid),
      .o_r      (sys_r),
      .i_rready (sys_rready)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  string           test_name;
  int              seed;
  longint unsigned rng_state;
  longint          cycle = 0;
  bit              finished = 1'b0;
  int              rsp_stall_pct = 0;
  int              credit;
  xreq_flit_t      send_q                [     $];
  int              next_txn              [NSRC+2];
  xrsp_flit_t      rsp_log               [int]    [$];
  longint          rsp_at                [int]    [$];
  longint          issue_at              [int];
  int              rd_err_events = 0;
  int              wr_err_events = 0;
  longint          wr_err_addr = -1;
  int              sys_r_beats = 0;
  int              tag_uncorr_events = 0;
  int              checks = 0;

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

  function automatic longint hc_line(int index, int set);
    return (HC_BASE >> LINE_OFF_W) + longint'(index) * SLICE_SETS + longint'(set);
  endfunction

  function automatic longint dev_line(int index, int set);
    return 64'h100 * SLICE_SETS + longint'(index) * SLICE_SETS + longint'(set);
  endfunction

  // ===========================================================================
  // Flits
  // ===========================================================================
  function automatic xreq_flit_t base_flit(int src, longint line, bit hc);
    xreq_flit_t flit;
    flit            = '0;
    flit.hdr.src    = SRC_W'(src);
    flit.hdr.part   = '0;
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

  function automatic xreq_flit_t store_flit(int src, longint line, int sector, logic [31:0] bytes,
                                            logic [SECTOR_W-1:0] data, bit hc);
    xreq_flit_t flit;
    flit                 = base_flit(src, line, hc);
    flit.hdr.kind        = XREQ_STORE;
    flit.hdr.sector_mask = 4'(1 << sector);
    flit.hdr.byte_mask   = bytes;
    flit.data            = data;
    return flit;
  endfunction

  function automatic xreq_flit_t amo_flit(int src, longint line, int sector, int offset,
                                          amo_op_e op, bit is64, logic [63:0] operand,
                                          logic [63:0] compare, bit hc, scope_e scope);
    xreq_flit_t flit;
    flit                 = base_flit(src, line, hc);
    flit.hdr.kind        = XREQ_ATOMIC;
    flit.hdr.scope       = scope;
    flit.hdr.sector_mask = 4'(1 << sector);
    flit.hdr.byte_mask   = 32'(is64 ? 8'hFF : 8'h0F) << offset;
    flit.hdr.amo_op      = op;
    flit.hdr.amo_64      = is64;
    flit.data[63:0]      = operand;
    flit.data[127:64]    = compare;
    return flit;
  endfunction

  function automatic xreq_flit_t token_flit(int src);
    xreq_flit_t flit;
    flit           = base_flit(src, 0, 1'b0);
    flit.hdr.kind  = XREQ_TOKEN;
    flit.hdr.token = TOKEN_SYS_ACQ;
    return flit;
  endfunction

  function automatic int key_of(xreq_flit_t flit);
    return int'(flit.hdr.src) * TXN_COUNT + int'(flit.hdr.txn);
  endfunction

  // SM semantics of each atomic, written from the interface specification
  function automatic logic [63:0] sm_amo(amo_op_e op, bit is64, logic [63:0] old,
                                         logic [63:0] operand, logic [63:0] compare);
    logic   [63:0] mask;
    logic   [63:0] a;
    logic   [63:0] b;
    logic   [63:0] result;
    longint        sa;
    longint        sb;
    mask = is64 ? '1 : 64'hFFFF_FFFF;
    a    = old & mask;
    b    = operand & mask;
    sa   = is64 ? longint'(a) : longint'($signed(a[31:0]));
    sb   = is64 ? longint'(b) : longint'($signed(b[31:0]));
    case (op)
      AMO_ADD:  result = a + b;
      AMO_SMIN: result = (sa < sb) ? a : b;
      AMO_SMAX: result = (sa > sb) ? a : b;
      AMO_UMIN: result = (a < b) ? a : b;
      AMO_UMAX: result = (a > b) ? a : b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_XOR:  result = a ^ b;
      AMO_EXCH: result = b;
      AMO_CAS:  result = (a == (compare & mask)) ? b : a;
      default:  result = a;
    endcase
    return result & mask;
  endfunction

  // AWATOP of each SM operation, from the interface specification
  function automatic logic [5:0] atop_of(amo_op_e op);
    case (op)
      AMO_ADD:  return 6'b100000;
      AMO_AND:  return 6'b100001;
      AMO_XOR:  return 6'b100010;
      AMO_OR:   return 6'b100011;
      AMO_SMAX: return 6'b100100;
      AMO_SMIN: return 6'b100101;
      AMO_UMAX: return 6'b100110;
      AMO_UMIN: return 6'b100111;
      AMO_EXCH: return 6'b110000;
      default:  return 6'b110001;
    endcase
  endfunction

  // ===========================================================================
  // Driver and response sink
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      credit = PARTQ_DEPTH;
      req_valid <= '0;
      rsp_ready <= 1'b0;
    end else begin
      if (req_credit[0]) credit++;
      req_valid <= '0;
      if (send_q.size() > 0 && credit > 0 && init_done) begin
        issue_at[key_of(send_q[0])] = cycle;
        req_valid[0] <= 1'b1;
        req_flit[0]  <= send_q.pop_front();
        credit--;
      end
      if (rsp_valid && rsp_ready) begin
        int key;
        key = int'(rsp_flit.hdr.dst) * TXN_COUNT + int'(rsp_flit.hdr.txn);
        if (rsp_flit.hdr.slice != SLICE_W'(SLICE_ID)) fail("response names another slice");
        rsp_log[key].push_back(rsp_flit);
        if (trace_key.exists(key))
          $display(
              "%0d rsp src %0d txn %0d kind %s sector %0d err %0d data %h",
              cycle,
              rsp_flit.hdr.dst,
              rsp_flit.hdr.txn,
              rsp_flit.hdr.kind.name(),
              rsp_flit.hdr.sector,
              rsp_flit.hdr.err,
              rsp_flit.data[255:0]
          );
        rsp_at[key].push_back(cycle);
      end
      rsp_ready <= (rnd(100) >= rsp_stall_pct);
      if (evt.mem_rd_err) rd_err_events++;
      if (evt.mem_wr_err) begin
        wr_err_events++;
        wr_err_addr = longint'(evt.mem_err_addr);
      end
      if (sys_rvalid && sys_rready) sys_r_beats++;
      if (evt.tag_uncorr) tag_uncorr_events++;
      if (sys_arvalid && sys_arready && (longint'(sys_ar.addr) >> LINE_OFF_W) == trace_line)
        $display("%0d AR id %0d addr %h len %0d", cycle, sys_ar.id, sys_ar.addr, sys_ar.len);
      if (sys_awvalid && sys_awready && (longint'(sys_aw.addr) >> LINE_OFF_W) == trace_line)
        $display("%0d AW id %0d addr %h atop %b", cycle, sys_aw.id, sys_aw.addr, sys_aw.atop);
      if (u_host.error_count != 0) fail(u_host.error_text);
      if (u_mem.error_count != 0) fail(u_mem.error_text);
      // Host-coherent lines never use the memory port
      if (mem_arvalid && mem_arready && (longint'(mem_ar.addr) >= HC_BASE))
        fail("memory-port read of a host-coherent line");
      if (mem_awvalid && mem_awready && (longint'(mem_aw.addr) >= HC_BASE))
        fail("memory-port write-back of a host-coherent line");
    end
  end

  longint trace_line = -1;
  bit     trace_key       [int];

  task automatic send(xreq_flit_t flit);
    rsp_log.delete(key_of(flit));
    rsp_at.delete(key_of(flit));
    issue_at.delete(key_of(flit));
    if (longint'(flit.hdr.line) == trace_line) begin
      trace_key[key_of(flit)] = 1'b1;
      $display("%0d send src %0d txn %0d kind %s mask %b bytes %h op %s data %h", cycle,
               flit.hdr.src, flit.hdr.txn, flit.hdr.kind.name(), flit.hdr.sector_mask,
               flit.hdr.byte_mask, flit.hdr.amo_op.name(), flit.data[127:0]);
    end
    send_q.push_back(flit);
  endtask

  task automatic wait_rsp(int key, int count, output xrsp_flit_t flit, output longint at);
    int waited;
    waited = 0;
    while (!(rsp_log.exists(
        key
    ) && rsp_log[key].size() >= count)) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT)
        fail($sformatf("no response for source %0d txn %0d", key / TXN_COUNT, key % TXN_COUNT));
    end
    flit = rsp_log[key][count-1];
    at   = rsp_at[key][count-1];
  endtask

  // Load: returns the line with the returned sectors and the worst error
  task automatic do_load(int src, longint line, logic [3:0] mask, bit hc,
                         output logic [LINE_W-1:0] data, output err_e err);
    xreq_flit_t flit;
    xrsp_flit_t rsp;
    longint     at;
    int         key;
    flit = load_flit(src, line, mask, hc);
    key  = key_of(flit);
    rsp_log.delete(key);
    rsp_at.delete(key);
    send(flit);
    data = '0;
    err  = ERR_NONE;
    for (int n = 1; n <= $countones(mask); n++) begin
      wait_rsp(key, n, rsp, at);
      if (rsp.hdr.kind != XRSP_DATA) fail("load answered with another kind");
      if (!mask[rsp.hdr.sector]) fail("load answered with a sector it did not ask for");
      data[SECTOR_W*rsp.hdr.sector+:SECTOR_W] = rsp.data;
      if (rsp.hdr.err != ERR_NONE) err = rsp.hdr.err;
    end
  endtask

  task automatic do_store(int src, longint line, int sector, logic [31:0] bytes,
                          logic [SECTOR_W-1:0] data, bit hc, output err_e err, output longint at);
    xreq_flit_t flit;
    xrsp_flit_t rsp;
    int         key;
    flit = store_flit(src, line, sector, bytes, data, hc);
    key  = key_of(flit);
    rsp_log.delete(key);
    rsp_at.delete(key);
    send(flit);
    wait_rsp(key, 1, rsp, at);
    if (rsp.hdr.kind != XRSP_ACK) fail("store answered with another kind");
    err = rsp.hdr.err;
  endtask

  task automatic do_amo(int src, longint line, int sector, int offset, amo_op_e op, bit is64,
                        logic [63:0] operand, logic [63:0] compare, bit hc, scope_e scope,
                        output logic [63:0] old, output err_e err);
    xreq_flit_t flit;
    xrsp_flit_t rsp;
    longint     at;
    int         key;
    flit = amo_flit(src, line, sector, offset, op, is64, operand, compare, hc, scope);
    key  = key_of(flit);
    rsp_log.delete(key);
    rsp_at.delete(key);
    send(flit);
    wait_rsp(key, 1, rsp, at);
    if (rsp.hdr.kind != XRSP_ATOMIC) fail("atomic answered with another kind");
    old = rsp.data[63:0];
    err = rsp.hdr.err;
  endtask

  function automatic logic [SECTOR_W-1:0] host_sector(longint line, int sector);
    logic [SECTOR_W-1:0] value;
    for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
      value[8*idx+:8] = u_host.peek(line * LINE_BYTES + sector * SECTOR_BYTES + idx);
    end
    return value;
  endfunction

  function automatic void check_line(logic [LINE_W-1:0] data, longint line, logic [3:0] mask,
                                     string what);
    for (int s = 0; s < NUM_SECTOR; s++) begin
      checks++;
      if (mask[s] && (data[SECTOR_W*s+:SECTOR_W] != host_sector(line, s)))
        fail($sformatf("%s: line %h sector %0d differs from host memory", what, line, s));
    end
  endfunction

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic quiesce();
    int waited;
    waited = 0;
    while (!(u_host.idle() && u_mem.idle() && send_q.size() == 0) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    settle(20);
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  task automatic test_hc_read();
    logic   [LINE_W-1:0] data;
    err_e                err;
    int                  reads;
    longint              line;
    line  = hc_line(1, 3);
    reads = u_host.n_read_once;
    do_load(0, line, 4'b0101, 1'b1, data, err);
    if (err != ERR_NONE) fail("hc load error");
    check_line(data, line, 4'b0101, "hc load miss");
    expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count of a miss");
    expect_eq(u_host.ar_log[u_host.ar_log.size()-1], line * LINE_BYTES, "ReadOnce address");
    do_load(1, line, 4'b0101, 1'b1, data, err);
    check_line(data, line, 4'b0101, "hc load hit");
    expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count after a hit");
    do_load(1, line, 4'b1111, 1'b1, data, err);
    check_line(data, line, 4'b1111, "hc load of the rest");
    // A line without hc stays on the memory port
    begin
      int host_reads;
      host_reads = u_host.n_read_once;
      do_load(2, dev_line(1, 3), 4'b1111, 1'b0, data, err);
      expect_eq(u_host.n_read_once, host_reads, "no ReadOnce for a device line");
      for (int idx = 0; idx < LINE_BYTES; idx++)
      expect_eq(data[8*idx+:8], u_mem.peek(dev_line(1, 3) * LINE_BYTES + idx), "device line");
    end
    // Many misses in flight at once
    begin
      int         keys [$];
      int         peak;
      xreq_flit_t flit;
      xrsp_flit_t rsp;
      longint     at;
      u_host.lat_min = 200;
      u_host.lat_max = 300;
      for (int n = 0; n < 12; n++) begin
        flit = load_flit(n % NSRC, hc_line(10 + n, n), 4'b0001, 1'b1);
        keys.push_back(key_of(flit));
        send(flit);
      end
      peak = 0;
      repeat (120) begin
        @(posedge clk);
        if (u_host.rd_q.size() > peak) peak = u_host.rd_q.size();
      end
      for (int n = 0; n < 12; n++) wait_rsp(keys[n], 1, rsp, at);
      $display("ReadOnce in flight at once: %0d", peak);
      if (peak < 8) fail("hc reads were not overlapped");
      u_host.lat_min = 10;
      u_host.lat_max = 60;
    end
  endtask

  task automatic test_wt_order();
    logic   [  LINE_W-1:0] data;
    logic   [SECTOR_W-1:0] value;
    logic   [SECTOR_W-1:0] expect_sector;
    err_e                  err;
    longint                line;
    longint                at;
    int                    ptl;
    int                    full;
    int                    reads;
    line = hc_line(2, 7);
    do_load(0, line, 4'b1111, 1'b1, data, err);
    reads = u_host.n_read_once;

    // Partial store: WriteUniquePtl, acknowledged after B, L2 copy updated
    ptl   = u_host.n_write_ptl;
    value = {8{32'hC0FF_EE00}} ^ SECTOR_W'(rnd64());
    do_store(0, line, 1, 32'h00FF_0F0F, value, 1'b1, err, at);
    if (err != ERR_NONE) fail("write-through error");
    expect_eq(u_host.n_write_ptl - ptl, 1, "WriteUniquePtl count");
    if (at <= u_host.last_b_cycle) fail("store acknowledged before its B response");
    do_load(0, line, 4'b0010, 1'b1, data, err);
    check_line(data, line, 4'b0010, "load after write-through");
    expect_eq(u_host.n_read_once, reads, "load after write-through hits");

    // Full store: WriteUniqueFull
    full = u_host.n_write_full;
    do_store(1, line, 2, '1, {8{32'h1234_5678}}, 1'b1, err, at);
    expect_eq(u_host.n_write_full - full, 1, "WriteUniqueFull count");

    // A load sent right behind a store waits for the B and sees the store
    u_host.lat_min = 150;
    u_host.lat_max = 150;
    begin
      xreq_flit_t sflit;
      xreq_flit_t lflit;
      xreq_flit_t s2flit;
      xrsp_flit_t rsp;
      longint     store_at;
      longint     load_at;
      longint     store2_at;
      int         aws;
      expect_sector = host_sector(line, 3);
      expect_sector[63:0] = 64'hDEAD_BEEF_0BAD_F00D;
      sflit = store_flit(2, line, 3, 32'h0000_00FF, {192'd0, 64'hDEAD_BEEF_0BAD_F00D}, 1'b1);
      lflit = load_flit(2, line, 4'b1000, 1'b1);
      s2flit =
          store_flit(2, line, 3, 32'h0000_FF00, {128'd0, 64'h1111_2222_3333_4444, 64'd0}, 1'b1);
      aws = u_host.aw_exec_cycle.size();
      send(sflit);
      send(lflit);
      send(s2flit);
      wait_rsp(key_of(sflit), 1, rsp, store_at);
      wait_rsp(key_of(lflit), 1, rsp, load_at);
      if (load_at <= store_at) fail("load overtook the write-through ahead of it");
      expect_eq(rsp.data[63:0], 64'hDEAD_BEEF_0BAD_F00D, "load behind a write-through");
      wait_rsp(key_of(s2flit), 1, rsp, store2_at);
      if (u_host.aw_exec_cycle.size() - aws != 2) fail("expected two write-throughs");
      if (u_host.aw_exec_cycle[aws+1] <= u_host.b_cycle_log[u_host.b_cycle_log.size()-2])
        fail("second write-through sent before the first B");
    end
    u_host.lat_min = 10;
    u_host.lat_max = 60;

    // Store to a line not in L2, then a load of it
    begin
      longint fresh;
      fresh = hc_line(3, 9);
      do_store(3, fresh, 0, 32'hF000_000F, {8{32'hA5A5_5A5A}}, 1'b1, err, at);
      do_load(3, fresh, 4'b0001, 1'b1, data, err);
      check_line(data, fresh, 4'b0001, "load after a write-through to an absent line");
    end
  endtask

  task automatic test_amo_int();
    amo_op_e              ops     [10];
    logic    [      63:0] old;
    logic    [      63:0] operand;
    logic    [      63:0] compare;
    logic    [      63:0] prior;
    logic    [      63:0] after;
    logic    [LINE_W-1:0] data;
    err_e                 err;
    longint               line;
    longint               addr;
    int                   reads;
    int                   offset;
    ops = '{
        AMO_ADD,
        AMO_SMIN,
        AMO_SMAX,
        AMO_UMIN,
        AMO_UMAX,
        AMO_AND,
        AMO_OR,
        AMO_XOR,
        AMO_EXCH,
        AMO_CAS
    };
    for (int round = 0; round < 3; round++) begin
      foreach (ops[i]) begin
        for (int wide = 0; wide < 2; wide++) begin
          for (int cas_hit = 0; cas_hit < ((ops[i] == AMO_CAS) ? 2 : 1); cas_hit++) begin
            scope_e scope;
            line   = hc_line(4 + round, i * 2 + wide);
            offset = wide ? 8 * rnd(4) : 4 * rnd(8);
            addr   = line * LINE_BYTES + 32 + offset;
            scope  = scope_e'(rnd(3));
            // Half of them find the sector valid in L2 first
            if (rnd(2) == 0) do_load(0, line, 4'b0010, 1'b1, data, err);
            prior   = u_host.peek_word(addr, wide ? 8 : 4);
            operand = rnd64();
            if (round == 1) operand = {1'b1, operand[62:0]};
            compare = cas_hit ? prior : rnd64();
            if (ops[i] == AMO_CAS && !wide) compare[63:32] = rnd64();
            do_amo(1, line, 1, offset, ops[i], wide, operand, compare, 1'b1, scope, old, err);
            if (err != ERR_NONE) fail("atomic error");
            expect_eq(old, prior, $sformatf("old value of %s/%0d", ops[i].name(), wide ? 64 : 32));
            expect_eq(u_host.last_atop, atop_of(ops[i]), $sformatf("AWATOP of %s", ops[i].name()));
            after = u_host.peek_word(addr, wide ? 8 : 4);
            expect_eq(after, sm_amo(ops[i], wide, prior, operand, compare), $sformatf(
                      "host word after %s/%0d", ops[i].name(), wide ? 64 : 32));
            // The slice dropped its copy, so the next load reads the host
            reads = u_host.n_read_once;
            do_load(2, line, 4'b0010, 1'b1, data, err);
            expect_eq(u_host.n_read_once - reads, 1, "load after an atomic reads the host");
            check_line(data, line, 4'b0010, "load after an atomic");
          end
        end
      end
    end
    // Atomics to a device line stay in L2
    begin
      int atomics;
      atomics = u_host.n_atomic;
      do_amo(0, dev_line(2, 5), 0, 0, AMO_ADD, 1'b1, 64'd5, '0, 1'b0, SCOPE_SYS, old, err);
      expect_eq(u_host.n_atomic, atomics, "device-line atomic stays in L2");
    end
  endtask

  // fp add vectors, optionally with the host changing the word between the
  // read and the compare
  typedef struct {
    amo_op_e     op;
    logic [31:0] old_value;
    logic [31:0] operand;
    logic [31:0] new_value;
  } fp_vector_t;

  fp_vector_t fp_vectors[$];
  int         fp_races;

  task automatic load_fp_vectors();
    int         fd;
    string      op_name;
    string      line_text;
    fp_vector_t vector;
    fd = $fopen("dv/tests/cases/amo_fp_vectors.txt", "r");
    if (fd == 0) fail("cannot open dv/tests/cases/amo_fp_vectors.txt");
    fp_vectors.delete();
    while (!$feof(
        fd
    )) begin
      void'($fgets(line_text, fd));
      if (line_text.len() < 8 || line_text.substr(0, 0) == "#") continue;
      if ($sscanf(
              line_text, "%s %h %h %h", op_name, vector.old_value, vector.operand, vector.new_value
          ) != 4)
        continue;
      vector.op = (op_name == "FADD32") ? AMO_FADD32 : AMO_FADD16X2;
      fp_vectors.push_back(vector);
    end
    $fclose(fd);
    if (fp_vectors.size() < 100) fail("too few fp vectors read");
  endtask

  // Vector n uses source n % NSRC and set n % SLICE_SETS
  task automatic run_fp_vector(int index, bit contend);
    fp_vector_t        vector;
    longint            addr;
    longint            line;
    int                offset;
    logic       [63:0] old;
    err_e              err;
    vector = fp_vectors[index];
    line   = hc_line(20 + index % 8, index % SLICE_SETS);
    offset = 4 * rnd(8);
    addr   = line * LINE_BYTES + 64 + offset;
    if (contend) begin
      int          races;
      logic [31:0] start;
      logic [31:0] value;
      races = 1 + rnd(3);
      start = vector.old_value ^ 32'h0101_0001;
      u_host.host_write(addr, 4, 64'(start));
      u_host.watch_addr = addr;
      u_host.watch_values.delete();
      value = start;
      for (int r = 1; r < races; r++) begin
        value = value + 32'h0001_0003;
        if (value == vector.old_value) value = value + 1;
        u_host.watch_values.push_back(value);
      end
      u_host.watch_values.push_back(vector.old_value);
      fp_races += races;
    end else begin
      u_host.host_write(addr, 4, 64'(vector.old_value));
    end
    do_amo(index % NSRC, line, 2, offset, vector.op, 1'b0, 64'(vector.operand), '0, 1'b1,
           scope_e'(rnd(3)), old, err);
    if (err != ERR_NONE) fail("fp atomic error");
    expect_eq(old, 64'(vector.old_value), $sformatf("fp old value, vector %0d", index));
    expect_eq(u_host.peek_word(addr, 4), 64'(vector.new_value), $sformatf(
              "fp sum, vector %0d", index));
  endtask

  task automatic test_amo_fp(bit contend);
    int fails_before;
    int run;
    load_fp_vectors();
    fails_before = u_host.n_compare_fail;
    fp_races = 0;
    run = 0;

    // The host model watches one address, so contended vectors run one at a time
    if (contend) begin
      foreach (fp_vectors[n]) begin
        if (n % 4 != 0) continue;
        run_fp_vector(n, 1'b1);
        run++;
      end
      u_host.watch_addr = -1;
      expect_eq(u_host.n_compare_fail - fails_before, fp_races, "failed compares");
    end else begin
      // Each source runs its own vectors in order. Sources differ in the set,
      // because NSRC divides SLICE_SETS, so no two streams share a line.
      if (SLICE_SETS % NSRC != 0) fail("fp vector streams would share lines");
      fork
        begin
          for (int src = 0; src < NSRC; src++) begin
            fork
              automatic int stream = src;
              foreach (fp_vectors[n]) if (n % NSRC == stream) run_fp_vector(n, 1'b0);
            join_none
          end
          wait fork;
        end
      join
      run = fp_vectors.size();
    end
    $display("fp vectors checked: %0d", run);
  endtask

  task automatic test_errors();
    logic   [LINE_W-1:0] data;
    logic   [LINE_W-1:0] first;
    logic   [      63:0] old;
    err_e                err;
    longint              line;
    longint              at;
    int                  reads;
    int                  events;

    // ReadOnce error: answered ERR_DATA, nothing installed
    line = hc_line(30, 11);
    u_host.err_sector[line*LINE_BYTES+64] = AXI_RESP_SLVERR;
    events = rd_err_events;
    do_load(0, line, 4'b0110, 1'b1, data, err);
    if (err != ERR_DATA) fail("ReadOnce SLVERR not reported");
    if (rd_err_events == events) fail("ReadOnce error not logged");
    u_host.err_sector.delete();
    reads = u_host.n_read_once;
    do_load(0, line, 4'b0100, 1'b1, data, err);
    if (err != ERR_NONE) fail("error sticks after the fault cleared");
    expect_eq(u_host.n_read_once - reads, 1, "failed sector was not installed");
    check_line(data, line, 4'b0100, "load after a read error");

    // DECERR too
    u_host.err_sector[line*LINE_BYTES+96] = AXI_RESP_DECERR;
    do_load(0, line, 4'b1000, 1'b1, data, err);
    if (err != ERR_DATA) fail("ReadOnce DECERR not reported");
    u_host.err_sector.delete();

    // Write-through with a B error: ERR_DATA, logged, L2 copy unchanged
    line = hc_line(31, 12);
    do_load(1, line, 4'b0001, 1'b1, first, err);
    u_host.err_sector[line*LINE_BYTES] = AXI_RESP_SLVERR;
    events = wr_err_events;
    do_store(1, line, 0, 32'h0000_000F, {8{32'hFFFF_FFFF}}, 1'b1, err, at);
    if (err != ERR_DATA) fail("write-through B error not returned on the store");
    if (wr_err_events == events) fail("write-through B error not logged");
    expect_eq(wr_err_addr, line * LINE_BYTES, "logged write error address");
    u_host.err_sector.delete();
    do_load(1, line, 4'b0001, 1'b1, data, err);
    if (err != ERR_NONE) fail("load after a failed write-through reports an error");
    expect_eq(data[63:0], first[63:0], "L2 copy after a failed write-through");
    check_line(data, line, 4'b0001, "host memory after a failed write-through");

    // Atomic errors, integer and fp
    u_host.err_sector[line*LINE_BYTES+32] = AXI_RESP_DECERR;
    do_amo(2, line, 1, 8, AMO_ADD, 1'b1, 64'd1, '0, 1'b1, SCOPE_SYS, old, err);
    if (err != ERR_DATA) fail("atomic DECERR not returned");
    do_amo(2, line, 1, 4, AMO_FADD32, 1'b0, 64'h3F80_0000, '0, 1'b1, SCOPE_SYS, old, err);
    if (err != ERR_DATA) fail("fp atomic read error not returned");
    u_host.err_sector.delete();
    do_amo(2, line, 1, 8, AMO_ADD, 1'b1, 64'd1, '0, 1'b1, SCOPE_SYS, old, err);
    if (err != ERR_NONE) fail("atomic error sticks");
  endtask

  // Tag entry of a line, read from the tag RAM model; found is 0 when no way
  // holds the line
  function automatic pbl_l2_tag_pkg::tag_entry_t tag_entry(longint line, output bit found);
    logic                       [pbl_l2_tag_pkg::ROW_W-1:0] row;
    pbl_l2_tag_pkg::tag_entry_t                             entry;
    found = 1'b0;
    row   = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[SET_W'(line)];
    for (int way = 0; way < L2_WAYS; way++) begin
      entry = row[way*pbl_l2_tag_pkg::CODE_W+:pbl_l2_tag_pkg::ENTRY_W];
      if (entry.lv && (longint'(entry.tag) == (line >> SET_W))) begin
        found = 1'b1;
        return entry;
      end
    end
    return '0;
  endfunction

  // Two bits of a line's pending host-coherent tag entry flipped in the RAM
  task automatic flip_pending_entry(int round, longint line, int first_bit, int second_bit,
                                    output int way);
    logic                       [pbl_l2_tag_pkg::ROW_W-1:0] row;
    pbl_l2_tag_pkg::tag_entry_t                             entry;
    row = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[SET_W'(line)];
    way = -1;
    for (int w = 0; w < L2_WAYS; w++) begin
      entry = row[w*pbl_l2_tag_pkg::CODE_W+:pbl_l2_tag_pkg::ENTRY_W];
      if (entry.lv && (longint'(entry.tag) == (line >> SET_W))) way = w;
    end
    if (way < 0) fail($sformatf("round %0d: no tag entry for line %h", round, line));
    entry = row[way*pbl_l2_tag_pkg::CODE_W+:pbl_l2_tag_pkg::ENTRY_W];
    if (!entry.pend || !entry.hc)
      fail($sformatf("round %0d: entry of line %h not pending and host-coherent", round, line));
    pbl_l2_ecc_tb_pkg::tag_set = int'(SET_W'(line));
    pbl_l2_ecc_tb_pkg::tag_flip_bit.delete();
    pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(way * pbl_l2_tag_pkg::CODE_W + first_bit);
    pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(way * pbl_l2_tag_pkg::CODE_W + second_bit);
    pbl_l2_ecc_tb_pkg::tag_injected = 0;
    pbl_l2_ecc_tb_pkg::tag_armed = 1'b1;
    settle(4);
    if (pbl_l2_ecc_tb_pkg::tag_injected != 1) fail("tag row not rewritten for injection");
  endtask

  function automatic void expect_not_valid(longint line, logic [3:0] mask, string what);
    pbl_l2_tag_pkg::tag_entry_t entry;
    bit                         found;
    entry = tag_entry(line, found);
    checks++;
    if (found && ((entry.valid & mask) != '0))
      fail($sformatf("%s: sectors %b of line %h installed valid", what, entry.valid, line));
    if (found && entry.pend) fail($sformatf("%s: line %h left pending", what, line));
  endfunction

  // Sends a batch of flits together and waits for every answer
  task automatic send_batch(xreq_flit_t flits[$], output xrsp_flit_t rsps[$]);
    xrsp_flit_t rsp;
    longint     at;
    int         need;
    foreach (flits[n]) send(flits[n]);
    rsps.delete();
    foreach (flits[n]) begin
      need = (flits[n].hdr.kind == XREQ_LOAD) ? $countones(flits[n].hdr.sector_mask) : 1;
      for (int k = 1; k <= need; k++) begin
        wait_rsp(key_of(flits[n]), k, rsp, at);
        rsps.push_back(rsp);
      end
    end
  endtask

  // A failed ReadOnce answers every target waiting on it with ERR_DATA and
  // installs nothing; a write-through queued behind it still completes
  task automatic test_fill_err();
    logic       [LINE_W-1:0] data;
    err_e                    err;
    xreq_flit_t              flits  [$];
    xrsp_flit_t              rsps   [$];
    longint                  line;
    longint                  at;
    int                      reads;
    int                      events;
    logic       [       1:0] codes  [2];
    codes = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};

    foreach (codes[round]) begin
      line = hc_line(50 + round, 14 + round);
      for (int s = 0; s < NUM_SECTOR; s++) u_host.err_sector[line*LINE_BYTES+32*s] = codes[round];
      u_host.lat_min = 150;
      u_host.lat_max = 150;
      reads = u_host.n_read_once;
      events = rd_err_events;

      // Loads from every source, one atomic, all waiting on one fill
      flits.delete();
      flits.push_back(load_flit(0, line, 4'b1111, 1'b1));
      flits.push_back(load_flit(1, line, 4'b0001, 1'b1));
      flits.push_back(load_flit(2, line, 4'b0100, 1'b1));
      flits.push_back(load_flit(3, line, 4'b1010, 1'b1));
      flits.push_back(amo_flit(1, line, 2, 8, AMO_ADD, 1'b1, 64'd5, '0, 1'b1, SCOPE_GPU));
      flits.push_back(load_flit(0, line, 4'b0010, 1'b1));
      send_batch(flits, rsps);
      foreach (rsps[n]) begin
        checks++;
        if (rsps[n].hdr.err != ERR_DATA)
          fail($sformatf(
               "round %0d: target of source %0d txn %0d answered err %0d",
               round,
               rsps[n].hdr.dst,
               rsps[n].hdr.txn,
               rsps[n].hdr.err
               ));
      end
      expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count of the failed fill");
      if (rd_err_events == events) fail("failed ReadOnce not logged");
      quiesce();
      expect_not_valid(line, 4'b1111, "after a failed fill");

      // With the fault still present a later load reads again and fails again
      reads = u_host.n_read_once;
      do_load(2, line, 4'b0110, 1'b1, data, err);
      if (err != ERR_DATA) fail("load after a failed fill did not fail again");
      expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count of the second failed fill");
      expect_not_valid(line, 4'b1111, "after the second failed fill");

      // Cleared, the line is fetched and then hits
      u_host.err_sector.delete();
      u_host.lat_min = 10;
      u_host.lat_max = 60;
      reads = u_host.n_read_once;
      do_load(3, line, 4'b1111, 1'b1, data, err);
      if (err != ERR_NONE) fail("load after the fault cleared reports an error");
      check_line(data, line, 4'b1111, "load after the fault cleared");
      expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count after the fault cleared");
      do_load(1, line, 4'b1111, 1'b1, data, err);
      check_line(data, line, 4'b1111, "hit after the refetch");
      expect_eq(u_host.n_read_once - reads, 1, "ReadOnce count of the hit");
    end

    // A write-through waiting behind a failed ReadOnce of its sector is
    // written and acknowledged without error when the host accepts it
    for (int s = 0; s < NUM_SECTOR; s++) begin
      logic       [SECTOR_W-1:0] value;
      logic       [        31:0] bytes;
      xreq_flit_t                store;
      line = hc_line(52 + s, 20 + s);
      value = SECTOR_W'({rnd64(), rnd64(), rnd64(), rnd64()});
      bytes = (s % 2 == 0) ? 32'hFFFF_FFFF : 32'h00FF_F00F;
      u_host.err_sector[line*LINE_BYTES+32*s] = AXI_RESP_SLVERR;
      u_host.lat_min = 150;
      u_host.lat_max = 150;
      reads = u_host.n_read_once;
      flits.delete();
      flits.push_back(load_flit(0, line, 4'(1 << s), 1'b1));
      store = store_flit(1, line, s, bytes, value, 1'b1);
      flits.push_back(store);
      foreach (flits[n]) send(flits[n]);
      while (u_host.n_read_once == reads) @(posedge clk);
      // The fault covers the ReadOnce only
      u_host.err_sector.delete();
      u_host.lat_min = 10;
      u_host.lat_max = 60;
      wait_rsp(key_of(flits[0]), 1, rsps[0], at);
      if (rsps[0].hdr.err != ERR_DATA) fail("load on the failed ReadOnce answered without error");
      wait_rsp(key_of(store), 1, rsps[0], at);
      if (rsps[0].hdr.kind != XRSP_ACK) fail("store answered with another kind");
      if (rsps[0].hdr.err != ERR_NONE)
        fail($sformatf(
             "sector %0d: write-through accepted by the host acknowledged with err %0d",
             s,
             rsps[0].hdr.err
             ));
      quiesce();
      for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
        if (bytes[idx])
          expect_eq(u_host.peek(line * LINE_BYTES + 32 * s + idx), value[8*idx+:8],
                    "host byte after the write-through");
      end
      do_load(2, line, 4'(1 << s), 1'b1, data, err);
      if (err != ERR_NONE) fail("load after the write-through reports an error");
      check_line(data, line, 4'(1 << s), "load after the write-through");
    end
  endtask

  // NO_FILL_WAIT: a SYS acquire racing a ReadOnce in flight
  task automatic test_sys_acq_race();
    logic       [  LINE_W-1:0] data;
    err_e                      err;
    xreq_flit_t                lflit;
    xreq_flit_t                tflit;
    xrsp_flit_t                rsp;
    longint                    token_at;
    longint                    load_at;
    longint                    line;
    int                        reads;
    int                        beats;
    logic       [SECTOR_W-1:0] fresh;
    for (int round = 0; round < 4; round++) begin
      line = hc_line(40 + round, 13);
      u_host.lat_min = 300 + 50 * round;
      u_host.lat_max = 300 + 50 * round;
      reads = u_host.n_read_once;
      beats = sys_r_beats;
      lflit = load_flit(0, line, 4'b0001, 1'b1);
      send(lflit);
      while (u_host.n_read_once == reads) @(posedge clk);
      // The host writes the line after the ReadOnce took its snapshot
      fresh = SECTOR_W'(rnd64()) ^ {4{64'h0F0F_F0F0_1234_8765}};
      for (int idx = 0; idx < SECTOR_BYTES; idx++)
      u_host.host_mem[line*LINE_BYTES+idx] = fresh[8*idx+:8];
      settle(5 + 20 * round);
      tflit = token_flit(1);
      send(tflit);
      wait_rsp(key_of(tflit), 1, rsp, token_at);
      if (rsp.hdr.kind != XRSP_TOKEN) fail("token answered with another kind");
      if (sys_r_beats == beats) fail("token answered before the ReadOnce in flight returned");
      u_host.lat_min = 10;
      u_host.lat_max = 60;
      do_load(1, line, 4'b0001, 1'b1, data, err);
      expect_eq(data[63:0], fresh[63:0], "load after the acquire returns the host write");
      check_line(data, line, 4'b0001, "load after the acquire");
      wait_rsp(key_of(lflit), 1, rsp, load_at);
      if ((rsp.data != fresh) && (rsp.data[63:0] == fresh[63:0])) fail("torn load");
    end
  endtask

  // An uncorrectable tag error on the entry of a line with its ReadOnce in
  // flight wipes the entry; the replays rebuild it, and it must stay
  // host-coherent so that a system acquire still drops it
  task automatic test_tag_err_hc();
    logic                       [  LINE_W-1:0] data;
    logic                       [SECTOR_W-1:0] fresh;
    pbl_l2_tag_pkg::tag_entry_t                entry;
    err_e                                      err;
    xreq_flit_t                                lflit;
    xreq_flit_t                                tflit;
    xrsp_flit_t                                rsp;
    longint                                    at;
    longint                                    line;
    int                                        reads;
    int                                        way;
    int                                        uncorr;
    bit                                        found;
    for (int round = 0; round < 3; round++) begin
      line = hc_line(60 + round, 23 + round);
      u_host.lat_min = 300;
      u_host.lat_max = 300;
      reads = u_host.n_read_once;
      lflit = load_flit(round % NSRC, line, 4'(1 << round), 1'b1);
      send(lflit);
      while (u_host.n_read_once == reads) @(posedge clk);
      settle(10);

      // Two tag bits of the pending entry flip while the fill is out
      uncorr = tag_uncorr_events;
      flip_pending_entry(round, line, 14 + round, 30 - round, way);

      // The fill replays see the error, scrub the row and rebuild the entry
      wait_rsp(key_of(lflit), 1, rsp, at);
      quiesce();
      expect_eq(tag_uncorr_events - uncorr, 1, "uncorrectable tag events");
      entry = tag_entry(line, found);
      checks++;
      if (found && !entry.hc)
        fail($sformatf("round %0d: line %h rebuilt without its hc bit", round, line));

      // The host writes the line; a system acquire must drop the L2 copy
      fresh = SECTOR_W'({rnd64(), rnd64(), rnd64(), rnd64()});
      for (int idx = 0; idx < SECTOR_BYTES; idx++)
      u_host.host_mem[line*LINE_BYTES+SECTOR_BYTES*round+idx] = fresh[8*idx+:8];
      u_host.lat_min = 10;
      u_host.lat_max = 60;
      tflit = token_flit(NSRC - 1 - round % NSRC);
      send(tflit);
      wait_rsp(key_of(tflit), 1, rsp, at);
      if (rsp.hdr.kind != XRSP_TOKEN) fail("token answered with another kind");
      do_load(round % NSRC, line, 4'(1 << round), 1'b1, data, err);
      if (err != ERR_NONE) fail("load after the acquire reports an error");
      expect_eq(data[SECTOR_W*round+:64], fresh[63:0],
                "load after the acquire returns the host write");
      check_line(data, line, 4'(1 << round), "load after the acquire");
    end
  endtask

  // ===========================================================================
  // Lost tag entry of a host-coherent line with a fill outstanding
  // ===========================================================================
  // Line A is host-coherent. Source 0 loads its sector 0 with the attribute
  // and source 1 loads sectors 0 and 1 without it, so source 1 fetches sector
  // 1 again after the first fill. While that ReadOnce is out, two tag bits of
  // A's entry flip, and a partial store and a load miss to device lines of
  // the same set follow. Partition 0 has two ways, so the store must take the
  // way that A does not own. A must come back host-coherent, so that a
  // system acquire drops it.
  task automatic test_dr22_hc();
    logic                       [               LINE_W-1:0] data;
    logic                       [             SECTOR_W-1:0] store_data;
    logic                       [             SECTOR_W-1:0] want;
    logic                       [pbl_l2_tag_pkg::ROW_W-1:0] row;
    pbl_l2_tag_pkg::tag_entry_t                             entry;
    err_e                                                   err;
    xreq_flit_t                                             flit_hc;
    xreq_flit_t                                             flit_dev;
    xreq_flit_t                                             flit_miss;
    xreq_flit_t                                             tflit;
    xrsp_flit_t                                             rsp;
    longint                                                 at;
    int                                                     reads;
    int                                                     uncorr;
    int                                                     waited;
    int                                                     way_a;
    int                                                     way_b;
    way_mask[0] = 16'h0003;
    for (int round = 0; round < 2; round++) begin
      longint line_a;
      longint line_b;
      longint line_c;
      line_a = hc_line(80 + round, 41 + 2 * round);
      line_b = dev_line(80 + round, 41 + 2 * round);
      line_c = dev_line(90 + round, 41 + 2 * round);
      u_host.lat_min = 400;
      u_host.lat_max = 400;
      reads = u_host.n_read_once;
      flit_hc = load_flit(0, line_a, 4'b0001, 1'b1);
      flit_dev = load_flit(1, line_a, 4'b0011, 1'b0);

      // The load without hc follows the fill, so that it allocates on the
      // present line and reads sector 1 alone instead of widening the fetch
      send(flit_hc);
      wait_rsp(key_of(flit_hc), 1, rsp, at);
      send(flit_dev);
      waited = 0;
      while (u_host.n_read_once < reads + 2) begin
        @(posedge clk);
        waited++;
        if (waited > WAIT_LIMIT) fail("sector 1 of the host-coherent line was not read again");
      end
      settle(10);

      // Two tag bits of A's entry flip while its ReadOnce is out
      uncorr = tag_uncorr_events;
      flip_pending_entry(round, line_a, 17 + round, 33 - round, way_a);

      // Partial store and load miss to other lines of the set
      store_data = SECTOR_W'({rnd64(), rnd64(), rnd64(), rnd64()});
      for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
        want[8*idx+:8] = ((32'h0FF0_F00F >> idx) & 1) != 0 ? store_data[8*idx+:8] :
            u_mem.peek(line_b * LINE_BYTES + 2 * SECTOR_BYTES + idx);
      end
      do_store(2, line_b, 2, 32'h0FF0_F00F, store_data, 1'b0, err, at);
      if (err != ERR_NONE) fail("store to a device line reports an error");
      expect_eq(tag_uncorr_events - uncorr, 1, "uncorrectable tag events");
      row   = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[SET_W'(line_b)];
      way_b = -1;
      for (int w = 0; w < L2_WAYS; w++) begin
        entry = row[w*pbl_l2_tag_pkg::CODE_W+:pbl_l2_tag_pkg::ENTRY_W];
        if (entry.lv && (longint'(entry.tag) == (line_b >> SET_W))) way_b = w;
      end
      checks++;
      if (way_b == way_a)
        fail($sformatf("store to line %h placed in way %0d, whose fill is pending", line_b, way_b));
      flit_miss = load_flit(3, line_c, 4'hF, 1'b0);
      send(flit_miss);
      wait_rsp(key_of(flit_dev), 2, rsp, at);
      wait_rsp(key_of(flit_miss), 4, rsp, at);
      quiesce();

      // A is rebuilt in its own way with its attribute
      row   = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[SET_W'(line_a)];
      entry = row[way_a*pbl_l2_tag_pkg::CODE_W+:pbl_l2_tag_pkg::ENTRY_W];
      checks++;
      if (!entry.lv || (longint'(entry.tag) != (line_a >> SET_W)))
        fail($sformatf("round %0d: line %h not rebuilt in way %0d", round, line_a, way_a));
      if (!entry.hc)
        fail($sformatf("round %0d: line %h rebuilt without its hc bit", round, line_a));

      // The host writes A; a system acquire must drop the L2 copy
      for (int idx = 0; idx < 2 * SECTOR_BYTES; idx++)
      u_host.host_mem[line_a*LINE_BYTES+idx] = 8'(rnd(256));
      u_host.lat_min = 10;
      u_host.lat_max = 60;
      tflit = token_flit(NSRC - 1);
      send(tflit);
      wait_rsp(key_of(tflit), 1, rsp, at);
      if (rsp.hdr.kind != XRSP_TOKEN) fail("token answered with another kind");
      do_load(0, line_a, 4'b0011, 1'b1, data, err);
      if (err != ERR_NONE) fail("load after the acquire reports an error");
      check_line(data, line_a, 4'b0011, "load after the acquire");

      // The store's bytes and the missed line, from L2 or from memory
      do_load(2, line_b, 4'b0100, 1'b0, data, err);
      if (err != ERR_NONE) fail("load of the stored line reports an error");
      checks++;
      if (data[2*SECTOR_W+:SECTOR_W] != want) fail("stored line differs from the store");
      do_load(3, line_c, 4'hF, 1'b0, data, err);
      if (err != ERR_NONE) fail("load of the missed line reports an error");
      for (int idx = 0; idx < LINE_BYTES; idx++) begin
        checks++;
        if (data[8*idx+:8] != u_mem.peek(line_c * LINE_BYTES + idx))
          fail($sformatf("missed line %h byte %0d differs from memory", line_c, idx));
      end
    end
  endtask

  // ===========================================================================
  // Random test: four sources own words, the host agent owns others
  // ===========================================================================
  localparam int RAND_LINES = 24;
  localparam int HOST_OWNER = NSRC;

  longint              rand_line        [RAND_LINES];
  bit                  rand_hc          [RAND_LINES];
  byte unsigned        model            [longint];
  longint              host_hist_at     [longint]    [$];
  logic         [63:0] host_hist_val    [longint]    [$];
  longint              acq_at           [      NSRC];
  int                  rand_ops = 0;
  bit                  rand_stop = 1'b0;

  // A host byte read after an acquire at cycle floor is the host write that
  // was last before it, or a later one
  function automatic bit host_byte_legal(longint addr, byte unsigned got, longint floor);
    longint word;
    int     low;
    bit     ok;
    word = (addr / 8) * 8;
    low  = -1;
    for (int n = 0; n < host_hist_at[word].size(); n++) begin
      if (host_hist_at[word][n] < floor) low = n;
    end
    ok = (low < 0) && (got == u_host.init_byte(addr));
    for (int n = (low < 0) ? 0 : low; n < host_hist_at[word].size(); n++) begin
      if (host_hist_val[word][n][8*(addr-word)+:8] == got) ok = 1'b1;
    end
    return ok;
  endfunction

  function automatic int owner_of(longint addr);
    return int'((addr / 8) % (NSRC + 1));
  endfunction

  function automatic byte unsigned model_byte(longint addr, bit hc);
    if (model.exists(addr)) return model[addr];
    return hc ? u_host.peek(addr) : u_mem.peek(addr);
  endfunction

  task automatic rand_source(int src);
    logic   [LINE_W-1:0] data;
    logic   [      63:0] old;
    err_e                err;
    longint              at;
    while (!rand_stop) begin
      int     pick;
      int     li;
      longint line;
      bit     hc;
      int     sector;
      li     = rnd(RAND_LINES);
      line   = rand_line[li];
      hc     = rand_hc[li];
      sector = rnd(4);
      pick   = rnd(100);
      if (pick < 45) begin
        logic   [3:0] mask;
        longint       issue;
        mask  = 4'(1 + rnd(15));
        issue = cycle;
        do_load(src, line, mask, hc, data, err);
        if (err != ERR_NONE) fail("random load error");
        for (int s = 0; s < 4; s++) begin
          if (!mask[s]) continue;
          for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
            longint addr;
            byte unsigned got;
            addr = line * LINE_BYTES + s * SECTOR_BYTES + idx;
            got  = data[8*(s*SECTOR_BYTES+idx)+:8];
            if (owner_of(addr) == src) begin
              checks++;
              if (got != model_byte(addr, hc))
                fail($sformatf(
                     "source %0d own byte %h: got %h, expected %h",
                     src,
                     addr,
                     got,
                     model_byte(
                         addr, hc
                     )
                     ));
            end else if (hc && (owner_of(addr) == HOST_OWNER) && (acq_at[src] >= 0)) begin
              checks++;
              if (!host_byte_legal(addr, got, acq_at[src]))
                fail($sformatf(
                     "source %0d read host byte %h = %h, older than its acquire", src, addr, got));
            end
          end
        end
      end else if (pick < 75) begin
        logic [        31:0] bytes;
        logic [SECTOR_W-1:0] value;
        bytes = '0;
        for (int w = 0; w < 4; w++) begin
          if (owner_of(line * LINE_BYTES + sector * 32 + w * 8) == src && rnd(3) != 0)
            bytes[w*8+:8] = 8'(rnd(256));
        end
        if (bytes == '0) continue;
        for (int w = 0; w < 8; w++) value[w*32+:32] = rnd(32'hFFFF_FFFF);
        for (int idx = 0; idx < 32; idx++) begin
          if (bytes[idx]) model[line*LINE_BYTES+sector*32+idx] = value[8*idx+:8];
        end
        do_store(src, line, sector, bytes, value, hc, err, at);
        if (err != ERR_NONE) fail("random store error");
      end else if (pick < 92) begin
        amo_op_e        op;
        bit             wide;
        int             offset;
        longint         addr;
        logic    [63:0] prior;
        logic    [63:0] operand;
        logic    [63:0] compare;
        logic    [63:0] result;
        int             word;
        word = -1;
        for (int w = 0; w < 4; w++) begin
          if (owner_of(line * LINE_BYTES + sector * 32 + w * 8) == src) word = w;
        end
        if (word < 0) continue;
        op     = amo_op_e'(rnd(10));
        wide   = rnd(2);
        offset = word * 8 + (wide ? 0 : 4 * rnd(2));
        addr   = line * LINE_BYTES + sector * 32 + offset;
        prior  = '0;
        for (int idx = 0; idx < (wide ? 8 : 4); idx++) prior[8*idx+:8] = model_byte(addr + idx, hc);
        operand = rnd64();
        compare = rnd(2) ? prior : rnd64();
        result  = sm_amo(op, wide, prior, operand, compare);
        for (int idx = 0; idx < (wide ? 8 : 4); idx++) model[addr+idx] = result[8*idx+:8];
        do_amo(src, line, sector, offset, op, wide, operand, compare, hc, scope_e'(rnd(3)), old,
               err);
        if (err != ERR_NONE) fail("random atomic error");
        checks++;
        if (old != prior)
          fail($sformatf(
               "source %0d atomic %s at %h: old %h, expected %h", src, op.name(), addr, old, prior
               ));
      end else begin
        xreq_flit_t tflit;
        xrsp_flit_t rsp;
        longint     sent;
        tflit = token_flit(src);
        sent  = cycle;
        send(tflit);
        wait_rsp(key_of(tflit), 1, rsp, at);
        acq_at[src] = sent;
        if (trace_line >= 0)
          $display("%0d token of source %0d sent at %0d answered", at, src, sent);
      end
      rand_ops++;
    end
  endtask

  task automatic host_agent();
    while (!rand_stop) begin
      int            li;
      longint        word;
      logic   [63:0] value;
      settle(1 + rnd(40));
      li = rnd(RAND_LINES);
      if (!rand_hc[li]) continue;
      word = rand_line[li] * LINE_BYTES + 8 * rnd(16);
      if (owner_of(word) != HOST_OWNER) continue;
      value = rnd64();
      u_host.host_write(word, 8, value);
      if ((word >> LINE_OFF_W) == trace_line)
        $display("%0d host writes %h = %h", cycle, word, value);
      host_hist_at[word].push_back(cycle);
      host_hist_val[word].push_back(value);
    end
  endtask

  task automatic test_rand(int ops);
    for (int li = 0; li < RAND_LINES; li++) begin
      rand_hc[li] = (li % 3 != 2);
      // Half of the lines share one set, so that ways are replaced
      rand_line[li] = rand_hc[li] ? hc_line(50 + li, (li < 12) ? 21 : rnd(SLICE_SETS)) :
          dev_line(50 + li, (li < 12) ? 21 : rnd(SLICE_SETS));
    end
    way_mask[0] = 16'h00FF;
    for (int src = 0; src < NSRC; src++) acq_at[src] = -1;
    // Every task call is inlined in the C++ model, so the sources share one call
    fork
      begin
        for (int src = 0; src < NSRC; src++) begin
          fork
            automatic int source = src;
            rand_source(source);
          join_none
        end
        wait fork;
      end
      host_agent();
      begin
        while (rand_ops < ops) @(posedge clk);
        rand_stop = 1'b1;
      end
    join
    quiesce();
    // Every store and atomic of the sources reached host memory
    foreach (model[addr]) begin
      bit hc;
      hc = (addr >= HC_BASE);
      if (hc) begin
        checks++;
        if (u_host.peek(addr) != model[addr])
          fail($sformatf(
               "host byte %h holds %h, last written %h", addr, u_host.peek(addr), model[addr]));
      end
    end
    $display("random operations: %0d, host writes: %0d words", rand_ops, host_hist_at.num());
  endtask

  // ===========================================================================
  // Shared R channel: the slice takes every host R beat at once
  // ===========================================================================
  int dr23_r_waits = 0;
  int dr23_r_pressed = 0;
  int dr23_r_held = 0;

  // Host R beats offered while memory fills hold the fill path, and while the
  // slice's responses are held
  always @(posedge clk) begin
    if (rst_n) begin
      if (sys_rvalid && !sys_rready) dr23_r_waits++;
      if (sys_rvalid && ((u_slice.u_back.fill_space != '1) || (mem_rvalid && mem_rready)))
        dr23_r_pressed++;
      if (sys_rvalid && rsp_valid && !rsp_ready) dr23_r_held++;
    end
  end

  // Memory fills saturate the fill path and the responses are held, while
  // ReadOnce data and the data of AtomicLoad, AtomicSwap and AtomicCompare
  // return from the host
  task automatic test_dr23_r_ready();
    amo_op_e                 ops   [3];
    xreq_flit_t              flits [$];
    logic       [      63:0] prior [$];
    longint                  addrs [$];
    xrsp_flit_t              rsp;
    logic       [LINE_W-1:0] data;
    longint                  at;
    int                      beats;
    ops = '{AMO_ADD, AMO_EXCH, AMO_CAS};
    u_mem.read_lat_min = 20;
    u_mem.read_lat_max = 40;
    u_mem.valid_pct = 100;
    u_mem.ready_pct = 100;
    u_host.lat_min = 40;
    u_host.lat_max = 200;
    u_host.valid_pct = 100;
    u_host.ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      flits.delete();
      prior.delete();
      addrs.delete();
      rsp_stall_pct = 100;
      beats = sys_r_beats;
      for (int n = 0; n < 48; n++) begin
        xreq_flit_t flit;
        int         set;
        set = (round * 48 + n) % SLICE_SETS;
        case (n % 4)
          0, 1: flit = load_flit(n % NSRC, dev_line(100 + round, set), 4'b1111, 1'b0);
          2: flit = load_flit(n % NSRC, hc_line(100 + round, set), 4'(1 + rnd(15)), 1'b1);
          default: begin
            amo_op_e        op;
            bit             wide;
            int             offset;
            longint         line;
            logic    [63:0] operand;
            logic    [63:0] compare;
            op     = ops[(n/4)%3];
            wide   = rnd(2);
            offset = wide ? 8 * rnd(4) : 4 * rnd(8);
            line   = hc_line(110 + round, set);
            prior.push_back(u_host.peek_word(line * LINE_BYTES + 32 + offset, wide ? 8 : 4));
            addrs.push_back(line * LINE_BYTES + 32 + offset);
            operand = rnd64();
            compare = rnd(2) ? prior[$] : rnd64();
            flit = amo_flit(n % NSRC, line, 1, offset, op, wide, operand, compare, 1'b1, SCOPE_GPU);
          end
        endcase
        flits.push_back(flit);
        send(flit);
      end

      // Responses stay held while the host answers, for at most 3000 cycles
      begin
        int waited;
        waited = 0;
        settle(500);
        while (!u_host.idle() && waited < 3000) begin
          @(posedge clk);
          waited++;
        end
        settle(50);
      end
      if (sys_r_beats == beats) fail("no host R beat while the responses were held");
      rsp_stall_pct = 0;

      // Every request is answered with the right data
      foreach (flits[k]) begin
        int key;
        key = key_of(flits[k]);
        if (flits[k].hdr.kind == XREQ_LOAD) begin
          data = '0;
          for (int m = 1; m <= $countones(flits[k].hdr.sector_mask); m++) begin
            wait_rsp(key, m, rsp, at);
            if (rsp.hdr.err != ERR_NONE) fail("load answered with an error");
            data[SECTOR_W*rsp.hdr.sector+:SECTOR_W] = rsp.data;
          end
          if (flits[k].hdr.hc) begin
            check_line(data, longint'(flits[k].hdr.line), flits[k].hdr.sector_mask,
                       "ReadOnce load");
          end else begin
            for (int idx = 0; idx < LINE_BYTES; idx++)
            expect_eq(data[8*idx+:8], u_mem.peek(longint'(flits[k].hdr.line) * LINE_BYTES + idx),
                      "device line");
          end
        end else begin
          logic [63:0] old;
          logic [63:0] mask;
          logic [63:0] want;
          int          index;
          index = 0;
          for (int j = 0; j < k; j++) if (flits[j].hdr.kind == XREQ_ATOMIC) index++;
          wait_rsp(key, 1, rsp, at);
          if (rsp.hdr.kind != XRSP_ATOMIC) fail("atomic answered with another kind");
          if (rsp.hdr.err != ERR_NONE) fail("atomic answered with an error");
          mask = flits[k].hdr.amo_64 ? '1 : 64'hFFFF_FFFF;
          old  = rsp.data[63:0];
          expect_eq(old, prior[index], $sformatf("old value of %s", flits[k].hdr.amo_op.name()));
          want = sm_amo(
              flits[k].hdr.amo_op,
              flits[k].hdr.amo_64,
              prior[index],
              flits[k].data[63:0],
              flits[k].data[127:64]
          );
          expect_eq(u_host.peek_word(addrs[index], flits[k].hdr.amo_64 ? 8 : 4), want & mask,
                    $sformatf("host word after %s", flits[k].hdr.amo_op.name()));
        end
      end
      quiesce();
    end
    $display(
        "host R beats: %0d offered while the fill path was full or busy, %0d while responses were held",
        dr23_r_pressed, dr23_r_held);
    $display("cycles with host R valid and not ready: %0d", dr23_r_waits);
    if (dr23_r_pressed < 20) fail("too few R beats met a full or busy fill path");
    if (dr23_r_held < 20) fail("too few R beats met held responses");
    if (dr23_r_waits != 0)
      fail($sformatf("the slice held the shared R channel in %0d cycles", dr23_r_waits));
  endtask

  // ===========================================================================
  // Widened fetch and system acquire
  // ===========================================================================
  // Replay bounds of the MSHR section of the slice specification. L is the
  // host latency from AR handshake to first R beat.
  localparam int FILL_BOUND = 32;  // answer after the last R beat of its MSHR
  localparam int JOIN_BOUND = 64;  // answer after L from a load's arrival
  // Wait for the widening ReadOnce before the host rewrites the line
  localparam int WIDEN_WAIT = 64;

  // ReadOnce handshakes of each host-coherent line, through the local ID
  longint sys_id_line[int];
  longint sys_ar_line[longint][$];
  longint sys_r_first[longint][$];
  longint sys_r_last [longint][$];

  always @(posedge clk) begin
    if (rst_n && sys_arvalid && sys_arready) begin
      longint line;
      line = longint'(sys_ar.addr >> LINE_OFF_W);
      sys_id_line[int'(sys_ar.id)] = line;
      sys_ar_line[line].push_back(cycle);
    end
    if (rst_n && sys_rvalid && sys_rready && sys_id_line.exists(int'(sys_r.id))) begin
      longint line;
      line = sys_id_line[int'(sys_r.id)];
      if (sys_r_first[line].size() < sys_ar_line[line].size()) sys_r_first[line].push_back(cycle);
      if (sys_r.last) sys_r_last[line].push_back(cycle);
    end
  end

  // Host latency L of the first ReadOnce of a line
  function automatic longint latency_of(longint line);
    if (!sys_r_first.exists(line) || sys_r_first[line].size() == 0)
      fail($sformatf("line %h has no ReadOnce with data", line));
    return sys_r_first[line][0] - sys_ar_line[line][0];
  endfunction

  function automatic int reads_after(longint line, longint since);
    int count;
    count = 0;
    if (sys_ar_line.exists(line))
      foreach (sys_ar_line[line][idx]) if (sys_ar_line[line][idx] > since) count++;
    return count;
  endfunction

  // Waits for the one data flit of a one-sector load until a deadline, so
  // that a late answer fails as a latency fault and not as a hang
  task automatic wait_rsp_by(int key, longint deadline, string what, output xrsp_flit_t flit,
                             output longint at);
    while (!(rsp_log.exists(
        key
    ) && rsp_log[key].size() >= 1)) begin
      if (cycle > deadline)
        fail($sformatf(
             "%s not answered by cycle %0d (arrived at %0d)",
             what,
             deadline,
             issue_at.exists(
                 key
             ) ? issue_at[key] : -1
             ));
      @(posedge clk);
    end
    flit = rsp_log[key][0];
    at   = rsp_at[key][0];
    checks++;
    if (flit.hdr.kind != XRSP_DATA) fail($sformatf("%s answered with another kind", what));
    if (flit.hdr.err != ERR_NONE) fail($sformatf("%s answered with err %0d", what, flit.hdr.err));
  endtask

  task automatic wait_issued(int key);
    while (!issue_at.exists(key)) @(posedge clk);
  endtask

  task automatic exact_host(int latency);
    u_host.lat_min   = latency;
    u_host.lat_max   = latency;
    u_host.ready_pct = 100;
    u_host.valid_pct = 100;
  endtask

  // Loads of two sectors join one fetch before a TOKEN_SYS_ACQ and two more
  // after it, while the host rewrites the line in between
  task automatic test_widen_acq();
    localparam int LATENCY = 300;
    exact_host(LATENCY);
    for (int round = 0; round < 4; round++) begin
      longint                    line;
      int                        first;
      int                        second;
      int                        later;
      int                        reads;
      logic       [SECTOR_W-1:0] old_first;
      logic       [SECTOR_W-1:0] old_second;
      logic       [SECTOR_W-1:0] fresh       [NUM_SECTOR];
      xreq_flit_t                early       [         2];
      xreq_flit_t                late        [         2];
      xreq_flit_t                tflit;
      xrsp_flit_t                rsp;
      longint                    at;
      longint                    token_issue;
      longint                    start;
      longint                    fetch;
      line       = hc_line(60 + round, 30 + round);
      first      = round % 4;
      second     = (round + 1) % 4;
      later      = (round + 2) % 4;
      old_first  = host_sector(line, first);
      old_second = host_sector(line, second);
      reads      = u_host.n_read_once;

      // Two loads before the token, the second widening the first's fetch
      early[0]   = load_flit(0, line, 4'b0001 << first, 1'b1);
      send(early[0]);
      settle(15 + 10 * round);
      early[1] = load_flit(1, line, 4'b0001 << second, 1'b1);
      send(early[1]);
      wait_issued(key_of(early[1]));
      start = issue_at[key_of(early[1])];
      while (u_host.n_read_once < reads + 2) begin
        if (cycle > start + WIDEN_WAIT)
          fail("no second ReadOnce for the load that joined the fetch");
        @(posedge clk);
      end

      // The host rewrites the line, then the token and two more loads
      for (int sector = 0; sector < NUM_SECTOR; sector++) begin
        fresh[sector] = SECTOR_W'({rnd64(), rnd64(), rnd64(), rnd64()});
        for (int idx = 0; idx < SECTOR_BYTES; idx++)
        u_host.host_mem[line*LINE_BYTES+SECTOR_BYTES*sector+idx] = fresh[sector][8*idx+:8];
      end
      tflit = token_flit(2);
      send(tflit);
      wait_issued(key_of(tflit));
      token_issue = issue_at[key_of(tflit)];
      settle(4 + round);
      late[0] = load_flit(3, line, 4'b0001 << first, 1'b1);
      late[1] = load_flit(0, line, 4'b0001 << later, 1'b1);
      send(late[0]);
      send(late[1]);

      // Early loads from the marked fill, within one fetch
      while (!sys_r_first.exists(line) || sys_r_first[line].size() == 0) @(posedge clk);
      fetch = latency_of(line) + JOIN_BOUND;
      wait_rsp_by(key_of(early[0]), start + fetch, "first load before the token", rsp, at);
      if (rsp.data != old_first) fail("first load before the token: data differs from its fetch");
      wait_rsp_by(key_of(early[1]), start + fetch, "second load before the token", rsp, at);
      if (rsp.data != old_second) fail("second load before the token: data differs from its fetch");
      if (at > sys_r_last[line][1] + FILL_BOUND)
        fail($sformatf(
             "second load before the token answered %0d cycles after the last R beat of its fetch",
             at - sys_r_last[line][1]
             ));

      // Late loads from a read issued after the token, within two fetches
      foreach (late[idx]) begin
        int sector;
        sector = (idx == 0) ? first : later;
        wait_issued(key_of(late[idx]));
        wait_rsp_by(key_of(late[idx]), start + 2 * fetch, $sformatf("load %0d after the token", idx
                    ), rsp, at);
        if (rsp.data != fresh[sector])
          fail($sformatf("load of sector %0d after the token did not see the host write", sector));
      end
      if (reads_after(line, token_issue) == 0) fail("no ReadOnce of the line after the token");
      wait_rsp(key_of(tflit), 1, rsp, at);
      if (rsp.hdr.kind != XRSP_TOKEN) fail("token answered with another kind");
      $display(
          "round %0d: L %0d, %0d ReadOnces, %0d after the token, token answered after %0d cycles",
          round, latency_of(line), u_host.n_read_once - reads, reads_after(line, token_issue),
          at - token_issue);
      quiesce();
    end
  endtask

  // DR-26: one source sends a TOKEN_SYS_ACQ every few tens of cycles while
  // others load sectors of one missing host-coherent line
  bit token_loop_on;
  int token_keys    [$];

  task automatic token_loop();
    while (token_loop_on) begin
      xreq_flit_t flit;
      flit = token_flit(0);
      token_keys.push_back(key_of(flit));
      send(flit);
      settle(20 + rnd(25));
    end
  endtask

  task automatic test_acq_loop();
    localparam int LATENCY = 300;
    longint worst;
    exact_host(LATENCY);
    worst = 0;
    for (int round = 0; round < 3; round++) begin
      longint     line;
      xreq_flit_t flits [$];
      xrsp_flit_t rsp;
      longint     at;
      longint     fetch;
      line = hc_line(70 + round, 40 + round);
      token_keys.delete();
      token_loop_on = 1'b1;
      fork
        token_loop();
      join_none
      settle(10);

      // Loads spread over two fetch times
      for (int idx = 0; idx < 8; idx++) begin
        xreq_flit_t flit;
        flit = load_flit(1 + idx % 3, line, 4'b0001 << ((idx + round) % 4), 1'b1);
        flits.push_back(flit);
        send(flit);
        settle(30 + rnd(60));
      end

      // Every load within two fetches of its arrival, with the host's data
      wait_issued(key_of(flits[0]));
      while (!sys_r_first.exists(
          line
      ) || sys_r_first[line].size() == 0) begin
        if (cycle > issue_at[key_of(flits[0])] + LATENCY + JOIN_BOUND)
          fail("no ReadOnce data within one fetch of the first load");
        @(posedge clk);
      end
      fetch = latency_of(line) + JOIN_BOUND;
      foreach (flits[idx]) begin
        longint deadline;
        wait_issued(key_of(flits[idx]));
        deadline = issue_at[key_of(flits[idx])] + 2 * fetch;
        wait_rsp_by(key_of(flits[idx]), deadline, $sformatf("load %0d of round %0d", idx, round),
                    rsp, at);
        if (rsp.data != host_sector(line, rsp.hdr.sector))
          fail($sformatf("load %0d of round %0d: data differs from host memory", idx, round));
        if (at - issue_at[key_of(flits[idx])] > worst) worst = at - issue_at[key_of(flits[idx])];
      end
      token_loop_on = 1'b0;
      settle(50);
      foreach (token_keys[idx]) begin
        wait_rsp(token_keys[idx], 1, rsp, at);
        if (rsp.hdr.kind != XRSP_TOKEN) fail("token answered with another kind");
      end
      $display("round %0d: L %0d, %0d ReadOnces, %0d tokens answered", round, latency_of(line),
               sys_ar_line[line].size(), token_keys.size());
      quiesce();
    end
    $display("worst load answer: %0d cycles after arrival at %0d cycles of host latency", worst,
             LATENCY);
  endtask

  // ===========================================================================
  // Maintenance walk held by a host-coherent fill
  // ===========================================================================
  // Loads of several sector masks, write-through stores and TOKEN_SYS_ACQ of
  // every source meet on one missing host-coherent line while a maintenance
  // command selects it. Another token arrives while the walk waits.
  localparam int MAINT_BOUND = 5000;

  typedef struct {
    int                key;
    int                src;
    longint            line;
    logic [3:0]        mask;
    longint            floor;
    logic [LINE_W-1:0] own;
  } walk_load_t;

  walk_load_t walk_loads     [$];
  int         walk_others    [$];
  longint     walk_set = -1;
  int         walk_waits = 0;

  // Walk passes held at the set of the line
  always @(posedge clk) begin
    if (rst_n && u_slice.u_tag.u_back.t4_valid_r && u_slice.u_tag.u_back.t4_act_r.walk_wait &&
        (u_slice.u_tag.u_back.t4_act_r.wait_ways != '0) &&
        (longint'(u_slice.u_tag.u_back.t4_op_r.hdr.line[SET_W-1:0]) == walk_set))
      walk_waits++;
  end

  // Own bytes must follow the source's stores, and host bytes must be no
  // older than the last host write made before the source's last acquire
  function automatic void check_walk_load(walk_load_t load, logic [LINE_W-1:0] data);
    for (int s = 0; s < NUM_SECTOR; s++) begin
      if (!load.mask[s]) continue;
      for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
        longint       addr;
        byte unsigned got;
        addr = load.line * LINE_BYTES + s * SECTOR_BYTES + idx;
        got  = data[8*(s*SECTOR_BYTES+idx)+:8];
        if (owner_of(addr) == load.src) begin
          checks++;
          if (got != load.own[8*(s*SECTOR_BYTES+idx)+:8])
            fail($sformatf(
                 "source %0d own byte %h: got %h, expected %h",
                 load.src,
                 addr,
                 got,
                 load.own[8*(s*SECTOR_BYTES+idx)+:8]
                 ));
        end else if (owner_of(addr) == HOST_OWNER) begin
          checks++;
          if (!host_byte_legal(addr, got, load.floor))
            fail($sformatf(
                 "source %0d read host byte %h = %h, older than its acquire", load.src, addr, got));
        end
      end
    end
  endfunction

  // Every load, store and token of a walk round answered, then the command ended
  task automatic walk_round_answered(int round, longint deadline);
    xrsp_flit_t rsp;
    foreach (walk_loads[n]) begin
      logic [LINE_W-1:0] data;
      for (int k = 1; k <= $countones(walk_loads[n].mask); k++) begin
        while (!(rsp_log.exists(
            walk_loads[n].key
        ) && rsp_log[walk_loads[n].key].size() >= k)) begin
          if (cycle > deadline)
            fail($sformatf(
                 "round %0d: load of source %0d mask %b not answered",
                 round,
                 walk_loads[n].src,
                 walk_loads[n].mask
                 ));
          @(posedge clk);
        end
        rsp = rsp_log[walk_loads[n].key][k-1];
        if (rsp.hdr.kind != XRSP_DATA) fail("load answered with another kind");
        if (rsp.hdr.err != ERR_NONE) fail("load answered with an error");
        if (!walk_loads[n].mask[rsp.hdr.sector])
          fail("load answered with a sector it did not ask for");
        data[SECTOR_W*rsp.hdr.sector+:SECTOR_W] = rsp.data;
      end
      check_walk_load(walk_loads[n], data);
    end
    foreach (walk_others[n]) begin
      while (!(rsp_log.exists(
          walk_others[n]
      ) && rsp_log[walk_others[n]].size() >= 1)) begin
        if (cycle > deadline)
          fail($sformatf(
               "round %0d: store or token of source %0d txn %0d not answered",
               round,
               walk_others[n] / TXN_COUNT,
               walk_others[n] % TXN_COUNT
               ));
        @(posedge clk);
      end
      rsp = rsp_log[walk_others[n]][0];
      checks++;
      if (rsp.hdr.err != ERR_NONE) fail("store or token answered with an error");
    end
    while (maint_busy) begin
      if (cycle > deadline) fail($sformatf("round %0d: maintenance command still busy", round));
      @(posedge clk);
    end
  endtask

  task automatic walk_load(int src, longint line, logic [3:0] mask);
    xreq_flit_t flit;
    walk_load_t load;
    flit       = load_flit(src, line, mask, 1'b1);
    load.key   = key_of(flit);
    load.src   = src;
    load.line  = line;
    load.mask  = mask;
    load.floor = acq_at[src];
    load.own   = '0;
    for (int idx = 0; idx < LINE_BYTES; idx++)
      load.own[8*idx+:8] = model_byte(line * LINE_BYTES + idx, 1'b1);
    walk_loads.push_back(load);
    send(flit);
  endtask

  // One byte of a word that the source owns
  task automatic walk_store(int src, longint line);
    xreq_flit_t                flit;
    logic       [SECTOR_W-1:0] value;
    longint                    addr;
    int                        offset;
    do begin
      offset = rnd(LINE_BYTES);
      addr   = line * LINE_BYTES + offset;
    end while (owner_of(
        addr
    ) != src);
    value = SECTOR_W'({rnd64(), rnd64(), rnd64(), rnd64()});
    model[addr] = value[8*(offset%SECTOR_BYTES)+:8];
    flit = store_flit(src, line, offset / SECTOR_BYTES, 32'(1) << (offset % SECTOR_BYTES), value,
                      1'b1);
    walk_others.push_back(key_of(flit));
    send(flit);
  endtask

  task automatic walk_host_writes(longint line);
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      longint        addr;
      logic   [63:0] value;
      addr = line * LINE_BYTES + 8 * word;
      if (owner_of(addr) != HOST_OWNER) continue;
      value = rnd64();
      u_host.host_write(addr, 8, value);
      host_hist_at[addr].push_back(cycle);
      host_hist_val[addr].push_back(value);
    end
  endtask

  task automatic test_maint_wait_acq();
    logic [3:0] masks[4];
    masks = '{4'h5, 4'hA, 4'h9, 4'hF};
    u_host.lat_min = 10;
    u_host.lat_max = 50;
    for (int src = 0; src < NSRC; src++) acq_at[src] = -1;
    for (int round = 0; round < 8; round++) begin
      longint     line;
      longint     other;
      longint     start;
      longint     deadline;
      longint     sent;
      bit         early_tokens;
      maint_cmd_t cmd;
      xreq_flit_t tflit;
      xrsp_flit_t rsp;
      longint     at;
      line = hc_line(90 + round, 44 + round);
      other = hc_line(110 + round, 44 + round);
      walk_set = longint'(line[SET_W-1:0]);
      walk_waits = 0;
      walk_loads.delete();
      walk_others.delete();
      // Without early tokens the token sent during the wait starts the
      // system acquire walk at the held set
      early_tokens = (round < 4);
      cmd = '0;
      cmd.act = maint_act_e'(round / 2 % 2);
      if (round % 2 == 0) begin
        cmd.sel  = MSEL_PART;
        cmd.part = '0;
      end else begin
        cmd.sel     = MSEL_RANGE;
        cmd.line_lo = LINE_ADDR_W'(line - rnd(4));
        cmd.line_hi = LINE_ADDR_W'(line + rnd(4));
      end
      start = cycle;

      // A second line of the set, outside a range command, stays pending
      // behind its write-throughs after the walk passes the set
      walk_load(1, other, 4'hF);
      for (int n = 0; n < 12; n++) walk_store(2, other);

      // Three requests of each source, with any token last
      for (int src = 0; src < NSRC; src++) begin
        walk_load(src, line, masks[(src+round)%4]);
        if ((src + round) % 2 == 0) walk_store(src, line);
        else walk_load(src, line, masks[(src+round+1)%4]);
        if (early_tokens && (src % 2 == 1)) begin
          tflit = token_flit(src);
          walk_others.push_back(key_of(tflit));
          send(tflit);
        end else begin
          walk_store(src, line);
        end
      end

      // Command 0 to 15 cycles after the first ReadOnce of the line
      while (!sys_ar_line.exists(
          line
      ) || sys_ar_line[line].size() == 0) begin
        if (cycle > start + MAINT_BOUND) fail("no ReadOnce of the line");
        @(posedge clk);
      end
      settle(rnd(16));
      maint_cmd   <= cmd;
      maint_start <= 1'b1;
      @(posedge clk);
      maint_start <= 1'b0;
      @(posedge clk);

      // The host rewrites its words of both lines and source 0 acquires
      // while the walk waits, so its next loads must see the host writes
      while (walk_waits == 0 && maint_busy) begin
        if (cycle > start + MAINT_BOUND) fail("maintenance walk never reached the line");
        @(posedge clk);
      end
      if (walk_waits == 0) fail("maintenance walk passed the line without waiting on it");
      walk_host_writes(line);
      walk_host_writes(other);
      @(posedge clk);
      tflit = token_flit(0);
      sent  = cycle;
      send(tflit);
      deadline = start + MAINT_BOUND;
      while (!(rsp_log.exists(
          key_of(tflit)
      ) && rsp_log[key_of(
          tflit
      )].size() >= 1)) begin
        if (cycle > deadline) fail("token sent during the walk wait not answered");
        @(posedge clk);
      end
      if (rsp_log[key_of(tflit)][0].hdr.kind != XRSP_TOKEN)
        fail("token answered with another kind");
      acq_at[0] = sent;
      walk_load(0, line, 4'hF);
      walk_load(0, other, 4'hF);

      // Every request answered and the command ended within the bound
      walk_round_answered(round, deadline);
      $display("round %0d: %s %s, early tokens %0d, %0d waits on the set, done after %0d cycles",
               round, cmd.sel.name(), cmd.act.name(), early_tokens, walk_waits, cycle - start);
      quiesce();

      // Host memory holds every stored byte
      foreach (model[addr]) begin
        checks++;
        if (u_host.peek(addr) != model[addr])
          fail($sformatf(
               "host byte %h holds %h, last written %h", addr, u_host.peek(addr), model[addr]));
      end
    end
  endtask

  // ===========================================================================
  // Maintenance walk held by a lost tag entry beside system acquires
  // ===========================================================================
  // A host-coherent line has its first ReadOnce out for 300 cycles, with load
  // and write-through targets of every source. Two bits of its pending entry
  // flip, so the entry is lost while the MSHR still owns the way, and then a
  // maintenance command starts. The lost way holds the walk whatever the
  // selection, so a range that leaves the line out is held as well.
  // TOKEN_SYS_ACQ arrive before the command and while the walk is held, and
  // the host rewrites its words of the line during the hold.
  //
  // Bound: the first ReadOnce, then at most two round trips of 50 cycles of
  // host latency plus 100 cycles of slice queues per request, and three
  // passes of the walker over the sets (the command's walk, the walk running
  // when it starts and the walk of the tokens queued during it) at 32 cycles
  // a set.
  localparam int TAG_WAIT_FIRST = 300;

  task automatic test_tag_err_wait_acq();
    logic [3:0] masks[4];
    masks = '{4'h5, 4'hA, 4'h9, 4'hF};
    for (int src = 0; src < NSRC; src++) acq_at[src] = -1;
    for (int round = 0; round < 12; round++) begin
      longint     line;
      longint     start;
      longint     deadline;
      longint     sent;
      int         requests;
      int         way;
      int         uncorr;
      bit         early_tokens;
      bit         selected;
      maint_cmd_t cmd;
      xreq_flit_t tflit;
      xrsp_flit_t rsp;
      line = hc_line(140 + round, 48 + round);
      walk_set = longint'(line[SET_W-1:0]);
      walk_waits = 0;
      walk_loads.delete();
      walk_others.delete();
      early_tokens = (round / 2 % 2 == 1);
      start = cycle;

      // The first load's ReadOnce stays out, the others join its MSHR
      u_host.lat_min = TAG_WAIT_FIRST;
      u_host.lat_max = TAG_WAIT_FIRST;
      walk_load(0, line, masks[round%4]);
      while (!sys_ar_line.exists(
          line
      ) || sys_ar_line[line].size() == 0) begin
        if (cycle > start + WAIT_LIMIT) fail("no ReadOnce of the line");
        @(posedge clk);
      end
      u_host.lat_min = 10;
      u_host.lat_max = 50;
      for (int src = 0; src < NSRC; src++) begin
        walk_load(src, line, masks[(src+round+1)%4]);
        if ((src + round) % 2 == 0) walk_store(src, line);
        else walk_load(src, line, masks[(src+round+2)%4]);
        if (!early_tokens || (src % 2 == 0)) walk_store(src, line);
      end

      // Two bits of the pending entry flip. The injection forces the tag
      // write port for a cycle, so it waits until every request has left
      // its queue and the slice writes no tag row.
      while (send_q.size() != 0 || credit != PARTQ_DEPTH) begin
        if (cycle > start + WAIT_LIMIT) fail("requests of the line not taken");
        @(posedge clk);
      end
      settle(8);
      uncorr = tag_uncorr_events;
      flip_pending_entry(round, line, 12 + round, 31 - round, way);

      // Selections of the software commands and of the commit steps, each
      // choosing the line or leaving it out
      cmd = '0;
      cmd.act = maint_act_e'(round / 6);
      case (round % 6)
        0: begin
          cmd.sel  = MSEL_PART;
          cmd.part = '0;
          selected = 1'b1;
        end
        1: begin
          cmd.sel     = MSEL_RANGE;
          cmd.line_lo = LINE_ADDR_W'(line - rnd(4));
          cmd.line_hi = LINE_ADDR_W'(line + rnd(4));
          selected    = 1'b1;
        end
        2: begin
          cmd.sel     = MSEL_RANGE;
          cmd.line_lo = LINE_ADDR_W'(line + 1);
          cmd.line_hi = LINE_ADDR_W'(line + 1 + rnd(4));
          selected    = 1'b0;
        end
        3: begin
          cmd.sel  = MSEL_HC;
          selected = 1'b1;
        end
        4: begin
          cmd.sel       = MSEL_WAYS;
          cmd.ways      = L2_WAYS'(rnd(1 << L2_WAYS));
          selected      = rnd(2) != 0;
          cmd.ways[way] = selected;
        end
        default: begin
          int bucket;
          selected = rnd(2) != 0;
          bucket   = int'(bucket_of(LINE_ADDR_W'(line)));
          if (!selected) bucket = (bucket + 1 + rnd(NUM_BUCKET - 1)) % NUM_BUCKET;
          cmd.sel = MSEL_BUCKET;
          cmd.buckets[bucket] = 1'b1;
        end
      endcase

      // Tokens of sources 1 and 3 in half of the rounds, then the command,
      // and then the walk must be held at the set
      if (early_tokens) begin
        for (int src = 1; src < NSRC; src += 2) begin
          tflit = token_flit(src);
          walk_others.push_back(key_of(tflit));
          send(tflit);
        end
        settle(rnd(8));
      end
      maint_cmd   <= cmd;
      maint_start <= 1'b1;
      @(posedge clk);
      maint_start <= 1'b0;
      @(posedge clk);
      requests = walk_loads.size() + walk_others.size() + 3;
      deadline = start + TAG_WAIT_FIRST + 2 * requests * (50 + 100) + 3 * SLICE_SETS * 32;
      while (walk_waits == 0 && maint_busy) begin
        if (cycle > deadline) fail("maintenance walk never reached the line");
        @(posedge clk);
      end
      if (walk_waits == 0) fail("maintenance walk passed the lost way without waiting on it");

      // The host rewrites its words and source 0 acquires during the hold,
      // so its next load must see the host writes; source 1 acquires too
      walk_host_writes(line);
      @(posedge clk);
      tflit = token_flit(0);
      sent  = cycle;
      send(tflit);
      begin
        xreq_flit_t second;
        second = token_flit(1);
        walk_others.push_back(key_of(second));
        send(second);
      end
      while (!(rsp_log.exists(
          key_of(tflit)
      ) && rsp_log[key_of(
          tflit
      )].size() >= 1)) begin
        if (cycle > deadline) fail("token sent during the held walk not answered");
        @(posedge clk);
      end
      if (rsp_log[key_of(tflit)][0].hdr.kind != XRSP_TOKEN)
        fail("token answered with another kind");
      acq_at[0] = sent;
      walk_load(0, line, 4'hF);

      // Every request answered and the command ended within the bound
      walk_round_answered(round, deadline);
      expect_eq(tag_uncorr_events - uncorr, 1, "uncorrectable tag events");
      $display(
          "round %0d: %s %s, line selected %0d, early tokens %0d, %0d waits on the set, done after %0d cycles (bound %0d)",
          round, cmd.sel.name(), cmd.act.name(), selected, early_tokens, walk_waits, cycle - start,
          deadline - start);
      quiesce();

      // Host memory holds every stored byte
      foreach (model[addr]) begin
        checks++;
        if (u_host.peek(addr) != model[addr])
          fail($sformatf(
               "host byte %h holds %h, last written %h", addr, u_host.peek(addr), model[addr]));
      end
    end
  endtask

  // ===========================================================================
  // One-cycle resets under host backpressure
  // ===========================================================================
  // Handshakes held at the reset edge are counted so that the test shows it
  // reached them
  bit reset_watch = 1'b0;
  int held_at_reset[string];

  always @(posedge clk) begin
    if (reset_watch && !rst_n) begin
      if (rsp_valid && !rsp_ready) held_at_reset["response"]++;
      if (sys_arvalid && !sys_arready) held_at_reset["AR"]++;
      if (sys_awvalid && !sys_awready) held_at_reset["AW"]++;
      if (sys_wvalid && !sys_wready) held_at_reset["W"]++;
    end
  end

  task automatic test_reset_one_cycle_hc();
    string               channels[4];
    logic   [LINE_W-1:0] data;
    err_e                err;
    longint              at;
    channels = '{"response", "AR", "AW", "W"};
    held_at_reset.delete();
    foreach (channels[idx]) held_at_reset[channels[idx]] = 0;
    reset_watch = 1'b1;
    for (int round = 0; round < 32; round++) begin
      u_host.ready_pct = 10;
      rsp_stall_pct = 60;
      for (int n = 0; n < 16; n++) begin
        longint line;
        int     src;
        line = hc_line(100 + rnd(4), rnd(8));
        src  = rnd(NSRC);
        if (rnd(2) == 0) begin
          send(load_flit(src, line, 4'(1 + rnd(15)), 1'b1));
        end else begin
          send(store_flit(
               src,
               line,
               rnd(
                   NUM_SECTOR
               ),
               32'(rnd(
                   32'hFFFF_FFFF
               )) | 32'h1,
               SECTOR_W'({
                 rnd64(), rnd64(), rnd64(), rnd64()
               }),
               1'b1
               ));
        end
      end
      settle(20 + rnd(150));
      send_q.delete();
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      while (!init_done) @(posedge clk);
    end
    reset_watch = 1'b0;
    foreach (channels[idx]) begin
      $display("%s held at a reset edge in %0d rounds", channels[idx],
               held_at_reset[channels[idx]]);
      checks++;
      if (held_at_reset[channels[idx]] == 0)
        fail($sformatf("no reset met a held %s handshake", channels[idx]));
    end

    // Loads and stores of the same lines after the last reset
    u_host.ready_pct = 70;
    rsp_stall_pct = 0;
    for (int n = 0; n < 8; n++) begin
      longint line;
      line = hc_line(100 + n % 4, n);
      do_load(n % NSRC, line, 4'hF, 1'b1, data, err);
      if (err != ERR_NONE) fail("load after a reset answered with an error");
      check_line(data, line, 4'hF, "load after a reset");
      do_store(n % NSRC, line, n % NUM_SECTOR, 32'h0000_00FF, SECTOR_W'(rnd64()), 1'b1, err, at);
      if (err != ERR_NONE) fail("store after a reset answered with an error");
      do_load((n + 1) % NSRC, line, 4'hF, 1'b1, data, err);
      check_line(data, line, 4'hF, "load after a store after a reset");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int salt;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hc_read";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("salt=%d", salt)) salt = 0;
    if (!$value$plusargs("trace=%h", trace_line)) trace_line = -1;
    rng_state = 64'h1234_5678_9ABC_DEF1 ^ (longint'(seed) << 20) ^ longint'(salt * 7919);
    u_host.rng_state = u_host.rng_state ^ (longint'(seed + salt) << 8);
    u_mem.rng_state = u_mem.rng_state ^ (longint'(seed + salt) << 12);
    u_mem.read_lat_min = 20;
    u_mem.read_lat_max = 80;
    u_mem.b_lat_min = 10;
    u_mem.b_lat_max = 40;
    for (int src = 0; src < NSRC + 2; src++) next_txn[src] = 0;
    way_mask = '0;
    way_mask[0] = '1;
    quota = '0;
    quota[0] = QUOTA_W'(L2_MSHRS);
    req_flit = '0;
    maint_start = 1'b0;
    maint_cmd = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    case (test_name)
      "hc_read": test_hc_read();
      "wt_order": test_wt_order();
      "amo_int": test_amo_int();
      "amo_fp": test_amo_fp(1'b0);
      "amo_fp_contend": test_amo_fp(1'b1);
      "errors": test_errors();
      "fill_err": test_fill_err();
      "sys_acq_race": test_sys_acq_race();
      "tag_err_hc": test_tag_err_hc();
      "dr22_hc": test_dr22_hc();
      "dr23_r_ready": test_dr23_r_ready();
      "widen_acq": test_widen_acq();
      "acq_loop_dr26": test_acq_loop();
      "maint_wait_acq": test_maint_wait_acq();
      "tag_err_wait_acq": test_tag_err_wait_acq();
      "reset_one_cycle_hc": test_reset_one_cycle_hc();
      "rand_hc", "rand_hc_b": begin
        u_host.ready_pct = 40 + rnd(60);
        u_host.valid_pct = 40 + rnd(60);
        u_host.lat_max = 20 + rnd(200);
        rsp_stall_pct = rnd(40);
        test_rand(3000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    quiesce();
    if (u_host.error_count != 0) fail(u_host.error_text);
    if (u_mem.error_count != 0) fail(u_mem.error_text);
    if (checks == 0) fail("nothing was checked");
    finished = 1'b1;
    $display("checks: %0d", checks);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
