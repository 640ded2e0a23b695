// =============================================================================
// pbl_credit_formal.sv
// Formal harness for the credit counter and its receiver
// =============================================================================

module pbl_credit_formal #(
    parameter int MAX_CREDIT = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_send,
    input logic i_pop
);

  localparam int CNT_W = $clog2(MAX_CREDIT + 1);

  logic             avail;
  logic [CNT_W-1:0] count;
  logic             take;
  logic             rx_empty;
  logic             rx_full;
  logic [CNT_W-1:0] rx_count;
  logic             pop;
  logic             return_r;

  // Sender counter, receiver queue, one-cycle return path
  assign take = i_send && avail;
  assign pop  = i_pop && !rx_empty;

  pbl_credit #(
      .MAX_CREDIT(MAX_CREDIT)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (take),
      .i_return(return_r),
      .o_avail (avail),
      .o_count (count)
  );

  pbl_fifo #(
      .WIDTH(1),
      .DEPTH(MAX_CREDIT)
  ) u_receiver (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (take),
      .i_data (1'b0),
      .i_pop  (pop),
      .o_data (),
      .o_empty(rx_empty),
      .o_full (rx_full),
      .o_count(rx_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= 1'b0;
    end else begin
      return_r <= pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      a_credit_limit : assert (int'(count) <= MAX_CREDIT);
      a_conserved : assert ((int'(count) + int'(rx_count) + int'(return_r)) == MAX_CREDIT);
      a_receiver_room : assert (!take || !rx_full);
    end
  end

endmodule
