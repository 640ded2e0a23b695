// =============================================================================
// pbl_l2_ecc_inject.sv
// Rewrites a data-bank row with flipped bits
// =============================================================================

// Bound into every pbl_sram_sp. Only a data-bank row (320 bits) is touched: the
// last row written is written again, for one cycle, with chosen bits flipped in
// its lowest written granule, so the next read sees bad check bits.
module pbl_l2_ecc_inject #(
    parameter int WIDTH  = 64,
    parameter int NUM_GR = 1,
    parameter int ADDR_W = 8
) (
    input logic              i_clk,
    input logic              i_en,
    input logic [NUM_GR-1:0] i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [ WIDTH-1:0] i_wdata
);

  import pbl_l2_ecc_tb_pkg::*;

  logic [ADDR_W-1:0] last_addr;
  logic [NUM_GR-1:0] last_we;
  logic [ WIDTH-1:0] last_data;
  logic [ WIDTH-1:0] bad_data;
  logic [NUM_GR-1:0] bad_we;
  int                own_stamp = -1;
  bit                active = 1'b0;

  // Capture writes
  always @(posedge i_clk) begin
    if (WIDTH == BANK_ROW_W && !active && i_en && i_we != '0) begin
      last_addr = i_addr;
      last_we   = i_we;
      last_data = i_wdata;
      write_stamp++;
      own_stamp = write_stamp;
    end
  end

  // Forced write, held across exactly one rising edge
  always @(negedge i_clk) begin
    if (active) begin
      release pbl_sram_sp.i_en;
      release pbl_sram_sp.i_we;
      release pbl_sram_sp.i_addr;
      release pbl_sram_sp.i_wdata;
      active = 1'b0;
      armed  = 1'b0;
      injected++;
    end else if (armed && WIDTH == BANK_ROW_W && own_stamp == write_stamp) begin
      int granule;
      granule = 0;
      for (int idx = NUM_GR - 1; idx >= 0; idx--) begin
        if (last_we[idx]) granule = idx;
      end
      bad_data = last_data;
      foreach (flip_bit[idx])
      bad_data[granule*GRANULE_W+flip_bit[idx]] = ~bad_data[granule*GRANULE_W+flip_bit[idx]];
      bad_we = '0;
      bad_we[granule] = 1'b1;
      force pbl_sram_sp.i_en = 1'b1;
      force pbl_sram_sp.i_we = bad_we;
      force pbl_sram_sp.i_addr = last_addr;
      force pbl_sram_sp.i_wdata = bad_data;
      active = 1'b1;
    end
  end

endmodule
