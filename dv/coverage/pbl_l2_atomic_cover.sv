// =============================================================================
// pbl_l2_atomic_cover.sv
// Atomic operations by width at the bank ALU
// =============================================================================

module pbl_l2_atomic_cover
  import pbl_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_valid,
    input amo_op_e i_op,
    input logic    i_amo_64
);

  // Value {op, 64-bit}
  covergroup cg_operation with function sample (logic [4:0] kind);
    cp_kind: coverpoint kind {
      bins add_32 = {5'd0};
      bins add_64 = {5'd1};
      bins smin_32 = {5'd2};
      bins smin_64 = {5'd3};
      bins smax_32 = {5'd4};
      bins smax_64 = {5'd5};
      bins umin_32 = {5'd6};
      bins umin_64 = {5'd7};
      bins umax_32 = {5'd8};
      bins umax_64 = {5'd9};
      bins and_32 = {5'd10};
      bins and_64 = {5'd11};
      bins or_32 = {5'd12};
      bins or_64 = {5'd13};
      bins xor_32 = {5'd14};
      bins xor_64 = {5'd15};
      bins exch_32 = {5'd16};
      bins exch_64 = {5'd17};
      bins cas_32 = {5'd18};
      bins cas_64 = {5'd19};
      bins fadd32 = {5'd20};
      bins fadd16x2 = {5'd22};
    }
  endgroup

  cg_operation u_operation = new;

  always @(posedge i_clk) begin
    if (i_rst_n && i_valid) u_operation.sample({i_op, i_amo_64});
  end

endmodule

// Bound into the bank, on the atomic unit's inputs, so that the unit itself
// can be a hierarchical block of its own
bind pbl_l2_data_bank pbl_l2_atomic_cover u_atomic_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (s3.valid && (s3.kind == DOP_ATOMIC)),
    .i_op    (s3.amo_op),
    .i_amo_64(s3.amo_64)
);
