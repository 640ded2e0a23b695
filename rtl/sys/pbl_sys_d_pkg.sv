// =============================================================================
// pbl_sys_d_pkg.sv
// Host port sizes and burst type
// =============================================================================

package pbl_sys_d_pkg;
  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int AX_DEPTH = 8;
  localparam int RD_SLOTS = 64;
  localparam int RD_SLOT_W = 6;
  localparam int WR_BURSTS = 16;
  localparam int WR_BURST_W = 4;
  localparam int BEATS_W = 9;
  localparam int LEN_W = 8;
  localparam int SIZE_W = 3;
  localparam int WRAP_W = 12;
  localparam int LANE_W = 5;
  localparam logic [SIZE_W-1:0] MAX_SIZE = AXI_SIZE_32B;

  // ---------------------------------------------------------------------------
  // One accepted burst
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PA_W-1:0]   addr;
    logic [LEN_W-1:0]  len;
    logic [SIZE_W-1:0] size;
    logic [1:0]        burst;
  } host_ax_t;

  // Beats wider than the bus are performed at the bus width
  function automatic logic [SIZE_W-1:0] size_clamp(input logic [SIZE_W-1:0] size);
    return (size > MAX_SIZE) ? MAX_SIZE : size;
  endfunction

endpackage
