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
    parameter int HEAD_DEPTH = 7,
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

  logic                                      same_part;
  logic      [SLICE_LANES-1:0][  SLOT_W-1:0] push_slot;
  logic      [SLICE_LANES-1:0]               write_valid_r;
  logic      [SLICE_LANES-1:0][  PART_W-1:0] write_part_r;
  logic      [SLICE_LANES-1:0][  SLOT_W-1:0] write_slot_r;
  logic      [SLICE_LANES-1:0][SECTOR_W-1:0] write_data_r;
  xreq_hdr_t [SLICE_LANES-1:0]               write_hdr_r;

  logic      [SLICE_LANES-1:0][SECTOR_W-1:0] pay_rdata;
  logic      [ PAY_ADDR_W-1:0]               pay_raddr;
  logic      [SLICE_LANES-1:0]               pay_hit;
  logic                                      read_bank_r;
  logic                                      bypass_r;
  logic      [   SECTOR_W-1:0]               bypass_data_r;

  logic      [     PART_W-1:0]               refill_part;
  logic                                      refill_any;
  logic                                      hdr_read_r;
  logic      [ PAY_ADDR_W-1:0]               hdr_raddr_r;
  logic      [     HEAD_W-1:0]               hdr_index_r;
  logic                                      hdr_bank_r;
  logic      [SLICE_LANES-1:0]               hdr_ren;
  logic      [SLICE_LANES-1:0][   HDR_W-1:0] hdr_rdata;

  logic                                      land_valid_r;
  logic      [     PART_W-1:0]               land_part_r;
  logic      [     HEAD_W-1:0]               land_index_r;
  logic                                      land_bank_r;

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // Lane 1 lands one slot further when lane 0 targets the same queue
  assign same_part = i_push_valid[0] && (i_push_flit[0].hdr.part == i_push_flit[1].hdr.part);
  assign push_slot[0] = i_tail[i_push_flit[0].hdr.part];
  assign push_slot[1] = i_tail[i_push_flit[1].hdr.part] + SLOT_W'(same_part);

  // Both banks are written one cycle after the push, so every macro input is
  // driven from a flop. The macros need 50 ps of hold on every input, which
  // the port paths could not get without losing setup.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= '0;
    end else begin
      write_valid_r <= i_push_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      if (i_push_valid[lane]) begin
        write_part_r[lane] <= i_push_flit[lane].hdr.part;
        write_slot_r[lane] <= push_slot[lane];
        write_data_r[lane] <= i_push_flit[lane].data;
        write_hdr_r[lane]  <= i_push_flit[lane].hdr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload banks, one per lane
  // ---------------------------------------------------------------------------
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
        .i_wen  (write_valid_r[lane]),
        .i_waddr({write_part_r[lane], write_slot_r[lane]}),
        .i_wdata(write_data_r[lane])
    );

    // Compare with the slot of the written queue, so the late issue grant
    // passes only a queue compare
    assign pay_hit[lane] = write_valid_r[lane] && (write_part_r[lane] == i_issue_part) &&
        (write_slot_r[lane] == i_issue_slot[write_part_r[lane]]);
  end

  // An entry that went straight into its head window can issue in the cycle
  // after its push, while its payload is still in the write stage. The
  // payload is then taken from the write stage instead of the bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else if (i_issue_valid) begin
      bypass_r <= (pay_hit != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) read_bank_r <= i_issue_bank[i_issue_part];
    bypass_data_r <= write_data_r[pay_hit[1]];
  end

  assign o_issue_data = bypass_r ? bypass_data_r : pay_rdata[read_bank_r];

  // ---------------------------------------------------------------------------
  // Header banks, one per lane
  // ---------------------------------------------------------------------------
  // Every header is written at its payload address. Only entries that found
  // the window full or a backlog ahead of them are read back, one per cycle.
  // The grant is registered and the bank is read in the next cycle, so the
  // header lands two cycles after the grant.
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_read_r   <= 1'b0;
      land_valid_r <= 1'b0;
    end else begin
      hdr_read_r   <= refill_any;
      land_valid_r <= hdr_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill_any) begin
      hdr_raddr_r <= {refill_part, i_refill_slot[refill_part]};
      hdr_index_r <= i_refill_index[refill_part];
      hdr_bank_r  <= i_refill_bank[refill_part];
    end
    if (hdr_read_r) begin
      land_part_r  <= hdr_raddr_r[SLOT_W+:PART_W];
      land_index_r <= hdr_index_r;
      land_bank_r  <= hdr_bank_r;
    end
  end

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_hdr
    assign hdr_ren[lane] = hdr_read_r && (hdr_bank_r == 1'(lane));

    pbl_sram_2p #(
        .DEPTH(PAY_DEPTH),
        .WIDTH(HDR_W)
    ) u_hdr (
        .i_clk  (i_clk),
        .i_ren  (hdr_ren[lane]),
        .i_raddr(hdr_raddr_r),
        .o_rdata(hdr_rdata[lane]),
        .i_wen  (write_valid_r[lane]),
        .i_waddr({write_part_r[lane], write_slot_r[lane]}),
        .i_wdata(write_hdr_r[lane])
    );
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
  a_bypass_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> $onehot0(pay_hit));

  // An entry left in the bank is asked for in the cycle after its push at the
  // earliest, and read a cycle later, once the write stage has written it
  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_check
    a_refill_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hdr_read_r |-> !(write_valid_r[lane] &&
        ({write_part_r[lane], write_slot_r[lane]} == hdr_raddr_r)));
  end
`endif

endmodule
