// =============================================================================
// pbl_sram_2p.sv
// One-read one-write SRAM wrapper with write granules
// =============================================================================

module pbl_sram_2p #(
    parameter int DEPTH   = 64,
    parameter int WIDTH   = 64,
    parameter int GRANULE = WIDTH,
    parameter int ADDR_W  = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    parameter int NUM_GR  = WIDTH / GRANULE
) (
    input  logic              i_clk,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic [NUM_GR-1:0] i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // Behavioural model. Contents are not reset. A read of the row written in the
  // same cycle returns undefined data, which the model makes random.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      if ((i_wen != '0) && (i_waddr == i_raddr)) begin
        rdata_r <= 'x;
      end else begin
        rdata_r <= mem_r[i_raddr];
      end
    end
    for (int gr = 0; gr < NUM_GR; gr++) begin
      if (i_wen[gr]) mem_r[i_waddr][gr*GRANULE+:GRANULE] <= i_wdata[gr*GRANULE+:GRANULE];
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % GRANULE == 0)
    else $fatal(1, "pbl_sram_2p: WIDTH must be a multiple of GRANULE");
  end
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> (int'(i_raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge i_clk) (i_wen != '0) |-> (int'(i_waddr) < DEPTH));
`endif

endmodule
