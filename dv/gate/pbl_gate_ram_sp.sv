// =============================================================================
// pbl_gate_ram_sp.sv
// Single-port fakeram7 macro model
// =============================================================================

module pbl_gate_ram_sp #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read data is held while the macro is not enabled and is undefined after a
  // write, as in the behavioural model of pbl_sram_sp. An unknown enable or
  // address makes the read data unknown, and on a write the whole array.
  always @(posedge clk) begin
    if ((^{ce_in, we_in} === 1'bx) || (ce_in && (^addr_in === 1'bx))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int row = 0; row < DEPTH; row++) mem_r[row] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out         <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
