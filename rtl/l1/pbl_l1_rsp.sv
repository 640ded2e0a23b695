// =============================================================================
// pbl_l1_rsp.sv
// L1 response buffer and select toward the SM
// =============================================================================

module pbl_l1_rsp
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_fence_valid,
    input  l1_rsp_t              i_fence,
    input  logic                 i_atomic_valid,
    input  l1_rsp_t              i_atomic,
    input  logic                 i_store_valid,
    input  l1_rsp_t              i_store,
    input  logic                 i_ans_valid,
    input  l1_rsp_t              i_ans,
    input  logic                 i_hit_valid,
    input  l1_rsp_t              i_hit,
    output logic                 o_fence_grant,
    output logic                 o_atomic_grant,
    output logic                 o_store_grant,
    output logic                 o_ans_grant,
    output logic                 o_hit_release,
    output logic                 o_sm_rsp_valid,
    output sm_rsp_t              o_sm_rsp,
    input  logic                 i_sm_rsp_ready,
    output logic                 o_fire,
    output logic    [WARP_W-1:0] o_fire_warp,
    output logic                 o_fire_phase,
    output logic                 o_fire_counted,
    output logic                 o_idle
);

  typedef struct packed {
    sm_op_e               op;
    logic [WARP_W-1:0]    warp;
    logic [REQ_TAG_W-1:0] tag;
    err_e                 err;
    logic                 counted;
    logic                 phase;
  } hdr_t;

  // ---------------------------------------------------------------------------
  // Hit buffer
  // ---------------------------------------------------------------------------
  // Hit and malformed responses from P4 land here whenever the output register
  // cannot take them. P0 reserved the entry, so a push never finds it full.
  // Headers sit in flops and data in a RAM that is read one cycle ahead of the
  // head, so the head is ready without a bubble once it has settled.
  hdr_t    [RSP_DEPTH-1:0] hdr_r;
  logic    [RSP_PTR_W-1:0] wr_ptr_r;
  logic    [RSP_PTR_W-1:0] rd_ptr_r;
  logic    [RSP_CNT_W-1:0] cnt_r;
  logic                    head_ok_r;

  logic                    load;
  logic                    bypass;
  logic                    push;
  logic                    pop;
  logic    [RSP_PTR_W-1:0] next_rd;
  logic    [RSP_CNT_W-1:0] cnt_nxt;
  logic    [   LINE_W-1:0] buf_rdata;
  logic                    head_valid;
  l1_rsp_t                 head;
  hdr_t                    hit_hdr;

  assign hit_hdr.op      = i_hit.rsp.op;
  assign hit_hdr.warp    = i_hit.rsp.warp;
  assign hit_hdr.tag     = i_hit.rsp.tag;
  assign hit_hdr.err     = i_hit.rsp.err;
  assign hit_hdr.counted = i_hit.counted;
  assign hit_hdr.phase   = i_hit.phase;

  assign head_valid      = (cnt_r != '0) && head_ok_r;
  assign head.rsp.op     = hdr_r[rd_ptr_r].op;
  assign head.rsp.warp   = hdr_r[rd_ptr_r].warp;
  assign head.rsp.tag    = hdr_r[rd_ptr_r].tag;
  assign head.rsp.err    = hdr_r[rd_ptr_r].err;
  assign head.rsp.data   = buf_rdata;
  assign head.counted    = hdr_r[rd_ptr_r].counted;
  assign head.phase      = hdr_r[rd_ptr_r].phase;

  // ---------------------------------------------------------------------------
  // Fixed priority into the output register
  // ---------------------------------------------------------------------------
  // Fences go first and never wait behind buffered hits, to hold the acquire
  // latency under a full hit stream. The fence engine holds its response in a
  // register, which drives the port directly whenever the output register is
  // empty. While a fence waits nothing else enters the output register, so the
  // fence is shown at the latest in the cycle after the current response fires.
  l1_rsp_t sel;
  logic    sel_valid;
  logic    out_valid_r;
  l1_rsp_t out_r;
  logic    fence_shown;
  l1_rsp_t port;

  assign fence_shown = i_fence_valid && !out_valid_r;
  assign o_fence_grant = fence_shown && i_sm_rsp_ready;
  assign load = (!out_valid_r || i_sm_rsp_ready) && !i_fence_valid;
  assign sel_valid     = i_atomic_valid || i_store_valid || i_ans_valid || head_valid ||
      (i_hit_valid && (cnt_r == '0));

  always_comb begin
    o_atomic_grant = 1'b0;
    o_store_grant  = 1'b0;
    o_ans_grant    = 1'b0;
    pop            = 1'b0;
    bypass         = 1'b0;
    if (i_atomic_valid) begin
      sel            = i_atomic;
      o_atomic_grant = load;
    end else if (i_store_valid) begin
      sel           = i_store;
      o_store_grant = load;
    end else if (i_ans_valid) begin
      sel         = i_ans;
      o_ans_grant = load;
    end else if (head_valid) begin
      sel = head;
      pop = load;
    end else begin
      sel    = i_hit;
      bypass = load && i_hit_valid && (cnt_r == '0);
    end
  end

  assign push          = i_hit_valid && !bypass;
  assign o_hit_release = bypass || pop;

  // ---------------------------------------------------------------------------
  // Buffer pointers and read-ahead
  // ---------------------------------------------------------------------------
  assign next_rd       = pop ? rd_ptr_r + 1'b1 : rd_ptr_r;
  assign cnt_nxt       = cnt_r + RSP_CNT_W'(push) - RSP_CNT_W'(pop);

  pbl_sram_2p #(
      .DEPTH(RSP_DEPTH),
      .WIDTH(LINE_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_ren  (cnt_nxt != '0),
      .i_raddr(next_rd),
      .o_rdata(buf_rdata),
      .i_wen  (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_hit.rsp.data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      cnt_r       <= '0;
      head_ok_r   <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      rd_ptr_r <= next_rd;
      cnt_r    <= cnt_nxt;
      // A head written in this cycle is read again next cycle.
      head_ok_r <= (cnt_nxt != '0) && !(push && (wr_ptr_r == next_rd));
      if (load) begin
        out_valid_r <= sel_valid;
      end else if (i_sm_rsp_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) hdr_r[wr_ptr_r] <= hit_hdr;
    if (load && sel_valid) out_r <= sel;
  end

  assign port           = out_valid_r ? out_r : i_fence;
  assign o_sm_rsp_valid = out_valid_r || i_fence_valid;
  assign o_sm_rsp       = port.rsp;
  assign o_fire         = o_sm_rsp_valid && i_sm_rsp_ready;
  assign o_fire_warp    = port.rsp.warp;
  assign o_fire_phase   = port.phase;
  assign o_fire_counted = port.counted;
  assign o_idle         = (cnt_r == '0) && !out_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fence_grant, o_atomic_grant, o_store_grant, o_ans_grant, pop, bypass}
  ));
  a_grant_is_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && sel_valid) == (o_atomic_grant || o_store_grant || o_ans_grant || pop || bypass));
  a_fence_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_fence_valid && out_valid_r && i_sm_rsp_ready) |=> !out_valid_r);
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (cnt_r != RSP_CNT_W'(RSP_DEPTH)));
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_sm_rsp_valid && !i_sm_rsp_ready) |=> (o_sm_rsp_valid && $stable(
      o_sm_rsp
  )));
`endif

endmodule
