// =============================================================================
// pbl_sys_d.sv
// Variant D inbound AXI4 host port
// =============================================================================

module pbl_sys_d
  import pbl_pkg::*;
  import pbl_sys_d_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_init_done,
    // Commit hold: no new bursts, report idle when all are done
    input  logic                        i_hold,
    output logic                        o_idle,
    // AXI4 slave
    input  logic                        i_awvalid,
    output logic                        o_awready,
    input  logic       [ HOST_ID_W-1:0] i_awid,
    input  logic       [      PA_W-1:0] i_awaddr,
    input  logic       [           7:0] i_awlen,
    input  logic       [           2:0] i_awsize,
    input  logic       [           1:0] i_awburst,
    input  logic                        i_wvalid,
    output logic                        o_wready,
    input  logic       [AXI_DATA_W-1:0] i_wdata,
    input  logic       [AXI_STRB_W-1:0] i_wstrb,
    output logic                        o_bvalid,
    input  logic                        i_bready,
    output logic       [ HOST_ID_W-1:0] o_bid,
    output logic       [           1:0] o_bresp,
    input  logic                        i_arvalid,
    output logic                        o_arready,
    input  logic       [ HOST_ID_W-1:0] i_arid,
    input  logic       [      PA_W-1:0] i_araddr,
    input  logic       [           7:0] i_arlen,
    input  logic       [           2:0] i_arsize,
    input  logic       [           1:0] i_arburst,
    output logic                        o_rvalid,
    input  logic                        i_rready,
    output logic       [ HOST_ID_W-1:0] o_rid,
    output logic       [AXI_DATA_W-1:0] o_rdata,
    output logic       [           1:0] o_rresp,
    output logic                        o_rlast,
    // Crossbar host source
    output logic                        o_req_valid,
    output xreq_flit_t                  o_req,
    input  logic                        i_req_credit,
    input  logic                        i_rsp_valid,
    input  xrsp_flit_t                  i_rsp,
    output logic                        o_rsp_ready
);

  localparam int CREDIT_W = $clog2(XBAR_IN_DEPTH + 1);

  logic                             open_r;
  logic                             open;
  logic                             accept;
  logic                             rd_empty;
  logic                             wr_empty;
  logic                             idle_r;
  host_ax_t                         aw;
  host_ax_t                         ar;

  logic                             rd_beat_valid;
  logic       [PA_W-1:SECTOR_OFF_W] rd_beat_sector;
  logic       [      RD_SLOT_W-1:0] rd_beat_slot;
  logic                             wr_beat_valid;
  logic       [PA_W-1:SECTOR_OFF_W] wr_beat_sector;
  logic       [     AXI_STRB_W-1:0] wr_beat_lanes;
  logic       [     WR_BURST_W-1:0] wr_beat_burst;

  logic                             credit_avail;
  logic       [       CREDIT_W-1:0] credit_count;
  logic                             prefer_read_r;
  logic                             rd_want;
  logic                             w_take;
  logic       [     AXI_STRB_W-1:0] w_mask;
  logic                             w_store;
  logic                             rd_issue;

  logic                             req_valid_r;
  xreq_hdr_t                        req_hdr_r;
  logic       [       SECTOR_W-1:0] req_data_r;
  xreq_hdr_t                        hdr_nxt;

  logic                             rsp_valid_r;
  xrsp_flit_t                       rsp_r;
  logic                             rsp_data;
  logic                             rsp_ack;

  // ---------------------------------------------------------------------------
  // Ports open once init is done
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= i_init_done;
    end
  end

  // The reset term closes the ports in the first cycle of a reset as well
  assign open   = open_r && i_rst_n;
  assign accept = open && !i_hold;

  // ---------------------------------------------------------------------------
  // Idle report while held
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= i_hold && rd_empty && wr_empty && !req_valid_r && !rsp_valid_r;
    end
  end

  assign o_idle = idle_r && i_hold;

  // ---------------------------------------------------------------------------
  // Read and write paths
  // ---------------------------------------------------------------------------
  assign ar = '{addr: i_araddr, len: i_arlen, size: i_arsize, burst: i_arburst};
  assign aw = '{addr: i_awaddr, len: i_awlen, size: i_awsize, burst: i_awburst};

  pbl_sys_d_rd u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_arvalid    (i_arvalid),
      .o_arready    (o_arready),
      .i_arid       (i_arid),
      .i_ar         (ar),
      .o_rvalid     (o_rvalid),
      .i_rready     (i_rready),
      .o_rid        (o_rid),
      .o_rdata      (o_rdata),
      .o_rresp      (o_rresp),
      .o_rlast      (o_rlast),
      .o_beat_valid (rd_beat_valid),
      .o_beat_sector(rd_beat_sector),
      .o_beat_slot  (rd_beat_slot),
      .i_issue      (rd_issue),
      .i_data_valid (rsp_data),
      .i_data_slot  (rsp_r.hdr.txn[RD_SLOT_W-1:0]),
      .i_data_err   (rsp_r.hdr.err != ERR_NONE),
      .i_data       (rsp_r.data),
      .o_empty      (rd_empty)
  );

  pbl_sys_d_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_awvalid    (i_awvalid),
      .o_awready    (o_awready),
      .i_awid       (i_awid),
      .i_aw         (aw),
      .o_bvalid     (o_bvalid),
      .i_bready     (i_bready),
      .o_bid        (o_bid),
      .o_bresp      (o_bresp),
      .o_beat_valid (wr_beat_valid),
      .o_beat_sector(wr_beat_sector),
      .o_beat_lanes (wr_beat_lanes),
      .o_beat_burst (wr_beat_burst),
      .i_beat_take  (w_take),
      .i_beat_store (w_store),
      .i_ack_valid  (rsp_ack),
      .i_ack_burst  (rsp_r.hdr.txn[WR_BURST_W-1:0]),
      .i_ack_err    (rsp_r.hdr.err != ERR_NONE),
      .o_empty      (wr_empty)
  );

  // ---------------------------------------------------------------------------
  // Source arbitration, one flit per cycle
  // ---------------------------------------------------------------------------
  // WREADY is decided from flops alone, so no path runs from WVALID to
  // WREADY. When writes have the turn and no W beat comes, a read goes.
  pbl_credit #(
      .MAX_CREDIT(XBAR_IN_DEPTH)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (rd_issue || w_store),
      .i_return(i_req_credit),
      .o_avail (credit_avail),
      .o_count (credit_count)
  );

  assign rd_want  = rd_beat_valid && credit_avail;
  assign o_wready = open && wr_beat_valid && credit_avail && !(rd_want && prefer_read_r);
  assign w_take   = i_wvalid && o_wready;
  assign w_mask   = i_wstrb & wr_beat_lanes;
  assign w_store  = w_take && (w_mask != '0);
  assign rd_issue = rd_want && !w_store;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_read_r <= 1'b0;
    end else if (w_store) begin
      prefer_read_r <= 1'b1;
    end else if (rd_issue) begin
      prefer_read_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Request flit
  // ---------------------------------------------------------------------------
  always_comb begin
    hdr_nxt       = '0;
    hdr_nxt.src   = SRC_W'(HOST_SRC);
    hdr_nxt.scope = SCOPE_SYS;
    if (w_store) begin
      hdr_nxt.kind = XREQ_STORE;
      hdr_nxt.txn = XTXN_W'(wr_beat_burst);
      hdr_nxt.line = wr_beat_sector[PA_W-1:LINE_OFF_W];
      hdr_nxt.sector_mask = '0;
      hdr_nxt.sector_mask[wr_beat_sector[LINE_OFF_W-1:SECTOR_OFF_W]] = 1'b1;
      hdr_nxt.byte_mask = w_mask;
    end else begin
      hdr_nxt.kind = XREQ_LOAD;
      hdr_nxt.txn = XTXN_W'(rd_beat_slot);
      hdr_nxt.line = rd_beat_sector[PA_W-1:LINE_OFF_W];
      hdr_nxt.sector_mask = '0;
      hdr_nxt.sector_mask[rd_beat_sector[LINE_OFF_W-1:SECTOR_OFF_W]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= rd_issue || w_store;
    end
  end

  // Loaded in every cycle and qualified by the valid bit, so the issue
  // decision drives no enables here
  always_ff @(posedge i_clk) begin
    req_hdr_r  <= hdr_nxt;
    req_data_r <= i_wdata;
  end

  assign o_req_valid = req_valid_r;
  assign o_req.hdr   = req_hdr_r;
  assign o_req.data  = req_data_r;

  // ---------------------------------------------------------------------------
  // Responses, always sunk
  // ---------------------------------------------------------------------------
  // Every load has a reserved buffer slot and every store a burst table
  // entry, so the port never holds the crossbar back
  assign o_rsp_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) rsp_r <= i_rsp;
  end

  assign rsp_data = rsp_valid_r && (rsp_r.hdr.kind == XRSP_DATA);
  assign rsp_ack  = rsp_valid_r && (rsp_r.hdr.kind == XRSP_ACK);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Bursts accepted at the port and not yet answered, counted from the AXI
  // handshakes alone, and the cycles for which none has been open while held
  int open_bursts;
  int quiet_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bursts  <= 0;
      quiet_cycles <= 0;
    end else begin
      open_bursts <= open_bursts + int'(i_arvalid && o_arready) + int'(i_awvalid && o_awready) -
          int'(o_rvalid && i_rready && o_rlast) - int'(o_bvalid && i_bready);
      quiet_cycles <= (i_hold && (open_bursts == 0)) ? quiet_cycles + 1 : 0;
    end
  end

  a_idle_no_open_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> (open_bursts == 0));
  a_idle_within_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_hold && (quiet_cycles >= 4)) |-> o_idle);
  a_no_answer_without_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_bursts >= 0);
  a_closed_in_reset :
  assert property (@(posedge i_clk) !open |-> !(o_awready || o_wready || o_arready));
  a_held_no_burst :
  assert property (@(posedge i_clk) i_hold |-> !(o_awready || o_arready));
  a_idle_nothing_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> (rd_empty && wr_empty && !o_req_valid && !o_rvalid && !o_bvalid));
  a_one_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_issue && w_store));
  a_credit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_count) <= XBAR_IN_DEPTH);
  a_rsp_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> (rsp_data || rsp_ack));
  a_rsp_for_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid_r |-> (rsp_r.hdr.dst == SRC_W'(HOST_SRC)));
  a_load_txn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_data |-> (int'(rsp_r.hdr.txn) < RD_SLOTS));
  a_store_txn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ack |-> (int'(rsp_r.hdr.txn) < WR_BURSTS));
`endif

endmodule
