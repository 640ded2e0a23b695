// =============================================================================
// pbl_xbar_voq_formal.sv
// Formal harness for the slice response buffer
// =============================================================================

module pbl_xbar_voq_formal
  import pbl_pkg::*;
#(
    parameter int NUM_DST = 3,
    parameter int DEPTH   = 4,
    parameter int SEQ_W   = 3,
    parameter int DST_W   = clog2_min1(NUM_DST)
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_valid,
    input xrsp_flit_t                        i_flit,
    input logic       [DST_W-1:0]            i_dst,
    input logic       [      1:0]            i_accept_valid,
    input logic       [      1:0][DST_W-1:0] i_accept_dst
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int LANES = 2;

  logic                                ready;
  logic       [NUM_DST-1:0]            pending;
  logic       [NUM_DST-1:0]            multi;
  logic       [  LANES-1:0]            out_valid;
  logic       [  LANES-1:0][DST_W-1:0] out_dst;
  xrsp_flit_t [  LANES-1:0]            out_flit;

  logic                                push;
  logic       [NUM_DST-1:0][SEQ_W-1:0] seq_in_r;
  logic       [NUM_DST-1:0][SEQ_W-1:0] seq_out_r;
  logic       [NUM_DST-1:0][CNT_W-1:0] waiting_r;
  logic       [  CNT_W-1:0]            held_r;
  logic       [  CNT_W-1:0]            leave;
  logic                                reset_last_r;

  pbl_xbar_voq #(
      .NUM_DST(NUM_DST),
      .DEPTH  (DEPTH),
      .LANES  (LANES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_flit        (i_flit),
      .i_dst         (i_dst),
      .o_ready       (ready),
      .o_pending     (pending),
      .o_multi       (multi),
      .i_accept_valid(i_accept_valid),
      .i_accept_dst  (i_accept_dst),
      .o_out_valid   (out_valid),
      .o_out_dst     (out_dst),
      .o_out_flit    (out_flit)
  );

  // ---------------------------------------------------------------------------
  // Reference counts and sequence numbers per destination
  // ---------------------------------------------------------------------------
  // waiting_r counts flits not yet accepted, held_r flits not yet out. A flit
  // on the output lanes has already given its entry back.
  assign push  = i_valid && ready;
  assign leave = CNT_W'(out_valid[0]) + CNT_W'(out_valid[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r  <= '0;
      seq_out_r <= '0;
      waiting_r <= '0;
      held_r    <= '0;
    end else begin
      for (int dst = 0; dst < NUM_DST; dst++) begin
        if (push && (i_dst == DST_W'(dst))) seq_in_r[dst] <= seq_in_r[dst] + 1'b1;
        waiting_r[dst] <= waiting_r[dst] + CNT_W'(push && (i_dst == DST_W'(dst)))
            - CNT_W'(i_accept_valid[0] && (i_accept_dst[0] == DST_W'(dst)))
            - CNT_W'(i_accept_valid[1] && (i_accept_dst[1] == DST_W'(dst)));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_valid[lane]) seq_out_r[out_dst[lane]] <= seq_out_r[out_dst[lane]] + 1'b1;
      end
      held_r <= held_r + CNT_W'(push) - leave;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: the allocator contract
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_ff @(posedge i_clk) begin
    reset_last_r <= !i_rst_n;
  end

  always_comb begin
    if (check) begin
      assume (!i_valid || (int'(i_dst) < NUM_DST));
      assume (i_flit.hdr.txn[SEQ_W-1:0] == seq_in_r[i_dst]);
      assume (i_flit.data[DST_W+SEQ_W-1:0] == {i_dst, seq_in_r[i_dst]});
      for (int lane = 0; lane < LANES; lane++) begin
        assume (!i_accept_valid[lane] || (int'(i_accept_dst[lane]) < NUM_DST));
        assume (!i_accept_valid[lane] || pending[i_accept_dst[lane]]);
      end
      assume (!(i_accept_valid == '1) || (i_accept_dst[0] != i_accept_dst[1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      if (check) begin
        a_order :
        assert (!out_valid[lane] ||
            (out_flit[lane].hdr.txn[SEQ_W-1:0] == seq_out_r[out_dst[lane]]));
        a_payload :
        assert (!out_valid[lane] ||
            (out_flit[lane].data[DST_W+SEQ_W-1:0] == {out_dst[lane], seq_out_r[out_dst[lane]]}));
      end
    end
  end

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_dst
    always_comb begin
      if (check) begin
        a_pending : assert (pending[dst] == (waiting_r[dst] != '0));
        a_multi : assert (multi[dst] == (waiting_r[dst] > CNT_W'(1)));
      end
    end
  end

  always_comb begin
    if (check) begin
      a_lanes_distinct : assert (!(out_valid == '1) || (out_dst[0] != out_dst[1]));
      // Ready is registered, so it is also low in the first cycle after reset
      a_no_leak : assert (ready == (((held_r - leave) != CNT_W'(DEPTH)) && !reset_last_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Structure invariants
  // ---------------------------------------------------------------------------
  // Every entry index is either in the free ring or at one position of one
  // list, and each list position holds the next sequence number of its
  // destination. These hold from reset and let the proof close by induction.
  localparam int IDX_W = clog2_min1(DEPTH);

  logic [NUM_DST-1:0][DEPTH-1:0][IDX_W-1:0] position;
  logic [NUM_DST-1:0][CNT_W-1:0]            lane_deq;
  logic [NUM_DST-1:0][CNT_W-1:0]            lane_out;
  logic [  DEPTH-1:0][CNT_W-1:0]            owners;
  logic [  DEPTH-1:0]                       entry_good;
  logic [NUM_DST-1:0]                       tail_good;
  logic [NUM_DST-1:0]                       seq_good;
  logic [  CNT_W+1:0]                       entry_total;

  always_comb begin
    entry_total = (CNT_W + 2)'(u_dut.free_count_r);
    for (int dst = 0; dst < NUM_DST; dst++) begin
      entry_total   = entry_total + (CNT_W + 2)'(u_dut.list_count_r[dst]);
      lane_deq[dst] = '0;
      lane_out[dst] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_deq[dst] = lane_deq[dst] +
            CNT_W'(u_dut.deq_valid_r[lane] && (u_dut.deq_dst_r[lane] == DST_W'(dst)));
        lane_out[dst] = lane_out[dst] + CNT_W'(out_valid[lane] && (out_dst[lane] == DST_W'(dst)));
      end
      position[dst][0] = u_dut.head_r[dst];
      for (int pos = 1; pos < DEPTH; pos++) begin
        position[dst][pos] = u_dut.next_r[position[dst][pos-1]];
      end
      tail_good[dst] = (u_dut.list_count_r[dst] == '0) ||
          (u_dut.tail_r[dst] == position[dst][u_dut.list_count_r[dst]-1'b1]);
      seq_good[dst] = (seq_in_r[dst] == SEQ_W'(seq_out_r[dst] + lane_out[dst] +
          u_dut.list_count_r[dst]));
    end

    for (int idx = 0; idx < DEPTH; idx++) begin
      owners[idx]     = '0;
      entry_good[idx] = 1'b1;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if ((CNT_W'(slot) < u_dut.free_count_r) &&
            (u_dut.free_r[(int'(u_dut.free_rd_r) + slot) % DEPTH] == IDX_W'(idx))) begin
          owners[idx] = owners[idx] + 1'b1;
        end
      end
      for (int dst = 0; dst < NUM_DST; dst++) begin
        for (int pos = 0; pos < DEPTH; pos++) begin
          if ((CNT_W'(pos) < u_dut.list_count_r[dst]) && (position[dst][pos] == IDX_W'(idx))) begin
            owners[idx] = owners[idx] + 1'b1;
            if (u_dut.hdr_mem_r[idx].txn[SEQ_W-1:0] !=
                SEQ_W'(seq_out_r[dst] + lane_out[dst] + pos)) begin
              entry_good[idx] = 1'b0;
            end
            if (u_dut.g_lane[0].u_payload.g_model.mem_r[idx][DST_W+SEQ_W-1:0] !=
                {DST_W'(dst), SEQ_W'(seq_out_r[dst] + lane_out[dst] + pos)}) begin
              entry_good[idx] = 1'b0;
            end
            if (u_dut.g_lane[1].u_payload.g_model.mem_r[idx][DST_W+SEQ_W-1:0] !=
                {DST_W'(dst), SEQ_W'(seq_out_r[dst] + lane_out[dst] + pos)}) begin
              entry_good[idx] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (check) begin
      a_ring :
      assert (u_dut.free_wr_r ==
          IDX_W'((int'(u_dut.free_rd_r) + int'(u_dut.free_count_r)) % DEPTH));
      a_out_entries : assert ((held_r - leave) == CNT_W'(DEPTH - int'(u_dut.free_count_r)));
      a_entry_total : assert (entry_total == (CNT_W + 2)'(DEPTH));
      a_deq_distinct :
      assert (!(u_dut.deq_valid_r == '1) || (u_dut.deq_dst_r[0] != u_dut.deq_dst_r[1]));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_stage
    always_comb begin
      if (check) begin
        a_deq_range : assert (!u_dut.deq_valid_r[lane] || (int'(u_dut.deq_dst_r[lane]) < NUM_DST));
        a_out_range : assert (!out_valid[lane] || (int'(out_dst[lane]) < NUM_DST));
      end
    end
  end

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_list
    always_comb begin
      if (check) begin
        a_count_match : assert (u_dut.count_r[dst] == waiting_r[dst]);
        a_list_count : assert (u_dut.list_count_r[dst] == (waiting_r[dst] + lane_deq[dst]));
        a_list_range :
        assert ((waiting_r[dst] <= u_dut.list_count_r[dst]) &&
                               (u_dut.list_count_r[dst] <= CNT_W'(DEPTH)));
        a_tail : assert (tail_good[dst]);
        a_seq : assert (seq_good[dst]);
      end
    end
  end

  for (genvar idx = 0; idx < DEPTH; idx++) begin : g_entry
    always_comb begin
      if (check) begin
        a_one_owner : assert (owners[idx] == CNT_W'(1));
        a_entry_data : assert (entry_good[idx]);
      end
    end
  end

endmodule
