// =============================================================================
// pbl_credit.sv
// Sender-side credit counter
// =============================================================================

module pbl_credit #(
    parameter int MAX_CREDIT = 8,
    parameter int CNT_W      = $clog2(MAX_CREDIT + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_take,
    input  logic             i_return,
    output logic             o_avail,
    output logic [CNT_W-1:0] o_count
);

  logic [CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= CNT_W'(MAX_CREDIT);
    end else begin
      count_r <= count_r - CNT_W'(i_take) + CNT_W'(i_return);
    end
  end

  assign o_avail = (count_r != '0);
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);
  a_no_excess_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_return && !i_take) |-> (count_r < CNT_W'(MAX_CREDIT)));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= MAX_CREDIT);
`endif

endmodule
