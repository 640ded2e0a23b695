// =============================================================================
// pbl_xbar.sv
// Request and response crossbar between SMs and slices
// =============================================================================

module pbl_xbar
  import pbl_pkg::*;
#(
    parameter int NUM_SM    = 16,
    parameter int NUM_SLICE = 16,
    parameter bit HOST_PORT = 1'b1,
    parameter int NUM_SRC   = NUM_SM + (HOST_PORT ? 1 : 0)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Sources: SMs 0..NUM_SM-1, then the host port
    input  logic       [   NUM_SRC-1:0]                  i_src_valid,
    input  xreq_flit_t [   NUM_SRC-1:0]                  i_src_flit,
    output logic       [   NUM_SRC-1:0]                  o_src_credit,
    // Slice request outputs, two lanes each, credits per partition queue
    output logic       [ NUM_SLICE-1:0][SLICE_LANES-1:0] o_slice_valid,
    output xreq_flit_t [ NUM_SLICE-1:0][SLICE_LANES-1:0] o_slice_flit,
    input  logic       [ NUM_SLICE-1:0][   NUM_PART-1:0] i_slice_credit,
    // Slice responses in
    input  logic       [ NUM_SLICE-1:0]                  i_rsp_valid,
    input  xrsp_flit_t [ NUM_SLICE-1:0]                  i_rsp_flit,
    output logic       [ NUM_SLICE-1:0]                  o_rsp_ready,
    // Responses out to SMs and the host port
    output logic       [   NUM_SRC-1:0]                  o_dst_valid,
    output xrsp_flit_t [   NUM_SRC-1:0]                  o_dst_flit,
    input  logic       [   NUM_SRC-1:0]                  i_dst_ready,
    // Routing configuration
    input  logic       [NUM_BUCKET-1:0][    SLICE_W-1:0] i_bucket_slice,
    input  logic       [    MAX_SM-1:0][     PART_W-1:0] i_sm_part,
    input  logic       [    PART_W-1:0]                  i_host_part,
    // Bucket migration control from the reconfiguration sequencer
    input  logic       [NUM_BUCKET-1:0]                  i_hold_mask,
    input  logic                                         i_drain_req,
    input  logic       [   SLICE_W-1:0]                  i_drain_slice,
    output logic                                         o_drain_sent,
    input  logic                                         i_release,
    output logic                                         o_hold_empty
);

  localparam int NUM_DST = NUM_SRC;
  localparam int DST_W = clog2_min1(NUM_DST);
  localparam int RSP_DEPTH = 64;
  localparam int DST_DEPTH = 8;
  localparam int RSP_LANES = 2;

  // Request network
  logic       [  NUM_SRC-1:0]                                     req_valid;
  logic       [  NUM_SRC-1:0][          NUM_SLICE-1:0]            req_slice;
  xreq_hdr_t  [  NUM_SRC-1:0]                                     req_hdr;
  logic       [  NUM_SRC-1:0][           SECTOR_W-1:0]            src_rdata;
  logic       [  NUM_SRC-1:0][          NUM_SLICE-1:0]            src_grant;
  logic       [NUM_SLICE-1:0][            NUM_SRC-1:0]            slice_req;
  logic       [NUM_SLICE-1:0][            NUM_SRC-1:0]            slice_grant;
  logic       [  NUM_SRC-1:0]                                     drain_pending;
  logic       [  NUM_SRC-1:0]                                     hold_empty;
  logic       [  NUM_SRC-1:0]                                     src_credit;
  logic                                                           drain_active_r;
  logic                                                           drain_sent_r;

  // Response network
  logic       [NUM_SLICE-1:0][              DST_W-1:0]            rsp_dst;
  logic       [NUM_SLICE-1:0][            NUM_DST-1:0]            voq_pending;
  logic       [NUM_SLICE-1:0][            NUM_DST-1:0]            voq_multi;
  logic       [NUM_SLICE-1:0][          RSP_LANES-1:0]            accept_valid;
  logic       [NUM_SLICE-1:0][          RSP_LANES-1:0][DST_W-1:0] accept_dst;
  logic       [NUM_SLICE-1:0][          RSP_LANES-1:0]            voq_out_valid;
  logic       [NUM_SLICE-1:0][          RSP_LANES-1:0][DST_W-1:0] voq_out_dst;
  xrsp_flit_t [NUM_SLICE-1:0][          RSP_LANES-1:0]            voq_out_flit;
  logic       [  NUM_DST-1:0][NUM_SLICE*RSP_LANES-1:0]            dst_match;
  logic       [  NUM_DST-1:0]                                     dst_in_valid;
  xrsp_flit_t [  NUM_DST-1:0]                                     dst_in_flit;
  logic       [  NUM_DST-1:0]                                     dst_credit;

  // ===========================================================================
  // Request network
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_in
    localparam logic [SRC_W-1:0] CODE = (src < NUM_SM) ? SRC_W'(src) : SRC_W'(HOST_SRC);
    logic [PART_W-1:0] part;

    assign part = (src < NUM_SM) ? i_sm_part[src%MAX_SM] : i_host_part;

    pbl_xbar_in #(
        .NUM_SLICE(NUM_SLICE),
        .SRC_CODE (CODE)
    ) u_in (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_valid        (i_src_valid[src]),
        .i_flit         (i_src_flit[src]),
        .i_part         (part),
        .o_credit       (src_credit[src]),
        .i_bucket_slice (i_bucket_slice),
        .i_hold_mask    (i_hold_mask),
        .i_drain_req    (i_drain_req),
        .i_drain_slice  (i_drain_slice),
        .o_drain_pending(drain_pending[src]),
        .i_release      (i_release),
        .o_hold_empty   (hold_empty[src]),
        .o_req_valid    (req_valid[src]),
        .o_req_slice    (req_slice[src]),
        .o_req_hdr      (req_hdr[src]),
        .i_grant        (src_grant[src]),
        .o_rdata        (src_rdata[src])
    );
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        slice_req[slice][src] = req_valid[src] && req_slice[src][slice];
        src_grant[src][slice] = slice_grant[slice][src];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice outputs
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_out
    pbl_xbar_out #(
        .NUM_SRC(NUM_SRC)
    ) u_out (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (slice_req[slice]),
        .i_req_hdr(req_hdr),
        .i_rdata  (src_rdata),
        .o_grant  (slice_grant[slice]),
        .i_credit (i_slice_credit[slice]),
        .o_valid  (o_slice_valid[slice]),
        .o_flit   (o_slice_flit[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Drain completion and hold status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_active_r <= 1'b0;
      drain_sent_r   <= 1'b0;
    end else begin
      drain_sent_r <= drain_active_r && (drain_pending == '0);
      if (i_drain_req) begin
        drain_active_r <= 1'b1;
      end else if (drain_pending == '0) begin
        drain_active_r <= 1'b0;
      end
    end
  end

  // The input credit is a register, so it is cut with i_rst_n to keep the
  // sources from seeing a return in the first cycle of a reset.
  assign o_src_credit = src_credit & {NUM_SRC{i_rst_n}};
  assign o_drain_sent = drain_sent_r;
  assign o_hold_empty = (hold_empty == '1);

  // ===========================================================================
  // Response network
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Slice buffers
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_voq
    assign rsp_dst[slice] = (HOST_PORT && (i_rsp_flit[slice].hdr.dst == SRC_W'(HOST_SRC))) ?
        DST_W'(NUM_SM) : DST_W'(i_rsp_flit[slice].hdr.dst);

    pbl_xbar_voq #(
        .NUM_DST(NUM_DST),
        .DEPTH  (RSP_DEPTH),
        .LANES  (RSP_LANES)
    ) u_voq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (i_rsp_valid[slice]),
        .i_flit        (i_rsp_flit[slice]),
        .i_dst         (rsp_dst[slice]),
        .o_ready       (o_rsp_ready[slice]),
        .o_pending     (voq_pending[slice]),
        .o_multi       (voq_multi[slice]),
        .i_accept_valid(accept_valid[slice]),
        .i_accept_dst  (accept_dst[slice]),
        .o_out_valid   (voq_out_valid[slice]),
        .o_out_dst     (voq_out_dst[slice]),
        .o_out_flit    (voq_out_flit[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Allocator
  // ---------------------------------------------------------------------------
  pbl_xbar_alloc #(
      .NUM_IN    (NUM_SLICE),
      .NUM_OUT   (NUM_DST),
      .OUT_CREDIT(DST_DEPTH),
      .LANES     (RSP_LANES)
  ) u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pending     (voq_pending),
      .i_multi       (voq_multi),
      .o_accept_valid(accept_valid),
      .o_accept_out  (accept_dst),
      .i_out_return  (dst_credit)
  );

  // ---------------------------------------------------------------------------
  // Destination ports
  // ---------------------------------------------------------------------------
  // At most one slice lane matches a destination, so the select is a flat
  // AND-OR rather than a priority chain.
  always_comb begin
    for (int dst = 0; dst < NUM_DST; dst++) begin
      dst_in_flit[dst] = '0;
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        for (int lane = 0; lane < RSP_LANES; lane++) begin
          dst_match[dst][slice*RSP_LANES+lane] = voq_out_valid[slice][lane] &&
              (voq_out_dst[slice][lane] == DST_W'(dst));
          dst_in_flit[dst] = dst_in_flit[dst] |
              (voq_out_flit[slice][lane] &
               {$bits(xrsp_flit_t) {dst_match[dst][slice*RSP_LANES+lane]}});
        end
      end
      dst_in_valid[dst] = (dst_match[dst] != '0);
    end
  end

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_dst
    pbl_xbar_dst #(
        .DEPTH(DST_DEPTH)
    ) u_dst (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (dst_in_valid[dst]),
        .i_flit  (dst_in_flit[dst]),
        .o_credit(dst_credit[dst]),
        .o_valid (o_dst_valid[dst]),
        .o_flit  (o_dst_flit[dst]),
        .i_ready (i_dst_ready[dst])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset at the previous edge
  logic past_rst_n;
  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_dst_check
    a_one_flit_per_dst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dst_match[dst]));
  end

  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_rsp_check
    a_rsp_dst_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsp_valid[slice] |-> (int'(rsp_dst[slice]) < NUM_DST));
    a_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_rsp_valid[slice] && !o_rsp_ready[slice]) |=> i_rsp_valid[slice]);
  end

  for (genvar bucket = 0; bucket < NUM_BUCKET; bucket++) begin : g_table_check
    a_table_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(i_bucket_slice[bucket]) < NUM_SLICE);
  end

  a_drain_slice_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_req |-> (int'(i_drain_slice) < NUM_SLICE));
  a_drain_sent_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_drain_sent |-> $past(
      drain_active_r
  ));
`endif

endmodule
