// =============================================================================
// pbl_l1_pipe.sv
// L1 tag pipeline from request select to response
// =============================================================================

module pbl_l1_pipe
  import pbl_pkg::*;
  import pbl_l1_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // SM requests
    input  logic                          i_sm_req_valid,
    input  sm_req_t                       i_sm_req,
    output logic                          o_sm_req_ready,
    output logic                          o_init_done,
    // Carveout
    input  logic       [     CARVE_W-1:0] i_carveout,
    input  logic                          i_quiesced,
    output logic       [      L1_WAY_W:0] o_carve_ways,
    // Fence engine
    input  logic       [    NUM_WARP-1:0] i_phase,
    input  logic                          i_release_ok,
    output logic                          o_acc_load,
    output logic                          o_acc_store,
    output logic                          o_fence_offer,
    output logic                          o_store_p3,
    output logic       [      WARP_W-1:0] o_store_p3_warp,
    output logic                          o_store_p3_phase,
    input  logic       [     EPOCH_W-1:0] i_epoch,
    input  logic                          i_bump,
    // Outbound side and tables
    input  logic       [       GEN_W-1:0] i_cur_gen,
    output logic                          o_slot_wr,
    output logic       [      SLOT_W-1:0] o_slot_wr_idx,
    output logic       [ SLOT_DATA_W-1:0] o_slot_wdata,
    input  logic                          i_slot_release,
    input  logic       [ STORE_IDX_W-1:0] i_store_free_idx,
    output logic                          o_store_alloc,
    output logic       [  NUM_SECTOR-1:0] o_store_sectors,
    output logic       [       GEN_W-1:0] o_store_gen,
    input  logic                          i_store_release,
    input  logic       [ATOMIC_IDX_W-1:0] i_atomic_free_idx,
    output logic                          o_atomic_alloc,
    output logic                          o_atomic_64,
    input  logic                          i_atomic_release,
    output logic       [      WARP_W-1:0] o_alloc_warp,
    output logic       [   REQ_TAG_W-1:0] o_alloc_tag,
    output logic                          o_alloc_phase,
    output logic                          o_enq_valid,
    output l1_outq_t                      o_enq,
    input  logic                          i_outq_pop,
    input  logic                          i_tok_valid,
    input  logic       [      WARP_W-1:0] i_tok_warp,
    output logic                          o_tok_ready,
    // MSHRs
    output logic       [ LINE_ADDR_W-1:0] o_lu_line,
    output logic       [  NUM_SECTOR-1:0] o_lu_mask,
    input  logic       [    L1_MSHRS-1:0] i_lu_match,
    input  logic                          i_lu_open_valid,
    input  logic       [  MSHR_IDX_W-1:0] i_lu_open_idx,
    input  logic                          i_lu_subset,
    input  logic       [    L1_MSHRS-1:0] i_mshr_open,
    input  logic       [    L1_MSHRS-1:0] i_mshr_complete,
    input  logic       [    L1_MSHRS-1:0] i_mshr_full,
    input  logic                          i_mshr_free_valid,
    input  logic       [  MSHR_IDX_W-1:0] i_mshr_free_idx,
    input  logic       [    MSHR_IDX_W:0] i_mshr_free_cnt,
    output logic                          o_alloc_valid,
    output logic       [  MSHR_IDX_W-1:0] o_alloc_idx,
    output logic       [ LINE_ADDR_W-1:0] o_alloc_line,
    output logic                          o_merge_valid,
    output logic       [  MSHR_IDX_W-1:0] o_merge_idx,
    output l1_target_t                    o_target,
    output logic       [    L1_MSHRS-1:0] o_close_mask,
    input  logic                          i_inst_valid,
    input  logic       [  MSHR_IDX_W-1:0] i_inst_idx,
    input  logic       [ LINE_ADDR_W-1:0] i_inst_line,
    input  logic       [  NUM_SECTOR-1:0] i_inst_mask,
    output logic                          o_inst_pop,
    output logic                          o_inst_rd,
    output logic       [  MSHR_IDX_W-1:0] o_inst_rd_idx,
    input  logic       [      LINE_W-1:0] i_inst_rdata,
    output logic                          o_inst_done,
    output logic       [  MSHR_IDX_W-1:0] o_inst_done_idx,
    // Line state
    output logic       [     L1_WAYS-1:0] o_way_clear,
    output logic                          o_open_valid,
    output logic       [    L1_SET_W-1:0] o_open_set,
    output logic       [    L1_WAY_W-1:0] o_open_way,
    output logic       [    L1_SET_W-1:0] o_rd_set,
    input  logic       [     L1_WAYS-1:0] i_rd_valid,
    input  way_epoch_t                    i_rd_epoch,
    // Data array
    output logic       [  NUM_SECTOR-1:0] o_data_rd,
    output logic       [  NUM_SECTOR-1:0] o_data_wr,
    output logic       [    L1_WAY_W-1:0] o_data_way,
    output logic       [    L1_SET_W-1:0] o_data_set,
    output logic       [      LINE_W-1:0] o_data_wdata,
    input  logic       [      LINE_W-1:0] i_data_rdata,
    // Hit and error responses into the response buffer
    output logic                          o_rsp_valid,
    output l1_rsp_t                       o_rsp,
    input  logic                          i_rsp_release,
    output logic                          o_idle
);

  localparam int SLOT_CNT_W = SLOT_W + 1;
  localparam int STORE_USE_W = STORE_IDX_W + 1;
  localparam int ATOMIC_USE_W = ATOMIC_IDX_W + 1;

  typedef logic [TAG_ENTRY_W-1:0] tag_entry_t;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  logic                          p1_valid_r;
  l1_op_t                        p1_op_r;
  logic                          p2_valid_r;
  l1_op_t                        p2_op_r;
  logic                          p3_valid_r;
  l1_op_t                        p3_op_r;
  logic                          p3_present_r;
  logic                          p3_hit_r;
  logic       [    L1_WAY_W-1:0] p3_way_r;
  logic       [  NUM_SECTOR-1:0] p3_sectors_r;
  logic                          p3_use_rr_r;
  logic       [    L1_MSHRS-1:0] p3_match_r;
  logic       [    L1_MSHRS-1:0] p3_cand_r;
  logic       [  MSHR_IDX_W-1:0] p3_cand_idx_r;
  logic                          p4_valid_r;
  logic                          p4_rsp_valid_r;
  sm_op_e                        p4_sm_op_r;
  logic       [      WARP_W-1:0] p4_warp_r;
  logic       [   REQ_TAG_W-1:0] p4_tag_r;
  logic                          p4_phase_r;
  err_e                          p4_err_r;
  logic                          p4_counted_r;
  logic                          p4_merge_r;
  logic       [  NUM_SECTOR-1:0] p4_wr_sectors_r;
  logic       [    L1_WAY_W-1:0] p4_way_r;
  logic       [    L1_SET_W-1:0] p4_set_r;
  logic                          enq_valid_r;
  l1_outq_t                      enq_r;

  logic                          p3_enq;
  logic                          p3_needs_rsp;

  // Reservations taken at P0
  logic                          bubble_r;
  logic       [  OUTQ_CNT_W-1:0] outq_resv_r;
  logic       [   RSP_CNT_W-1:0] rsp_resv_r;
  logic       [      SLOT_W-1:0] slot_wr_r;
  logic       [  SLOT_CNT_W-1:0] slot_cnt_r;
  logic       [ STORE_USE_W-1:0] store_used_r;
  logic       [ATOMIC_USE_W-1:0] atomic_used_r;
  logic       [       GEN_W-1:0] p1_gen_r;

  // Line state
  logic       [     CARVE_W-1:0] carve_r;
  logic       [      L1_WAY_W:0] carve_ways;
  logic       [    L1_WAY_W-1:0] rr_r;
  logic       [    L1_SET_W-1:0] init_cnt_r;
  logic                          init_done_r;

  // Tag RAM
  tag_entry_t [     L1_WAYS-1:0] tag_rdata;
  logic       [     L1_WAYS-1:0] tag_wen;
  logic       [    L1_SET_W-1:0] tag_waddr;
  tag_entry_t                    tag_wdata;
  logic                          last_wr_valid_r;
  logic       [    L1_SET_W-1:0] last_wr_set_r;
  logic       [    L1_WAY_W-1:0] last_wr_way_r;
  tag_entry_t                    last_wr_entry_r;

  // ---------------------------------------------------------------------------
  // P0 request decode
  // ---------------------------------------------------------------------------
  sm_req_t                       req;
  logic       [ LINE_ADDR_W-1:0] req_line;
  logic       [  NUM_SECTOR-1:0] req_store_sectors;
  logic       [  NUM_SECTOR-1:0] req_store_full;
  logic                          req_store_merge;
  logic       [SECTOR_IDX_W-1:0] req_amo_sector;
  logic       [SECTOR_BYTES-1:0] req_amo_bytes;
  logic                          req_misaligned;
  logic                          req_fp;
  logic                          req_scope_bad;
  logic                          req_malformed;
  logic                          req_resource_ok;
  logic                          load_res_ok;
  logic                          store_res_ok;
  logic                          atomic_res_ok;
  logic                          port_free;
  logic                          req_needs_outq;
  logic                          req_needs_rsp;
  logic       [             1:0] loads_inflight;
  logic                          mshr_ok;
  logic                          outq_ok;
  logic                          rsp_ok;
  logic                          slot_ok;
  logic                          store_ok;
  logic                          atomic_ok;
  logic                          fence_cond;
  logic                          fence_checked;
  logic                          p1_slot;
  logic       [      SLOT_W-1:0] slot_next;
  logic       [  SLOT_CNT_W-1:0] slot_used;
  logic       [ STORE_USE_W-1:0] store_used;
  logic       [ATOMIC_USE_W-1:0] atomic_used;
  logic                          slot_write;
  logic                          accept;
  logic                          slot_free;
  logic                          sel_inst;
  logic                          sel_tok;
  l1_op_t                        req_op;
  l1_op_t                        inst_op;
  l1_op_t                        tok_op;

  assign req = i_sm_req;
  assign req_line = req.addr[PA_W-1:LINE_OFF_W];
  assign req_amo_sector = req.addr[LINE_OFF_W-1:SECTOR_OFF_W];
  assign req_misaligned = req.amo_64 ? (req.addr[2:0] != '0) : (req.addr[1:0] != '0);
  assign req_fp = (req.amo_op == AMO_FADD32) || (req.amo_op == AMO_FADD16X2);
  assign req_amo_bytes  = req.amo_64 ? (SECTOR_BYTES'(8'hff) << {req.addr[4:3], 3'b000})
                                     : (SECTOR_BYTES'(4'hf) << {req.addr[4:2], 2'b00});

  always_comb begin
    for (int sec = 0; sec < NUM_SECTOR; sec++) begin
      req_store_sectors[sec] = (req.byte_mask[sec*SECTOR_BYTES+:SECTOR_BYTES] != '0);
      req_store_full[sec]    = (req.byte_mask[sec*SECTOR_BYTES+:SECTOR_BYTES] == '1);
    end
  end

  // A store that covers part of a sector may have to merge in P4.
  assign req_store_merge = (req.op == SM_STORE) && ((req_store_sectors & ~req_store_full) != '0);

  assign req_scope_bad   = (req.scope == scope_e'(2'd3));

  always_comb begin
    req_malformed = req_scope_bad;
    case (req.op)
      SM_LOAD:  req_malformed = req_malformed || (req.sector_mask == '0);
      SM_STORE: req_malformed = req_malformed || (req.byte_mask == '0);
      SM_ATOMIC: begin
        req_malformed = req_malformed || req_misaligned || (req_fp && req.amo_64) ||
            (req.amo_op > AMO_FADD16X2);
      end
      default:  req_malformed = req_malformed;
    endcase
  end

  // Admission from registered counts only. Every load may allocate, so one MSHR
  // is held back for each load in P1 to P3. Every load may also miss or hit, so
  // it holds both an outbound entry and a response entry until P3 decides.
  assign loads_inflight = 2'(p1_valid_r && (p1_op_r.op == OP_LOAD)) +
      2'(p2_valid_r && (p2_op_r.op == OP_LOAD)) + 2'(p3_valid_r && (p3_op_r.op == OP_LOAD));
  assign mshr_ok = (i_mshr_free_cnt > (MSHR_IDX_W + 1)'(loads_inflight));
  assign outq_ok = (outq_resv_r != OUTQ_CNT_W'(OUTQ_DEPTH));
  assign rsp_ok = (rsp_resv_r != RSP_CNT_W'(RSP_DEPTH));
  assign slot_ok = (slot_used != SLOT_CNT_W'(NUM_SLOT));
  assign store_ok = (store_used != STORE_USE_W'(NUM_STORE));
  assign atomic_ok = (atomic_used != ATOMIC_USE_W'(NUM_ATOMIC));
  assign fence_checked = (req.op == SM_FENCE) && !req_scope_bad;
  assign fence_cond = (req.fence == FENCE_ACQ) || (req.scope == SCOPE_CTA) || i_release_ok;

  assign req_needs_rsp = req_malformed || (req.op == SM_LOAD);
  assign req_needs_outq = !req_malformed && (req.op != SM_FENCE);

  // Ready does not wait for the malformed decode, whose byte-mask reduction is
  // too deep for the SM port. A load, store or atomic also holds what a
  // malformed one needs (a response entry), so only a fence checks the scope.
  // A fence is not checked for a fence of its warp in progress, because the SM
  // issues nothing on a warp until its fence is answered. The fence engine
  // asserts that rule.
  assign load_res_ok = mshr_ok && outq_ok && rsp_ok;
  assign store_res_ok = outq_ok && slot_ok && store_ok && rsp_ok;
  assign atomic_res_ok = outq_ok && slot_ok && atomic_ok && rsp_ok;

  always_comb begin
    case (req.op)
      SM_LOAD:   req_resource_ok = load_res_ok;
      SM_STORE:  req_resource_ok = store_res_ok;
      SM_ATOMIC: req_resource_ok = atomic_res_ok;
      default:   req_resource_ok = req_scope_bad ? rsp_ok : fence_cond;
    endcase
  end

  // Installs, then tokens, then the SM. The slot after a merging store is left
  // empty for its write-back.
  assign slot_free      = init_done_r && !bubble_r && !i_quiesced;
  assign sel_inst       = slot_free && i_inst_valid;
  assign sel_tok        = slot_free && !i_inst_valid && i_tok_valid && outq_ok;
  assign port_free      = slot_free && !i_inst_valid && !i_tok_valid;
  assign o_sm_req_ready = port_free && req_resource_ok && i_rst_n;
  assign accept         = i_sm_req_valid && o_sm_req_ready;
  assign o_inst_pop     = sel_inst;
  assign o_tok_ready    = sel_tok;

  always_comb begin
    req_op = '0;
    req_op.op          = req_malformed ? OP_MALFORMED :
        (req.op == SM_STORE) ? OP_STORE : (req.op == SM_ATOMIC) ? OP_ATOMIC : OP_LOAD;
    req_op.sm_op = req.op;
    req_op.warp = req.warp;
    req_op.tag = req.tag;
    req_op.phase = i_phase[req.warp];
    req_op.scope = req.scope;
    req_op.hc = req.hc;
    req_op.line = req_line;
    req_op.sector_mask = (req.op == SM_STORE) ? req_store_sectors :
        (req.op == SM_ATOMIC) ? (NUM_SECTOR'(1) << req_amo_sector) : req.sector_mask;
    req_op.slot = slot_next;
    req_op.amo_bytes = req_amo_bytes;
    req_op.amo_op = req.amo_op;
    req_op.amo_64 = req.amo_64;
    req_op.merge = req_store_merge && !req_malformed;

    inst_op = '0;
    inst_op.op = OP_INSTALL;
    inst_op.line = i_inst_line;
    inst_op.sector_mask = i_inst_mask;
    inst_op.mshr = i_inst_idx;

    tok_op = '0;
    tok_op.op = OP_TOKEN;
    tok_op.warp = i_tok_warp;
    tok_op.scope = SCOPE_SYS;
  end

  // Acceptance side effects
  // Fences wait for loads and atomics by op, so a malformed one still counts.
  // Each output repeats the ready terms of its own ops.
  assign o_acc_load = i_sm_req_valid && port_free &&
      (((req.op == SM_LOAD) && load_res_ok) || ((req.op == SM_ATOMIC) && atomic_res_ok));
  assign o_acc_store = i_sm_req_valid && port_free && (req.op == SM_STORE) && store_res_ok &&
      !req_scope_bad && (req.byte_mask != '0);
  assign o_fence_offer = i_sm_req_valid && port_free && fence_checked && fence_cond;

  // Store and atomic table entries are taken in P1, from registers, and the
  // tables return the index for P2.
  assign o_store_alloc = p1_valid_r && (p1_op_r.op == OP_STORE);
  assign o_store_sectors = p1_op_r.sector_mask;
  assign o_store_gen = p1_gen_r;
  assign o_atomic_alloc = p1_valid_r && (p1_op_r.op == OP_ATOMIC);
  assign o_atomic_64 = p1_op_r.amo_64;
  assign o_alloc_warp = p1_op_r.warp;
  assign o_alloc_tag = p1_op_r.tag;
  assign o_alloc_phase = p1_op_r.phase;

  // Slots and table entries are counted when their operation is in P1, to keep
  // the counters off the SM request path. P0 adds the operation in P1 to every
  // count it checks, so admission is the same as counting at acceptance.
  assign p1_slot = o_store_alloc || o_atomic_alloc;
  assign slot_next = slot_wr_r + SLOT_W'(p1_slot);
  assign slot_used = slot_cnt_r + SLOT_CNT_W'(p1_slot);
  assign store_used = store_used_r + STORE_USE_W'(o_store_alloc);
  assign atomic_used = atomic_used_r + ATOMIC_USE_W'(o_atomic_alloc);

  // ---------------------------------------------------------------------------
  // Stage movement and reservations
  // ---------------------------------------------------------------------------
  // P1 to P4 move every cycle. Nothing after P0 can stall, because P0 took
  // everything an operation needs before admitting it.
  logic outq_take;
  logic outq_give_p3;
  logic rsp_take;
  logic rsp_give_p3;

  assign outq_take    = sel_tok || (accept && req_needs_outq);
  assign outq_give_p3 = p3_valid_r && (p3_op_r.op == OP_LOAD) && !p3_enq;
  assign rsp_take     = accept && req_needs_rsp;
  assign rsp_give_p3  = p3_valid_r && (p3_op_r.op == OP_LOAD) && !p3_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r    <= 1'b0;
      p2_valid_r    <= 1'b0;
      p3_valid_r    <= 1'b0;
      p4_valid_r    <= 1'b0;
      enq_valid_r   <= 1'b0;
      bubble_r      <= 1'b0;
      outq_resv_r   <= '0;
      rsp_resv_r    <= '0;
      slot_wr_r     <= '0;
      slot_cnt_r    <= '0;
      store_used_r  <= '0;
      atomic_used_r <= '0;
    end else begin
      p1_valid_r <= sel_inst || sel_tok || (accept && (req_malformed || (req.op != SM_FENCE)));
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
      enq_valid_r <= p3_valid_r && p3_enq;
      bubble_r <= accept && req_op.merge;
      outq_resv_r <= outq_resv_r + OUTQ_CNT_W'(outq_take) - OUTQ_CNT_W'(outq_give_p3) -
          OUTQ_CNT_W'(i_outq_pop);
      rsp_resv_r <= rsp_resv_r + RSP_CNT_W'(rsp_take) - RSP_CNT_W'(rsp_give_p3) -
          RSP_CNT_W'(i_rsp_release);

      // store data slots in allocation order, tables by count
      slot_wr_r <= slot_next;
      slot_cnt_r <= slot_used - SLOT_CNT_W'(i_slot_release);
      store_used_r <= store_used - STORE_USE_W'(i_store_release);
      atomic_used_r <= atomic_used - ATOMIC_USE_W'(i_atomic_release);
    end
  end

  always_ff @(posedge i_clk) begin
    p1_op_r  <= sel_inst ? inst_op : sel_tok ? tok_op : req_op;
    p1_gen_r <= i_cur_gen;
    p2_op_r  <= p1_op_r;
    if (o_store_alloc) p2_op_r.store_id <= i_store_free_idx;
    if (o_atomic_alloc) p2_op_r.atomic_id <= i_atomic_free_idx;
    p3_op_r <= p2_op_r;
  end

  // ---------------------------------------------------------------------------
  // Init walk and carveout
  // ---------------------------------------------------------------------------
  // The carveout is taken only while the L1 is quiesced, so no operation in
  // flight sees the ways change under it.
  assign carve_ways   = carve_way_count(carve_r);
  assign o_carve_ways = carve_ways;
  assign o_init_done  = init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_cnt_r  <= '0;
      init_done_r <= 1'b0;
      carve_r     <= i_carveout;
    end else begin
      if (!init_done_r) begin
        init_cnt_r <= init_cnt_r + 1'b1;
        if (init_cnt_r == L1_SET_W'(L1_SETS - 1)) init_done_r <= 1'b1;
      end
      if (i_quiesced) carve_r <= i_carveout;
    end
  end

  // ---------------------------------------------------------------------------
  // P1 tag read
  // ---------------------------------------------------------------------------
  logic [L1_SET_W-1:0] p1_set;
  assign p1_set = p1_op_r.line[L1_SET_W-1:0];

  // Line state and MSHR lookups start here and are registered for P2.
  assign o_rd_set = p1_set;
  assign o_lu_line = p1_op_r.line;
  assign o_lu_mask = p1_op_r.sector_mask;

  // Each way array is just under the flop limit of the wrapper, and eight of
  // them in flops would be most of the L1's area, so they are always macros.
  for (genvar way = 0; way < L1_WAYS; way++) begin : g_tag
    pbl_sram_2p #(
        .DEPTH        (L1_SETS),
        .WIDTH        (TAG_ENTRY_W),
        .FLOP_MAX_BITS(0)
    ) u_tag (
        .i_clk  (i_clk),
        .i_ren  (p1_valid_r),
        .i_raddr(p1_set),
        .o_rdata(tag_rdata[way]),
        .i_wen  (tag_wen[way]),
        .i_waddr(tag_waddr),
        .i_wdata(tag_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // P2 compare
  // ---------------------------------------------------------------------------
  logic       [  L1_SET_W-1:0] p2_set;
  logic       [  L1_TAG_W-1:0] p2_tag;
  tag_entry_t [   L1_WAYS-1:0] p2_entry;
  logic       [   L1_WAYS-1:0] p2_live;
  logic       [   L1_WAYS-1:0] p2_match;
  logic                        p2_present;
  logic       [  L1_WAY_W-1:0] p2_hit_way;
  logic       [NUM_SECTOR-1:0] p2_sectors;
  logic                        p2_free_found;
  logic       [  L1_WAY_W-1:0] p2_free_way;
  logic       [  L1_WAY_W-1:0] rr_way;
  logic       [  L1_WAY_W-1:0] p2_way;
  logic                        p2_hit;
  logic       [  L1_MSHRS-1:0] p2_match_vec;
  logic                        p2_cand_valid;
  logic       [MSHR_IDX_W-1:0] p2_cand_idx;
  logic       [  L1_MSHRS-1:0] p2_cand_sel;

  // P3 writes, visible to P2 in the same cycle
  logic                        p3_inst_open;
  logic                        p3_inst_open_r;
  logic                        p3_install_r;
  logic                        p3_tag_we;
  tag_entry_t                  p3_tag_entry;
  logic       [  L1_SET_W-1:0] p3_set;
  logic                        p3_alloc;

  assign p2_set = p2_op_r.line[L1_SET_W-1:0];
  assign p2_tag = p2_op_r.line[LINE_ADDR_W-1:L1_SET_W];
  assign rr_way = ({1'b0, rr_r} < carve_ways) ? carve_ways[L1_WAY_W-1:0] : rr_r;

  always_comb begin
    p2_present    = 1'b0;
    p2_hit_way    = '0;
    p2_free_found = 1'b0;
    p2_free_way   = '0;
    for (int way = 0; way < L1_WAYS; way++) begin
      logic               line_valid;
      logic [EPOCH_W-1:0] line_epoch;
      p2_entry[way] = tag_rdata[way];
      if (last_wr_valid_r && (last_wr_set_r == p2_set) && (last_wr_way_r == L1_WAY_W'(way))) begin
        p2_entry[way] = last_wr_entry_r;
      end
      line_valid = i_rd_valid[way];
      line_epoch = i_rd_epoch[way];
      if (p3_valid_r && (p3_set == p2_set) && (p3_way_r == L1_WAY_W'(way))) begin
        if (p3_tag_we) p2_entry[way] = p3_tag_entry;
        if (p3_inst_open) begin
          line_valid = 1'b1;
          line_epoch = i_epoch;
        end
      end
      p2_live[way]  = line_valid && (line_epoch == i_epoch) && ((L1_WAY_W + 1)'(way) >= carve_ways);
      p2_match[way] = p2_live[way] && (p2_entry[way][TAG_ENTRY_W-1:NUM_SECTOR] == p2_tag);
    end
    for (int way = L1_WAYS - 1; way >= 0; way--) begin
      if (p2_match[way]) begin
        p2_present = 1'b1;
        p2_hit_way = L1_WAY_W'(way);
      end
      if (!p2_live[way] && ((L1_WAY_W + 1)'(way) >= carve_ways)) begin
        p2_free_found = 1'b1;
        p2_free_way   = L1_WAY_W'(way);
      end
    end
    p2_sectors = p2_present ? p2_entry[p2_hit_way][NUM_SECTOR-1:0] : '0;
    p2_way = p2_present ? p2_hit_way : p2_free_found ? p2_free_way : rr_way;
    p2_hit = p2_present && (p2_op_r.op == OP_LOAD) && (p2_op_r.scope == SCOPE_CTA) &&
        ((p2_sectors & p2_op_r.sector_mask) == p2_op_r.sector_mask);
  end

  // MSHR lookup result, with the allocation in P3 treated as already made

  always_comb begin
    p2_match_vec  = i_lu_match;
    p2_cand_valid = i_lu_open_valid && i_lu_subset;
    p2_cand_idx   = i_lu_open_idx;
    if (p3_valid_r && p3_alloc && (p3_op_r.line == p2_op_r.line)) begin
      p2_match_vec[o_alloc_idx] = 1'b1;
      p2_cand_valid = ((p2_op_r.sector_mask & ~p3_op_r.sector_mask) == '0);
      p2_cand_idx = o_alloc_idx;
    end
  end

  // The merge candidate of a CTA load is registered one-hot, so the P3 check of
  // the MSHR state is an AND-OR and not a select by index.
  assign p2_cand_sel = (p2_cand_valid && (p2_op_r.op == OP_LOAD) &&
      (p2_op_r.scope == SCOPE_CTA)) ? (L1_MSHRS'(1) << p2_cand_idx) : '0;

  // The open bit of an install's MSHR is read in P2 with the bump and closes of
  // this cycle applied, which is its value in P3, so the P3 forward into the P2
  // compare starts at a flop.
  always_ff @(posedge i_clk) begin
    p3_inst_open_r <= (p2_op_r.op == OP_INSTALL) && i_mshr_open[p2_op_r.mshr] && !i_bump &&
        !o_close_mask[p2_op_r.mshr] && (p2_op_r.sector_mask != '0);
  end

  always_ff @(posedge i_clk) begin
    p3_present_r  <= p2_present;
    p3_hit_r      <= p2_hit;
    p3_way_r      <= p2_way;
    p3_sectors_r  <= p2_sectors;
    p3_use_rr_r   <= !p2_present && !p2_free_found;
    p3_match_r    <= p2_match_vec;
    p3_cand_r     <= p2_cand_sel;
    p3_cand_idx_r <= p2_cand_idx;
    p3_install_r  <= (p2_op_r.op == OP_INSTALL);
  end

  // Store and atomic data for P3. The data is written here at acceptance and
  // copied to the outbound slot from this RAM in P3, so the SM request never
  // reaches another unit without a register. A store or atomic on the port is
  // written into the next free slot whether or not it is accepted, so the write
  // enable does not wait for the ready decode. Only an accepted one takes the
  // slot, and a refused one is written again in the cycle it is accepted.
  logic [SLOT_DATA_W-1:0] slot_rdata;
  logic [SLOT_DATA_W-1:0] slot_wdata;

  assign slot_write = i_sm_req_valid && ((req.op == SM_STORE) || (req.op == SM_ATOMIC)) && slot_ok;
  assign slot_wdata = (req.op == SM_STORE) ? {req.byte_mask, req.data} :
      {{(SLOT_DATA_W - 2 * WORD_W) {1'b0}}, req.amo_compare, req.amo_operand};

  pbl_sram_2p #(
      .DEPTH(NUM_SLOT),
      .WIDTH(SLOT_DATA_W)
  ) u_slot_data (
      .i_clk  (i_clk),
      .i_ren  (p2_valid_r && ((p2_op_r.op == OP_STORE) || (p2_op_r.op == OP_ATOMIC))),
      .i_raddr(p2_op_r.slot),
      .o_rdata(slot_rdata),
      .i_wen  (slot_write),
      .i_waddr(slot_next),
      .i_wdata(slot_wdata)
  );

  assign o_inst_rd     = p2_valid_r && (p2_op_r.op == OP_INSTALL);
  assign o_inst_rd_idx = p2_op_r.mshr;

  // ---------------------------------------------------------------------------
  // P3 act
  // ---------------------------------------------------------------------------
  logic                      p3_cta;
  logic                      p3_merge;
  logic     [  L1_MSHRS-1:0] p3_mergeable;
  logic                      p3_store_hit;
  logic     [NUM_SECTOR-1:0] p3_store_sectors;
  logic     [NUM_SECTOR-1:0] p3_sectors_cleared;
  l1_outq_t                  p3_outq;

  assign p3_set = p3_op_r.line[L1_SET_W-1:0];
  assign p3_cta = (p3_op_r.scope == SCOPE_CTA);
  assign p3_mergeable = p3_cand_r & i_mshr_open & ~i_mshr_complete & ~i_mshr_full;
  assign p3_merge = !p3_hit_r && (p3_mergeable != '0);
  assign p3_alloc = (p3_op_r.op == OP_LOAD) && !(p3_cta && p3_hit_r) && !p3_merge;
  assign p3_inst_open = p3_inst_open_r;
  assign p3_sectors_cleared = p3_sectors_r & ~p3_op_r.sector_mask;
  assign p3_store_hit = (p3_op_r.op == OP_STORE) && p3_present_r;
  assign p3_store_sectors = p3_op_r.sector_mask & p3_sectors_r;

  // Tag writes for installs and sector invalidation
  always_comb begin
    p3_tag_we    = 1'b0;
    p3_tag_entry = {p3_op_r.line[LINE_ADDR_W-1:L1_SET_W], p3_sectors_cleared};
    if (p3_op_r.op == OP_INSTALL) begin
      p3_tag_we    = p3_inst_open;
      p3_tag_entry = {p3_op_r.line[LINE_ADDR_W-1:L1_SET_W], p3_sectors_r | p3_op_r.sector_mask};
    end else if ((p3_op_r.op == OP_ATOMIC) || ((p3_op_r.op == OP_LOAD) && !p3_hit_r)) begin
      // A load that misses drops the sectors it reads, including those that hit. Its answer
      // comes from the fill, which may be newer and may never be installed.
      p3_tag_we = p3_present_r && ((p3_sectors_r & p3_op_r.sector_mask) != '0);
    end
  end

  // MSHR commands
  assign o_alloc_valid = p3_valid_r && p3_alloc;
  assign o_alloc_idx = i_mshr_free_idx;
  assign o_alloc_line = p3_op_r.line;
  assign o_merge_valid = p3_valid_r && p3_merge;
  assign o_merge_idx = p3_cand_idx_r;
  assign o_target.warp = p3_op_r.warp;
  assign o_target.tag = p3_op_r.tag;
  assign o_target.phase = p3_op_r.phase;
  assign o_target.sector_mask = p3_op_r.sector_mask;
  // Only one MSHR of a line is open at a time, so a load that merges finds every
  // other MSHR of its line closed. The mask therefore leaves out a candidate that
  // can still merge, in place of waiting for the merge decision.
  assign o_close_mask = (p3_valid_r && (((p3_op_r.op == OP_LOAD) && !(p3_cta && p3_hit_r)) ||
      (p3_op_r.op == OP_STORE) || (p3_op_r.op == OP_ATOMIC))) ? (p3_match_r & ~p3_mergeable) : '0;
  assign o_inst_done = p3_valid_r && (p3_op_r.op == OP_INSTALL);
  assign o_inst_done_idx = p3_op_r.mshr;

  // Outbound flit, registered before the queue
  assign p3_enq = p3_alloc || (p3_op_r.op == OP_STORE) || (p3_op_r.op == OP_ATOMIC) ||
      (p3_op_r.op == OP_TOKEN);

  always_comb begin
    p3_outq             = '0;
    p3_outq.scope       = p3_op_r.scope;
    p3_outq.hc          = p3_op_r.hc;
    p3_outq.line        = p3_op_r.line;
    p3_outq.sector_mask = p3_op_r.sector_mask;
    p3_outq.slot        = p3_op_r.slot;
    p3_outq.amo_bytes   = p3_op_r.amo_bytes;
    p3_outq.amo_op      = p3_op_r.amo_op;
    p3_outq.amo_64      = p3_op_r.amo_64;
    case (p3_op_r.op)
      OP_STORE: begin
        p3_outq.kind = XREQ_STORE;
        p3_outq.txn  = {TXN_STORE, (XTXN_W - 2 - STORE_IDX_W)'(0), p3_op_r.store_id};
      end
      OP_ATOMIC: begin
        p3_outq.kind = XREQ_ATOMIC;
        p3_outq.txn  = {TXN_ATOMIC, (XTXN_W - 2 - ATOMIC_IDX_W)'(0), p3_op_r.atomic_id};
      end
      OP_TOKEN: begin
        p3_outq.kind        = XREQ_TOKEN;
        p3_outq.txn         = {TXN_TOKEN, p3_op_r.warp};
        p3_outq.sector_mask = '0;
      end
      default: begin
        p3_outq.kind = XREQ_LOAD;
        p3_outq.txn  = {TXN_LOAD, (XTXN_W - 2 - MSHR_IDX_W)'(0), i_mshr_free_idx};
      end
    endcase
  end

  assign o_enq_valid      = enq_valid_r;
  assign o_enq            = enq_r;

  // Fence progress
  assign o_store_p3       = p3_valid_r && (p3_op_r.op == OP_STORE);

  // Outbound slot copy
  assign o_slot_wr        = p3_valid_r && ((p3_op_r.op == OP_STORE) || (p3_op_r.op == OP_ATOMIC));
  assign o_slot_wr_idx    = p3_op_r.slot;
  assign o_slot_wdata     = slot_rdata;
  assign o_store_p3_warp  = p3_op_r.warp;
  assign o_store_p3_phase = p3_op_r.phase;

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------
  // Every write is a whole sector. A store that covers part of a hit sector
  // reads the way pair in P3 and writes the merged sectors from P4, into the
  // slot P0 left empty behind it. A read takes the sectors of the operation
  // only, and the banks return zero in the others.
  logic [    LINE_W-1:0] p4_merged;
  logic [NUM_SECTOR-1:0] p3_data_wr;
  logic                  p3_data_rd;

  assign p3_data_rd = p3_valid_r && (((p3_op_r.op == OP_LOAD) && p3_hit_r) ||
                                     (p3_store_hit && p3_op_r.merge));
  assign p3_data_wr = (p3_valid_r && p3_inst_open) ? p3_op_r.sector_mask :
      (p3_valid_r && p3_store_hit && !p3_op_r.merge) ? p3_store_sectors : '0;

  always_comb begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      p4_merged[byte_idx*8+:8] = slot_rdata[LINE_W+byte_idx] ? slot_rdata[byte_idx*8+:8] :
          i_data_rdata[byte_idx*8+:8];
    end
  end

  always_comb begin
    if (p4_merge_r) begin
      o_data_rd    = '0;
      o_data_wr    = p4_wr_sectors_r;
      o_data_way   = p4_way_r;
      o_data_set   = p4_set_r;
      o_data_wdata = p4_merged;
    end else begin
      o_data_rd    = p3_data_rd ? p3_op_r.sector_mask : '0;
      o_data_wr    = p3_data_wr;
      o_data_way   = p3_way_r;
      o_data_set   = p3_set;
      o_data_wdata = p3_install_r ? i_inst_rdata : slot_rdata[LINE_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag RAM write port and last-write bypass
  // ---------------------------------------------------------------------------
  always_comb begin
    tag_wen   = '0;
    tag_waddr = p3_set;
    tag_wdata = p3_tag_entry;
    if (!init_done_r) begin
      tag_wen   = '1;
      tag_waddr = init_cnt_r;
      tag_wdata = '0;
    end else if (p3_valid_r && p3_tag_we) begin
      tag_wen[p3_way_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_valid_r <= 1'b0;
    end else begin
      last_wr_valid_r <= p3_valid_r && p3_tag_we;
    end
  end

  always_ff @(posedge i_clk) begin
    last_wr_set_r   <= p3_set;
    last_wr_way_r   <= p3_way_r;
    last_wr_entry_r <= p3_tag_entry;
  end

  // ---------------------------------------------------------------------------
  // Line-state writes and victim pointer
  // ---------------------------------------------------------------------------
  logic [L1_WAY_W:0] carve_lo;
  logic [L1_WAY_W:0] carve_hi;
  logic [L1_WAY_W:0] carve_new;
  logic              carve_change;

  assign carve_new    = carve_way_count(i_carveout);
  assign carve_change = i_quiesced && (carve_new != carve_ways);
  assign carve_lo     = (carve_new < carve_ways) ? carve_new : carve_ways;
  assign carve_hi     = (carve_new < carve_ways) ? carve_ways : carve_new;

  always_comb begin
    for (int way = 0; way < L1_WAYS; way++) begin
      o_way_clear[way] = carve_change && ((L1_WAY_W + 1)'(way) >= carve_lo) &&
          ((L1_WAY_W + 1)'(way) < carve_hi);
    end
  end

  assign o_open_valid = p3_valid_r && p3_inst_open;
  assign o_open_set   = p3_set;
  assign o_open_way   = p3_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (p3_valid_r && p3_inst_open && p3_use_rr_r) begin
      rr_r <= (rr_way == L1_WAY_W'(L1_WAYS - 1)) ? carve_ways[L1_WAY_W-1:0] : rr_way + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // P4 response and merge write-back
  // ---------------------------------------------------------------------------
  // The response fields are decoded in P3, so that the response port is driven
  // by flops and the bank read data alone.
  assign p3_needs_rsp = (p3_op_r.op == OP_MALFORMED) || ((p3_op_r.op == OP_LOAD) && p3_hit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_rsp_valid_r <= 1'b0;
      p4_merge_r     <= 1'b0;
    end else begin
      p4_rsp_valid_r <= p3_valid_r && p3_needs_rsp;
      p4_merge_r     <= p3_valid_r && p3_store_hit && p3_op_r.merge;
    end
  end

  always_ff @(posedge i_clk) begin
    p4_sm_op_r      <= p3_op_r.sm_op;
    p4_warp_r       <= p3_op_r.warp;
    p4_tag_r        <= p3_op_r.tag;
    p4_phase_r      <= p3_op_r.phase;
    p4_err_r        <= (p3_op_r.op == OP_MALFORMED) ? ERR_MALFORMED : ERR_NONE;
    p4_counted_r    <= (p3_op_r.sm_op == SM_LOAD) || (p3_op_r.sm_op == SM_ATOMIC);
    p4_wr_sectors_r <= p3_store_sectors;
    p4_way_r        <= p3_way_r;
    p4_set_r        <= p3_set;
    enq_r           <= p3_outq;
  end

  assign o_rsp_valid = p4_rsp_valid_r;
  assign o_rsp.rsp.op = p4_sm_op_r;
  assign o_rsp.rsp.warp = p4_warp_r;
  assign o_rsp.rsp.tag = p4_tag_r;
  assign o_rsp.rsp.err = p4_err_r;
  assign o_rsp.rsp.data = i_data_rdata;
  assign o_rsp.counted = p4_counted_r;
  assign o_rsp.phase = p4_phase_r;

  assign o_idle = !p1_valid_r && !p2_valid_r && !p3_valid_r && !p4_valid_r && !enq_valid_r &&
      !bubble_r && (outq_resv_r == '0) && (rsp_resv_r == '0) && (slot_cnt_r == '0) &&
      (store_used_r == '0) && (atomic_used_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // Nothing is replayed or dropped after P0: whatever an operation reaches P3
  // with, it can act on in that cycle.
  logic p3_resources_ok;
  assign p3_resources_ok = !(p3_alloc && !i_mshr_free_valid) &&
      (outq_resv_r <= OUTQ_CNT_W'(OUTQ_DEPTH)) && (rsp_resv_r <= RSP_CNT_W'(RSP_DEPTH));

  a_no_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p3_valid_r |-> p3_resources_ok);
  a_p1_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p1_valid_r |=> p2_valid_r);
  a_p2_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p2_valid_r |=> p3_valid_r);
  a_p3_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p3_valid_r |=> p4_valid_r);
  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sm_req_ready |-> init_done_r);
  a_alloc_has_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_mshr_free_valid);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_sm_req_valid && !o_sm_req_ready) |=> i_sm_req_valid);
  a_no_carve_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p3_valid_r && p3_inst_open) |-> ({1'b0, p3_way_r} >= carve_ways));
  a_one_hit_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r |-> $onehot0(p2_match));
  a_merge_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_merge_r |-> !p3_valid_r);
  a_bubble_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) bubble_r |=> !p1_valid_r);
  a_outq_resv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (outq_resv_r <= OUTQ_CNT_W'(OUTQ_DEPTH)) &&
      ((OUTQ_CNT_W + 1)'(outq_give_p3) + (OUTQ_CNT_W + 1)'(i_outq_pop) <=
       (OUTQ_CNT_W + 1)'(outq_resv_r)));
  a_rsp_resv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_resv_r <= RSP_CNT_W'(RSP_DEPTH)) &&
      ((RSP_CNT_W + 1)'(rsp_give_p3) + (RSP_CNT_W + 1)'(i_rsp_release) <=
       (RSP_CNT_W + 1)'(rsp_resv_r)));
  a_carve_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carve_change |-> o_idle);
  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_cnt_r <= SLOT_CNT_W'(NUM_SLOT)) && !(i_slot_release && (slot_cnt_r == '0)));
  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (store_used_r <= STORE_USE_W'(NUM_STORE)) && !(i_store_release && (store_used_r == '0)));
  a_atomic_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (atomic_used_r <= ATOMIC_USE_W'(NUM_ATOMIC)) &&
      !(i_atomic_release && (atomic_used_r == '0)));
  a_acc_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_acc_load == (accept && ((req.op == SM_LOAD) || (req.op == SM_ATOMIC)))) &&
      (o_acc_store == (accept && (req.op == SM_STORE) && !req_scope_bad &&
                       (req.byte_mask != '0))) &&
      (o_fence_offer == (accept && (req.op == SM_FENCE) && !req_scope_bad)));
  a_inst_open_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p3_valid_r && (p3_op_r.op == OP_INSTALL)) |->
      (p3_inst_open == (i_mshr_open[p3_op_r.mshr] && (p3_op_r.sector_mask != '0))));
  a_slot_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && !req_malformed && ((req.op == SM_STORE) || (req.op == SM_ATOMIC))) |->
      slot_write);
  a_quiesced_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesced |-> !o_sm_req_ready);
`endif

endmodule
