// =============================================================================
// pbl_sram_sp.sv
// Single-port SRAM wrapper with write granules
// =============================================================================

module pbl_sram_sp #(
    parameter int DEPTH   = 256,
    parameter int WIDTH   = 64,
    parameter int GRANULE = WIDTH,
    parameter int ADDR_W  = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    parameter int NUM_GR  = WIDTH / GRANULE
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic [NUM_GR-1:0] i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Behavioural model. Contents are not reset, and read data is undefined in a
  // cycle after a write.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we == '0) begin
        rdata_r <= mem_r[i_addr];
      end else begin
        for (int gr = 0; gr < NUM_GR; gr++) begin
          if (i_we[gr]) mem_r[i_addr][gr*GRANULE+:GRANULE] <= i_wdata[gr*GRANULE+:GRANULE];
        end
        rdata_r <= 'x;
      end
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % GRANULE == 0)
    else $fatal(1, "pbl_sram_sp: WIDTH must be a multiple of GRANULE");
  end
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
