// =============================================================================
// pbl_l2_inq_part.sv
// One partition queue of the slice input
// =============================================================================

module pbl_l2_inq_part
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int PART       = 0,
    parameter int HEAD_DEPTH = 7,
    parameter int HEAD_W     = $clog2(HEAD_DEPTH),
    parameter int SLOT_W     = $clog2(PARTQ_DEPTH),
    parameter int SET_W      = $clog2(SLICE_SETS)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Crossbar lanes
    input  logic      [SLICE_LANES-1:0]            i_push_valid,
    input  xreq_hdr_t [SLICE_LANES-1:0]            i_push_hdr,
    output logic                                   o_req_credit,
    output logic      [     SLOT_W-1:0]            o_tail,
    // Oldest unissued entry
    output logic                                   o_head_valid,
    output xreq_hdr_t                              o_head_hdr,
    output logic      [      SET_W-1:0]            o_head_set,
    output logic                                   o_head_token,
    output logic      [     SLOT_W-1:0]            o_issue_slot,
    output logic                                   o_issue_bank,
    // Same-set results for the head of this cycle, by the source issued last
    output logic      [   NUM_PART-1:0]            o_head_same,
    output logic                                   o_replay_same,
    output logic                                   o_walk_same,
    // Issue at T0, the heads of every queue and the sets a replay or walk uses
    input  logic                                   i_issue_valid,
    input  logic      [     PART_W-1:0]            i_issue_part,
    input  logic      [   NUM_PART-1:0][SET_W-1:0] i_head_sets,
    input  logic      [   NUM_PART-1:0]            i_head_tokens,
    input  logic      [      SET_W-1:0]            i_replay_set,
    input  logic      [      SET_W-1:0]            i_walk_set,
    // Pop and rewind from T4
    input  logic                                   i_pop_valid,
    input  logic      [     PART_W-1:0]            i_pop_part,
    input  logic                                   i_rewind_valid,
    input  logic      [     PART_W-1:0]            i_rewind_part,
    output logic                                   o_nonempty,
    // Refill from the header RAM
    output logic                                   o_refill_want,
    output logic      [     SLOT_W-1:0]            o_refill_slot,
    output logic      [     HEAD_W-1:0]            o_refill_index,
    output logic                                   o_refill_bank,
    input  logic                                   i_refill_grant,
    input  logic                                   i_land_valid,
    input  logic      [     PART_W-1:0]            i_land_part,
    input  logic      [     HEAD_W-1:0]            i_land_index,
    input  xreq_hdr_t                              i_land_hdr
);

  localparam int HEAD_CNT_W = HEAD_W + 1;
  localparam int CNT_W = SLOT_W + 1;

  function automatic logic [HEAD_W-1:0] head_index(input logic [HEAD_W-1:0] base,
                                                   input logic [HEAD_CNT_W-1:0] offset);
    logic [HEAD_CNT_W:0] sum;
    sum = (HEAD_CNT_W + 1)'(base) + (HEAD_CNT_W + 1)'(offset);
    if (sum >= (HEAD_CNT_W + 1)'(HEAD_DEPTH)) sum = sum - (HEAD_CNT_W + 1)'(HEAD_DEPTH);
    return sum[HEAD_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  // The queue keeps its oldest entries, issued or not, in a window of head
  // flops. A push goes straight into the window while the queue has nothing
  // waiting in the header RAM, and older entries come back from the RAM in
  // order as the window drains.
  xreq_hdr_t                   win_hdr_r       [HEAD_DEPTH];
  logic      [ HEAD_DEPTH-1:0] win_valid_r;
  logic      [     HEAD_W-1:0] win_first_r;
  logic      [ HEAD_CNT_W-1:0] win_count_r;
  logic      [     HEAD_W-1:0] issue_index_r;
  logic      [PARTQ_DEPTH-1:0] bank_r;
  logic      [     SLOT_W-1:0] head_r;
  logic      [     SLOT_W-1:0] tail_r;
  logic      [      CNT_W-1:0] count_r;
  logic      [      CNT_W-1:0] issued_r;
  logic                        push0;
  logic                        push1;
  logic      [     SLOT_W-1:0] slot0;
  logic      [     SLOT_W-1:0] slot1;
  logic                        pop;
  logic                        issue;
  logic                        rewind;
  logic      [     SLOT_W-1:0] issue_slot;
  logic                        backlog;
  logic      [ HEAD_CNT_W-1:0] room;
  logic                        open_one;
  logic                        open_two;
  logic      [     HEAD_W-1:0] tail_index;
  logic      [     HEAD_W-1:0] tail_index_next;
  logic                        direct0;
  logic                        direct1;
  logic      [     HEAD_W-1:0] direct_index0;
  logic      [     HEAD_W-1:0] direct_index1;
  logic                        refill;
  logic                        land;
  logic      [     HEAD_W-1:0] stay_index;
  logic      [     HEAD_W-1:0] step_index;
  logic      [   NUM_PART-1:0] head_same;
  logic                        replay_same;
  logic                        walk_same;
  logic      [   NUM_PART-1:0] head_same_r;
  logic                        replay_same_r;
  logic                        walk_same_r;
  logic                        stay_room;
  logic                        step_room;
  logic                        stay_head_valid;
  logic                        step_head_valid;
  logic                        head_valid_r;

  assign push0      = i_push_valid[0] && (i_push_hdr[0].part == PART_W'(PART));
  assign push1      = i_push_valid[1] && (i_push_hdr[1].part == PART_W'(PART));
  assign slot0      = tail_r;
  assign slot1      = tail_r + SLOT_W'(push0);
  assign pop        = i_pop_valid && (i_pop_part == PART_W'(PART));
  assign issue      = i_issue_valid && (i_issue_part == PART_W'(PART));
  assign rewind     = i_rewind_valid && (i_rewind_part == PART_W'(PART));
  assign issue_slot = head_r + SLOT_W'(issued_r);

  always_ff @(posedge i_clk) begin
    if (push0) bank_r[slot0] <= 1'b0;
    if (push1) bank_r[slot1] <= 1'b1;
    if (direct0) win_hdr_r[direct_index0] <= i_push_hdr[0];
    if (direct1) win_hdr_r[direct_index1] <= i_push_hdr[1];
    if (land) win_hdr_r[i_land_index] <= i_land_hdr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      tail_r        <= '0;
      count_r       <= '0;
      issued_r      <= '0;
      win_valid_r   <= '0;
      win_first_r   <= '0;
      win_count_r   <= '0;
      issue_index_r <= '0;
    end else begin
      tail_r  <= tail_r + SLOT_W'(push0) + SLOT_W'(push1);
      count_r <= count_r + CNT_W'(push0) + CNT_W'(push1) - CNT_W'(pop);
      if (pop) head_r <= head_r + 1'b1;
      if (rewind) begin
        issued_r <= '0;
      end else begin
        issued_r <= issued_r + CNT_W'(issue) - CNT_W'(pop);
      end

      // Window
      win_count_r <= win_count_r + HEAD_CNT_W'(direct0) + HEAD_CNT_W'(direct1) +
          HEAD_CNT_W'(refill) - HEAD_CNT_W'(pop);
      if (pop) begin
        win_first_r              <= head_index(win_first_r, HEAD_CNT_W'(1));
        win_valid_r[win_first_r] <= 1'b0;
      end
      if (direct0) win_valid_r[direct_index0] <= 1'b1;
      if (direct1) win_valid_r[direct_index1] <= 1'b1;
      if (land) win_valid_r[i_land_index] <= 1'b1;
      if (rewind) begin
        issue_index_r <= win_first_r;
      end else if (issue) begin
        issue_index_r <= head_index(issue_index_r, HEAD_CNT_W'(1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window placement
  // ---------------------------------------------------------------------------
  // Lane 0 is the older flit, so lane 1 follows it into the RAM whenever lane
  // 0 of this queue had to go there
  // The slots and the space are worked out from flops, and the lane valids
  // only select among them, because the lanes arrive late in the cycle
  assign backlog         = (count_r != CNT_W'(win_count_r));
  assign room            = HEAD_CNT_W'(HEAD_DEPTH) - win_count_r + HEAD_CNT_W'(pop);
  assign open_one        = !backlog && (room != '0);
  assign open_two        = !backlog && (room >= HEAD_CNT_W'(2));
  assign tail_index      = head_index(win_first_r, win_count_r);
  assign tail_index_next = head_index(win_first_r, win_count_r + HEAD_CNT_W'(1));
  assign direct0         = push0 && open_one;
  assign direct1         = push1 && (push0 ? open_two : open_one);
  assign direct_index0   = tail_index;
  assign direct_index1   = push0 ? tail_index_next : tail_index;

  // ---------------------------------------------------------------------------
  // Refill from the header RAM
  // ---------------------------------------------------------------------------
  assign o_refill_want   = backlog && ((win_count_r != HEAD_CNT_W'(HEAD_DEPTH)) || pop);
  assign refill          = i_refill_grant;
  assign o_refill_slot   = head_r + SLOT_W'(win_count_r);
  assign o_refill_index  = tail_index;
  assign o_refill_bank   = bank_r[o_refill_slot];
  assign land            = i_land_valid && (i_land_part == PART_W'(PART));

  // ---------------------------------------------------------------------------
  // Head and same-set check
  // ---------------------------------------------------------------------------
  assign o_head_valid    = head_valid_r;
  assign o_head_hdr      = win_hdr_r[issue_index_r];
  assign o_head_set      = SET_W'(o_head_hdr.line);
  assign o_head_token    = (o_head_hdr.kind == XREQ_TOKEN);

  // The head of the next cycle is the entry at the head index if this queue
  // does not issue now (at the first entry after a rewind), or the entry after
  // it if it does. Both are compared with every set that may issue now and
  // the results are registered. The tag pipeline registers its own grant and
  // picks the result a cycle later, so no compare waits for the T0 grant.
  assign stay_index      = rewind ? win_first_r : issue_index_r;
  assign step_index      = head_index(issue_index_r, HEAD_CNT_W'(1));

  // Token flag and set of a header
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SET_W:0] key_of(input xreq_hdr_t hdr);
    return {hdr.kind == XREQ_TOKEN, SET_W'(hdr.line)};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Key of the entry at a window index after this cycle's writes, the landing
  // entry last
  function automatic logic [SET_W:0] next_key(input logic [HEAD_W-1:0] index);
    logic [SET_W:0] key;
    key = key_of(win_hdr_r[index]);
    if (direct0 && (direct_index0 == index)) key = key_of(i_push_hdr[0]);
    if (direct1 && (direct_index1 == index)) key = key_of(i_push_hdr[1]);
    if (land && (i_land_index == index)) key = key_of(i_land_hdr);
    return key;
  endfunction

  function automatic logic next_valid(input logic [HEAD_W-1:0] index);
    return (win_valid_r[index] && !(pop && (win_first_r == index))) ||
        (direct0 && (direct_index0 == index)) || (direct1 && (direct_index1 == index)) ||
        (land && (i_land_index == index));
  endfunction

  // Entry PART of the head results holds the entry after the head, which
  // follows this queue's own issue
  always_comb begin
    logic [SET_W:0] stay_key;
    logic [SET_W:0] step_key;
    stay_key = next_key(stay_index);
    step_key = next_key(step_index);
    for (int p = 0; p < NUM_PART; p++) begin
      head_same[p] = !i_head_tokens[p] && !stay_key[SET_W] && (stay_key[SET_W-1:0] == i_head_sets[p]);
    end
    head_same[PART] = !o_head_token && !step_key[SET_W] && (step_key[SET_W-1:0] == o_head_set);
    replay_same = !stay_key[SET_W] && (stay_key[SET_W-1:0] == i_replay_set);
    walk_same = !stay_key[SET_W] && (stay_key[SET_W-1:0] == i_walk_set);
  end

  always_ff @(posedge i_clk) begin
    head_same_r   <= head_same;
    replay_same_r <= replay_same;
    walk_same_r   <= walk_same;
  end

  // Head valid of the next cycle, selected by the issue in the same way
  assign stay_room = rewind || ((issued_r - CNT_W'(pop)) < CNT_W'(HEAD_DEPTH));
  assign step_room = (issued_r + CNT_W'(1) - CNT_W'(pop)) < CNT_W'(HEAD_DEPTH);
  assign stay_head_valid = stay_room && next_valid(stay_index);
  assign step_head_valid = step_room && next_valid(step_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= issue ? step_head_valid : stay_head_valid;
    end
  end

  assign o_head_same   = head_same_r;
  assign o_replay_same = replay_same_r;
  assign o_walk_same   = walk_same_r;
  assign o_nonempty    = (count_r != '0);
  assign o_req_credit  = pop;
  assign o_issue_bank  = bank_r[issue_slot];
  assign o_tail        = tail_r;
  assign o_issue_slot  = issue_slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r + CNT_W'(push0) + CNT_W'(push1)) <= CNT_W'(PARTQ_DEPTH) + CNT_W'(pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (issued_r != '0));
  a_issue_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> o_head_valid);
  a_issue_not_rewound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && rewind));
  a_pop_not_rewound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pop && rewind));
  a_window_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(win_count_r) <= HEAD_DEPTH) && (CNT_W'(win_count_r) <= count_r));
  a_issued_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CNT_W'(issued_r) <= CNT_W'(win_count_r));
  a_pop_from_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> win_valid_r[win_first_r]);
  a_land_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> !win_valid_r[i_land_index]);
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r == ((issued_r < CNT_W'(HEAD_DEPTH)) && win_valid_r[issue_index_r]));
  a_refill_has_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill |-> backlog);
`endif

endmodule
