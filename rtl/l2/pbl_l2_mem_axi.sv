// =============================================================================
// pbl_l2_mem_axi.sv
// AXI4 memory master for fills and write-backs
// =============================================================================

module pbl_l2_mem_axi
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Memory reads from the MSHRs
    input  logic                          i_mrd_valid,
    input  mem_rd_t                       i_mrd,
    output logic                          o_mrd_ready,
    // Fill beats to the banks
    output logic                          o_fill_valid,
    output fill_beat_t                    o_fill,
    input  logic       [  NUM_SECTOR-1:0] i_fill_space,
    output logic                          o_r_take,
    output logic                          o_rd_done_valid,
    output logic       [   L2_MSHR_W-1:0] o_rd_done_mshr,
    // Write-back requests and their data
    input  logic                          i_wr_valid,
    input  wr_req_t                       i_wr,
    output logic                          o_wr_ready,
    output logic                          o_wbb_rd_en,
    output logic       [SECTOR_IDX_W-1:0] o_wbb_rd_sector,
    output logic       [   WBB_IDX_W-1:0] o_wbb_rd_idx,
    input  logic       [    SECTOR_W-1:0] i_wbb_rd_data,
    input  logic       [SECTOR_BYTES-1:0] i_wbb_rd_mask,
    output logic                          o_sent_valid,
    output logic       [   WBB_IDX_W-1:0] o_sent_idx,
    output logic                          o_b_valid,
    output logic       [    MEM_ID_W-1:0] o_b_id,
    output logic                          o_b_err,
    // Read errors
    output logic                          o_rd_err,
    output logic       [        PA_W-1:0] o_rd_err_addr,
    // Memory port
    output logic                          o_mem_awvalid,
    output mem_ax_t                       o_mem_aw,
    input  logic                          i_mem_awready,
    output logic                          o_mem_wvalid,
    output mem_w_t                        o_mem_w,
    input  logic                          i_mem_wready,
    input  logic                          i_mem_bvalid,
    input  mem_b_t                        i_mem_b,
    output logic                          o_mem_bready,
    output logic                          o_mem_arvalid,
    output mem_ax_t                       o_mem_ar,
    input  logic                          i_mem_arready,
    input  logic                          i_mem_rvalid,
    input  mem_r_t                        i_mem_r,
    output logic                          o_mem_rready
);

  localparam int AX_DEPTH = 2;
  localparam int R_DEPTH = 2;
  localparam int WJOB_DEPTH = 4;
  localparam int WOUT_DEPTH = 3;
  localparam int WOUT_CNT_W = $clog2(WOUT_DEPTH + 1);
  localparam int TABLE_W = LINE_ADDR_W + L2_ROW_W;
  localparam int RQ_DEPTH = NUM_SECTOR;
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);

  typedef struct packed {
    logic [WBB_IDX_W-1:0]    idx;
    logic [SECTOR_IDX_W-1:0] low;
    logic [SECTOR_IDX_W-1:0] high;
    logic [NUM_SECTOR-1:0]   mask;
  } wjob_t;

  typedef struct packed {
    mem_ax_t ax;
    wjob_t   job;
  } aw_entry_t;

  typedef struct packed {
    mem_w_t               beat;
    logic [WBB_IDX_W-1:0] idx;
  } w_entry_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [L2_ROW_W-1:0]    row;
  } rd_table_t;

  // ===========================================================================
  // Read address channel
  // ===========================================================================
  mem_ax_t ar_in;
  logic    ar_empty;
  logic    ar_full;
  logic    mrd_take;

  assign o_mrd_ready = !ar_full && i_rst_n;
  assign mrd_take    = i_mrd_valid && o_mrd_ready;

  always_comb begin
    ar_in.id    = MEM_ID_W'(i_mrd.mshr);
    ar_in.addr  = {i_mrd.line, lowest_sector(i_mrd.sector_mask), SECTOR_OFF_W'(0)};
    ar_in.len   = 8'(highest_sector(i_mrd.sector_mask) - lowest_sector(i_mrd.sector_mask));
    ar_in.size  = AXI_SIZE_32B;
    ar_in.burst = AXI_BURST_INCR;
  end

  pbl_fifo #(
      .WIDTH($bits(mem_ax_t)),
      .DEPTH(AX_DEPTH)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (mrd_take),
      .i_data (ar_in),
      .i_pop  (o_mem_arvalid && i_mem_arready),
      .o_data (o_mem_ar),
      .o_empty(ar_empty),
      .o_full (ar_full),
      .o_count()
  );

  assign o_mem_arvalid = !ar_empty && i_rst_n;

  // ===========================================================================
  // R buffer
  // ===========================================================================
  // RREADY comes from the buffer count alone, so no beat ID reaches it. Beats
  // are matched to their reads and banks at the buffer head.
  mem_r_t r_head;
  logic   r_empty;
  logic   r_full;
  logic   r_valid;
  logic   r_take;

  pbl_fifo #(
      .WIDTH($bits(mem_r_t)),
      .DEPTH(R_DEPTH)
  ) u_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_mem_rvalid && o_mem_rready),
      .i_data (i_mem_r),
      .i_pop  (r_take),
      .o_data (r_head),
      .o_empty(r_empty),
      .o_full (r_full),
      .o_count()
  );

  assign o_mem_rready = !r_full && i_rst_n;
  assign r_valid      = !r_empty;

  // ===========================================================================
  // Read data: mask queue and beat position per MSHR
  // ===========================================================================
  // An MSHR may have up to four reads in flight on its ID, one per sector,
  // which memory returns in AR order. Each ID keeps the sector masks of its
  // reads in that order and the beat position in the oldest. Dirty bits are
  // kept per sector, so a later read never overwrites those of an earlier
  // one still in flight.
  logic      [    L2_MSHRS-1:0][    RQ_DEPTH-1:0][NUM_SECTOR-1:0] rq_mask_r;
  logic      [    L2_MSHRS-1:0][    RQ_CNT_W-1:0]                 rq_cnt_r;
  logic      [    L2_MSHRS-1:0][SECTOR_IDX_W-1:0]                 rd_sector_r;
  logic      [    L2_MSHRS-1:0][  NUM_SECTOR-1:0]                 rd_dirty_r;
  logic      [    L2_MSHRS-1:0][  NUM_SECTOR-1:0]                 rd_flight;
  logic      [   L2_MSHR_W-1:0]                                   r_mshr;
  logic      [  NUM_SECTOR-1:0]                                   r_mask;
  logic      [SECTOR_IDX_W-1:0]                                   r_sector;
  logic                                                           r_wanted;
  logic                                                           r_last;
  logic                                                           r_end;
  logic      [   L2_MSHR_W-1:0]                                   m_mshr;
  logic                                                           m_first;
  logic      [    RQ_IDX_W-1:0]                                   m_slot;
  rd_table_t                                                      table_in;
  rd_table_t                                                      table_out;

  assign r_mshr   = r_head.id[L2_MSHR_W-1:0];
  assign r_mask   = rq_mask_r[r_mshr][0];
  assign r_sector = rd_sector_r[r_mshr];
  assign r_wanted = r_mask[r_sector];
  assign r_last   = r_sector == highest_sector(r_mask);
  assign m_mshr   = i_mrd.mshr;

  // Sectors between requested ones arrive in the burst and are dropped
  assign r_take   = r_valid && (!r_wanted || i_fill_space[r_sector]);
  assign r_end    = r_take && r_last;
  assign o_r_take = r_take;

  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) begin
      rd_flight[m] = '0;
      for (int q = 0; q < RQ_DEPTH; q++) begin
        if (RQ_CNT_W'(q) < rq_cnt_r[m]) rd_flight[m] = rd_flight[m] | rq_mask_r[m][q];
      end
    end
  end

  // The new read is the oldest when the ID has none left after this cycle
  assign m_first = (rq_cnt_r[m_mshr] == '0) ||
      ((rq_cnt_r[m_mshr] == RQ_CNT_W'(1)) && r_end && (r_mshr == m_mshr));
  assign m_slot = RQ_IDX_W'(rq_cnt_r[m_mshr] - RQ_CNT_W'(r_end && (r_mshr == m_mshr)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < L2_MSHRS; m++) rq_cnt_r[m] <= '0;
    end else begin
      for (int m = 0; m < L2_MSHRS; m++) begin
        rq_cnt_r[m] <= rq_cnt_r[m] + RQ_CNT_W'(mrd_take && (int'(m_mshr) == m)) -
            RQ_CNT_W'(r_end && (int'(r_mshr) == m));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) rd_sector_r[r_mshr] <= r_sector + 1'b1;
    if (r_end) begin
      for (int q = 0; q < RQ_DEPTH - 1; q++) rq_mask_r[r_mshr][q] <= rq_mask_r[r_mshr][q+1];
      rd_sector_r[r_mshr] <= lowest_sector(rq_mask_r[r_mshr][1]);
    end
    if (mrd_take) begin
      rd_dirty_r[m_mshr] <= (rd_dirty_r[m_mshr] & ~i_mrd.sector_mask) | i_mrd.dirty_mask;
      if (m_first) begin
        rq_mask_r[m_mshr][0] <= i_mrd.sector_mask;
        rd_sector_r[m_mshr]  <= lowest_sector(i_mrd.sector_mask);
      end else begin
        rq_mask_r[m_mshr][m_slot] <= i_mrd.sector_mask;
      end
    end
  end

  // Line and row are the same for every read of an MSHR, so only its first
  // read writes them and the row is never written while a beat reads it
  assign table_in = '{line: i_mrd.line, row: i_mrd.row};

  pbl_sram_2p #(
      .DEPTH(L2_MSHRS),
      .WIDTH(TABLE_W)
  ) u_rd_table (
      .i_clk  (i_clk),
      .i_ren  (r_take),
      .i_raddr(r_mshr),
      .o_rdata(table_out),
      .i_wen  (mrd_take && (rq_cnt_r[m_mshr] == '0)),
      .i_waddr(m_mshr),
      .i_wdata(table_in)
  );

  // ---------------------------------------------------------------------------
  // Beat to its bank, once the table row is read
  // ---------------------------------------------------------------------------
  logic                    r1_valid_r;
  logic [SECTOR_IDX_W-1:0] r1_sector_r;
  logic [   L2_MSHR_W-1:0] r1_mshr_r;
  logic                    r1_err_r;
  logic                    r1_dirty_r;
  logic                    r1_end_r;
  logic [    SECTOR_W-1:0] r1_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r1_end_r   <= 1'b0;
    end else begin
      r1_valid_r <= r_take && r_wanted;
      r1_end_r   <= r_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      r1_sector_r <= r_sector;
      r1_mshr_r   <= r_mshr;
      r1_err_r    <= r_head.resp[1];
      r1_dirty_r  <= rd_dirty_r[r_mshr][r_sector];
      r1_data_r   <= r_head.data;
    end
  end

  assign o_fill_valid    = r1_valid_r;
  assign o_fill.sector   = r1_sector_r;
  assign o_fill.mshr     = r1_mshr_r;
  assign o_fill.err      = r1_err_r;
  assign o_fill.row      = table_out.row;
  assign o_fill.line     = table_out.line;
  assign o_fill.dirty    = r1_dirty_r;
  assign o_fill.data     = r1_data_r;

  assign o_rd_err        = r1_valid_r && r1_err_r;

  // The last beat of a read always carries a requested sector, so the read
  // is counted done one cycle ahead of that sector's bank fill
  assign o_rd_done_valid = r1_end_r;
  assign o_rd_done_mshr  = r1_mshr_r;
  assign o_rd_err_addr   = {table_out.line, r1_sector_r, SECTOR_OFF_W'(0)};

  // ===========================================================================
  // Write address channel
  // ===========================================================================
  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic      aw_empty;
  logic      aw_full;
  logic      aw_fire;
  wjob_t     wjob_head;
  logic      wjob_empty;
  logic      wjob_full;

  always_comb begin
    aw_in.ax.id    = i_wr.id;
    aw_in.ax.addr  = {i_wr.line, lowest_sector(i_wr.sector_mask), SECTOR_OFF_W'(0)};
    aw_in.ax.len   = 8'(highest_sector(i_wr.sector_mask) - lowest_sector(i_wr.sector_mask));
    aw_in.ax.size  = AXI_SIZE_32B;
    aw_in.ax.burst = AXI_BURST_INCR;
    aw_in.job.idx  = i_wr.idx;
    aw_in.job.low  = lowest_sector(i_wr.sector_mask);
    aw_in.job.high = highest_sector(i_wr.sector_mask);
    aw_in.job.mask = i_wr.sector_mask;
  end

  assign o_wr_ready = !aw_full && i_rst_n;

  pbl_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AX_DEPTH)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_wr_valid && o_wr_ready),
      .i_data (aw_in),
      .i_pop  (aw_fire),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (aw_full),
      .o_count()
  );

  // The W beats of a burst start only after its AW handshake
  assign o_mem_awvalid = !aw_empty && !wjob_full && i_rst_n;
  assign o_mem_aw      = aw_head.ax;
  assign aw_fire       = o_mem_awvalid && i_mem_awready;

  // ===========================================================================
  // Write data channel
  // ===========================================================================
  logic                        wjob_pop;
  logic                        w_started_r;
  logic     [SECTOR_IDX_W-1:0] w_next_r;
  logic     [SECTOR_IDX_W-1:0] w_sector;
  logic                        w_issue;
  logic                        w_inflight_r;
  logic                        w_inflight_want_r;
  logic                        w_inflight_last_r;
  logic     [   WBB_IDX_W-1:0] w_inflight_idx_r;
  logic     [  WOUT_CNT_W-1:0] wout_count;
  logic                        wout_empty;
  logic                        wout_full;
  w_entry_t                    wout_in;
  w_entry_t                    wout_head;

  pbl_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(WJOB_DEPTH)
  ) u_wjob (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_data (aw_head.job),
      .i_pop  (wjob_pop),
      .o_data (wjob_head),
      .o_empty(wjob_empty),
      .o_full (wjob_full),
      .o_count()
  );

  assign w_sector = w_started_r ? w_next_r : wjob_head.low;
  assign w_issue  = !wjob_empty
                 && ((wout_count + WOUT_CNT_W'(w_inflight_r)) < WOUT_CNT_W'(WOUT_DEPTH));
  assign wjob_pop = w_issue && (w_sector == wjob_head.high);

  assign o_wbb_rd_en = w_issue;
  assign o_wbb_rd_sector = w_sector;
  assign o_wbb_rd_idx = wjob_head.idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_started_r  <= 1'b0;
      w_inflight_r <= 1'b0;
    end else begin
      w_inflight_r <= w_issue;
      if (wjob_pop) begin
        w_started_r <= 1'b0;
      end else if (w_issue) begin
        w_started_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_issue) begin
      w_next_r          <= w_sector + 1'b1;
      w_inflight_want_r <= wjob_head.mask[w_sector];
      w_inflight_last_r <= wjob_pop;
      w_inflight_idx_r  <= wjob_head.idx;
    end
  end

  // Sectors inside the burst that were not evicted go out with no strobes
  assign wout_in.beat.data = w_inflight_want_r ? i_wbb_rd_data : '0;
  assign wout_in.beat.strb = w_inflight_want_r ? i_wbb_rd_mask : '0;
  assign wout_in.beat.last = w_inflight_last_r;
  assign wout_in.idx       = w_inflight_idx_r;

  pbl_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(WOUT_DEPTH),
      .CNT_W(WOUT_CNT_W)
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_inflight_r),
      .i_data (wout_in),
      .i_pop  (o_mem_wvalid && i_mem_wready),
      .o_data (wout_head),
      .o_empty(wout_empty),
      .o_full (wout_full),
      .o_count(wout_count)
  );

  assign o_mem_wvalid = !wout_empty && i_rst_n;
  assign o_mem_w      = wout_head.beat;
  assign o_sent_valid = o_mem_wvalid && i_mem_wready && wout_head.beat.last;
  assign o_sent_idx   = wout_head.idx;

  // ===========================================================================
  // Write response channel
  // ===========================================================================
  assign o_mem_bready = i_rst_n;
  assign o_b_valid    = i_mem_bvalid;
  assign o_b_id       = i_mem_b.id;
  assign o_b_err      = i_mem_b.resp[1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_mem_arvalid && !i_mem_arready) |=> (o_mem_arvalid && $stable(
      o_mem_ar
  )));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_mem_awvalid && !i_mem_awready) |=> (o_mem_awvalid && $stable(
      o_mem_aw
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_mem_wvalid && !i_mem_wready) |=> (o_mem_wvalid && $stable(
      o_mem_w
  )));
  a_mrd_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mrd_valid |-> ((i_mrd.sector_mask != '0) && ((i_mrd.dirty_mask & ~i_mrd.sector_mask) == '0)));
  a_mrd_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mrd_take |-> ((int'(i_mrd.mshr) < L2_MSHRS) && (int'(rq_cnt_r[m_mshr]) < RQ_DEPTH)));
  a_one_read_per_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mrd_take |-> ((rd_flight[m_mshr] & i_mrd.sector_mask) == '0));
  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rvalid |-> ((int'(i_mem_r.id) < L2_MSHRS)
      && (rq_cnt_r[i_mem_r.id[L2_MSHR_W-1:0]] != '0)));
  a_r_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> (rq_cnt_r[r_mshr] != '0));
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> (r_head.last == r_last));
  a_r_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_mem_rvalid && o_mem_rready) |-> !r_full);
  a_r_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mem_rready);
  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_mem_arvalid || o_mem_awvalid || o_mem_wvalid));
  a_b_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_bvalid |-> (int'(i_mem_b.id) < PW_DEPTH));
  a_wout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_inflight_r |-> !wout_full);
`endif

endmodule
