// =============================================================================
// pbl_sys_d_wr.sv
// Host write path: address queue, beats, per-ID B tracking
// =============================================================================

module pbl_sys_d_wr
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_accept,
    // AW channel
    input  logic                           i_awvalid,
    output logic                           o_awready,
    input  logic     [      HOST_ID_W-1:0] i_awid,
    input  host_ax_t                       i_aw,
    // B channel
    output logic                           o_bvalid,
    input  logic                           i_bready,
    output logic     [      HOST_ID_W-1:0] o_bid,
    output logic     [                1:0] o_bresp,
    // Beat that the next W transfer belongs to
    output logic                           o_beat_valid,
    output logic     [PA_W-1:SECTOR_OFF_W] o_beat_sector,
    output logic     [     AXI_STRB_W-1:0] o_beat_lanes,
    output logic     [     WR_BURST_W-1:0] o_beat_burst,
    input  logic                           i_beat_take,
    input  logic                           i_beat_store,
    // Store acknowledgements from L2
    input  logic                           i_ack_valid,
    input  logic     [     WR_BURST_W-1:0] i_ack_burst,
    input  logic                           i_ack_err,
    // Nothing accepted is left
    output logic                           o_empty
);

  localparam int AX_W = $bits(host_ax_t) + WR_BURST_W;
  localparam int AX_CNT_W = $clog2(AX_DEPTH + 1);
  localparam int OPEN_W = $clog2(WR_BURSTS + 1);

  logic     [      AX_W-1:0]                 aw_head;
  logic                                      aw_empty;
  logic                                      aw_full;
  logic     [  AX_CNT_W-1:0]                 aw_count;
  logic                                      aw_push;
  logic                                      aw_pop;
  host_ax_t                                  aw_sized;
  host_ax_t                                  head_ax;
  logic     [WR_BURST_W-1:0]                 head_burst;

  logic                                      beat_valid;
  logic     [      PA_W-1:0]                 beat_addr;
  logic     [    SIZE_W-1:0]                 beat_size;
  logic                                      beat_last;
  logic     [WR_BURST_W-1:0]                 beat_burst;
  logic     [    LANE_W-1:0]                 lane_base;
  logic     [AXI_STRB_W-1:0]                 lane_width;
  logic     [AXI_STRB_W-1:0]                 container_lanes;

  // Burst entries: each ID's entries form a list from its head to its tail
  logic     [ WR_BURSTS-1:0]                 live_r;
  logic     [ WR_BURSTS-1:0]                 first_r;
  logic     [ WR_BURSTS-1:0]                 final_r;
  logic     [ WR_BURSTS-1:0]                 sent_r;
  logic     [ WR_BURSTS-1:0]                 err_r;
  logic     [ WR_BURSTS-1:0][   BEATS_W-1:0] pending_r;
  logic     [ WR_BURSTS-1:0][ HOST_ID_W-1:0] id_r;
  logic     [ WR_BURSTS-1:0][WR_BURST_W-1:0] next_r;

  logic     [ WR_BURSTS-1:0]                 free_pick;
  logic     [WR_BURST_W-1:0]                 alloc;
  logic     [ WR_BURSTS-1:0]                 alloc_onehot;
  logic     [ WR_BURSTS-1:0]                 same_id;
  logic                                      link;
  logic     [WR_BURST_W-1:0]                 link_entry;

  logic     [ WR_BURSTS-1:0]                 done;
  logic     [ WR_BURSTS-1:0]                 retire_onehot;
  logic     [WR_BURST_W-1:0]                 retire_entry;
  logic                                      retire_valid;
  logic                                      retire;
  logic     [ WR_BURSTS-1:0]                 retire_mask;
  logic     [ WR_BURSTS-1:0]                 promote;
  logic     [    OPEN_W-1:0]                 open_r;

  logic                                      b_valid_r;
  logic     [ HOST_ID_W-1:0]                 b_id_r;
  logic                                      b_err_r;

  // ---------------------------------------------------------------------------
  // Address queue and burst table allocation
  // ---------------------------------------------------------------------------
  always_comb begin
    aw_sized      = i_aw;
    aw_sized.size = size_clamp(i_aw.size);
  end

  // A burst counts from AW acceptance to its B handshake, so the B register
  // holds one of the 16
  assign o_awready = i_accept && !aw_full && (open_r != OPEN_W'(WR_BURSTS));
  assign aw_push   = i_awvalid && o_awready;

  pbl_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data ({alloc, aw_sized}),
      .i_pop  (aw_pop),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (aw_full),
      .o_count(aw_count)
  );

  assign {head_burst, head_ax} = aw_head;

  // ---------------------------------------------------------------------------
  // Beats and their byte lanes
  // ---------------------------------------------------------------------------
  pbl_sys_d_beat #(
      .TAG_W(WR_BURST_W)
  ) u_beat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_valid(!aw_empty),
      .i_burst      (head_ax),
      .i_tag        (head_burst),
      .o_burst_pop  (aw_pop),
      .o_valid      (beat_valid),
      .o_addr       (beat_addr),
      .o_size       (beat_size),
      .o_last       (beat_last),
      .o_tag        (beat_burst),
      .i_advance    (i_beat_take)
  );

  // Lanes of the size-aligned container of the beat address
  assign lane_base = beat_addr[LANE_W-1:0] & ~((LANE_W'(1) << beat_size) - LANE_W'(1));
  assign lane_width = (AXI_STRB_W'(1) << (AXI_STRB_W'(1) << beat_size)) - AXI_STRB_W'(1);
  assign container_lanes = (beat_size == MAX_SIZE) ? '1 : (lane_width << lane_base);

  // The lanes below an unaligned address are outside the transfer. Only the
  // first INCR beat and every FIXED beat keep an unaligned address.
  assign o_beat_valid = beat_valid;
  assign o_beat_sector = beat_addr[PA_W-1:SECTOR_OFF_W];
  assign o_beat_lanes = container_lanes & ({AXI_STRB_W{1'b1}} << beat_addr[LANE_W-1:0]);
  assign o_beat_burst = beat_burst;

  // ---------------------------------------------------------------------------
  // Burst table allocation, lowest free entry
  // ---------------------------------------------------------------------------
  assign free_pick = ~live_r & (live_r + 1'b1);

  always_comb begin
    alloc = '0;
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      if (free_pick[entry]) alloc = WR_BURST_W'(entry);
    end
  end

  assign alloc_onehot = aw_push ? free_pick : '0;

  // The new burst joins behind the tail of its ID. When that tail retires
  // in this cycle the new burst heads the list instead.
  always_comb begin
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      same_id[entry] = live_r[entry] && final_r[entry] && (id_r[entry] == i_awid) &&
          !retire_mask[entry];
    end
    link       = aw_push && (same_id != '0);
    link_entry = '0;
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      if (same_id[entry]) link_entry = WR_BURST_W'(entry);
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement: any ID's head whose stores are all acknowledged
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      done[entry] = live_r[entry] && first_r[entry] && sent_r[entry] && (pending_r[entry] == '0);
    end
  end

  assign retire = retire_valid && (!b_valid_r || i_bready);
  assign retire_mask = retire ? retire_onehot : '0;

  pbl_rr_arb #(
      .N(WR_BURSTS)
  ) u_retire (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (done),
      .i_advance  (retire),
      .o_grant    (retire_onehot),
      .o_grant_idx(retire_entry),
      .o_valid    (retire_valid)
  );

  assign promote = (retire && !final_r[retire_entry]) ? (WR_BURSTS'(1) << next_r[retire_entry]) :
      '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      first_r <= '0;
      final_r <= '0;
    end else begin
      live_r <= (live_r | alloc_onehot) & ~retire_mask;
      first_r <= (first_r | promote | (link ? '0 : alloc_onehot)) & ~retire_mask;
      final_r <= (final_r | alloc_onehot) & ~retire_mask &
          ~(link ? (WR_BURSTS'(1) << link_entry) : '0);
    end
  end

  // Written in every cycle, push or not; read only once live and linked
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      if (free_pick[entry]) id_r[entry] <= i_awid;
      if (same_id[entry]) next_r[entry] <= alloc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stores in flight per burst
  // ---------------------------------------------------------------------------
  for (genvar entry = 0; entry < WR_BURSTS; entry++) begin : g_entry
    logic add;
    logic sub;

    assign add = i_beat_store && (beat_burst == WR_BURST_W'(entry));
    assign sub = i_ack_valid && (i_ack_burst == WR_BURST_W'(entry));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[entry] <= '0;
        sent_r[entry]    <= 1'b0;
        err_r[entry]     <= 1'b0;
      end else if (alloc_onehot[entry]) begin
        pending_r[entry] <= '0;
        sent_r[entry]    <= 1'b0;
        err_r[entry]     <= 1'b0;
      end else begin
        pending_r[entry] <= pending_r[entry] + BEATS_W'(add) - BEATS_W'(sub);
        if (i_beat_take && beat_last && (beat_burst == WR_BURST_W'(entry))) sent_r[entry] <= 1'b1;
        if (sub && i_ack_err) err_r[entry] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // B channel
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      open_r    <= '0;
    end else begin
      b_valid_r <= retire || (b_valid_r && !i_bready);
      open_r    <= open_r + OPEN_W'(aw_push) - OPEN_W'(b_valid_r && i_bready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      b_id_r  <= id_r[retire_entry];
      b_err_r <= err_r[retire_entry];
    end
  end

  assign o_bvalid = b_valid_r && i_rst_n;
  assign o_bid    = b_id_r;
  assign o_bresp  = b_err_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  assign o_empty  = aw_empty && !beat_valid && (live_r == '0) && !b_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // One head and one tail per ID with live entries
  function automatic int heads_of(input logic [HOST_ID_W-1:0] id);
    int count;
    count = 0;
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      if (live_r[entry] && first_r[entry] && (id_r[entry] == id)) count++;
    end
    return count;
  endfunction

  function automatic int tails_of(input logic [HOST_ID_W-1:0] id);
    int count;
    count = 0;
    for (int entry = 0; entry < WR_BURSTS; entry++) begin
      if (live_r[entry] && final_r[entry] && (id_r[entry] == id)) count++;
    end
    return count;
  endfunction

  a_closed_no_aw :
  assert property (@(posedge i_clk) !i_accept |-> !o_awready);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> beat_valid);
  a_store_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_store |-> i_beat_take);
  a_beat_burst_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid |-> (live_r[beat_burst] && !sent_r[beat_burst]));
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_valid |-> (live_r[i_ack_burst] && (pending_r[i_ack_burst] != '0)));
  a_pending_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_store |-> (pending_r[beat_burst] != '1));
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(aw_count) <= AX_DEPTH);
  a_no_beat_of_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> !(beat_valid && (beat_burst == retire_entry)));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_push |-> !live_r[alloc]);
  a_open_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(open_r) <= WR_BURSTS) && ((live_r != '1) || (open_r == OPEN_W'(WR_BURSTS))));
  a_one_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same_id));
  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> (live_r[retire_entry] && first_r[retire_entry]));
  a_one_head_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> (heads_of(
      id_r[retire_entry]
  ) == 1) && (tails_of(
      id_r[retire_entry]
  ) == 1));
  a_push_id_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_push |-> (heads_of(
      i_awid
  ) <= 1) && (tails_of(
      i_awid
  ) <= 1));
  a_bvalid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_bvalid);
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_bvalid && !i_bready) |=> o_bvalid);
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_bvalid && !i_bready) |=> $stable(
      {o_bid, o_bresp}
  ));
`endif

endmodule
