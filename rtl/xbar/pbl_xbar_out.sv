// =============================================================================
// pbl_xbar_out.sv
// Two-lane request output to one slice
// =============================================================================

module pbl_xbar_out
  import pbl_pkg::*;
#(
    parameter int NUM_SRC   = 17,
    parameter int SRC_IDX_W = clog2_min1(NUM_SRC)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Input heads that want this slice
    input  logic       [    NUM_SRC-1:0]               i_req,
    input  xreq_hdr_t  [    NUM_SRC-1:0]               i_req_hdr,
    input  logic       [    NUM_SRC-1:0][SECTOR_W-1:0] i_rdata,
    output logic       [    NUM_SRC-1:0]               o_grant,
    // Partition queue credits
    input  logic       [   NUM_PART-1:0]               i_credit,
    // Lanes to the slice
    output logic       [SLICE_LANES-1:0]               o_valid,
    output xreq_flit_t [SLICE_LANES-1:0]               o_flit
);

  localparam int CREDIT_W = $clog2(PARTQ_DEPTH + 1);
  localparam int TAKE_W = $clog2(SLICE_LANES + 1);

  logic      [   NUM_PART-1:0][ CREDIT_W-1:0] credit_r;
  logic      [   NUM_PART-1:0][ CREDIT_W-1:0] credit_nxt;
  logic      [   NUM_PART-1:0]                credit_one;
  logic      [   NUM_PART-1:0]                credit_two;
  logic      [   NUM_PART-1:0][   TAKE_W-1:0] take;

  logic      [    NUM_SRC-1:0]                req_first;
  logic      [    NUM_SRC-1:0]                req_second;
  logic      [    NUM_SRC-1:0]                req_second_rev;
  logic      [    NUM_SRC-1:0]                grant_first;
  logic      [    NUM_SRC-1:0]                grant_second;
  logic      [    NUM_SRC-1:0]                grant_second_rev;
  logic      [  SRC_IDX_W-1:0]                idx_first;
  logic      [  SRC_IDX_W-1:0]                idx_second_rev;
  logic      [  SRC_IDX_W-1:0]                idx_second;
  logic                                       valid_first;
  logic                                       valid_second_raw;
  logic                                       valid_second;

  logic      [SLICE_LANES-1:0]                lane_valid_r;
  xreq_hdr_t [SLICE_LANES-1:0]                lane_hdr_r;
  logic      [SLICE_LANES-1:0][SRC_IDX_W-1:0] lane_src_r;

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  // The second lane serves only partitions holding two or more credits, so the
  // two lanes can never overdraw one partition between them.
  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      credit_one[part] = (credit_r[part] != '0);
      credit_two[part] = (credit_r[part] >= CREDIT_W'(2));
    end
    for (int src = 0; src < NUM_SRC; src++) begin
      req_first[src]                = i_req[src] && credit_one[i_req_hdr[src].part];
      req_second[src]               = i_req[src] && credit_two[i_req_hdr[src].part];
      req_second_rev[NUM_SRC-1-src] = req_second[src];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane arbiters: forward and reversed round-robin
  // ---------------------------------------------------------------------------
  pbl_rr_arb #(
      .N(NUM_SRC)
  ) u_arb_first (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_first),
      .i_advance  (1'b1),
      .o_grant    (grant_first),
      .o_grant_idx(idx_first),
      .o_valid    (valid_first)
  );

  pbl_rr_arb #(
      .N(NUM_SRC)
  ) u_arb_second (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_second_rev),
      .i_advance  (valid_second),
      .o_grant    (grant_second_rev),
      .o_grant_idx(idx_second_rev),
      .o_valid    (valid_second_raw)
  );

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      grant_second[src] = grant_second_rev[NUM_SRC-1-src];
    end
  end

  // The grant skips the lane overlap check. Both picks are one-hot, so a second
  // pick that overlaps the first is the same source and adds nothing. This keeps
  // the overlap compare out of the request and grant loop of the input stages.
  assign idx_second   = SRC_IDX_W'(NUM_SRC - 1) - idx_second_rev;
  assign valid_second = valid_second_raw && ((grant_second & grant_first) == '0);
  assign o_grant      = grant_first | grant_second;

  // ---------------------------------------------------------------------------
  // Partition credits
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      take[part] = '0;
      if (valid_first && (i_req_hdr[idx_first].part == PART_W'(part)))
        take[part] = take[part] + 1'b1;
      if (valid_second && (i_req_hdr[idx_second].part == PART_W'(part))) begin
        take[part] = take[part] + 1'b1;
      end
      credit_nxt[part] = credit_r[part] - CREDIT_W'(take[part]) + CREDIT_W'(i_credit[part]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < NUM_PART; part++) begin
        credit_r[part] <= CREDIT_W'(PARTQ_DEPTH);
      end
    end else begin
      credit_r <= credit_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane registers, payload from the input RAM a cycle after grant
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= {valid_second, valid_first};
    end
  end

  always_ff @(posedge i_clk) begin
    lane_hdr_r[0] <= i_req_hdr[idx_first];
    lane_src_r[0] <= idx_first;
    lane_hdr_r[1] <= i_req_hdr[idx_second];
    lane_src_r[1] <= idx_second;
  end

  always_comb begin
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      o_valid[lane]     = lane_valid_r[lane];
      o_flit[lane].hdr  = lane_hdr_r[lane];
      o_flit[lane].data = i_rdata[lane_src_r[lane]];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SLICE_LANES == 2)
    else $fatal(1, "pbl_xbar_out: built for two lanes");
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_credit_check
    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        CREDIT_W'(take[part]) <= credit_r[part]);
    a_credit_not_excess :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_r[part] <= CREDIT_W'(PARTQ_DEPTH));
  end

  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_first & grant_second & {NUM_SRC{valid_second}}) == '0);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_second_needs_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_second |-> valid_first);
  a_grant_of_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant == (grant_first | (valid_second ? grant_second : '0)));
`endif

endmodule
