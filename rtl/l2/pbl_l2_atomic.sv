// =============================================================================
// pbl_l2_atomic.sv
// Bank atomic ALU, integer and floating-point add
// =============================================================================

module pbl_l2_atomic
  import pbl_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  amo_op_e                i_op,
    input  logic                   i_amo_64,
    input  logic                   i_upper,
    input  logic    [  WORD_W-1:0] i_old,
    input  logic    [WORD_W/2-1:0] i_fp_old,
    input  logic    [  WORD_W-1:0] i_operand,
    input  logic    [  WORD_W-1:0] i_compare,
    output logic    [  WORD_W-1:0] o_fwd,
    output logic                   o_valid,
    output logic    [  WORD_W-1:0] o_result
);

  localparam int HALF_W = WORD_W / 2;
  localparam int FP16_W = 16;

  // ===========================================================================
  // Stage 1: operand select and partial results
  // ===========================================================================
  logic [HALF_W-1:0] old_half;
  logic [WORD_W-1:0] lhs;
  logic [WORD_W-1:0] rhs;
  logic [WORD_W-1:0] cmp;
  logic              is_fp;

  assign old_half = i_upper ? i_old[WORD_W-1:HALF_W] : i_old[HALF_W-1:0];
  assign lhs      = i_amo_64 ? i_old : {{HALF_W{1'b0}}, old_half};
  assign rhs      = i_amo_64 ? i_operand : {{HALF_W{1'b0}}, i_operand[HALF_W-1:0]};
  assign cmp      = i_amo_64 ? i_compare : {{HALF_W{1'b0}}, i_compare[HALF_W-1:0]};
  assign is_fp    = (i_op == AMO_FADD32) || (i_op == AMO_FADD16X2);

  amo_op_e              s1_op_r;
  logic                 s1_amo_64_r;
  logic                 s1_upper_r;
  logic                 s1_fp_r;
  logic    [WORD_W-1:0] s1_old_r;
  logic    [WORD_W-1:0] s1_rhs_r;
  logic    [  HALF_W:0] s1_sum_lo_r;
  logic    [HALF_W-1:0] s1_sum_hi0_r;
  logic    [HALF_W-1:0] s1_sum_hi1_r;
  logic                 s1_lt_lo_u_r;
  logic                 s1_lt_lo_s_r;
  logic                 s1_lt_hi_u_r;
  logic                 s1_lt_hi_s_r;
  logic                 s1_eq_hi_r;
  logic                 s1_cmp_eq_r;
  logic    [WORD_W-1:0] s1_logic_r;
  logic    [WORD_W-1:0] s1_lhs_r;

  always_ff @(posedge i_clk) begin
    s1_op_r      <= i_op;
    s1_amo_64_r  <= i_amo_64;
    s1_upper_r   <= i_upper;
    s1_fp_r      <= is_fp;
    s1_old_r     <= i_old;
    s1_rhs_r     <= rhs;
    s1_lhs_r     <= lhs;
    s1_sum_lo_r  <= {1'b0, lhs[HALF_W-1:0]} + {1'b0, rhs[HALF_W-1:0]};
    s1_sum_hi0_r <= lhs[WORD_W-1:HALF_W] + rhs[WORD_W-1:HALF_W];
    s1_sum_hi1_r <= lhs[WORD_W-1:HALF_W] + rhs[WORD_W-1:HALF_W] + 1'b1;
    s1_lt_lo_u_r <= lhs[HALF_W-1:0] < rhs[HALF_W-1:0];
    s1_lt_lo_s_r <= $signed(lhs[HALF_W-1:0]) < $signed(rhs[HALF_W-1:0]);
    s1_lt_hi_u_r <= lhs[WORD_W-1:HALF_W] < rhs[WORD_W-1:HALF_W];
    s1_lt_hi_s_r <= $signed(lhs[WORD_W-1:HALF_W]) < $signed(rhs[WORD_W-1:HALF_W]);
    s1_eq_hi_r   <= lhs[WORD_W-1:HALF_W] == rhs[WORD_W-1:HALF_W];
    s1_cmp_eq_r  <= lhs == cmp;
    case (i_op)
      AMO_AND: s1_logic_r <= lhs & rhs;
      AMO_OR:  s1_logic_r <= lhs | rhs;
      AMO_XOR: s1_logic_r <= lhs ^ rhs;
      default: s1_logic_r <= rhs;
    endcase
  end

  // ===========================================================================
  // Stage 2: integer result
  // ===========================================================================
  logic [WORD_W-1:0] sum;
  logic              lt_u;
  logic              lt_s;
  logic [WORD_W-1:0] int_value;
  logic [WORD_W-1:0] int_word;

  assign sum  = {s1_sum_lo_r[HALF_W] ? s1_sum_hi1_r : s1_sum_hi0_r, s1_sum_lo_r[HALF_W-1:0]};
  assign lt_u = s1_amo_64_r ? (s1_lt_hi_u_r || (s1_eq_hi_r && s1_lt_lo_u_r)) : s1_lt_lo_u_r;
  assign lt_s = s1_amo_64_r ? (s1_lt_hi_s_r || (s1_eq_hi_r && s1_lt_lo_u_r)) : s1_lt_lo_s_r;

  always_comb begin
    case (s1_op_r)
      AMO_ADD:  int_value = sum;
      AMO_SMIN: int_value = lt_s ? s1_lhs_r : s1_rhs_r;
      AMO_SMAX: int_value = lt_s ? s1_rhs_r : s1_lhs_r;
      AMO_UMIN: int_value = lt_u ? s1_lhs_r : s1_rhs_r;
      AMO_UMAX: int_value = lt_u ? s1_rhs_r : s1_lhs_r;
      AMO_CAS:  int_value = s1_cmp_eq_r ? s1_rhs_r : s1_lhs_r;
      default:  int_value = s1_logic_r;
    endcase
  end

  // Narrow results replace only their half of the stored word
  always_comb begin
    if (s1_amo_64_r) begin
      int_word = int_value;
    end else if (s1_upper_r) begin
      int_word = {int_value[HALF_W-1:0], s1_old_r[HALF_W-1:0]};
    end else begin
      int_word = {s1_old_r[WORD_W-1:HALF_W], int_value[HALF_W-1:0]};
    end
  end

  logic [WORD_W-1:0] s2_int_r;
  logic [WORD_W-1:0] s2_old_r;
  logic              s2_fp_r;
  logic              s2_fp16_r;
  logic              s2_upper_r;

  always_ff @(posedge i_clk) begin
    s2_int_r   <= int_word;
    s2_old_r   <= s1_old_r;
    s2_fp_r    <= s1_fp_r;
    s2_fp16_r  <= s1_op_r == AMO_FADD16X2;
    s2_upper_r <= s1_upper_r;
  end

  assign o_fwd = s2_int_r;

  // ===========================================================================
  // Floating-point adders, three stages from the operands
  // ===========================================================================
  // The adders take the old value from i_fp_old, which the bank selects from
  // flops, because a floating-point atomic never takes a forwarded result.
  logic [HALF_W-1:0] fp32_sum;
  logic [FP16_W-1:0] fp16_sum_lo;
  logic [FP16_W-1:0] fp16_sum_hi;
  logic              fp32_valid;
  logic              fp16_lo_valid;
  logic              fp16_hi_valid;

  pbl_l2_atomic_fadd #(
      .EXP_W(8),
      .MAN_W(23)
  ) u_fadd32 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid && (i_op == AMO_FADD32)),
      .i_a    (i_fp_old),
      .i_b    (i_operand[HALF_W-1:0]),
      .o_valid(fp32_valid),
      .o_sum  (fp32_sum)
  );

  pbl_l2_atomic_fadd #(
      .EXP_W(5),
      .MAN_W(10)
  ) u_fadd16_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid && (i_op == AMO_FADD16X2)),
      .i_a    (i_fp_old[FP16_W-1:0]),
      .i_b    (i_operand[FP16_W-1:0]),
      .o_valid(fp16_lo_valid),
      .o_sum  (fp16_sum_lo)
  );

  pbl_l2_atomic_fadd #(
      .EXP_W(5),
      .MAN_W(10)
  ) u_fadd16_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid && (i_op == AMO_FADD16X2)),
      .i_a    (i_fp_old[HALF_W-1:FP16_W]),
      .i_b    (i_operand[HALF_W-1:FP16_W]),
      .o_valid(fp16_hi_valid),
      .o_sum  (fp16_sum_hi)
  );

  // ===========================================================================
  // Stage 3: result select
  // ===========================================================================
  logic [WORD_W-1:0] s3_int_r;
  logic [WORD_W-1:0] s3_old_r;
  logic              s3_fp_r;
  logic              s3_fp16_r;
  logic              s3_upper_r;
  logic [HALF_W-1:0] fp_value;
  logic [       2:0] valid_r;

  always_ff @(posedge i_clk) begin
    s3_int_r   <= s2_int_r;
    s3_old_r   <= s2_old_r;
    s3_fp_r    <= s2_fp_r;
    s3_fp16_r  <= s2_fp16_r;
    s3_upper_r <= s2_upper_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign fp_value = s3_fp16_r ? {fp16_sum_hi, fp16_sum_lo} : fp32_sum;
  assign o_valid  = valid_r[2];

  always_comb begin
    if (!s3_fp_r) begin
      o_result = s3_int_r;
    end else if (s3_upper_r) begin
      o_result = {fp_value, s3_old_r[HALF_W-1:0]};
    end else begin
      o_result = {s3_old_r[WORD_W-1:HALF_W], fp_value};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fp_not_64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && ((i_op == AMO_FADD32) || (i_op == AMO_FADD16X2))) |-> !i_amo_64);
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op <= AMO_FADD16X2));
  a_fp_old_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && is_fp) |-> (i_fp_old == old_half));
  a_fp_result_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && s3_fp_r) |-> (fp32_valid || (fp16_lo_valid && fp16_hi_valid)));
`endif

endmodule
