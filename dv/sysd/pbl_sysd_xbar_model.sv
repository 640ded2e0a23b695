// =============================================================================
// pbl_sysd_xbar_model.sv
// Crossbar and L2 model behind the host source
// =============================================================================

module pbl_sysd_xbar_model
  import pbl_pkg::*;
  import pbl_sysd_tb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_req_valid,
    input  xreq_flit_t i_req,
    output logic       o_req_credit,
    output logic       o_rsp_valid,
    output xrsp_flit_t o_rsp,
    input  logic       i_rsp_ready
);

  localparam int NUM_LANES = 8;

  typedef struct {
    xreq_flit_t flit;
    longint     due;
  } pending_t;

  // Run settings
  int         lat_min = 1;
  int         lat_max = 40;
  int         take_pct = 80;
  int         occupancy_max;
  // Misses: a share of the flits takes the miss latency instead
  int         miss_pct = 0;
  int         miss_lat_min = 150;
  int         miss_lat_max = 400;
  // Fixed latency of chosen lines, for directed order tests
  int         line_lat           [longint];

  xreq_flit_t in_q               [        $];
  pending_t   lane_q             [NUM_LANES] [$];
  longint     lane_due           [NUM_LANES];
  xrsp_flit_t rsp_q              [        $];
  longint     rsp_sector_q       [        $];
  int         store_pending      [longint];
  longint     loads;
  longint     stores;

  initial begin
    ack_check_on = 1'b1;
    o_req_credit = 1'b0;
    o_rsp_valid  = 1'b0;
    o_rsp        = '0;
  end

  function automatic void flush();
    in_q.delete();
    rsp_q.delete();
    rsp_sector_q.delete();
    store_pending.delete();
    ack_check_q.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_q[lane].delete();
      lane_due[lane] = 0;
    end
  endfunction

  function automatic void check_flit(xreq_flit_t flit);
    if (flit.hdr.src != SRC_W'(HOST_SRC)) tb_error($sformatf("flit src %0d", flit.hdr.src));
    if (flit.hdr.scope != SCOPE_SYS) tb_error("host flit not of system scope");
    if (!(flit.hdr.kind inside {XREQ_LOAD, XREQ_STORE}))
      tb_error($sformatf("host flit of kind %0d", flit.hdr.kind));
    if ($countones(flit.hdr.sector_mask) != 1)
      tb_error($sformatf("host flit sector mask %b", flit.hdr.sector_mask));
    if (flit.hdr.kind == XREQ_STORE && flit.hdr.byte_mask == '0)
      tb_error("store flit with an empty byte mask");
  endfunction

  // A line always maps to one lane, so per-line order is kept and
  // different lines complete in random order
  function automatic int lane_of(logic [LINE_ADDR_W-1:0] line);
    return int'((line ^ (line >> 3) ^ (line >> 7)) % NUM_LANES);
  endfunction

  function automatic void perform(xreq_flit_t flit);
    xrsp_flit_t rsp;
    longint     base;
    rsp         = '0;
    rsp.hdr.dst = SRC_W'(HOST_SRC);
    rsp.hdr.txn = flit.hdr.txn;
    rsp.hdr.err = ERR_NONE;
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      if (!flit.hdr.sector_mask[sector]) continue;
      base           = (longint'(flit.hdr.line) << LINE_OFF_W) + sector * SECTOR_BYTES;
      rsp.hdr.sector = SECTOR_IDX_W'(sector);
      rsp.hdr.err    = is_poisoned(base) ? ERR_DATA : ERR_NONE;
      if (flit.hdr.kind == XREQ_LOAD) begin
        loads++;
        rsp.hdr.kind = XRSP_DATA;
        rsp.data     = '0;
        if (!is_poisoned(base)) begin
          for (int idx = 0; idx < SECTOR_BYTES; idx++) rsp.data[idx*8+:8] = l2_read(base + idx);
        end
      end else begin
        stores++;
        rsp.hdr.kind = XRSP_ACK;
        rsp.data     = '0;
        for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
          if (flit.hdr.byte_mask[idx]) l2_mem[base+idx] = flit.data[idx*8+:8];
        end
      end
      rsp_q.push_back(rsp);
      rsp_sector_q.push_back(base / SECTOR_BYTES);
    end
  endfunction

  function automatic int latency_of(xreq_flit_t flit);
    if (line_lat.exists(longint'(flit.hdr.line))) return line_lat[longint'(flit.hdr.line)];
    if (($urandom % 100) < miss_pct)
      return miss_lat_min + int'($urandom % (miss_lat_max - miss_lat_min + 1));
    return lat_min + int'($urandom % (lat_max - lat_min + 1));
  endfunction

  // Stores to a sector not yet acknowledged to the port
  function automatic int stores_in_flight(longint sector);
    return store_pending.exists(sector) ? store_pending[sector] : 0;
  endfunction

  function automatic longint sector_of(xreq_flit_t flit);
    longint sector;
    sector = longint'(flit.hdr.line) * NUM_SECTOR;
    for (int idx = 0; idx < NUM_SECTOR; idx++) begin
      if (flit.hdr.sector_mask[idx]) sector += idx;
    end
    return sector;
  endfunction

  always @(posedge i_clk) begin
    pending_t entry;
    int       start;
    int       lane;
    if (!i_rst_n) begin
      flush();
      o_req_credit <= 1'b0;
      o_rsp_valid  <= 1'b0;
    end else begin
      // A B was sent: the stores to its sectors must all be acknowledged
      while (ack_check_q.size() > 0) begin
        if (stores_in_flight(ack_check_q[0]) != 0)
          tb_error($sformatf(
                   "B sent while a store to sector 0x%0h is unacknowledged",
                   ack_check_q[0] * SECTOR_BYTES
                   ));
        void'(ack_check_q.pop_front());
      end

      // Input queue under credits
      if (i_req_valid) begin
        check_flit(i_req);
        in_q.push_back(i_req);
        if (i_req.hdr.kind == XREQ_STORE) begin
          if (!store_pending.exists(sector_of(i_req))) store_pending[sector_of(i_req)] = 0;
          store_pending[sector_of(i_req)]++;
        end
        if (in_q.size() > XBAR_IN_DEPTH)
          tb_error($sformatf(
                   "host source sent %0d flits beyond its credits", in_q.size() - XBAR_IN_DEPTH));
        if (in_q.size() > occupancy_max) occupancy_max = in_q.size();
      end

      // Route the head to its lane and return its credit
      o_req_credit <= 1'b0;
      if (in_q.size() > 0 && ($urandom % 100) < take_pct) begin
        entry.flit = in_q.pop_front();
        lane = lane_of(entry.flit.hdr.line);
        entry.due = cycle + longint'(latency_of(entry.flit));
        if (entry.due < lane_due[lane]) entry.due = lane_due[lane];
        lane_due[lane] = entry.due;
        lane_q[lane].push_back(entry);
        o_req_credit <= 1'b1;
      end

      // Perform due lane heads, starting at a random lane
      start = $urandom % NUM_LANES;
      for (int step = 0; step < NUM_LANES; step++) begin
        lane = (start + step) % NUM_LANES;
        if (lane_q[lane].size() > 0 && lane_q[lane][0].due <= cycle) begin
          entry = lane_q[lane].pop_front();
          perform(entry.flit);
        end
      end

      // Responses, one per cycle
      if (o_rsp_valid && i_rsp_ready) begin
        if (rsp_q[0].hdr.kind == XRSP_ACK) store_pending[rsp_sector_q[0]]--;
        void'(rsp_q.pop_front());
        void'(rsp_sector_q.pop_front());
      end
      if (rsp_q.size() > 0) begin
        o_rsp_valid <= 1'b1;
        o_rsp       <= rsp_q[0];
      end else begin
        o_rsp_valid <= 1'b0;
      end
    end
  end

endmodule
