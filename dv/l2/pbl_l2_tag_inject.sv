// =============================================================================
// pbl_l2_tag_inject.sv
// Rewrites one tag-RAM row with flipped bits
// =============================================================================

// Bound into every pbl_sram_2p; only the tag RAM (one row of 16 coded ways per
// set) acts. On request the chosen row is written again for one cycle, by
// forcing the write port, with the listed bits flipped. The force waits for a
// cycle in which the slice itself does not write the RAM, because the forced
// port would drop that write.
module pbl_l2_tag_inject #(
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 8
) (
    input logic i_clk
);

  import pbl_l2_ecc_tb_pkg::*;

  logic [ WIDTH-1:0] bad_row;
  logic [ADDR_W-1:0] row_addr;
  bit                active = 1'b0;

  always @(negedge i_clk) begin
    if (active) begin
      release pbl_sram_2p.i_wen;
      release pbl_sram_2p.i_waddr;
      release pbl_sram_2p.i_wdata;
      active    = 1'b0;
      tag_armed = 1'b0;
      tag_injected++;
    end else if (tag_armed && WIDTH == TAG_ROW_W && !pbl_sram_2p.i_wen) begin
      row_addr = ADDR_W'(tag_set);
      bad_row  = pbl_sram_2p.g_model.mem_r[row_addr];
      foreach (tag_flip_bit[idx]) bad_row[tag_flip_bit[idx]] = ~bad_row[tag_flip_bit[idx]];
      force pbl_sram_2p.i_wen = '1;
      force pbl_sram_2p.i_waddr = row_addr;
      force pbl_sram_2p.i_wdata = bad_row;
      active = 1'b1;
    end
  end

endmodule
