// =============================================================================
// pbl_l1_data.sv
// L1 data banks and shared-memory port
// =============================================================================

module pbl_l1_data
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [     L1_WAY_W:0] i_carve_ways,
    // Pipeline access, read data one cycle later, zero in sectors not read
    input  logic [ NUM_SECTOR-1:0] i_rd,
    input  logic [ NUM_SECTOR-1:0] i_wr,
    input  logic [   L1_WAY_W-1:0] i_way,
    input  logic [   L1_SET_W-1:0] i_set,
    input  logic [     LINE_W-1:0] i_wdata,
    output logic [     LINE_W-1:0] o_rdata,
    // Shared-memory port
    input  logic                   i_smem_en,
    input  logic [ NUM_SECTOR-1:0] i_smem_we,
    input  logic [SMEM_ADDR_W-1:0] i_smem_addr,
    input  logic [     LINE_W-1:0] i_smem_wdata,
    output logic [     LINE_W-1:0] o_smem_rdata
);

  logic [    PAIR_W-1:0]                               pipe_pair;
  logic [BANK_ROW_W-1:0]                               pipe_row;
  logic [    PAIR_W-1:0]                               smem_pair;
  logic [BANK_ROW_W-1:0]                               smem_row;
  logic [  L1_WAY_W-1:0]                               smem_way;
  logic [  L1_SET_W-1:0]                               smem_set;
  logic                                                smem_inside;
  logic [  NUM_PAIR-1:0][NUM_SECTOR-1:0][SECTOR_W-1:0] bank_rdata;
  logic [NUM_SECTOR-1:0][  NUM_PAIR-1:0]               rd_sel_r;
  logic                                                smem_rd_d1_r;
  logic                                                smem_hit_d1_r;
  logic [    PAIR_W-1:0]                               smem_pair_d1_r;
  logic [    LINE_W-1:0]                               smem_rdata_r;

  assign pipe_pair   = i_way[L1_WAY_W-1:1];
  assign pipe_row    = {i_set, i_way[0]};
  assign smem_way    = i_smem_addr[SMEM_ADDR_W-1-:L1_WAY_W];
  assign smem_set    = i_smem_addr[L1_SET_W-1:0];
  assign smem_pair   = smem_way[L1_WAY_W-1:1];
  assign smem_row    = {smem_set, smem_way[0]};
  assign smem_inside = ({1'b0, smem_way} < i_carve_ways);

  // ---------------------------------------------------------------------------
  // Banks, one per way pair and sector
  // ---------------------------------------------------------------------------
  for (genvar pair = 0; pair < NUM_PAIR; pair++) begin : g_pair
    logic shared;
    assign shared = ((L1_WAY_W + 1)'(2 * pair) < i_carve_ways);

    for (genvar sec = 0; sec < NUM_SECTOR; sec++) begin : g_sec
      logic                  en;
      logic                  we;
      logic [BANK_ROW_W-1:0] addr;
      logic [  SECTOR_W-1:0] wdata;

      always_comb begin
        if (shared) begin
          en    = i_smem_en && smem_inside && (smem_pair == PAIR_W'(pair)) &&
              ((i_smem_we == '0) || i_smem_we[sec]);
          we = i_smem_we[sec];
          addr = smem_row;
          wdata = i_smem_wdata[sec*SECTOR_W+:SECTOR_W];
        end else begin
          en    = (i_rd[sec] || i_wr[sec]) && (pipe_pair == PAIR_W'(pair));
          we    = i_wr[sec];
          addr  = pipe_row;
          wdata = i_wdata[sec*SECTOR_W+:SECTOR_W];
        end
      end

      pbl_sram_sp #(
          .DEPTH(BANK_ROWS),
          .WIDTH(SECTOR_W)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (en),
          .i_we   (we),
          .i_addr (addr),
          .i_wdata(wdata),
          .o_rdata(bank_rdata[pair][sec])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read paths
  // ---------------------------------------------------------------------------
  // The pair is decoded one-hot per sector with the read and registered, so
  // o_rdata is an AND-OR of the bank outputs with no select logic before the
  // port. A sector that was not read returns zero, which masks the hit
  // response.
  always_ff @(posedge i_clk) begin
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      for (int pair = 0; pair < NUM_PAIR; pair++) begin
        rd_sel_r[sec][pair] <= i_rd[sec] && (pipe_pair == PAIR_W'(pair));
      end
    end
  end

  always_comb begin
    o_rdata = '0;
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      for (int pair = 0; pair < NUM_PAIR; pair++) begin
        o_rdata[sec*SECTOR_W+:SECTOR_W] = o_rdata[sec*SECTOR_W+:SECTOR_W] |
            ({SECTOR_W{rd_sel_r[sec][pair]}} & bank_rdata[pair][sec]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smem_rd_d1_r <= 1'b0;
    end else begin
      smem_rd_d1_r <= i_smem_en && (i_smem_we == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    smem_hit_d1_r  <= smem_inside;
    smem_pair_d1_r <= smem_pair;
    if (smem_rd_d1_r) smem_rdata_r <= smem_hit_d1_r ? bank_rdata[smem_pair_d1_r] : '0;
  end

  assign o_smem_rdata = smem_rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pipe_not_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_rd | i_wr) != '0) |-> ({1'b0, i_way} >= i_carve_ways));
  a_pipe_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((i_rd != '0) && (i_wr != '0)));
  a_carve_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_carve_ways[0]);
`endif

endmodule
