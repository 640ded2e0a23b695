// =============================================================================
// pbl_xbar_in_formal.sv
// Formal harness for the crossbar request input
// =============================================================================

module pbl_xbar_in_formal
  import pbl_pkg::*;
#(
    parameter int NUM_SLICE  = 2,
    parameter int IN_DEPTH   = 2,
    parameter int HOLD_DEPTH = 2,
    parameter int SEQ_W      = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    // Source: flits to bucket 0 or 1
    input logic                 i_valid,
    input logic                 i_bucket,
    // Sequencer: hold one bucket, drain its old slice, flip and release
    input logic                 i_hold_start,
    input logic                 i_hold_bucket,
    input logic                 i_drain_start,
    input logic                 i_flip,
    input logic [  SLICE_W-1:0] i_flip_slice,
    // Slice side
    input logic [NUM_SLICE-1:0] i_grant
);

  localparam int NUM_BKT = 2;
  localparam int NUM_SLOT = IN_DEPTH + HOLD_DEPTH + 1;
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int IN_PTR_W = clog2_min1(IN_DEPTH);
  localparam int HOLD_PTR_W = clog2_min1(HOLD_DEPTH);
  localparam int HDR_W = $bits(xreq_hdr_t);
  localparam int CNT_W = SLOT_W + 1;

  xreq_flit_t                               flit;
  logic                                     credit;
  logic       [NUM_BUCKET-1:0][SLICE_W-1:0] bucket_slice;
  logic       [NUM_BUCKET-1:0]              hold_mask;
  logic                                     drain_req;
  logic                                     drain_pending;
  logic                                     hold_empty;
  logic                                     req_valid;
  logic       [ NUM_SLICE-1:0]              req_slice;
  xreq_hdr_t                                req_hdr;
  logic       [  SECTOR_W-1:0]              rdata;

  // ---------------------------------------------------------------------------
  // Source and sequencer model
  // ---------------------------------------------------------------------------
  // Each bucket numbers its flits. A hold begins only once the last release
  // has emptied the hold queue. A flip ends the hold, changes the held
  // bucket's slice and releases in the next cycle, as the sequencer does.
  logic       [   NUM_BKT-1:0][  SEQ_W-1:0] seq_in_r;
  logic       [   NUM_BKT-1:0][  SEQ_W-1:0] seq_out_r;
  logic       [  IN_CNT_W-1:0]              credit_r;
  logic                                     holding_r;
  logic                                     held_bucket_r;
  logic       [   NUM_BKT-1:0][SLICE_W-1:0] table_r;
  logic                                     drain_asked_r;
  logic                                     drain_done_r;
  logic                                     release_r;
  logic       [   NUM_BKT-1:0][  SEQ_W-1:0] before_r;
  logic                                     data_grant;
  logic                                     grant_bucket;
  logic                                     flip;
  logic                                     payload_due_r;
  logic       [       SEQ_W:0]              payload_want_r;

  assign flip = holding_r && drain_done_r && i_flip;
  assign drain_req = holding_r && i_drain_start && !drain_pending;

  always_comb begin
    flit                 = '0;
    flit.hdr.kind        = XREQ_LOAD;
    flit.hdr.line        = LINE_ADDR_W'(i_bucket);
    flit.hdr.txn         = XTXN_W'(seq_in_r[i_bucket]);
    flit.hdr.sector_mask = 4'b0001;
    flit.data            = SECTOR_W'({i_bucket, seq_in_r[i_bucket]});
    bucket_slice         = '0;
    hold_mask            = '0;
    for (int bkt = 0; bkt < NUM_BKT; bkt++) begin
      bucket_slice[bkt] = table_r[bkt];
      hold_mask[bkt]    = holding_r && (held_bucket_r == 1'(bkt));
    end
  end

  assign data_grant   = (i_grant != '0) && (req_hdr.kind != XREQ_TOKEN);
  assign grant_bucket = req_hdr.bucket[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r      <= '0;
      seq_out_r     <= '0;
      credit_r      <= IN_CNT_W'(IN_DEPTH);
      holding_r     <= 1'b0;
      table_r       <= '0;
      drain_asked_r <= 1'b0;
      drain_done_r  <= 1'b0;
      release_r     <= 1'b0;
      before_r      <= '0;
      payload_due_r <= 1'b0;
    end else begin
      if (i_valid) seq_in_r[i_bucket] <= seq_in_r[i_bucket] + 1'b1;
      if (data_grant) seq_out_r[grant_bucket] <= seq_out_r[grant_bucket] + 1'b1;
      credit_r <= credit_r - IN_CNT_W'(i_valid) + IN_CNT_W'(credit);

      // flits of the bucket that arrived before its hold began
      if (data_grant && (before_r[grant_bucket] != '0)) begin
        before_r[grant_bucket] <= before_r[grant_bucket] - 1'b1;
      end
      if (drain_req) drain_asked_r <= 1'b1;
      if (drain_asked_r && !drain_pending) drain_done_r <= 1'b1;
      release_r <= flip;
      if (flip) begin
        holding_r              <= 1'b0;
        drain_asked_r          <= 1'b0;
        drain_done_r           <= 1'b0;
        table_r[held_bucket_r] <= i_flip_slice;
      end
      if (!holding_r && !release_r && hold_empty && i_hold_start) begin
        holding_r <= 1'b1;
        held_bucket_r <= i_hold_bucket;
        drain_asked_r <= 1'b0;
        drain_done_r <= 1'b0;
        before_r[i_hold_bucket]  <= seq_in_r[i_hold_bucket] - seq_out_r[i_hold_bucket] -
            SEQ_W'(data_grant && (grant_bucket == i_hold_bucket));
      end

      payload_due_r  <= data_grant;
      payload_want_r <= {grant_bucket, req_hdr.txn[SEQ_W-1:0]};
    end
  end

  pbl_xbar_in #(
      .NUM_SLICE (NUM_SLICE),
      .SRC_CODE  ('0),
      .IN_DEPTH  (IN_DEPTH),
      .HOLD_DEPTH(HOLD_DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .i_flit         (flit),
      .i_part         ('0),
      .o_credit       (credit),
      .i_bucket_slice (bucket_slice),
      .i_hold_mask    (hold_mask),
      .i_drain_req    (drain_req),
      .i_drain_slice  (table_r[held_bucket_r]),
      .o_drain_pending(drain_pending),
      .i_release      (release_r),
      .o_hold_empty   (hold_empty),
      .o_req_valid    (req_valid),
      .o_req_slice    (req_slice),
      .o_req_hdr      (req_hdr),
      .i_grant        (i_grant),
      .o_rdata        (rdata)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_comb begin
    if (check) begin
      assume (!i_valid || (credit_r != '0));
      assume (int'(i_flip_slice) < NUM_SLICE);
      assume ((i_grant & ~({NUM_SLICE{req_valid}} & req_slice)) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [NUM_SLICE-1:0] table_select;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      table_select[slice] = (table_r[grant_bucket] == SLICE_W'(slice));
    end
  end

  always_comb begin
    if (check) begin
      // per bucket in arrival order, none lost or repeated, with its own payload
      a_order : assert (!data_grant || (req_hdr.txn[SEQ_W-1:0] == seq_out_r[grant_bucket]));
      a_bucket : assert (!data_grant || (req_hdr.bucket[BUCKET_W-1:1] == '0));
      a_payload : assert (!payload_due_r || (rdata[SEQ_W:0] == payload_want_r));
      // no flit that arrived during a hold leaves before the release
      a_held : assert (!(data_grant && hold_mask[grant_bucket]) || (before_r[grant_bucket] != '0));
      // every flit goes to the slice its bucket maps to, released flits by the new table
      a_route :
      assert (!(req_valid && (req_hdr.kind != XREQ_TOKEN)) || (req_slice == table_select));
    end
  end

  // ---------------------------------------------------------------------------
  // Structure invariants
  // ---------------------------------------------------------------------------
  // Per bucket, the flits not yet granted sit in the hold queue, then the route
  // stage, then the input FIFO, numbered on from seq_out_r. A flit released
  // from the hold queue into the route stage is older than those left there. Every payload slot
  // is free or named by exactly one of them.
  xreq_hdr_t [  IN_DEPTH-1:0]             fifo_hdr;
  logic      [  IN_DEPTH-1:0][SLOT_W-1:0] fifo_slot;
  xreq_hdr_t [HOLD_DEPTH-1:0]             hold_hdr;
  logic      [HOLD_DEPTH-1:0][SLOT_W-1:0] hold_slot;
  logic      [   NUM_BKT-1:0][ SEQ_W-1:0] next_seq;
  logic      [   NUM_BKT-1:0][ CNT_W-1:0] in_flight;
  logic      [  NUM_SLOT-1:0][ CNT_W-1:0] owners;
  logic                                   entries_good;
  logic                                   route_slot;
  logic                                   held_good;
  logic                                   passed_hold;

  function automatic logic entry_good(input xreq_hdr_t hdr, input logic [SLOT_W-1:0] slot,
                                      input logic [SEQ_W-1:0] seq);
    return (hdr.kind == XREQ_LOAD) && (hdr.bucket[BUCKET_W-1:1] == '0) &&
        (hdr.txn[SEQ_W-1:0] == seq) && (int'(slot) < NUM_SLOT) &&
        (u_dut.u_payload.g_model.mem_r[slot][SEQ_W:0] == {hdr.bucket[0], seq});
  endfunction

  assign route_slot = u_dut.route_valid_r && u_dut.route_has_slot_r;

  always_comb begin
    next_seq = seq_out_r;
    entries_good = 1'b1;
    passed_hold = 1'b0;
    held_good    = !(u_dut.route_valid_r && u_dut.route_held_r &&
                     (u_dut.route_hdr_r.bucket[0] != held_bucket_r));
    owners = '0;
    for (int slot = 0; slot < NUM_SLOT; slot++) owners[slot] = CNT_W'(u_dut.free_r[slot]);

    if (route_slot && !u_dut.route_from_src_r) begin
      if (!entry_good(u_dut.route_hdr_r, u_dut.route_slot_r, next_seq[u_dut.route_hdr_r.bucket[0]]))
        entries_good = 1'b0;
      next_seq[u_dut.route_hdr_r.bucket[0]] = next_seq[u_dut.route_hdr_r.bucket[0]] + 1'b1;
      owners[u_dut.route_slot_r] = owners[u_dut.route_slot_r] + 1'b1;
    end

    for (int pos = 0; pos < HOLD_DEPTH; pos++) begin
      {hold_hdr[pos], hold_slot[pos]} =
          u_dut.u_hold_fifo.mem_r[(int'(u_dut.u_hold_fifo.rd_ptr_r) + pos) % HOLD_DEPTH];
      if (HOLD_CNT_W'(pos) < u_dut.u_hold_fifo.count_r) begin
        if (!entry_good(hold_hdr[pos], hold_slot[pos], next_seq[hold_hdr[pos].bucket[0]]))
          entries_good = 1'b0;
        next_seq[hold_hdr[pos].bucket[0]] = next_seq[hold_hdr[pos].bucket[0]] + 1'b1;
        if (hold_hdr[pos].bucket[0] != held_bucket_r) held_good = 1'b0;
        if (route_slot && u_dut.route_from_src_r && !u_dut.route_held_r &&
            (u_dut.route_hdr_r.bucket[0] == hold_hdr[pos].bucket[0]))
          passed_hold = 1'b1;
        owners[hold_slot[pos]] = owners[hold_slot[pos]] + 1'b1;
      end
    end

    if (route_slot && u_dut.route_from_src_r) begin
      if (!entry_good(u_dut.route_hdr_r, u_dut.route_slot_r, next_seq[u_dut.route_hdr_r.bucket[0]]))
        entries_good = 1'b0;
      next_seq[u_dut.route_hdr_r.bucket[0]] = next_seq[u_dut.route_hdr_r.bucket[0]] + 1'b1;
      owners[u_dut.route_slot_r] = owners[u_dut.route_slot_r] + 1'b1;
    end

    for (int pos = 0; pos < IN_DEPTH; pos++) begin
      {fifo_hdr[pos], fifo_slot[pos]} =
          u_dut.u_in_fifo.mem_r[(int'(u_dut.u_in_fifo.rd_ptr_r) + pos) % IN_DEPTH];
      if (IN_CNT_W'(pos) < u_dut.u_in_fifo.count_r) begin
        if (!entry_good(fifo_hdr[pos], fifo_slot[pos], next_seq[fifo_hdr[pos].bucket[0]]))
          entries_good = 1'b0;
        next_seq[fifo_hdr[pos].bucket[0]] = next_seq[fifo_hdr[pos].bucket[0]] + 1'b1;
        owners[fifo_slot[pos]] = owners[fifo_slot[pos]] + 1'b1;
      end
    end

    for (int bkt = 0; bkt < NUM_BKT; bkt++) begin
      in_flight[bkt] = CNT_W'(SEQ_W'(seq_in_r[bkt] - seq_out_r[bkt]));
    end
  end

  always_comb begin
    if (check) begin
      a_entries : assert (entries_good);
      a_all_held : assert (next_seq == seq_in_r);
      a_credits :
      assert ((int'(credit_r) + int'(u_dut.u_in_fifo.count_r) + int'(credit) +
               int'(u_dut.route_valid_r && u_dut.route_from_src_r)) == IN_DEPTH);
      a_in_ring :
      assert (u_dut.u_in_fifo.wr_ptr_r == IN_PTR_W'((int'(u_dut.u_in_fifo.rd_ptr_r) +
                                                    int'(u_dut.u_in_fifo.count_r)) % IN_DEPTH));
      a_hold_ring :
      assert (u_dut.u_hold_fifo.wr_ptr_r == HOLD_PTR_W'((int'(u_dut.u_hold_fifo.rd_ptr_r) +
                                                        int'(u_dut.u_hold_fifo.count_r)) %
                                                       HOLD_DEPTH));
      a_in_count : assert (int'(u_dut.u_in_fifo.count_r) <= IN_DEPTH);
      a_hold_count : assert (int'(u_dut.u_hold_fifo.count_r) <= HOLD_DEPTH);
      a_route_kind :
      assert (!u_dut.route_valid_r || (u_dut.route_is_drain_r ?
          ((u_dut.route_hdr_r.kind == XREQ_TOKEN) && !u_dut.route_has_slot_r &&
           !u_dut.route_held_r && !u_dut.route_from_src_r) :
          ((u_dut.route_hdr_r.kind == XREQ_LOAD) && u_dut.route_has_slot_r &&
           (u_dut.route_from_src_r || !u_dut.route_held_r))));
      a_route_dest :
      assert (!(u_dut.route_valid_r && !u_dut.route_is_drain_r && !u_dut.route_held_r) ||
              ((u_dut.route_sent_r == '0) && (u_dut.route_dest_r ==
                                              NUM_SLICE'(1) << table_r[u_dut.route_hdr_r.bucket[0]])));
      a_table_range : assert ((int'(table_r[0]) < NUM_SLICE) && (int'(table_r[1]) < NUM_SLICE));
      a_before_held :
      assert (!(holding_r && u_dut.route_valid_r && !u_dut.route_held_r &&
                !u_dut.route_is_drain_r && (u_dut.route_hdr_r.bucket[0] == held_bucket_r)) ||
              (before_r[held_bucket_r] != '0));
      a_before_count :
      assert (!holding_r || (CNT_W'(before_r[held_bucket_r]) <= in_flight[held_bucket_r]));
      a_not_passed : assert (!passed_hold);
      a_release_ends_hold : assert (!(release_r && holding_r));
      a_hold_not_releasing : assert (!(holding_r && u_dut.releasing_r));
      a_hold_bucket : assert (!holding_r || held_good);
      a_hold_idle :
      assert (holding_r || u_dut.releasing_r || release_r ||
              ((u_dut.u_hold_fifo.count_r == '0) && !(u_dut.route_valid_r && u_dut.route_held_r)));
      a_drain_done : assert (!drain_done_r || drain_asked_r);
      a_drained :
      assert (!(holding_r && drain_asked_r && (drain_done_r || !drain_pending) &&
                u_dut.route_valid_r &&
                !u_dut.route_held_r && !u_dut.route_is_drain_r &&
                (u_dut.route_hdr_r.bucket[0] == held_bucket_r)));
      a_drain_ahead : assert (u_dut.drain_ahead_r <= u_dut.u_in_fifo.count_r);
    end
  end

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    always_comb begin
      if (check) begin
        a_one_owner : assert (owners[slot] == CNT_W'(1));
      end
    end
  end

endmodule
