// =============================================================================
// pbl_rc_env.sv
// Behavioural crossbar, slices and L1s around the sequencer
// =============================================================================

module pbl_rc_env
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_rc_tb_pkg::*;
#(
    parameter int NUM_SM    = 4,
    parameter int NUM_SLICE = 4,
    parameter bit HOST_PORT = 1'b1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  cfg_t                                        i_cfg,
    // Crossbar
    input  logic       [NUM_BUCKET-1:0]                 i_hold_mask,
    input  logic                                        i_drain_req,
    input  logic       [   SLICE_W-1:0]                 i_drain_slice,
    output logic                                        o_drain_sent,
    input  logic                                        i_release,
    output logic                                        o_hold_empty,
    // Slices
    input  logic       [ NUM_SLICE-1:0]                 i_maint_start,
    input  maint_cmd_t                                  i_maint_cmd,
    output logic       [ NUM_SLICE-1:0]                 o_maint_busy,
    input  logic       [   L2_WAYS-1:0]                 i_frozen_ways,
    output logic       [ NUM_SLICE-1:0][NUM_BUCKET-1:0] o_bucket_busy,
    output logic       [ NUM_SLICE-1:0]                 o_drain_seen,
    // L1s
    input  logic       [    NUM_SM-1:0]                 i_quiesce_req,
    output logic       [    NUM_SM-1:0]                 o_quiesced,
    // Host port
    input  logic                                        i_host_hold,
    output logic                                        o_host_idle
);

  localparam int NUM_SRC = NUM_SM + (HOST_PORT ? 1 : 0);

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    longint id;
    int     src;
    int     part;
    int     bucket;
    longint line;
    bit     hc;
    bit     store;
    bit     token;
    int     dst;
    longint t_issue;
    longint t_arrive;
    longint t_done;
  } flit_t;

  typedef struct {
    int bucket;
    int way;
    bit dirty;
    bit hc;
  } line_t;

  typedef struct {
    longint line;
    int     bucket;
    longint t_done;
  } wb_t;

  flit_t                       inq              [  NUM_SRC] [         $];
  flit_t                       holdq            [  NUM_SRC] [         $];
  bit                          releasing        [  NUM_SRC];
  longint                      last_arrive      [  NUM_SRC] [ NUM_SLICE];
  flit_t                       transit          [NUM_SLICE] [         $];
  flit_t                       partq            [NUM_SLICE] [  NUM_PART] [$];
  flit_t                       active           [NUM_SLICE] [         $];
  int                          busy_cnt         [NUM_SLICE] [NUM_BUCKET];
  line_t                       lines            [NUM_SLICE] [longint];
  wb_t                         wbs              [NUM_SLICE] [         $];
  int                          rr_part          [NUM_SLICE];
  bit                          walking          [NUM_SLICE];
  longint                      walk_end         [NUM_SLICE];
  maint_cmd_t                  walk_cmd         [NUM_SLICE];
  longint                      walk_lines       [NUM_SLICE] [         $];
  bit                          mbusy            [NUM_SLICE];
  int                          seen_cnt         [NUM_SLICE];
  int                          src_out          [  NUM_SRC];
  int                          part_out         [ NUM_PART];
  int                          host_part_out    [ NUM_PART];
  int                          host_idle_wait;
  bit                          host_stuck_seen;
  longint                      host_issued;
  longint                      host_first_issue;
  longint                      run_start;
  bit                          idle_req_r       [   NUM_SM];
  bit                          idle_ack_r       [   NUM_SM];
  bit                          quiesced_r       [   NUM_SM];
  bit                          drain_active;
  int                          drain_dst;
  int                          tokens_left;
  int                          sent_delay;
  longint                      flit_seq;
  cfg_t                        cfg_prev;
  logic       [NUM_BUCKET-1:0] hold_prev;
  logic       [    NUM_SM-1:0] quiesce_prev;
  longint                      sm_apply_cycle   [   NUM_SM];

  // Lines of the pool, spread over every bucket
  function automatic longint pool_line(int idx);
    return 64'h0010_0000 + longint'(idx) * 64'd37;
  endfunction

  function automatic bit cmd_selects(maint_cmd_t cmd, longint line, line_t entry);
    case (cmd.sel)
      MSEL_PART:   return i_cfg.way_mask[cmd.part][entry.way];
      MSEL_RANGE:  return (line >= longint'(cmd.line_lo)) && (line <= longint'(cmd.line_hi));
      MSEL_HC:     return entry.hc;
      MSEL_BUCKET: return cmd.buckets[entry.bucket];
      MSEL_WAYS:   return cmd.ways[entry.way];
      default: begin
        tb_error($sformatf("maintenance selector %0d reached a slice", cmd.sel));
        return 1'b0;
      end
    endcase
  endfunction

  function automatic int rand_range(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit line_dirty_elsewhere(int slice, longint line);
    for (int other = 0; other < NUM_SLICE; other++) begin
      if (other == slice) continue;
      if (lines[other].exists(line) && lines[other][line].dirty) return 1'b1;
      foreach (wbs[other][k]) if (wbs[other][k].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    for (int src = 0; src < NUM_SRC; src++) begin
      inq[src].delete();
      holdq[src].delete();
      releasing[src] = 1'b0;
      src_out[src]   = 0;
      for (int slice = 0; slice < NUM_SLICE; slice++) last_arrive[src][slice] = 0;
    end
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      transit[slice].delete();
      active[slice].delete();
      wbs[slice].delete();
      lines[slice].delete();
      for (int part = 0; part < NUM_PART; part++) partq[slice][part].delete();
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++) busy_cnt[slice][bucket] = 0;
      rr_part[slice] = 0;
      walking[slice] = 1'b0;
      mbusy[slice]   = 1'b0;
      walk_lines[slice].delete();
      seen_cnt[slice] = 0;
    end
    for (int part = 0; part < NUM_PART; part++) begin
      part_out[part]      = 0;
      host_part_out[part] = 0;
    end
    host_idle_wait   = -1;
    host_stuck_seen  = 1'b0;
    host_issued      = 0;
    host_first_issue = -1;
    run_start        = -1;
    for (int sm = 0; sm < NUM_SM; sm++) begin
      idle_req_r[sm]     = 1'b0;
      idle_ack_r[sm]     = 1'b0;
      quiesced_r[sm]     = 1'b0;
      sm_apply_cycle[sm] = -1;
    end
    drain_active = 1'b0;
    tokens_left  = 0;
    sent_delay   = -1;
  endtask

  initial begin
    flit_seq = 0;
    model_reset();
  end

  // ===========================================================================
  // Cycle update
  // ===========================================================================
  logic                 drain_sent_nxt;
  logic [NUM_SLICE-1:0] seen_nxt;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_reset();
      o_drain_sent  <= 1'b0;
      o_hold_empty  <= 1'b1;
      o_maint_busy  <= '0;
      o_bucket_busy <= '0;
      o_drain_seen  <= '0;
      o_quiesced    <= '0;
      o_host_idle   <= 1'b0;
      // The live configuration still shows the state before the edge, so the
      // next cycle is compared with the reset values
      cfg_prev = rc::cfg_of(rc::conf_default());
      hold_prev = '0;
      quiesce_prev = '0;
    end else begin
      drain_sent_nxt = 1'b0;
      seen_nxt       = '0;
      if (run_start < 0) run_start = cycle;

      check_config_changes();
      maintenance();
      crossbar();
      slices(seen_nxt);
      l1s();
      if (sent_delay == 0) drain_sent_nxt = 1'b1;
      if (sent_delay >= 0) sent_delay--;
      checks();

      o_drain_sent <= drain_sent_nxt;
      o_drain_seen <= seen_nxt;
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        o_maint_busy[slice] <= mbusy[slice];
        for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
          logic busy;
          busy = (busy_cnt[slice][bucket] != 0);
          foreach (wbs[slice][k]) if (wbs[slice][k].bucket == bucket) busy = 1'b1;
          o_bucket_busy[slice][bucket] <= busy;
        end
      end
      begin
        logic empty;
        empty = 1'b1;
        for (int src = 0; src < NUM_SRC; src++) begin
          if (holdq[src].size() != 0 || releasing[src]) empty = 1'b0;
        end
        o_hold_empty <= empty;
      end
      for (int sm = 0; sm < NUM_SM; sm++) o_quiesced[sm] <= quiesced_r[sm];
      o_host_idle <= host_idle_now();
      cfg_prev = i_cfg;
      hold_prev = i_hold_mask;
      quiesce_prev = i_quiesce_req;
    end
  end

  // ===========================================================================
  // Slice maintenance engines
  // ===========================================================================
  task automatic maintenance();
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      // The walk acts on the lines selected when it starts, as a walk that
      // passes every set at once would; a line placed later is left alone
      if (i_maint_start[slice]) begin
        if (mbusy[slice]) tb_error($sformatf("maintenance start at busy slice %0d", slice));
        walking[slice]  = 1'b1;
        mbusy[slice]    = 1'b1;
        walk_cmd[slice] = i_maint_cmd;
        walk_end[slice] = cycle + longint'(rand_range(walk_min, walk_max));
        walk_lines[slice].delete();
        foreach (lines[slice][line]) begin
          if (cmd_selects(walk_cmd[slice], line, lines[slice][line]))
            walk_lines[slice].push_back(line);
        end
      end else if (walking[slice] && cycle >= walk_end[slice]) begin
        longint selected[$];
        walking[slice] = 1'b0;
        foreach (walk_lines[slice][k]) begin
          if (lines[slice].exists(walk_lines[slice][k])) selected.push_back(walk_lines[slice][k]);
        end
        foreach (selected[k]) begin
          line_t entry;
          entry = lines[slice][selected[k]];
          if (entry.dirty) begin
            wb_t wb;
            wb.line   = selected[k];
            wb.bucket = entry.bucket;
            wb.t_done = cycle + longint'(rand_range(b_lat_min, b_lat_max));
            wbs[slice].push_back(wb);
          end
          if (walk_cmd[slice].act == MACT_CLEAN_INV) lines[slice].delete(selected[k]);
          else lines[slice][selected[k]].dirty = 1'b0;
        end
      end
      for (int k = wbs[slice].size() - 1; k >= 0; k--) begin
        if (wbs[slice][k].t_done <= cycle) wbs[slice].delete(k);
      end
      // Busy covers the B of every write-back the command issued
      if (mbusy[slice] && !walking[slice] && !i_maint_start[slice] && wbs[slice].size() == 0) begin
        mbusy[slice] = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Crossbar: input queues, hold queues, drain tokens
  // ===========================================================================
  task automatic send(flit_t flit, int slice);
    longint when;
    when = cycle + longint'(rand_range(xbar_lat_min, xbar_lat_max));
    if (when <= last_arrive[flit.src][slice]) when = last_arrive[flit.src][slice] + 1;
    last_arrive[flit.src][slice] = when;
    flit.dst                     = slice;
    flit.t_arrive                = when;
    transit[slice].push_back(flit);
  endtask

  task automatic crossbar();
    if (i_drain_req) begin
      if (drain_active) tb_error("drain request while a drain is pending");
      if (32'(i_drain_slice) >= NUM_SLICE) tb_error("drain slice out of range");
      drain_active = 1'b1;
      drain_dst    = int'(i_drain_slice);
      seen_cnt[drain_dst] = 0;
      tokens_left  = NUM_SRC;
      for (int src = 0; src < NUM_SRC; src++) begin
        flit_t token;
        token    = '{default: 0};
        token.id = flit_seq;
        flit_seq++;
        token.src     = src;
        token.part    = (src < NUM_SM) ? int'(i_cfg.sm_part[src]) : int'(i_cfg.host_part);
        token.token   = 1'b1;
        token.dst     = drain_dst;
        token.t_issue = cycle;
        inq[src].push_back(token);
      end
    end
    if (i_release) begin
      if (drain_active) tb_error("release while a drain is pending");
      for (int src = 0; src < NUM_SRC; src++) releasing[src] = (holdq[src].size() != 0);
    end

    for (int src = 0; src < NUM_SRC; src++) begin
      if (releasing[src]) begin
        flit_t flit;
        flit = holdq[src].pop_front();
        send(flit, int'(i_cfg.bucket_slice[flit.bucket]));
        if (holdq[src].size() == 0) releasing[src] = 1'b0;
      end else if (inq[src].size() != 0 && $urandom_range(99) >= route_stall_pct) begin
        flit_t flit;
        flit = inq[src].pop_front();
        if (flit.token) begin
          send(flit, flit.dst);
          tokens_left--;
          if (tokens_left == 0) begin
            drain_active = 1'b0;
            sent_delay   = rand_range(0, drain_sent_delay_max);
          end
        end else if (i_hold_mask[flit.bucket]) begin
          holdq[src].push_back(flit);
        end else begin
          send(flit, int'(i_cfg.bucket_slice[flit.bucket]));
        end
      end
    end
  endtask

  // ===========================================================================
  // Slices: partition queues, one operation per cycle, completions
  // ===========================================================================
  task automatic slices(inout logic [NUM_SLICE-1:0] seen);
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      // Arrivals
      for (int k = 0; k < transit[slice].size(); k++) begin
        if (transit[slice][k].t_arrive <= cycle) begin
          flit_t flit;
          flit = transit[slice][k];
          transit[slice].delete(k);
          k--;
          partq[slice][flit.part].push_back(flit);
          if (!flit.token) busy_cnt[slice][flit.bucket]++;
        end
      end

      // One operation acts per cycle, round-robin over partitions that can go
      for (int step = 0; step < NUM_PART; step++) begin
        int    part;
        flit_t head;
        part = (rr_part[slice] + step) % NUM_PART;
        if (partq[slice][part].size() == 0) continue;
        head = partq[slice][part][0];
        if (head.token) begin
          void'(partq[slice][part].pop_front());
          seen[slice] = 1'b1;
          seen_cnt[slice]++;
          rr_part[slice] = (part + 1) % NUM_PART;
          break;
        end
        if (int'(i_cfg.bucket_slice[head.bucket]) != slice) begin
          tb_error($sformatf(
                   "slice %0d performs a request of bucket %0d after the table moved it",
                   slice,
                   head.bucket
                   ));
        end
        if (lines[slice].exists(head.line)) begin
          if (head.store) lines[slice][head.line].dirty = 1'b1;
          head.t_done = cycle + longint'(rand_range(1, hit_lat_max));
        end else begin
          logic  [L2_WAYS-1:0] allowed;
          int                  choice;
          int                  way;
          line_t               entry;
          allowed = i_cfg.way_mask[head.part] & ~i_frozen_ways;
          if (allowed == '0) continue;
          if (line_dirty_elsewhere(slice, head.line)) begin
            tb_error($sformatf(
                     "slice %0d reads line %0h while another slice holds it dirty", slice, head.line
                     ));
          end
          choice = rand_range(0, $countones(allowed) - 1);
          way = 0;
          for (int w = 0; w < L2_WAYS; w++) begin
            if (allowed[w]) begin
              if (choice == 0) way = w;
              choice--;
            end
          end
          entry.bucket            = head.bucket;
          entry.way               = way;
          entry.dirty             = head.store;
          entry.hc                = head.hc;
          lines[slice][head.line] = entry;
          head.t_done             = cycle + longint'(rand_range(miss_lat_min, miss_lat_max));
        end
        void'(partq[slice][part].pop_front());
        active[slice].push_back(head);
        rr_part[slice] = (part + 1) % NUM_PART;
        break;
      end

      // Completions
      for (int k = active[slice].size() - 1; k >= 0; k--) begin
        if (active[slice][k].t_done <= cycle) begin
          flit_t flit;
          flit = active[slice][k];
          active[slice].delete(k);
          busy_cnt[slice][flit.bucket]--;
          src_out[flit.src]--;
          if (flit.src < NUM_SM) part_out[flit.part]--;
          else host_part_out[flit.part]--;
          if (commit_open) begin
            if (!(flit.src < NUM_SM && exp_sm_change[flit.src]) && !exp_move_buckets[flit.bucket])
              flow_done_during_commit++;
            if (seen_event[EV_FREEZE] && !seen_event[EV_INSTALL] &&
                !(flit.src < NUM_SM && exp_sm_change[flit.src]))
              flow_done_during_ways++;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // SMs and their L1 quiesce handshake
  // ===========================================================================
  task automatic issue(int src, int part);
    flit_t flit;
    flit    = '{default: 0};
    flit.id = flit_seq;
    flit_seq++;
    flit.src     = src;
    flit.part    = part;
    flit.line    = pool_line(int'($urandom_range(line_pool - 1)));
    flit.bucket  = int'(bucket_of(LINE_ADDR_W'(flit.line)));
    flit.hc      = ($urandom_range(3) == 0);
    flit.store   = ($urandom_range(99) < store_pct);
    flit.t_issue = cycle;
    inq[src].push_back(flit);
    src_out[src]++;
    if (src < NUM_SM) begin
      part_out[part]++;
    end else begin
      host_part_out[part]++;
      host_issued++;
      if (host_first_issue < 0) host_first_issue = cycle;
    end
  endtask

  task automatic l1s();
    for (int sm = 0; sm < NUM_SM; sm++) begin
      // The L1 registers the request, the SM answers a cycle later
      quiesced_r[sm] = i_quiesce_req[sm] && idle_req_r[sm] && idle_ack_r[sm] && (src_out[sm] == 0);
      idle_ack_r[sm] = idle_req_r[sm];
      idle_req_r[sm] = i_quiesce_req[sm];
      if (!idle_req_r[sm] && !idle_ack_r[sm] && src_out[sm] < sm_outstanding_max && $urandom_range(
              99
          ) < traffic_pct) begin
        issue(sm, int'(i_cfg.sm_part[sm]));
      end
    end
    // A held host port accepts no new burst
    if (HOST_PORT && host_traffic && !i_host_hold && src_out[NUM_SM] < sm_outstanding_max &&
        $urandom_range(
            99
        ) < traffic_pct) begin
      issue(NUM_SM, int'(i_cfg.host_part));
    end
  endtask

  // The port reports idle a few cycles after its last response, as the
  // real port does after the host has taken its R and B
  function automatic bit host_idle_now();
    if (!HOST_PORT || !i_host_hold) begin
      host_idle_wait = -1;
      return 1'b0;
    end
    if (src_out[NUM_SM] != 0) begin
      host_idle_wait = -1;
      return 1'b0;
    end
    if (host_idle_wait < 0) host_idle_wait = rand_range(0, host_idle_delay_max);
    else if (host_idle_wait > 0) host_idle_wait--;
    return (host_idle_wait == 0);
  endfunction

  // ===========================================================================
  // Checks on the live configuration as it changes
  // ===========================================================================
  task automatic check_config_changes();
    // Ways: nothing left in a way whose owner changes
    if (i_cfg.way_mask != cfg_prev.way_mask) begin
      logic [L2_WAYS-1:0] moved;
      moved = '0;
      for (int part = 0; part < NUM_PART; part++) begin
        moved |= i_cfg.way_mask[part] ^ cfg_prev.way_mask[part];
      end
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        if (mbusy[slice]) tb_error($sformatf("masks installed while slice %0d is busy", slice));
        foreach (lines[slice][line]) begin
          if (moved[lines[slice][line].way]) begin
            tb_error($sformatf(
                     "masks installed with line %0h still in moving way %0d of slice %0d",
                     line,
                     lines[slice][line].way,
                     slice
                     ));
            break;
          end
        end
      end
    end

    // Buckets: the old slice holds nothing of a bucket when the table flips
    for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
      int old_slice;
      if (i_cfg.bucket_slice[bucket] == cfg_prev.bucket_slice[bucket]) continue;
      old_slice = int'(cfg_prev.bucket_slice[bucket]);
      if (!hold_prev[bucket]) tb_error($sformatf("bucket %0d flipped while not held", bucket));
      if (busy_cnt[old_slice][bucket] != 0)
        tb_error($sformatf("bucket %0d flipped with requests in old slice %0d", bucket, old_slice));
      foreach (wbs[old_slice][k]) begin
        if (wbs[old_slice][k].bucket == bucket)
          tb_error($sformatf(
                   "bucket %0d flipped with a write-back pending in slice %0d", bucket, old_slice));
      end
      foreach (lines[old_slice][line]) begin
        if (lines[old_slice][line].bucket == bucket) begin
          tb_error($sformatf(
                   "bucket %0d flipped with line %0h still in slice %0d", bucket, line, old_slice));
          break;
        end
      end
      foreach (transit[old_slice][k]) begin
        if (!transit[old_slice][k].token && transit[old_slice][k].bucket == bucket)
          tb_error($sformatf(
                   "bucket %0d flipped with a request on its way to slice %0d", bucket, old_slice));
      end
      for (int part = 0; part < NUM_PART; part++) begin
        foreach (partq[old_slice][part][k]) begin
          if (!partq[old_slice][part][k].token && partq[old_slice][part][k].bucket == bucket)
            tb_error($sformatf(
                     "bucket %0d flipped with a request queued in slice %0d", bucket, old_slice));
        end
      end
    end

    // SMs: partition and carveout change only while the SM is quiesced
    for (int sm = 0; sm < NUM_SM; sm++) begin
      if (i_cfg.sm_part[sm] != cfg_prev.sm_part[sm] || i_cfg.carveout[sm] != cfg_prev.carveout[sm])
      begin
        if (!o_quiesced[sm] || !quiesce_prev[sm] || src_out[sm] != 0)
          tb_error($sformatf("SM %0d changed partition or carveout while not quiesced", sm));
        sm_apply_cycle[sm] = cycle;
      end
      if (sm_apply_cycle[sm] >= 0 && cycle - sm_apply_cycle[sm] <= 1 && !i_quiesce_req[sm])
        tb_error($sformatf(
                 "SM %0d released %0d cycles after its new settings", sm, cycle - sm_apply_cycle[sm]
                 ));
    end
  endtask

  // ===========================================================================
  // Invariants
  // ===========================================================================
  task automatic checks();
    // No SM or host request waits in a partition without ways
    for (int part = 0; part < NUM_PART; part++) begin
      if (part_out[part] != 0 && i_cfg.way_mask[part] == '0)
        tb_error($sformatf("partition %0d has SM requests src_out and no ways", part));
      if (host_part_out[part] != 0 && i_cfg.way_mask[part] == '0 && !host_stuck_seen) begin
        tb_error(
            $sformatf(
            "partition %0d has %0d host requests outstanding and no ways", part, host_part_out[part]
            ));
        host_stuck_seen = 1'b1;
      end
    end
    // The host partition changes only with no host request in flight
    if (HOST_PORT && i_cfg.host_part != cfg_prev.host_part && src_out[NUM_SM] != 0)
      tb_error($sformatf("host partition changed with %0d host requests in flight", src_out[NUM_SM]
               ));
    // Nothing waits forever
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      for (int part = 0; part < NUM_PART; part++) begin
        if (partq[slice][part].size() != 0 &&
            cycle - partq[slice][part][0].t_issue > hang_limit) begin
          tb_error(
              $sformatf(
              "request waits over %0d cycles in slice %0d partition %0d", hang_limit, slice, part));
          partq[slice][part][0].t_issue = cycle;
        end
      end
    end
  endtask

  // ===========================================================================
  // Queries for the tests
  // ===========================================================================
  function automatic int seen_count(int slice);
    return seen_cnt[slice];
  endfunction

  function automatic int total_outstanding();
    int total;
    total = 0;
    for (int src = 0; src < NUM_SRC; src++) total += src_out[src];
    return total;
  endfunction

  function automatic int host_outstanding();
    return HOST_PORT ? src_out[NUM_SM] : 0;
  endfunction

  function automatic int dirty_lines();
    int total;
    total = 0;
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      foreach (lines[slice][line]) if (lines[slice][line].dirty) total++;
    end
    return total;
  endfunction

  // Lines selected by a clean or clean-invalidate that are still dirty or
  // still present afterwards, among those present before it started
  function automatic int lines_matching(maint_cmd_t cmd, bit dirty_only);
    int total;
    total = 0;
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      foreach (lines[slice][line]) begin
        if (cmd_selects(cmd, line, lines[slice][line]) && (!dirty_only || lines[slice][line].dirty))
          total++;
      end
    end
    return total;
  endfunction

  // Fill every slice with dirty lines, each in a way of its partition
  task automatic preload_dirty(int part, int count);
    for (int k = 0; k < count; k++) begin
      longint               line;
      int                   bucket;
      int                   slice;
      int                   way;
      line_t                entry;
      logic   [L2_WAYS-1:0] allowed;
      line = pool_line(line_pool + k);
      bucket = int'(bucket_of(LINE_ADDR_W'(line)));
      slice = int'(i_cfg.bucket_slice[bucket]);
      allowed = i_cfg.way_mask[part];
      way = 0;
      for (int w = k % L2_WAYS; w < k % L2_WAYS + L2_WAYS; w++) begin
        if (allowed[w%L2_WAYS]) begin
          way = w % L2_WAYS;
          break;
        end
      end
      entry.bucket       = bucket;
      entry.way          = way;
      entry.dirty        = 1'b1;
      entry.hc           = (k % 3 == 0);
      lines[slice][line] = entry;
    end
  endtask

endmodule
