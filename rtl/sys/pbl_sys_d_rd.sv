// =============================================================================
// pbl_sys_d_rd.sv
// Host read path: address queue, beats, per-ID data buffer
// =============================================================================

module pbl_sys_d_rd
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_accept,
    // AR channel
    input  logic                           i_arvalid,
    output logic                           o_arready,
    input  logic     [      HOST_ID_W-1:0] i_arid,
    input  host_ax_t                       i_ar,
    // R channel
    output logic                           o_rvalid,
    input  logic                           i_rready,
    output logic     [      HOST_ID_W-1:0] o_rid,
    output logic     [     AXI_DATA_W-1:0] o_rdata,
    output logic     [                1:0] o_rresp,
    output logic                           o_rlast,
    // Next load, issued when i_issue is high
    output logic                           o_beat_valid,
    output logic     [PA_W-1:SECTOR_OFF_W] o_beat_sector,
    output logic     [      RD_SLOT_W-1:0] o_beat_slot,
    input  logic                           i_issue,
    // Sector data returned by L2
    input  logic                           i_data_valid,
    input  logic     [      RD_SLOT_W-1:0] i_data_slot,
    input  logic                           i_data_err,
    input  logic     [       SECTOR_W-1:0] i_data,
    // Nothing accepted is left
    output logic                           o_empty
);

  localparam int AX_W = $bits(host_ax_t) + HOST_ID_W;
  localparam int AX_CNT_W = $clog2(AX_DEPTH + 1);

  logic     [     AX_W-1:0]                ar_head;
  logic                                    ar_empty;
  logic                                    ar_full;
  logic     [ AX_CNT_W-1:0]                ar_count;
  logic                                    ar_push;
  logic                                    ar_pop;
  host_ax_t                                ar_sized;
  host_ax_t                                head_ax;
  logic     [HOST_ID_W-1:0]                head_id;

  logic                                    beat_valid;
  // A read beat fetches its whole sector, so the offset is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     PA_W-1:0]                beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    beat_last;
  logic     [HOST_ID_W-1:0]                beat_id;

  // Slot state: each ID's slots form a list from its head to its tail
  logic     [ RD_SLOTS-1:0]                live_r;
  logic     [ RD_SLOTS-1:0]                live_nxt;
  logic                                    full_r;
  logic     [ RD_SLOTS-1:0]                filled_r;
  logic     [ RD_SLOTS-1:0]                first_r;
  logic     [ RD_SLOTS-1:0]                final_r;
  logic     [ RD_SLOTS-1:0]                err_r;
  logic     [ RD_SLOTS-1:0]                last_r;
  logic     [ RD_SLOTS-1:0][HOST_ID_W-1:0] id_r;
  logic     [ RD_SLOTS-1:0][RD_SLOT_W-1:0] next_r;

  logic     [ RD_SLOTS-1:0]                free_pick;
  logic     [RD_SLOT_W-1:0]                alloc;
  logic     [ RD_SLOTS-1:0]                alloc_onehot;
  logic     [ RD_SLOTS-1:0]                same_id;
  logic                                    link;
  logic     [RD_SLOT_W-1:0]                link_slot;

  logic                                    cur_valid_r;
  logic     [RD_SLOT_W-1:0]                cur_r;
  logic                                    yield_r;
  logic                                    cand_valid_r;
  logic     [RD_SLOT_W-1:0]                cand_r;
  logic     [ RD_SLOTS-1:0]                ready_heads;
  logic     [RD_SLOT_W-1:0]                pick;
  logic                                    pick_valid;
  logic                                    cand_load;

  logic                                    take_cur;
  logic                                    take_cand;
  logic                                    read;
  logic     [RD_SLOT_W-1:0]                read_slot;
  logic     [ RD_SLOTS-1:0]                read_onehot;
  logic                                    read_final;
  logic     [RD_SLOT_W-1:0]                read_next;
  logic     [ RD_SLOTS-1:0]                promote;

  logic                                    out_valid_r;
  logic     [HOST_ID_W-1:0]                out_id_r;
  logic                                    out_err_r;
  logic                                    out_last_r;

  // ---------------------------------------------------------------------------
  // Address queue
  // ---------------------------------------------------------------------------
  always_comb begin
    ar_sized      = i_ar;
    ar_sized.size = size_clamp(i_ar.size);
  end

  assign o_arready = i_accept && !ar_full;
  assign ar_push   = i_arvalid && o_arready;

  pbl_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_push),
      .i_data ({i_arid, ar_sized}),
      .i_pop  (ar_pop),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_full (ar_full),
      .o_count(ar_count)
  );

  assign {head_id, head_ax} = ar_head;

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  pbl_sys_d_beat #(
      .TAG_W(HOST_ID_W)
  ) u_beat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_valid(!ar_empty),
      .i_burst      (head_ax),
      .i_tag        (head_id),
      .o_burst_pop  (ar_pop),
      .o_valid      (beat_valid),
      .o_addr       (beat_addr),
      .o_size       (),
      .o_last       (beat_last),
      .o_tag        (beat_id),
      .i_advance    (i_issue)
  );

  // ---------------------------------------------------------------------------
  // Slot allocation, lowest free slot
  // ---------------------------------------------------------------------------
  assign free_pick = ~live_r & (live_r + 1'b1);

  always_comb begin
    alloc = '0;
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (free_pick[slot]) alloc = RD_SLOT_W'(slot);
    end
  end

  assign alloc_onehot  = i_issue ? free_pick : '0;

  // A load is offered only with a buffer slot for its data. The full flag is
  // registered to keep the 64-input AND off the issue path.
  assign o_beat_valid  = beat_valid && !full_r;
  assign o_beat_sector = beat_addr[PA_W-1:SECTOR_OFF_W];
  assign o_beat_slot   = alloc;

  // The new slot joins behind the tail of its ID. When that tail leaves in
  // this cycle the new slot heads the list instead.
  always_comb begin
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      same_id[slot] = live_r[slot] && final_r[slot] && (id_r[slot] == beat_id) &&
          !read_onehot[slot];
    end
    link      = i_issue && (same_id != '0);
    link_slot = '0;
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (same_id[slot]) link_slot = RD_SLOT_W'(slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Readout: the current ID's list, else a candidate head
  // ---------------------------------------------------------------------------
  // The list being read continues beat after beat. At a burst boundary or
  // when its next beat is not in, the registered candidate takes over, so
  // the wide arbiter sits between flops only.
  assign take_cur = cur_valid_r && filled_r[cur_r] && !(yield_r && cand_valid_r);
  assign take_cand = !take_cur && cand_valid_r;
  assign read = (take_cur || take_cand) && (!out_valid_r || i_rready);
  assign read_slot = take_cur ? cur_r : cand_r;
  assign read_onehot = read ? (RD_SLOTS'(1) << read_slot) : '0;
  assign read_final = final_r[read_slot];
  assign read_next = next_r[read_slot];

  always_comb begin
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      ready_heads[slot] = live_r[slot] && first_r[slot] && filled_r[slot] &&
          !(cur_valid_r && (cur_r == RD_SLOT_W'(slot))) &&
          !(cand_valid_r && (cand_r == RD_SLOT_W'(slot)));
    end
  end

  assign cand_load = !cand_valid_r || (take_cand && read);

  pbl_rr_arb #(
      .N(RD_SLOTS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready_heads),
      .i_advance  (cand_load),
      .o_grant    (),
      .o_grant_idx(pick),
      .o_valid    (pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r       <= '0;
      cur_valid_r  <= 1'b0;
      cur_r        <= '0;
      yield_r      <= 1'b0;
    end else begin
      if (cand_load) begin
        cand_valid_r <= pick_valid;
        cand_r       <= pick;
      end
      if (read) begin
        yield_r <= last_r[read_slot];
        if (!read_final) begin
          cur_valid_r <= 1'b1;
          cur_r       <= read_next;
        end else if (i_issue && !link && (id_r[read_slot] == beat_id)) begin
          cur_valid_r <= 1'b1;
          cur_r       <= alloc;
        end else begin
          cur_valid_r <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  assign promote  = (read && !read_final) ? (RD_SLOTS'(1) << read_next) : '0;
  assign live_nxt = (live_r | alloc_onehot) & ~read_onehot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      full_r   <= 1'b0;
      filled_r <= '0;
      first_r  <= '0;
      final_r  <= '0;
    end else begin
      live_r <= live_nxt;
      full_r <= (live_nxt == '1);
      filled_r <= (filled_r | (i_data_valid ? (RD_SLOTS'(1) << i_data_slot) : '0)) & ~read_onehot;
      first_r <= (first_r | promote | (link ? '0 : alloc_onehot)) & ~read_onehot;
      final_r  <= (final_r | alloc_onehot) & ~read_onehot &
          ~(link ? (RD_SLOTS'(1) << link_slot) : '0);
    end
  end

  // The free slot and the tail of the beat's ID are written in every cycle,
  // issue or not, which keeps the issue decision off some 600 enables. Both
  // fields are read only once the slot is live and linked.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (free_pick[slot]) begin
        id_r[slot]   <= beat_id;
        last_r[slot] <= beat_last;
      end
      if (same_id[slot]) next_r[slot] <= alloc;
    end
    if (i_data_valid) err_r[i_data_slot] <= i_data_err;
  end

  pbl_sram_2p #(
      .DEPTH(RD_SLOTS),
      .WIDTH(SECTOR_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_ren  (read),
      .i_raddr(read_slot),
      .o_rdata(o_rdata),
      .i_wen  (i_data_valid),
      .i_waddr(i_data_slot),
      .i_wdata(i_data)
  );

  // ---------------------------------------------------------------------------
  // R channel, RAM read data held while the host stalls
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= read || (out_valid_r && !i_rready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      out_id_r   <= id_r[read_slot];
      out_err_r  <= err_r[read_slot];
      out_last_r <= last_r[read_slot];
    end
  end

  assign o_rvalid = out_valid_r && i_rst_n;
  assign o_rid    = out_id_r;
  assign o_rresp  = out_err_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign o_rlast  = out_last_r;

  assign o_empty  = ar_empty && !beat_valid && (live_r == '0) && !out_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // One head and one tail per ID with live slots
  function automatic int heads_of(input logic [HOST_ID_W-1:0] id);
    int count;
    count = 0;
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (live_r[slot] && first_r[slot] && (id_r[slot] == id)) count++;
    end
    return count;
  endfunction

  function automatic int tails_of(input logic [HOST_ID_W-1:0] id);
    int count;
    count = 0;
    for (int slot = 0; slot < RD_SLOTS; slot++) begin
      if (live_r[slot] && final_r[slot] && (id_r[slot] == id)) count++;
    end
    return count;
  endfunction

  a_closed_no_ar :
  assert property (@(posedge i_clk) !i_accept |-> !o_arready);
  a_issue_with_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_beat_valid);
  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r == (live_r == '1));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !live_r[alloc]);
  a_data_to_issued_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> (live_r[i_data_slot] && !filled_r[i_data_slot]));
  a_read_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read |-> (live_r[read_slot] && first_r[read_slot] && filled_r[read_slot]));
  a_one_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same_id));
  a_cur_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> (live_r[cur_r] && first_r[cur_r]));
  a_cand_is_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r |-> (live_r[cand_r] && first_r[cand_r] && filled_r[cand_r]));
  a_cur_not_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur_valid_r && cand_valid_r) |-> (cur_r != cand_r) && (id_r[cur_r] != id_r[cand_r]));
  a_one_head_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> (heads_of(
      id_r[read_slot]
  ) == 1) && (tails_of(
      id_r[read_slot]
  ) == 1));
  a_issue_id_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (heads_of(
      beat_id
  ) <= 1) && (tails_of(
      beat_id
  ) <= 1));
  a_rvalid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rvalid);
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_rvalid && !i_rready) |=> o_rvalid);
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_rvalid && !i_rready) |=> $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));
  a_ar_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ar_count) <= AX_DEPTH);
`endif

endmodule
