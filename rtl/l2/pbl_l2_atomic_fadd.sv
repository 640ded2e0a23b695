// =============================================================================
// pbl_l2_atomic_fadd.sv
// Three-stage IEEE 754 binary adder, nearest even
// =============================================================================

module pbl_l2_atomic_fadd #(
    parameter int EXP_W = 8,
    parameter int MAN_W = 23,
    parameter int FP_W  = 1 + EXP_W + MAN_W
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    input  logic [FP_W-1:0] i_a,
    input  logic [FP_W-1:0] i_b,
    output logic            o_valid,
    output logic [FP_W-1:0] o_sum
);

  localparam int PREC = MAN_W + 1;
  localparam int EXT_W = PREC + 3;
  localparam int SUM_W = EXT_W + 1;
  localparam int LZC_W = $clog2(EXT_W + 1);
  localparam int CMP_W = ((EXP_W > LZC_W) ? EXP_W : LZC_W) + 1;
  localparam int SHIFT_W = $clog2(EXT_W + 1);

  localparam logic [FP_W-1:0] QNAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W - 1) {1'b0}}};
  localparam logic [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};

  // ===========================================================================
  // Stage 1: classify, swap and align
  // ===========================================================================
  logic               a_sign;
  logic               b_sign;
  logic [  EXP_W-1:0] a_exp;
  logic [  EXP_W-1:0] b_exp;
  logic [  MAN_W-1:0] a_man;
  logic [  MAN_W-1:0] b_man;
  logic               a_nan;
  logic               b_nan;
  logic               a_inf;
  logic               b_inf;
  logic [  EXP_W-1:0] a_exp_eff;
  logic [  EXP_W-1:0] b_exp_eff;
  logic [    EXP_W:0] diff_ab;
  logic [  EXP_W-1:0] diff_ba;
  logic               swap;
  logic [   FP_W-1:0] larger;
  logic [   FP_W-2:0] smaller;
  logic [  EXP_W-1:0] big_exp;
  logic [SHIFT_W-1:0] shift_ab;
  logic [SHIFT_W-1:0] shift_ba;
  logic [SHIFT_W-1:0] shift_amt;
  logic [   PREC-1:0] small_sig;
  logic [  EXT_W-1:0] small_ext;
  logic [  EXT_W-1:0] small_shifted;
  logic [  EXT_W-1:0] below_shift;
  logic               sticky;
  logic [  EXT_W-1:0] small_aligned;

  assign a_sign = i_a[FP_W-1];
  assign b_sign = i_b[FP_W-1];
  assign a_exp = i_a[FP_W-2-:EXP_W];
  assign b_exp = i_b[FP_W-2-:EXP_W];
  assign a_man = i_a[MAN_W-1:0];
  assign b_man = i_b[MAN_W-1:0];
  assign a_nan = (a_exp == EXP_MAX) && (a_man != '0);
  assign b_nan = (b_exp == EXP_MAX) && (b_man != '0);
  assign a_inf = (a_exp == EXP_MAX) && (a_man == '0);
  assign b_inf = (b_exp == EXP_MAX) && (b_man == '0);

  // Operands are ordered by exponent alone, which keeps the wide magnitude
  // compare off this stage. Equal exponents are sorted out after the subtract.
  assign a_exp_eff = (a_exp == '0) ? EXP_W'(1) : a_exp;
  assign b_exp_eff = (b_exp == '0) ? EXP_W'(1) : b_exp;
  assign diff_ab = {1'b0, a_exp_eff} - {1'b0, b_exp_eff};
  assign diff_ba = b_exp_eff - a_exp_eff;
  assign swap = diff_ab[EXP_W];
  assign larger = swap ? i_b : i_a;
  assign smaller = swap ? i_a[FP_W-2:0] : i_b[FP_W-2:0];
  assign big_exp = swap ? b_exp_eff : a_exp_eff;
  assign small_sig = {smaller[FP_W-2-:EXP_W] != '0, smaller[MAN_W-1:0]};

  // Both shift amounts are clamped before the swap picks one
  assign shift_ab = (diff_ab[EXP_W-1:0] > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W)
                                                        : SHIFT_W'(diff_ab[EXP_W-1:0]);
  assign shift_ba = (diff_ba > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(diff_ba);
  assign shift_amt = swap ? shift_ba : shift_ab;

  // Bits shifted out of the smaller operand collapse into the sticky bit,
  // which is taken from a mask of the shift instead of after the shifter
  assign small_ext = {small_sig, 3'b000};
  assign small_shifted = small_ext >> shift_amt;

  always_comb begin
    for (int pos = 0; pos < EXT_W; pos++) below_shift[pos] = SHIFT_W'(pos) < shift_amt;
  end

  assign sticky = |(small_ext & below_shift);
  assign small_aligned = {small_shifted[EXT_W-1:1], small_shifted[0] | sticky};

  // A marker bit at the position that exponent 1 would reach stops the
  // leading-zero count there, so the count is already the clamped shift.
  logic [EXT_W-1:0] stop_marker;

  always_comb begin
    stop_marker = '0;
    for (int pos = 0; pos < EXT_W; pos++) begin
      if (big_exp == EXP_W'(EXT_W - pos)) stop_marker[pos] = 1'b1;
    end
  end

  logic             s1_nan_r;
  logic             s1_inf_r;
  logic             s1_inf_sign_r;
  logic             s1_sign_r;
  logic             s1_small_sign_r;
  logic             s1_sub_r;
  logic [EXP_W-1:0] s1_exp_r;
  logic [EXT_W-1:0] s1_big_r;
  logic [EXT_W-1:0] s1_small_r;
  logic [EXT_W-1:0] s1_marker_r;

  always_ff @(posedge i_clk) begin
    s1_nan_r        <= a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
    s1_inf_r        <= a_inf || b_inf;
    s1_inf_sign_r   <= a_inf ? a_sign : b_sign;
    s1_sign_r       <= larger[FP_W-1];
    s1_small_sign_r <= swap ? a_sign : b_sign;
    s1_sub_r        <= a_sign ^ b_sign;
    s1_exp_r        <= big_exp;
    s1_big_r        <= {larger[FP_W-2-:EXP_W] != '0, larger[MAN_W-1:0], 3'b000};
    s1_small_r      <= small_aligned;
    s1_marker_r     <= stop_marker;
  end

  // ===========================================================================
  // Stage 2: add and count leading zeros
  // ===========================================================================
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] sum_add;
  logic [SUM_W-1:0] diff_big;
  logic [SUM_W-1:0] diff_small;
  logic             flip;
  logic [LZC_W-1:0] lead_zeros;

  // A negative difference can only come from equal exponents, where nothing
  // was shifted out, so the reversed difference is exact.
  assign sum_add    = {1'b0, s1_big_r} + {1'b0, s1_small_r};
  assign diff_big   = {1'b0, s1_big_r} - {1'b0, s1_small_r};
  assign diff_small = {1'b0, s1_small_r} - {1'b0, s1_big_r};
  assign flip       = s1_sub_r && diff_big[SUM_W-1];
  assign sum        = !s1_sub_r ? sum_add : (flip ? diff_small : diff_big);

  always_comb begin
    lead_zeros = LZC_W'(EXT_W);
    for (int bit_idx = 0; bit_idx < EXT_W; bit_idx++) begin
      if (sum[bit_idx] || s1_marker_r[bit_idx]) lead_zeros = LZC_W'(EXT_W - 1 - bit_idx);
    end
  end

  logic             s2_nan_r;
  logic             s2_inf_r;
  logic             s2_inf_sign_r;
  logic             s2_sign_r;
  logic             s2_zero_r;
  logic [EXP_W-1:0] s2_exp_r;
  logic [SUM_W-1:0] s2_sum_r;
  logic [LZC_W-1:0] s2_lz_r;

  always_ff @(posedge i_clk) begin
    s2_nan_r      <= s1_nan_r;
    s2_inf_r      <= s1_inf_r;
    s2_inf_sign_r <= s1_inf_sign_r;
    s2_sign_r     <= flip ? s1_small_sign_r : s1_sign_r;
    s2_zero_r     <= (sum == '0) && s1_sub_r;
    s2_exp_r      <= s1_exp_r;
    s2_sum_r      <= sum;
    s2_lz_r       <= lead_zeros;
  end

  // ===========================================================================
  // Stage 3: normalize, round and pack
  // ===========================================================================
  logic [EXT_W-1:0] norm;
  logic [CMP_W-1:0] norm_exp;
  logic [CMP_W-1:0] norm_exp_inc;
  logic [ PREC-1:0] mant;
  logic             round_up;
  logic [   PREC:0] mant_rounded;
  logic [ PREC-1:0] mant_final;
  logic [EXP_W-1:0] exp_final;
  logic             overflow;
  logic             overflow_inc;
  logic             overflow_same;
  logic [ FP_W-1:0] packed_sum;

  // A result below the normal range stops shifting at exponent 1 and becomes
  // denormal, which the missing hidden bit encodes as exponent 0.
  always_comb begin
    if (s2_sum_r[EXT_W]) begin
      norm     = {s2_sum_r[EXT_W:2], s2_sum_r[1] | s2_sum_r[0]};
      norm_exp = CMP_W'(s2_exp_r) + 1'b1;
    end else begin
      norm     = s2_sum_r[EXT_W-1:0] << s2_lz_r;
      norm_exp = CMP_W'(s2_exp_r) - CMP_W'(s2_lz_r);
    end
  end

  assign mant          = norm[EXT_W-1:3];
  assign round_up      = norm[2] && (norm[1] || norm[0] || mant[0]);
  assign mant_rounded  = {1'b0, mant} + (PREC + 1)'(round_up);
  assign mant_final    = mant_rounded[PREC] ? mant_rounded[PREC:1] : mant_rounded[PREC-1:0];
  assign norm_exp_inc  = norm_exp + 1'b1;
  assign overflow_same = norm_exp >= CMP_W'(EXP_MAX);
  assign overflow_inc  = norm_exp_inc >= CMP_W'(EXP_MAX);
  assign exp_final     = mant_rounded[PREC] ? norm_exp_inc[EXP_W-1:0] : norm_exp[EXP_W-1:0];
  assign overflow      = mant_rounded[PREC] ? overflow_inc : overflow_same;

  always_comb begin
    if (s2_nan_r) begin
      packed_sum = QNAN;
    end else if (s2_inf_r || overflow) begin
      packed_sum = {(s2_inf_r ? s2_inf_sign_r : s2_sign_r), EXP_MAX, {MAN_W{1'b0}}};
    end else if (s2_zero_r) begin
      packed_sum = '0;
    end else begin
      packed_sum = {
        s2_sign_r, (mant_final[PREC-1] ? exp_final : {EXP_W{1'b0}}), mant_final[MAN_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    o_sum <= packed_sum;
  end

  // ---------------------------------------------------------------------------
  // Valid pipe
  // ---------------------------------------------------------------------------
  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every NaN leaving the adder is the canonical quiet NaN
  a_canonical_nan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && (o_sum[FP_W-2-:EXP_W] == EXP_MAX) && (o_sum[MAN_W-1:0] != '0)) |-> (o_sum == QNAN));
`endif

endmodule
