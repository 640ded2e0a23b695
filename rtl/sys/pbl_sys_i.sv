// =============================================================================
// pbl_sys_i.sv
// ACE5-Lite block master shared by all slices
// =============================================================================

module pbl_sys_i
  import pbl_pkg::*;
#(
    parameter int NUM_SLICE = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Slice channels, local IDs
    input  logic    [ NUM_SLICE-1:0] i_slc_arvalid,
    input  sys_ax_t [ NUM_SLICE-1:0] i_slc_ar,
    output logic    [ NUM_SLICE-1:0] o_slc_arready,
    input  logic    [ NUM_SLICE-1:0] i_slc_awvalid,
    input  sys_ax_t [ NUM_SLICE-1:0] i_slc_aw,
    output logic    [ NUM_SLICE-1:0] o_slc_awready,
    input  logic    [ NUM_SLICE-1:0] i_slc_wvalid,
    input  mem_w_t  [ NUM_SLICE-1:0] i_slc_w,
    output logic    [ NUM_SLICE-1:0] o_slc_wready,
    output logic    [ NUM_SLICE-1:0] o_slc_bvalid,
    output sys_b_t  [ NUM_SLICE-1:0] o_slc_b,
    input  logic    [ NUM_SLICE-1:0] i_slc_bready,
    output logic    [ NUM_SLICE-1:0] o_slc_rvalid,
    output sys_r_t  [ NUM_SLICE-1:0] o_slc_r,
    input  logic    [ NUM_SLICE-1:0] i_slc_rready,
    // ACE5-Lite master
    output logic                     o_sys_awvalid,
    input  logic                     i_sys_awready,
    output logic    [  SYS_ID_W-1:0] o_sys_awid,
    output logic    [      PA_W-1:0] o_sys_awaddr,
    output logic    [           7:0] o_sys_awlen,
    output logic    [           2:0] o_sys_awsize,
    output logic    [           1:0] o_sys_awburst,
    output logic                     o_sys_awlock,
    output logic    [           3:0] o_sys_awcache,
    output logic    [           2:0] o_sys_awprot,
    output logic    [           3:0] o_sys_awsnoop,
    output logic    [           1:0] o_sys_awdomain,
    output logic    [           5:0] o_sys_awatop,
    output logic                     o_sys_wvalid,
    input  logic                     i_sys_wready,
    output logic    [AXI_DATA_W-1:0] o_sys_wdata,
    output logic    [AXI_STRB_W-1:0] o_sys_wstrb,
    output logic                     o_sys_wlast,
    input  logic                     i_sys_bvalid,
    output logic                     o_sys_bready,
    input  logic    [  SYS_ID_W-1:0] i_sys_bid,
    input  logic    [           1:0] i_sys_bresp,
    output logic                     o_sys_arvalid,
    input  logic                     i_sys_arready,
    output logic    [  SYS_ID_W-1:0] o_sys_arid,
    output logic    [      PA_W-1:0] o_sys_araddr,
    output logic    [           7:0] o_sys_arlen,
    output logic    [           2:0] o_sys_arsize,
    output logic    [           1:0] o_sys_arburst,
    output logic                     o_sys_arlock,
    output logic    [           3:0] o_sys_arcache,
    output logic    [           2:0] o_sys_arprot,
    output logic    [           3:0] o_sys_arsnoop,
    output logic    [           1:0] o_sys_ardomain,
    input  logic                     i_sys_rvalid,
    output logic                     o_sys_rready,
    input  logic    [  SYS_ID_W-1:0] i_sys_rid,
    input  logic    [AXI_DATA_W-1:0] i_sys_rdata,
    input  logic    [           1:0] i_sys_rresp,
    input  logic                     i_sys_rlast
);

  localparam int SLC_IDX_W = clog2_min1(NUM_SLICE);
  localparam int AX_DEPTH = 2;
  localparam int WORD_DEPTH = 16;
  localparam int WORD_CNT_W = $clog2(WORD_DEPTH + 1);

  // Constant attributes: write-back cacheable, non-secure unprivileged data,
  // inner shareable, never exclusive
  localparam logic [3:0] SYS_CACHE = 4'b1111;
  localparam logic [2:0] SYS_PROT = 3'b010;

  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          snoop;
    logic [5:0]          atop;
  } ext_ax_t;

  function automatic ext_ax_t prefix(input sys_ax_t ax, input logic [SLC_IDX_W-1:0] slice);
    ext_ax_t ext;
    ext.id    = {SLICE_W'(slice), ax.id};
    ext.addr  = ax.addr;
    ext.len   = ax.len;
    ext.size  = ax.size;
    ext.burst = ax.burst;
    ext.snoop = ax.snoop;
    ext.atop  = ax.atop;
    return ext;
  endfunction

  // ===========================================================================
  // Read address: round-robin over slices
  // ===========================================================================
  logic    [NUM_SLICE-1:0] ar_grant;
  logic    [SLC_IDX_W-1:0] ar_grant_idx;
  logic                    ar_any;
  logic                    ar_full;
  logic                    ar_empty;
  logic                    ar_take;
  // Reads carry no atomic opcode
  // verilator lint_off UNUSEDSIGNAL
  ext_ax_t                 ar_head;
  // verilator lint_on UNUSEDSIGNAL

  pbl_rr_arb #(
      .N    (NUM_SLICE),
      .IDX_W(SLC_IDX_W)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_slc_arvalid),
      .i_advance  (ar_take),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_grant_idx),
      .o_valid    (ar_any)
  );

  assign ar_take       = ar_any && !ar_full && i_rst_n;
  assign o_slc_arready = ar_take ? ar_grant : '0;

  pbl_fifo #(
      .WIDTH($bits(ext_ax_t)),
      .DEPTH(AX_DEPTH)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_take),
      .i_data (prefix(i_slc_ar[ar_grant_idx], ar_grant_idx)),
      .i_pop  (o_sys_arvalid && i_sys_arready),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_full (ar_full),
      .o_count()
  );

  assign o_sys_arvalid  = !ar_empty && i_rst_n;
  assign o_sys_arid     = ar_head.id;
  assign o_sys_araddr   = ar_head.addr;
  assign o_sys_arlen    = ar_head.len;
  assign o_sys_arsize   = ar_head.size;
  assign o_sys_arburst  = ar_head.burst;
  assign o_sys_arsnoop  = ar_head.snoop;
  assign o_sys_arlock   = 1'b0;
  assign o_sys_arcache  = SYS_CACHE;
  assign o_sys_arprot   = SYS_PROT;
  assign o_sys_ardomain = ACE_DOMAIN_INNER;

  // ===========================================================================
  // Write address: round-robin over slices, slice order kept for W
  // ===========================================================================
  logic    [ NUM_SLICE-1:0] aw_grant;
  logic    [ SLC_IDX_W-1:0] aw_grant_idx;
  logic                     aw_any;
  logic                     aw_full;
  logic                     aw_empty;
  logic                     aw_take;
  ext_ax_t                  aw_head;
  logic                     word_full;
  logic                     word_empty;
  logic    [ SLC_IDX_W-1:0] word_head;
  logic                     word_pop;
  logic    [WORD_CNT_W-1:0] word_count;

  pbl_rr_arb #(
      .N    (NUM_SLICE),
      .IDX_W(SLC_IDX_W)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_slc_awvalid),
      .i_advance  (aw_take),
      .o_grant    (aw_grant),
      .o_grant_idx(aw_grant_idx),
      .o_valid    (aw_any)
  );

  assign aw_take       = aw_any && !aw_full && !word_full && i_rst_n;
  assign o_slc_awready = aw_take ? aw_grant : '0;

  pbl_fifo #(
      .WIDTH($bits(ext_ax_t)),
      .DEPTH(AX_DEPTH)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_take),
      .i_data (prefix(i_slc_aw[aw_grant_idx], aw_grant_idx)),
      .i_pop  (o_sys_awvalid && i_sys_awready),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (aw_full),
      .o_count()
  );

  assign o_sys_awvalid  = !aw_empty && i_rst_n;
  assign o_sys_awid     = aw_head.id;
  assign o_sys_awaddr   = aw_head.addr;
  assign o_sys_awlen    = aw_head.len;
  assign o_sys_awsize   = aw_head.size;
  assign o_sys_awburst  = aw_head.burst;
  assign o_sys_awsnoop  = aw_head.snoop;
  assign o_sys_awatop   = aw_head.atop;
  assign o_sys_awlock   = 1'b0;
  assign o_sys_awcache  = SYS_CACHE;
  assign o_sys_awprot   = SYS_PROT;
  assign o_sys_awdomain = ACE_DOMAIN_INNER;

  // AW order queue: one slice number per burst whose W beats are still due
  pbl_fifo #(
      .WIDTH(SLC_IDX_W),
      .DEPTH(WORD_DEPTH),
      .CNT_W(WORD_CNT_W)
  ) u_word (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_take),
      .i_data (aw_grant_idx),
      .i_pop  (word_pop),
      .o_data (word_head),
      .o_empty(word_empty),
      .o_full (word_full),
      .o_count(word_count)
  );

  // ===========================================================================
  // Write data: beats of the oldest burst only
  // ===========================================================================
  logic   w_full;
  logic   w_empty;
  logic   w_take;
  mem_w_t w_head;

  assign w_take   = !word_empty && i_slc_wvalid[word_head] && !w_full && i_rst_n;
  assign word_pop = w_take && i_slc_w[word_head].last;

  always_comb begin
    o_slc_wready = '0;
    if (w_take) o_slc_wready[word_head] = 1'b1;
  end

  pbl_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(AX_DEPTH)
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_take),
      .i_data (i_slc_w[word_head]),
      .i_pop  (o_sys_wvalid && i_sys_wready),
      .o_data (w_head),
      .o_empty(w_empty),
      .o_full (w_full),
      .o_count()
  );

  assign o_sys_wvalid = !w_empty && i_rst_n;
  assign o_sys_wdata  = w_head.data;
  assign o_sys_wstrb  = w_head.strb;
  assign o_sys_wlast  = w_head.last;

  // ===========================================================================
  // Responses, routed by the slice field of the ID
  // ===========================================================================
  logic [SLICE_W-1:0] b_slice;
  logic [SLICE_W-1:0] r_slice;

  assign b_slice = i_sys_bid[SYS_ID_W-1-:SLICE_W];
  assign r_slice = i_sys_rid[SYS_ID_W-1-:SLICE_W];

  always_comb begin
    for (int s = 0; s < NUM_SLICE; s++) begin
      o_slc_bvalid[s] = i_sys_bvalid && (b_slice == SLICE_W'(s)) && i_rst_n;
      o_slc_b[s].id   = i_sys_bid[SYS_LID_W-1:0];
      o_slc_b[s].resp = i_sys_bresp;
      o_slc_rvalid[s] = i_sys_rvalid && (r_slice == SLICE_W'(s)) && i_rst_n;
      o_slc_r[s].id   = i_sys_rid[SYS_LID_W-1:0];
      o_slc_r[s].data = i_sys_rdata;
      o_slc_r[s].resp = i_sys_rresp;
      o_slc_r[s].last = i_sys_rlast;
    end
  end

  assign o_sys_bready = i_rst_n && (int'(b_slice) < NUM_SLICE) && i_slc_bready[b_slice[SLC_IDX_W-1:0]];
  assign o_sys_rready = i_rst_n && (int'(r_slice) < NUM_SLICE) && i_slc_rready[r_slice[SLC_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_arvalid && !i_sys_arready) |=> (o_sys_arvalid && $stable(
      o_sys_araddr
  ) && $stable(
      o_sys_arid
  )));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_awvalid && !i_sys_awready) |=> (o_sys_awvalid && $stable(
      o_sys_awaddr
  ) && $stable(
      o_sys_awid
  ) && $stable(
      o_sys_awatop
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sys_wvalid && !i_sys_wready) |=> (o_sys_wvalid && $stable(
      o_sys_wdata
  ) && $stable(
      o_sys_wlast
  )));
  a_ar_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slc_arready));
  a_aw_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slc_awready));
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slc_wready != '0) |-> !word_empty);
  a_b_slice_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sys_bvalid |-> (int'(b_slice) < NUM_SLICE));
  a_r_slice_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sys_rvalid |-> (int'(r_slice) < NUM_SLICE));
  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_sys_arvalid || o_sys_awvalid || o_sys_wvalid));
  // Every slice reserves the return space of its reads and atomics at issue,
  // so the shared R channel never waits
  a_r_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_rvalid |-> o_sys_rready);
  a_word_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(word_count) <= WORD_DEPTH);
`endif

endmodule
