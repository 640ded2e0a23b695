// =============================================================================
// pbl_sys_d_rd.sv
// Host read path: address queue, beats, data buffer
// =============================================================================

module pbl_sys_d_rd
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_open,
    // AR channel
    input  logic                           i_arvalid,
    output logic                           o_arready,
    input  logic     [      HOST_ID_W-1:0] i_arid,
    input  host_ax_t                       i_ar,
    // R channel
    output logic                           o_rvalid,
    input  logic                           i_rready,
    output logic     [      HOST_ID_W-1:0] o_rid,
    output logic     [     AXI_DATA_W-1:0] o_rdata,
    output logic     [                1:0] o_rresp,
    output logic                           o_rlast,
    // Next load, issued when i_issue is high
    output logic                           o_beat_valid,
    output logic     [PA_W-1:SECTOR_OFF_W] o_beat_sector,
    output logic     [      RD_SLOT_W-1:0] o_beat_slot,
    input  logic                           i_issue,
    // Sector data returned by L2
    input  logic                           i_data_valid,
    input  logic     [      RD_SLOT_W-1:0] i_data_slot,
    input  logic                           i_data_err,
    input  logic     [       SECTOR_W-1:0] i_data
);

  localparam int AX_W = $bits(host_ax_t) + HOST_ID_W;
  localparam int AX_CNT_W = $clog2(AX_DEPTH + 1);
  localparam int USED_W = $clog2(RD_SLOTS + 1);

  logic     [     AX_W-1:0]                ar_head;
  logic                                    ar_empty;
  logic                                    ar_full;
  logic     [ AX_CNT_W-1:0]                ar_count;
  logic                                    ar_push;
  logic                                    ar_pop;
  host_ax_t                                ar_sized;
  host_ax_t                                head_ax;
  logic     [HOST_ID_W-1:0]                head_id;

  logic                                    beat_valid;
  // A read beat fetches its whole sector, so the offset is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     PA_W-1:0]                beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    beat_last;
  logic     [HOST_ID_W-1:0]                beat_id;

  logic     [RD_SLOT_W-1:0]                tail_r;
  logic     [RD_SLOT_W-1:0]                head_r;
  logic     [   USED_W-1:0]                used_r;
  logic     [ RD_SLOTS-1:0]                filled_r;
  logic     [ RD_SLOTS-1:0]                err_r;
  logic     [ RD_SLOTS-1:0]                last_r;
  logic     [ RD_SLOTS-1:0][HOST_ID_W-1:0] id_r;
  logic                                    slot_free;
  logic                                    read;

  logic                                    out_valid_r;
  logic     [HOST_ID_W-1:0]                out_id_r;
  logic                                    out_err_r;
  logic                                    out_last_r;

  // ---------------------------------------------------------------------------
  // Address queue
  // ---------------------------------------------------------------------------
  always_comb begin
    ar_sized      = i_ar;
    ar_sized.size = size_clamp(i_ar.size);
  end

  assign o_arready = i_open && !ar_full;
  assign ar_push   = i_arvalid && o_arready;

  pbl_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_push),
      .i_data ({i_arid, ar_sized}),
      .i_pop  (ar_pop),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_full (ar_full),
      .o_count(ar_count)
  );

  assign {head_id, head_ax} = ar_head;

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  pbl_sys_d_beat #(
      .TAG_W(HOST_ID_W)
  ) u_beat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_valid(!ar_empty),
      .i_burst      (head_ax),
      .i_tag        (head_id),
      .o_burst_pop  (ar_pop),
      .o_valid      (beat_valid),
      .o_addr       (beat_addr),
      .o_size       (),
      .o_last       (beat_last),
      .o_tag        (beat_id),
      .i_advance    (i_issue)
  );

  // A load is offered only with a buffer slot for its data
  assign slot_free    = (used_r != USED_W'(RD_SLOTS));
  assign o_beat_valid = beat_valid && slot_free;
  assign o_beat_sector = beat_addr[PA_W-1:SECTOR_OFF_W];
  assign o_beat_slot  = tail_r;

  // ---------------------------------------------------------------------------
  // Data buffer slots, allocated and read out in issue order
  // ---------------------------------------------------------------------------
  assign read = filled_r[head_r] && (!out_valid_r || i_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r   <= '0;
      head_r   <= '0;
      used_r   <= '0;
      filled_r <= '0;
    end else begin
      if (i_issue) tail_r <= tail_r + 1'b1;
      if (read) head_r <= head_r + 1'b1;
      used_r <= used_r + USED_W'(i_issue) - USED_W'(read);
      if (i_data_valid) filled_r[i_data_slot] <= 1'b1;
      if (read) filled_r[head_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      id_r[tail_r]   <= beat_id;
      last_r[tail_r] <= beat_last;
    end
    if (i_data_valid) err_r[i_data_slot] <= i_data_err;
  end

  pbl_sram_2p #(
      .DEPTH(RD_SLOTS),
      .WIDTH(SECTOR_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_ren  (read),
      .i_raddr(head_r),
      .o_rdata(o_rdata),
      .i_wen  (i_data_valid),
      .i_waddr(i_data_slot),
      .i_wdata(i_data)
  );

  // ---------------------------------------------------------------------------
  // R channel, RAM read data held while the host stalls
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= read || (out_valid_r && !i_rready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      out_id_r   <= id_r[head_r];
      out_err_r  <= err_r[head_r];
      out_last_r <= last_r[head_r];
    end
  end

  assign o_rvalid = out_valid_r;
  assign o_rid    = out_id_r;
  assign o_rresp  = out_err_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign o_rlast  = out_last_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [RD_SLOT_W-1:0] data_offset;
  assign data_offset = i_data_slot - head_r;

  a_closed_no_ar :
  assert property (@(posedge i_clk) !i_open |-> !o_arready);
  a_issue_with_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_beat_valid);
  a_used_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r) <= RD_SLOTS);
  a_data_to_issued_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> ((int'(data_offset) < int'(used_r)) && !filled_r[i_data_slot]));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rvalid && !i_rready) |=> o_rvalid);
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rvalid && !i_rready) |=> $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));
  a_ar_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ar_count) <= AX_DEPTH);
`endif

endmodule
