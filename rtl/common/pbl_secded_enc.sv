// =============================================================================
// pbl_secded_enc.sv
// Extended Hamming SECDED check-bit generator
// =============================================================================

module pbl_secded_enc #(
    parameter int DATA_W = 64,
    parameter int CHK_W  = pbl_pkg::secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ CHK_W-1:0] o_check
);

  localparam int HAM_W = CHK_W - 1;

  // Data bit i feeds Hamming check j when bit j of its position is set
  function automatic logic [DATA_W-1:0] check_mask(input int check_idx);
    logic [DATA_W-1:0] mask;
    for (int data_idx = 0; data_idx < DATA_W; data_idx++) begin
      mask[data_idx] = ((pbl_pkg::secded_data_pos(data_idx) >> check_idx) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAM_W-1:0] hamming;

  for (genvar check_idx = 0; check_idx < HAM_W; check_idx++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(check_idx);
    assign hamming[check_idx] = ^(i_data & MASK);
  end

  // Overall parity covers data and Hamming bits
  assign o_check = {(^i_data) ^ (^hamming), hamming};

endmodule
