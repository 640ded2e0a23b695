// =============================================================================
// tb.sv
// System-port block master testbench
// =============================================================================

module tb
  import pbl_pkg::*;
;

  localparam int NS = 4;
  localparam int LIDS = 1 << SYS_LID_W;
  localparam int DRAIN_LIMIT = 20000;

  // ===========================================================================
  // Clock, reset and the block master
  // ===========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                     rst_n;
  logic    [        NS-1:0] slc_arvalid;
  sys_ax_t [        NS-1:0] slc_ar;
  logic    [        NS-1:0] slc_arready;
  logic    [        NS-1:0] slc_awvalid;
  sys_ax_t [        NS-1:0] slc_aw;
  logic    [        NS-1:0] slc_awready;
  logic    [        NS-1:0] slc_wvalid;
  mem_w_t  [        NS-1:0] slc_w;
  logic    [        NS-1:0] slc_wready;
  logic    [        NS-1:0] slc_bvalid;
  sys_b_t  [        NS-1:0] slc_b;
  logic    [        NS-1:0] slc_bready;
  logic    [        NS-1:0] slc_rvalid;
  sys_r_t  [        NS-1:0] slc_r;
  logic    [        NS-1:0] slc_rready;

  logic                     awvalid;
  logic                     awready;
  logic    [  SYS_ID_W-1:0] awid;
  logic    [      PA_W-1:0] awaddr;
  logic    [           7:0] awlen;
  logic    [           2:0] awsize;
  logic    [           1:0] awburst;
  logic                     awlock;
  logic    [           3:0] awcache;
  logic    [           2:0] awprot;
  logic    [           3:0] awsnoop;
  logic    [           1:0] awdomain;
  logic    [           5:0] awatop;
  logic                     wvalid;
  logic                     wready;
  logic    [AXI_DATA_W-1:0] wdata;
  logic    [AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic    [  SYS_ID_W-1:0] bid;
  logic    [           1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic    [  SYS_ID_W-1:0] arid;
  logic    [      PA_W-1:0] araddr;
  logic    [           7:0] arlen;
  logic    [           2:0] arsize;
  logic    [           1:0] arburst;
  logic                     arlock;
  logic    [           3:0] arcache;
  logic    [           2:0] arprot;
  logic    [           3:0] arsnoop;
  logic    [           1:0] ardomain;
  logic                     rvalid;
  logic                     rready;
  logic    [  SYS_ID_W-1:0] rid;
  logic    [AXI_DATA_W-1:0] rdata;
  logic    [           1:0] rresp;
  logic                     rlast;

  pbl_sys_i #(
      .NUM_SLICE(NS)
  ) u_dut (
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
      .o_sys_awlock  (awlock),
      .o_sys_awcache (awcache),
      .o_sys_awprot  (awprot),
      .o_sys_awsnoop (awsnoop),
      .o_sys_awdomain(awdomain),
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
      .o_sys_arlock  (arlock),
      .o_sys_arcache (arcache),
      .o_sys_arprot  (arprot),
      .o_sys_arsnoop (arsnoop),
      .o_sys_ardomain(ardomain),
      .i_sys_rvalid  (rvalid),
      .o_sys_rready  (rready),
      .i_sys_rid     (rid),
      .i_sys_rdata   (rdata),
      .i_sys_rresp   (rresp),
      .i_sys_rlast   (rlast)
  );

  // ===========================================================================
  // Test knobs and bookkeeping
  // ===========================================================================
  string       test_name;
  int          errors = 0;
  longint      cycle = 0;
  bit          traffic = 1'b0;
  int          ar_rate = 50;
  int          aw_rate = 50;
  int          slc_ready_rate = 100;
  int          ext_ready_rate = 100;
  int          rsp_delay_max = 20;
  int unsigned seed_state;

  int          ar_issued            [NS];
  int          aw_issued            [NS];
  int          r_done               [NS];
  int          b_done               [NS];
  int          ar_wait_others       [NS];
  int          aw_wait_others       [NS];
  int          worst_ar_wait = 0;
  int          worst_aw_wait = 0;

  function automatic int unsigned rnd(input int unsigned bound);
    seed_state = seed_state * 1103515245 + 12345;
    return (bound == 0) ? 0 : ((seed_state >> 8) % bound);
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
  endtask

  // Address of a burst names its slice, its kind and a sequence number
  function automatic logic [PA_W-1:0] burst_addr(input int slice, input bit is_write,
                                                 input int seq);
    return {4'(slice), 1'(is_write), 23'(seq), 12'h0};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [PA_W-1:0] addr, input int beat);
    return {8'(beat), addr, 8'(beat) ^ 8'hA5, 160'(addr) * 160'd2654435761};
  endfunction

  // ===========================================================================
  // Slice models
  // ===========================================================================
  typedef struct {
    logic [PA_W-1:0] addr;
    int              len;
  } burst_t;

  bit     rd_busy [NS] [LIDS];
  burst_t rd_burst[NS] [LIDS];
  int     rd_beat [NS] [LIDS];
  bit     wr_busy [NS] [LIDS];
  burst_t wq      [NS] [   $];
  int     wq_beat [NS];
  int     seq     [NS];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int s = 0; s < NS; s++) begin
        slc_arvalid[s] <= 1'b0;
        slc_awvalid[s] <= 1'b0;
        slc_wvalid[s]  <= 1'b0;
        slc_rready[s]  <= 1'b0;
        slc_bready[s]  <= 1'b0;
        for (int i = 0; i < LIDS; i++) begin
          rd_busy[s][i] = 1'b0;
          wr_busy[s][i] = 1'b0;
        end
        wq[s].delete();
        wq_beat[s] = 0;
      end
    end else begin
      // Fairness: others granted while a slice waits
      for (int s = 0; s < NS; s++) begin
        if (slc_arvalid[s] && !slc_arready[s] && (slc_arready != '0)) ar_wait_others[s]++;
        if (slc_arready[s] || !slc_arvalid[s]) ar_wait_others[s] = 0;
        if (ar_wait_others[s] > worst_ar_wait) worst_ar_wait = ar_wait_others[s];
        if (slc_awvalid[s] && !slc_awready[s] && (slc_awready != '0)) aw_wait_others[s]++;
        if (slc_awready[s] || !slc_awvalid[s]) aw_wait_others[s] = 0;
        if (aw_wait_others[s] > worst_aw_wait) worst_aw_wait = aw_wait_others[s];
      end

      for (int s = 0; s < NS; s++) begin
        // Responses
        if (slc_rvalid[s] && slc_rready[s]) begin
          int lid;
          lid = slc_r[s].id;
          if (!rd_busy[s][lid]) begin
            fail($sformatf("slice %0d R for idle id %0d", s, lid));
          end else begin
            if (slc_r[s].data != beat_data(rd_burst[s][lid].addr, rd_beat[s][lid]))
              fail($sformatf("slice %0d id %0d beat %0d data wrong", s, lid, rd_beat[s][lid]));
            if (slc_r[s].last != (rd_beat[s][lid] == rd_burst[s][lid].len))
              fail($sformatf("slice %0d id %0d RLAST wrong", s, lid));
            if (slc_r[s].resp != 2'(rd_burst[s][lid].addr[13:12]))
              fail($sformatf("slice %0d id %0d RRESP wrong", s, lid));
            rd_beat[s][lid]++;
            if (slc_r[s].last) begin
              rd_busy[s][lid] = 1'b0;
              r_done[s]++;
            end
          end
        end
        if (slc_bvalid[s] && slc_bready[s]) begin
          int lid;
          lid = slc_b[s].id;
          if (!wr_busy[s][lid]) fail($sformatf("slice %0d B for idle id %0d", s, lid));
          wr_busy[s][lid] = 1'b0;
          b_done[s]++;
        end

        // Read address
        if (slc_arvalid[s] && slc_arready[s]) begin
          rd_busy[s][slc_ar[s].id]  = 1'b1;
          rd_burst[s][slc_ar[s].id] = '{addr: slc_ar[s].addr, len: slc_ar[s].len};
          rd_beat[s][slc_ar[s].id]  = 0;
          ar_issued[s]++;
          slc_arvalid[s] <= 1'b0;
        end
        if ((!slc_arvalid[s] || slc_arready[s]) && traffic && chance(ar_rate)) begin
          int lid;
          lid = rnd(LIDS);
          if (!rd_busy[s][lid] && !(slc_arvalid[s] && (slc_ar[s].id == SYS_LID_W'(lid)))) begin
            seq[s]++;
            slc_arvalid[s] <= 1'b1;
            slc_ar[s] <= '{
                id: SYS_LID_W'(lid),
                addr: burst_addr(s, 1'b0, seq[s]) | (PA_W'(rnd(4)) << 12),
                len: 8'(rnd(4)),
                size: AXI_SIZE_32B,
                burst: AXI_BURST_INCR,
                snoop: ACE_ARSNOOP_READ_ONCE,
                atop: 6'd0
            };
          end
        end

        // Write address; the W beats of a burst are offered once it is presented
        if (slc_awvalid[s] && slc_awready[s]) begin
          wr_busy[s][slc_aw[s].id] = 1'b1;
          aw_issued[s]++;
          slc_awvalid[s] <= 1'b0;
        end
        if ((!slc_awvalid[s] || slc_awready[s]) && traffic && (wq[s].size() < 4) && chance(
                aw_rate
            )) begin
          int lid;
          lid = rnd(LIDS);
          if (!wr_busy[s][lid] && !(slc_awvalid[s] && (slc_aw[s].id == SYS_LID_W'(lid)))) begin
            burst_t burst;
            seq[s]++;
            burst.addr = burst_addr(s, 1'b1, seq[s]);
            burst.len  = rnd(4);
            slc_awvalid[s] <= 1'b1;
            slc_aw[s] <= '{
                id: SYS_LID_W'(lid),
                addr: burst.addr,
                len: 8'(burst.len),
                size: AXI_SIZE_32B,
                burst: AXI_BURST_INCR,
                snoop: ACE_AWSNOOP_WRITE_UNIQUE_PTL,
                atop: 6'(rnd(64))
            };
            wq[s].push_back(burst);
          end
        end

        // Write data
        if (slc_wvalid[s] && slc_wready[s]) begin
          wq_beat[s]++;
          if (slc_w[s].last) begin
            void'(wq[s].pop_front());
            wq_beat[s] = 0;
          end
          slc_wvalid[s] <= 1'b0;
        end
        if ((!slc_wvalid[s] || slc_wready[s]) && (wq[s].size() > 0) && chance(80)) begin
          slc_wvalid[s] <= 1'b1;
          slc_w[s].data <= beat_data(wq[s][0].addr, wq_beat[s]);
          slc_w[s].strb <= 32'(wq[s][0].addr >> 12) ^ 32'(wq_beat[s]);
          slc_w[s].last <= (wq_beat[s] == wq[s][0].len);
        end

        // A slice reserves its R space at issue, so only B waits
        slc_rready[s] <= 1'b1;
        slc_bready[s] <= chance(slc_ready_rate);
      end
    end
  end

  // ===========================================================================
  // Fabric model
  // ===========================================================================
  typedef struct {
    logic [SYS_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    int                  len;
    longint              due;
  } ext_burst_t;

  ext_burst_t                  ext_aw              [$];
  ext_burst_t                  ext_rd              [$];
  ext_burst_t                  ext_b               [$];
  ext_burst_t                  r_cur;
  bit                          r_active;
  int                          r_beat;
  int                          w_beat;
  int                          ext_wq_beats        [$];
  logic       [AXI_DATA_W-1:0] ext_wdata           [$];
  logic       [AXI_STRB_W-1:0] ext_wstrb           [$];
  bit                          ext_wlast           [$];
  int                          aw_order_errors = 0;

  function automatic int slice_of_addr(input logic [PA_W-1:0] addr);
    return int'(addr[39:36]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      ext_aw.delete();
      ext_rd.delete();
      ext_b.delete();
      ext_wdata.delete();
      ext_wstrb.delete();
      ext_wlast.delete();
      r_active = 1'b0;
      w_beat   = 0;
    end else begin
      // Address channels
      if (arvalid && arready) begin
        if (arid[7:4] != 4'(slice_of_addr(araddr))) fail("ARID slice field wrong");
        if ((arcache != 4'b1111) || (ardomain != ACE_DOMAIN_INNER) || (arprot != 3'b010) ||
            arlock || (arsnoop != ACE_ARSNOOP_READ_ONCE) || (arsize != AXI_SIZE_32B) ||
            (arburst != AXI_BURST_INCR))
          fail("AR attributes wrong");
        ext_rd.push_back('{id: arid, addr: araddr, len: arlen, due: cycle + rnd(rsp_delay_max)
                         });
      end
      if (awvalid && awready) begin
        if (awid[7:4] != 4'(slice_of_addr(awaddr))) fail("AWID slice field wrong");
        if ((awcache != 4'b1111) || (awdomain != ACE_DOMAIN_INNER) || (awprot != 3'b010) ||
            awlock || (awsnoop != ACE_AWSNOOP_WRITE_UNIQUE_PTL))
          fail("AW attributes wrong");
        ext_aw.push_back('{id: awid, addr: awaddr, len: awlen, due: 0});
      end
      if (wvalid && wready) begin
        ext_wdata.push_back(wdata);
        ext_wstrb.push_back(wstrb);
        ext_wlast.push_back(wlast);
      end

      // Match W beats to bursts in AW order
      while ((ext_aw.size() > 0) && (ext_wdata.size() > 0)) begin
        if (ext_wdata[0] != beat_data(ext_aw[0].addr, w_beat)) begin
          fail($sformatf("W beat %0d does not belong to the oldest burst %h", w_beat, ext_aw[0].addr
               ));
          aw_order_errors++;
        end
        if (ext_wstrb[0] != (32'(ext_aw[0].addr >> 12) ^ 32'(w_beat))) fail("WSTRB wrong");
        if (ext_wlast[0] != (w_beat == ext_aw[0].len)) fail("WLAST wrong");
        void'(ext_wdata.pop_front());
        void'(ext_wstrb.pop_front());
        void'(ext_wlast.pop_front());
        if (w_beat == ext_aw[0].len) begin
          ext_burst_t done;
          done     = ext_aw.pop_front();
          done.due = cycle + rnd(rsp_delay_max);
          ext_b.push_back(done);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Write responses, any due burst
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < ext_b.size(); i++) begin
          if ((ext_b[i].due <= cycle) && ((pick < 0) || chance(30))) pick = i;
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid    <= ext_b[pick].id;
          bresp  <= AXI_RESP_OKAY;
          ext_b.delete(pick);
        end
      end

      // Read data, one burst at a time, bursts in any order; R never waits
      if (rvalid && !rready) fail("R valid and not ready");
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_beat++;
        if (r_beat > r_cur.len) r_active = 1'b0;
      end
      if (!r_active) begin
        int pick;
        pick = -1;
        for (int i = 0; i < ext_rd.size(); i++) begin
          if ((ext_rd[i].due <= cycle) && ((pick < 0) || chance(30))) pick = i;
        end
        if (pick >= 0) begin
          r_cur    = ext_rd[pick];
          r_active = 1'b1;
          r_beat   = 0;
          ext_rd.delete(pick);
        end
      end
      if (r_active && (!rvalid || rready)) begin
        rvalid <= 1'b1;
        rid    <= r_cur.id;
        rdata  <= beat_data(r_cur.addr, r_beat);
        rresp  <= 2'(r_cur.addr[13:12]);
        rlast  <= (r_beat == r_cur.len);
      end

      arready <= chance(ext_ready_rate);
      awready <= chance(ext_ready_rate);
      wready  <= chance(ext_ready_rate);
    end
  end

  // Outputs idle in reset
  always @(posedge clk) begin
    if (!rst_n && $past(!rst_n) && (cycle > 2)) begin
      if (arvalid || awvalid || wvalid || (slc_arready != '0) || (slc_awready != '0) ||
          (slc_wready != '0) || rready || bready)
        fail("transfer possible during reset");
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_traffic(input int cycles);
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic = 1'b0;
  endtask

  function automatic bit idle();
    for (int s = 0; s < NS; s++) begin
      if (slc_arvalid[s] || slc_awvalid[s] || (wq[s].size() > 0)) return 1'b0;
      for (int i = 0; i < LIDS; i++) if (rd_busy[s][i] || wr_busy[s][i]) return 1'b0;
    end
    return (ext_aw.size() == 0) && (ext_rd.size() == 0) && (ext_b.size() == 0) && !r_active &&
        !arvalid && !awvalid && !wvalid && !rvalid && !bvalid;
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while (!idle() && (waited < DRAIN_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) fail("traffic did not drain");
  endtask

  task automatic check_counts(input int min_each);
    for (int s = 0; s < NS; s++) begin
      if (r_done[s] != ar_issued[s])
        fail($sformatf("slice %0d reads %0d of %0d answered", s, r_done[s], ar_issued[s]));
      if (b_done[s] != aw_issued[s])
        fail($sformatf("slice %0d writes %0d of %0d answered", s, b_done[s], aw_issued[s]));
      if ((ar_issued[s] < min_each) || (aw_issued[s] < min_each))
        fail($sformatf(
             "slice %0d issued only %0d reads and %0d writes", s, ar_issued[s], aw_issued[s]));
      $display("slice %0d: %0d reads, %0d writes", s, ar_issued[s], aw_issued[s]);
    end
    if (worst_ar_wait > NS - 1) fail($sformatf("AR waited behind %0d grants", worst_ar_wait));
    if (worst_aw_wait > NS - 1) fail($sformatf("AW waited behind %0d grants", worst_aw_wait));
    $display("worst wait behind other grants: AR %0d, AW %0d", worst_ar_wait, worst_aw_wait);
  endtask

  task automatic clear_counts();
    for (int s = 0; s < NS; s++) begin
      ar_issued[s] = 0;
      aw_issued[s] = 0;
      r_done[s]    = 0;
      b_done[s]    = 0;
    end
  endtask

  // Outstanding transactions seen at the fabric
  int max_outstanding = 0;
  always @(posedge clk) begin
    int now;
    now = ext_rd.size() + ext_aw.size() + ext_b.size();
    if (now > max_outstanding) max_outstanding = now;
  end

  initial begin
    int unsigned seed;
    int salt;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fairness";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("salt=%d", salt)) salt = 0;
    seed_state = seed * 7919 + salt * 104729 + 17;
    clear_counts();
    do_reset();

    case (test_name)
      "fairness": begin
        ar_rate = 100;
        aw_rate = 100;
        ext_ready_rate = 40;
        rsp_delay_max = 4;
        run_traffic(3000);
        drain();
        check_counts(100);
        begin
          int lo;
          int hi;
          lo = ar_issued[0];
          hi = ar_issued[0];
          for (int s = 1; s < NS; s++) begin
            if (ar_issued[s] < lo) lo = ar_issued[s];
            if (ar_issued[s] > hi) hi = ar_issued[s];
          end
          if ((hi - lo) * 10 > hi) fail($sformatf("AR shares uneven: %0d to %0d", lo, hi));
        end
      end
      "w_order": begin
        ar_rate = 0;
        aw_rate = 100;
        ext_ready_rate = 70;
        run_traffic(3000);
        drain();
        check_counts(0);
        if (aw_issued[0] < 50) fail("too few writes");
      end
      "routing": begin
        ar_rate = 60;
        aw_rate = 60;
        rsp_delay_max = 200;
        run_traffic(3000);
        drain();
        check_counts(50);
        $display("most transactions outstanding at the fabric: %0d", max_outstanding);
        if (max_outstanding < 2 * LIDS) fail("too few transactions in flight");
      end
      "backpressure": begin
        ar_rate = 70;
        aw_rate = 70;
        slc_ready_rate = 30;
        ext_ready_rate = 30;
        run_traffic(4000);
        drain();
        check_counts(50);
      end
      "rand_mix", "rand_mix_b": begin
        ar_rate = 10 + rnd(80);
        aw_rate = 10 + rnd(80);
        slc_ready_rate = 20 + rnd(80);
        ext_ready_rate = 20 + rnd(80);
        rsp_delay_max = 1 + rnd(100);
        run_traffic(6000);
        drain();
        check_counts(10);
      end
      "reset_mid": begin
        ar_rate = 70;
        aw_rate = 70;
        rsp_delay_max = 50;
        run_traffic(800);
        do_reset();
        clear_counts();
        // An access in the first cycle after reset
        run_traffic(2000);
        drain();
        check_counts(20);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
