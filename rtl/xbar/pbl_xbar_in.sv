// =============================================================================
// pbl_xbar_in.sv
// Request input FIFO, route stage and hold queue
// =============================================================================

module pbl_xbar_in
  import pbl_pkg::*;
#(
    parameter int               NUM_SLICE  = 16,
    parameter logic [SRC_W-1:0] SRC_CODE   = '0,
    parameter int               IN_DEPTH   = XBAR_IN_DEPTH,
    parameter int               HOLD_DEPTH = 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Source side
    input  logic                                     i_valid,
    input  xreq_flit_t                               i_flit,
    input  logic       [    PART_W-1:0]              i_part,
    output logic                                     o_credit,
    // Routing configuration
    input  logic       [NUM_BUCKET-1:0][SLICE_W-1:0] i_bucket_slice,
    input  logic       [NUM_BUCKET-1:0]              i_hold_mask,
    // Migration control
    input  logic                                     i_drain_req,
    input  logic       [   SLICE_W-1:0]              i_drain_slice,
    output logic                                     o_drain_pending,
    input  logic                                     i_release,
    output logic                                     o_hold_empty,
    // Slice side
    output logic                                     o_req_valid,
    output logic       [ NUM_SLICE-1:0]              o_req_slice,
    output xreq_hdr_t                                o_req_hdr,
    input  logic       [ NUM_SLICE-1:0]              i_grant,
    output logic       [  SECTOR_W-1:0]              o_rdata
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // One slot beyond the two queues covers a released flit in the route stage
  // while the FIFO is full again behind it.
  localparam int NUM_SLOT = IN_DEPTH + HOLD_DEPTH + 1;
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int HDR_W = $bits(xreq_hdr_t);
  localparam int ENTRY_W = HDR_W + SLOT_W;
  localparam int IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);

  xreq_hdr_t                  arrive_hdr;
  logic      [    SLOT_W-1:0] alloc_slot;
  logic      [  NUM_SLOT-1:0] free_r;
  logic      [  NUM_SLOT-1:0] free_nxt;

  logic      [   ENTRY_W-1:0] in_head;
  logic                       in_empty;
  logic                       in_full;
  logic      [  IN_CNT_W-1:0] in_count;
  logic      [   ENTRY_W-1:0] hold_head;
  logic                       hold_empty;
  logic                       hold_full;
  logic      [HOLD_CNT_W-1:0] hold_count;

  logic                       route_valid_r;
  xreq_hdr_t                  route_hdr_r;
  logic      [    SLOT_W-1:0] route_slot_r;
  logic                       route_has_slot_r;
  logic                       route_from_src_r;
  logic                       route_is_drain_r;
  logic                       route_held_r;
  logic      [ NUM_SLICE-1:0] route_dest_r;
  logic      [ NUM_SLICE-1:0] route_sent_r;

  logic                       route_done_send;
  logic                       route_done_hold;
  logic                       route_leave;
  logic                       route_open;
  logic                       load_hold;
  logic                       load_drain;
  logic                       load_fifo;

  xreq_hdr_t                  load_hdr;
  logic      [    SLOT_W-1:0] load_slot;
  logic                       load_held;
  logic      [ NUM_SLICE-1:0] load_dest;
  xreq_hdr_t                  fifo_hdr;
  xreq_hdr_t                  held_hdr;
  xreq_hdr_t                  drain_hdr;

  logic                       drain_pending_r;
  logic      [  IN_CNT_W-1:0] drain_ahead_r;
  logic      [   SLICE_W-1:0] drain_slice_r;
  logic      [    PART_W-1:0] drain_part_r;
  logic                       drain_ready;
  logic                       drain_bypass;
  logic                       held_stall_r;
  logic                       releasing_r;
  logic                       credit_r;

  // ---------------------------------------------------------------------------
  // Arrival: stamp header, take a payload slot
  // ---------------------------------------------------------------------------
  always_comb begin
    arrive_hdr        = i_flit.hdr;
    arrive_hdr.src    = SRC_CODE;
    arrive_hdr.part   = i_part;
    arrive_hdr.bucket = bucket_of(i_flit.hdr.line);
  end

  always_comb begin
    alloc_slot = '0;
    for (int idx = NUM_SLOT - 1; idx >= 0; idx--) begin
      if (free_r[idx]) alloc_slot = SLOT_W'(idx);
    end
  end

  always_comb begin
    free_nxt = free_r;
    if (i_valid) free_nxt[alloc_slot] = 1'b0;
    if (route_done_send && route_has_slot_r) free_nxt[route_slot_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  pbl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data ({arrive_hdr, alloc_slot}),
      .i_pop  (load_fifo),
      .o_data (in_head),
      .o_empty(in_empty),
      .o_full (in_full),
      .o_count(in_count)
  );

  pbl_sram_2p #(
      .DEPTH(NUM_SLOT),
      .WIDTH(SECTOR_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_ren  (i_rst_n && (i_grant != '0)),
      .i_raddr(route_slot_r),
      .o_rdata(o_rdata),
      .i_wen  (i_valid),
      .i_waddr(alloc_slot),
      .i_wdata(i_flit.data)
  );

  // ---------------------------------------------------------------------------
  // Hold queue
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (route_done_hold),
      .i_data ({route_hdr_r, route_slot_r}),
      .i_pop  (load_hold),
      .o_data (hold_head),
      .o_empty(hold_empty),
      .o_full (hold_full),
      .o_count(hold_count)
  );

  // ---------------------------------------------------------------------------
  // Route stage: leave and load
  // ---------------------------------------------------------------------------
  // A held flit may be pushed into a full hold queue while releasing, because
  // the release loads the hold head in the same cycle.
  assign route_done_send = route_valid_r && !route_held_r &&
      ((route_dest_r & ~(route_sent_r | i_grant)) == '0);
  assign route_done_hold = route_valid_r && route_held_r && (!hold_full || releasing_r);
  assign route_leave = route_done_send || route_done_hold;
  assign route_open = !route_valid_r || route_leave;

  assign drain_ready = drain_pending_r && (drain_ahead_r == '0);
  assign load_hold = route_open && releasing_r && !hold_empty;
  assign load_drain = route_open && !load_hold && drain_ready;
  assign load_fifo = route_open && !releasing_r && !i_release && !drain_ready && !in_empty;

  assign fifo_hdr = xreq_hdr_t'(in_head[ENTRY_W-1:SLOT_W]);
  assign held_hdr = xreq_hdr_t'(hold_head[ENTRY_W-1:SLOT_W]);

  always_comb begin
    drain_hdr       = '0;
    drain_hdr.kind  = XREQ_TOKEN;
    drain_hdr.token = TOKEN_DRAIN;
    drain_hdr.src   = SRC_CODE;
    drain_hdr.part  = drain_part_r;
    drain_hdr.scope = SCOPE_GPU;
  end

  // Decoded with compares rather than a shift. Yosys tries to share every pair
  // of variable shifts in the flattened crossbar, and generic synthesis stalls.
  function automatic logic [NUM_SLICE-1:0] slice_select(input logic [SLICE_W-1:0] slice);
    logic [NUM_SLICE-1:0] select;
    for (int index = 0; index < NUM_SLICE; index++) begin
      select[index] = (slice == SLICE_W'(index));
    end
    return select;
  endfunction

  always_comb begin
    load_hdr  = fifo_hdr;
    load_slot = in_head[SLOT_W-1:0];
    load_held = 1'b0;
    load_dest = slice_select(i_bucket_slice[fifo_hdr.bucket]);
    if (load_hold) begin
      load_hdr  = held_hdr;
      load_slot = hold_head[SLOT_W-1:0];
      load_dest = slice_select(i_bucket_slice[held_hdr.bucket]);
    end else if (load_drain) begin
      load_hdr  = drain_hdr;
      load_slot = '0;
      load_dest = slice_select(drain_slice_r);
    end else if (fifo_hdr.kind == XREQ_TOKEN) begin
      load_dest = '1;
    end else begin
      load_held = i_hold_mask[fifo_hdr.bucket];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_valid_r <= 1'b0;
    end else begin
      route_valid_r <= (route_valid_r && !route_leave) || load_hold || load_drain || load_fifo;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hold || load_drain || load_fifo) begin
      route_hdr_r      <= load_hdr;
      route_slot_r     <= load_slot;
      route_has_slot_r <= !load_drain;
      route_from_src_r <= load_fifo;
      route_is_drain_r <= load_drain;
      route_held_r     <= load_held;
      route_dest_r     <= load_dest;
      route_sent_r     <= '0;
    end else begin
      route_sent_r <= route_sent_r | i_grant;
    end
  end

  // A held flit stuck in front of a full hold queue would block the drain token
  // until a release that itself waits for the token. The token is then sent
  // from beside the route stage. Every flit it passes is held or was accepted
  // after the hold began, so none of them is a flit of a held bucket bound
  // for the drain slice.
  //
  // The stall is registered and seen a cycle late, so that the hold queue
  // count does not reach the slice arbiters through the request. The stall
  // lasts until the release, which is checked directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_stall_r <= 1'b0;
    end else begin
      held_stall_r <= route_valid_r && route_held_r && hold_full && !releasing_r;
    end
  end

  assign drain_bypass = drain_pending_r && held_stall_r && !releasing_r;

  always_comb begin
    o_req_valid = route_valid_r && !route_held_r;
    o_req_slice = route_dest_r & ~route_sent_r;
    o_req_hdr   = route_hdr_r;
    if (drain_bypass) begin
      o_req_valid = 1'b1;
      o_req_slice = slice_select(drain_slice_r);
      o_req_hdr   = drain_hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= 1'b0;
    end else begin
      credit_r <= route_leave && route_from_src_r;
    end
  end

  assign o_credit = credit_r;

  // ---------------------------------------------------------------------------
  // Drain token and release
  // ---------------------------------------------------------------------------
  // Flits already in the FIFO when the drain request arrives go ahead of the
  // token. The count excludes the entry loaded into the route stage this cycle.
  // The token keeps the partition of the request cycle in a register. Taken
  // from i_part, a token sent beside the route stage would time i_part through
  // the slice arbiters and back in the grant within one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_pending_r <= 1'b0;
      drain_ahead_r   <= '0;
      drain_slice_r   <= '0;
      drain_part_r    <= '0;
    end else if (i_drain_req) begin
      drain_pending_r <= 1'b1;
      drain_ahead_r   <= in_count - IN_CNT_W'(load_fifo);
      drain_slice_r   <= i_drain_slice;
      drain_part_r    <= i_part;
    end else begin
      if (load_drain || (drain_bypass && (i_grant != '0))) drain_pending_r <= 1'b0;
      if (load_fifo && (drain_ahead_r != '0)) drain_ahead_r <= drain_ahead_r - 1'b1;
    end
  end

  assign o_drain_pending = drain_pending_r || (route_valid_r && route_is_drain_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      releasing_r <= 1'b0;
    end else begin
      releasing_r <= i_release ||
          (releasing_r && !(hold_empty && !(route_valid_r && route_held_r)));
    end
  end

  assign o_hold_empty = hold_empty && !(route_valid_r && route_held_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [31:0] seq_next_r;
  logic [31:0] slot_seq_r      [  NUM_SLOT];
  logic [31:0] last_direct_r   [ NUM_SLICE];
  logic [31:0] last_held_r     [ NUM_SLICE];
  logic [31:0] last_bucket_r   [NUM_BUCKET];
  logic        flit_grant;
  logic        bucket_order_ok;

  // Sequence numbers per flit, checked per slice in arrival order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r <= 32'd1;
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        last_direct_r[slice] <= '0;
        last_held_r[slice]   <= '0;
      end
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++) last_bucket_r[bucket] <= '0;
    end else begin
      if (flit_grant) last_bucket_r[route_hdr_r.bucket] <= slot_seq_r[route_slot_r];
      if (i_valid) begin
        slot_seq_r[alloc_slot] <= seq_next_r;
        seq_next_r             <= seq_next_r + 1;
      end
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        if (i_grant[slice] && route_has_slot_r && !drain_bypass) begin
          if (route_from_src_r) begin
            assert (slot_seq_r[route_slot_r] > last_direct_r[slice])
            else $error("pbl_xbar_in: source order broken to slice %0d", slice);
            last_direct_r[slice] <= slot_seq_r[route_slot_r];
          end else begin
            assert (slot_seq_r[route_slot_r] > last_held_r[slice])
            else $error("pbl_xbar_in: released order broken to slice %0d", slice);
            last_held_r[slice] <= slot_seq_r[route_slot_r];
          end
        end
      end
    end
  end

  // Flits of one bucket leave in arrival order, held ones included, and a
  // held flit is released only once its bucket is no longer held. Tokens go
  // to every slice and belong to no bucket.
  assign flit_grant = (i_grant != '0) && route_has_slot_r && !drain_bypass &&
      (route_hdr_r.kind != XREQ_TOKEN);
  assign bucket_order_ok = !flit_grant ||
      (slot_seq_r[route_slot_r] > last_bucket_r[route_hdr_r.bucket]);

  a_bucket_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bucket_order_ok);
  a_release_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hold |-> !i_hold_mask[held_hdr.bucket]);
  a_credit_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !in_full);
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (free_r != '0));
  a_hold_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      route_done_hold |-> (!hold_full || load_hold));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant & ~({NUM_SLICE{o_req_valid}} & o_req_slice)) == '0);
  a_route_has_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (route_valid_r && !route_held_r) |-> (route_dest_r != '0));
  a_single_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req |-> !o_drain_pending);
  a_stall_persists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_stall_r && !releasing_r) |-> (route_valid_r && route_held_r && hold_full));
  a_part_stable_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_pending |-> (i_part == drain_part_r));
  a_slots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(in_count) + int'(hold_count) + int'(route_valid_r && route_has_slot_r)
       + $countones(
      free_r
  )) == NUM_SLOT);
`endif

endmodule
