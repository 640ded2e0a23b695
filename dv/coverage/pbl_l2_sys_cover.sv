// =============================================================================
// pbl_l2_sys_cover.sv
// AXI5 atomic opcodes and compare retries
// =============================================================================

module pbl_l2_sys_cover
  import pbl_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    o_sys_awvalid,
    input sys_ax_t o_sys_aw,
    input logic    i_sys_awready,
    input logic    i_retry
);

  covergroup cg_atop with function sample (logic [5:0] atop);
    cp_atop: coverpoint atop {
      bins load_add = {6'b100000};
      bins load_clr = {6'b100001};
      bins load_eor = {6'b100010};
      bins load_set = {6'b100011};
      bins load_smax = {6'b100100};
      bins load_smin = {6'b100101};
      bins load_umax = {6'b100110};
      bins load_umin = {6'b100111};
      bins swap = {6'b110000};
      bins compare = {6'b110001};
    }
  endgroup

  cg_atop u_atop = new;

  always @(posedge i_clk) begin
    if (i_rst_n && o_sys_awvalid && i_sys_awready && (o_sys_aw.atop != '0))
      u_atop.sample(o_sys_aw.atop);
  end

  // An fp add compare sent again after the host changed the word
  c_compare_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_retry);

endmodule

bind pbl_l2_sys pbl_l2_sys_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_sys_awvalid(o_sys_awvalid),
    .o_sys_aw     (o_sys_aw),
    .i_sys_awready(i_sys_awready),
    .i_retry      (s1_valid_r && (s1_src_r == IS_RETRY))
);
