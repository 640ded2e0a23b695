// =============================================================================
// pbl_l2_inq.sv
// Slice input queues, one per partition
// =============================================================================

module pbl_l2_inq
  import pbl_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Crossbar lanes
    input  logic       [SLICE_LANES-1:0] i_push_valid,
    input  xreq_flit_t [SLICE_LANES-1:0] i_push_flit,
    output logic       [   NUM_PART-1:0] o_req_credit,
    // Oldest unissued entry of each queue
    output logic       [   NUM_PART-1:0] o_head_valid,
    output xreq_hdr_t  [   NUM_PART-1:0] o_head_hdr,
    // Issue at T0, payload one cycle later
    input  logic                         i_issue_valid,
    input  logic       [     PART_W-1:0] i_issue_part,
    output logic       [   SECTOR_W-1:0] o_issue_data,
    // Pop and rewind from T4
    input  logic                         i_pop_valid,
    input  logic       [     PART_W-1:0] i_pop_part,
    input  logic                         i_rewind_valid,
    input  logic       [     PART_W-1:0] i_rewind_part,
    output logic       [   NUM_PART-1:0] o_nonempty
);

  localparam int SLOT_W = $clog2(PARTQ_DEPTH);
  localparam int CNT_W = SLOT_W + 1;
  localparam int PAY_DEPTH = NUM_PART * PARTQ_DEPTH;
  localparam int PAY_ADDR_W = PART_W + SLOT_W;

  logic [   NUM_PART-1:0][    SLOT_W-1:0] tail_all;
  logic [   NUM_PART-1:0][    SLOT_W-1:0] issue_slot_all;
  logic                                   same_part;
  logic [SLICE_LANES-1:0][PAY_ADDR_W-1:0] pay_waddr;
  logic [SLICE_LANES-1:0]                 pay_wen;
  logic [SLICE_LANES-1:0][  SECTOR_W-1:0] pay_rdata;
  logic [ PAY_ADDR_W-1:0]                 pay_raddr;
  logic [   NUM_PART-1:0]                 issue_bank;
  logic                                   read_bank_r;

  // ---------------------------------------------------------------------------
  // Per-partition queues
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PART; p++) begin : g_queue
    xreq_hdr_t                   hdr_r      [PARTQ_DEPTH];
    logic      [PARTQ_DEPTH-1:0] bank_r;
    logic      [     SLOT_W-1:0] head_r;
    logic      [     SLOT_W-1:0] tail_r;
    logic      [      CNT_W-1:0] count_r;
    logic      [      CNT_W-1:0] issued_r;
    logic                        push0;
    logic                        push1;
    logic      [     SLOT_W-1:0] slot0;
    logic      [     SLOT_W-1:0] slot1;
    logic                        pop;
    logic                        issue;
    logic                        rewind;
    logic      [     SLOT_W-1:0] issue_slot;

    assign push0      = i_push_valid[0] && (i_push_flit[0].hdr.part == PART_W'(p));
    assign push1      = i_push_valid[1] && (i_push_flit[1].hdr.part == PART_W'(p));
    assign slot0      = tail_r;
    assign slot1      = tail_r + SLOT_W'(push0);
    assign pop        = i_pop_valid && (i_pop_part == PART_W'(p));
    assign issue      = i_issue_valid && (i_issue_part == PART_W'(p));
    assign rewind     = i_rewind_valid && (i_rewind_part == PART_W'(p));
    assign issue_slot = head_r + SLOT_W'(issued_r);

    // Lane 0 is the older flit when both lanes target this queue
    always_ff @(posedge i_clk) begin
      if (push0) begin
        hdr_r[slot0]  <= i_push_flit[0].hdr;
        bank_r[slot0] <= 1'b0;
      end
      if (push1) begin
        hdr_r[slot1]  <= i_push_flit[1].hdr;
        bank_r[slot1] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r   <= '0;
        tail_r   <= '0;
        count_r  <= '0;
        issued_r <= '0;
      end else begin
        tail_r  <= tail_r + SLOT_W'(push0) + SLOT_W'(push1);
        count_r <= count_r + CNT_W'(push0) + CNT_W'(push1) - CNT_W'(pop);
        if (pop) head_r <= head_r + 1'b1;
        if (rewind) begin
          issued_r <= '0;
        end else begin
          issued_r <= issued_r + CNT_W'(issue) - CNT_W'(pop);
        end
      end
    end

    assign o_head_valid[p]   = (count_r > issued_r);
    assign o_head_hdr[p]     = hdr_r[issue_slot];
    assign o_nonempty[p]     = (count_r != '0);
    assign o_req_credit[p]   = pop;
    assign issue_bank[p]     = bank_r[issue_slot];

    assign tail_all[p]       = tail_r;
    assign issue_slot_all[p] = issue_slot;

`ifndef SYNTHESIS
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r + CNT_W'(push0) + CNT_W'(push1)) <= CNT_W'(PARTQ_DEPTH) + CNT_W'(pop));
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (issued_r != '0));
    a_issue_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> o_head_valid[p]);
    a_issue_not_rewound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && rewind));
    a_pop_not_rewound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pop && rewind));
`endif
  end

  // ---------------------------------------------------------------------------
  // Payload banks, one per lane
  // ---------------------------------------------------------------------------
  // Lane 1 lands one slot further when lane 0 targets the same queue
  assign same_part = i_push_valid[0] && (i_push_flit[0].hdr.part == i_push_flit[1].hdr.part);
  assign pay_waddr[0] = {i_push_flit[0].hdr.part, tail_all[i_push_flit[0].hdr.part]};
  assign pay_waddr[1] = {
    i_push_flit[1].hdr.part, tail_all[i_push_flit[1].hdr.part] + SLOT_W'(same_part)
  };
  assign pay_wen = i_push_valid;
  assign pay_raddr = {i_issue_part, issue_slot_all[i_issue_part]};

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
    if (i_issue_valid) read_bank_r <= issue_bank[i_issue_part];
  end

  assign o_issue_data = pay_rdata[read_bank_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_credit));
`endif

endmodule
