// =============================================================================
// pbl_xbar_alloc_formal.sv
// Formal harness for the response allocator
// =============================================================================

module pbl_xbar_alloc_formal
  import pbl_pkg::*;
#(
    parameter int NUM_IN     = 2,
    parameter int NUM_OUT    = 3,
    parameter int OUT_CREDIT = 3,
    parameter int QUEUE_MAX  = 3,
    parameter int WAIT_BOUND = 10,
    parameter bit DRAIN_ALL  = 1'b0,
    parameter int OUT_W      = clog2_min1(NUM_OUT)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [ NUM_IN-1:0]            i_push,
    input logic [ NUM_IN-1:0][OUT_W-1:0] i_push_out,
    input logic [NUM_OUT-1:0]            i_pop
);

  localparam int LANES = 2;
  localparam int Q_W = $clog2(QUEUE_MAX + 1);
  localparam int OCC_W = $clog2(OUT_CREDIT + 1);
  localparam int CREDIT_W = $clog2(OUT_CREDIT + 1);
  localparam int WAIT_W = $clog2(WAIT_BOUND + 1);
  localparam int SUM_W = CREDIT_W + 3;

  logic [ NUM_IN-1:0][NUM_OUT-1:0]             pending;
  logic [ NUM_IN-1:0][NUM_OUT-1:0]             multi;
  logic [ NUM_IN-1:0][  LANES-1:0]             accept_valid;
  logic [ NUM_IN-1:0][  LANES-1:0][ OUT_W-1:0] accept_out;
  logic [NUM_OUT-1:0]                          out_return;

  logic [ NUM_IN-1:0][NUM_OUT-1:0][   Q_W-1:0] queue_r;
  logic [ NUM_IN-1:0][NUM_OUT-1:0]             accepted;
  logic [NUM_OUT-1:0][ NUM_IN+1:0]             taken;
  logic [NUM_OUT-1:0]                          deq_r;
  logic [NUM_OUT-1:0]                          lane_r;
  logic [NUM_OUT-1:0][  OCC_W-1:0]             occupancy_r;
  logic [ NUM_IN-1:0][NUM_OUT-1:0][WAIT_W-1:0] wait_r;

  pbl_xbar_alloc #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_OUT),
      .OUT_CREDIT(OUT_CREDIT),
      .LANES     (LANES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pending     (pending),
      .i_multi       (multi),
      .o_accept_valid(accept_valid),
      .o_accept_out  (accept_out),
      .i_out_return  (out_return)
  );

  // ---------------------------------------------------------------------------
  // Slice queues, as counted by the response buffer
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int in = 0; in < NUM_IN; in++) begin
      for (int out = 0; out < NUM_OUT; out++) begin
        pending[in][out]  = (queue_r[in][out] != '0);
        multi[in][out]    = (queue_r[in][out] > Q_W'(1));
        accepted[in][out] = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (accept_valid[in][lane] && (accept_out[in][lane] == OUT_W'(out))) begin
            accepted[in][out] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int out = 0; out < NUM_OUT; out++) begin
      taken[out] = '0;
      for (int in = 0; in < NUM_IN; in++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          taken[out] = taken[out] +
              (NUM_IN + 2)'(accept_valid[in][lane] && (accept_out[in][lane] == OUT_W'(out)));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
    end else begin
      for (int in = 0; in < NUM_IN; in++) begin
        for (int out = 0; out < NUM_OUT; out++) begin
          queue_r[in][out] <= queue_r[in][out]
              + Q_W'(i_push[in] && (i_push_out[in] == OUT_W'(out)))
              - Q_W'(accepted[in][out]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination buffers: dequeue, output lane, then the buffer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r       <= '0;
      lane_r      <= '0;
      occupancy_r <= '0;
    end else begin
      for (int out = 0; out < NUM_OUT; out++) begin
        deq_r[out]       <= (taken[out] != '0);
        lane_r[out]      <= deq_r[out];
        occupancy_r[out] <= occupancy_r[out] + OCC_W'(lane_r[out]) - OCC_W'(out_return[out]);
      end
    end
  end

  assign out_return = i_pop & occupancy_nonzero();

  function automatic logic [NUM_OUT-1:0] occupancy_nonzero();
    for (int out = 0; out < NUM_OUT; out++) occupancy_nonzero[out] = (occupancy_r[out] != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycles each waiting queue has gone without an accept
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int in = 0; in < NUM_IN; in++) begin
        for (int out = 0; out < NUM_OUT; out++) begin
          if (!pending[in][out] || accepted[in][out]) begin
            wait_r[in][out] <= '0;
          end else if (wait_r[in][out] != '1) begin
            wait_r[in][out] <= wait_r[in][out] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `include "pbl_formal_reset.svh"

  always_comb begin
    if (check) begin
      for (int in = 0; in < NUM_IN; in++) begin
        assume (!i_push[in] || (int'(i_push_out[in]) < NUM_OUT));
        assume (!i_push[in] || (queue_r[in][i_push_out[in]] != Q_W'(QUEUE_MAX)));
      end
      // The wait bound needs destinations that always drain
      if (DRAIN_ALL) assume (i_pop == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar out = 0; out < NUM_OUT; out++) begin : g_out
    logic [SUM_W-1:0] held;

    assign held = SUM_W'(u_dut.credit_r[out]) + SUM_W'(u_dut.grant_r[out] != '0) +
        SUM_W'(deq_r[out]) + SUM_W'(lane_r[out]) + SUM_W'(occupancy_r[out]);

    always_comb begin
      if (check) begin
        a_one_per_out : assert (taken[out] <= (NUM_IN + 2)'(1));
        a_credit_limit : assert (int'(u_dut.credit_r[out]) <= OUT_CREDIT);
        a_credit_conserved : assert (held == SUM_W'(OUT_CREDIT));
        a_buffer_room : assert (int'(occupancy_r[out]) <= OUT_CREDIT);
      end
    end
  end

  // Invariants of the pointer banks and the accept stage. They hold from reset
  // and let the wait bound close by induction.
  function automatic logic onehot_in(input logic [NUM_IN-1:0] vector);
    return (vector != '0) && ((vector & (vector - 1'b1)) == '0);
  endfunction

  function automatic logic onehot_out(input logic [NUM_OUT-1:0] vector);
    return (vector != '0) && ((vector & (vector - 1'b1)) == '0);
  endfunction

  always_comb begin
    if (check) begin
      a_phase_alternate : assert ((u_dut.grant_phase_r != u_dut.phase_r) || (u_dut.grant_r == '0));
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar out = 0; out < NUM_OUT; out++) begin : g_out
      always_comb begin
        if (check) a_grant_ptr_onehot : assert (onehot_in(u_dut.grant_ptr_r[bank][out]));
      end
    end

    for (genvar in = 0; in < NUM_IN; in++) begin : g_in
      always_comb begin
        if (check) a_accept_ptr_onehot : assert (onehot_out(u_dut.accept_ptr_r[bank][in]));
      end
    end
  end

  for (genvar out = 0; out < NUM_OUT; out++) begin : g_grant
    always_comb begin
      if (check) begin
        a_grant_one : assert ((u_dut.grant_r[out] & (u_dut.grant_r[out] - 1'b1)) == '0);
        a_grant_pending : assert ((u_dut.grant_r[out] & ~column(out)) == '0);
      end
    end
  end

  function automatic logic [NUM_IN-1:0] column(input int out);
    for (int in = 0; in < NUM_IN; in++) column[in] = pending[in][out];
  endfunction

  for (genvar in = 0; in < NUM_IN; in++) begin : g_in
    always_comb begin
      if (check) begin
        a_lanes_distinct :
        assert (!(accept_valid[in] == '1) || (accept_out[in][0] != accept_out[in][1]));
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      always_comb begin
        if (check) begin
          a_accept_range :
          assert (!accept_valid[in][lane] || (int'(accept_out[in][lane]) < NUM_OUT));
          a_accept_pending : assert (!accept_valid[in][lane] || pending[in][accept_out[in][lane]]);
        end
      end
    end

    for (genvar out = 0; out < NUM_OUT; out++) begin : g_wait
      always_comb begin
        if (check && DRAIN_ALL) a_wait_bound : assert (int'(wait_r[in][out]) < WAIT_BOUND);
      end
    end
  end

endmodule
