// =============================================================================
// pbl_xbar_out_check.sv
// Delivery, credit and progress checks on slice outputs
// =============================================================================

module pbl_xbar_out_check
  import pbl_pkg::*;
#(
    parameter int NUM_SRC = 17
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic       [    NUM_SRC-1:0]               i_req,
    input xreq_hdr_t  [    NUM_SRC-1:0]               i_req_hdr,
    input logic       [    NUM_SRC-1:0][SECTOR_W-1:0] i_rdata,
    input logic       [    NUM_SRC-1:0]               o_grant,
    input logic       [   NUM_PART-1:0]               i_credit,
    input logic       [SLICE_LANES-1:0]               o_valid,
    input xreq_flit_t [SLICE_LANES-1:0]               o_flit
);

  localparam int COUNT_W = $clog2(PARTQ_DEPTH + 1) + 1;
  localparam int WAIT_W = $clog2(NUM_SRC + 1);

  // ---------------------------------------------------------------------------
  // Grants of the last cycle
  // ---------------------------------------------------------------------------
  logic      [    NUM_SRC-1:0]              grant_r;
  xreq_hdr_t [    NUM_SRC-1:0]              sent_hdr_r;
  logic      [SLICE_LANES-1:0][NUM_SRC-1:0] match;
  logic      [    NUM_SRC-1:0]              delivered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= o_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int src = 0; src < NUM_SRC; src++) begin
      if (o_grant[src]) sent_hdr_r[src] <= i_req_hdr[src];
    end
  end

  // A lane matches a source granted in the last cycle by that grant's header
  // and by the source's payload read in this cycle.
  always_comb begin
    delivered = '0;
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        match[lane][src] = o_valid[lane] && grant_r[src] &&
            (o_flit[lane].hdr == sent_hdr_r[src]) && (o_flit[lane].data == i_rdata[src]);
      end
      delivered = delivered | match[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Partition credits
  // ---------------------------------------------------------------------------
  logic [NUM_PART-1:0][COUNT_W-1:0] credit_r;
  logic [NUM_PART-1:0][COUNT_W-1:0] taken;

  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      taken[part] = '0;
      for (int src = 0; src < NUM_SRC; src++) begin
        if (o_grant[src] && (i_req_hdr[src].part == PART_W'(part)))
          taken[part] = taken[part] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < NUM_PART; part++) credit_r[part] <= COUNT_W'(PARTQ_DEPTH);
    end else begin
      for (int part = 0; part < NUM_PART; part++) begin
        credit_r[part] <= credit_r[part] - taken[part] + COUNT_W'(i_credit[part]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source stall counters
  // ---------------------------------------------------------------------------
  // Cycles a request has waited without a grant while its partition held a
  // credit. The count restarts whenever the credit is gone.
  logic [NUM_SRC-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (!i_req[src] || o_grant[src] || (credit_r[i_req_hdr[src].part] == '0)) begin
          wait_r[src] <= '0;
        end else if (wait_r[src] != '1) begin
          wait_r[src] <= wait_r[src] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_grant) <= SLICE_LANES);
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0]);
  a_lane_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_valid
  ) == $countones(
      grant_r
  ));

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_lane
    a_lane_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[lane] |-> (match[lane] != '0));
  end

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
    a_delivered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r[src] |-> delivered[src]);
    a_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[src]) < NUM_SRC);
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part
    a_credit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken[part] <= credit_r[part]);
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_r[part] <= COUNT_W'(PARTQ_DEPTH));
  end

endmodule

bind pbl_xbar_out pbl_xbar_out_check #(.NUM_SRC(NUM_SRC)) u_check (.*);
