// =============================================================================
// tb.sv
// Register block and reconfiguration sequencer testbench
// =============================================================================

module tb;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_rc_tb_pkg::*;
  import pbl_reconfig_pkg::*;

  parameter int NUM_SM = 4;
  parameter int NUM_SLICE = 4;
  parameter int VARIANT = 0;

  localparam variant_e VAR = variant_e'(VARIANT);
  localparam bit HOST_PORT = (VARIANT == 0);
  localparam int NUM_SRC = NUM_SM + (HOST_PORT ? 1 : 0);
  localparam int SLICE_SETS = 64;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic                                          clk;
  logic                                          rst_n;

  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic       [  APB_ADDR_W-1:0]                 paddr;
  logic       [  APB_DATA_W-1:0]                 pwdata;
  logic       [APB_DATA_W/8-1:0]                 pstrb;
  logic       [  APB_DATA_W-1:0]                 prdata;
  logic                                          pready;
  logic                                          pslverr;
  logic                                          irq;

  cfg_t                                          cfg;
  shadow_t                                       shadow;
  logic                                          commit_req;
  logic                                          maint_req;
  sw_maint_t                                     maint_sw;
  logic                                          rc_busy;
  logic                                          rc_commit_busy;
  step_e                                         rc_step;
  rc_err_e                                       rc_err;
  logic                                          rc_commit_done;
  logic                                          rc_maint_done;
  logic                                          rc_reject;
  logic       [  NUM_BUCKET-1:0]                 hold_mask;
  logic                                          drain_req;
  logic       [     SLICE_W-1:0]                 drain_slice;
  logic                                          drain_sent;
  logic                                          hold_release;
  logic                                          hold_empty;
  logic       [   NUM_SLICE-1:0]                 maint_start;
  maint_cmd_t                                    maint_cmd;
  logic       [   NUM_SLICE-1:0]                 maint_busy;
  logic       [     L2_WAYS-1:0]                 frozen_ways;
  logic       [   NUM_SLICE-1:0][NUM_BUCKET-1:0] bucket_busy;
  logic       [   NUM_SLICE-1:0]                 drain_seen;
  logic       [      NUM_SM-1:0]                 quiesce_req;
  logic       [      NUM_SM-1:0]                 quiesced;
  logic                                          host_hold;
  logic                                          host_idle;
  l2_evt_t    [   NUM_SLICE-1:0]                 slice_evt;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  initial slice_evt = '0;

  pbl_regs #(
      .VARIANT   (VAR),
      .NUM_SM    (NUM_SM),
      .NUM_SLICE (NUM_SLICE),
      .SLICE_SETS(SLICE_SETS)
  ) u_regs (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (3'b000),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_shadow     (shadow),
      .o_commit_req (commit_req),
      .o_maint_req  (maint_req),
      .o_maint      (maint_sw),
      .i_live       (cfg),
      .i_busy       (rc_busy),
      .i_commit_busy(rc_commit_busy),
      .i_step       (rc_step),
      .i_err        (rc_err),
      .i_commit_done(rc_commit_done),
      .i_maint_done (rc_maint_done),
      .i_reject     (rc_reject),
      .i_host_hold  (host_hold),
      .i_host_idle  (host_idle),
      .i_init_done  (1'b1),
      .i_slice_evt  (slice_evt),
      .o_irq        (irq)
  );

  pbl_reconfig #(
      .VARIANT  (VAR),
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE)
  ) u_rc (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_commit_req (commit_req),
      .i_shadow     (shadow),
      .i_maint_req  (maint_req),
      .i_maint      (maint_sw),
      .o_cfg        (cfg),
      .o_busy       (rc_busy),
      .o_commit_busy(rc_commit_busy),
      .o_step       (rc_step),
      .o_err        (rc_err),
      .o_commit_done(rc_commit_done),
      .o_maint_done (rc_maint_done),
      .o_reject     (rc_reject),
      .o_hold_mask  (hold_mask),
      .o_drain_req  (drain_req),
      .o_drain_slice(drain_slice),
      .i_drain_sent (drain_sent),
      .o_release    (hold_release),
      .i_hold_empty (hold_empty),
      .o_maint_start(maint_start),
      .o_maint_cmd  (maint_cmd),
      .i_maint_busy (maint_busy),
      .o_frozen_ways(frozen_ways),
      .i_bucket_busy(bucket_busy),
      .i_drain_seen (drain_seen),
      .o_quiesce_req(quiesce_req),
      .i_quiesced   (quiesced),
      .o_host_hold  (host_hold),
      .i_host_idle  (host_idle)
  );

  pbl_rc_env #(
      .NUM_SM   (NUM_SM),
      .NUM_SLICE(NUM_SLICE),
      .HOST_PORT(HOST_PORT)
  ) u_env (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_hold_mask  (hold_mask),
      .i_drain_req  (drain_req),
      .i_drain_slice(drain_slice),
      .o_drain_sent (drain_sent),
      .i_release    (hold_release),
      .o_hold_empty (hold_empty),
      .i_maint_start(maint_start),
      .i_maint_cmd  (maint_cmd),
      .o_maint_busy (maint_busy),
      .i_frozen_ways(frozen_ways),
      .o_bucket_busy(bucket_busy),
      .o_drain_seen (drain_seen),
      .i_quiesce_req(quiesce_req),
      .o_quiesced   (quiesced),
      .i_host_hold  (host_hold),
      .o_host_idle  (host_idle)
  );

  // ===========================================================================
  // APB pins, driven from the request queue of the testbench package
  // ===========================================================================
  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
  end

  // One process performs the transfers, so a call site waits on a count
  // instead of holding a copy of the handshake
  always begin
    apb_req_t req;
    int       waited;
    bit       chained;
    wait (apb_q.size() != 0);
    req = apb_q.pop_front();
    @(posedge clk);
    chained = 1'b1;
    while (chained) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= req.write;
      paddr   <= req.addr;
      pwdata  <= req.write ? req.wdata : '0;
      pstrb   <= req.write ? req.strb : '0;
      @(posedge clk);
      penable <= 1'b1;
      waited = 0;
      @(negedge clk);
      while (!pready && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (!pready) tb_error($sformatf("APB access to 0x%03x never completed", req.addr));
      apb_rdata = prdata;
      apb_err   = pslverr;

      // A chained request takes the next cycle as its setup phase
      chained   = (apb_q.size() != 0) && apb_q[0].chain;
      if (chained) req = apb_q.pop_front();
      @(posedge clk);
      if (!chained) begin
        psel    <= 1'b0;
        penable <= 1'b0;
      end
      apb_done++;
    end
  end

  // ===========================================================================
  // Order of events in a commit
  // ===========================================================================
  cfg_t                    cfg_q;
  logic   [NUM_BUCKET-1:0] hold_q;
  logic   [   L2_WAYS-1:0] frozen_q;
  logic   [    NUM_SM-1:0] quiesce_q;
  logic                    host_hold_q;
  logic                    commit_done_q;
  logic   [ NUM_SLICE-1:0] maint_busy_q;
  longint                  sm_apply_at;

  // Clock edges since the access phase of the latest COMMIT write
  int                      since_commit = 1000;

  // Cycles with BUSY set since that access
  int                      busy_cycles = 0;

  always @(posedge clk) begin
    if (psel && penable && pready && pwrite && paddr == REG_COMMIT && pwdata[0]) since_commit <= 0;
    else if (since_commit < 1000) since_commit <= since_commit + 1;
  end

  always @(posedge clk) begin
    if (psel && penable && pready && pwrite && paddr == REG_COMMIT && pwdata[0]) busy_cycles <= 0;
    else if (rc_busy) busy_cycles <= busy_cycles + 1;
  end

  function automatic void log_event(event_e ev);
    if (!commit_open) begin
      tb_error($sformatf("event %s outside a commit", ev.name()));
      return;
    end
    if (ev < last_event) tb_error($sformatf("event %s after %s", ev.name(), last_event.name()));
    last_event = ev;
    if (!seen_event[ev]) event_cycle[ev] = cycle;
    seen_event[ev] = 1;
  endfunction

  function automatic bit all_quiesced(logic [MAX_SM-1:0] set);
    return ((NUM_SM'(set) & ~quiesced) == '0) && ((NUM_SM'(set) & ~quiesce_req) == '0);
  endfunction

  // Reset as seen at the previous falling edge
  logic rst_n_q = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      // The first cycle of a reset still shows the state before the edge, and
      // the next cycle is compared with the reset values
      cfg_q        = rc::cfg_of(rc::conf_default());
      hold_q       = '0;
      frozen_q     = '0;
      quiesce_q    = '0;
      maint_busy_q = '0;
      if (host_hold && !rst_n_q) tb_error("host port held in reset");
      host_hold_q   = 1'b0;
      commit_done_q = 1'b0;
    end else begin
      // Quiesce requests
      if ((quiesce_req & ~quiesce_q) != '0) begin
        logic [NUM_SM-1:0] rise;
        rise = quiesce_req & ~quiesce_q;
        if ((rise & ~NUM_SM'(exp_sm_change)) != '0)
          tb_error("quiesce raised for an SM that keeps its settings");
        if ((rise & NUM_SM'(exp_sm_move)) != '0) begin
          log_event(EV_QUIESCE);
          if (quiesce_req != NUM_SM'(exp_sm_move)) tb_error("first quiesce is not the moving SMs");
        end
        if ((rise & NUM_SM'(exp_sm_change & ~exp_sm_move)) != '0) log_event(EV_SM_APPLY);
      end
      if ((quiesce_q & ~quiesce_req) != '0) begin
        log_event(EV_UNQUIESCE);
        if (quiesce_q != NUM_SM'(exp_sm_change))
          tb_error("released SMs differ from the changed SMs");
      end

      // The host port is held from the start of a commit that moves it
      if (host_hold && !host_hold_q) begin
        log_event(EV_HOST_HOLD);
        if (!HOST_PORT || !exp_host_move) tb_error("host port held by a commit that keeps it");
        // The hold is first high in the second cycle after the access phase
        if (since_commit != 1)
          tb_error($sformatf("host hold raised %0d cycles after the COMMIT access", since_commit + 1
                   ));
        if (quiesce_req != NUM_SM'(exp_sm_move))
          tb_error("host hold and the first quiesce are not raised together");
      end
      if (!host_hold && host_hold_q && !commit_done_q)
        tb_error("host port reopened before the end of the commit");
      if (host_hold && commit_done_q) tb_error("host port still held after the commit");

      // The host partition changes at the end of the quiesce step, while a
      // moved host port is idle
      if (cfg.host_part != cfg_q.host_part) begin
        log_event(EV_HOST_PART);
        if (cfg.host_part != exp_cfg.host_part) tb_error("host partition differs from the shadow");
        if (HOST_PORT && !(host_hold_q && u_env.o_host_idle))
          tb_error("host partition changed while the host port was not idle");
        if (!all_quiesced(exp_sm_move)) tb_error("host partition changed before the SM quiesce");
      end

      // Ways
      if (frozen_ways != frozen_q && frozen_ways != '0) begin
        log_event(EV_FREEZE);
        if (frozen_ways != exp_move_ways) tb_error("frozen ways differ from the moving ways");
        if (!all_quiesced(exp_sm_move)) tb_error("ways frozen before the moving SMs are quiesced");
      end
      if (maint_start != '0) begin
        if (maint_cmd.sel == MSEL_WAYS) begin
          log_event(EV_WAYS_MAINT);
          if (maint_start != '1) tb_error("way clean not started in every slice");
          if (maint_cmd.act != MACT_CLEAN_INV || maint_cmd.ways != exp_move_ways)
            tb_error("way clean command wrong");
          if (frozen_ways != exp_move_ways) tb_error("way clean without the freeze");
        end else if (maint_cmd.sel == MSEL_BUCKET) begin
          log_event(EV_BKT_MAINT);
          if (maint_start != NUM_SLICE'(exp_old_slices))
            tb_error("bucket clean not at the old slices");
          if (maint_cmd.act != MACT_CLEAN_INV || maint_cmd.buckets != exp_move_buckets)
            tb_error("bucket clean command wrong");
          for (int slice = 0; slice < NUM_SLICE; slice++) begin
            if (maint_start[slice] && u_env.seen_count(slice) != NUM_SRC)
              tb_error($sformatf(
                       "bucket clean at slice %0d after %0d of %0d drain tokens",
                       slice,
                       u_env.seen_count(
                           slice
                       ),
                       NUM_SRC
                       ));
            if (maint_start[slice] && (bucket_busy[slice] & exp_move_buckets) != '0)
              tb_error($sformatf("bucket clean at slice %0d before its requests are answered", slice
                       ));
          end
        end else begin
          if (!maint_open) tb_error("software maintenance command outside a command");
          if (maint_start != '1) tb_error("software command not started in every slice");
          if (maint_cmd != exp_maint) tb_error("software command differs from the registers");
          maint_starts++;
        end
      end
      if (cfg.way_mask != cfg_q.way_mask || cfg.quota != cfg_q.quota) begin
        log_event(EV_INSTALL);
        if (cfg.way_mask != exp_cfg.way_mask || cfg.quota != exp_cfg.quota)
          tb_error("installed masks or quotas differ from the shadow");
        if (frozen_ways != '0) tb_error("ways still frozen after the install");
        if (maint_busy_q != '0) tb_error("masks installed while a slice cleans");
        if (!all_quiesced(exp_sm_move)) tb_error("masks installed while a moving SM runs");
      end

      // Buckets
      if (hold_mask != hold_q && hold_mask != '0) begin
        log_event(EV_HOLD);
        if (hold_mask != exp_move_buckets) tb_error("held buckets differ from the moving buckets");
      end
      if (drain_req) begin
        log_event(EV_DRAIN);
        if (!exp_old_slices[drain_slice]) tb_error("drain sent to a slice that loses no bucket");
        if (drains_seen[drain_slice]) tb_error("slice drained twice");
        drains_seen[drain_slice] = 1'b1;
        if (hold_mask != exp_move_buckets) tb_error("drain without the hold");
      end
      if (cfg.bucket_slice != cfg_q.bucket_slice) begin
        log_event(EV_FLIP);
        if (cfg.bucket_slice != exp_cfg.bucket_slice)
          tb_error("bucket table differs from the shadow");
        if (!hold_release) tb_error("table flipped without the release pulse");
        if (hold_mask != '0) tb_error("hold mask kept after the release");
        if (maint_busy_q != '0) tb_error("table flipped while a slice cleans");
      end
      if (hold_release && cfg.bucket_slice == cfg_q.bucket_slice)
        tb_error("release without a table flip");

      // SMs
      if (cfg.sm_part != cfg_q.sm_part || cfg.carveout != cfg_q.carveout) begin
        log_event(EV_SM_APPLY);
        if (!all_quiesced(exp_sm_change)) tb_error("SM settings applied while a changed SM runs");
        if (cfg.sm_part != exp_cfg.sm_part || cfg.carveout != exp_cfg.carveout)
          tb_error("SM settings differ from the shadow");
      end

      // Maintenance ends only when every slice has finished
      if (rc_maint_done && maint_busy != '0) tb_error("maintenance done while a slice is busy");

      if (rc_commit_done) begin
        log_event(EV_DONE);
        if (cfg != exp_cfg) tb_error("live configuration differs from the shadow at the end");
        if (seen_event[EV_QUIESCE] != (exp_sm_move != '0))
          tb_error("quiesce step missing or extra");
        if (seen_event[EV_FREEZE] != (exp_move_ways != '0)) tb_error("freeze missing or extra");
        if (seen_event[EV_WAYS_MAINT] != (exp_move_ways != '0))
          tb_error("way clean missing or extra");
        if (seen_event[EV_HOLD] != (exp_move_buckets != '0)) tb_error("hold missing or extra");
        if (seen_event[EV_BKT_MAINT] != (exp_move_buckets != '0))
          tb_error("bucket clean missing or extra");
        if (seen_event[EV_FLIP] != (exp_move_buckets != '0)) tb_error("flip missing or extra");
        if (NUM_SLICE'(drains_seen) != NUM_SLICE'(exp_old_slices))
          tb_error("drained slices differ");
        if (seen_event[EV_SM_APPLY] != (exp_sm_change != '0)) tb_error("SM step missing or extra");
        if (quiesce_req != '0) tb_error("commit ended with SMs quiesced");
        if (seen_event[EV_HOST_HOLD] != (HOST_PORT && exp_host_move))
          tb_error("host hold missing or extra");
        if (host_hold != (HOST_PORT && exp_host_move))
          tb_error("host hold not kept to the last step");
        commit_open = 0;
      end

      cfg_q         = cfg;
      hold_q        = hold_mask;
      frozen_q      = frozen_ways;
      quiesce_q     = quiesce_req;
      maint_busy_q  = maint_busy;
      host_hold_q   = host_hold;
      commit_done_q = rc_commit_done;
    end
    rst_n_q = rst_n;
  end

  `include "pbl_rc_tests.svh"

endmodule
