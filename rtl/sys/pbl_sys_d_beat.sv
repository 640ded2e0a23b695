// =============================================================================
// pbl_sys_d_beat.sv
// AXI burst to beat address generator
// =============================================================================

module pbl_sys_d_beat
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Burst queue head
    input  logic                  i_burst_valid,
    input  host_ax_t              i_burst,
    input  logic     [ TAG_W-1:0] i_tag,
    output logic                  o_burst_pop,
    // Current beat
    output logic                  o_valid,
    output logic     [  PA_W-1:0] o_addr,
    output logic     [SIZE_W-1:0] o_size,
    output logic                  o_last,
    output logic     [ TAG_W-1:0] o_tag,
    input  logic                  i_advance
);

  logic              valid_r;
  logic [  PA_W-1:0] addr_r;
  logic [SIZE_W-1:0] size_r;
  logic [       1:0] burst_r;
  logic [WRAP_W-1:0] wrap_mask_r;
  logic [ LEN_W-1:0] remaining_r;
  logic [ TAG_W-1:0] tag_r;
  logic              last;
  logic              load;
  logic [WRAP_W-1:0] load_wrap_mask;
  logic [  PA_W-1:0] step;
  logic [  PA_W-1:0] size_mask;
  logic [  PA_W-1:0] wrap_mask;
  logic [  PA_W-1:0] incremented;
  logic [  PA_W-1:0] addr_nxt;

  // ---------------------------------------------------------------------------
  // Burst load, back to back with the last beat of the previous burst
  // ---------------------------------------------------------------------------
  assign last = (remaining_r == '0);
  assign load = i_burst_valid && (!valid_r || (i_advance && last));
  assign o_burst_pop = load;

  // Wrap container of (len + 1) beats; the OR equals the sum because the
  // shifted length has no bit below the beat size
  assign load_wrap_mask = (WRAP_W'(i_burst.len[3:0]) << i_burst.size) |
      ((WRAP_W'(1) << i_burst.size) - WRAP_W'(1));

  // ---------------------------------------------------------------------------
  // Next beat address
  // ---------------------------------------------------------------------------
  assign step = PA_W'(1) << size_r;
  assign size_mask = step - PA_W'(1);
  assign wrap_mask = PA_W'(wrap_mask_r);
  assign incremented = (addr_r & ~size_mask) + step;

  always_comb begin
    unique case (burst_r)
      AXI_BURST_FIXED: addr_nxt = addr_r;
      AXI_BURST_WRAP:  addr_nxt = (addr_r & ~wrap_mask) | (incremented & wrap_mask);
      default:         addr_nxt = incremented;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Beat state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (load) begin
      valid_r <= 1'b1;
    end else if (i_advance && last) begin
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      addr_r      <= i_burst.addr;
      size_r      <= i_burst.size;
      burst_r     <= i_burst.burst;
      wrap_mask_r <= load_wrap_mask;
      remaining_r <= i_burst.len;
      tag_r       <= i_tag;
    end else if (i_advance) begin
      addr_r      <= addr_nxt;
      remaining_r <= remaining_r - 1'b1;
    end
  end

  assign o_valid = valid_r;
  assign o_addr  = addr_r;
  assign o_size  = size_r;
  assign o_last  = last;
  assign o_tag   = tag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> valid_r);
  a_size_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> (size_r <= MAX_SIZE));
`endif

endmodule
