// =============================================================================
// pbl_sys_d_wr.sv
// Host write path: address queue, beats, B tracking
// =============================================================================

module pbl_sys_d_wr
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_open,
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
    input  logic                           i_ack_err
);

  localparam int AX_W = $bits(host_ax_t) + WR_BURST_W;
  localparam int AX_CNT_W = $clog2(AX_DEPTH + 1);
  localparam int CNT_W = $clog2(WR_BURSTS + 1);

  logic     [      AX_W-1:0]                aw_head;
  logic                                     aw_empty;
  logic                                     aw_full;
  logic     [  AX_CNT_W-1:0]                aw_count;
  logic                                     aw_push;
  logic                                     aw_pop;
  host_ax_t                                 aw_sized;
  host_ax_t                                 head_ax;
  logic     [WR_BURST_W-1:0]                head_burst;

  logic                                     beat_valid;
  logic     [      PA_W-1:0]                beat_addr;
  logic     [    SIZE_W-1:0]                beat_size;
  logic                                     beat_last;
  logic     [WR_BURST_W-1:0]                beat_burst;
  logic     [    LANE_W-1:0]                lane_base;
  logic     [AXI_STRB_W-1:0]                lane_width;
  logic     [AXI_STRB_W-1:0]                container_lanes;

  logic     [WR_BURST_W-1:0]                alloc_r;
  logic     [WR_BURST_W-1:0]                retire_r;
  logic     [     CNT_W-1:0]                count_r;
  logic     [ WR_BURSTS-1:0]                live_r;
  logic     [ WR_BURSTS-1:0]                sent_r;
  logic     [ WR_BURSTS-1:0]                err_r;
  logic     [ WR_BURSTS-1:0][  BEATS_W-1:0] pending_r;
  logic     [ WR_BURSTS-1:0][HOST_ID_W-1:0] id_r;
  logic                                     retire;

  logic                                     b_valid_r;
  logic     [ HOST_ID_W-1:0]                b_id_r;
  logic                                     b_err_r;

  // ---------------------------------------------------------------------------
  // Address queue and burst table allocation
  // ---------------------------------------------------------------------------
  always_comb begin
    aw_sized      = i_aw;
    aw_sized.size = size_clamp(i_aw.size);
  end

  assign o_awready = i_open && !aw_full && (count_r != CNT_W'(WR_BURSTS));
  assign aw_push   = i_awvalid && o_awready;

  pbl_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data ({alloc_r, aw_sized}),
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
  // Burst table: stores in flight per burst, retired in AW order
  // ---------------------------------------------------------------------------
  assign retire = live_r[retire_r] && sent_r[retire_r] && (pending_r[retire_r] == '0) &&
      (!b_valid_r || i_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r  <= '0;
      retire_r <= '0;
      count_r  <= '0;
      live_r   <= '0;
    end else begin
      if (aw_push) begin
        alloc_r         <= alloc_r + 1'b1;
        live_r[alloc_r] <= 1'b1;
      end
      if (retire) begin
        retire_r         <= retire_r + 1'b1;
        live_r[retire_r] <= 1'b0;
      end
      count_r <= count_r + CNT_W'(aw_push) - CNT_W'(retire);
    end
  end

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
      end else if (aw_push && (alloc_r == WR_BURST_W'(entry))) begin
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

  always_ff @(posedge i_clk) begin
    if (aw_push) id_r[alloc_r] <= i_awid;
  end

  // ---------------------------------------------------------------------------
  // B channel
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= retire || (b_valid_r && !i_bready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      b_id_r  <= id_r[retire_r];
      b_err_r <= err_r[retire_r];
    end
  end

  assign o_bvalid = b_valid_r;
  assign o_bid    = b_id_r;
  assign o_bresp  = b_err_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_closed_no_aw :
  assert property (@(posedge i_clk) !i_open |-> !o_awready);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(count_r) <= WR_BURSTS) && (int'(aw_count) <= AX_DEPTH));
  a_no_beat_of_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> !(beat_valid && (beat_burst == retire_r)));
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bvalid && !i_bready) |=> o_bvalid);
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bvalid && !i_bready) |=> $stable(
      {o_bid, o_bresp}
  ));
`endif

endmodule
