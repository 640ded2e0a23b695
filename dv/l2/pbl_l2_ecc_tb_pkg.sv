// =============================================================================
// pbl_l2_ecc_tb_pkg.sv
// Shared controls for data-bank ECC injection
// =============================================================================

package pbl_l2_ecc_tb_pkg;

  localparam int BANK_ROW_W = 320;
  localparam int GRANULE_W = 80;

  bit armed = 1'b0;
  int flip_bit[$];
  int write_stamp = 0;
  int injected = 0;

endpackage
