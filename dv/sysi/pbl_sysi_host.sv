// =============================================================================
// pbl_sysi_host.sv
// ACE5-Lite host with one memory model per slice
// =============================================================================

module pbl_sysi_host
  import pbl_pkg::*;
#(
    parameter int NUM_SLICE = 2
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  SYS_ID_W-1:0] i_awid,
    input  logic [      PA_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic [           3:0] i_awsnoop,
    input  logic [           5:0] i_awatop,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  SYS_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  SYS_ID_W-1:0] i_arid,
    input  logic [      PA_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic [           3:0] i_arsnoop,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  SYS_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam int IDX_W = (NUM_SLICE <= 1) ? 1 : $clog2(NUM_SLICE);

  // The slice field of an ID picks the host model of that slice, whose
  // address ranges no other slice reads or writes
  function automatic int slice_of(logic [SYS_ID_W-1:0] id);
    return int'(id[SYS_ID_W-1-:SLICE_W]);
  endfunction

  logic    [NUM_SLICE-1:0] arvalid;
  logic    [NUM_SLICE-1:0] arready;
  logic    [NUM_SLICE-1:0] awvalid;
  logic    [NUM_SLICE-1:0] awready;
  logic    [NUM_SLICE-1:0] wvalid;
  logic    [NUM_SLICE-1:0] wready;
  logic    [NUM_SLICE-1:0] bvalid;
  sys_b_t  [NUM_SLICE-1:0] b;
  logic    [NUM_SLICE-1:0] bready;
  logic    [NUM_SLICE-1:0] rvalid;
  sys_r_t  [NUM_SLICE-1:0] r;
  logic    [NUM_SLICE-1:0] rready;
  sys_ax_t                 ar;
  sys_ax_t                 aw;
  mem_w_t                  w;

  always_comb begin
    ar       = '0;
    ar.id    = i_arid[SYS_LID_W-1:0];
    ar.addr  = i_araddr;
    ar.len   = i_arlen;
    ar.size  = i_arsize;
    ar.burst = i_arburst;
    ar.snoop = i_arsnoop;
    aw       = '0;
    aw.id    = i_awid[SYS_LID_W-1:0];
    aw.addr  = i_awaddr;
    aw.len   = i_awlen;
    aw.size  = i_awsize;
    aw.burst = i_awburst;
    aw.snoop = i_awsnoop;
    aw.atop  = i_awatop;
    w.data   = i_wdata;
    w.strb   = i_wstrb;
    w.last   = i_wlast;
  end

  for (genvar s = 0; s < NUM_SLICE; s++) begin : g_host
    pbl_l2i_ace_slave u_host (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_arvalid(arvalid[s]),
        .i_ar     (ar),
        .o_arready(arready[s]),
        .i_awvalid(awvalid[s]),
        .i_aw     (aw),
        .o_awready(awready[s]),
        .i_wvalid (wvalid[s]),
        .i_w      (w),
        .o_wready (wready[s]),
        .o_bvalid (bvalid[s]),
        .o_b      (b[s]),
        .i_bready (bready[s]),
        .o_rvalid (rvalid[s]),
        .o_r      (r[s]),
        .i_rready (rready[s])
    );
  end

  // ===========================================================================
  // Address channels, routed by the slice field
  // ===========================================================================
  always_comb begin
    arvalid = '0;
    awvalid = '0;
    if (slice_of(i_arid) < NUM_SLICE) arvalid[slice_of(i_arid)] = i_arvalid;
    if (slice_of(i_awid) < NUM_SLICE) awvalid[slice_of(i_awid)] = i_awvalid;
  end

  assign o_arready = (slice_of(i_arid) < NUM_SLICE) && arready[IDX_W'(slice_of(i_arid))];
  assign o_awready = (slice_of(i_awid) < NUM_SLICE) && awready[IDX_W'(slice_of(i_awid))];

  // ===========================================================================
  // Write data follows the write addresses in order
  // ===========================================================================
  int               w_route   [$];
  logic             w_head_ok;
  logic [IDX_W-1:0] w_head;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_route.delete();
    end else begin
      if (i_awvalid && o_awready) w_route.push_back(slice_of(i_awid));
      if (i_wvalid && o_wready && i_wlast) void'(w_route.pop_front());
    end
    w_head_ok <= i_rst_n && (w_route.size() > 0);
    w_head    <= (w_route.size() > 0) ? IDX_W'(w_route[0]) : '0;
  end

  always_comb begin
    wvalid = '0;
    wvalid[w_head] = i_wvalid && w_head_ok;
  end

  assign o_wready = w_head_ok && wready[w_head];

  // ===========================================================================
  // Responses: one model at a time, held until the handshake
  // ===========================================================================
  logic [IDX_W-1:0] r_pick;
  logic [IDX_W-1:0] r_lock_r;
  logic             r_locked_r;
  logic [IDX_W-1:0] r_next_r;
  logic [IDX_W-1:0] b_pick;
  logic [IDX_W-1:0] b_lock_r;
  logic             b_locked_r;
  logic [IDX_W-1:0] b_next_r;

  always_comb begin
    r_pick = r_next_r;
    for (int k = NUM_SLICE - 1; k >= 0; k--) begin
      if (rvalid[(int'(r_next_r)+k)%NUM_SLICE]) r_pick = IDX_W'((int'(r_next_r) + k) % NUM_SLICE);
    end
    if (r_locked_r) r_pick = r_lock_r;
    b_pick = b_next_r;
    for (int k = NUM_SLICE - 1; k >= 0; k--) begin
      if (bvalid[(int'(b_next_r)+k)%NUM_SLICE]) b_pick = IDX_W'((int'(b_next_r) + k) % NUM_SLICE);
    end
    if (b_locked_r) b_pick = b_lock_r;
  end

  assign o_rvalid = rvalid[r_pick];
  assign o_rid    = {SLICE_W'(r_pick), r[r_pick].id};
  assign o_rdata  = r[r_pick].data;
  assign o_rresp  = r[r_pick].resp;
  assign o_rlast  = r[r_pick].last;
  assign o_bvalid = bvalid[b_pick];
  assign o_bid    = {SLICE_W'(b_pick), b[b_pick].id};
  assign o_bresp  = b[b_pick].resp;

  always_comb begin
    rready = '0;
    bready = '0;
    rready[r_pick] = i_rready;
    bready[b_pick] = i_bready;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_locked_r <= 1'b0;
      r_next_r   <= '0;
      b_locked_r <= 1'b0;
      b_next_r   <= '0;
    end else begin
      r_locked_r <= o_rvalid && !i_rready;
      r_lock_r   <= r_pick;
      if (o_rvalid && i_rready) r_next_r <= IDX_W'((int'(r_pick) + 1) % NUM_SLICE);
      b_locked_r <= o_bvalid && !i_bready;
      b_lock_r   <= b_pick;
      if (o_bvalid && i_bready) b_next_r <= IDX_W'((int'(b_pick) + 1) % NUM_SLICE);
    end
  end

endmodule
