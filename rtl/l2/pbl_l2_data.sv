// =============================================================================
// pbl_l2_data.sv
// Four sector banks, fill completions and response merge
// =============================================================================

module pbl_l2_data
  import pbl_pkg::*;
  import pbl_l2_data_pkg::*;
#(
    parameter int SLICE_SETS = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Bank commands
    input  logic        [NUM_SECTOR-1:0] i_bank_valid,
    input  bank_cmd_t   [NUM_SECTOR-1:0] i_bank_cmd,
    output logic        [NUM_SECTOR-1:0] o_bank_afull,
    // Memory fill beats
    input  logic                         i_fill_valid,
    input  fill_beat_t                   i_fill,
    output logic        [NUM_SECTOR-1:0] o_fill_space,
    // Fill completions to the MSHRs
    output logic                         o_fill_valid,
    output fill_done_t                   o_fill,
    // Eviction data to the write-back buffer
    output logic        [NUM_SECTOR-1:0] o_evict_valid,
    output evict_beat_t [NUM_SECTOR-1:0] o_evict,
    // Direct responses
    input  logic                         i_drsp_valid,
    input  xrsp_flit_t                   i_drsp,
    output logic                         o_drsp_afull,
    // Crossbar
    output logic                         o_rsp_valid,
    output xrsp_flit_t                   o_rsp_flit,
    input  logic                         i_rsp_ready,
    // Commands leaving the bank queues
    output logic        [NUM_SECTOR-1:0] o_cmd_issue,
    // Data errors
    output ecc_evt_t                     o_ecc
);

  logic       [NUM_SECTOR-1:0]               fill_to_bank;
  logic       [NUM_SECTOR-1:0]               fdone_valid;
  fill_done_t [NUM_SECTOR-1:0]               fdone;
  logic       [NUM_SECTOR-1:0]               fdone_pop;
  logic       [NUM_SECTOR-1:0]               rb_valid;
  xrsp_hdr_t  [NUM_SECTOR-1:0]               rb_hdr;
  logic       [NUM_SECTOR-1:0]               rb_pop;
  logic       [NUM_SECTOR-1:0][SECTOR_W-1:0] rb_data;
  ecc_evt_t   [NUM_SECTOR-1:0]               bank_ecc;

  // ===========================================================================
  // Banks
  // ===========================================================================
  for (genvar bank = 0; bank < NUM_SECTOR; bank++) begin : g_bank
    assign fill_to_bank[bank] = i_fill_valid && (i_fill.sector == SECTOR_IDX_W'(bank));

    pbl_l2_data_bank #(
        .SLICE_SETS(SLICE_SETS),
        .BANK      (bank)
    ) u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cmd_valid  (i_bank_valid[bank]),
        .i_cmd        (i_bank_cmd[bank]),
        .o_afull      (o_bank_afull[bank]),
        .i_fill_valid (fill_to_bank[bank]),
        .i_fill       (i_fill),
        .o_fill_space (o_fill_space[bank]),
        .o_fdone_valid(fdone_valid[bank]),
        .o_fdone      (fdone[bank]),
        .i_fdone_pop  (fdone_pop[bank]),
        .o_rb_valid   (rb_valid[bank]),
        .o_rb_hdr     (rb_hdr[bank]),
        .i_rb_pop     (rb_pop[bank]),
        .o_rb_data    (rb_data[bank]),
        .o_evict_valid(o_evict_valid[bank]),
        .o_evict      (o_evict[bank]),
        .o_cmd_issue  (o_cmd_issue[bank]),
        .o_ecc        (bank_ecc[bank])
    );
  end

  // ===========================================================================
  // Fill completions, one per cycle
  // ===========================================================================
  logic [  NUM_SECTOR-1:0] fdone_grant;
  logic [SECTOR_IDX_W-1:0] fdone_idx;
  logic                    fdone_any;

  pbl_rr_arb #(
      .N    (NUM_SECTOR),
      .IDX_W(SECTOR_IDX_W)
  ) u_fdone_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fdone_valid),
      .i_advance  (1'b1),
      .o_grant    (fdone_grant),
      .o_grant_idx(fdone_idx),
      .o_valid    (fdone_any)
  );

  assign fdone_pop = fdone_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fill_valid <= 1'b0;
    end else begin
      o_fill_valid <= fdone_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fdone_any) o_fill <= fdone[fdone_idx];
  end

  // ===========================================================================
  // Responses
  // ===========================================================================
  pbl_l2_data_rsp u_rsp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rb_valid  (rb_valid),
      .i_rb_hdr    (rb_hdr),
      .o_rb_pop    (rb_pop),
      .i_rb_data   (rb_data),
      .i_drsp_valid(i_drsp_valid),
      .i_drsp      (i_drsp),
      .o_drsp_afull(o_drsp_afull),
      .o_rsp_valid (o_rsp_valid),
      .o_rsp_flit  (o_rsp_flit),
      .i_rsp_ready (i_rsp_ready)
  );

  // ===========================================================================
  // Data errors, lowest bank reported when several coincide
  // ===========================================================================
  always_comb begin
    o_ecc = '0;
    for (int bank = NUM_SECTOR - 1; bank >= 0; bank--) begin
      if (bank_ecc[bank].corr || bank_ecc[bank].uncorr) begin
        o_ecc = bank_ecc[bank];
      end
    end
    o_ecc.corr   = 1'b0;
    o_ecc.uncorr = 1'b0;
    for (int bank = 0; bank < NUM_SECTOR; bank++) begin
      o_ecc.corr   = o_ecc.corr | bank_ecc[bank].corr;
      o_ecc.uncorr = o_ecc.uncorr | bank_ecc[bank].uncorr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_SECTOR-1:0] fill_space_q;

  always_ff @(posedge i_clk) fill_space_q <= o_fill_space;

  // The memory port checks room one cycle before the beat lands
  a_fill_to_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> fill_space_q[i_fill.sector]);
`endif

endmodule
