// =============================================================================
// pbl_l2_mshr_table.sv
// Slice MSHR entry states, replay queues and memory reads
// =============================================================================

module pbl_l2_mshr_table
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int NUM_MSHR = L2_MSHRS,
    parameter int MSHR_W   = $clog2(NUM_MSHR)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    output logic       [  NUM_MSHR-1:0]             o_busy,
    // Resources
    output logic       [    MSHR_W-1:0]             o_free_idx,
    output logic       [      MSHR_W:0]             o_free_cnt,
    output logic       [  NUM_PART-1:0][  MSHR_W:0] o_part_cnt,
    output logic                                    o_freed,
    // Commands from T4; the line and the way are kept by the lines
    input  logic                                    i_cmd_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  mshr_cmd_t                               i_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    i_cmd_direct,
    input  logic                                    i_tok_arrive,
    // Stream state for the lists, all from flops except the marks
    output logic                                    o_start,
    output logic                                    o_cur_valid,
    output logic       [    MSHR_W-1:0]             o_cur_idx,
    output logic                                    o_staged,
    output logic       [    MSHR_W-1:0]             o_staged_idx,
    output logic       [  NUM_MSHR-1:0]             o_mark_set,
    input  logic                                    i_cur_ptr_valid,
    input  logic       [  NUM_MSHR-1:0]             i_count_one,
    // Staged target toward T0
    output logic                                    o_stage_valid,
    output logic       [    MSHR_W-1:0]             o_stage_idx,
    output logic       [NUM_SECTOR-1:0]             o_stage_arrived,
    output logic       [NUM_SECTOR-1:0]             o_stage_err,
    output logic       [NUM_SECTOR-1:0]             o_stage_done,
    output logic                                    o_stage_hc,
    output logic                                    o_stage_mark,
    input  logic                                    i_stage_accept,
    // Memory reads and fills; the lines look up the head read themselves
    output logic       [    MSHR_W-1:0]             o_read_idx,
    output logic                                    o_mrd_valid,
    output logic       [    MSHR_W-1:0]             o_mrd_idx,
    output logic       [NUM_SECTOR-1:0]             o_mrd_fetch,
    output logic       [NUM_SECTOR-1:0]             o_mrd_dirty,
    output logic                                    o_mrd_hc,
    output logic                                    o_hc_wait,
    input  logic                                    i_mrd_ready,
    input  logic       [           1:0]             i_rd_done_valid,
    input  logic       [           1:0][MSHR_W-1:0] i_rd_done_mshr,
    input  logic                                    i_fill_valid,
    input  fill_done_t                              i_fill
);

  localparam int QCNT_W = $clog2(NUM_MSHR + 1);
  localparam int RCNT_W = $clog2(NUM_SECTOR + 1);

  typedef enum logic [1:0] {
    MS_IDLE   = 2'd0,
    MS_FETCH  = 2'd1,
    MS_WAIT   = 2'd2,
    MS_STREAM = 2'd3
  } mshr_state_e;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  mshr_state_e [  NUM_MSHR-1:0]                 state_r;
  logic        [  NUM_MSHR-1:0][    PART_W-1:0] part_r;
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] fetch_r;
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] dirty_r;
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] arrived_r;
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] err_r;
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] done_r;
  logic        [  NUM_MSHR-1:0]                 busy;

  // Reads: sectors granted and not yet sent, and reads in flight
  logic        [  NUM_MSHR-1:0][NUM_SECTOR-1:0] pend_r;
  logic        [  NUM_MSHR-1:0][    RCNT_W-1:0] rd_cnt_r;

  // Host-coherent state: the fetch is a write-through or host atomic, the
  // line is host-coherent, and a SYS_ACQ token has marked the MSHR
  logic        [  NUM_MSHR-1:0]                 direct_r;
  logic        [  NUM_MSHR-1:0]                 hc_r;
  logic        [  NUM_MSHR-1:0]                 mark_r;
  logic        [  NUM_MSHR-1:0]                 mark_set;
  logic        [  NUM_MSHR-1:0]                 mark_now;

  // Free slots and counts
  logic        [    MSHR_W-1:0]                 free_idx_r;
  logic        [    MSHR_W-1:0]                 mshr_pick;
  logic        [    MSHR_W-1:0]                 pick_any;
  logic        [    MSHR_W-1:0]                 pick_other;
  logic        [  NUM_MSHR-1:0]                 pick_vec       [2];
  logic        [    MSHR_W-1:0]                 pick_idx       [2];
  logic        [      MSHR_W:0]                 free_cnt_r;
  logic        [  NUM_PART-1:0][      MSHR_W:0] part_cnt_r;

  // Command decode
  logic                                         cmd_alloc;
  logic                                         cmd_join;
  logic                                         cmd_pop;
  logic                                         cmd_rearm;
  logic                                         cmd_again;
  logic                                         cmd_stop;
  logic        [    MSHR_W-1:0]                 cmd_idx;
  logic        [    MSHR_W-1:0]                 cmd_mshr;
  logic                                         pop_last;
  logic                                         free_now;
  logic        [    PART_W-1:0]                 free_part;

  // Widening
  logic                                         widen_open;
  logic        [NUM_SECTOR-1:0]                 grant;
  logic                                         widen;
  logic                                         widen_push_r;
  logic        [    MSHR_W-1:0]                 widen_idx_r;

  // Staging
  logic                                         stage_valid_r;
  logic        [    MSHR_W-1:0]                 stage_idx_r;
  logic                                         stage_first_r;
  logic                                         stage_load;
  logic                                         stage_free;
  logic                                         stage_drop;
  logic                                         take_ready;
  logic                                         prefer_ready_r;
  logic        [    MSHR_W-1:0]                 start_idx;
  logic                                         start_stream;
  logic                                         start_fill;
  logic                                         start_r;
  logic                                         next_stream;

  // Stream of the MSHR whose targets replay back to back
  logic                                         cur_valid_r;
  logic        [    MSHR_W-1:0]                 cur_idx_r;
  logic                                         cur_stop;
  logic                                         cur_end;
  logic                                         cur_release;
  logic                                         requeue;
  logic        [  NUM_MSHR-1:0]                 release_r;
  logic                                         ready_push;
  logic                                         ready_pop;
  logic        [    MSHR_W-1:0]                 ready_head;
  logic                                         ready_empty;
  logic                                         ready_full;
  logic                                         again_push;
  logic                                         again_pop;
  logic        [    MSHR_W-1:0]                 again_head;
  logic                                         again_empty;
  logic                                         again_full;
  logic        [    QCNT_W-1:0]                 ready_count;
  logic        [    QCNT_W-1:0]                 again_count;

  // Memory read queues: first reads and widening reads
  logic                                         mrdq_push;
  logic        [    MSHR_W-1:0]                 mrdq_head;
  logic                                         mrdq_empty;
  logic                                         mrdq_full;
  logic                                         mrdq_pop;
  logic                                         wideq_push;
  logic        [    MSHR_W-1:0]                 wideq_head;
  logic                                         wideq_empty;
  logic                                         wideq_full;
  logic                                         wideq_pop;
  logic                                         take_wide;
  logic                                         prefer_wide_r;
  logic                                         issue;
  logic        [    MSHR_W-1:0]                 issue_idx;
  logic                                         mrd_want;
  logic                                         mrd_free;

  // Read request toward the memory port
  logic                                         mrd_valid_r;
  logic        [    MSHR_W-1:0]                 mrd_idx_r;
  logic        [NUM_SECTOR-1:0]                 mrd_fetch_r;
  logic        [NUM_SECTOR-1:0]                 mrd_dirty_r;
  logic                                         mrd_hc_r;

  // Fill of this cycle; the port fields keep the full-size widths
  logic        [    MSHR_W-1:0]                 fill_idx;
  logic        [NUM_SECTOR-1:0]                 fill_mask;
  logic                                         fill_full;
  logic                                         fill_last;

  assign cmd_mshr = MSHR_W'(i_cmd.mshr);
  assign fill_idx = MSHR_W'(i_fill.mshr);

  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_busy
    assign busy[m] = (state_r[m] != MS_IDLE);
  end

  assign o_busy = busy;

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  // Free slots are found one cycle ahead, skipping the slot taken now, so
  // that T4 uses a registered index. Both candidates come from flops, and the
  // command decode only selects between them.

  // Lowest free slot, zero when none is free
  assign pick_vec[0] = ~busy;
  assign pick_vec[1] = ~busy & ~(NUM_MSHR'(1) << free_idx_r);

  for (genvar tree = 0; tree < 2; tree++) begin : g_pick
    pbl_lowest_set #(
        .N    (NUM_MSHR),
        .IDX_W(MSHR_W)
    ) u_pick (
        .i_vec  (pick_vec[tree]),
        .o_valid(),
        .o_idx  (pick_idx[tree])
    );
  end

  assign pick_any   = pick_idx[0];
  assign pick_other = pick_idx[1];

  assign mshr_pick  = cmd_alloc ? pick_other : pick_any;

  always_ff @(posedge i_clk) begin
    free_idx_r <= mshr_pick;
  end

  assign o_free_idx = free_idx_r;
  assign o_free_cnt = free_cnt_r;
  assign o_part_cnt = part_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r <= (MSHR_W + 1)'(NUM_MSHR);
      part_cnt_r <= '0;
    end else begin
      if (cmd_alloc) begin
        free_cnt_r             <= free_cnt_r - 1'b1;
        part_cnt_r[i_cmd.part] <= part_cnt_r[i_cmd.part] + 1'b1;
      end
      if (free_now) begin
        free_cnt_r            <= free_cnt_r + 1'b1;
        part_cnt_r[free_part] <= part_cnt_r[free_part] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  assign cmd_alloc = i_cmd_valid && (i_cmd.kind == MCMD_ALLOC);
  assign cmd_join  = i_cmd_valid && (i_cmd.kind == MCMD_JOIN);
  assign cmd_pop   = i_cmd_valid && (i_cmd.kind == MCMD_POP);
  assign cmd_rearm = i_cmd_valid && (i_cmd.kind == MCMD_REARM);
  assign cmd_again = i_cmd_valid && (i_cmd.kind == MCMD_AGAIN);
  assign cmd_stop  = cmd_again || cmd_rearm;
  assign cmd_idx   = cmd_alloc ? free_idx_r : cmd_mshr;
  assign pop_last  = i_count_one[cmd_mshr];
  assign free_now  = cmd_pop && pop_last;
  assign free_part = part_r[cmd_mshr];
  assign o_freed   = free_now;

  // ---------------------------------------------------------------------------
  // Widening
  // ---------------------------------------------------------------------------
  // A join passes the sectors it needs that are not valid. Only sectors
  // outside the fetch mask are granted, and none once a beat of this cycle
  // completes the mask, so no sector is read twice and no read is left in
  // flight after completion.
  always_comb begin
    fill_mask = arrived_r[fill_idx];
    fill_mask[i_fill.sector] = 1'b1;
  end

  assign fill_full = i_fill_valid && (state_r[fill_idx] == MS_FETCH) &&
      ((fill_mask & fetch_r[fill_idx]) == fetch_r[fill_idx]);
  assign fill_last = fill_full && (rd_cnt_r[fill_idx] == '0);

  assign widen_open = cmd_join && (state_r[cmd_mshr] == MS_FETCH) && !direct_r[cmd_mshr] &&
      !mark_r[cmd_mshr] && !(fill_full && (fill_idx == cmd_mshr));
  assign grant = widen_open ? (i_cmd.fetch & ~fetch_r[cmd_mshr]) : '0;
  assign widen = (grant != '0);

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHR; m++) state_r[m] <= MS_IDLE;
    end else begin
      // Fills
      if (fill_last) state_r[fill_idx] <= MS_WAIT;

      // Stream start
      if (start_stream) state_r[start_idx] <= MS_STREAM;

      // T4 results
      if (cmd_alloc) state_r[cmd_idx] <= MS_FETCH;
      if (cmd_rearm) state_r[cmd_idx] <= MS_FETCH;
      if (cmd_again || requeue) state_r[cmd_idx] <= MS_WAIT;
      if (free_now) state_r[cmd_idx] <= MS_IDLE;
    end
  end

  // A grant names only sectors outside the fetch mask, so it never meets the
  // sector of a fill beat of this cycle
  always_ff @(posedge i_clk) begin
    if (cmd_alloc) begin
      part_r[cmd_idx]    <= i_cmd.part;
      fetch_r[cmd_idx]   <= i_cmd.fetch;
      dirty_r[cmd_idx]   <= i_cmd.dirty;
      arrived_r[cmd_idx] <= '0;
      err_r[cmd_idx]     <= '0;
      done_r[cmd_idx]    <= '0;
    end
    if (cmd_rearm) begin
      fetch_r[cmd_idx]   <= i_cmd.fetch;
      dirty_r[cmd_idx]   <= i_cmd.dirty;
      // Host-coherent: only the new fetch may install, because a SYS_ACQ walk
      // can have dropped sectors that arrived earlier
      arrived_r[cmd_idx] <= '0;
      done_r[cmd_idx]    <= i_cmd.done;
      // A sector fetched again drops its old read error, so a write-through
      // behind a failed ReadOnce reports only its own B response
      err_r[cmd_idx]     <= err_r[cmd_idx] & ~i_cmd.fetch;
    end
    if (widen) begin
      fetch_r[cmd_mshr] <= fetch_r[cmd_mshr] | grant;
      dirty_r[cmd_mshr] <= (dirty_r[cmd_mshr] & ~grant) | (grant & i_cmd.dirty);
      err_r[cmd_mshr]   <= err_r[cmd_mshr] & ~grant;
    end
    if (cmd_again) done_r[cmd_idx] <= i_cmd.done;
    if (cmd_pop) done_r[cmd_idx] <= '0;
    // A write-through or host atomic leaves no arrived sector and no error
    // behind, because neither installed data
    if (cmd_pop && direct_r[cmd_idx]) begin
      arrived_r[cmd_idx] <= '0;
      err_r[cmd_idx]     <= '0;
    end

    // Fills
    if (i_fill_valid) arrived_r[fill_idx] <= fill_mask;
    if (i_fill_valid && i_fill.err) err_r[fill_idx][i_fill.sector] <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Host-coherent state
  // ---------------------------------------------------------------------------
  // A SYS_ACQ token marks every host-coherent MSHR that reads or holds data
  // not yet installed. The mark stops the install only: the lists record how
  // many targets joined before the token, and those are still answered from
  // the marked data. A second token leaves the first one's count.
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      mark_set[m] = i_tok_arrive && hc_r[m] && !direct_r[m] && busy[m] && !mark_r[m];
    end
  end

  assign mark_now   = mark_r | mark_set;
  assign o_mark_set = mark_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= '0;
      hc_r     <= '0;
      mark_r   <= '0;
    end else begin
      mark_r <= mark_now;
      // The line keeps the attribute it was allocated with, whatever the
      // attribute of a target that fetches again
      if (cmd_alloc) hc_r[cmd_idx] <= i_cmd.hc;
      if (cmd_alloc || cmd_rearm) direct_r[cmd_idx] <= i_cmd_direct;
      // A write-through keeps the mark, because the targets behind it still
      // have only the marked read
      if (cmd_alloc || (cmd_rearm && !i_cmd_direct)) mark_r[cmd_idx] <= 1'b0;
      if (cmd_pop) direct_r[cmd_idx] <= 1'b0;
    end
  end

  // A SYS_ACQ answer waits until every marked read has returned its data
  always_comb begin
    o_hc_wait = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mark_r[m] && !direct_r[m] && (state_r[m] == MS_FETCH)) o_hc_wait = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay staging
  // ---------------------------------------------------------------------------
  // MSHRs that need T0 wait in two index queues, one filled by the last fill
  // of a fetch and one by replays that must start again. One MSHR at a time
  // streams its targets in list order, one per T0 slot, so the targets of a
  // line follow each other at the same-set rate. A target that cannot act
  // stops the stream; T4 squashes the later targets in flight and the MSHR
  // queues again or fetches, starting from that target.
  assign ready_push = fill_last;
  assign again_push = cmd_again || requeue;

  pbl_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(NUM_MSHR)
  ) u_readyq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ready_push && !start_fill),
      .i_data (fill_idx),
      .i_pop  (ready_pop),
      .o_data (ready_head),
      .o_empty(ready_empty),
      .o_full (ready_full),
      .o_count(ready_count)
  );

  pbl_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(NUM_MSHR)
  ) u_againq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (again_push),
      .i_data (cmd_idx),
      .i_pop  (again_pop),
      .o_data (again_head),
      .o_empty(again_empty),
      .o_full (again_full),
      .o_count(again_count)
  );

  // The stream ends when its MSHR frees, or stops on a target that must wait.
  // The lists compute the same terms from the same inputs.
  assign cur_stop = cur_valid_r && cmd_stop && (cmd_mshr == cur_idx_r);
  assign cur_end = cur_stop || (cur_valid_r && free_now && (cmd_mshr == cur_idx_r));

  // Stream release. Once the one target left in the list is staged, the next
  // MSHR may start. The released MSHR stays in MS_STREAM until T4 acts on
  // that target. A target that joins it in the meantime makes the pop not
  // the last, and the MSHR queues again.
  assign cur_release = cur_valid_r && !start_r && !cur_end && !i_cur_ptr_valid &&
      i_count_one[cur_idx_r] && !(cmd_join && (cmd_mshr == cur_idx_r));
  assign requeue = cmd_pop && !pop_last && release_r[cmd_mshr];

  // A staged target behind one that stops is dropped before T0 takes it
  assign stage_drop = stage_valid_r && cmd_stop && (cmd_mshr == stage_idx_r);
  assign stage_free = !stage_valid_r || i_stage_accept || stage_drop;

  // The two queues take turns when both hold work. With both empty, an MSHR
  // whose last sector arrives now starts at once. The start is registered,
  // and the lists read the head target in the next cycle, so no path runs
  // from the pop result of the lists through the table into the lists again.
  assign take_ready = !ready_empty && (again_empty || prefer_ready_r);
  assign start_fill   = ready_push && ready_empty && again_empty && stage_free &&
      (!cur_valid_r || cur_end || cur_release);
  assign start_idx = start_fill ? fill_idx : take_ready ? ready_head : again_head;
  assign start_stream = stage_free && (!cur_valid_r || cur_end || cur_release) &&
      (!(ready_empty && again_empty) || ready_push);
  assign next_stream = stage_free && cur_valid_r && !start_r && !cur_end && i_cur_ptr_valid;
  assign ready_pop = start_stream && !start_fill && take_ready;
  assign again_pop = start_stream && !start_fill && !take_ready;
  assign stage_load = start_r || next_stream;

  assign o_start = start_r;
  assign o_cur_valid = cur_valid_r;
  assign o_cur_idx = cur_idx_r;
  assign o_staged = stage_valid_r;
  assign o_staged_idx = stage_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_ready_r <= 1'b0;
    end else if (start_stream) begin
      prefer_ready_r <= !take_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      start_r     <= 1'b0;
    end else begin
      start_r <= start_stream;
      if (cur_end) cur_valid_r <= 1'b0;
      if (start_stream) cur_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_stream) cur_idx_r <= start_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      if (cmd_pop || cmd_stop) release_r[cmd_idx] <= 1'b0;
      if (start_stream && cur_release) release_r[cur_idx_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (stage_load) begin
      stage_valid_r <= 1'b1;
    end else if (i_stage_accept || stage_drop) begin
      stage_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      stage_idx_r   <= cur_idx_r;
      stage_first_r <= start_r;
    end
  end

  // Only the head target carries the sectors already answered. A
  // write-through or host atomic installs nothing and reports its sector done
  // to the head target. A marked MSHR passes its arrived sectors with the
  // mark, so that T3 answers the targets recorded before the token from them
  // and installs nothing.
  always_comb begin
    o_stage_valid   = stage_valid_r;
    o_stage_idx     = stage_idx_r;
    o_stage_arrived = arrived_r[stage_idx_r];
    o_stage_err     = err_r[stage_idx_r];
    o_stage_done    = stage_first_r ? done_r[stage_idx_r] : '0;
    o_stage_hc      = hc_r[stage_idx_r];
    o_stage_mark    = mark_now[stage_idx_r];
    if (direct_r[stage_idx_r]) o_stage_arrived = '0;
    if (direct_r[stage_idx_r] && stage_first_r) begin
      o_stage_done = done_r[stage_idx_r] | arrived_r[stage_idx_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Memory reads
  // ---------------------------------------------------------------------------
  // An MSHR with sectors to send stands once in one of the two queues. A
  // widening that finds sectors already waiting adds to them, and one that
  // finds none queues its MSHR a cycle after the grant. A read counts as
  // issued when it moves from its queue into the request register.
  assign mrdq_push  = (cmd_alloc || cmd_rearm) && !i_cmd_direct;
  assign take_wide  = !wideq_empty && (mrdq_empty || prefer_wide_r);
  assign issue_idx  = take_wide ? wideq_head : mrdq_head;
  assign mrd_want   = !(mrdq_empty && wideq_empty);
  assign mrd_free   = !mrd_valid_r || i_mrd_ready;
  assign issue      = mrd_want && mrd_free;
  assign mrdq_pop   = issue && !take_wide;
  assign wideq_pop  = issue && take_wide;
  assign wideq_push = widen_push_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      widen_push_r  <= 1'b0;
      prefer_wide_r <= 1'b0;
    end else begin
      widen_push_r <= widen && ((pend_r[cmd_mshr] == '0) || (issue && (issue_idx == cmd_mshr)));
      if (issue) prefer_wide_r <= !take_wide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (widen) widen_idx_r <= cmd_mshr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHR; m++) pend_r[m] <= '0;
    end else begin
      if (issue) pend_r[issue_idx] <= '0;
      if (mrdq_push) pend_r[cmd_idx] <= i_cmd.fetch;
      if (widen) begin
        pend_r[cmd_mshr] <= ((issue && (issue_idx == cmd_mshr)) ? '0 : pend_r[cmd_mshr]) | grant;
      end
    end
  end

  // Reads in flight per MSHR, from issue to the acceptance of the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHR; m++) rd_cnt_r[m] <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHR; m++) begin
        rd_cnt_r[m] <= rd_cnt_r[m] + RCNT_W'(issue && (int'(issue_idx) == m)) -
            RCNT_W'(i_rd_done_valid[0] && (int'(i_rd_done_mshr[0]) == m)) -
            RCNT_W'(i_rd_done_valid[1] && (int'(i_rd_done_mshr[1]) == m));
      end
    end
  end

  pbl_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(NUM_MSHR)
  ) u_mrdq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (mrdq_push),
      .i_data (cmd_idx),
      .i_pop  (mrdq_pop),
      .o_data (mrdq_head),
      .o_empty(mrdq_empty),
      .o_full (mrdq_full),
      .o_count()
  );

  pbl_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(NUM_MSHR)
  ) u_wideq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wideq_push),
      .i_data (widen_idx_r),
      .i_pop  (wideq_pop),
      .o_data (wideq_head),
      .o_empty(wideq_empty),
      .o_full (wideq_full),
      .o_count()
  );

  // Request register
  // The request leaves from flops because the line behind it is read from
  // the lines part, which would otherwise put two part boundaries on the
  // path from the read queues to the memory port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrd_valid_r <= 1'b0;
    end else if (mrd_free) begin
      mrd_valid_r <= mrd_want;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      mrd_idx_r   <= issue_idx;
      mrd_fetch_r <= pend_r[issue_idx];
      mrd_dirty_r <= dirty_r[issue_idx] & pend_r[issue_idx];
      mrd_hc_r    <= hc_r[issue_idx];
    end
  end

  assign o_read_idx  = issue_idx;
  assign o_mrd_valid = mrd_valid_r;
  assign o_mrd_idx   = mrd_idx_r;
  assign o_mrd_fetch = mrd_fetch_r;
  assign o_mrd_dirty = mrd_dirty_r;
  assign o_mrd_hc    = mrd_hc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_readyq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_push |-> !ready_full);
  a_againq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) again_push |-> !again_full);
  a_free_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_alloc |-> !busy[free_idx_r]);
  a_staged_streams :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> (state_r[stage_idx_r] == MS_STREAM));
  a_stream_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> (state_r[cur_idx_r] == MS_STREAM));
  a_start_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_stream && !start_fill) |-> (state_r[start_idx] == MS_WAIT));
  a_start_stage_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_r |-> (cur_valid_r && !stage_valid_r &&
      !((cmd_pop || cmd_stop) && (cmd_mshr == cur_idx_r))));
  a_mrdq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrdq_push |-> !mrdq_full);
  a_wideq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wideq_push |-> !wideq_full);
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_alloc |-> (free_cnt_r != '0));
  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> ((state_r[fill_idx] == MS_FETCH) && fetch_r[fill_idx][i_fill.sector] &&
      !pend_r[fill_idx][i_fill.sector]));
  a_pop_streaming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_pop || cmd_again || cmd_rearm) |->
      ((cur_valid_r && (cmd_idx == cur_idx_r)) || release_r[cmd_idx]));
  a_requeue_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_pop && !pop_last) |-> ((cur_valid_r && (cmd_idx == cur_idx_r)) || release_r[cmd_idx]));
  a_staged_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> !release_r[stage_idx_r]);
  a_stage_accept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_accept |-> stage_valid_r);
  a_direct_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrd_want |-> !direct_r[issue_idx]);
  a_mrd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_mrd_valid && !i_mrd_ready) |=> (o_mrd_valid && $stable(
      mrd_idx_r
  ) && $stable(
      mrd_fetch_r
  ) && $stable(
      mrd_dirty_r
  ) && $stable(
      mrd_hc_r
  )));
  a_mrd_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mrd_valid |-> ((state_r[mrd_idx_r] == MS_FETCH) && (rd_cnt_r[mrd_idx_r] != '0) &&
      (mrd_fetch_r != '0) && ((mrd_fetch_r & (pend_r[mrd_idx_r] | arrived_r[mrd_idx_r])) == '0)));
  a_pop_last_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) free_now |=> (state_r[$past(
      cmd_mshr
  )] == MS_IDLE));

  // A fetch of no sector would leave the MSHR waiting outside both queues
  a_fetch_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_alloc || cmd_rearm) |-> (i_cmd.fetch != '0));

  // Widening and reads in flight
  a_grant_in_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      widen |-> ((state_r[cmd_mshr] == MS_FETCH) && !mark_r[cmd_mshr] && !direct_r[cmd_mshr]));
  a_grant_new_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      widen |-> ((grant & fetch_r[cmd_mshr]) == '0));
  a_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mrd_want |-> ((pend_r[issue_idx] != '0) && (state_r[issue_idx] == MS_FETCH)));
  a_complete_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_full |-> (rd_cnt_r[fill_idx] == '0));
  a_free_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_now |-> ((rd_cnt_r[cmd_mshr] == '0) && (pend_r[cmd_mshr] == '0)));
  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_done_valid[0] |-> (rd_cnt_r[i_rd_done_mshr[0]] != '0)) and
      (i_rd_done_valid[1] |-> (rd_cnt_r[i_rd_done_mshr[1]] != '0)));
  a_done_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_done_valid == 2'b11) |-> (i_rd_done_mshr[0] != i_rd_done_mshr[1]));

  // Nothing lost or duplicated: slot counts match the table, and every
  // waiting MSHR sits in exactly one of the two index queues
  logic [QCNT_W-1:0] wait_count;
  logic [QCNT_W-1:0] busy_count;
  logic [QCNT_W-1:0] part_sum;

  always_comb begin
    wait_count = '0;
    busy_count = '0;
    part_sum   = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      wait_count = wait_count + QCNT_W'(state_r[m] == MS_WAIT);
      busy_count = busy_count + QCNT_W'(busy[m]);
    end
    for (int p = 0; p < NUM_PART; p++) part_sum = part_sum + QCNT_W'(part_cnt_r[p]);
  end

  // A streaming MSHR is the stream's own or released from it, never both. An
  // MSHR that is not fetching has no read queued or in flight.
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_release
    a_release_streams :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[m] == MS_STREAM) == ((cur_valid_r && (int'(cur_idx_r) == m)) || release_r[m]));
    a_release_not_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_r[m] |-> !(cur_valid_r && (int'(cur_idx_r) == m)));
    a_reads_in_fetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[m] != MS_FETCH) |-> ((rd_cnt_r[m] == '0) && (pend_r[m] == '0)));
    a_reads_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rd_cnt_r[m]) <= NUM_SECTOR);
  end

  a_mshr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(free_cnt_r) + int'(busy_count)) == NUM_MSHR);
  a_part_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_sum == busy_count);
  a_wait_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wait_count) == (int'(ready_count) + int'(again_count)));
`endif

endmodule
