// =============================================================================
// pbl_sysd_axi_bfm.sv
// AXI4 master BFM with scoreboard for the host port
// =============================================================================

module pbl_sysd_axi_bfm
  import pbl_pkg::*;
  import pbl_sysd_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [ HOST_ID_W-1:0] o_awid,
    output logic [      PA_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [ HOST_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [ HOST_ID_W-1:0] o_arid,
    output logic [      PA_W-1:0] o_araddr,
    output logic [           7:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [ HOST_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast
);

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  class burst_c;
    ax_t                     ax;
    int                      serial;
    longint                  sectors      [$];
    // writes
    int                      w_sent;
    logic   [           1:0] exp_bresp;
    // reads
    int                      r_seen;
    logic   [AXI_DATA_W-1:0] exp_data     [$];
    bit                      exp_err      [$];
    longint                  t_first_beat;
  endclass

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    last;
    burst_c                owner;
  } w_beat_t;

  typedef struct {
    int     serial;
    int     id;
    bit     write;
    longint when;
  } done_t;

  // Run settings
  int      aw_gap_pct = 20;
  int      w_gap_pct = 20;
  int      ar_gap_pct = 20;
  int      rready_pct = 80;
  int      bready_pct = 80;
  int      junk_strobe_pct = 0;
  // Set by a test to make issue calls that wait for a busy sector return
  // without a burst
  bit      cancel = 1'b0;

  ax_t     aw_q                [$];
  burst_c  aw_owner_q          [$];
  w_beat_t w_q                 [$];
  ax_t     ar_q                [$];
  burst_c  wr_wait             [int]     [$];
  burst_c  rd_wait             [int]     [$];
  int      wr_busy             [longint];
  int      rd_busy             [longint];
  int      serial_next;
  int      writes_done;
  int      reads_done;
  int      beats_read;
  int      slverr_beats;
  int      slverr_writes;
  int      outstanding;
  longint  r_beat_cycles       [$];
  // Bursts completed ahead of an older burst of another ID, and the order
  // in which bursts completed
  int      r_overtakes;
  int      b_overtakes;
  done_t   done_log            [$];

  initial begin
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_arvalid = 1'b0;
    o_bready  = 1'b0;
    o_rready  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Reference: sectors touched and expected effects
  // ---------------------------------------------------------------------------
  function automatic void collect_sectors(burst_c burst);
    longint sector;
    bit     seen   [longint];
    for (int n = 0; n <= burst.ax.len; n++) begin
      sector = axi_beat_addr(burst.ax.addr, burst.ax.size, burst.ax.len, burst.ax.burst, n) /
          SECTOR_BYTES;
      if (!seen.exists(sector)) begin
        seen[sector] = 1'b1;
        burst.sectors.push_back(sector);
      end
    end
  endfunction

  function automatic bit sectors_free(burst_c burst, bit is_write);
    foreach (burst.sectors[i]) begin
      if (is_write && rd_busy.exists(burst.sectors[i]) && rd_busy[burst.sectors[i]] > 0) return 0;
      if (!is_write && wr_busy.exists(burst.sectors[i]) && wr_busy[burst.sectors[i]] > 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit older_waiting(burst_c burst, bit is_write);
    if (is_write) begin
      foreach (wr_wait[id]) begin
        if (id == burst.ax.id) continue;
        foreach (wr_wait[id][k]) if (wr_wait[id][k].serial < burst.serial) return 1'b1;
      end
    end else begin
      foreach (rd_wait[id]) begin
        if (id == burst.ax.id) continue;
        foreach (rd_wait[id][k]) if (rd_wait[id][k].serial < burst.serial) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void log_done(burst_c burst, bit is_write);
    done_t entry;
    entry.serial = burst.serial;
    entry.id     = burst.ax.id;
    entry.write  = is_write;
    entry.when   = cycle;
    done_log.push_back(entry);
  endfunction

  function automatic void mark_sectors(burst_c burst, bit is_write, int delta);
    foreach (burst.sectors[i]) begin
      if (is_write) begin
        if (!wr_busy.exists(burst.sectors[i])) wr_busy[burst.sectors[i]] = 0;
        wr_busy[burst.sectors[i]] += delta;
      end else begin
        if (!rd_busy.exists(burst.sectors[i])) rd_busy[burst.sectors[i]] = 0;
        rd_busy[burst.sectors[i]] += delta;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Issue tasks, called by the tests
  // ---------------------------------------------------------------------------
  // strobe_mode: 0 random, 1 all lanes, 2 none, 3 every strobe of the bus
  task automatic write_burst(ax_t ax, int strobe_mode = 0);
    burst_c burst;
    w_beat_t beat;
    longint address;
    longint base;
    logic [AXI_STRB_W-1:0] lanes;
    logic [AXI_STRB_W-1:0] taken;
    burst        = new();
    burst.ax     = ax;
    burst.serial = serial_next++;
    collect_sectors(burst);
    while (!sectors_free(burst, 1'b1) && !cancel) @(posedge i_clk);
    if (cancel) return;
    mark_sectors(burst, 1'b1, 1);
    burst.exp_bresp = AXI_RESP_OKAY;
    for (int n = 0; n <= ax.len; n++) begin
      address = axi_beat_addr(ax.addr, ax.size, ax.len, ax.burst, n);
      base    = (address / DBB) * DBB;
      lanes   = axi_beat_lanes(ax.addr, ax.size, ax.len, ax.burst, n);
      for (int word = 0; word < AXI_DATA_W / 32; word++) beat.data[word*32+:32] = $urandom;
      unique case (strobe_mode)
        1: beat.strb = lanes;
        2: beat.strb = '0;
        3: beat.strb = '1;
        default: beat.strb = (($urandom % 4) == 0) ? lanes : (lanes & AXI_STRB_W'($urandom));
      endcase
      // Strobes outside the beat lanes are specified as ignored
      if (($urandom % 100) < junk_strobe_pct) beat.strb |= AXI_STRB_W'($urandom) & ~lanes;
      taken = beat.strb & lanes;
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if (taken[lane]) ref_mem[base+lane] = beat.data[lane*8+:8];
      end
      if (taken != '0 && is_poisoned(base)) burst.exp_bresp = AXI_RESP_SLVERR;
      beat.last  = (n == ax.len);
      beat.owner = burst;
      w_q.push_back(beat);
    end
    if (!wr_wait.exists(ax.id)) wr_wait[ax.id] = {};
    wr_wait[ax.id].push_back(burst);
    aw_q.push_back(ax);
    outstanding++;
  endtask

  task automatic read_burst(ax_t ax);
    burst_c burst;
    longint address;
    longint base;
    logic [AXI_DATA_W-1:0] data;
    burst        = new();
    burst.ax     = ax;
    burst.serial = serial_next++;
    collect_sectors(burst);
    while (!sectors_free(burst, 1'b0) && !cancel) @(posedge i_clk);
    if (cancel) return;
    mark_sectors(burst, 1'b0, 1);
    for (int n = 0; n <= ax.len; n++) begin
      address = axi_beat_addr(ax.addr, ax.size, ax.len, ax.burst, n);
      base    = (address / SECTOR_BYTES) * SECTOR_BYTES;
      for (int lane = 0; lane < AXI_STRB_W; lane++) data[lane*8+:8] = ref_read(base + lane);
      burst.exp_data.push_back(data);
      burst.exp_err.push_back(is_poisoned(base));
    end
    if (!rd_wait.exists(ax.id)) rd_wait[ax.id] = {};
    rd_wait[ax.id].push_back(burst);
    ar_q.push_back(ax);
    outstanding++;
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while (outstanding != 0 && cycle - start < limit) @(posedge i_clk);
    if (outstanding != 0) tb_error($sformatf("%0d bursts still outstanding", outstanding));
  endtask

  // Reset drops every transfer in flight
  function automatic void abandon();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wr_wait.delete();
    rd_wait.delete();
    wr_busy.delete();
    rd_busy.delete();
    outstanding = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel drivers
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_rvalid || i_bvalid) tb_error("host response valid while in reset");
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_arvalid <= 1'b0;
      o_bready  <= 1'b0;
      o_rready  <= 1'b0;
    end else begin
      if (o_awvalid && i_awready) void'(aw_q.pop_front());
      if (!o_awvalid || i_awready) begin
        if (aw_q.size() > 0 && ($urandom % 100) >= aw_gap_pct) begin
          o_awvalid <= 1'b1;
          o_awid    <= HOST_ID_W'(aw_q[0].id);
          o_awaddr  <= PA_W'(aw_q[0].addr);
          o_awlen   <= 8'(aw_q[0].len);
          o_awsize  <= 3'(aw_q[0].size);
          o_awburst <= aw_q[0].burst;
          o_awlock  <= aw_q[0].lock;
        end else begin
          o_awvalid <= 1'b0;
        end
      end

      if (o_wvalid && i_wready) begin
        w_q[0].owner.w_sent++;
        void'(w_q.pop_front());
      end
      if (!o_wvalid || i_wready) begin
        if (w_q.size() > 0 && ($urandom % 100) >= w_gap_pct) begin
          o_wvalid <= 1'b1;
          o_wdata  <= w_q[0].data;
          o_wstrb  <= w_q[0].strb;
          o_wlast  <= w_q[0].last;
        end else begin
          o_wvalid <= 1'b0;
        end
      end

      if (o_arvalid && i_arready) void'(ar_q.pop_front());
      if (!o_arvalid || i_arready) begin
        if (ar_q.size() > 0 && ($urandom % 100) >= ar_gap_pct) begin
          o_arvalid <= 1'b1;
          o_arid    <= HOST_ID_W'(ar_q[0].id);
          o_araddr  <= PA_W'(ar_q[0].addr);
          o_arlen   <= 8'(ar_q[0].len);
          o_arsize  <= 3'(ar_q[0].size);
          o_arburst <= ar_q[0].burst;
          o_arlock  <= ar_q[0].lock;
        end else begin
          o_arvalid <= 1'b0;
        end
      end

      o_rready <= ($urandom % 100) < rready_pct;
      o_bready <= ($urandom % 100) < bready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Response monitors and scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    burst_c burst;
    longint address;
    logic [AXI_STRB_W-1:0] lanes;
    int id;
    if (i_rst_n && i_bvalid && o_bready) begin
      id = int'(i_bid);
      if (!wr_wait.exists(id) || wr_wait[id].size() == 0) begin
        tb_error($sformatf("B for ID %0d with no write outstanding", id));
      end else begin
        burst = wr_wait[id].pop_front();
        if (older_waiting(burst, 1'b1)) b_overtakes++;
        log_done(burst, 1'b1);
        if (burst.w_sent != burst.ax.len + 1)
          tb_error($sformatf(
                   "B for write %0d after %0d of %0d W beats",
                   burst.serial,
                   burst.w_sent,
                   burst.ax.len + 1
                   ));
        // Where no other write is outstanding on a sector, every store
        // to it must have been acknowledged by L2 before the B
        foreach (burst.sectors[i]) begin
          if (ack_check_on && wr_busy[burst.sectors[i]] == 1)
            ack_check_q.push_back(burst.sectors[i]);
        end
        if (i_bresp != burst.exp_bresp)
          tb_error($sformatf(
                   "write %0d (ID %0d, 0x%0h) BRESP %0d, expected %0d",
                   burst.serial,
                   id,
                   burst.ax.addr,
                   i_bresp,
                   burst.exp_bresp
                   ));
        if (i_bresp == AXI_RESP_SLVERR) slverr_writes++;
        mark_sectors(burst, 1'b1, -1);
        writes_done++;
        outstanding--;
      end
    end

    if (i_rst_n && i_rvalid && o_rready) begin
      id = int'(i_rid);
      r_beat_cycles.push_back(cycle);
      beats_read++;
      if (i_rresp == AXI_RESP_SLVERR) slverr_beats++;
      if (!rd_wait.exists(id) || rd_wait[id].size() == 0) begin
        tb_error($sformatf("R beat for ID %0d with no read outstanding", id));
      end else begin
        burst = rd_wait[id][0];
        address =
            axi_beat_addr(burst.ax.addr, burst.ax.size, burst.ax.len, burst.ax.burst, burst.r_seen);
        lanes = axi_beat_lanes(burst.ax.addr, burst.ax.size, burst.ax.len, burst.ax.burst,
                               burst.r_seen);
        if (i_rlast != (burst.r_seen == burst.ax.len))
          tb_error($sformatf(
                   "read %0d beat %0d of %0d: RLAST %0d",
                   burst.serial,
                   burst.r_seen,
                   burst.ax.len + 1,
                   i_rlast
                   ));
        if (burst.exp_err[burst.r_seen]) begin
          if (i_rresp != AXI_RESP_SLVERR)
            tb_error($sformatf(
                     "read %0d beat %0d at 0x%0h: RRESP %0d, expected SLVERR",
                     burst.serial,
                     burst.r_seen,
                     address,
                     i_rresp
                     ));
        end else begin
          if (i_rresp != AXI_RESP_OKAY)
            tb_error($sformatf(
                     "read %0d beat %0d at 0x%0h: RRESP %0d, expected OKAY",
                     burst.serial,
                     burst.r_seen,
                     address,
                     i_rresp
                     ));
          // The whole sector is returned; the transfer lanes are checked
          // apart so that a failure names them
          for (int lane = 0; lane < AXI_STRB_W; lane++) begin
            if (i_rdata[lane*8+:8] != burst.exp_data[burst.r_seen][lane*8+:8]) begin
              tb_error($sformatf(
                       "read %0d (ID %0d) beat %0d at 0x%0h lane %0d%s: %02x, expected %02x",
                       burst.serial,
                       id,
                       burst.r_seen,
                       address,
                       lane,
                       lanes[lane] ? "" : " (outside the transfer)",
                       i_rdata[lane*8+:8],
                       burst.exp_data[burst.r_seen][lane*8+:8]
                       ));
              break;
            end
          end
        end
        burst.r_seen++;
        if (burst.r_seen == burst.ax.len + 1) begin
          void'(rd_wait[id].pop_front());
          if (older_waiting(burst, 1'b0)) r_overtakes++;
          log_done(burst, 1'b0);
          mark_sectors(burst, 1'b0, -1);
          reads_done++;
          outstanding--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI rules seen at the port
  // ---------------------------------------------------------------------------
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rvalid && !o_rready) |=> i_rvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rvalid && !o_rready) |=> $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ));
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bvalid && !o_bready) |=> i_bvalid);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bvalid && !o_bready) |=> $stable(
      {i_bid, i_bresp}
  ));
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      {o_awid, o_awaddr, o_awlen}
  )));
  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  )));
  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  )));
  a_no_exokay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rvalid && i_rresp == AXI_RESP_EXOKAY) && !(i_bvalid && i_bresp == AXI_RESP_EXOKAY));

endmodule
