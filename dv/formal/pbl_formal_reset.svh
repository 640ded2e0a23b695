// =============================================================================
// pbl_formal_reset.svh
// Reset assumption and check enable for harnesses
// =============================================================================

// The first cycle is forced into reset, and checks start once reset ends
logic init_r = 1'b0;
logic check;

always_ff @(posedge i_clk) begin
  if (!i_rst_n) init_r <= 1'b1;
end

assign check = init_r && i_rst_n;

always_comb begin
  if (!init_r) assume (!i_rst_n);
end
