// =============================================================================
// pbl_l2_inq.sv
// Slice input queues, one per partition
// =============================================================================

module pbl_l2_inq
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 256
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Crossbar lanes
    input  logic       [       SLICE_LANES-1:0] i_push_valid,
    input  xreq_flit_t [       SLICE_LANES-1:0] i_push_flit,
    output logic       [          NUM_PART-1:0] o_req_credit,
    // Oldest unissued entry of each queue
    output logic       [          NUM_PART-1:0] o_head_valid,
    output xreq_hdr_t  [          NUM_PART-1:0] o_head_hdr,
    output logic       [          NUM_PART-1:0] o_head_clear,
    // Issue at T0, payload one cycle later
    input  logic                                i_issue_valid,
    input  logic       [            PART_W-1:0] i_issue_part,
    output logic       [          SECTOR_W-1:0] o_issue_data,
    // Other operation issued at T0 that uses a set (replay or walk)
    input  logic                                i_other_valid,
    input  logic       [$clog2(SLICE_SETS)-1:0] i_other_set,
    // Pop and rewind from T4
    input  logic                                i_pop_valid,
    input  logic       [            PART_W-1:0] i_pop_part,
    input  logic                                i_rewind_valid,
    input  logic       [            PART_W-1:0] i_rewind_part,
    output logic       [          NUM_PART-1:0] o_nonempty
);

  // Six head entries cover the four issued operations in T1 to T4, the one
  // issuing at T0 and the two-cycle refill from the header RAM, so one
  // partition can issue every cycle from a backlog.
  localparam int HEAD_DEPTH = 6;
  localparam int HEAD_W = $clog2(HEAD_DEPTH);
  localparam int HEAD_CNT_W = HEAD_W + 1;
  localparam int SLOT_W = $clog2(PARTQ_DEPTH);
  localparam int CNT_W = SLOT_W + 1;
  localparam int PAY_DEPTH = NUM_PART * PARTQ_DEPTH;
  localparam int PAY_ADDR_W = PART_W + SLOT_W;
  localparam int HDR_W = $bits(xreq_hdr_t);
  localparam int SET_W = $clog2(SLICE_SETS);

  logic      [   NUM_PART-1:0][    SLOT_W-1:0] tail_all;
  logic      [   NUM_PART-1:0][    SLOT_W-1:0] issue_slot_all;
  logic                                        same_part;
  logic      [SLICE_LANES-1:0][PAY_ADDR_W-1:0] pay_waddr;
  logic      [SLICE_LANES-1:0]                 pay_wen;
  logic      [SLICE_LANES-1:0][  SECTOR_W-1:0] pay_rdata;
  logic      [ PAY_ADDR_W-1:0]                 pay_raddr;
  logic      [   NUM_PART-1:0]                 issue_bank;
  logic                                        read_bank_r;

  logic      [   NUM_PART-1:0]                 refill_want;
  logic      [   NUM_PART-1:0]                 refill_grant;
  logic      [     PART_W-1:0]                 refill_part;
  logic                                        refill_any;
  logic      [   NUM_PART-1:0][    SLOT_W-1:0] refill_slot_all;
  logic      [   NUM_PART-1:0][    HEAD_W-1:0] refill_index_all;
  logic      [   NUM_PART-1:0]                 refill_bank_all;
  logic      [ PAY_ADDR_W-1:0]                 hdr_raddr;
  logic      [SLICE_LANES-1:0]                 hdr_ren;
  logic      [SLICE_LANES-1:0][     HDR_W-1:0] hdr_rdata;

  logic                                        issue_uses_set;
  logic      [      SET_W-1:0]                 issue_set;

  logic                                        land_valid_r;
  logic      [     PART_W-1:0]                 land_part_r;
  logic      [     HEAD_W-1:0]                 land_index_r;
  logic                                        land_bank_r;
  xreq_hdr_t                                   land_hdr;

  function automatic logic [HEAD_W-1:0] head_index(input logic [HEAD_W-1:0] base,
                                                   input logic [HEAD_CNT_W-1:0] offset);
    logic [HEAD_CNT_W:0] sum;
    sum = (HEAD_CNT_W + 1)'(base) + (HEAD_CNT_W + 1)'(offset);
    if (sum >= (HEAD_CNT_W + 1)'(HEAD_DEPTH)) sum = sum - (HEAD_CNT_W + 1)'(HEAD_DEPTH);
    return sum[HEAD_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-partition queues
  // ---------------------------------------------------------------------------
  // Each queue keeps its oldest entries, issued or not, in a window of head
  // flops. A push goes straight into the window while the queue has nothing
  // waiting in the header RAM, and older entries come back from the RAM in
  // order as the window drains.
  for (genvar p = 0; p < NUM_PART; p++) begin : g_queue
    xreq_hdr_t                   win_hdr_r     [HEAD_DEPTH];
    logic      [ HEAD_DEPTH-1:0] win_valid_r;
    logic      [     HEAD_W-1:0] win_first_r;
    logic      [ HEAD_CNT_W-1:0] win_count_r;
    logic      [     HEAD_W-1:0] issue_index_r;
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
    logic                        backlog;
    logic      [ HEAD_CNT_W-1:0] room;
    logic                        room_two;
    logic                        direct0;
    logic                        direct1;
    logic      [     HEAD_W-1:0] direct_index0;
    logic      [     HEAD_W-1:0] direct_index1;
    logic                        refill;
    logic                        land;
    logic      [     HEAD_W-1:0] next_index;
    logic      [      SET_W-1:0] next_set;
    logic                        next_token;
    logic                        clear_r;

    assign push0      = i_push_valid[0] && (i_push_flit[0].hdr.part == PART_W'(p));
    assign push1      = i_push_valid[1] && (i_push_flit[1].hdr.part == PART_W'(p));
    assign slot0      = tail_r;
    assign slot1      = tail_r + SLOT_W'(push0);
    assign pop        = i_pop_valid && (i_pop_part == PART_W'(p));
    assign issue      = i_issue_valid && (i_issue_part == PART_W'(p));
    assign rewind     = i_rewind_valid && (i_rewind_part == PART_W'(p));
    assign issue_slot = head_r + SLOT_W'(issued_r);

    always_ff @(posedge i_clk) begin
      if (push0) bank_r[slot0] <= 1'b0;
      if (push1) bank_r[slot1] <= 1'b1;
      if (direct0) win_hdr_r[direct_index0] <= i_push_flit[0].hdr;
      if (direct1) win_hdr_r[direct_index1] <= i_push_flit[1].hdr;
      if (land) win_hdr_r[land_index_r] <= land_hdr;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r        <= '0;
        tail_r        <= '0;
        count_r       <= '0;
        issued_r      <= '0;
        win_valid_r   <= '0;
        win_first_r   <= '0;
        win_count_r   <= '0;
        issue_index_r <= '0;
      end else begin
        tail_r  <= tail_r + SLOT_W'(push0) + SLOT_W'(push1);
        count_r <= count_r + CNT_W'(push0) + CNT_W'(push1) - CNT_W'(pop);
        if (pop) head_r <= head_r + 1'b1;
        if (rewind) begin
          issued_r <= '0;
        end else begin
          issued_r <= issued_r + CNT_W'(issue) - CNT_W'(pop);
        end

        // Window
        win_count_r <= win_count_r + HEAD_CNT_W'(direct0) + HEAD_CNT_W'(direct1) +
            HEAD_CNT_W'(refill) - HEAD_CNT_W'(pop);
        if (pop) begin
          win_first_r              <= head_index(win_first_r, HEAD_CNT_W'(1));
          win_valid_r[win_first_r] <= 1'b0;
        end
        if (direct0) win_valid_r[direct_index0] <= 1'b1;
        if (direct1) win_valid_r[direct_index1] <= 1'b1;
        if (land) win_valid_r[land_index_r] <= 1'b1;
        if (rewind) begin
          issue_index_r <= win_first_r;
        end else if (issue) begin
          issue_index_r <= head_index(issue_index_r, HEAD_CNT_W'(1));
        end
      end
    end

    // Window placement: lane 0 is the older flit, so lane 1 follows it into
    // the RAM whenever lane 0 of this queue had to go there
    assign backlog = (count_r != CNT_W'(win_count_r));
    assign room = HEAD_CNT_W'(HEAD_DEPTH) - win_count_r + HEAD_CNT_W'(pop);
    assign room_two = (room >= HEAD_CNT_W'(2));
    assign direct0 = push0 && !backlog && (room != '0);
    assign direct1 = push1 && !backlog && (push0 ? (direct0 && room_two) : (room != '0));
    assign direct_index0 = head_index(win_first_r, win_count_r);
    assign direct_index1 = head_index(win_first_r, win_count_r + HEAD_CNT_W'(direct0));

    // Refill from the header RAM
    assign refill_want[p] = backlog && ((win_count_r != HEAD_CNT_W'(HEAD_DEPTH)) || pop);
    assign refill = refill_grant[p];
    assign refill_slot_all[p] = head_r + SLOT_W'(win_count_r);
    assign refill_index_all[p] = head_index(win_first_r, win_count_r);
    assign refill_bank_all[p] = bank_r[refill_slot_all[p]];
    assign land = land_valid_r && (land_part_r == PART_W'(p));

    assign o_head_valid[p] = (issued_r < CNT_W'(HEAD_DEPTH)) && win_valid_r[issue_index_r];
    assign o_head_hdr[p] = win_hdr_r[issue_index_r];

    // Same-set check of the next cycle's head against the operation issued
    // now, registered so that T0 arbitrates on flops. The head of the next
    // cycle follows the window updates above, landing entry last.
    always_comb begin
      if (rewind) next_index = win_first_r;
      else if (issue) next_index = head_index(issue_index_r, HEAD_CNT_W'(1));
      else next_index = issue_index_r;
      next_set   = SET_W'(win_hdr_r[next_index].line);
      next_token = (win_hdr_r[next_index].kind == XREQ_TOKEN);
      if (direct0 && (direct_index0 == next_index)) begin
        next_set   = SET_W'(i_push_flit[0].hdr.line);
        next_token = (i_push_flit[0].hdr.kind == XREQ_TOKEN);
      end
      if (direct1 && (direct_index1 == next_index)) begin
        next_set   = SET_W'(i_push_flit[1].hdr.line);
        next_token = (i_push_flit[1].hdr.kind == XREQ_TOKEN);
      end
      if (land && (land_index_r == next_index)) begin
        next_set   = SET_W'(land_hdr.line);
        next_token = (land_hdr.kind == XREQ_TOKEN);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clear_r <= 1'b1;
      end else begin
        clear_r <= !issue_uses_set || next_token || (next_set != issue_set);
      end
    end

    assign o_head_clear[p] = clear_r;
    assign o_nonempty[p] = (count_r != '0);
    assign o_req_credit[p] = pop;
    assign issue_bank[p] = bank_r[issue_slot];

    assign tail_all[p] = tail_r;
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
    a_window_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(win_count_r) <= HEAD_DEPTH) && (CNT_W'(win_count_r) <= count_r));
    a_issued_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        CNT_W'(issued_r) <= CNT_W'(win_count_r));
    a_pop_from_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> win_valid_r[win_first_r]);
    a_land_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> !win_valid_r[land_index_r]);
    a_refill_has_backlog :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) refill |-> backlog);
`endif
  end

  // ---------------------------------------------------------------------------
  // Set of the operation issued at T0
  // ---------------------------------------------------------------------------
  // Tokens from a queue touch no set
  assign issue_uses_set = i_other_valid ||
      (i_issue_valid && (o_head_hdr[i_issue_part].kind != XREQ_TOKEN));
  assign issue_set = i_other_valid ? i_other_set : SET_W'(o_head_hdr[i_issue_part].line);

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
  // Header banks, one per lane
  // ---------------------------------------------------------------------------
  // Every header is written at its payload address. Only entries that found
  // the window full or a backlog ahead of them are read back, one per cycle.
  pbl_rr_arb #(
      .N(NUM_PART)
  ) u_refill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (refill_want),
      .i_advance  (1'b1),
      .o_grant    (refill_grant),
      .o_grant_idx(refill_part),
      .o_valid    (refill_any)
  );

  assign hdr_raddr = {refill_part, refill_slot_all[refill_part]};

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_hdr
    assign hdr_ren[lane] = refill_any && (refill_bank_all[refill_part] == 1'(lane));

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
      land_index_r <= refill_index_all[refill_part];
      land_bank_r  <= refill_bank_all[refill_part];
    end
  end

  assign land_hdr = xreq_hdr_t'(hdr_rdata[land_bank_r]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_credit));
  a_refill_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(refill_grant));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue_valid && i_other_valid));
`endif

endmodule
