// =============================================================================
// pbl_l2_data_rsp.sv
// Response merge from banks and direct responses
// =============================================================================

module pbl_l2_data_rsp
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Bank result buffers
    input  logic       [NUM_SECTOR-1:0]               i_rb_valid,
    input  xrsp_hdr_t  [NUM_SECTOR-1:0]               i_rb_hdr,
    output logic       [NUM_SECTOR-1:0]               o_rb_pop,
    input  logic       [NUM_SECTOR-1:0][SECTOR_W-1:0] i_rb_data,
    // Direct responses
    input  logic                                      i_drsp_valid,
    input  xrsp_flit_t                                i_drsp,
    output logic                                      o_drsp_afull,
    // Results from the system port, kept out of the reserve held for T4
    input  logic                                      i_srsp_valid,
    input  xrsp_flit_t                                i_srsp,
    output logic                                      o_srsp_ready,
    // Holds a SYS_ACQ answer while reads it must outwait are outstanding
    input  logic                                      i_token_hold,
    // Crossbar
    output logic                                      o_rsp_valid,
    output xrsp_flit_t                                o_rsp_flit,
    input  logic                                      i_rsp_ready
);

  localparam int SOURCES = NUM_SECTOR + 1;
  localparam int SRC_IDX_W = $clog2(SOURCES);
  localparam int DRSP_SRC = NUM_SECTOR;
  localparam int DRSP_CNT_W = $clog2(DRSP_DEPTH + 1);
  localparam int OUT_CNT_W = $clog2(RSP_OUT_DEPTH + 1);

  // ===========================================================================
  // Direct response buffer
  // ===========================================================================
  logic                       drsp_valid;
  xrsp_hdr_t                  drsp_hdr;
  logic                       drsp_pop;
  logic      [  SECTOR_W-1:0] drsp_data;
  logic      [DRSP_CNT_W-1:0] drsp_count;

  pbl_l2_data_rbuf #(
      .HDR_W (XRSP_HDR_W),
      .DATA_W(SECTOR_W),
      .DEPTH (DRSP_DEPTH),
      .CNT_W (DRSP_CNT_W)
  ) u_drsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_drsp_valid || (i_srsp_valid && o_srsp_ready)),
      .i_hdr  (i_drsp_valid ? i_drsp.hdr : i_srsp.hdr),
      .i_data (i_drsp_valid ? i_drsp.data : i_srsp.data),
      .o_count(drsp_count),
      .o_valid(drsp_valid),
      .o_hdr  (drsp_hdr),
      .i_pop  (drsp_pop),
      .o_data (drsp_data)
  );

  assign o_drsp_afull = drsp_count >= DRSP_CNT_W'(DRSP_DEPTH - BANK_AFULL);
  assign o_srsp_ready = !i_drsp_valid && (drsp_count < DRSP_CNT_W'(DRSP_DEPTH - BANK_AFULL - 1));

  // ===========================================================================
  // Source select, one flit per cycle
  // ===========================================================================
  logic      [  SOURCES-1:0] request;
  logic      [  SOURCES-1:0] grant;
  logic      [SRC_IDX_W-1:0] grant_idx;
  logic                      grant_valid;
  logic                      take;
  logic      [OUT_CNT_W-1:0] out_count;
  logic                      m1_valid_r;
  logic      [SRC_IDX_W-1:0] m1_src_r;
  xrsp_hdr_t                 m1_hdr_r;
  xrsp_hdr_t                 grant_hdr;

  assign request = {drsp_valid && !(i_token_hold && (drsp_hdr.kind == XRSP_TOKEN)), i_rb_valid};
  assign take = grant_valid && ((out_count + OUT_CNT_W'(m1_valid_r)) < OUT_CNT_W'(RSP_OUT_DEPTH));

  pbl_rr_arb #(
      .N    (SOURCES),
      .IDX_W(SRC_IDX_W)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign o_rb_pop  = take ? grant[NUM_SECTOR-1:0] : '0;
  assign drsp_pop  = take && grant[DRSP_SRC];
  assign grant_hdr = grant[DRSP_SRC] ? drsp_hdr : i_rb_hdr[grant_idx[SECTOR_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      m1_src_r <= grant_idx;
      m1_hdr_r <= grant_hdr;
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  xrsp_flit_t m1_flit;
  logic       out_empty;
  logic       out_full;

  assign m1_flit.hdr = m1_hdr_r;
  assign m1_flit.data = (m1_src_r == SRC_IDX_W'(DRSP_SRC)) ? drsp_data
                      : i_rb_data[m1_src_r[SECTOR_IDX_W-1:0]];

  pbl_fifo #(
      .WIDTH($bits(xrsp_flit_t)),
      .DEPTH(RSP_OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (m1_valid_r),
      .i_data (m1_flit),
      .i_pop  (o_rsp_valid && i_rsp_ready),
      .o_data (o_rsp_flit),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign o_rsp_valid = !out_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_drsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drsp_valid |-> (drsp_count < DRSP_CNT_W'(DRSP_DEPTH)));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m1_valid_r |-> !out_full);
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && $stable(
      o_rsp_flit
  )));
`endif

endmodule
