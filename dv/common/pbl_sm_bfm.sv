// =============================================================================
// pbl_sm_bfm.sv
// SM request driver, response scoreboard and shared-memory unit
// =============================================================================

// Reference model hooks of every SM model. The class holds the one compiled
// copy of the model's checks, which would otherwise be inlined into each
// instance.
class pbl_sm_hooks;
  static function void accepted(int id);
    pbl_ref_model::on_accept(id);
  endfunction

  static function void answered(int id);
    pbl_ref_model::on_response(id);
  endfunction
endclass

module pbl_sm_bfm
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_ref_model::*;
#(
    parameter int SM_ID = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Requests
    output logic                      o_req_valid,
    output sm_req_t                   o_req,
    input  logic                      i_req_ready,
    // Responses
    input  logic                      i_rsp_valid,
    input  sm_rsp_t                   i_rsp,
    output logic                      o_rsp_ready,
    // Shared-memory SRAM port
    output logic                      o_smem_en,
    output logic    [ NUM_SECTOR-1:0] o_smem_we,
    output logic    [SMEM_ADDR_W-1:0] o_smem_addr,
    output logic    [     LINE_W-1:0] o_smem_wdata,
    input  logic    [     LINE_W-1:0] i_smem_rdata,
    // Idle handshake
    input  logic                      i_idle_req,
    output logic                      o_idle_ack
);

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------
  int      current_id = -1;
  int      stall_run;
  bit      rsp_held;
  sm_rsp_t rsp_last;

  initial begin
    o_req_valid  = 1'b0;
    o_req        = '0;
    o_rsp_ready  = 1'b0;
    o_smem_en    = 1'b0;
    o_smem_we    = '0;
    o_smem_addr  = '0;
    o_smem_wdata = '0;
    o_idle_ack   = 1'b0;
  end

  always @(posedge i_clk) begin
    // Handshake on the request channel
    if (o_req_valid && i_req_ready) begin
      if (!i_rst_n) begin
        tb_error($sformatf("sm%0d request accepted while in reset", SM_ID));
      end else if (current_id >= 0 && ops.exists(current_id) && !ops[current_id].dropped) begin
        ops[current_id].accepted = 1;
        ops[current_id].t_accept = cycle;
        trace(current_id, "accepted");
        pbl_sm_hooks::accepted(current_id);
      end
      current_id = -1;
    end
    if (current_id >= 0 && ops.exists(current_id) && ops[current_id].dropped) current_id = -1;

    // Present the next request, holding it until accepted
    if (current_id < 0 && issue_q[SM_ID].size() != 0 && !i_idle_req && ($urandom_range(
            99
        ) >= req_gap_pct)) begin
      current_id = issue_q[SM_ID].pop_front();
      o_req       <= ops[current_id].req;
      o_req_valid <= 1'b1;
    end else if (current_id < 0) begin
      o_req_valid <= 1'b0;
    end
    o_idle_ack <= i_idle_req && current_id < 0;
  end

  // ---------------------------------------------------------------------------
  // Response scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_ready <= 1'b0;
      rsp_held    <= 1'b0;
      stall_run   <= 0;
    end else begin
      // A response must hold its value until it is taken
      if (rsp_held && !(i_rsp_valid && i_rsp == rsp_last))
        tb_error($sformatf("sm%0d response changed or dropped before it was taken", SM_ID));
      rsp_held <= i_rsp_valid && !o_rsp_ready;
      rsp_last <= i_rsp;

      if (i_rsp_valid && o_rsp_ready) take_response(i_rsp);

      // Stalls last at most three cycles, as an SM would allow
      if (stall_run < 3 && $urandom_range(99) < rsp_stall_pct) begin
        o_rsp_ready <= 1'b0;
        stall_run   <= stall_run + 1;
      end else begin
        o_rsp_ready <= 1'b1;
        stall_run   <= 0;
      end
    end
  end

  final begin
    if (error_count != 0 && outstanding(SM_ID) != 0) begin
      int snapshot[int];
      int shown;
      snapshot = pending[SM_ID];
      shown    = 0;
      $display("sm%0d at end: %0d requests unanswered", SM_ID, snapshot.num());
      foreach (snapshot[key]) begin
        op_rec_t op;
        op = ops[snapshot[key]];
        if (shown++ < 8)
          $display(
              "  warp %0d tag %0d %s scope %0d addr 0x%010x accepted %0d",
              op.req.warp,
              op.req.tag,
              op.req.op.name(),
              op.req.scope,
              op.req.addr,
              op.accepted ? op.t_accept : -1
          );
      end
    end
  end

  // Every request to the traced line, with the traced byte of loads
  task automatic trace(int id, string what);
    sm_req_t req;
    req = ops[id].req;
    if (trace_line < 0 || req.op == SM_FENCE || line_base(req.addr) != trace_line) return;
    $display(
        "[%0d] trace sm%0d warp %0d tag %0d %s %s scope %0d sectors %b byte %0d: %s%02x", cycle,
        SM_ID, req.warp, req.tag, req.op.name(), what, req.scope,
        req.op == SM_LOAD ? req.sector_mask : 4'(0), trace_byte,
        (what == "answered" && req.op == SM_LOAD) ? "read " : (req.op == SM_STORE && req.byte_mask[trace_byte]) ? "write " : "-- ",
        (what == "answered" && req.op == SM_LOAD) ? ops[id].rsp.data[trace_byte*8+:8] : req.data[trace_byte*8+:8]);
  endtask

  task automatic take_response(sm_rsp_t rsp);
    int key;
    int id;
    key = tag_key(rsp.warp, rsp.tag);
    if (!pending[SM_ID].exists(key)) begin
      tb_error($sformatf(
               "sm%0d response for warp %0d tag %0d with no request outstanding",
               SM_ID,
               rsp.warp,
               rsp.tag
               ));
      return;
    end
    id = pending[SM_ID][key];
    if (!ops[id].accepted) begin
      tb_error($sformatf(
               "sm%0d response for warp %0d tag %0d before its request was accepted",
               SM_ID,
               rsp.warp,
               rsp.tag
               ));
      return;
    end
    if (rsp.op != ops[id].req.op) begin
      tb_error($sformatf(
               "sm%0d warp %0d tag %0d answered as %s, request was %s",
               SM_ID,
               rsp.warp,
               rsp.tag,
               rsp.op.name(),
               ops[id].req.op.name()
               ));
    end
    pending[SM_ID].delete(key);
    ops[id].rsp    = rsp;
    ops[id].t_resp = cycle;
    ops[id].done   = 1;
    trace(id, "answered");
    sm_rsp_count[SM_ID]++;
    if (rsp.op == SM_LOAD)
      sm_rsp_bytes[SM_ID] += SECTOR_BYTES * longint'($countones(ops[id].req.sector_mask));
    pbl_sm_hooks::answered(id);
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog on every accepted request
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (i_rst_n && cycle % 64 == 0) begin
      int snapshot[int];
      snapshot = pending[SM_ID];
      foreach (snapshot[key]) begin
        int id;
        id = snapshot[key];
        if (ops[id].accepted && cycle - ops[id].t_accept > rsp_timeout) begin
          tb_error($sformatf(
                   "sm%0d warp %0d tag %0d %s accepted at %0d: response timeout",
                   SM_ID,
                   ops[id].req.warp,
                   ops[id].req.tag,
                   ops[id].req.op.name(),
                   ops[id].t_accept
                   ));
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared-memory unit
  // ---------------------------------------------------------------------------
  // Rows in_carve the carveout are checked against this copy, taken when the
  // read is issued; rows outside must read as zero
  typedef struct {
    bit                    valid;
    bit                    in_carve;
    int                    row;
    logic [NUM_SECTOR-1:0] known;
    logic [LINE_W-1:0]     data;
  } smem_read_t;

  logic       [    LINE_W-1:0] smem_copy [int];
  logic       [NUM_SECTOR-1:0] smem_known[int];
  smem_read_t                  smem_pipe [SMEM_LATENCY+1];

  function automatic bit in_carveout(logic [SMEM_ADDR_W-1:0] addr);
    return int'(addr[SMEM_ADDR_W-1-:L1_WAY_W]) < smem_ways[SM_ID];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_smem_en <= 1'b0;
      o_smem_we <= '0;
      foreach (smem_pipe[stage]) smem_pipe[stage].valid = 1'b0;
    end else begin
      // Read data is due in the SMEM_LATENCY-th cycle after the enable
      if (smem_pipe[SMEM_LATENCY].valid) check_smem(smem_pipe[SMEM_LATENCY]);
      for (int stage = SMEM_LATENCY; stage > 0; stage--) smem_pipe[stage] = smem_pipe[stage-1];
      smem_pipe[0].valid = 1'b0;

      if (smem_q[SM_ID].size() != 0) begin
        smem_op_t op;
        int       row;
        op  = smem_q[SM_ID].pop_front();
        row = int'(op.addr);
        o_smem_en    <= 1'b1;
        o_smem_we    <= op.we;
        o_smem_addr  <= op.addr;
        o_smem_wdata <= op.data;
        if (op.we == '0) begin
          smem_pipe[0].valid  = 1'b1;
          smem_pipe[0].in_carve = in_carveout(op.addr);
          smem_pipe[0].row    = row;
          smem_pipe[0].known  = smem_known.exists(row) ? smem_known[row] : '0;
          smem_pipe[0].data   = smem_copy.exists(row) ? smem_copy[row] : '0;
        end else if (in_carveout(op.addr)) begin
          if (!smem_copy.exists(row)) begin
            smem_copy[row]  = '0;
            smem_known[row] = '0;
          end
          for (int sector = 0; sector < NUM_SECTOR; sector++) begin
            if (op.we[sector]) begin
              smem_copy[row][sector*SECTOR_W+:SECTOR_W] = op.data[sector*SECTOR_W+:SECTOR_W];
              smem_known[row][sector] = 1'b1;
            end
          end
        end
      end else begin
        o_smem_en <= 1'b0;
        o_smem_we <= '0;
      end
    end
  end

  task automatic check_smem(smem_read_t read);
    smem_checks++;
    if (!read.in_carve) begin
      if (i_smem_rdata != '0)
        tb_error(
            $sformatf(
            "sm%0d shared-memory row %0d outside the carveout did not read zero", SM_ID, read.row));
      return;
    end
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      if (read.known[sector] &&
          i_smem_rdata[sector*SECTOR_W+:SECTOR_W] != read.data[sector*SECTOR_W+:SECTOR_W]) begin
        tb_error(
            $sformatf(
            "sm%0d shared-memory row %0d sector %0d read back wrong data", SM_ID, read.row, sector
            ));
        return;
      end
    end
  endtask

endmodule
