// =============================================================================
// pbl_l2_mshr_formal.sv
// Formal harness for the slice MSHR table
// =============================================================================

module pbl_l2_mshr_formal
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int NUM_MSHR = 4,
    parameter int NUM_TGT  = 4,
    parameter int ID_W     = 3
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic       [LINE_ADDR_W-1:0]                i_look_line,
    input logic       [            5:0]                i_look_set,
    input logic       [  L2_MSHR_W-1:0]                i_query_mshr,
    input logic                                        i_cmd_valid,
    input mshr_cmd_t                                   i_cmd,
    input logic                                        i_cmd_hc,
    input logic       [       ID_W-1:0]                i_cmd_id,
    input logic                                        i_cmd_direct,
    input logic                                        i_tok_arrive,
    input logic                                        i_stage_accept,
    input logic                                        i_mrd_ready,
    input logic       [            1:0]                i_rd_done_valid,
    input logic       [            1:0][L2_MSHR_W-1:0] i_rd_done_mshr,
    input logic                                        i_fill_valid,
    input fill_done_t                                  i_fill
);

  localparam int MSHR_W = $clog2(NUM_MSHR);
  localparam int TGT_IDX_W = $clog2(NUM_TGT);
  localparam int POS_W = TGT_IDX_W + 1;

  // Entry states of the table
  localparam logic [1:0] MS_FETCH = 2'd1;
  localparam logic [1:0] MS_WAIT = 2'd2;
  localparam logic [1:0] MS_STREAM = 2'd3;

  logic                                    stage_valid;
  op_t                                     stage_op;
  logic       [ SECTOR_W-1:0]              stage_data;
  xreq_flit_t                              cmd_flit;
  logic                                    mrd_valid;
  mem_rd_t                                 mrd;
  logic       [ L2_MSHRS-1:0]              look_match;
  logic       [L2_MSHR_W-1:0]              free_idx;
  logic       [  L2_MSHR_W:0]              free_cnt;
  logic       [TGT_CNT_W-1:0]              tgt_free_cnt;
  logic       [ NUM_PART-1:0][L2_MSHR_W:0] part_cnt;

  pbl_l2_mshr #(
      .SLICE_SETS(64),
      .NUM_MSHR  (NUM_MSHR),
      .NUM_TGT   (NUM_TGT)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_line    (i_look_line),
      .o_look_match   (look_match),
      .i_look_set     (i_look_set),
      .o_look_ways    (),
      .i_query_mshr   (i_query_mshr),
      .o_query_last   (),
      .o_free_idx     (free_idx),
      .o_free_cnt     (free_cnt),
      .o_tgt_free_cnt (tgt_free_cnt),
      .o_part_cnt     (part_cnt),
      .o_freed        (),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_cmd_flit     (cmd_flit),
      .i_cmd_direct   (i_cmd_direct),
      .i_tok_arrive   (i_tok_arrive),
      .o_stage_valid  (stage_valid),
      .o_stage_op     (stage_op),
      .o_stage_data   (stage_data),
      .i_stage_accept (i_stage_accept),
      .o_mrd_valid    (mrd_valid),
      .o_mrd          (mrd),
      .o_mrd_hc       (),
      .o_hc_wait      (),
      .i_mrd_ready    (i_mrd_ready),
      .i_rd_done_valid(i_rd_done_valid),
      .i_rd_done_mshr (i_rd_done_mshr),
      .i_fill_valid   (i_fill_valid),
      .i_fill         (i_fill)
  );

  // Every target carries an id in its header and its payload, and the
  // host-coherent bit is left free
  always_comb begin
    cmd_flit                   = '0;
    cmd_flit.hdr.hc            = i_cmd_hc;
    cmd_flit.hdr.txn[ID_W-1:0] = i_cmd_id;
    cmd_flit.data[ID_W-1:0]    = i_cmd_id;
  end

  // ---------------------------------------------------------------------------
  // Reset and command decode
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  logic                                  alloc;
  logic                                  join_cmd;
  logic                                  stream_cmd;
  logic                                  take;
  logic                                  alloc_ok_r;
  logic                                  take_ok_r;
  logic                                  line_held;
  logic [    MSHR_W-1:0]                 cmd_idx;
  logic [    MSHR_W-1:0]                 fill_idx;
  logic [     POS_W-1:0]                 flight_r;
  logic [  NUM_MSHR-1:0][NUM_SECTOR-1:0] read_r;
  logic                                  issue;
  logic [    MSHR_W-1:0]                 issue_idx;
  logic [NUM_SECTOR-1:0]                 fill_mask;
  logic                                  fill_full;

  assign alloc = i_cmd_valid && (i_cmd.kind == MCMD_ALLOC);
  assign join_cmd = i_cmd_valid && (i_cmd.kind == MCMD_JOIN);
  assign stream_cmd = i_cmd_valid &&
      ((i_cmd.kind == MCMD_POP) || (i_cmd.kind == MCMD_AGAIN) || (i_cmd.kind == MCMD_REARM));
  assign take = alloc || join_cmd;
  assign cmd_idx = MSHR_W'(i_cmd.mshr);
  assign fill_idx = MSHR_W'(i_fill.mshr);

  // T3 decides on the counts of the cycle before T4 acts, less what T4 takes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ok_r <= 1'b0;
      take_ok_r  <= 1'b0;
    end else begin
      alloc_ok_r <= (int'(free_cnt) > int'(alloc)) && (int'(tgt_free_cnt) > int'(take));
      take_ok_r  <= int'(tgt_free_cnt) > int'(take);
    end
  end

  // Targets between T0 and T4, oldest first, with their MSHR and id. T4 acts
  // on the oldest; a retry or re-arm squashes every later target of its MSHR
  // alone, as the tag pipeline does.
  logic [NUM_MSHR-1:0][NUM_TGT-1:0][ID_W-1:0] ref_r;
  logic [ NUM_TGT-1:0][   ID_W-1:0]           taken_r;
  logic [ NUM_TGT-1:0][ MSHR_W-1:0]           taken_mshr_r;
  logic [ NUM_TGT-1:0][   ID_W-1:0]           taken_nxt;
  logic [ NUM_TGT-1:0][ MSHR_W-1:0]           taken_mshr_nxt;
  logic [   POS_W-1:0]                        flight_nxt;
  logic [    ID_W-1:0]                        stage_id;
  logic [ NUM_TGT-1:0]                        id_live;
  logic                                       stop_cmd;

  assign stage_id = stage_op.hdr.txn[ID_W-1:0];
  assign stop_cmd = i_cmd_valid && ((i_cmd.kind == MCMD_AGAIN) || (i_cmd.kind == MCMD_REARM));

  always_comb begin
    taken_nxt      = taken_r;
    taken_mshr_nxt = taken_mshr_r;
    flight_nxt     = flight_r;
    if (stream_cmd) begin
      flight_nxt = '0;
      for (int pos = 1; pos < NUM_TGT; pos++) begin
        if ((POS_W'(pos) < flight_r) && !(stop_cmd && (taken_mshr_r[pos] == cmd_idx))) begin
          taken_nxt[flight_nxt[TGT_IDX_W-1:0]]      = taken_r[pos];
          taken_mshr_nxt[flight_nxt[TGT_IDX_W-1:0]] = taken_mshr_r[pos];
          flight_nxt                                = flight_nxt + 1'b1;
        end
      end
    end
    if (i_stage_accept) begin
      taken_nxt[flight_nxt[TGT_IDX_W-1:0]]      = stage_id;
      taken_mshr_nxt[flight_nxt[TGT_IDX_W-1:0]] = u_dut.u_table.stage_idx_r;
      flight_nxt                                = flight_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    taken_r      <= taken_nxt;
    taken_mshr_r <= taken_mshr_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (alloc) ref_r[u_dut.u_table.cmd_idx][0] <= i_cmd_id;
    if (join_cmd) ref_r[cmd_idx][u_dut.u_lists.tcount_r[cmd_idx][TGT_IDX_W-1:0]] <= i_cmd_id;
    if (i_cmd_valid && (i_cmd.kind == MCMD_POP)) begin
      for (int pos = 0; pos < NUM_TGT - 1; pos++) ref_r[cmd_idx][pos] <= ref_r[cmd_idx][pos+1];
    end
  end

  // Targets of each MSHR in flight, and of the stream's MSHR
  logic [NUM_MSHR-1:0][POS_W-1:0] flight_of;
  logic [   POS_W-1:0]            cur_flight;

  always_comb begin
    flight_of = '0;
    for (int pos = 0; pos < NUM_TGT; pos++) begin
      if (POS_W'(pos) < flight_r) begin
        flight_of[taken_mshr_r[pos]] = flight_of[taken_mshr_r[pos]] + 1'b1;
      end
    end
    cur_flight = flight_of[u_dut.u_table.cur_idx_r];
  end

  always_comb begin
    id_live = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      for (int pos = 0; pos < NUM_TGT; pos++) begin
        if (u_dut.u_table.busy[m] && (POS_W'(pos) < u_dut.u_lists.tcount_r[m]))
          id_live[ref_r[m][pos]] = 1'b1;
      end
    end
  end

  // Sectors of reads sent to memory or to the system port and not yet back
  assign issue     = mrd_valid && i_mrd_ready;
  assign issue_idx = MSHR_W'(mrd.mshr);

  // The read in the request register is issued in the table and not yet sent
  logic [NUM_MSHR-1:0][NUM_SECTOR-1:0] held_mask;
  logic [NUM_MSHR-1:0]                 held_read;

  always_comb begin
    held_mask = '0;
    held_read = '0;
    if (u_dut.u_table.mrd_valid_r) begin
      held_mask[u_dut.u_table.mrd_idx_r] = u_dut.u_table.mrd_fetch_r;
      held_read[u_dut.u_table.mrd_idx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      if (issue) read_r[issue_idx] <= read_r[issue_idx] | mrd.sector_mask;
      if (i_fill_valid) read_r[fill_idx][i_fill.sector] <= 1'b0;
    end
  end

  always_comb begin
    fill_mask = u_dut.u_table.arrived_r[fill_idx];
    fill_mask[i_fill.sector] = 1'b1;
  end

  assign fill_full = (fill_mask & u_dut.u_table.fetch_r[fill_idx]) == u_dut.u_table.fetch_r[fill_idx];

  always_comb begin
    line_held = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (u_dut.u_table.busy[m] && (u_dut.u_lines.line_r[m] == i_cmd.line)) line_held = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: the tag pipeline and memory side of the contract
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      assume (int'(i_cmd.mshr) < NUM_MSHR);
      assume (int'(i_fill.mshr) < NUM_MSHR);
      assume (int'(i_query_mshr) < NUM_MSHR);
      assume (!i_cmd_valid || (i_cmd.kind inside {MCMD_ALLOC, MCMD_JOIN, MCMD_POP, MCMD_REARM,
                                                   MCMD_AGAIN}));
      // An allocation finds room and a line that no MSHR holds
      assume (!alloc || (alloc_ok_r && !line_held));
      assume (!join_cmd || (take_ok_r && u_dut.u_table.busy[cmd_idx]));
      // Pops, retries and re-arms act on the oldest target in flight
      assume (!stream_cmd || ((flight_r != '0) && (cmd_idx == taken_mshr_r[0])));
      // The contract that keeps a fetch from waiting unqueued
      assume (!(alloc || (i_cmd_valid && (i_cmd.kind == MCMD_REARM))) || (i_cmd.fetch != '0));
      // Every target joins with an id that no live target holds
      assume (!take || !id_live[i_cmd_id]);
      // Each fetched sector returns once, after its read was sent, or as the
      // completion of a write-through or atomic
      assume (!i_fill_valid || ((u_dut.u_table.state_r[fill_idx] == MS_FETCH) &&
                                u_dut.u_table.fetch_r[fill_idx][i_fill.sector] &&
                                !u_dut.u_table.pend_r[fill_idx][i_fill.sector] &&
                                !held_mask[fill_idx][i_fill.sector] &&
                                !u_dut.u_table.arrived_r[fill_idx][i_fill.sector]));
      // A read is counted done before the fill of its last sector, so every
      // read still counted keeps a sector in flight, and only a counted read
      // is done
      assume (!i_fill_valid || u_dut.u_table.direct_r[fill_idx] ||
              ((int'(u_dut.u_table.rd_cnt_r[fill_idx]) - int'(held_read[fill_idx])) < $countones(
          read_r[fill_idx]
      )));
      assume (!i_rd_done_valid[0] || ((int'(i_rd_done_mshr[0]) < NUM_MSHR) &&
                                      (int'(u_dut.u_table.rd_cnt_r[MSHR_W'(i_rd_done_mshr[0])]) >
                                       int'(held_read[MSHR_W'(i_rd_done_mshr[0])]))));
      assume (!i_rd_done_valid[1] || ((int'(i_rd_done_mshr[1]) < NUM_MSHR) &&
                                      (int'(u_dut.u_table.rd_cnt_r[MSHR_W'(i_rd_done_mshr[1])]) >
                                       int'(held_read[MSHR_W'(i_rd_done_mshr[1])]))));
      assume ((i_rd_done_valid != 2'b11) || (i_rd_done_mshr[0] != i_rd_done_mshr[1]));
      // T0 takes no target of an MSHR that T4 stops now
      assume (!i_stage_accept ||
              (stage_valid && !(stop_cmd && (cmd_idx == u_dut.u_table.stage_idx_r))));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [NUM_MSHR-1:0] line_clash;
  logic [NUM_MSHR-1:0] count_clash;
  int                  busy_count;
  int                  wait_count;
  int                  held_count;
  int                  part_sum;

  always_comb begin
    line_clash = '0;
    count_clash = '0;
    busy_count = 0;
    wait_count = 0;
    held_count = 0;
    part_sum = 0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      for (int n = m + 1; n < NUM_MSHR; n++) begin
        if (u_dut.u_table.busy[m] && u_dut.u_table.busy[n] && (u_dut.u_lines.line_r[m] == u_dut.u_lines.line_r[n])) begin
          line_clash[m] = 1'b1;
        end
      end
      count_clash[m] = u_dut.u_table.busy[m] != (u_dut.u_lists.tcount_r[m] != '0);
      busy_count = busy_count + int'(u_dut.u_table.busy[m]);
      wait_count = wait_count + int'(u_dut.u_table.state_r[m] == MS_WAIT);
      if (u_dut.u_table.busy[m]) held_count = held_count + int'(u_dut.u_lists.tcount_r[m]);
    end
    for (int p = 0; p < NUM_PART; p++) part_sum = part_sum + int'(part_cnt[p]);
  end

  always_comb begin
    if (check) begin
      // One MSHR per line
      a_lines_distinct : assert (line_clash == '0);
      a_match_onehot : assert ((look_match & (look_match - 1'b1)) == '0);
      // Nothing lost or duplicated
      a_mshr_count : assert ((int'(free_cnt) + busy_count) == NUM_MSHR);
      a_part_count : assert (part_sum == busy_count);
      a_tgt_free_count : assert (int'(tgt_free_cnt) == $countones(u_dut.u_lists.tgt_free_r));
      a_tgt_held :
      assert ((int'(tgt_free_cnt) + held_count + int'(u_dut.u_lists.pop_valid_r)) == NUM_TGT);
      a_wait_queued :
      assert (wait_count == (int'(u_dut.u_table.ready_count) + int'(u_dut.u_table.again_count)));
      a_busy_has_target : assert (count_clash == '0);
      a_free_idx_free : assert (!alloc || !u_dut.u_table.busy[free_idx]);
      a_tgt_idx_free : assert (!take || u_dut.u_lists.tgt_free_r[u_dut.u_lists.tgt_free_idx]);
      // Queues never overflow, and a staged target belongs to a streaming MSHR
      a_readyq_room : assert (!u_dut.u_table.ready_push || !u_dut.u_table.ready_full);
      a_againq_room : assert (!u_dut.u_table.again_push || !u_dut.u_table.again_full);
      a_mrdq_room : assert (!u_dut.u_table.mrdq_push || !u_dut.u_table.mrdq_full);
      a_wideq_room : assert (!u_dut.u_table.wideq_push || !u_dut.u_table.wideq_full);
      a_staged_streams :
      assert (!stage_valid || (u_dut.u_table.state_r[u_dut.u_table.stage_idx_r] == MS_STREAM));
      // Targets replay in arrival order with their own payload, and a pop
      // removes the oldest target of its MSHR
      a_stage_next :
      assert (!i_stage_accept || (stage_id == ref_r[u_dut.u_table.stage_idx_r][cur_flight[TGT_IDX_W-1:0]]));
      a_stage_payload : assert (!stage_valid || (stage_data[ID_W-1:0] == stage_id));
      a_pop_oldest :
      assert (!(i_cmd_valid && (i_cmd.kind == MCMD_POP)) || (taken_r[0] == ref_r[cmd_idx][0]));
      // Widening: one read per sector in flight, none for a free or
      // completed MSHR, and grants only while fetching
      a_one_read_per_sector : assert (!issue || ((read_r[issue_idx] & mrd.sector_mask) == '0));
      a_issue_fetched :
      assert (!issue || ((mrd.sector_mask & ~u_dut.u_table.fetch_r[issue_idx]) == '0));
      a_no_beat_free : assert (!i_fill_valid || u_dut.u_table.busy[fill_idx]);
      a_grant_in_fetch :
      assert (!u_dut.u_table.widen || (u_dut.u_table.state_r[cmd_idx] == MS_FETCH));
      a_complete_no_read :
      assert (!u_dut.u_table.fill_last || ((u_dut.u_table.rd_cnt_r[fill_idx] == '0) &&
                                           ((read_r[fill_idx] & ~(NUM_SECTOR'(1) << i_fill.sector)) == '0)));
      a_free_no_read :
      assert (!u_dut.u_table.free_now || ((u_dut.u_table.rd_cnt_r[cmd_idx] == '0) &&
                                          (read_r[cmd_idx] == '0)));
    end
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants for the induction
  // ---------------------------------------------------------------------------
  // Each target slot remembers its MSHR and its place in the list, so that
  // every list is one chain from head to tail, as long as its count

  logic [NUM_TGT-1:0][MSHR_W-1:0] owner_r;
  logic [NUM_TGT-1:0][ POS_W-1:0] pos_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      owner_r[u_dut.u_lists.tgt_free_idx] <= u_dut.u_table.cmd_idx;
      pos_r[u_dut.u_lists.tgt_free_idx]   <= alloc ? '0 : pos_r[u_dut.u_lists.tail_r[u_dut.u_table.cmd_idx]] + 1'b1;
    end
  end

  // A popped slot stays out of the pool for one cycle while the lists apply
  // the pop to the head, and is then neither free nor in a list
  logic [ NUM_TGT-1:0]                slot_live;
  logic [NUM_MSHR-1:0][TGT_IDX_W-1:0] head_now;

  always_comb begin
    slot_live = ~u_dut.u_lists.tgt_free_r;
    head_now  = u_dut.u_lists.head_r;
    if (u_dut.u_lists.pop_valid_r) begin
      slot_live[u_dut.u_lists.pop_slot]  = 1'b0;
      head_now[u_dut.u_lists.pop_mshr_r] = u_dut.u_lists.next_r[u_dut.u_lists.pop_slot];
    end
  end

  logic [ NUM_TGT-1:0] slot_bad;
  logic [NUM_MSHR-1:0] list_bad;
  logic [NUM_MSHR-1:0] queue_bad;
  logic [NUM_MSHR-1:0] entry_bad;
  logic [NUM_MSHR-1:0] read_bad;
  logic [NUM_PART-1:0] part_bad;
  logic                stream_bad;
  logic                fifo_bad;

  function automatic int occurrences(input logic [MSHR_W-1:0] mem[NUM_MSHR],
                                     input logic [MSHR_W-1:0] rd_ptr, input int count, input int m);
    int found;
    found = 0;
    for (int slot = 0; slot < NUM_MSHR; slot++) begin
      if ((slot < count) && (int'(mem[(int'(rd_ptr)+slot)%NUM_MSHR]) == m)) found++;
    end
    return found;
  endfunction

  function automatic logic fifo_ok(input logic [MSHR_W-1:0] wr_ptr, input logic [MSHR_W-1:0] rd_ptr,
                                   input int count);
    return (count <= NUM_MSHR) && (int'(wr_ptr) == ((int'(rd_ptr) + count) % NUM_MSHR));
  endfunction

  always_comb begin
    int                                   owned;
    int                                   remain;
    logic       [NUM_MSHR-1:0][POS_W-1:0] rank;
    xreq_flit_t                           slot_flit;
    logic       [    ID_W-1:0]            slot_id;
    slot_bad   = '0;
    list_bad   = '0;
    queue_bad  = '0;
    entry_bad  = '0;
    read_bad   = '0;
    part_bad   = '0;
    stream_bad = 1'b0;

    // Slots: an owned slot that is not its list's tail links to the next
    // place, and so does a popped slot that is not yet free
    for (int t = 0; t < NUM_TGT; t++) begin
      if (!u_dut.u_lists.tgt_free_r[t]) begin
        if (slot_live[t] && !u_dut.u_table.busy[owner_r[t]]) slot_bad[t] = 1'b1;
        if (!slot_live[t] && (owner_r[t] != u_dut.u_lists.pop_mshr_r)) slot_bad[t] = 1'b1;
        if ((TGT_IDX_W'(t) != u_dut.u_lists.tail_r[owner_r[t]]) &&
            (slot_live[t] || u_dut.u_table.busy[owner_r[t]])) begin
          if (!slot_live[u_dut.u_lists.next_r[t]] ||
              (owner_r[u_dut.u_lists.next_r[t]] != owner_r[t]) ||
              (pos_r[u_dut.u_lists.next_r[t]] != POS_W'(pos_r[t] + 1'b1))) begin
            slot_bad[t] = 1'b1;
          end
        end
      end
    end

    for (int m = 0; m < NUM_MSHR; m++) begin
      // Lists: head and tail owned, span and count agree
      owned = 0;
      for (int t = 0; t < NUM_TGT; t++) begin
        if (slot_live[t] && (int'(owner_r[t]) == m)) owned++;
      end
      if (owned != int'(u_dut.u_lists.tcount_r[m])) list_bad[m] = 1'b1;
      if (u_dut.u_table.busy[m]) begin
        if (!slot_live[head_now[m]] || (int'(owner_r[head_now[m]]) != m) ||
            !slot_live[u_dut.u_lists.tail_r[m]] || (int'(owner_r[u_dut.u_lists.tail_r[m]]) != m) ||
            (POS_W'(pos_r[u_dut.u_lists.tail_r[m]] - pos_r[head_now[m]]) !=
             POS_W'(u_dut.u_lists.tcount_r[m] - 1'b1))) begin
          list_bad[m] = 1'b1;
        end
      end

      // Queues: a waiting MSHR in one index queue, a fetch not yet sent in
      // the read queue
      if ((occurrences(
              u_dut.u_table.u_readyq.mem_r,
              u_dut.u_table.u_readyq.rd_ptr_r,
              int'(u_dut.u_table.u_readyq.count_r),
              m
          ) + occurrences(
              u_dut.u_table.u_againq.mem_r,
              u_dut.u_table.u_againq.rd_ptr_r,
              int'(u_dut.u_table.u_againq.count_r),
              m
          )) != int'(u_dut.u_table.state_r[m] == MS_WAIT)) begin
        queue_bad[m] = 1'b1;
      end
      if ((occurrences(
              u_dut.u_table.u_mrdq.mem_r,
              u_dut.u_table.u_mrdq.rd_ptr_r,
              int'(u_dut.u_table.u_mrdq.count_r),
              m
          ) + occurrences(
              u_dut.u_table.u_wideq.mem_r,
              u_dut.u_table.u_wideq.rd_ptr_r,
              int'(u_dut.u_table.u_wideq.count_r),
              m
          ) + int'(u_dut.u_table.widen_push_r && (int'(u_dut.u_table.widen_idx_r) == m))) !=
              int'(u_dut.u_table.pend_r[m] != '0)) begin
        queue_bad[m] = 1'b1;
      end

      // Entries: a fetch has sectors still to come
      if ((u_dut.u_table.state_r[m] == MS_FETCH) && ((u_dut.u_table.fetch_r[m] == '0) ||
                                             ((u_dut.u_table.arrived_r[m] & u_dut.u_table.fetch_r[m]) ==
                                              u_dut.u_table.fetch_r[m]))) begin
        entry_bad[m] = 1'b1;
      end

      // Reads: the sectors in flight are the fetched ones neither pending
      // nor arrived, and only a fetching MSHR has any
      if (u_dut.u_table.direct_r[m] && ((u_dut.u_table.pend_r[m] != '0) || (read_r[m] != '0) ||
                                       (u_dut.u_table.rd_cnt_r[m] != '0) || held_read[m])) begin
        read_bad[m] = 1'b1;
      end
      if (!u_dut.u_table.direct_r[m] && (u_dut.u_table.state_r[m] == MS_FETCH) &&
          ((read_r[m] | held_mask[m]) != (u_dut.u_table.fetch_r[m] & ~u_dut.u_table.pend_r[m] &
                                          ~u_dut.u_table.arrived_r[m]))) begin
        read_bad[m] = 1'b1;
      end
      if ((u_dut.u_table.state_r[m] != MS_FETCH) &&
          ((u_dut.u_table.pend_r[m] != '0) || (read_r[m] != '0) ||
           (u_dut.u_table.rd_cnt_r[m] != '0) || held_read[m])) begin
        read_bad[m] = 1'b1;
      end
      // A held read has sectors of its own, none of them sent, and is counted
      if (held_read[m] && ((held_mask[m] == '0) || ((held_mask[m] & read_r[m]) != '0) ||
                           (u_dut.u_table.rd_cnt_r[m] == '0)))
        read_bad[m] = 1'b1;
      if ((u_dut.u_table.pend_r[m] & ~u_dut.u_table.fetch_r[m]) != '0) read_bad[m] = 1'b1;
      if ((u_dut.u_table.pend_r[m] & u_dut.u_table.arrived_r[m]) != '0) read_bad[m] = 1'b1;
      if (u_dut.u_table.busy[m] && ((u_dut.u_table.arrived_r[m] & ~u_dut.u_table.fetch_r[m]) != '0))
        read_bad[m] = 1'b1;
      if (int'(u_dut.u_table.rd_cnt_r[m]) > ($countones(read_r[m]) + int'(held_read[m])))
        read_bad[m] = 1'b1;
    end

    // Payloads: each owned slot holds the id of its place in the reference list
    for (int t = 0; t < NUM_TGT; t++) begin
      slot_flit = xreq_flit_t'(u_dut.u_lists.u_tgt_ram.g_model.mem_r[t]);
      slot_id   = ref_r[owner_r[t]][POS_W'(pos_r[t]-pos_r[head_now[owner_r[t]]])];
      if (slot_live[t] &&
          ((slot_flit.hdr.txn[ID_W-1:0] != slot_id) || (slot_flit.data[ID_W-1:0] != slot_id)))
        slot_bad[t] = 1'b1;
    end

    // Partition counts
    for (int p = 0; p < NUM_PART; p++) begin
      owned = 0;
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (u_dut.u_table.busy[m] && (int'(u_dut.u_table.part_r[m]) == p)) owned++;
      end
      if (owned != int'(u_dut.u_table.part_cnt_r[p])) part_bad[p] = 1'b1;
    end

    // Stream: targets in flight, staged and still to stage make up the list
    remain = 0;
    if (u_dut.u_lists.cur_ptr_valid_r) begin
      remain = int'(POS_W'(pos_r[u_dut.u_lists.tail_r[u_dut.u_table.cur_idx_r]] - pos_r[u_dut.u_lists.cur_ptr_r])) + 1;
    end
    if (u_dut.u_table.cur_valid_r && u_dut.u_table.start_r) begin
      // Started and not yet loaded: nothing of the MSHR is staged or in flight
      if ((cur_flight != '0) || u_dut.u_table.stage_valid_r) stream_bad = 1'b1;
    end else if (u_dut.u_table.cur_valid_r) begin
      if (int'(u_dut.u_lists.tcount_r[u_dut.u_table.cur_idx_r]) !=
          (int'(cur_flight) + int'(u_dut.u_table.stage_valid_r) + remain)) begin
        stream_bad = 1'b1;
      end
      if (u_dut.u_lists.cur_ptr_valid_r && (!slot_live[u_dut.u_lists.cur_ptr_r] ||
                                    (owner_r[u_dut.u_lists.cur_ptr_r] != u_dut.u_table.cur_idx_r))) begin
        stream_bad = 1'b1;
      end
      if (u_dut.u_table.stage_valid_r && (u_dut.u_table.stage_idx_r != u_dut.u_table.cur_idx_r))
        stream_bad = 1'b1;
      if (u_dut.u_table.stage_valid_r &&
          ((stage_id != ref_r[u_dut.u_table.cur_idx_r][cur_flight[TGT_IDX_W-1:0]]) ||
           (stage_data[ID_W-1:0] != stage_id)))
        stream_bad = 1'b1;
      if (u_dut.u_lists.cur_ptr_valid_r &&
          (POS_W'(pos_r[u_dut.u_lists.cur_ptr_r] - pos_r[head_now[u_dut.u_table.cur_idx_r]]) !=
           POS_W'(cur_flight + POS_W'(u_dut.u_table.stage_valid_r))))
        stream_bad = 1'b1;
      if (u_dut.u_lists.place_r != POS_W'(cur_flight + POS_W'(u_dut.u_table.stage_valid_r)))
        stream_bad = 1'b1;
    end else if (u_dut.u_table.stage_valid_r || u_dut.u_table.start_r) begin
      stream_bad = 1'b1;
    end

    // An MSHR whose pop is still being applied is neither allocated again
    // nor a stream that reads its head now
    if (u_dut.u_lists.pop_valid_r &&
        ((alloc_ok_r && (u_dut.u_table.free_idx_r == u_dut.u_lists.pop_mshr_r)) ||
         (u_dut.u_table.start_r && (u_dut.u_table.cur_idx_r == u_dut.u_lists.pop_mshr_r))))
      stream_bad = 1'b1;

    // Flight: each target in flight is the next of its MSHR in list order. A
    // released MSHR has exactly its head in flight, an MSHR not streaming none.
    rank = '0;
    for (int pos = 0; pos < NUM_TGT; pos++) begin
      if (POS_W'(pos) < flight_r) begin
        if (taken_r[pos] != ref_r[taken_mshr_r[pos]][rank[taken_mshr_r[pos]][TGT_IDX_W-1:0]])
          stream_bad = 1'b1;
        rank[taken_mshr_r[pos]] = rank[taken_mshr_r[pos]] + 1'b1;
      end
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (u_dut.u_table.release_r[m] && (flight_of[m] != POS_W'(1))) stream_bad = 1'b1;
      if ((u_dut.u_table.state_r[m] != MS_STREAM) && (flight_of[m] != '0)) stream_bad = 1'b1;
      if ((u_dut.u_table.state_r[m] == MS_STREAM) !=
          ((u_dut.u_table.cur_valid_r && (int'(u_dut.u_table.cur_idx_r) == m)) ||
           u_dut.u_table.release_r[m]))
        stream_bad = 1'b1;
      if (u_dut.u_table.release_r[m] && u_dut.u_table.cur_valid_r &&
          (int'(u_dut.u_table.cur_idx_r) == m))
        stream_bad = 1'b1;
    end
  end

  assign fifo_bad = !fifo_ok(
      u_dut.u_table.u_readyq.wr_ptr_r,
      u_dut.u_table.u_readyq.rd_ptr_r,
      int'(u_dut.u_table.u_readyq.count_r)
  ) || !fifo_ok(
      u_dut.u_table.u_againq.wr_ptr_r,
      u_dut.u_table.u_againq.rd_ptr_r,
      int'(u_dut.u_table.u_againq.count_r)
  ) || !fifo_ok(
      u_dut.u_table.u_mrdq.wr_ptr_r,
      u_dut.u_table.u_mrdq.rd_ptr_r,
      int'(u_dut.u_table.u_mrdq.count_r)
  ) || !fifo_ok(
      u_dut.u_table.u_wideq.wr_ptr_r,
      u_dut.u_table.u_wideq.rd_ptr_r,
      int'(u_dut.u_table.u_wideq.count_r)
  );

  always_comb begin
    if (check) begin
      a_slots : assert (slot_bad == '0);
      a_lists : assert (list_bad == '0);
      a_queues : assert (queue_bad == '0);
      a_entries : assert (entry_bad == '0);
      a_reads : assert (read_bad == '0);
      a_parts : assert (part_bad == '0);
      a_stream : assert (!stream_bad);
      a_fifos : assert (!fifo_bad);
      a_alloc_room :
      assert (!alloc_ok_r || (!u_dut.u_table.busy[u_dut.u_table.free_idx_r] &&
                                             u_dut.u_lists.tgt_free_r[u_dut.u_lists.tgt_free_idx]));
      a_take_room : assert (!take_ok_r || u_dut.u_lists.tgt_free_r[u_dut.u_lists.tgt_free_idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // MSHRs re-armed while released
  logic [NUM_MSHR-1:0] refetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refetch_r <= '0;
    end else begin
      if (alloc) refetch_r[u_dut.u_table.cmd_idx] <= 1'b0;
      if (i_cmd_valid && (i_cmd.kind == MCMD_REARM) && u_dut.u_table.release_r[cmd_idx]) begin
        refetch_r[cmd_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      c_table_full : cover (u_dut.u_table.busy == '1);
      c_join : cover (join_cmd && (u_dut.u_table.state_r[cmd_idx] == MS_STREAM));
      c_retry : cover (stream_cmd && (i_cmd.kind == MCMD_AGAIN));
      c_free : cover (u_dut.u_table.free_now);
      // Host-coherent poison, and the payload of a later target replayed
      c_mark : cover (u_dut.u_table.mark_r != '0);
      c_mark_early : cover (i_stage_accept && stage_op.mmark && stage_op.mearly);
      c_mark_late : cover (i_stage_accept && stage_op.mmark && !stage_op.mearly);
      // Widening
      c_widen : cover (u_dut.u_table.widen);
      c_widen_beat : cover (u_dut.u_table.widen && i_fill_valid && (fill_idx == cmd_idx));
      c_widen_refused :
      cover (join_cmd && i_fill_valid && (fill_idx == cmd_idx) && fill_full &&
             ((i_cmd.fetch & ~u_dut.u_table.fetch_r[cmd_idx]) != '0));
      c_two_reads : cover (u_dut.u_table.rd_cnt_r[0] == 3'd2);
      c_second_target :
      cover (i_stage_accept && (cur_flight == POS_W'(1)) &&
                               (stage_data[ID_W-1:0] == ref_r[u_dut.u_table.stage_idx_r][1]));
      c_pop_second :
      cover ((i_cmd_valid && (i_cmd.kind == MCMD_POP)) &&
                            (u_dut.u_lists.tcount_r[cmd_idx] == POS_W'(2)) && (taken_r[0] != '0));
      // Stream release: the next MSHR starts behind a released one, which
      // then pops, queues again for a target that joined, or stops
      c_release : cover (u_dut.u_table.start_stream && u_dut.u_table.cur_release);
      c_requeue : cover (u_dut.u_table.requeue);
      c_release_stop :
      cover (stop_cmd && u_dut.u_table.release_r[cmd_idx] && u_dut.u_table.cur_valid_r);
      c_release_refetch : cover (u_dut.u_table.fill_last && refetch_r[fill_idx]);
    end
  end

endmodule
