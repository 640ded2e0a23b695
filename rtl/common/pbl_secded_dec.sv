// =============================================================================
// pbl_secded_dec.sv
// Extended Hamming SECDED syndrome and correction
// =============================================================================

module pbl_secded_dec #(
    parameter int DATA_W = 64,
    parameter int CHK_W  = pbl_pkg::secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ CHK_W-1:0] i_check,
    output logic [DATA_W-1:0] o_data,
    output logic [ CHK_W-1:0] o_syndrome,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  localparam int HAM_W = CHK_W - 1;

  // The recomputed overall parity is not needed, because the received word's
  // parity is taken over data and check bits directly
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ CHK_W-1:0] recomputed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ HAM_W-1:0] position;
  logic              parity_err;
  logic [DATA_W-1:0] flip;

  pbl_secded_enc #(
      .DATA_W(DATA_W),
      .CHK_W (CHK_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(recomputed)
  );

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  assign position   = recomputed[HAM_W-1:0] ^ i_check[HAM_W-1:0];
  assign parity_err = (^i_data) ^ (^i_check);
  assign o_syndrome = {parity_err, position};

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  for (genvar data_idx = 0; data_idx < DATA_W; data_idx++) begin : g_flip
    localparam int POS = pbl_pkg::secded_data_pos(data_idx);
    assign flip[data_idx] = parity_err && (position == HAM_W'(POS));
  end

  // A single error in a check bit needs no data correction
  assign o_data          = i_data ^ flip;
  assign o_corrected     = parity_err;
  assign o_uncorrectable = !parity_err && (position != '0);

endmodule
