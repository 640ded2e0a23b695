// =============================================================================
// pbl_l2_inq_store.sv
// Payload and header banks of the slice input queues
// =============================================================================

module pbl_l2_inq_store
  import pbl_pkg::*;
#(
    // The set count is taken like the other slice sub-units and not used
    // verilator lint_off UNUSEDPARAM
    parameter int SLICE_SETS = 256,
    // verilator lint_on UNUSEDPARAM
    parameter int HEAD_DEPTH = 6,
    parameter int HEAD_W     = $clog2(HEAD_DEPTH),
    parameter int SLOT_W     = $clog2(PARTQ_DEPTH)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Crossbar lanes and the tail of each queue
    input  logic       [SLICE_LANES-1:0]             i_push_valid,
    input  xreq_flit_t [SLICE_LANES-1:0]             i_push_flit,
    input  logic       [   NUM_PART-1:0][SLOT_W-1:0] i_tail,
    // Issue at T0, payload one cycle later
    input  logic                                     i_issue_valid,
    input  logic       [     PART_W-1:0]             i_issue_part,
    input  logic       [   NUM_PART-1:0][SLOT_W-1:0] i_issue_slot,
    input  logic       [   NUM_PART-1:0]             i_issue_bank,
    output logic       [   SECTOR_W-1:0]             o_issue_data,
    // Refill of the head windows
    input  logic       [   NUM_PART-1:0]             i_refill_want,
    input  logic       [   NUM_PART-1:0][SLOT_W-1:0] i_refill_slot,
    input  logic       [   NUM_PART-1:0][HEAD_W-1:0] i_refill_index,
    input  logic       [   NUM_PART-1:0]             i_refill_bank,
    output logic       [   NUM_PART-1:0]             o_refill_grant,
    output logic                                     o_land_valid,
    output logic       [     PART_W-1:0]             o_land_part,
    output logic       [     HEAD_W-1:0]             o_land_index,
    output xreq_hdr_t                                o_land_hdr
);

  localparam int PAY_DEPTH = NUM_PART * PARTQ_DEPTH;
  localparam int PAY_ADDR_W = PART_W + SLOT_W;
  localparam int HDR_W = $bits(xreq_hdr_t);

  logic                                   same_part;
  logic [SLICE_LANES-1:0][PAY_ADDR_W-1:0] pay_waddr;
  logic [SLICE_LANES-1:0]                 pay_wen;
  logic [SLICE_LANES-1:0][  SECTOR_W-1:0] pay_rdata;
  logic [ PAY_ADDR_W-1:0]                 pay_raddr;
  logic                                   read_bank_r;

  logic [     PART_W-1:0]                 refill_part;
  logic                                   refill_any;
  logic [ PAY_ADDR_W-1:0]                 hdr_raddr;
  logic [SLICE_LANES-1:0]                 hdr_ren;
  logic [SLICE_LANES-1:0][     HDR_W-1:0] hdr_rdata;

  logic                                   land_valid_r;
  logic [     PART_W-1:0]                 land_part_r;
  logic [     HEAD_W-1:0]                 land_index_r;
  logic                                   land_bank_r;

  // ---------------------------------------------------------------------------
  // Payload banks, one per lane
  // ---------------------------------------------------------------------------
  // Lane 1 lands one slot further when lane 0 targets the same queue
  assign same_part = i_push_valid[0] && (i_push_flit[0].hdr.part == i_push_flit[1].hdr.part);
  assign pay_waddr[0] = {i_push_flit[0].hdr.part, i_tail[i_push_flit[0].hdr.part]};
  assign pay_waddr[1] = {
    i_push_flit[1].hdr.part, i_tail[i_push_flit[1].hdr.part] + SLOT_W'(same_part)
  };
  assign pay_wen = i_push_valid;
  assign pay_raddr = {i_issue_part, i_issue_slot[i_issue_part]};

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_pay
    pbl_sram_2p #(
        .DEPTH(PAY_DEPTH),
        .WIDTH(SECTOR_W)
    ) u_pay (
        .i_clk  (i_clk),
        .i_ren  (i_issue_valid),
        .i_raddr(pay_raddr),
        .o_rdata(pay_rdata[lane]),
        .i_wen  (pay_wen[lane]),
        .i_waddr(pay_waddr[lane]),
        .i_wdata(i_push_flit[lane].data)
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) read_bank_r <= i_issue_bank[i_issue_part];
  end

  assign o_issue_data = pay_rdata[read_bank_r];

  // ---------------------------------------------------------------------------
  // Header banks, one per lane
  // ---------------------------------------------------------------------------
  // Every header is written at its payload address. Only entries that found
  // the window full or a backlog ahead of them are read back, one per cycle.
  pbl_rr_arb #(
      .N(NUM_PART)
  ) u_refill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_refill_want),
      .i_advance  (1'b1),
      .o_grant    (o_refill_grant),
      .o_grant_idx(refill_part),
      .o_valid    (refill_any)
  );

  assign hdr_raddr = {refill_part, i_refill_slot[refill_part]};

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_hdr
    assign hdr_ren[lane] = refill_any && (i_refill_bank[refill_part] == 1'(lane));

    pbl_sram_2p #(
        .DEPTH(PAY_DEPTH),
        .WIDTH(HDR_W)
    ) u_hdr (
        .i_clk  (i_clk),
        .i_ren  (hdr_ren[lane]),
        .i_raddr(hdr_raddr),
        .o_rdata(hdr_rdata[lane]),
        .i_wen  (pay_wen[lane]),
        .i_waddr(pay_waddr[lane]),
        .i_wdata(i_push_flit[lane].hdr)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_valid_r <= 1'b0;
    end else begin
      land_valid_r <= refill_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill_any) begin
      land_part_r  <= refill_part;
      land_index_r <= i_refill_index[refill_part];
      land_bank_r  <= i_refill_bank[refill_part];
    end
  end

  assign o_land_valid = land_valid_r;
  assign o_land_part  = land_part_r;
  assign o_land_index = land_index_r;
  assign o_land_hdr   = xreq_hdr_t'(hdr_rdata[land_bank_r]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_refill_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_refill_grant));
`endif

endmodule
