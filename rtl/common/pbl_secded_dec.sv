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
  localparam int ONEHOT_W = 1 << HAM_W;

  // The recomputed overall parity is not needed, because the received word's
  // parity is taken over data and check bits directly
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   CHK_W-1:0] recomputed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   HAM_W-1:0] position;
  logic                parity_err;
  // Position zero, the check positions and those past the last data bit never
  // flip data, so their one-hot bits go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ONEHOT_W-1:0] position_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  DATA_W-1:0] at_position;
  logic [  DATA_W-1:0] flip;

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
  assign position = recomputed[HAM_W-1:0] ^ i_check[HAM_W-1:0];
  assign parity_err = (^i_data) ^ (^i_check);
  assign o_syndrome = {parity_err, position};

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  // Data bits lie in runs between the power-of-two check positions, so the
  // decoded position is picked up run by run rather than compared bit by bit
  assign position_onehot = ONEHOT_W'(1) << position;

  for (genvar power = 1; power < HAM_W; power++) begin : g_run
    localparam int FIRST = (1 << power) - power - 1;
    localparam int RUN_LAST = (1 << (power + 1)) - power - 3;
    localparam int LAST = (RUN_LAST < DATA_W) ? RUN_LAST : DATA_W - 1;
    if (FIRST < DATA_W) begin : g_bits
      assign at_position[LAST:FIRST] = position_onehot[LAST+power+2:FIRST+power+2];
    end
  end

  // A single error in a check bit needs no data correction
  assign flip            = at_position & {DATA_W{parity_err}};
  assign o_data          = i_data ^ flip;
  assign o_corrected     = parity_err;
  assign o_uncorrectable = !parity_err && (position != '0);

endmodule
