// =============================================================================
// pbl_xbar_voq.sv
// Slice response buffer with per-destination linked lists
// =============================================================================

module pbl_xbar_voq
  import pbl_pkg::*;
#(
    parameter int NUM_DST = 17,
    parameter int DEPTH   = 32,
    parameter int LANES   = 2,
    parameter int DST_W   = clog2_min1(NUM_DST),
    parameter int IDX_W   = clog2_min1(DEPTH),
    parameter int CNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // From the slice
    input  logic                                i_valid,
    input  xrsp_flit_t                          i_flit,
    input  logic       [  DST_W-1:0]            i_dst,
    output logic                                o_ready,
    // To the allocator
    output logic       [NUM_DST-1:0]            o_pending,
    output logic       [NUM_DST-1:0]            o_multi,
    input  logic       [  LANES-1:0]            i_accept_valid,
    input  logic       [  LANES-1:0][DST_W-1:0] i_accept_dst,
    // To the destination ports
    output logic       [  LANES-1:0]            o_out_valid,
    output logic       [  LANES-1:0][DST_W-1:0] o_out_dst,
    output xrsp_flit_t [  LANES-1:0]            o_out_flit
);

  // Per destination: count_r holds flits not yet accepted, list_count_r holds
  // flits still in the list (accepted ones leave it a cycle later).
  logic      [NUM_DST-1:0][   CNT_W-1:0] count_r;
  logic      [NUM_DST-1:0][   CNT_W-1:0] list_count_r;
  logic      [NUM_DST-1:0][   IDX_W-1:0] head_r;
  logic      [NUM_DST-1:0][   IDX_W-1:0] tail_r;
  logic      [  DEPTH-1:0][   IDX_W-1:0] next_r;
  xrsp_hdr_t                             hdr_mem_r      [DEPTH];

  logic      [  DEPTH-1:0][   IDX_W-1:0] free_r;
  logic      [  IDX_W-1:0]               free_rd_r;
  logic      [  IDX_W-1:0]               free_wr_r;
  logic      [  CNT_W-1:0]               free_count_r;
  logic      [  CNT_W-1:0]               free_count_nxt;
  logic                                  ready_r;

  logic                                  push;
  logic      [  IDX_W-1:0]               push_idx;
  logic      [  LANES-1:0]               deq_valid_r;
  logic      [  LANES-1:0][   DST_W-1:0] deq_dst_r;
  logic      [  LANES-1:0][   IDX_W-1:0] deq_idx;
  logic                                  push_deq_same;
  logic                                  push_new_head;
  logic      [  IDX_W-1:0]               free_wr_second;
  logic      [  CNT_W-1:0]               deq_count;

  logic      [  LANES-1:0]               out_valid_r;
  logic      [  LANES-1:0][   DST_W-1:0] out_dst_r;
  xrsp_hdr_t [  LANES-1:0]               out_hdr_r;
  logic      [  LANES-1:0][SECTOR_W-1:0] out_data;

  // Ready is registered so that the free count does not reach the slice
  // through logic. The AND with i_rst_n holds it low in the first cycle of a
  // reset, and the register holds it low in the first cycle after.
  assign o_ready  = ready_r && i_rst_n;
  assign push     = i_valid && o_ready;
  assign push_idx = free_r[free_rd_r];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      deq_idx[lane] = head_r[deq_dst_r[lane]];
    end
  end

  always_comb begin
    for (int dst = 0; dst < NUM_DST; dst++) begin
      o_pending[dst] = (count_r[dst] != '0);
      o_multi[dst]   = (count_r[dst] > CNT_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Free index ring
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int idx = 0; idx < DEPTH; idx++) begin
        free_r[idx] <= IDX_W'(idx);
      end
      free_rd_r    <= '0;
      free_wr_r    <= '0;
      free_count_r <= CNT_W'(DEPTH);
      ready_r      <= 1'b0;
    end else begin
      if (push) begin
        free_rd_r <= (free_rd_r == IDX_W'(DEPTH - 1)) ? '0 : free_rd_r + 1'b1;
      end
      if (deq_valid_r[0]) free_r[free_wr_r] <= deq_idx[0];
      if (deq_valid_r[1]) free_r[deq_valid_r[0]?free_wr_second : free_wr_r] <= deq_idx[1];
      if (deq_valid_r[0] && deq_valid_r[1]) begin
        free_wr_r <= (free_wr_second == IDX_W'(DEPTH - 1)) ? '0 : free_wr_second + 1'b1;
      end else if (deq_valid_r != '0) begin
        free_wr_r <= free_wr_second;
      end
      free_count_r <= free_count_nxt;
      ready_r      <= (free_count_nxt != '0);
    end
  end

  assign free_count_nxt = free_count_r - CNT_W'(push) + deq_count;

  assign free_wr_second = (free_wr_r == IDX_W'(DEPTH - 1)) ? '0 : free_wr_r + 1'b1;
  assign deq_count = CNT_W'(deq_valid_r[0]) + CNT_W'(deq_valid_r[1]);

  // ---------------------------------------------------------------------------
  // Lists: append at the tail, dequeue from the head
  // ---------------------------------------------------------------------------
  // When the only entry of a list is dequeued in the cycle of a push to the
  // same list, the pushed entry becomes the head directly.
  assign push_deq_same = (deq_valid_r[0] && (deq_dst_r[0] == i_dst)) ||
      (deq_valid_r[1] && (deq_dst_r[1] == i_dst));
  assign push_new_head = (list_count_r[i_dst] == '0) ||
      ((list_count_r[i_dst] == CNT_W'(1)) && push_deq_same);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      list_count_r <= '0;
      deq_valid_r  <= '0;
      deq_dst_r    <= '0;
    end else begin
      for (int dst = 0; dst < NUM_DST; dst++) begin
        count_r[dst] <= count_r[dst] + CNT_W'(push && (i_dst == DST_W'(dst)))
            - CNT_W'(i_accept_valid[0] && (i_accept_dst[0] == DST_W'(dst)))
            - CNT_W'(i_accept_valid[1] && (i_accept_dst[1] == DST_W'(dst)));
        list_count_r[dst] <= list_count_r[dst] + CNT_W'(push && (i_dst == DST_W'(dst)))
            - CNT_W'(deq_valid_r[0] && (deq_dst_r[0] == DST_W'(dst)))
            - CNT_W'(deq_valid_r[1] && (deq_dst_r[1] == DST_W'(dst)));
      end
      deq_valid_r <= i_accept_valid;
      deq_dst_r   <= i_accept_dst;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (deq_valid_r[lane]) head_r[deq_dst_r[lane]] <= next_r[deq_idx[lane]];
    end
    if (push) begin
      if (push_new_head) begin
        head_r[i_dst] <= push_idx;
      end else begin
        next_r[tail_r[i_dst]] <= push_idx;
      end
      tail_r[i_dst]       <= push_idx;
      hdr_mem_r[push_idx] <= i_flit.hdr;
    end
  end

  // Each lane reads its own copy of the payload RAM, so two destinations can be
  // served in one cycle.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pbl_sram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(SECTOR_W)
    ) u_payload (
        .i_clk  (i_clk),
        .i_ren  (deq_valid_r[lane]),
        .i_raddr(deq_idx[lane]),
        .o_rdata(out_data[lane]),
        .i_wen  (push),
        .i_waddr(push_idx),
        .i_wdata(i_flit.data)
    );

    always_ff @(posedge i_clk) begin
      if (deq_valid_r[lane]) begin
        out_dst_r[lane] <= deq_dst_r[lane];
        out_hdr_r[lane] <= hdr_mem_r[deq_idx[lane]];
      end
    end

    assign o_out_flit[lane].hdr  = out_hdr_r[lane];
    assign o_out_flit[lane].data = out_data[lane];
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= deq_valid_r;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_dst   = out_dst_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_DST-1:0][31:0] seq_in_r;
  logic [NUM_DST-1:0][31:0] seq_out_r;
  logic [  DEPTH-1:0][31:0] seq_mem_r;
  int                       list_total;

  always_comb begin
    list_total = int'(free_count_r);
    for (int dst = 0; dst < NUM_DST; dst++) list_total += int'(list_count_r[dst]);
  end

  // Per-destination sequence numbers must leave in the order they arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r  <= '0;
      seq_out_r <= '0;
    end else begin
      if (push) begin
        seq_mem_r[push_idx] <= seq_in_r[i_dst];
        seq_in_r[i_dst]     <= seq_in_r[i_dst] + 1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (deq_valid_r[lane]) begin
          assert (seq_mem_r[deq_idx[lane]] == seq_out_r[deq_dst_r[lane]])
          else $error("pbl_xbar_voq: destination %0d out of order", deq_dst_r[lane]);
          seq_out_r[deq_dst_r[lane]] <= seq_out_r[deq_dst_r[lane]] + 1;
        end
      end
    end
  end

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_count_check
    a_count_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_accept_valid[0] && (i_accept_dst[0] == DST_W'(dst))) |-> (count_r[dst] != '0));
    a_count_not_negative_second :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_accept_valid[1] && (i_accept_dst[1] == DST_W'(dst))) |-> (count_r[dst] != '0));
    a_list_covers_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[dst] <= list_count_r[dst]);
  end

  a_dst_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (int'(i_dst) < NUM_DST));
  a_ready_has_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> (free_count_r != '0));
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r <= CNT_W'(DEPTH));
  a_deq_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_valid_r[0] |-> (list_count_r[deq_dst_r[0]] != '0));
  a_deq_second_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_valid_r[1] |-> (list_count_r[deq_dst_r[1]] != '0));
  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_accept_valid == '1) |-> (i_accept_dst[0] != i_accept_dst[1]));
  initial begin
    assert (LANES == 2)
    else $fatal(1, "pbl_xbar_voq: built for two output lanes");
  end
  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_total == DEPTH);
  a_free_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_wr_r) == ((int'(free_rd_r) + int'(free_count_r)) % DEPTH));

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_list_check
    a_list_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_count_r[dst] <= CNT_W'(DEPTH));
  end
`endif

endmodule
