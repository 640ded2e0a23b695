// =============================================================================
// pbl_l2_back_cover.sv
// Merging read misses and write-backs
// =============================================================================

module pbl_l2_back_cover
  import pbl_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_wb_alloc_valid,
    input wb_alloc_t i_wb_alloc,
    input logic      i_mrd_valid,
    input mem_rd_t   i_mrd,
    input logic      o_mrd_ready,
    input logic      o_mem_wvalid,
    input mem_w_t    o_mem_w,
    input logic      i_mem_wready,
    input logic      i_mem_bvalid,
    input logic      o_mem_bready
);

  logic w_take;

  assign w_take = o_mem_wvalid && i_mem_wready;

  // Read miss merging with dirty bytes
  c_read_merges_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mrd_valid && o_mrd_ready && |(i_mrd.dirty_mask & i_mrd.sector_mask));

  // Dirty victims
  c_evict_some_sectors :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_alloc_valid && (i_wb_alloc.sector_mask != '0) && (i_wb_alloc.sector_mask != '1));
  c_evict_all_sectors :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_alloc_valid && (i_wb_alloc.sector_mask == '1));

  // Write-back beats and their responses
  c_writeback_dirty_bytes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take && (o_mem_w.strb != '0) && (o_mem_w.strb != '1));
  c_writeback_full_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_take && (o_mem_w.strb == '1));
  c_writeback_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_bvalid && o_mem_bready);

endmodule

bind pbl_l2_back pbl_l2_back_cover u_cover (.*);
