// =============================================================================
// pbl_l2_ecc_tb_pkg.sv
// Shared controls for data and tag ECC injection
// =============================================================================

package pbl_l2_ecc_tb_pkg;

  localparam int BANK_ROW_W = 320;
  localparam int GRANULE_W = 80;

  bit armed = 1'b0;
  int flip_bit[$];
  int write_stamp = 0;
  int injected = 0;

  // Tag RAM rows: 16 ways of a 38-bit entry and 7 check bits
  localparam int TAG_CODE_W = 45;
  localparam int TAG_ROW_W = 16 * TAG_CODE_W;

  bit tag_armed = 1'b0;
  int tag_set = 0;
  int tag_flip_bit[$];
  int tag_injected = 0;

endpackage
