// =============================================================================
// pbl_sys_d_cover.sv
// Host burst kinds, sizes, strobes and backpressure
// =============================================================================

module pbl_sys_d_cover
  import pbl_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_awvalid,
    input logic                  o_awready,
    input logic [           2:0] i_awsize,
    input logic [           1:0] i_awburst,
    input logic                  i_wvalid,
    input logic                  o_wready,
    input logic [AXI_STRB_W-1:0] i_wstrb,
    input logic                  o_bvalid,
    input logic                  i_bready,
    input logic                  i_arvalid,
    input logic                  o_arready,
    input logic [           2:0] i_arsize,
    input logic [           1:0] i_arburst,
    input logic                  o_rvalid,
    input logic                  i_rready
);

  logic aw_take;
  logic ar_take;
  logic w_take;

  assign aw_take = i_awvalid && o_awready;
  assign ar_take = i_arvalid && o_arready;
  assign w_take  = i_wvalid && o_wready;

  // Burst kinds
  c_aw_fixed : cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd0));
  c_aw_incr : cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd1));
  c_aw_wrap : cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd2));
  c_ar_fixed : cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd0));
  c_ar_incr : cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd1));
  c_ar_wrap : cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd2));

  // Beat sizes of 1 to 32 B, on either channel
  c_size_1 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd0)) || (ar_take && (i_arsize == 3'd0)));
  c_size_2 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd1)) || (ar_take && (i_arsize == 3'd1)));
  c_size_4 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd2)) || (ar_take && (i_arsize == 3'd2)));
  c_size_8 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd3)) || (ar_take && (i_arsize == 3'd3)));
  c_size_16 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd4)) || (ar_take && (i_arsize == 3'd4)));
  c_size_32 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd5)) || (ar_take && (i_arsize == 3'd5)));

  // Write strobes: all, none and some bytes
  c_strobe_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) w_take && (i_wstrb == '1));
  c_strobe_empty : cover property (@(posedge i_clk) disable iff (!i_rst_n) w_take && (i_wstrb == '0));
  c_strobe_partial : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take && (i_wstrb != '1) && (i_wstrb != '0));

  // Response backpressure
  c_r_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid && !i_rready);
  c_b_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready);

endmodule

bind pbl_sys_d pbl_sys_d_cover u_cover (.*);
