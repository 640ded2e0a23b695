// =============================================================================
// pbl_fifo.sv
// Flop FIFO with registered output
// =============================================================================

module pbl_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full,
    output logic [CNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_nxt;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_comb begin
    wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_nxt;
      if (i_pop) rd_ptr_r <= rd_ptr_nxt;
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_push) mem_r[wr_ptr_r] <= i_data;
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wr_ptr_r) == ((int'(rd_ptr_r) + int'(count_r)) % DEPTH));

  // Every entry leaves with the number it was pushed with
  logic [31:0] push_seq_r;
  logic [31:0] pop_seq_r;
  logic [31:0] seq_mem_r  [DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      if (i_push) begin
        seq_mem_r[wr_ptr_r] <= push_seq_r;
        push_seq_r          <= push_seq_r + 1;
      end
      if (i_pop) pop_seq_r <= pop_seq_r + 1;
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> (seq_mem_r[rd_ptr_r] == pop_seq_r));
`endif

endmodule
