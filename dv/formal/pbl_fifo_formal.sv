// =============================================================================
// pbl_fifo_formal.sv
// Formal harness for the flop FIFO
// =============================================================================

module pbl_fifo_formal #(
    parameter int DEPTH = 4,
    parameter int SEQ_W = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic             i_pop,
    input logic [SEQ_W-1:0] i_data
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [SEQ_W-1:0] head;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;

  logic [SEQ_W-1:0] seq_in_r;
  logic [SEQ_W-1:0] seq_out_r;

  pbl_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Reset and sequence numbers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r  <= '0;
      seq_out_r <= '0;
    end else begin
      if (i_push) seq_in_r <= seq_in_r + 1'b1;
      if (i_pop) seq_out_r <= seq_out_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_comb begin
    if (check) begin
      assume (i_data == seq_in_r);
      assume (!i_push || !full || i_pop);
      assume (!i_pop || !empty);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      a_order : assert (!i_pop || (head == seq_out_r));
      a_count : assert (count == CNT_W'(seq_in_r - seq_out_r));
      a_range : assert (int'(count) <= DEPTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage invariants
  // ---------------------------------------------------------------------------
  // Entry i from the read pointer holds the i-th oldest sequence number, so
  // the proof closes by induction.
  localparam int PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic [DEPTH-1:0] entry_good;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      entry_good[slot] = (CNT_W'(slot) >= count) ||
          (u_dut.mem_r[(int'(u_dut.rd_ptr_r) + slot) % DEPTH] == SEQ_W'(seq_out_r + slot));
    end
  end

  always_comb begin
    if (check) begin
      a_pointers : assert (u_dut.wr_ptr_r == PTR_W'((int'(u_dut.rd_ptr_r) + int'(count)) % DEPTH));
      a_read_range : assert (int'(u_dut.rd_ptr_r) < DEPTH);
      a_entries : assert (entry_good == '1);
    end
  end

endmodule
