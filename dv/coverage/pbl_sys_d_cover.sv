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
    input logic                  i_rready,
    input logic [ HOST_ID_W-1:0] i_awid,
    input logic [ HOST_ID_W-1:0] i_arid,
    input logic [ HOST_ID_W-1:0] o_bid,
    input logic [ HOST_ID_W-1:0] o_rid,
    input logic                  o_rlast
);

  logic aw_take;
  logic ar_take;
  logic w_take;

  assign aw_take = i_awvalid && o_awready;
  assign ar_take = i_arvalid && o_arready;
  assign w_take  = i_wvalid && o_wready;

  // ---------------------------------------------------------------------------
  // Bursts open per ID
  // ---------------------------------------------------------------------------
  localparam int NUM_ID = 1 << HOST_ID_W;

  bit rst_prev = 1'b0;
  bit rst_prev2 = 1'b0;
  int reads_open[NUM_ID];
  int writes_open[NUM_ID];
  int reads_total = 0;
  int writes_total = 0;

  always @(posedge i_clk) begin
    rst_prev  <= i_rst_n;
    rst_prev2 <= rst_prev;
    if (!i_rst_n) begin
      reads_open   = '{default: 0};
      writes_open  = '{default: 0};
      reads_total  = 0;
      writes_total = 0;
    end else begin
      if (ar_take) begin
        reads_open[i_arid]++;
        reads_total++;
      end
      if (o_rvalid && i_rready && o_rlast) begin
        reads_open[o_rid]--;
        reads_total--;
      end
      if (aw_take) begin
        writes_open[i_awid]++;
        writes_total++;
      end
      if (o_bvalid && i_bready) begin
        writes_open[o_bid]--;
        writes_total--;
      end
    end
  end

  // Burst kinds
  c_aw_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd0));
  c_aw_incr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd1));
  c_aw_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && (i_awburst == 2'd2));
  c_ar_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd0));
  c_ar_incr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd1));
  c_ar_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && (i_arburst == 2'd2));

  // Beat sizes of 1 to 32 B, on either channel
  c_size_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd0)) || (ar_take && (i_arsize == 3'd0)));
  c_size_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd1)) || (ar_take && (i_arsize == 3'd1)));
  c_size_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd2)) || (ar_take && (i_arsize == 3'd2)));
  c_size_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd3)) || (ar_take && (i_arsize == 3'd3)));
  c_size_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd4)) || (ar_take && (i_arsize == 3'd4)));
  c_size_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take && (i_awsize == 3'd5)) || (ar_take && (i_arsize == 3'd5)));

  // Write strobes: all, none and some bytes
  c_strobe_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_take && (i_wstrb == '1));
  c_strobe_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_take && (i_wstrb == '0));
  c_strobe_partial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take && (i_wstrb != '1) && (i_wstrb != '0));

  // Response backpressure
  c_r_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid && !i_rready);
  c_b_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready);

  // A new burst while another ID has one open
  c_ar_several_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_take && ((reads_total - reads_open[i_arid]) > 0));
  c_aw_several_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take && ((writes_total - writes_open[i_awid]) > 0));

  // Host request in the first cycle after reset that AXI lets a master use:
  // a master drives its valid signals low in reset and may raise them only at
  // the first rising edge with ARESETn high, so they are seen one edge later
  c_request_after_reset :
  cover property (@(posedge i_clk) !rst_prev2 && rst_prev && i_rst_n && (i_arvalid || i_awvalid));

endmodule

bind pbl_sys_d pbl_sys_d_cover u_cover (.*);
