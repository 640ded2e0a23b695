// =============================================================================
// pbl_l2_mshr_lines.sv
// Line and way of each slice MSHR, with lookups
// =============================================================================

module pbl_l2_mshr_lines
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 256,
    parameter int NUM_MSHR   = L2_MSHRS,
    parameter int MSHR_W     = $clog2(NUM_MSHR)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [          NUM_MSHR-1:0] i_busy,
    // Lookups at T1
    input  logic [       LINE_ADDR_W-1:0] i_look_line,
    output logic [          NUM_MSHR-1:0] o_look_match,
    input  logic [$clog2(SLICE_SETS)-1:0] i_look_set,
    output logic [           L2_WAYS-1:0] o_look_ways,
    // Allocation and release from T4
    input  logic                          i_alloc,
    input  logic [            MSHR_W-1:0] i_alloc_idx,
    input  logic [       LINE_ADDR_W-1:0] i_alloc_line,
    input  logic [          L2_WAY_W-1:0] i_alloc_way,
    input  logic                          i_free,
    input  logic [            MSHR_W-1:0] i_free_idx,
    // Way of the staged target
    input  logic [            MSHR_W-1:0] i_stage_idx,
    output logic [          L2_WAY_W-1:0] o_stage_way,
    // Line and way of the next memory read, registered beside the request
    // of the table
    input  logic [            MSHR_W-1:0] i_read_idx,
    input  logic                          i_read_valid,
    input  logic                          i_read_ready,
    output logic [       LINE_ADDR_W-1:0] o_read_line,
    output logic [          L2_WAY_W-1:0] o_read_way
);

  localparam int SET_W = $clog2(SLICE_SETS);

  logic [NUM_MSHR-1:0][LINE_ADDR_W-1:0] line_r;
  logic [NUM_MSHR-1:0][   L2_WAY_W-1:0] way_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      line_r[i_alloc_idx] <= i_alloc_line;
      way_r[i_alloc_idx]  <= i_alloc_way;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      o_look_match[m] = i_busy[m] && (line_r[m] == i_look_line);
    end
  end

  // ---------------------------------------------------------------------------
  // Owned ways per set
  // ---------------------------------------------------------------------------
  // The reservation lives here rather than in the tag entry, so that a way
  // whose entry was lost to an uncorrectable error is still never chosen as a
  // victim and still holds the set walker. It is kept per set and updated at
  // allocation and release, because a compare of the looked-up set against
  // every MSHR does not fit between the sub-unit port budgets.
  logic [SLICE_SETS-1:0][L2_WAYS-1:0] owned_r;
  logic [     SET_W-1:0]              alloc_set;
  logic [     SET_W-1:0]              free_set;
  logic [  L2_WAY_W-1:0]              free_way;

  assign alloc_set = i_alloc_line[SET_W-1:0];
  assign free_set  = line_r[i_free_idx][SET_W-1:0];
  assign free_way  = way_r[i_free_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (i_free) owned_r[free_set][free_way] <= 1'b0;
      if (i_alloc) owned_r[alloc_set][i_alloc_way] <= 1'b1;
    end
  end

  assign o_look_ways = owned_r[i_look_set];

  assign o_stage_way = way_r[i_stage_idx];

  // Read request
  // The register loads whenever the table's request register may load, so
  // both take the same queue head in the same cycle
  logic [LINE_ADDR_W-1:0] read_line_r;
  logic [   L2_WAY_W-1:0] read_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_read_valid || i_read_ready) begin
      read_line_r <= line_r[i_read_idx];
      read_way_r  <= way_r[i_read_idx];
    end
  end

  assign o_read_line = read_line_r;
  assign o_read_way  = read_way_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_line_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_look_match));

  // One MSHR per line, and one per way of a set
  // One loop in place of a property per pair, which at 96 MSHRs would make
  // 4,560 properties per slice for the simulator to evaluate every cycle
  logic line_clash;
  logic way_clash;

  always_comb begin
    line_clash = 1'b0;
    way_clash  = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      for (int n = m + 1; n < NUM_MSHR; n++) begin
        if (i_busy[m] && i_busy[n]) begin
          if (line_r[m] == line_r[n]) line_clash = 1'b1;
          if ((line_r[m][SET_W-1:0] == line_r[n][SET_W-1:0]) && (way_r[m] == way_r[n])) begin
            way_clash = 1'b1;
          end
        end
      end
    end
  end

  a_lines_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_clash);

  a_ways_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !way_clash);

  // The table gives the ways of the busy MSHRs of the looked-up set
  logic [L2_WAYS-1:0] look_ways_ref;

  always_comb begin
    look_ways_ref = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (i_busy[m] && (line_r[m][SET_W-1:0] == i_look_set)) look_ways_ref[way_r[m]] = 1'b1;
    end
  end

  a_owned_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_look_ways == look_ways_ref);

  // Only a busy MSHR is released, and never in the cycle of an allocation
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> (i_busy[i_free_idx] && !i_alloc));

  // The registered line is that of the MSHR in the table's request
  logic [MSHR_W-1:0] read_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_read_valid || i_read_ready) read_idx_r <= i_read_idx;
  end

  a_read_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid |-> ((read_line_r == line_r[read_idx_r]) && (read_way_r == way_r[read_idx_r])));
`endif

endmodule
