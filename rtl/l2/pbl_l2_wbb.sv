// =============================================================================
// pbl_l2_wbb.sv
// Write-back buffer and pending-write table
// =============================================================================

module pbl_l2_wbb
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Allocation from T4
    input  logic                                            i_alloc_valid,
    input  wb_alloc_t                                       i_alloc,
    output logic        [   WBB_IDX_W-1:0]                  o_alloc_idx,
    output logic        [     WBB_IDX_W:0]                  o_free_cnt,
    // Eviction data from the banks
    input  logic        [  NUM_SECTOR-1:0]                  i_evict_valid,
    input  evict_beat_t [  NUM_SECTOR-1:0]                  i_evict,
    // Pending-write lookups, line at T1 and T3, hit at T2 and T3
    input  logic        [             1:0][LINE_ADDR_W-1:0] i_pw_line,
    output logic        [             1:0]                  o_pw_hit,
    output logic                                            o_pw_release,
    output logic        [    PW_DEPTH-1:0]                  o_pw_valid,
    // Write-back requests to the memory port
    output logic                                            o_wr_valid,
    output wr_req_t                                         o_wr,
    input  logic                                            i_wr_ready,
    // Beat data reads
    input  logic                                            i_rd_en,
    input  logic        [SECTOR_IDX_W-1:0]                  i_rd_sector,
    input  logic        [   WBB_IDX_W-1:0]                  i_rd_idx,
    output logic        [    SECTOR_W-1:0]                  o_rd_data,
    output logic        [SECTOR_BYTES-1:0]                  o_rd_mask,
    // Last W beat accepted
    input  logic                                            i_sent_valid,
    input  logic        [   WBB_IDX_W-1:0]                  i_sent_idx,
    // Write responses
    input  logic                                            i_b_valid,
    input  logic        [    MEM_ID_W-1:0]                  i_b_id,
    input  logic                                            i_b_err,
    // Status
    output logic        [  NUM_BUCKET-1:0]                  o_bucket_busy,
    output logic                                            o_wr_err,
    output logic        [        PA_W-1:0]                  o_wr_err_addr
);

  localparam int PW_IDX_W = $clog2(PW_DEPTH);

  // ===========================================================================
  // Write-back entries
  // ===========================================================================
  logic    [  WBB_DEPTH-1:0]                  wb_valid_r;
  logic    [  WBB_DEPTH-1:0]                  wb_queued_r;
  logic    [  WBB_DEPTH-1:0][LINE_ADDR_W-1:0] wb_line_r;
  logic    [  WBB_DEPTH-1:0][ NUM_SECTOR-1:0] wb_expect_r;
  logic    [  WBB_DEPTH-1:0][ NUM_SECTOR-1:0] wb_arrived_r;
  logic    [  WBB_DEPTH-1:0][   PW_IDX_W-1:0] wb_pw_r;
  logic    [    WBB_IDX_W:0]                  wb_free_r;
  logic    [  WBB_DEPTH-1:0]                  wb_ready;
  logic    [  WBB_DEPTH-1:0]                  wb_grant;
  logic    [  WBB_IDX_W-1:0]                  wb_grant_idx;
  logic                                       wb_any_ready;
  logic                                       wr_load;
  logic                                       wr_valid_r;
  wr_req_t                                    wr_r;

  // ===========================================================================
  // Pending writes
  // ===========================================================================
  logic    [   PW_DEPTH-1:0]                  pw_valid_r;
  logic    [   PW_DEPTH-1:0][LINE_ADDR_W-1:0] pw_line_r;
  logic    [   PW_DEPTH-1:0][   BUCKET_W-1:0] pw_bucket_r;
  logic    [     PW_IDX_W:0]                  pw_free_r;
  logic    [   PW_DEPTH-1:0]                  pw_next_r;
  logic    [   PW_DEPTH-1:0]                  pw_next_nxt;
  logic    [   PW_DEPTH-1:0]                  pw_busy_taken;
  logic    [   PW_IDX_W-1:0]                  pw_alloc_idx;
  logic    [   PW_IDX_W-1:0]                  b_idx;
  logic    [   PW_DEPTH-1:0]                  pw_valid_nxt;
  logic    [   PW_DEPTH-1:0]                  pw_alloc_vec;
  logic    [   PW_DEPTH-1:0]                  pw_clear_vec;

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================
  logic    [LINE_ADDR_W-1:0]                  t2_line_r;
  logic    [   PW_DEPTH-1:0]                  t2_match_nxt;
  logic    [   PW_DEPTH-1:0]                  t2_match_r;
  logic    [   PW_DEPTH-1:0]                  t3_match_nxt;
  logic    [   PW_DEPTH-1:0]                  t3_match_r;
  logic                                       t1_alloc_match;
  logic                                       t2_alloc_match;

  // ---------------------------------------------------------------------------
  // Free entry search
  // ---------------------------------------------------------------------------
  always_comb begin
    o_alloc_idx = '0;
    for (int entry = WBB_DEPTH - 1; entry >= 0; entry--) begin
      if (!wb_valid_r[entry]) o_alloc_idx = WBB_IDX_W'(entry);
    end
  end

  // The next pending-write entry is picked one cycle ahead as a one-hot
  // register, so allocation decodes nothing. An entry released by a B is
  // offered from the cycle after it leaves the table, and pw_free_r counts it
  // from then on.
  assign pw_busy_taken = pw_valid_r | pw_next_r;
  assign pw_next_nxt   = i_alloc_valid ? (~pw_busy_taken & (pw_busy_taken + PW_DEPTH'(1)))
                                       : (~pw_valid_r & (pw_valid_r + PW_DEPTH'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_next_r <= PW_DEPTH'(1);
    end else begin
      pw_next_r <= pw_next_nxt;
    end
  end

  always_comb begin
    pw_alloc_idx = '0;
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      pw_alloc_idx = pw_alloc_idx | (pw_next_r[entry] ? PW_IDX_W'(entry) : '0);
    end
  end

  // Both tables must have room, so the smaller count is reported
  assign o_pw_valid = pw_valid_r;

  assign o_free_cnt = (pw_free_r < (PW_IDX_W + 1)'(wb_free_r)) ? (WBB_IDX_W + 1)'(pw_free_r) : wb_free_r;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  assign b_idx = i_b_id[PW_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r   <= '0;
      wb_queued_r  <= '0;
      wb_arrived_r <= '0;
      wb_free_r    <= (WBB_IDX_W + 1)'(WBB_DEPTH);
      pw_valid_r   <= '0;
      pw_free_r    <= (PW_IDX_W + 1)'(PW_DEPTH);
    end else begin
      if (wr_load) wb_queued_r <= wb_queued_r | wb_grant;
      if (i_alloc_valid) begin
        wb_valid_r[o_alloc_idx]   <= 1'b1;
        wb_queued_r[o_alloc_idx]  <= 1'b0;
        wb_arrived_r[o_alloc_idx] <= '0;
      end
      for (int bank = 0; bank < NUM_SECTOR; bank++) begin
        if (i_evict_valid[bank]) wb_arrived_r[i_evict[bank].idx][bank] <= 1'b1;
      end
      if (i_sent_valid) wb_valid_r[i_sent_idx] <= 1'b0;
      pw_valid_r <= pw_valid_nxt;
      wb_free_r  <= wb_free_r - (WBB_IDX_W + 1)'(i_alloc_valid) + (WBB_IDX_W + 1)'(i_sent_valid);
      pw_free_r  <= pw_free_r - (PW_IDX_W + 1)'(i_alloc_valid) + (PW_IDX_W + 1)'(o_pw_release);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      wb_line_r[o_alloc_idx]   <= i_alloc.line;
      wb_expect_r[o_alloc_idx] <= i_alloc.sector_mask;
      wb_pw_r[o_alloc_idx]     <= pw_alloc_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      if (pw_alloc_vec[entry]) begin
        pw_line_r[entry]   <= i_alloc.line;
        pw_bucket_r[entry] <= i_alloc.bucket;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  // The line is looked up at T1 (port 0) and the per-entry matches ride with
  // the operation to T3, so the hit leaves from a register. The tag pipeline
  // never stalls between T1 and T3, so the line at T3 (port 1) is the line
  // seen two cycles earlier. Each stage applies the allocation and release of
  // its cycle, which keeps the matches equal to a compare against the table
  // at T2 and T3.
  always_comb begin
    pw_alloc_vec = i_alloc_valid ? pw_next_r : '0;
    pw_clear_vec = '0;
    if (i_b_valid) pw_clear_vec[b_idx] = 1'b1;
  end

  assign pw_valid_nxt   = (pw_valid_r | pw_alloc_vec) & ~pw_clear_vec;

  assign t1_alloc_match = i_alloc.line == i_pw_line[0];
  assign t2_alloc_match = i_alloc.line == t2_line_r;

  always_comb begin
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      t2_match_nxt[entry] = pw_valid_nxt[entry] &&
          (pw_alloc_vec[entry] ? t1_alloc_match : (pw_line_r[entry] == i_pw_line[0]));
      t3_match_nxt[entry] = pw_valid_nxt[entry] &&
          (pw_alloc_vec[entry] ? t2_alloc_match : t2_match_r[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_match_r <= '0;
      t3_match_r <= '0;
    end else begin
      t2_match_r <= t2_match_nxt;
      t3_match_r <= t3_match_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    t2_line_r <= i_pw_line[0];
  end

  assign o_pw_hit[0] = |t2_match_r;
  assign o_pw_hit[1] = |t3_match_r;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    o_bucket_busy = '0;
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      if (pw_valid_r[entry]) o_bucket_busy[pw_bucket_r[entry]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pw_release <= 1'b0;
      o_wr_err     <= 1'b0;
    end else begin
      o_pw_release <= i_b_valid;
      o_wr_err     <= i_b_valid && i_b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) o_wr_err_addr <= {pw_line_r[b_idx], LINE_OFF_W'(0)};
  end

  // ===========================================================================
  // Complete entries to the memory port
  // ===========================================================================
  // The granted entry is copied into a request register, so the memory port
  // takes it from a flop.
  for (genvar entry = 0; entry < WBB_DEPTH; entry++) begin : g_ready
    assign wb_ready[entry] = wb_valid_r[entry] && !wb_queued_r[entry]
                          && (wb_arrived_r[entry] == wb_expect_r[entry]);
  end

  pbl_rr_arb #(
      .N    (WBB_DEPTH),
      .IDX_W(WBB_IDX_W)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wb_ready),
      .i_advance  (wr_load),
      .o_grant    (wb_grant),
      .o_grant_idx(wb_grant_idx),
      .o_valid    (wb_any_ready)
  );

  assign wr_load = wb_any_ready && (!wr_valid_r || i_wr_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (wr_load) begin
      wr_valid_r <= 1'b1;
    end else if (i_wr_ready) begin
      wr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_r.idx         <= wb_grant_idx;
      wr_r.line        <= wb_line_r[wb_grant_idx];
      wr_r.sector_mask <= wb_expect_r[wb_grant_idx];
      wr_r.id          <= MEM_ID_W'(wb_pw_r[wb_grant_idx]);
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr       = wr_r;

  // ===========================================================================
  // Line data, one RAM per sector
  // ===========================================================================
  logic [  NUM_SECTOR-1:0][SECTOR_BYTES+SECTOR_W-1:0] sector_rdata;
  logic [SECTOR_IDX_W-1:0]                            rd_sector_r;

  for (genvar sector = 0; sector < NUM_SECTOR; sector++) begin : g_data
    pbl_sram_2p #(
        .DEPTH(WBB_DEPTH),
        .WIDTH(SECTOR_BYTES + SECTOR_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (i_rd_en && (i_rd_sector == SECTOR_IDX_W'(sector))),
        .i_raddr(i_rd_idx),
        .o_rdata(sector_rdata[sector]),
        .i_wen  (i_evict_valid[sector]),
        .i_waddr(i_evict[sector].idx),
        .i_wdata({i_evict[sector].mask, i_evict[sector].data})
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_sector_r <= i_rd_sector;
  end

  assign {o_rd_mask, o_rd_data} = sector_rdata[rd_sector_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> (o_free_cnt != '0));
  a_alloc_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (i_alloc.sector_mask != '0));
  logic alloc_dup;

  always_comb begin
    alloc_dup = 1'b0;
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      if (pw_valid_r[entry] && (pw_line_r[entry] == i_alloc.line)) alloc_dup = 1'b1;
    end
  end

  // A line is never written back twice at once, because T1 and T3 park on a hit
  a_alloc_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !alloc_dup);
  // The T3 line must be the T1 line of two cycles earlier
  logic [1:0] past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= '0;
    else past_valid_r <= {past_valid_r[0], 1'b1};
  end

  logic ref_hit;

  always_comb begin
    ref_hit = 1'b0;
    for (int entry = 0; entry < PW_DEPTH; entry++) begin
      if (pw_valid_r[entry] && (pw_line_r[entry] == i_pw_line[1])) ref_hit = 1'b1;
    end
  end

  a_lookup_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r[1] |-> (i_pw_line[1] == $past(
      i_pw_line[0], 2
  )));
  a_lookup_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pw_hit[1] == ref_hit);
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> (pw_valid_r[b_idx] && (i_b_id < MEM_ID_W'(PW_DEPTH))));
  a_sent_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sent_valid |-> (wb_valid_r[i_sent_idx] && wb_queued_r[i_sent_idx]));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wb_free_r) == (WBB_DEPTH - $countones(
      wb_valid_r
  )));
  a_pw_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(pw_free_r) + int'(o_pw_release)) == (PW_DEPTH - $countones(
      pw_valid_r
  )));
  a_pw_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pw_next_r
  ) && ((pw_next_r & pw_valid_r) == '0) && ((pw_next_r != '0) == (pw_free_r != '0)));
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      o_wr
  )));
  a_wr_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> (wb_valid_r[o_wr.idx] && wb_queued_r[o_wr.idx]));
  for (genvar bank = 0; bank < NUM_SECTOR; bank++) begin : g_evict_check
    a_evict_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_evict_valid[bank] |-> (wb_valid_r[i_evict[bank].idx]
        && wb_expect_r[i_evict[bank].idx][bank] && !wb_arrived_r[i_evict[bank].idx][bank]));
  end
`endif

endmodule
