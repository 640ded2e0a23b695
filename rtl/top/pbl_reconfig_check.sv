// =============================================================================
// pbl_reconfig_check.sv
// Shadow set legality and the moving ways, buckets and SMs
// =============================================================================

module pbl_reconfig_check
  import pbl_pkg::*;
  import pbl_reconfig_pkg::*;
#(
    parameter int NUM_SM    = 16,
    parameter int NUM_SLICE = 16,
    parameter bit HOST_PORT = 1'b1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  shadow_t                  i_shadow,
    // Quotas take effect without moving anything
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     i_live,
    /* verilator lint_on UNUSEDSIGNAL */
    // Registered one cycle after the inputs
    output rc_err_e                  o_code,
    output logic    [   L2_WAYS-1:0] o_move_ways,
    output logic    [NUM_BUCKET-1:0] o_move_buckets,
    output logic    [ NUM_SLICE-1:0] o_old_slices,
    output logic    [    NUM_SM-1:0] o_sm_move,
    output logic    [    NUM_SM-1:0] o_sm_carve,
    output logic                     o_host_move
);

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  logic    [NUM_PART-1:0] owner;
  logic    [ L2_WAYS-1:0] ways_seen;
  logic    [ L2_WAYS-1:0] ways_twice;
  logic                   overlap;
  logic                   empty_mask;
  logic                   quota_range;
  logic                   quota_zero;
  logic                   host_empty;
  logic                   bad_slice;
  logic                   bad_carve;
  rc_err_e                code;

  always_comb begin
    owner = '0;
    for (int sm = 0; sm < NUM_SM; sm++) owner[i_shadow.sm_part[sm]] = 1'b1;
  end

  // Host misses in a partition without ways or MSHRs would wait for ever
  assign host_empty = HOST_PORT && ((i_shadow.way_mask[i_shadow.host_part] == '0) ||
      (i_shadow.quota[i_shadow.host_part] == '0));

  always_comb begin
    ways_seen  = '0;
    ways_twice = '0;
    for (int part = 0; part < NUM_PART; part++) begin
      ways_twice = ways_twice | (ways_seen & i_shadow.way_mask[part]);
      ways_seen  = ways_seen | i_shadow.way_mask[part];
    end
    overlap = (ways_twice != '0);
  end

  always_comb begin
    empty_mask  = 1'b0;
    quota_range = 1'b0;
    quota_zero  = 1'b0;
    for (int part = 0; part < NUM_PART; part++) begin
      empty_mask  = empty_mask || (owner[part] && (i_shadow.way_mask[part] == '0));
      quota_range = quota_range || (i_shadow.quota[part] > QUOTA_W'(L2_MSHRS));
      quota_zero  = quota_zero || (owner[part] && (i_shadow.quota[part] == '0));
    end
  end

  always_comb begin
    bad_slice = 1'b0;
    for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
      bad_slice = bad_slice || (32'(i_shadow.bucket_slice[bucket]) >= NUM_SLICE);
    end
    bad_carve = 1'b0;
    for (int sm = 0; sm < NUM_SM; sm++) begin
      bad_carve = bad_carve || (i_shadow.carveout[sm] > CARVE_CODE_W'(CARVE_CODE_MAX));
    end
  end

  // Lowest code wins
  always_comb begin
    if (overlap) code = RC_WAY_OVERLAP;
    else if (empty_mask) code = RC_EMPTY_MASK;
    else if (quota_range) code = RC_QUOTA_RANGE;
    else if (quota_zero) code = RC_QUOTA_ZERO;
    else if (bad_slice) code = RC_BUCKET_SLICE;
    else if (bad_carve) code = RC_CARVEOUT_CODE;
    else if (host_empty) code = RC_HOST_EMPTY;
    else code = RC_OK;
  end

  // ---------------------------------------------------------------------------
  // Differences from the live configuration
  // ---------------------------------------------------------------------------
  logic [   L2_WAYS-1:0] move_ways;
  logic [NUM_BUCKET-1:0] move_buckets;
  logic [ NUM_SLICE-1:0] old_slices;
  logic [    NUM_SM-1:0] sm_move;
  logic [    NUM_SM-1:0] sm_carve;
  logic                  host_move;

  assign host_move = HOST_PORT && (i_live.host_part != i_shadow.host_part);

  always_comb begin
    move_ways = '0;
    for (int part = 0; part < NUM_PART; part++) begin
      move_ways = move_ways | (i_live.way_mask[part] ^ i_shadow.way_mask[part]);
    end
    for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
      move_buckets[bucket] = (i_live.bucket_slice[bucket] != i_shadow.bucket_slice[bucket]);
    end
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      old_slices[slice] = 1'b0;
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
        old_slices[slice] = old_slices[slice] ||
            (move_buckets[bucket] && (i_live.bucket_slice[bucket] == SLICE_W'(slice)));
      end
    end
    for (int sm = 0; sm < NUM_SM; sm++) begin
      sm_move[sm]  = (i_live.sm_part[sm] != i_shadow.sm_part[sm]);
      sm_carve[sm] = (CARVE_CODE_W'(i_live.carveout[sm]) != i_shadow.carveout[sm]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_code         <= RC_OK;
      o_move_ways    <= '0;
      o_move_buckets <= '0;
      o_old_slices   <= '0;
      o_sm_move      <= '0;
      o_sm_carve     <= '0;
      o_host_move    <= 1'b0;
    end else begin
      o_code         <= code;
      o_move_ways    <= move_ways;
      o_move_buckets <= move_buckets;
      o_old_slices   <= old_slices;
      o_sm_move      <= sm_move;
      o_sm_carve     <= sm_carve;
      o_host_move    <= host_move;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_old_slice_for_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_move_buckets != '0) |-> (o_old_slices != '0));
  a_legal_has_owner_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (code == RC_OK) |-> ((owner & ~ways_any(
      i_shadow.way_mask
  )) == '0));
  if (HOST_PORT) begin : g_host_assert
    a_legal_host_ways :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (code == RC_OK) |-> (i_shadow.way_mask[i_shadow.host_part] != '0) &&
        (i_shadow.quota[i_shadow.host_part] != '0));
  end

  function automatic logic [NUM_PART-1:0] ways_any(input logic [NUM_PART-1:0][L2_WAYS-1:0] masks);
    for (int part = 0; part < NUM_PART; part++) ways_any[part] = (masks[part] != '0);
  endfunction
`endif

endmodule
