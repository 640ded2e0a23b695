// =============================================================================
// pbl_xbar_dst.sv
// Destination port buffer with valid/ready output
// =============================================================================

module pbl_xbar_dst
  import pbl_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // From the slice buffers, under allocator credits
    input  logic       i_valid,
    input  xrsp_flit_t i_flit,
    output logic       o_credit,
    // To the port
    output logic       o_valid,
    output xrsp_flit_t o_flit,
    input  logic       i_ready
);

  localparam int PTR_W = clog2_min1(DEPTH);
  localparam int HDR_W = $bits(xrsp_hdr_t);
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic      [   PTR_W-1:0] wr_ptr_r;
  logic      [   PTR_W-1:0] rd_ptr_r;
  logic      [   HDR_W-1:0] head_hdr;
  logic                     fifo_empty;
  logic                     fifo_full;
  logic      [   CNT_W-1:0] fifo_count;
  logic                     read;
  logic                     out_valid_r;
  xrsp_hdr_t                out_hdr_r;
  logic      [SECTOR_W-1:0] out_data;

  // ---------------------------------------------------------------------------
  // Queue: headers in flops, payloads in RAM
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(DEPTH)
  ) u_hdr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data (i_flit.hdr),
      .i_pop  (read),
      .o_data (head_hdr),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_valid) wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  pbl_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(SECTOR_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_ren  (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(out_data),
      .i_wen  (i_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_flit.data)
  );

  // ---------------------------------------------------------------------------
  // Output register, RAM read data held while the port stalls
  // ---------------------------------------------------------------------------
  assign read = !fifo_empty && (!out_valid_r || i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= read || (out_valid_r && !i_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) out_hdr_r <= xrsp_hdr_t'(head_hdr);
  end

  assign o_valid     = out_valid_r;
  assign o_flit.hdr  = out_hdr_r;
  assign o_flit.data = out_data;
  assign o_credit    = read;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !fifo_full);
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_valid && !i_ready) |=> o_valid);
  a_flit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_valid && !i_ready) |=> $stable(
      o_flit
  ));
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((int'(wr_ptr_r) - int'(rd_ptr_r) + DEPTH) % DEPTH) == (int'(fifo_count) % DEPTH));
`endif

endmodule
