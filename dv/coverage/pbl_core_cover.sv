// =============================================================================
// pbl_core_cover.sv
// Cover points that span SMs, memory ports and commits
// =============================================================================

module pbl_core_cover
  import pbl_pkg::*;
  import pbl_reconfig_pkg::*;
#(
    parameter variant_e VARIANT   = VARIANT_D,
    parameter int       NUM_SM    = 16,
    parameter int       NUM_SLICE = 16
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [   NUM_SM-1:0] i_sm_req_valid,
    input sm_req_t    [   NUM_SM-1:0] i_sm_req,
    input logic       [   NUM_SM-1:0] o_sm_req_ready,
    input logic       [   NUM_SM-1:0] o_sm_rsp_valid,
    input logic       [   NUM_SM-1:0] i_sm_rsp_ready,
    input logic       [NUM_SLICE-1:0] o_mem_awvalid,
    input logic       [NUM_SLICE-1:0] i_mem_awready,
    input logic       [NUM_SLICE-1:0] o_mem_wvalid,
    input logic       [NUM_SLICE-1:0] i_mem_wready,
    input logic       [NUM_SLICE-1:0] o_mem_arvalid,
    input logic       [NUM_SLICE-1:0] i_mem_arready,
    input logic                       i_host_req_valid,
    input xreq_flit_t                 i_host_req,
    input step_e                      i_step
);

  localparam int WINDOW = 16;
  localparam int TIMER_W = $clog2(WINDOW + 1);
  localparam int WORD_ADDR_W = PA_W - 3;

  typedef logic [LINE_ADDR_W+SECTOR_IDX_W-1:0] sector_key_t;

  // Release seen through a flag: scope of the release and the releasing SM
  typedef struct packed {
    scope_e          scope;
    logic [SM_W-1:0] sm;
  } release_t;

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  covergroup cg_release_acquire with function sample (
      scope_e release_scope, scope_e acquire_scope, bit other_sm
  );
    cp_release: coverpoint release_scope {
      bins cta = {SCOPE_CTA}; bins gpu = {SCOPE_GPU}; bins sys = {SCOPE_SYS};
    }
    cp_acquire: coverpoint acquire_scope {
      bins cta = {SCOPE_CTA}; bins gpu = {SCOPE_GPU}; bins sys = {SCOPE_SYS};
    }
    cp_placement: coverpoint other_sm {bins one_sm = {1'b0}; bins two_sms = {1'b1};}
    x_pair: cross cp_release, cp_acquire, cp_placement;
  endgroup

  covergroup cg_step_traffic with function sample (step_e step, sm_op_e op);
    cp_step: coverpoint step {
      bins quiesce = {STEP_QUIESCE};
      bins ways = {STEP_WAYS};
      bins drain = {STEP_DRAIN};
      bins bucket_clean = {STEP_BUCKET_CLEAN};
      bins release_held = {STEP_RELEASE};
      bins sms = {STEP_SMS};
      bins maint = {STEP_MAINT};
    }
    cp_op: coverpoint op {
      bins load = {SM_LOAD}; bins store = {SM_STORE}; bins atomic = {SM_ATOMIC};
    }
    x_step_op: cross cp_step, cp_op;
  endgroup

  cg_release_acquire u_release_acquire = new;
  cg_step_traffic u_step_traffic = new;

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------
  logic [NUM_SM-1:0] take;
  logic rsp_stall;
  logic req_stall;
  logic mem_stall;
  logic host_store;
  bit [TIMER_W-1:0] rsp_timer = '0;
  bit [TIMER_W-1:0] req_timer = '0;
  bit [TIMER_W-1:0] mem_timer = '0;
  bit all_sms_atomic = 1'b0;
  bit host_over_sm = 1'b0;
  bit sm_over_host = 1'b0;
  // Per warp: the last fence was a release, and its scope
  bit [NUM_SM-1:0][NUM_WARP-1:0] released;
  scope_e [NUM_SM-1:0][NUM_WARP-1:0] release_scope;
  // Per warp: a load read a line written after a release
  bit [NUM_SM-1:0][NUM_WARP-1:0] observed;
  release_t [NUM_SM-1:0][NUM_WARP-1:0] observed_release;
  release_t flag_of[logic [LINE_ADDR_W-1:0]];
  logic [NUM_SM-1:0] atomic_sms[logic [WORD_ADDR_W-1:0]];
  logic [SECTOR_BYTES-1:0] sm_bytes[sector_key_t];
  logic [SECTOR_BYTES-1:0] host_bytes[sector_key_t];

  assign take = i_sm_req_valid & o_sm_req_ready;
  assign rsp_stall = |(o_sm_rsp_valid & ~i_sm_rsp_ready);
  assign req_stall = |(i_sm_req_valid & ~o_sm_req_ready);
  assign mem_stall = |(o_mem_arvalid & ~i_mem_arready) || |(o_mem_awvalid & ~i_mem_awready) ||
      |(o_mem_wvalid & ~i_mem_wready);
  assign host_store = (VARIANT == VARIANT_D) && i_host_req_valid &&
      (i_host_req.hdr.kind == XREQ_STORE);

  function automatic sector_key_t key_of(logic [LINE_ADDR_W-1:0] line, int sector);
    return {line, SECTOR_IDX_W'(sector)};
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_timer <= '0;
      req_timer <= '0;
      mem_timer <= '0;
      released  <= '0;
      observed  <= '0;
      flag_of.delete();
      atomic_sms.delete();
      sm_bytes.delete();
      host_bytes.delete();
    end else begin
      rsp_timer <= rsp_stall ? TIMER_W'(WINDOW) : (rsp_timer != 0) ? rsp_timer - 1'b1 : '0;
      req_timer <= req_stall ? TIMER_W'(WINDOW) : (req_timer != 0) ? req_timer - 1'b1 : '0;
      mem_timer <= mem_stall ? TIMER_W'(WINDOW) : (mem_timer != 0) ? mem_timer - 1'b1 : '0;
      all_sms_atomic <= 1'b0;
      host_over_sm <= 1'b0;
      sm_over_host <= 1'b0;

      // Host stores, one sector per flit
      if (host_store) begin
        for (int sector = 0; sector < NUM_SECTOR; sector++) begin
          sector_key_t key;
          if (!i_host_req.hdr.sector_mask[sector]) continue;
          key = key_of(i_host_req.hdr.line, sector);
          if (sm_bytes.exists(key) && |(sm_bytes[key] & i_host_req.hdr.byte_mask))
            host_over_sm <= 1'b1;
          if (!host_bytes.exists(key)) host_bytes[key] = '0;
          host_bytes[key] |= i_host_req.hdr.byte_mask;
        end
      end

      for (int sm = 0; sm < NUM_SM; sm++) begin
        sm_req_t                   req;
        logic    [LINE_ADDR_W-1:0] line;
        int                        warp;
        if (!take[sm] || (i_sm_req[sm].scope == 2'd3)) continue;
        req  = i_sm_req[sm];
        line = req.addr[PA_W-1:LINE_OFF_W];
        warp = int'(req.warp);
        if ((i_step != STEP_IDLE) && (req.op != SM_FENCE)) u_step_traffic.sample(i_step, req.op);
        case (req.op)
          SM_FENCE: begin
            if (req.fence == FENCE_REL) begin
              released[sm][warp] <= 1'b1;
              release_scope[sm][warp] <= req.scope;
            end else begin
              released[sm][warp] <= 1'b0;
              if (observed[sm][warp]) begin
                u_release_acquire.sample(observed_release[sm][warp].scope, req.scope,
                                         int'(observed_release[sm][warp].sm) != sm);
                observed[sm][warp] <= 1'b0;
              end
            end
          end
          SM_STORE: begin
            if (released[sm][warp])
              flag_of[line] = '{scope: release_scope[sm][warp], sm: SM_W'(sm)};
            else if (flag_of.exists(line)) flag_of.delete(line);
            for (int sector = 0; sector < NUM_SECTOR; sector++) begin
              sector_key_t                    key;
              logic        [SECTOR_BYTES-1:0] bytes;
              bytes = req.byte_mask[sector*SECTOR_BYTES+:SECTOR_BYTES];
              if (bytes == '0) continue;
              key = key_of(line, sector);
              if (host_bytes.exists(key) && |(host_bytes[key] & bytes)) sm_over_host <= 1'b1;
              if (!sm_bytes.exists(key)) sm_bytes[key] = '0;
              sm_bytes[key] |= bytes;
            end
          end
          SM_LOAD: begin
            if (flag_of.exists(line)) begin
              observed[sm][warp] <= 1'b1;
              observed_release[sm][warp] <= flag_of[line];
            end
          end
          SM_ATOMIC: begin
            logic [WORD_ADDR_W-1:0] word;
            word = req.addr[PA_W-1:3];
            if (!atomic_sms.exists(word)) atomic_sms[word] = '0;
            atomic_sms[word][sm] = 1'b1;
            if (atomic_sms[word] == '1) all_sms_atomic <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_atomic_every_sm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) all_sms_atomic);
  c_backpressure_together :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_timer != 0) && (req_timer != 0) && (mem_timer != 0));

  // Host and SM stores on the same bytes, in either order (variant D)
  if (VARIANT == VARIANT_D) begin : g_host
    c_host_over_sm :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) host_over_sm);
    c_sm_over_host :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) sm_over_host);
  end

endmodule

bind pbl_core pbl_core_cover #(
    .VARIANT  (VARIANT),
    .NUM_SM   (NUM_SM),
    .NUM_SLICE(NUM_SLICE)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sm_req_valid  (i_sm_req_valid),
    .i_sm_req        (i_sm_req),
    .o_sm_req_ready  (o_sm_req_ready),
    .o_sm_rsp_valid  (o_sm_rsp_valid),
    .i_sm_rsp_ready  (i_sm_rsp_ready),
    .o_mem_awvalid   (o_mem_awvalid),
    .i_mem_awready   (i_mem_awready),
    .o_mem_wvalid    (o_mem_wvalid),
    .i_mem_wready    (i_mem_wready),
    .o_mem_arvalid   (o_mem_arvalid),
    .i_mem_arready   (i_mem_arready),
    .i_host_req_valid(i_host_req_valid),
    .i_host_req      (i_host_req),
    .i_step          (u_reconfig.o_step)
);
