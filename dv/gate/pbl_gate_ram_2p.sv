// =============================================================================
// pbl_gate_ram_2p.sv
// One-read one-write fakeregfile macro model
// =============================================================================

module pbl_gate_ram_2p #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read port. A read of the row written in the same cycle returns unknown
  // data, as in the behavioural model of pbl_sram_2p.
  always @(posedge rclk) begin
    if ((ren_in === 1'bx) || (ren_in && (^raddr_in === 1'bx))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if ((wen_in !== 1'b0) && (waddr_in == raddr_in)) rdata_out <= 'x;
      else rdata_out <= mem_r[raddr_in];
    end
  end

  // Write port
  always @(posedge wclk) begin
    if ((wen_in === 1'bx) || (wen_in && (^waddr_in === 1'bx))) begin
      for (int row = 0; row < DEPTH; row++) mem_r[row] <= 'x;
    end else if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
