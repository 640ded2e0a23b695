// =============================================================================
// pbl_rr_arb.sv
// Round-robin arbiter with one-hot grant
// =============================================================================

module pbl_rr_arb #(
    parameter int N     = 4,
    parameter int IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  logic [N-1:0] prio_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // ---------------------------------------------------------------------------
  // Grant: first request at or after the priority pointer
  // ---------------------------------------------------------------------------
  assign masked_req   = i_req & ~(prio_r - 1'b1);
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = i_req & (~i_req + 1'b1);
  assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;
  assign o_valid      = (i_req != '0);

  always_comb begin
    o_grant_idx = '0;
    for (int idx = 0; idx < N; idx++) begin
      if (o_grant[idx]) o_grant_idx = IDX_W'(idx);
    end
  end

  // ---------------------------------------------------------------------------
  // Priority pointer moves past the winner
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= N'(1);
    end else if (i_advance && o_valid) begin
      prio_r <= (o_grant[N-1]) ? N'(1) : (o_grant << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_prio_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(prio_r));
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0));

  // Grants lost by each held request since it last won
  logic [N-1:0][$clog2(N + 1)-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int idx = 0; idx < N; idx++) begin
        if (!i_req[idx] || (i_advance && o_grant[idx])) begin
          wait_r[idx] <= '0;
        end else if (i_advance && o_valid && (wait_r[idx] != '1)) begin
          wait_r[idx] <= wait_r[idx] + 1'b1;
        end
      end
    end
  end

  for (genvar idx = 0; idx < N; idx++) begin : g_fair_check
    a_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[idx]) < N);
  end
`endif

endmodule
