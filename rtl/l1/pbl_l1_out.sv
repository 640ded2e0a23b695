// =============================================================================
// pbl_l1_out.sv
// L1 outbound flits, store and atomic tracking
// =============================================================================

module pbl_l1_out
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Store data slots, copied from P3 and freed at the last flit
    input  logic                          i_slot_wr,
    input  logic       [      SLOT_W-1:0] i_slot_wr_idx,
    input  logic       [ SLOT_DATA_W-1:0] i_slot_wdata,
    output logic                          o_slot_release,
    // Store and atomic table allocation from P1
    output logic       [ STORE_IDX_W-1:0] o_store_free_idx,
    input  logic                          i_store_alloc,
    input  logic       [  NUM_SECTOR-1:0] i_store_sectors,
    input  logic       [       GEN_W-1:0] i_store_gen,
    output logic                          o_store_release,
    output logic       [ATOMIC_IDX_W-1:0] o_atomic_free_idx,
    input  logic                          i_atomic_alloc,
    input  logic                          i_atomic_64,
    output logic                          o_atomic_release,
    input  logic       [      WARP_W-1:0] i_alloc_warp,
    input  logic       [   REQ_TAG_W-1:0] i_alloc_tag,
    input  logic                          i_alloc_phase,
    // Outbound queue producers
    input  logic                          i_enq_valid,
    input  l1_outq_t                      i_enq,
    output logic                          o_pop,
    // Crossbar
    output logic                          o_xreq_valid,
    output xreq_flit_t                    o_xreq,
    input  logic                          i_xreq_credit,
    input  logic                          i_xrsp_valid,
    input  xrsp_flit_t                    i_xrsp,
    // Progress to the fence engine
    output logic                          o_store_acked,
    output logic       [       GEN_W-1:0] o_store_acked_gen,
    output logic                          o_tok_answer,
    output logic       [      WARP_W-1:0] o_tok_answer_warp,
    // Responses
    output logic                          o_store_rsp_valid,
    output l1_rsp_t                       o_store_rsp,
    input  logic                          i_store_rsp_grant,
    output logic                          o_atomic_rsp_valid,
    output l1_rsp_t                       o_atomic_rsp,
    input  logic                          i_atomic_rsp_grant,
    output logic                          o_idle
);

  localparam int QUEUE_PTR_W = $clog2(OUTQ_DEPTH);
  localparam int QUEUE_CNT_W = QUEUE_PTR_W + 1;
  localparam int CREDIT_W = $clog2(XBAR_IN_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Outbound queue
  // ---------------------------------------------------------------------------
  l1_outq_t   [  OUTQ_DEPTH-1:0] queue_r;
  logic       [ QUEUE_PTR_W-1:0] queue_wr_r;
  logic       [ QUEUE_PTR_W-1:0] queue_rd_r;
  logic       [ QUEUE_CNT_W-1:0] queue_cnt_r;
  logic       [  NUM_SECTOR-1:0] sent_r;
  logic                          data_ok_r;
  logic                          slot_release_r;
  logic                          store_release_r;
  logic                          atomic_release_r;
  logic                          xreq_valid_r;
  xreq_flit_t                    xreq_r;

  logic                          queue_push;
  l1_outq_t                      queue_push_entry;
  l1_outq_t                      head;
  logic                          head_valid;
  logic                          needs_data;
  logic       [  NUM_SECTOR-1:0] remaining;
  logic       [SECTOR_IDX_W-1:0] cur_sector;
  logic       [  NUM_SECTOR-1:0] cur_onehot;
  logic                          last_flit;
  logic                          credit_avail;
  logic       [    CREDIT_W-1:0] credit_count;
  logic                          send;
  logic                          pop;
  logic                          head_from_push;
  logic       [ QUEUE_PTR_W-1:0] queue_rd_inc;
  logic       [      SLOT_W-1:0] slot_raddr;
  logic       [ SLOT_DATA_W-1:0] slot_rdata;
  logic       [      LINE_W-1:0] row_data;
  logic       [  LINE_BYTES-1:0] row_mask;
  xreq_flit_t                    flit;

  assign head             = queue_r[queue_rd_r];
  assign head_valid       = (queue_cnt_r != '0);
  assign queue_rd_inc     = queue_rd_r + 1'b1;

  // Room for every entry was reserved when its operation was admitted.
  assign queue_push       = i_enq_valid;
  assign queue_push_entry = i_enq;

  // ---------------------------------------------------------------------------
  // Sender
  // ---------------------------------------------------------------------------
  assign needs_data       = (head.kind == XREQ_STORE) || (head.kind == XREQ_ATOMIC);
  assign remaining        = head.sector_mask & ~sent_r;

  always_comb begin
    cur_sector = '0;
    for (int sec = NUM_SECTOR - 1; sec >= 0; sec--) begin
      if (remaining[sec]) cur_sector = SECTOR_IDX_W'(sec);
    end
  end

  assign cur_onehot     = NUM_SECTOR'(1) << cur_sector;
  assign last_flit      = (head.kind != XREQ_STORE) || ((remaining & ~cur_onehot) == '0);
  assign send           = head_valid && credit_avail && (!needs_data || data_ok_r);
  assign pop            = send && last_flit;
  assign o_pop          = pop;
  assign head_from_push = (queue_cnt_r == '0) || (pop && (queue_cnt_r == QUEUE_CNT_W'(1)));

  // Read the slot of the entry that will be the head next cycle, including one
  // pushed into an empty queue, so a store leaves without a bubble.
  always_comb begin
    if (head_from_push) begin
      slot_raddr = queue_push_entry.slot;
    end else if (pop) begin
      slot_raddr = queue_r[queue_rd_inc].slot;
    end else begin
      slot_raddr = head.slot;
    end
  end

  pbl_credit #(
      .MAX_CREDIT(XBAR_IN_DEPTH)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (send),
      .i_return(i_xreq_credit),
      .o_avail (credit_avail),
      .o_count (credit_count)
  );

  pbl_sram_2p #(
      .DEPTH(NUM_SLOT),
      .WIDTH(SLOT_DATA_W)
  ) u_slot_data (
      .i_clk  (i_clk),
      .i_ren  (1'b1),
      .i_raddr(slot_raddr),
      .o_rdata(slot_rdata),
      .i_wen  (i_slot_wr),
      .i_waddr(i_slot_wr_idx),
      .i_wdata(i_slot_wdata)
  );

  assign row_data = slot_rdata[LINE_W-1:0];
  assign row_mask = slot_rdata[LINE_W+:LINE_BYTES];

  always_comb begin
    flit                 = '0;
    flit.hdr.kind        = head.kind;
    flit.hdr.txn         = head.txn;
    flit.hdr.scope       = head.scope;
    flit.hdr.hc          = head.hc;
    flit.hdr.line        = head.line;
    flit.hdr.sector_mask = head.sector_mask;
    flit.hdr.amo_op      = head.amo_op;
    flit.hdr.amo_64      = head.amo_64;
    flit.hdr.token       = TOKEN_SYS_ACQ;
    if (head.kind == XREQ_STORE) begin
      flit.hdr.sector_mask = cur_onehot;
      flit.hdr.byte_mask   = row_mask[cur_sector*SECTOR_BYTES+:SECTOR_BYTES];
      flit.data            = row_data[cur_sector*SECTOR_W+:SECTOR_W];
    end else if (head.kind == XREQ_ATOMIC) begin
      flit.hdr.byte_mask = head.amo_bytes;
      flit.data          = {{(SECTOR_W - 2 * WORD_W) {1'b0}}, row_data[2*WORD_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r     <= '0;
      queue_rd_r     <= '0;
      queue_cnt_r    <= '0;
      sent_r         <= '0;
      data_ok_r      <= 1'b0;
      slot_release_r <= 1'b0;
      xreq_valid_r   <= 1'b0;
    end else begin
      if (queue_push) queue_wr_r <= queue_wr_r + 1'b1;
      if (pop) queue_rd_r <= queue_rd_inc;
      queue_cnt_r <= queue_cnt_r + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(pop);

      if (pop) begin
        sent_r <= '0;
      end else if (send) begin
        sent_r <= sent_r | cur_onehot;
      end
      data_ok_r <= head_from_push ? queue_push : (pop ? (queue_cnt_r >= QUEUE_CNT_W'(2)) : head_valid);

      slot_release_r <= pop && needs_data;

      xreq_valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) queue_r[queue_wr_r] <= queue_push_entry;
    if (send) xreq_r <= flit;
  end

  assign o_xreq_valid   = xreq_valid_r;
  assign o_xreq         = xreq_r;
  assign o_slot_release = slot_release_r;

  // ---------------------------------------------------------------------------
  // Store table
  // ---------------------------------------------------------------------------
  logic [  NUM_STORE-1:0]                 store_valid_r;
  logic [  NUM_STORE-1:0]                 store_done_r;
  logic [  NUM_STORE-1:0][    WARP_W-1:0] store_warp_r;
  logic [  NUM_STORE-1:0][ REQ_TAG_W-1:0] store_tag_r;
  logic [  NUM_STORE-1:0][SECTOR_IDX_W:0] store_left_r;
  logic [  NUM_STORE-1:0][     GEN_W-1:0] store_gen_r;
  logic [  NUM_STORE-1:0]                 store_err_r;
  logic [STORE_IDX_W-1:0]                 store_rsp_idx;
  logic [STORE_IDX_W-1:0]                 ack_idx;
  logic                                   ack_valid;
  logic [ SECTOR_IDX_W:0]                 store_count;
  logic                                   store_free_present;

  assign ack_valid = i_xrsp_valid && (i_xrsp.hdr.kind == XRSP_ACK);
  assign ack_idx   = i_xrsp.hdr.txn[STORE_IDX_W-1:0];

  always_comb begin
    store_count = '0;
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      store_count = store_count + (SECTOR_IDX_W + 1)'(i_store_sectors[sec]);
    end
    store_free_present = 1'b0;
    o_store_free_idx   = '0;
    o_store_rsp_valid  = 1'b0;
    store_rsp_idx      = '0;
    for (int idx = NUM_STORE - 1; idx >= 0; idx--) begin
      if (!store_valid_r[idx]) begin
        store_free_present = 1'b1;
        o_store_free_idx   = STORE_IDX_W'(idx);
      end
      if (store_done_r[idx]) begin
        o_store_rsp_valid = 1'b1;
        store_rsp_idx     = STORE_IDX_W'(idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_valid_r   <= '0;
      store_done_r    <= '0;
      store_release_r <= 1'b0;
    end else begin
      store_release_r <= o_store_rsp_valid && i_store_rsp_grant;
      if (ack_valid && (store_left_r[ack_idx] == (SECTOR_IDX_W + 1)'(1)))
        store_done_r[ack_idx] <= 1'b1;
      if (o_store_rsp_valid && i_store_rsp_grant) begin
        store_valid_r[store_rsp_idx] <= 1'b0;
        store_done_r[store_rsp_idx]  <= 1'b0;
      end
      if (i_store_alloc) store_valid_r[o_store_free_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_valid) begin
      store_left_r[ack_idx] <= store_left_r[ack_idx] - 1'b1;
      if (i_xrsp.hdr.err != ERR_NONE) store_err_r[ack_idx] <= 1'b1;
    end
    if (i_store_alloc) begin
      store_warp_r[o_store_free_idx] <= i_alloc_warp;
      store_tag_r[o_store_free_idx]  <= i_alloc_tag;
      store_left_r[o_store_free_idx] <= store_count;
      store_gen_r[o_store_free_idx]  <= i_store_gen;
      store_err_r[o_store_free_idx]  <= 1'b0;
    end
  end

  assign o_store_release      = store_release_r;
  assign o_store_acked        = ack_valid && (store_left_r[ack_idx] == (SECTOR_IDX_W + 1)'(1));
  assign o_store_acked_gen    = store_gen_r[ack_idx];

  assign o_store_rsp.rsp.op   = SM_STORE;
  assign o_store_rsp.rsp.warp = store_warp_r[store_rsp_idx];
  assign o_store_rsp.rsp.tag  = store_tag_r[store_rsp_idx];
  assign o_store_rsp.rsp.err  = store_err_r[store_rsp_idx] ? ERR_DATA : ERR_NONE;
  assign o_store_rsp.rsp.data = '0;
  assign o_store_rsp.counted  = 1'b0;
  assign o_store_rsp.phase    = 1'b0;

  // ---------------------------------------------------------------------------
  // Atomic table
  // ---------------------------------------------------------------------------
  logic [  NUM_ATOMIC-1:0]                atomic_valid_r;
  logic [  NUM_ATOMIC-1:0]                atomic_done_r;
  logic [  NUM_ATOMIC-1:0][   WARP_W-1:0] atomic_warp_r;
  logic [  NUM_ATOMIC-1:0][REQ_TAG_W-1:0] atomic_tag_r;
  logic [  NUM_ATOMIC-1:0]                atomic_phase_r;
  logic [  NUM_ATOMIC-1:0]                atomic_64_r;
  logic [  NUM_ATOMIC-1:0][   WORD_W-1:0] atomic_old_r;
  logic [  NUM_ATOMIC-1:0]                atomic_err_r;
  logic [ATOMIC_IDX_W-1:0]                atomic_rsp_idx;
  logic [ATOMIC_IDX_W-1:0]                amo_idx;
  logic                                   amo_valid;
  logic [      WORD_W-1:0]                old_value;
  logic                                   atomic_free_present;

  assign amo_valid = i_xrsp_valid && (i_xrsp.hdr.kind == XRSP_ATOMIC);
  assign amo_idx   = i_xrsp.hdr.txn[ATOMIC_IDX_W-1:0];

  always_comb begin
    atomic_free_present = 1'b0;
    o_atomic_free_idx   = '0;
    o_atomic_rsp_valid  = 1'b0;
    atomic_rsp_idx      = '0;
    for (int idx = NUM_ATOMIC - 1; idx >= 0; idx--) begin
      if (!atomic_valid_r[idx]) begin
        atomic_free_present = 1'b1;
        o_atomic_free_idx   = ATOMIC_IDX_W'(idx);
      end
      if (atomic_done_r[idx]) begin
        o_atomic_rsp_valid = 1'b1;
        atomic_rsp_idx     = ATOMIC_IDX_W'(idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomic_valid_r   <= '0;
      atomic_done_r    <= '0;
      atomic_release_r <= 1'b0;
    end else begin
      atomic_release_r <= o_atomic_rsp_valid && i_atomic_rsp_grant;
      if (amo_valid) atomic_done_r[amo_idx] <= 1'b1;
      if (o_atomic_rsp_valid && i_atomic_rsp_grant) begin
        atomic_valid_r[atomic_rsp_idx] <= 1'b0;
        atomic_done_r[atomic_rsp_idx]  <= 1'b0;
      end
      if (i_atomic_alloc) atomic_valid_r[o_atomic_free_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (amo_valid) begin
      atomic_old_r[amo_idx] <= i_xrsp.data[WORD_W-1:0];
      atomic_err_r[amo_idx] <= (i_xrsp.hdr.err != ERR_NONE);
    end
    if (i_atomic_alloc) begin
      atomic_warp_r[o_atomic_free_idx]  <= i_alloc_warp;
      atomic_tag_r[o_atomic_free_idx]   <= i_alloc_tag;
      atomic_phase_r[o_atomic_free_idx] <= i_alloc_phase;
      atomic_64_r[o_atomic_free_idx]    <= i_atomic_64;
    end
  end

  assign o_atomic_release = atomic_release_r;

  assign old_value = atomic_64_r[atomic_rsp_idx] ? atomic_old_r[atomic_rsp_idx]
                                         : {32'b0, atomic_old_r[atomic_rsp_idx][31:0]};

  assign o_atomic_rsp.rsp.op = SM_ATOMIC;
  assign o_atomic_rsp.rsp.warp = atomic_warp_r[atomic_rsp_idx];
  assign o_atomic_rsp.rsp.tag = atomic_tag_r[atomic_rsp_idx];
  assign o_atomic_rsp.rsp.err = atomic_err_r[atomic_rsp_idx] ? ERR_DATA : ERR_NONE;
  assign o_atomic_rsp.rsp.data = {{(LINE_W - WORD_W) {1'b0}}, old_value};
  assign o_atomic_rsp.counted = 1'b1;
  assign o_atomic_rsp.phase = atomic_phase_r[atomic_rsp_idx];

  // ---------------------------------------------------------------------------
  // Token answers
  // ---------------------------------------------------------------------------
  assign o_tok_answer = i_xrsp_valid && (i_xrsp.hdr.kind == XRSP_TOKEN);
  assign o_tok_answer_warp = i_xrsp.hdr.txn[WARP_W-1:0];

  assign o_idle = (queue_cnt_r == '0) && !xreq_valid_r && (store_valid_r == '0) &&
      (atomic_valid_r == '0) && (credit_count == CREDIT_W'(XBAR_IN_DEPTH)) && !slot_release_r &&
      !store_release_r && !atomic_release_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_q_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> (queue_cnt_r != QUEUE_CNT_W'(OUTQ_DEPTH)));
  a_slot_copy_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_slot_wr && head_valid && needs_data) |-> (i_slot_wr_idx != head.slot));
  a_store_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_alloc |-> store_free_present);
  a_atomic_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_atomic_alloc |-> atomic_free_present);
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_valid |-> (store_valid_r[ack_idx] && !store_done_r[ack_idx] && (store_left_r[ack_idx] != '0)));
  a_amo_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      amo_valid |-> (atomic_valid_r[amo_idx] && !atomic_done_r[amo_idx]));
  a_store_has_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid && (head.kind == XREQ_STORE)) |-> (head.sector_mask != '0));
  a_data_slot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (send && !pop) |=> (queue_rd_r == $past(
      queue_rd_r
  )));
`endif

endmodule
