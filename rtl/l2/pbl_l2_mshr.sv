// =============================================================================
// pbl_l2_mshr.sv
// Slice MSHRs, target lists and replay source
// =============================================================================

module pbl_l2_mshr
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int NUM_MSHR   = L2_MSHRS,
    parameter int NUM_TGT    = TGT_DEPTH
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // Line lookup at T1
    input  logic       [       LINE_ADDR_W-1:0]              i_look_line,
    output logic       [          L2_MSHRS-1:0]              o_look_match,
    input  logic       [$clog2(SLICE_SETS)-1:0]              i_look_set,
    output logic       [           L2_WAYS-1:0]              o_look_ways,
    // Target count query at T3
    input  logic       [         L2_MSHR_W-1:0]              i_query_mshr,
    output logic                                             o_query_last,
    // Resources
    output logic       [         L2_MSHR_W-1:0]              o_free_idx,
    output logic       [           L2_MSHR_W:0]              o_free_cnt,
    output logic       [         TGT_CNT_W-1:0]              o_tgt_free_cnt,
    output logic       [          NUM_PART-1:0][L2_MSHR_W:0] o_part_cnt,
    output logic                                             o_freed,
    // Commands from T4
    input  logic                                             i_cmd_valid,
    input  mshr_cmd_t                                        i_cmd,
    input  xreq_flit_t                                       i_cmd_flit,
    // Host-coherent path (variant I): the command is sent through the
    // system port, and a SYS_ACQ token has reached T4
    input  logic                                             i_cmd_direct,
    input  logic                                             i_tok_arrive,
    // Replays and fill completions toward T0
    output logic                                             o_stage_valid,
    output op_t                                              o_stage_op,
    output logic       [          SECTOR_W-1:0]              o_stage_data,
    input  logic                                             i_stage_accept,
    // Memory reads and fills
    output logic                                             o_mrd_valid,
    output mem_rd_t                                          o_mrd,
    output logic                                             o_mrd_hc,
    output logic                                             o_hc_wait,
    input  logic                                             i_mrd_ready,
    input  logic                                             i_fill_valid,
    input  fill_done_t                                       i_fill
);

  localparam int SET_W = $clog2(SLICE_SETS);
  localparam int FLIT_W = $bits(xreq_flit_t);
  localparam int MSHR_W = $clog2(NUM_MSHR);
  localparam int TGT_IDX_W = $clog2(NUM_TGT);
  localparam int TCNT_W = TGT_IDX_W + 1;
  localparam int QCNT_W = $clog2(NUM_MSHR + 1);

  typedef enum logic [1:0] {
    MS_IDLE   = 2'd0,
    MS_FETCH  = 2'd1,
    MS_WAIT   = 2'd2,
    MS_STREAM = 2'd3
  } mshr_state_e;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  mshr_state_e [ NUM_MSHR-1:0]                  state_r;
  logic        [ NUM_MSHR-1:0][LINE_ADDR_W-1:0] line_r;
  logic        [ NUM_MSHR-1:0][   L2_WAY_W-1:0] way_r;
  logic        [ NUM_MSHR-1:0][     PART_W-1:0] part_r;
  logic        [ NUM_MSHR-1:0][ NUM_SECTOR-1:0] fetch_r;
  logic        [ NUM_MSHR-1:0][ NUM_SECTOR-1:0] dirty_r;
  logic        [ NUM_MSHR-1:0][ NUM_SECTOR-1:0] arrived_r;
  logic        [ NUM_MSHR-1:0][ NUM_SECTOR-1:0] err_r;
  logic        [ NUM_MSHR-1:0][ NUM_SECTOR-1:0] done_r;
  logic        [ NUM_MSHR-1:0][      TGT_IDX_W-1:0] head_r;
  logic        [ NUM_MSHR-1:0][      TGT_IDX_W-1:0] tail_r;
  logic        [ NUM_MSHR-1:0][  TCNT_W-1:0] tcount_r;
  logic        [ NUM_MSHR-1:0]                  busy;

  // Host-coherent state: the fetch is a write-through or host atomic, the
  // line is host-coherent, and the read was outstanding at a SYS_ACQ token
  logic        [ NUM_MSHR-1:0]                  direct_r;
  logic        [ NUM_MSHR-1:0]                  hc_r;
  logic        [ NUM_MSHR-1:0]                  poison_r;
  logic        [ NUM_MSHR-1:0]                  poison_now;

  // Target pool
  logic        [NUM_TGT-1:0]                  tgt_free_r;
  logic        [NUM_TGT-1:0][      TGT_IDX_W-1:0] next_r;
  logic        [    TGT_IDX_W-1:0]                  tgt_free_idx;
  logic        [    TGT_IDX_W-1:0]                  tgt_pick;
  logic                                         tgt_take;
  logic        [MSHR_W-1:0]                  free_idx_r;
  logic        [MSHR_W-1:0]                  mshr_pick;
  logic        [TCNT_W-1:0]                  tgt_free_cnt_r;
  logic        [    TGT_IDX_W-1:0]                  tgt_raddr;
  logic                                         tgt_ren;
  logic        [   FLIT_W-1:0]                  tgt_rdata;
  logic                                         tgt_wen;

  // Counts
  logic        [  MSHR_W:0]                  free_cnt_r;
  logic        [ NUM_PART-1:0][    MSHR_W:0] part_cnt_r;

  // Command decode
  logic                                         cmd_alloc;
  logic                                         cmd_join;
  logic                                         cmd_pop;
  logic                                         cmd_rearm;
  logic                                         cmd_again;
  logic                                         cmd_stop;
  logic        [MSHR_W-1:0]                  cmd_idx;
  logic                                         pop_last;
  logic                                         free_now;
  logic        [   PART_W-1:0]                  free_part;

  // Staging
  logic                                         stage_valid_r;
  logic        [MSHR_W-1:0]                  stage_idx_r;
  logic                                         stage_first_r;
  logic                                         stage_load;
  logic                                         stage_free;
  logic                                         stage_drop;
  logic                                         take_ready;
  logic                                         prefer_ready_r;
  logic        [MSHR_W-1:0]                  start_idx;
  logic                                         start_stream;
  logic                                         start_fill;
  logic                                         next_stream;

  // Stream of the MSHR whose targets replay back to back
  logic                                         cur_valid_r;
  logic        [MSHR_W-1:0]                  cur_idx_r;
  logic        [    TGT_IDX_W-1:0]                  cur_ptr_r;
  logic                                         cur_ptr_valid_r;
  logic        [    TGT_IDX_W-1:0]                  load_ptr;
  logic        [MSHR_W-1:0]                  load_idx;
  logic                                         cur_end;
  logic                                         ready_push;
  logic                                         ready_pop;
  logic        [MSHR_W-1:0]                  ready_head;
  logic                                         ready_empty;
  logic                                         ready_full;
  logic                                         again_push;
  logic                                         again_pop;
  logic        [MSHR_W-1:0]                  again_head;
  logic                                         again_empty;
  logic                                         again_full;
  logic        [   QCNT_W-1:0]                  ready_count;
  logic        [   QCNT_W-1:0]                  again_count;

  // Memory read queue
  logic                                         mrdq_push;
  logic        [MSHR_W-1:0]                  mrdq_push_idx;
  logic        [MSHR_W-1:0]                  mrdq_head;
  logic                                         mrdq_empty;
  logic                                         mrdq_full;
  logic                                         mrdq_pop;

  // Table indices; the port fields keep the full-size widths
  logic        [   MSHR_W-1:0]                  cmd_mshr;
  logic        [   MSHR_W-1:0]                  fill_idx;
  logic        [   MSHR_W-1:0]                  query_idx;
  logic        [ NUM_MSHR-1:0]                  look_match;

  assign cmd_mshr  = MSHR_W'(i_cmd.mshr);
  assign fill_idx  = MSHR_W'(i_fill.mshr);
  assign query_idx = MSHR_W'(i_query_mshr);

  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_busy
    assign busy[m] = (state_r[m] != MS_IDLE);
  end

  // ---------------------------------------------------------------------------
  // Lookups and free slots
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      look_match[m] = busy[m] && (line_r[m] == i_look_line);
    end
  end

  assign o_look_match = L2_MSHRS'(look_match);

  // Ways of a set owned by MSHRs, so that a way whose tag entry was lost to an
  // uncorrectable error is still never chosen as a victim
  always_comb begin
    o_look_ways = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (busy[m] && (line_r[m][SET_W-1:0] == i_look_set)) o_look_ways[way_r[m]] = 1'b1;
    end
  end

  // Free slots are found one cycle ahead, skipping the slot taken now, so
  // that T4 uses a registered index
  always_comb begin
    mshr_pick = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (!busy[m] && !(cmd_alloc && (int'(free_idx_r) == m))) begin
        mshr_pick = MSHR_W'(m);
      end
    end
    tgt_pick = '0;
    for (int t = NUM_TGT - 1; t >= 0; t--) begin
      if (tgt_free_r[t] && !(tgt_take && (int'(tgt_free_idx) == t))) tgt_pick = TGT_IDX_W'(t);
    end
  end

  always_ff @(posedge i_clk) begin
    free_idx_r   <= mshr_pick;
    tgt_free_idx <= tgt_pick;
  end

  assign o_free_idx     = L2_MSHR_W'(free_idx_r);

  // A replay in T3 can sit directly behind a target of its own MSHR that
  // pops in T4 now
  assign o_query_last   = (tcount_r[query_idx] == TCNT_W'(1)) ||
      ((tcount_r[query_idx] == TCNT_W'(2)) && cmd_pop && (cmd_idx == query_idx));
  assign o_free_cnt     = (L2_MSHR_W + 1)'(free_cnt_r);
  assign o_tgt_free_cnt = TGT_CNT_W'(tgt_free_cnt_r);

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_cnt
    assign o_part_cnt[p] = (L2_MSHR_W + 1)'(part_cnt_r[p]);
  end

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  assign cmd_alloc      = i_cmd_valid && (i_cmd.kind == MCMD_ALLOC);
  assign cmd_join       = i_cmd_valid && (i_cmd.kind == MCMD_JOIN);
  assign cmd_pop        = i_cmd_valid && (i_cmd.kind == MCMD_POP);
  assign cmd_rearm      = i_cmd_valid && (i_cmd.kind == MCMD_REARM);
  assign cmd_again      = i_cmd_valid && (i_cmd.kind == MCMD_AGAIN);
  assign cmd_stop       = cmd_again || cmd_rearm;
  assign cmd_idx        = cmd_alloc ? free_idx_r : cmd_mshr;
  assign pop_last       = (tcount_r[cmd_idx] == TCNT_W'(1));
  assign free_now       = cmd_pop && pop_last;
  assign free_part      = part_r[cmd_idx];
  assign o_freed        = free_now;

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHR; m++) state_r[m] <= MS_IDLE;
    end else begin
      // Fills
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (state_r[m] == MS_FETCH) begin
          if ((fill_arrived(m) & fetch_r[m]) == fetch_r[m]) state_r[m] <= MS_WAIT;
        end
      end

      // Stream start
      if (start_stream) state_r[start_idx] <= MS_STREAM;

      // T4 results
      if (cmd_alloc) state_r[cmd_idx] <= MS_FETCH;
      if (cmd_rearm) state_r[cmd_idx] <= MS_FETCH;
      if (cmd_again) state_r[cmd_idx] <= MS_WAIT;
      if (free_now) state_r[cmd_idx] <= MS_IDLE;
    end
  end

  function automatic logic [NUM_SECTOR-1:0] fill_arrived(input int m);
    logic [NUM_SECTOR-1:0] mask;
    mask = arrived_r[m];
    if (i_fill_valid && (int'(fill_idx) == m)) mask[i_fill.sector] = 1'b1;
    return mask;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHR; m++) arrived_r[m] <= fill_arrived(m);
    if (i_fill_valid && i_fill.err) err_r[fill_idx][i_fill.sector] <= 1'b1;

    if (cmd_alloc) begin
      line_r[cmd_idx]    <= i_cmd.line;
      way_r[cmd_idx]     <= i_cmd.way;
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
    if (cmd_again) done_r[cmd_idx] <= i_cmd.done;
    if (cmd_pop) done_r[cmd_idx] <= '0;
    // A write-through or host atomic leaves no arrived sector and no error
    // behind, because neither installed data
    if (cmd_pop && direct_r[cmd_idx]) begin
      arrived_r[cmd_idx] <= '0;
      err_r[cmd_idx]     <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Host-coherent state
  // ---------------------------------------------------------------------------
  // A read outstanding or not yet installed when a SYS_ACQ token acts must
  // install nothing, because its data may be older than the acquire. Every
  // replay of the fetch sets the valid bits, so the mask holds until the
  // MSHR fetches again.
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      poison_now[m] = poison_r[m] || (i_tok_arrive && hc_r[m] && !direct_r[m] &&
          (state_r[m] != MS_IDLE));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= '0;
      hc_r     <= '0;
      poison_r <= '0;
    end else begin
      poison_r <= poison_now;
      if (cmd_alloc || cmd_rearm) begin
        direct_r[cmd_idx] <= i_cmd_direct;
        hc_r[cmd_idx]     <= i_cmd_flit.hdr.hc;
        poison_r[cmd_idx] <= 1'b0;
      end
      if (cmd_pop) direct_r[cmd_idx] <= 1'b0;
    end
  end

  // A SYS_ACQ answer waits until every poisoned read has returned its data
  always_comb begin
    o_hc_wait = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (poison_r[m] && (state_r[m] == MS_FETCH)) o_hc_wait = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Target lists
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tgt_free_r     <= '1;
      tgt_free_cnt_r <= TCNT_W'(NUM_TGT);
      free_cnt_r     <= (MSHR_W + 1)'(NUM_MSHR);
      part_cnt_r     <= '0;
      for (int m = 0; m < NUM_MSHR; m++) tcount_r[m] <= '0;
    end else begin
      if (cmd_alloc) begin
        head_r[cmd_idx]          <= tgt_free_idx;
        tail_r[cmd_idx]          <= tgt_free_idx;
        tcount_r[cmd_idx]        <= TCNT_W'(1);
        tgt_free_r[tgt_free_idx] <= 1'b0;
        tgt_free_cnt_r           <= tgt_free_cnt_r - 1'b1;
        free_cnt_r               <= free_cnt_r - 1'b1;
        part_cnt_r[i_cmd.part]   <= part_cnt_r[i_cmd.part] + 1'b1;
      end
      if (cmd_join) begin
        next_r[tail_r[cmd_idx]]  <= tgt_free_idx;
        tail_r[cmd_idx]          <= tgt_free_idx;
        tcount_r[cmd_idx]        <= tcount_r[cmd_idx] + 1'b1;
        tgt_free_r[tgt_free_idx] <= 1'b0;
        tgt_free_cnt_r           <= tgt_free_cnt_r - 1'b1;
      end
      if (cmd_pop) begin
        head_r[cmd_idx]             <= next_r[head_r[cmd_idx]];
        tcount_r[cmd_idx]           <= tcount_r[cmd_idx] - 1'b1;
        tgt_free_r[head_r[cmd_idx]] <= 1'b1;
        tgt_free_cnt_r              <= tgt_free_cnt_r + 1'b1;
      end
      if (free_now) begin
        free_cnt_r            <= free_cnt_r + 1'b1;
        part_cnt_r[free_part] <= part_cnt_r[free_part] - 1'b1;
      end
    end
  end

  assign tgt_wen  = cmd_alloc || cmd_join;
  assign tgt_take = tgt_wen;

  pbl_sram_2p #(
      .DEPTH(NUM_TGT),
      .WIDTH(FLIT_W)
  ) u_tgt_ram (
      .i_clk  (i_clk),
      .i_ren  (tgt_ren),
      .i_raddr(tgt_raddr),
      .o_rdata(tgt_rdata),
      .i_wen  (tgt_wen),
      .i_waddr(tgt_free_idx),
      .i_wdata(i_cmd_flit)
  );

  // ---------------------------------------------------------------------------
  // Replay staging
  // ---------------------------------------------------------------------------
  // MSHRs that need T0 wait in two index queues, one filled by the last fill
  // of a fetch and one by replays that must start again. One MSHR at a time
  // streams its targets in list order, one per T0 slot, so the targets of a
  // line follow each other at the same-set rate. A target that cannot act
  // stops the stream; T4 squashes the later targets in flight and the MSHR
  // queues again or fetches, starting from that target.
  assign ready_push = i_fill_valid && (state_r[fill_idx] == MS_FETCH) &&
      ((fill_arrived(int'(fill_idx)) & fetch_r[fill_idx]) == fetch_r[fill_idx]);
  assign again_push = cmd_again;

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

  // The stream ends when its MSHR frees, or stops on a target that must wait
  assign cur_end = cur_valid_r && (cmd_pop || cmd_stop) && (cmd_idx == cur_idx_r) &&
      (free_now || cmd_stop);

  // A staged target behind one that stops is dropped before T0 takes it
  assign stage_drop = stage_valid_r && cmd_stop && (cmd_idx == stage_idx_r);
  assign stage_free = !stage_valid_r || i_stage_accept || stage_drop;

  // The two queues take turns when both hold work. With both empty, an MSHR
  // whose last sector arrives now starts at once.
  assign take_ready   = !ready_empty && (again_empty || prefer_ready_r);
  assign start_fill   = ready_push && ready_empty && again_empty && stage_free &&
      (!cur_valid_r || cur_end);
  assign start_idx    = start_fill ? fill_idx : take_ready ? ready_head : again_head;
  assign start_stream = stage_free && (!cur_valid_r || cur_end) &&
      (!(ready_empty && again_empty) || ready_push);
  assign next_stream  = stage_free && cur_valid_r && !cur_end && cur_ptr_valid_r;
  assign ready_pop    = start_stream && !start_fill && take_ready;
  assign again_pop    = start_stream && !start_fill && !take_ready;
  assign stage_load   = start_stream || next_stream;
  assign load_idx     = start_stream ? start_idx : cur_idx_r;
  assign load_ptr     = start_stream ? head_r[start_idx] : cur_ptr_r;
  assign tgt_ren      = stage_load;
  assign tgt_raddr    = load_ptr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_ready_r <= 1'b0;
    end else if (start_stream) begin
      prefer_ready_r <= !take_ready;
    end
  end

  // Stream pointer; a target joining the list behind the last staged one
  // becomes the next to stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r     <= 1'b0;
      cur_ptr_valid_r <= 1'b0;
    end else begin
      if (cur_end) cur_valid_r <= 1'b0;
      if (start_stream) cur_valid_r <= 1'b1;
      if (stage_load) begin
        cur_ptr_valid_r <= (load_ptr != tail_r[load_idx]);
        cur_ptr_r       <= next_r[load_ptr];
      end
      if (cmd_join && (cmd_idx == load_idx) && stage_load && (load_ptr == tail_r[load_idx])) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
      if (cmd_join && cur_valid_r && !cur_end && (cmd_idx == cur_idx_r) && !stage_load &&
          !cur_ptr_valid_r) begin
        cur_ptr_valid_r <= 1'b1;
        cur_ptr_r       <= tgt_free_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_stream) cur_idx_r <= start_idx;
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
      stage_idx_r   <= load_idx;
      stage_first_r <= start_stream;
    end
  end

  // Only the head target carries the sectors already answered
  always_comb begin
    xreq_flit_t flit;
    flit                = tgt_rdata;
    o_stage_valid       = stage_valid_r;
    o_stage_op          = '0;
    o_stage_op.src      = OPSRC_REPLAY;
    o_stage_op.hdr      = flit.hdr;
    o_stage_op.mshr     = L2_MSHR_W'(stage_idx_r);
    o_stage_op.mway     = way_r[stage_idx_r];
    o_stage_op.marrived = arrived_r[stage_idx_r];
    o_stage_op.merr     = err_r[stage_idx_r];
    o_stage_op.mdone    = stage_first_r ? done_r[stage_idx_r] : '0;
    // Host-coherent: a write-through or host atomic installs nothing and
    // reports its sector done to the head target; a poisoned read installs
    // nothing
    if (direct_r[stage_idx_r] || poison_now[stage_idx_r]) o_stage_op.marrived = '0;
    if (direct_r[stage_idx_r] && stage_first_r) begin
      o_stage_op.mdone = done_r[stage_idx_r] | arrived_r[stage_idx_r];
    end
    o_stage_data = flit.data;
  end

  // ---------------------------------------------------------------------------
  // Memory reads
  // ---------------------------------------------------------------------------
  assign mrdq_push     = (cmd_alloc || cmd_rearm) && !i_cmd_direct;
  assign mrdq_push_idx = cmd_idx;
  assign mrdq_pop      = !mrdq_empty && i_mrd_ready;

  pbl_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(NUM_MSHR)
  ) u_mrdq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (mrdq_push),
      .i_data (mrdq_push_idx),
      .i_pop  (mrdq_pop),
      .o_data (mrdq_head),
      .o_empty(mrdq_empty),
      .o_full (mrdq_full),
      .o_count()
  );

  always_comb begin
    o_mrd_valid                = !mrdq_empty;
    o_mrd.mshr                 = L2_MSHR_W'(mrdq_head);
    o_mrd.line                 = line_r[mrdq_head];
    o_mrd.sector_mask          = fetch_r[mrdq_head];
    o_mrd.dirty_mask           = dirty_r[mrdq_head];
    o_mrd.row                  = '0;
    o_mrd.row[L2_WAY_W+:SET_W] = line_r[mrdq_head][SET_W-1:0];
    o_mrd.row[L2_WAY_W-1:0]    = way_r[mrdq_head];
    o_mrd_hc                   = hc_r[mrdq_head];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_readyq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_push |-> !ready_full);
  a_againq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) again_push |-> !again_full);
  a_free_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_alloc |-> !busy[free_idx_r]);
  a_tgt_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tgt_take |-> tgt_free_r[tgt_free_idx]);
  a_staged_streams :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> (state_r[stage_idx_r] == MS_STREAM));
  a_stream_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> (state_r[cur_idx_r] == MS_STREAM));
  a_start_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_stream && !start_fill) |-> (state_r[start_idx] == MS_WAIT));
  a_mrdq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrdq_push |-> !mrdq_full);
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_alloc |-> ((free_cnt_r != '0) && (tgt_free_cnt_r != '0)));
  a_join_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_join |-> ((tgt_free_cnt_r != '0) && busy[cmd_idx]));
  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> ((state_r[fill_idx] == MS_FETCH) && fetch_r[fill_idx][i_fill.sector]));
  a_pop_streaming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_pop || cmd_again || cmd_rearm) |-> (cur_valid_r && (cmd_idx == cur_idx_r)));
  a_line_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(look_match));
  a_stage_accept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_accept |-> stage_valid_r);
  a_direct_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mrd_valid |-> !direct_r[mrdq_head]);
  a_pop_last_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmd_pop && pop_last) |-> free_now);

  // A fetch of no sector would leave the MSHR waiting outside both queues
  a_fetch_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_alloc || cmd_rearm) |-> (i_cmd.fetch != '0));

  // One MSHR per line
  // One loop in place of a property per pair, which at 96 MSHRs would make
  // 4,560 properties per slice for the simulator to evaluate every cycle
  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      for (int n = m + 1; n < NUM_MSHR; n++) begin
        if (busy[m] && busy[n] && (line_r[m] == line_r[n])) line_clash = 1'b1;
      end
    end
  end

  a_lines_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_clash);

  // Nothing lost or duplicated: slot and target counts match the table, and
  // every waiting MSHR sits in exactly one of the two index queues
  localparam int HELD_W = TCNT_W + MSHR_W;

  logic [QCNT_W-1:0] wait_count;
  logic [QCNT_W-1:0] busy_count;
  logic [HELD_W-1:0] held_count;
  logic [QCNT_W-1:0] part_sum;

  always_comb begin
    wait_count = '0;
    busy_count = '0;
    held_count = '0;
    part_sum   = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      wait_count = wait_count + QCNT_W'(state_r[m] == MS_WAIT);
      busy_count = busy_count + QCNT_W'(busy[m]);
      if (busy[m]) held_count = held_count + HELD_W'(tcount_r[m]);
    end
    for (int p = 0; p < NUM_PART; p++) part_sum = part_sum + QCNT_W'(part_cnt_r[p]);
  end

  a_mshr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(free_cnt_r) + int'(busy_count)) == NUM_MSHR);
  a_part_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_sum == busy_count);
  a_tgt_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(tgt_free_cnt_r) == $countones(tgt_free_r));
  a_tgt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(tgt_free_cnt_r) + int'(held_count)) == NUM_TGT);
  a_wait_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wait_count) == (int'(ready_count) + int'(again_count)));
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_tcount
    a_busy_has_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy[m] == (tcount_r[m] != '0));
  end
`endif

endmodule
