// =============================================================================
// pbl_l2_slice_cover.sv
// Read errors, maintenance commands and system acquires
// =============================================================================

module pbl_l2_slice_cover
  import pbl_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic       [SLICE_LANES-1:0] i_req_valid,
    input xreq_flit_t [SLICE_LANES-1:0] i_req_flit,
    input logic                         i_mem_rvalid,
    input mem_r_t                       i_mem_r,
    input logic                         o_mem_rready,
    input logic                         o_sys_arvalid,
    input logic                         i_sys_arready,
    input logic                         i_sys_rvalid,
    input sys_r_t                       i_sys_r,
    input logic                         o_sys_rready,
    input logic                         i_maint_start,
    input maint_cmd_t                   i_maint_cmd
);

  localparam bit UNIT_MEMORY = 1'b0;
  localparam bit UNIT_SYSTEM = 1'b1;

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  covergroup cg_read_error with function sample (bit unit, logic [1:0] resp);
    cp_unit: coverpoint unit {bins memory_port = {UNIT_MEMORY}; bins system_port = {UNIT_SYSTEM};}
    cp_kind: coverpoint resp {bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};}
    x_unit_kind: cross cp_unit, cp_kind;
  endgroup

  covergroup cg_maint with function sample (maint_sel_e sel, maint_act_e act);
    cp_sel: coverpoint sel {
      bins part = {MSEL_PART}; bins range = {MSEL_RANGE}; bins hc = {MSEL_HC};
    }
    cp_act: coverpoint act {bins clean = {MACT_CLEAN}; bins clean_inv = {MACT_CLEAN_INV};}
    x_sel_act: cross cp_sel, cp_act;
  endgroup

  cg_read_error u_read_error = new;
  cg_maint      u_maint = new;

  // ---------------------------------------------------------------------------
  // ReadOnce transactions in flight
  // ---------------------------------------------------------------------------
  int           read_once_open = 0;
  logic         sys_acquire;

  always_comb begin
    sys_acquire = 1'b0;
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      if (i_req_valid[lane] && (i_req_flit[lane].hdr.kind == XREQ_TOKEN) &&
          (i_req_flit[lane].hdr.token == TOKEN_SYS_ACQ))
        sys_acquire = 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_once_open <= 0;
    end else begin
      read_once_open <= read_once_open + int'(o_sys_arvalid && i_sys_arready) -
          int'(i_sys_rvalid && o_sys_rready && i_sys_r.last);
      if (i_mem_rvalid && o_mem_rready && i_mem_r.resp[1])
        u_read_error.sample(UNIT_MEMORY, i_mem_r.resp);
      if (i_sys_rvalid && o_sys_rready && i_sys_r.resp[1])
        u_read_error.sample(UNIT_SYSTEM, i_sys_r.resp);
      if (i_maint_start) u_maint.sample(i_maint_cmd.sel, i_maint_cmd.act);
    end
  end

  c_sys_acquire_read_once :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sys_acquire && (read_once_open != 0));

endmodule

bind pbl_l2_slice pbl_l2_slice_cover u_cover (.*);
