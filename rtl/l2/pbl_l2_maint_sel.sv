// =============================================================================
// pbl_l2_maint_sel.sv
// Ways of one set chosen by a maintenance command
// =============================================================================

module pbl_l2_maint_sel
  import pbl_pkg::*;
  import pbl_l2_tag_pkg::*;
#(
    parameter int SET_W = 8
) (
    input  tag_row_t                 i_row,
    input  logic       [  SET_W-1:0] i_set,
    // The partition field was turned into a way mask at the start
    // verilator lint_off UNUSEDSIGNAL
    input  maint_cmd_t               i_cmd,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [L2_WAYS-1:0] o_sel
);

  // The line address is rebuilt from the stored tag and the set; a 256-set
  // slice leaves the top tag bits unused
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [TAG_W-1:0] tag,
                                                     input logic [SET_W-1:0] set);
    logic [TAG_W+SET_W-1:0] full;
    full = {tag, set};
    return full[LINE_ADDR_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = line_of(i_row[w].tag, i_set);
      case (i_cmd.sel)
        MSEL_RANGE:  o_sel[w] = (line >= i_cmd.line_lo) && (line <= i_cmd.line_hi);
        MSEL_HC:     o_sel[w] = i_row[w].hc;
        MSEL_BUCKET: o_sel[w] = i_cmd.buckets[bucket_of(line)];
        default:     o_sel[w] = i_cmd.ways[w];
      endcase
    end
  end

endmodule
