// =============================================================================
// pbl_rr_arb_formal.sv
// Formal harness for the round-robin arbiter
// =============================================================================

module pbl_rr_arb_formal #(
    parameter int N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int IDX_W = (N <= 1) ? 1 : $clog2(N);
  localparam int WAIT_W = $clog2(N + 1);

  logic [    N-1:0]             grant;
  logic [IDX_W-1:0]             grant_idx;
  logic                         valid;
  logic [    N-1:0][WAIT_W-1:0] wait_r;

  pbl_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  // ---------------------------------------------------------------------------
  // Grants lost by each requester since it last won
  // ---------------------------------------------------------------------------
  // A requester that drops its request starts again from zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int idx = 0; idx < N; idx++) begin
        if (!i_req[idx] || (i_advance && grant[idx])) begin
          wait_r[idx] <= '0;
        end else if (i_advance && valid && (wait_r[idx] != '1)) begin
          wait_r[idx] <= wait_r[idx] + 1'b1;
        end
      end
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
      a_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_requested : assert ((grant & ~i_req) == '0);
      a_work_conserving : assert ((i_req == '0) || (grant != '0));
      a_valid : assert (valid == (i_req != '0));
      a_index : assert ((grant == '0) || (grant == (N'(1) << grant_idx)));
    end
  end

  // Every requester waits at most N-1 grants to others
  for (genvar idx = 0; idx < N; idx++) begin : g_fair
    always_comb begin
      if (check) a_fair : assert (int'(wait_r[idx]) < N);
    end
  end

endmodule
