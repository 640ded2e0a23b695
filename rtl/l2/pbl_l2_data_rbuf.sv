// =============================================================================
// pbl_l2_data_rbuf.sv
// Header FIFO with sector payloads in RAM
// =============================================================================

module pbl_l2_data_rbuf #(
    parameter int HDR_W  = 32,
    parameter int DATA_W = 256,
    parameter int DEPTH  = 8,
    parameter int CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_push,
    input  logic [ HDR_W-1:0] i_hdr,
    input  logic [DATA_W-1:0] i_data,
    output logic [ CNT_W-1:0] o_count,
    output logic              o_valid,
    output logic [ HDR_W-1:0] o_hdr,
    input  logic              i_pop,
    output logic [DATA_W-1:0] o_data
);

  localparam int PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic             hdr_empty;
  logic             hdr_full;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------
  pbl_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_hdr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_hdr),
      .i_pop  (i_pop),
      .o_data (o_hdr),
      .o_empty(hdr_empty),
      .o_full (hdr_full),
      .o_count(o_count)
  );

  assign o_valid = !hdr_empty;

  // ---------------------------------------------------------------------------
  // Payload RAM, read data one cycle after the pop
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_push) wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (i_pop) rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  pbl_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_ren  (i_pop),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_data),
      .i_wen  (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A push into a full buffer would also write the row being read
  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !hdr_full);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
