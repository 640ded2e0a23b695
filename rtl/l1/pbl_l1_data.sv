// =============================================================================
// pbl_l1_data.sv
// L1 data way banks and shared-memory port
// =============================================================================

module pbl_l1_data
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [     L1_WAY_W:0] i_carve_ways,
    // Pipeline access from P3, read data in P4
    input  logic                   i_rd,
    input  logic                   i_wr,
    input  logic [   L1_WAY_W-1:0] i_way,
    input  logic [   L1_SET_W-1:0] i_set,
    input  logic [ LINE_BYTES-1:0] i_wr_bytes,
    input  logic [     LINE_W-1:0] i_wdata,
    output logic [     LINE_W-1:0] o_rdata,
    // Shared-memory port
    input  logic                   i_smem_en,
    input  logic [ NUM_SECTOR-1:0] i_smem_we,
    input  logic [SMEM_ADDR_W-1:0] i_smem_addr,
    input  logic [     LINE_W-1:0] i_smem_wdata,
    output logic [     LINE_W-1:0] o_smem_rdata
);

  logic [L1_WAY_W-1:0]             smem_way;
  logic [L1_SET_W-1:0]             smem_set;
  logic                            smem_inside;
  logic [ L1_WAYS-1:0][LINE_W-1:0] bank_rdata;
  logic [L1_WAY_W-1:0]             rd_way_r;
  logic                            smem_rd_d1_r;
  logic                            smem_hit_d1_r;
  logic [L1_WAY_W-1:0]             smem_way_d1_r;
  logic [  LINE_W-1:0]             smem_rdata_r;

  assign smem_way    = i_smem_addr[SMEM_ADDR_W-1-:L1_WAY_W];
  assign smem_set    = i_smem_addr[L1_SET_W-1:0];
  assign smem_inside = ({1'b0, smem_way} < i_carve_ways);

  // ---------------------------------------------------------------------------
  // Way banks
  // ---------------------------------------------------------------------------
  for (genvar way = 0; way < L1_WAYS; way++) begin : g_way
    logic shared;
    assign shared = ((L1_WAY_W + 1)'(way) < i_carve_ways);

    for (genvar col = 0; col < NUM_SECTOR; col++) begin : g_col
      logic                    en;
      logic [SECTOR_BYTES-1:0] we;
      logic [    L1_SET_W-1:0] addr;
      logic [    SECTOR_W-1:0] wdata;

      always_comb begin
        if (shared) begin
          en    = i_smem_en && smem_inside && (smem_way == L1_WAY_W'(way)) &&
              ((i_smem_we == '0) || i_smem_we[col]);
          we = i_smem_we[col] ? '1 : '0;
          addr = smem_set;
          wdata = i_smem_wdata[col*SECTOR_W+:SECTOR_W];
        end else begin
          en    = (i_rd || (i_wr && (i_wr_bytes[col*SECTOR_BYTES+:SECTOR_BYTES] != '0))) &&
              (i_way == L1_WAY_W'(way));
          we = i_wr ? i_wr_bytes[col*SECTOR_BYTES+:SECTOR_BYTES] : '0;
          addr = i_set;
          wdata = i_wdata[col*SECTOR_W+:SECTOR_W];
        end
      end

      pbl_sram_sp #(
          .DEPTH  (L1_SETS),
          .WIDTH  (SECTOR_W),
          .GRANULE(8)
      ) u_col (
          .i_clk  (i_clk),
          .i_en   (en),
          .i_we   (we),
          .i_addr (addr),
          .i_wdata(wdata),
          .o_rdata(bank_rdata[way][col*SECTOR_W+:SECTOR_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read paths
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_rd) rd_way_r <= i_way;
  end

  assign o_rdata = bank_rdata[rd_way_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smem_rd_d1_r <= 1'b0;
    end else begin
      smem_rd_d1_r <= i_smem_en && (i_smem_we == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    smem_hit_d1_r <= smem_inside;
    smem_way_d1_r <= smem_way;
    if (smem_rd_d1_r) smem_rdata_r <= smem_hit_d1_r ? bank_rdata[smem_way_d1_r] : '0;
  end

  assign o_smem_rdata = smem_rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pipe_not_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd || i_wr) |-> ({1'b0, i_way} >= i_carve_ways));
  a_pipe_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd && i_wr));
`endif

endmodule
