// =============================================================================
// pbl_xbar_alloc.sv
// Pipelined separable allocator, slices to destination ports
// =============================================================================

module pbl_xbar_alloc
  import pbl_pkg::*;
#(
    parameter int NUM_IN     = 16,
    parameter int NUM_OUT    = 17,
    parameter int OUT_CREDIT = 8,
    parameter int LANES      = 2,
    parameter int OUT_W      = clog2_min1(NUM_OUT)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Virtual output queue state per slice
    input  logic [ NUM_IN-1:0][NUM_OUT-1:0]            i_pending,
    input  logic [ NUM_IN-1:0][NUM_OUT-1:0]            i_multi,
    // Accepted matches, one per slice
    output logic [ NUM_IN-1:0][  LANES-1:0]            o_accept_valid,
    output logic [ NUM_IN-1:0][  LANES-1:0][OUT_W-1:0] o_accept_out,
    // Destination buffer space returned
    input  logic [NUM_OUT-1:0]                         i_out_return
);

  localparam int CREDIT_W = $clog2(OUT_CREDIT + 1);
  localparam int NUM_BANK = 2;

  logic [ NUM_OUT-1:0][CREDIT_W-1:0]              credit_r;
  logic                                           phase_r;
  logic                                           grant_phase_r;
  logic [NUM_BANK-1:0][ NUM_OUT-1:0][ NUM_IN-1:0] grant_ptr_r;
  logic [NUM_BANK-1:0][  NUM_IN-1:0][NUM_OUT-1:0] accept_ptr_r;
  logic [ NUM_OUT-1:0][  NUM_IN-1:0]              request;
  logic [ NUM_OUT-1:0][  NUM_IN-1:0]              grant;
  logic [ NUM_OUT-1:0][  NUM_IN-1:0]              grant_r;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              offer;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              accept;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              accept_first;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              accept_second;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              offer_rev;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              below_ptr_rev;
  logic [  NUM_IN-1:0][ NUM_OUT-1:0]              pick_rev;
  logic [ NUM_OUT-1:0]                            out_accepted;
  logic [ NUM_OUT-1:0]                            out_granted_r;

  function automatic logic [NUM_IN-1:0] pick_in(input logic [NUM_IN-1:0] req,
                                                input logic [NUM_IN-1:0] ptr);
    logic [NUM_IN-1:0] masked;
    masked = req & ~(ptr - 1'b1);
    return (masked != '0) ? (masked & (~masked + 1'b1)) : (req & (~req + 1'b1));
  endfunction

  function automatic logic [NUM_OUT-1:0] pick_out(input logic [NUM_OUT-1:0] req,
                                                  input logic [NUM_OUT-1:0] ptr);
    logic [NUM_OUT-1:0] masked;
    masked = req & ~(ptr - 1'b1);
    return (masked != '0) ? (masked & (~masked + 1'b1)) : (req & (~req + 1'b1));
  endfunction

  // ---------------------------------------------------------------------------
  // Pointer banks
  // ---------------------------------------------------------------------------
  // Grant and accept pointers come in two banks used on alternate cycles. The
  // accept result for a bank is known before that bank grants again, so each
  // bank keeps the pointer update rule of a single-cycle allocator and its
  // pointers desynchronize.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= 1'b0;
      grant_phase_r <= 1'b0;
    end else begin
      phase_r       <= !phase_r;
      grant_phase_r <= phase_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------
  // A queue holding one flit does not request again while its grant waits in
  // the accept stage, because that grant will take the flit.
  always_comb begin
    for (int out = 0; out < NUM_OUT; out++) begin
      for (int in = 0; in < NUM_IN; in++) begin
        request[out][in] = (credit_r[out] != '0) &&
            (i_multi[in][out] || (i_pending[in][out] && !grant_r[out][in]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant stage: one slice per destination
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int out = 0; out < NUM_OUT; out++) begin
      grant[out] = pick_in(request[out], grant_ptr_r[phase_r][out]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Accept stage: up to two destinations per slice
  // ---------------------------------------------------------------------------
  // The first pick scans upward from the accept pointer, the second scans
  // downward from just below it, so the two differ whenever two grants exist.
  always_comb begin
    for (int in = 0; in < NUM_IN; in++) begin
      logic [NUM_OUT-1:0] ptr;
      logic [NUM_OUT-1:0] below;
      ptr   = accept_ptr_r[grant_phase_r][in];
      below = ptr[0] ? NUM_OUT'(1) << (NUM_OUT - 1) : (ptr >> 1);
      for (int out = 0; out < NUM_OUT; out++) begin
        offer[in][out]                   = grant_r[out][in];
        offer_rev[in][NUM_OUT-1-out]     = grant_r[out][in];
        below_ptr_rev[in][NUM_OUT-1-out] = below[out];
      end
      accept_first[in] = pick_out(offer[in], ptr);
      pick_rev[in]     = pick_out(offer_rev[in], below_ptr_rev[in]);
      for (int out = 0; out < NUM_OUT; out++) begin
        accept_second[in][out] = pick_rev[in][NUM_OUT-1-out] && !accept_first[in][out];
      end
      accept[in]            = accept_first[in] | accept_second[in];

      o_accept_valid[in][0] = (accept_first[in] != '0);
      o_accept_valid[in][1] = (accept_second[in] != '0);
      o_accept_out[in]      = '0;
      for (int out = 0; out < NUM_OUT; out++) begin
        if (accept_first[in][out]) o_accept_out[in][0] = OUT_W'(out);
        if (accept_second[in][out]) o_accept_out[in][1] = OUT_W'(out);
      end
    end
  end

  always_comb begin
    for (int out = 0; out < NUM_OUT; out++) begin
      out_accepted[out]  = 1'b0;
      out_granted_r[out] = (grant_r[out] != '0);
      for (int in = 0; in < NUM_IN; in++) begin
        out_accepted[out] = out_accepted[out] || accept[in][out];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer update: past the partner of an accepted match
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < NUM_BANK; bank++) begin
        for (int out = 0; out < NUM_OUT; out++) grant_ptr_r[bank][out] <= NUM_IN'(1);
        for (int in = 0; in < NUM_IN; in++) accept_ptr_r[bank][in] <= NUM_OUT'(1);
      end
    end else begin
      for (int out = 0; out < NUM_OUT; out++) begin
        if (out_accepted[out]) begin
          grant_ptr_r[grant_phase_r][out] <= grant_r[out][NUM_IN-1] ? NUM_IN'(1)
                                                                     : (grant_r[out] << 1);
        end
      end
      for (int in = 0; in < NUM_IN; in++) begin
        if (o_accept_valid[in][0]) begin
          accept_ptr_r[grant_phase_r][in] <= accept_first[in][NUM_OUT-1] ? NUM_OUT'(1)
                                                                         : (accept_first[in] << 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination credits: taken at grant, returned on refusal or on delivery
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int out = 0; out < NUM_OUT; out++) begin
        credit_r[out] <= CREDIT_W'(OUT_CREDIT);
      end
    end else begin
      for (int out = 0; out < NUM_OUT; out++) begin
        credit_r[out] <= credit_r[out] - CREDIT_W'(grant[out] != '0)
            + CREDIT_W'(out_granted_r[out] && !out_accepted[out]) + CREDIT_W'(i_out_return[out]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar out = 0; out < NUM_OUT; out++) begin : g_out_check
    a_one_grant_per_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[out]));
    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[out] != '0) |-> (credit_r[out] != '0));
    a_credit_not_excess :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[out] <= CREDIT_W'(OUT_CREDIT));
    a_grant_pointer_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
        grant_ptr_r[0][out]
    ) && $onehot(
        grant_ptr_r[1][out]
    ));
  end

  for (genvar in = 0; in < NUM_IN; in++) begin : g_in_check
    a_accepts_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        accept_first[in]
    ) && $onehot0(
        accept_second[in]
    ) && ((accept_first[in] & accept_second[in]) == '0));
    a_accept_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (accept[in] & ~offer[in]) == '0);
    a_accept_has_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_accept_valid[in][0] |-> i_pending[in][o_accept_out[in][0]]);
    a_accept_second_has_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_accept_valid[in][1] |-> i_pending[in][o_accept_out[in][1]]);
  end
  a_phase_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grant_phase_r != phase_r) || (grant_r == '0));

  for (genvar in = 0; in < NUM_IN; in++) begin : g_accept_ptr_check
    a_accept_pointer_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
        accept_ptr_r[0][in]
    ) && $onehot(
        accept_ptr_r[1][in]
    ));
  end

  for (genvar out = 0; out < NUM_OUT; out++) begin : g_grant_r_check
    a_grant_r_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r[out]));
    for (genvar in = 0; in < NUM_IN; in++) begin : g_in
      a_grant_has_flit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r[out][in] |-> i_pending[in][out]);
    end
  end
`endif

endmodule
