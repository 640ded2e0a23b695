// =============================================================================
// pbl_xbar_out_formal.sv
// Formal harness for the crossbar slice output
// =============================================================================

module pbl_xbar_out_formal
  import pbl_pkg::*;
#(
    parameter int NUM_SRC   = 3,
    parameter int SEQ_W     = 2,
    parameter int SRC_IDX_W = clog2_min1(NUM_SRC)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    // Sources: start a flit for this slice, headers and payloads while idle
    input logic      [ NUM_SRC-1:0]               i_start,
    input xreq_hdr_t [ NUM_SRC-1:0]               i_start_hdr,
    input xreq_hdr_t [ NUM_SRC-1:0]               i_idle_hdr,
    input logic      [ NUM_SRC-1:0][SECTOR_W-1:0] i_idle_rdata,
    // Slice: partition queue pops and credit returns
    input logic      [NUM_PART-1:0]               i_pop,
    input logic      [NUM_PART-1:0]               i_return
);

  localparam int CREDIT_W = $clog2(PARTQ_DEPTH + 1);
  localparam int QUEUE_W = CREDIT_W + 1;
  localparam int WAIT_W = $clog2(NUM_SRC + 1);

  logic       [    NUM_SRC-1:0]               req;
  xreq_hdr_t  [    NUM_SRC-1:0]               req_hdr;
  logic       [    NUM_SRC-1:0][SECTOR_W-1:0] rdata;
  logic       [    NUM_SRC-1:0]               grant;
  logic       [   NUM_PART-1:0]               credit;
  logic       [SLICE_LANES-1:0]               out_valid;
  xreq_flit_t [SLICE_LANES-1:0]               out_flit;

  // ---------------------------------------------------------------------------
  // Source model
  // ---------------------------------------------------------------------------
  // Each source holds at most one flit for this slice, as a route stage does,
  // and keeps its request and header until the grant. The flit carries the
  // source index in src, its number in txn and both in the payload. The
  // payload is defined only in the cycle after the grant, as the input RAM
  // reads it then, and is free in every other cycle.
  logic       [    NUM_SRC-1:0]               pending_r;
  xreq_hdr_t  [    NUM_SRC-1:0]               head_r;
  xreq_hdr_t  [    NUM_SRC-1:0]               head_nxt;
  logic       [    NUM_SRC-1:0][   SEQ_W-1:0] seq_in_r;
  logic       [    NUM_SRC-1:0][   SEQ_W-1:0] seq_out_r;
  logic       [    NUM_SRC-1:0]               grant_r;
  xreq_hdr_t  [    NUM_SRC-1:0]               sent_hdr_r;
  logic       [    NUM_SRC-1:0]               take_next;

  function automatic logic [SECTOR_W-1:0] payload(input int src, input logic [SEQ_W-1:0] seq);
    return SECTOR_W'({SRC_IDX_W'(src), seq});
  endfunction

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      take_next[src] = !pending_r[src] || grant[src];
      req[src] = pending_r[src];
      req_hdr[src] = pending_r[src] ? head_r[src] : i_idle_hdr[src];
      rdata[src] = grant_r[src] ? payload(src, seq_out_r[src]) : i_idle_rdata[src];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      seq_in_r  <= '0;
      grant_r   <= '0;
    end else begin
      grant_r <= grant;
      for (int src = 0; src < NUM_SRC; src++) begin
        if (grant[src]) seq_in_r[src] <= seq_in_r[src] + 1'b1;
        if (take_next[src]) pending_r[src] <= i_start[src];
      end
    end
  end

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      head_nxt[src]     = i_start_hdr[src];
      head_nxt[src].src = SRC_W'(src);
      head_nxt[src].txn = XTXN_W'(grant[src] ? SEQ_W'(seq_in_r[src] + 1'b1) : seq_in_r[src]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int src = 0; src < NUM_SRC; src++) begin
      if (take_next[src]) head_r[src] <= head_nxt[src];
      if (grant[src]) sent_hdr_r[src] <= head_r[src];
    end
  end

  // ---------------------------------------------------------------------------
  // Slice model
  // ---------------------------------------------------------------------------
  // Every flit on a lane enters the queue of its partition at once. A pop
  // owes one credit, which returns in any later cycle.
  logic [NUM_PART-1:0][QUEUE_W-1:0] queue_r;
  logic [NUM_PART-1:0][QUEUE_W-1:0] owed_r;
  logic [NUM_PART-1:0][QUEUE_W-1:0] arrive;
  logic [NUM_PART-1:0][QUEUE_W-1:0] granted;
  logic [NUM_PART-1:0][QUEUE_W-1:0] avail;

  assign credit = i_return;

  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      arrive[part]  = '0;
      granted[part] = '0;
      for (int lane = 0; lane < SLICE_LANES; lane++) begin
        if (out_valid[lane] && (out_flit[lane].hdr.part == PART_W'(part))) begin
          arrive[part] = arrive[part] + 1'b1;
        end
      end
      for (int src = 0; src < NUM_SRC; src++) begin
        if (grant[src] && (req_hdr[src].part == PART_W'(part))) begin
          granted[part] = granted[part] + 1'b1;
        end
      end
      avail[part] = QUEUE_W'(PARTQ_DEPTH) - queue_r[part] - owed_r[part] - arrive[part];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      owed_r  <= '0;
    end else begin
      for (int part = 0; part < NUM_PART; part++) begin
        queue_r[part] <= queue_r[part] + arrive[part] - QUEUE_W'(i_pop[part]);
        owed_r[part]  <= owed_r[part] + QUEUE_W'(i_pop[part]) - QUEUE_W'(i_return[part]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Departures
  // ---------------------------------------------------------------------------
  logic [SLICE_LANES-1:0][SRC_IDX_W-1:0] lane_src;
  logic [SLICE_LANES-1:0]                lane_known;
  logic [    NUM_SRC-1:0][          1:0] lanes_of;

  always_comb begin
    lanes_of = '0;
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      lane_src[lane]   = SRC_IDX_W'(out_flit[lane].hdr.src);
      lane_known[lane] = (int'(out_flit[lane].hdr.src) < NUM_SRC);
      if (out_valid[lane] && lane_known[lane]) begin
        lanes_of[lane_src[lane]] = lanes_of[lane_src[lane]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_out_r <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        seq_out_r[src] <= seq_out_r[src] + SEQ_W'(lanes_of[src]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source stall counters
  // ---------------------------------------------------------------------------
  // Cycles a source has waited without a grant while its partition held a
  // credit. The count restarts whenever the credit is gone.
  logic [NUM_SRC-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (!req[src] || grant[src] || (u_dut.credit_r[req_hdr[src].part] == '0)) begin
          wait_r[src] <= '0;
        end else if (wait_r[src] != '1) begin
          wait_r[src] <= wait_r[src] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pbl_xbar_out #(
      .NUM_SRC(NUM_SRC)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_req_hdr(req_hdr),
      .i_rdata  (rdata),
      .o_grant  (grant),
      .i_credit (credit),
      .o_valid  (out_valid),
      .o_flit   (out_flit)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_comb begin
    if (check) begin
      for (int part = 0; part < NUM_PART; part++) begin
        assume (!i_pop[part] || (queue_r[part] != '0));
        assume (!i_return[part] || (owed_r[part] != '0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      // a grant goes only to a requester, at most one flit per source and lane
      a_grant_requested : assert ((grant & ~req) == '0);
      a_grant_count : assert ($countones(grant) <= SLICE_LANES);
      a_lane_order : assert (!out_valid[1] || out_valid[0]);
      a_lanes_distinct :
      assert (!(out_valid[0] && out_valid[1]) || (out_flit[0].hdr.src != out_flit[1].hdr.src));
    end
  end

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_lane
    always_comb begin
      if (check) begin
        // each flit leaves once, in order, with its own header and payload
        a_lane_source : assert (!out_valid[lane] || lane_known[lane]);
        a_lane_granted : assert (!out_valid[lane] || grant_r[lane_src[lane]]);
        a_lane_order_seq :
        assert (!out_valid[lane] ||
                (out_flit[lane].hdr.txn[SEQ_W-1:0] == seq_out_r[lane_src[lane]]));
        a_lane_header :
        assert (!out_valid[lane] || (out_flit[lane].hdr == sent_hdr_r[lane_src[lane]]));
        a_lane_payload :
        assert (!out_valid[lane] || (out_flit[lane].data == payload(
            lane_src[lane], seq_out_r[lane_src[lane]]
        )));
      end
    end
  end

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
    always_comb begin
      if (check) begin
        // every granted flit is on a lane in the next cycle, none lost or repeated
        a_delivered : assert (lanes_of[src] == 2'(grant_r[src]));
        a_in_flight : assert (SEQ_W'(seq_in_r[src] - seq_out_r[src]) == SEQ_W'(grant_r[src]));
        // a source with a credit for its partition waits fewer than NUM_SRC cycles
        a_progress : assert (int'(wait_r[src]) < NUM_SRC);
      end
    end
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part
    always_comb begin
      if (check) begin
        // no grant without a credit, no queue or counter overflow
        a_credit_held : assert (granted[part] <= avail[part]);
        a_queue_bound : assert (queue_r[part] <= QUEUE_W'(PARTQ_DEPTH));
        a_credit_bound : assert (u_dut.credit_r[part] <= CREDIT_W'(PARTQ_DEPTH));
        a_credit_sum :
        assert ((int'(u_dut.credit_r[part]) + int'(queue_r[part]) + int'(owed_r[part]) +
                 int'(arrive[part])) == PARTQ_DEPTH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Structure invariants
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      a_prio_first : assert ($countones(u_dut.u_arb_first.prio_r) == 1);
      a_prio_second : assert ($countones(u_dut.u_arb_second.prio_r) == 1);
    end
  end

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_lane_reg
    always_comb begin
      if (check) begin
        a_lane_src_reg : assert (!out_valid[lane] || (u_dut.lane_src_r[lane] == lane_src[lane]));
      end
    end
  end

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_head
    always_comb begin
      if (check) begin
        a_head_src : assert (!pending_r[src] || (head_r[src].src == SRC_W'(src)));
        a_head_seq : assert (!pending_r[src] || (head_r[src].txn == XTXN_W'(seq_in_r[src])));
        a_sent_src : assert (!grant_r[src] || (sent_hdr_r[src].src == SRC_W'(src)));
        a_sent_seq : assert (!grant_r[src] || (sent_hdr_r[src].txn[SEQ_W-1:0] == seq_out_r[src]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_two_lanes : cover (out_valid == 2'b11);
      c_same_pick : cover (u_dut.valid_second_raw && !u_dut.valid_second);
      c_same_part : cover (out_valid == 2'b11 && (out_flit[0].hdr.part == out_flit[1].hdr.part));
      c_last_credit :
      cover ((req == '1) && (u_dut.credit_r[0] == CREDIT_W'(1)) &&
                             (req_hdr[0].part == '0) && (req_hdr[1].part == '0));
      c_no_credit : cover ((req != '0) && (grant == '0));
      c_queue_full : cover (queue_r[0] == QUEUE_W'(PARTQ_DEPTH));
      c_wait_most : cover (int'(wait_r[0]) == NUM_SRC - 1);
    end
  end

endmodule
