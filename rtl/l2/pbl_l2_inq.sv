// =============================================================================
// pbl_l2_inq.sv
// Slice input queues, one per partition
// =============================================================================

module pbl_l2_inq
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 256
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Crossbar lanes
    input  logic       [       SLICE_LANES-1:0]               i_push_valid,
    input  xreq_flit_t [       SLICE_LANES-1:0]               i_push_flit,
    output logic       [          NUM_PART-1:0]               o_req_credit,
    // Oldest unissued entry of each queue
    output logic       [          NUM_PART-1:0]               o_head_valid,
    output xreq_hdr_t  [          NUM_PART-1:0]               o_head_hdr,
    // Same-set results of each head, by the source issued in the last cycle
    output logic       [          NUM_PART-1:0][NUM_PART-1:0] o_head_same,
    output logic       [          NUM_PART-1:0]               o_replay_same,
    output logic       [          NUM_PART-1:0]               o_walk_same,
    // Issue at T0, payload one cycle later
    input  logic                                              i_issue_valid,
    input  logic       [            PART_W-1:0]               i_issue_part,
    output logic       [          SECTOR_W-1:0]               o_issue_data,
    // Sets of the replay offered at T0 and of the set walker
    input  logic       [$clog2(SLICE_SETS)-1:0]               i_replay_set,
    input  logic       [$clog2(SLICE_SETS)-1:0]               i_walk_set,
    // Pop and rewind from T4
    input  logic                                              i_pop_valid,
    input  logic       [            PART_W-1:0]               i_pop_part,
    input  logic                                              i_rewind_valid,
    input  logic       [            PART_W-1:0]               i_rewind_part,
    output logic       [          NUM_PART-1:0]               o_nonempty
);

  // Seven head entries cover the four issued operations in T1 to T4, the one
  // issuing at T0 and the three-cycle refill from the header RAM, so one
  // partition can issue every cycle from a backlog.
  localparam int HEAD_DEPTH = 7;
  localparam int HEAD_W = $clog2(HEAD_DEPTH);
  localparam int SLOT_W = $clog2(PARTQ_DEPTH);
  localparam int SET_W = $clog2(SLICE_SETS);

  xreq_hdr_t [SLICE_LANES-1:0]             push_hdr;
  logic      [   NUM_PART-1:0][SLOT_W-1:0] tail_all;
  logic      [   NUM_PART-1:0][SLOT_W-1:0] issue_slot_all;
  logic      [   NUM_PART-1:0]             issue_bank;
  logic      [   NUM_PART-1:0][ SET_W-1:0] head_set;
  logic      [   NUM_PART-1:0]             head_token;
  logic      [   NUM_PART-1:0]             refill_want;
  logic      [   NUM_PART-1:0]             refill_grant;
  logic      [   NUM_PART-1:0][SLOT_W-1:0] refill_slot_all;
  logic      [   NUM_PART-1:0][HEAD_W-1:0] refill_index_all;
  logic      [   NUM_PART-1:0]             refill_bank_all;
  logic                                    land_valid;
  logic      [     PART_W-1:0]             land_part;
  logic      [     HEAD_W-1:0]             land_index;
  xreq_hdr_t                               land_hdr;

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_lane
    assign push_hdr[lane] = i_push_flit[lane].hdr;
  end

  // ---------------------------------------------------------------------------
  // Per-partition queues
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PART; p++) begin : g_queue
    pbl_l2_inq_part #(
        .SLICE_SETS(SLICE_SETS),
        .PART      (p),
        .HEAD_DEPTH(HEAD_DEPTH)
    ) u_part (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push_valid  (i_push_valid),
        .i_push_hdr    (push_hdr),
        .o_req_credit  (o_req_credit[p]),
        .o_tail        (tail_all[p]),
        .o_head_valid  (o_head_valid[p]),
        .o_head_hdr    (o_head_hdr[p]),
        .o_head_set    (head_set[p]),
        .o_head_token  (head_token[p]),
        .o_issue_slot  (issue_slot_all[p]),
        .o_issue_bank  (issue_bank[p]),
        .o_head_same   (o_head_same[p]),
        .o_replay_same (o_replay_same[p]),
        .o_walk_same   (o_walk_same[p]),
        .i_issue_valid (i_issue_valid),
        .i_issue_part  (i_issue_part),
        .i_head_sets   (head_set),
        .i_head_tokens (head_token),
        .i_replay_set  (i_replay_set),
        .i_walk_set    (i_walk_set),
        .i_pop_valid   (i_pop_valid),
        .i_pop_part    (i_pop_part),
        .i_rewind_valid(i_rewind_valid),
        .i_rewind_part (i_rewind_part),
        .o_nonempty    (o_nonempty[p]),
        .o_refill_want (refill_want[p]),
        .o_refill_slot (refill_slot_all[p]),
        .o_refill_index(refill_index_all[p]),
        .o_refill_bank (refill_bank_all[p]),
        .i_refill_grant(refill_grant[p]),
        .i_land_valid  (land_valid),
        .i_land_part   (land_part),
        .i_land_index  (land_index),
        .i_land_hdr    (land_hdr)
    );
  end

  // ---------------------------------------------------------------------------
  // Payload and header banks
  // ---------------------------------------------------------------------------
  pbl_l2_inq_store #(
      .SLICE_SETS(SLICE_SETS),
      .HEAD_DEPTH(HEAD_DEPTH)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (i_push_valid),
      .i_push_flit   (i_push_flit),
      .i_tail        (tail_all),
      .i_issue_valid (i_issue_valid),
      .i_issue_part  (i_issue_part),
      .i_issue_slot  (issue_slot_all),
      .i_issue_bank  (issue_bank),
      .o_issue_data  (o_issue_data),
      .i_refill_want (refill_want),
      .i_refill_slot (refill_slot_all),
      .i_refill_index(refill_index_all),
      .i_refill_bank (refill_bank_all),
      .o_refill_grant(refill_grant),
      .o_land_valid  (land_valid),
      .o_land_part   (land_part),
      .o_land_index  (land_index),
      .o_land_hdr    (land_hdr)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_credit));
`endif

endmodule
