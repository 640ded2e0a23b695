// =============================================================================
// tb.sv
// Self-checking L1 testbench top
// =============================================================================

module tb;
  import pbl_pkg::*;
  import pbl_l1_ref_pkg::*;

  parameter bit BUILD_I = 1'b0;
  parameter int NUM_SLICE = 16;

  localparam variant_e VARIANT = BUILD_I ? VARIANT_I : VARIANT_D;
  localparam int ACQ_LIMIT = 4;
  localparam int REL_LIMIT = 10;
  localparam int AGE_LIMIT = 20000;
  localparam int INIT_LIMIT = 4096;
  localparam int QUIESCE_LIMIT = 20000;
  localparam int READY_LIMIT = 16;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  longint                       cycle;

  logic                         sm_req_valid;
  sm_req_t                      sm_req;
  logic                         sm_req_ready;
  logic                         sm_rsp_valid;
  sm_rsp_t                      sm_rsp;
  logic                         sm_rsp_ready;
  logic                         smem_en;
  logic       [ NUM_SECTOR-1:0] smem_we;
  logic       [SMEM_ADDR_W-1:0] smem_addr;
  logic       [     LINE_W-1:0] smem_wdata;
  logic       [     LINE_W-1:0] smem_rdata;
  logic                         xreq_valid;
  xreq_flit_t                   xreq;
  logic                         xreq_credit;
  logic                         xrsp_valid;
  xrsp_flit_t                   xrsp;
  logic                         xrsp_ready;
  logic       [    CARVE_W-1:0] carveout;
  logic                         quiesce_req;
  logic                         sm_idle_req;
  logic                         sm_idle_ack;
  logic                         quiesced;
  logic                         init_done;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pbl_l1 #(
      .VARIANT  (VARIANT),
      .NUM_SLICE(NUM_SLICE)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sm_req_valid(sm_req_valid),
      .i_sm_req      (sm_req),
      .o_sm_req_ready(sm_req_ready),
      .o_sm_rsp_valid(sm_rsp_valid),
      .o_sm_rsp      (sm_rsp),
      .i_sm_rsp_ready(sm_rsp_ready),
      .i_smem_en     (smem_en),
      .i_smem_we     (smem_we),
      .i_smem_addr   (smem_addr),
      .i_smem_wdata  (smem_wdata),
      .o_smem_rdata  (smem_rdata),
      .o_xreq_valid  (xreq_valid),
      .o_xreq        (xreq),
      .i_xreq_credit (xreq_credit),
      .i_xrsp_valid  (xrsp_valid),
      .i_xrsp        (xrsp),
      .o_xrsp_ready  (xrsp_ready),
      .i_carveout    (carveout),
      .i_quiesce_req (quiesce_req),
      .o_sm_idle_req (sm_idle_req),
      .i_sm_idle_ack (sm_idle_ack),
      .o_quiesced    (quiesced),
      .o_init_done   (init_done)
  );

  pbl_l1_xbar_bfm #(
      .NUM_SLICE (NUM_SLICE),
      .SYS_TOKENS(BUILD_I)
  ) xbar (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .i_xreq_valid (xreq_valid),
      .i_xreq       (xreq),
      .o_xreq_credit(xreq_credit),
      .o_xrsp_valid (xrsp_valid),
      .o_xrsp       (xrsp),
      .i_xrsp_ready (xrsp_ready)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  mem_ref                           mem;
  rng_t                             rng;
  string                            kind;
  longint unsigned                  seed;
  longint                           max_cycles;

  req_rec                           outs             [int];
  sm_rsp_t                          done_rsp         [int];
  longint                           done_cycle       [int];
  sm_req_t                          drv_q            [               $];
  sm_req_t                          cur;
  bit                               have;
  bit                               unacked          [int];

  // per warp
  int                               warp_out         [        NUM_WARP];
  bit                               fence_pending    [        NUM_WARP];
  int                               ldat_out         [        NUM_WARP];
  longint                           last_ldat_rsp    [        NUM_WARP];
  longint unsigned                  last_ldat_gseq   [        NUM_WARP];
  longint unsigned                  acq_gseq         [        NUM_WARP];
  logic            [ REQ_TAG_W-1:0] tag_next         [        NUM_WARP];

  // random traffic knobs
  bit                               random_on;
  int                               issue_pct;
  int                               num_warps;
  int                               warp_cap;
  int                               load_pct;
  int                               store_pct;
  int                               amo_pct;
  int                               gpu_pct;
  int                               sys_pct;
  int                               hc_pct;
  int                               malformed_pct;
  int                               ext_pct;
  longint unsigned                  pool             [               $];
  longint unsigned                  next_fresh;

  // response backpressure
  bit                               bp_on;
  int                               bp_pct;
  int                               bp_run;
  longint                           last_rsp_stall;
  bit                               rsp_held;
  sm_rsp_t                          rsp_prev;

  // reset and init
  bit                               init_seen;
  bit                               in_reset;
  bit                               trace_on;
  longint                           reset_end;
  longint                           init_cycle;
  bit                               first_pending;
  int                               resets_done;

  // shared memory
  bit                               smem_on;
  int                               smem_pct;
  bit                               smem_pause;
  int                               smem_force       [               $];
  logic            [    LINE_W-1:0] smem_model       [1 << SMEM_ADDR_W];
  logic            [NUM_SECTOR-1:0] smem_known       [1 << SMEM_ADDR_W];
  bit                               smem_pipe_valid  [  SMEM_LATENCY+1];
  logic            [    LINE_W-1:0] smem_pipe_data   [  SMEM_LATENCY+1];
  logic            [NUM_SECTOR-1:0] smem_pipe_mask   [  SMEM_LATENCY+1];
  int                               smem_reads;
  int                               smem_checked;

  // statistics
  int                               lat_hist         [string]           [int];
  int                               lat_skipped      [string];
  int                               n_accepted;
  int                               n_loads;
  int                               n_bytes;
  int                               n_stores;
  int                               n_atomics;
  int                               n_fences;
  int                               n_malformed;
  int                               n_errors;
  int                               n_ack_errors;
  int                               bp_max_run;

  // bandwidth and full-resource monitors
  bit                               bw_on;
  int                               bw_cycles;
  int                               bw_ready_cycles;
  int                               bw_accepted;
  int                               bw_line_rsp;
  int                               full_mshr_cycles;
  int                               full_outq_cycles;
  int                               full_rsp_cycles;
  int                               rsp_stall_cycles;
  int                               skid_cycles;
  bit                               ready_log_on;
  bit                               ready_log        [longint];
  int                               merge_next       [               3];

  // ===========================================================================
  // Small helpers
  // ===========================================================================
  function automatic int key_of(int warp, int tag);
    return warp * 256 + tag;
  endfunction

  function automatic longint unsigned line_of(sm_req_t req);
    return longint'(req.addr[PA_W-1:LINE_OFF_W]);
  endfunction

  function automatic int carve_ways(logic [CARVE_W-1:0] code);
    return 2 * int'(code);
  endfunction

  function automatic bit is_malformed(sm_req_t req);
    if (req.scope == 2'd3) return 1;
    case (req.op)
      SM_LOAD:  return req.sector_mask == '0;
      SM_STORE: return req.byte_mask == '0;
      SM_ATOMIC: begin
        if (req.amo_op > AMO_FADD16X2) return 1;
        if (req.amo_64 && (req.amo_op == AMO_FADD32 || req.amo_op == AMO_FADD16X2)) return 1;
        if (req.amo_64 && req.addr[2:0] != 3'd0) return 1;
        if (!req.amo_64 && req.addr[1:0] != 2'd0) return 1;
        return 0;
      end
      default:  return 0;
    endcase
  endfunction

  function automatic logic [REQ_TAG_W-1:0] alloc_tag(int warp);
    logic [REQ_TAG_W-1:0] tag;
    for (int i = 0; i < 256; i++) begin
      tag            = tag_next[warp];
      tag_next[warp] = tag_next[warp] + 1'b1;
      if (!outs.exists(
              key_of(warp, int'(tag))
          ) && !(have && cur.warp == WARP_W'(warp) && cur.tag == tag))
        return tag;
    end
    test_fail("testbench ran out of request tags");
    return '0;
  endfunction

  function automatic longint unsigned fresh_line();
    next_fresh += 64'd131;
    return next_fresh;
  endfunction

  function automatic logic [LINE_W-1:0] random_line_data();
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LINE_W / 32; i++) data[32*i+:32] = rng.next();
    return data;
  endfunction

  function automatic logic [LINE_BYTES-1:0] sector_bytes(logic [NUM_SECTOR-1:0] mask);
    logic [LINE_BYTES-1:0] bytes;
    for (int s = 0; s < NUM_SECTOR; s++)
    bytes[SECTOR_BYTES*s+:SECTOR_BYTES] = {SECTOR_BYTES{mask[s]}};
    return bytes;
  endfunction

  // ===========================================================================
  // Request builders
  // ===========================================================================
  function automatic sm_req_t mk_base(int warp, sm_op_e op, logic [1:0] scope);
    sm_req_t req;
    req       = '0;
    req.op    = op;
    req.warp  = WARP_W'(warp);
    req.scope = scope_e'(scope);
    return req;
  endfunction

  function automatic sm_req_t mk_load(int warp, longint unsigned line, logic [NUM_SECTOR-1:0] mask,
                                      logic [1:0] scope);
    sm_req_t req;
    req             = mk_base(warp, SM_LOAD, scope);
    req.addr        = {line[LINE_ADDR_W-1:0], 7'(rng.next())};
    req.sector_mask = mask;
    return req;
  endfunction

  function automatic sm_req_t mk_store(int warp, longint unsigned line, logic [LINE_BYTES-1:0] mask,
                                       logic [LINE_W-1:0] data);
    sm_req_t req;
    req           = mk_base(warp, SM_STORE, 2'(rng.range(0, 2)));
    req.addr      = {line[LINE_ADDR_W-1:0], 7'd0};
    req.byte_mask = mask;
    req.data      = data;
    return req;
  endfunction

  function automatic sm_req_t mk_amo(int warp, longint unsigned line, int offset, amo_op_e op,
                                     bit is_64, logic [63:0] operand, logic [63:0] compare);
    sm_req_t req;
    req             = mk_base(warp, SM_ATOMIC, 2'(rng.range(1, 2)));
    req.addr        = {line[LINE_ADDR_W-1:0], 7'(offset)};
    req.amo_op      = op;
    req.amo_64      = is_64;
    req.amo_operand = is_64 ? operand : {32'd0, operand[31:0]};
    req.amo_compare = is_64 ? compare : {32'd0, compare[31:0]};
    return req;
  endfunction

  function automatic sm_req_t mk_fence(int warp, logic [1:0] scope, fence_e fence);
    sm_req_t req;
    req       = mk_base(warp, SM_FENCE, scope);
    req.fence = fence;
    return req;
  endfunction

  // Queue a directed request; returns its key
  function automatic int issue(sm_req_t req);
    int warp;
    warp    = int'(req.warp);
    req.tag = alloc_tag(warp);
    warp_out[warp]++;
    if (req.op == SM_FENCE) fence_pending[warp] = 1;
    done_rsp.delete(key_of(warp, int'(req.tag)));
    drv_q.push_back(req);
    return key_of(warp, int'(req.tag));
  endfunction

  // ===========================================================================
  // Random requests
  // ===========================================================================
  function automatic logic [1:0] pick_scope();
    int roll;
    roll = rng.range(0, 99);
    if (roll < sys_pct) return SCOPE_SYS;
    if (roll < sys_pct + gpu_pct) return SCOPE_GPU;
    return SCOPE_CTA;
  endfunction

  function automatic logic [LINE_BYTES-1:0] pick_store_mask();
    logic [LINE_BYTES-1:0] mask;
    int                    sector;
    int                    first;
    int                    last;
    mask   = '0;
    sector = rng.range(0, NUM_SECTOR - 1);
    case (rng.range(
        0, 5
    ))
      0: mask = '1;
      1: mask[SECTOR_BYTES*sector+:SECTOR_BYTES] = '1;
      2: begin
        first = rng.range(0, SECTOR_BYTES - 1);
        last  = rng.range(first, SECTOR_BYTES - 1);
        for (int i = first; i <= last; i++) mask[SECTOR_BYTES*sector+i] = 1'b1;
      end
      3: begin
        first = 4 * rng.range(0, LINE_BYTES / 4 - 1);
        for (int i = 0; i < 4; i++) mask[first+i] = 1'b1;
      end
      4: for (int i = 0; i < LINE_BYTES; i++) mask[i] = rng.chance(25);
      default: mask = sector_bytes(4'(rng.range(1, 15)));
    endcase
    if (mask == '0) mask[rng.range(0, LINE_BYTES-1)] = 1'b1;
    return mask;
  endfunction

  function automatic sm_req_t malformed_req(int warp, longint unsigned line);
    sm_req_t req;
    case (rng.range(
        0, 6
    ))
      0: req = mk_load(warp, line, 4'b0000, SCOPE_CTA);
      1: req = mk_load(warp, line, 4'b1111, 2'd3);
      2: req = mk_store(warp, line, '0, random_line_data());
      3: req = mk_amo(warp, line, 4 * rng.range(0, 31) + 2, AMO_ADD, 0, 1, 0);
      4: req = mk_amo(warp, line, 8 * rng.range(0, 15) + 4, AMO_ADD, 1, 1, 0);
      5: req = mk_amo(warp, line, 8 * rng.range(0, 15), AMO_FADD32, 1, 1, 0);
      6: req = mk_amo(warp, line, 8 * rng.range(0, 15), amo_op_e'(rng.range(12, 15)), 0, 1, 0);
      default: req = mk_fence(warp, 2'd3, FENCE_ACQ);
    endcase
    return req;
  endfunction

  function automatic bit gen_random(output sm_req_t req);
    int                     warp;
    int                     roll;
    int                     offset;
    bit                     is_64;
    amo_op_e                op;
    longint unsigned        line;
    logic            [63:0] compare;
    warp = rng.range(0, num_warps - 1);
    if (fence_pending[warp] || warp_out[warp] >= warp_cap) return 0;
    line = pool[rng.range(0, pool.size()-1)];
    roll = rng.range(0, 99);
    if (rng.chance(malformed_pct)) begin
      req = malformed_req(warp, line);
    end else if (roll < load_pct) begin
      req = mk_load(warp, line, 4'(rng.range(1, 15)), pick_scope());
    end else if (roll < load_pct + store_pct) begin
      req = mk_store(warp, line, pick_store_mask(), random_line_data());
    end else if (roll < load_pct + store_pct + amo_pct) begin
      op    = amo_op_e'(rng.range(0, 11));
      is_64 = (op == AMO_FADD32 || op == AMO_FADD16X2) ? 1'b0 : rng.chance(40);
      offset = is_64 ? 8 * rng.range(0, 15) : 4 * rng.range(0, 31);
      compare = {rng.next(), rng.next()};
      if (rng.chance(50))
        for (int i = 0; i < 8; i++) compare[8*i+:8] = mem.l2_byte(line * LINE_BYTES + offset + i);
      req = mk_amo(warp, line, offset, op, is_64, {rng.next(), rng.next()}, compare);
    end else begin
      req = mk_fence(warp, pick_scope(), fence_e'(rng.range(0, 1)));
    end
    req.hc  = rng.chance(hc_pct);
    req.tag = alloc_tag(warp);
    warp_out[warp]++;
    if (req.op == SM_FENCE) fence_pending[warp] = 1;
    return 1;
  endfunction

  // ===========================================================================
  // Scoreboard: acceptance
  // ===========================================================================
  function automatic void on_accept(sm_req_t req);
    req_rec          rec;
    int              warp;
    int              key;
    int              offset;
    int              sector;
    int              width;
    longint unsigned line;
    exp_store_t      store;
    exp_amo_t        amo;
    int              still  [$];

    warp = int'(req.warp);
    key  = key_of(warp, int'(req.tag));
    line = line_of(req);
    if (outs.exists(key))
      test_fail($sformatf("testbench reused tag %0d of warp %0d", req.tag, warp));
    rec                   = new();
    rec.req               = req;
    rec.malformed         = is_malformed(req);
    rec.accept_cycle      = cycle;
    rec.first_valid_cycle = -1;
    rec.accept_gseq       = mem.gseq;
    rec.base_gseq         = acq_gseq[warp];
    rec.wid_limit         = mem.next_wid;
    rec.wid               = -1;
    rec.token_mark        = xbar.next_token;
    for (int i = 0; i < LINE_BYTES; i++) rec.own_wid[i] = -1;
    n_accepted++;
    if (trace_on)
      $display(
          "%0d accept op %0d warp %0d tag %0d scope %0d fence %0d line 0x%0h mask %h",
          cycle,
          req.op,
          warp,
          req.tag,
          req.scope,
          req.fence,
          line,
          req.op == SM_LOAD ? 128'(req.sector_mask) : req.byte_mask
      );

    if (!rec.malformed) begin
      case (req.op)
        SM_LOAD: begin
          if (req.scope != SCOPE_CTA && mem.gseq > rec.base_gseq) rec.base_gseq = mem.gseq;
          for (int i = 0; i < LINE_BYTES; i++)
          if (req.sector_mask[i/SECTOR_BYTES]) rec.own_wid[i] = mem.own_wid(line * LINE_BYTES + i);
        end

        SM_STORE: begin
          rec.wid = mem.new_write(warp, 0, cycle);
          for (int s = 0; s < NUM_SECTOR; s++) begin
            if (req.byte_mask[SECTOR_BYTES*s+:SECTOR_BYTES] == '0) continue;
            store.wid       = rec.wid;
            store.byte_mask = req.byte_mask[SECTOR_BYTES*s+:SECTOR_BYTES];
            store.data      = req.data[SECTOR_W*s+:SECTOR_W];
            xbar.exp_store[line*NUM_SECTOR+s].push_back(store);
            mem.writes[rec.wid].sectors_left++;
          end
          for (int i = 0; i < LINE_BYTES; i++)
          if (req.byte_mask[i])
            mem.add_pending(line * LINE_BYTES + i, rec.wid, 1, req.data[8*i+:8]);
          unacked[rec.wid] = 1;
        end

        SM_ATOMIC: begin
          rec.wid         = mem.new_write(warp, 1, cycle);
          offset          = int'(req.addr[LINE_OFF_W-1:0]);
          sector          = offset / SECTOR_BYTES;
          width           = req.amo_64 ? 8 : 4;
          amo.wid         = rec.wid;
          amo.sector_mask = NUM_SECTOR'(1 << sector);
          amo.byte_mask   = SECTOR_BYTES'(((1 << width) - 1) << (offset % SECTOR_BYTES));
          amo.amo_op      = req.amo_op;
          amo.amo_64      = req.amo_64;
          amo.operand     = req.amo_64 ? req.amo_operand : {32'd0, req.amo_operand[31:0]};
          amo.compare     = req.amo_64 ? req.amo_compare : {32'd0, req.amo_compare[31:0]};
          xbar.exp_amo[line].push_back(amo);
          for (int i = 0; i < width; i++)
          mem.add_pending(line * LINE_BYTES + offset + i, rec.wid, 0, 0);
        end

        default: begin
          foreach (unacked[wid])
          if (mem.writes[wid].acked_cycle < 0 && !mem.writes[wid].dropped) still.push_back(wid);
          unacked.delete();
          foreach (still[i]) begin
            unacked[still[i]] = 1;
            rec.older_stores.push_back(still[i]);
          end
        end
      endcase
    end
    if (req.op == SM_LOAD || req.op == SM_ATOMIC) ldat_out[warp]++;
    outs[key] = rec;
  endfunction

  // ===========================================================================
  // Scoreboard: responses
  // ===========================================================================
  function automatic void record_latency(string name, longint latency, bit stalled);
    if (stalled) begin
      lat_skipped[name] = lat_skipped.exists(name) ? lat_skipped[name] + 1 : 1;
      return;
    end
    if (!lat_hist.exists(name) || !lat_hist[name].exists(int'(latency)))
      lat_hist[name][int'(latency)] = 0;
    lat_hist[name][int'(latency)]++;
  endfunction

  function automatic void check_load(req_rec rec, sm_rsp_t rsp);
    longint unsigned line;
    longint unsigned addr;
    bit              want_err;
    byte unsigned    value;
    int              warp;
    line     = line_of(rec.req);
    warp     = int'(rec.req.warp);
    want_err = 0;
    for (int s = 0; s < NUM_SECTOR; s++)
    if (rec.req.sector_mask[s] && xbar.err_sector.exists(line * NUM_SECTOR + s)) want_err = 1;
    if (want_err) begin
      if (rsp.err != ERR_DATA)
        test_fail($sformatf(
                  "load warp %0d tag %0d line 0x%0h: err %0d, expected ERR_DATA",
                  warp,
                  rsp.tag,
                  line,
                  rsp.err
                  ));
      n_errors++;
      return;
    end
    if (rsp.err != ERR_NONE)
      test_fail($sformatf(
                "load warp %0d tag %0d line 0x%0h: err %0d, expected ERR_NONE",
                warp,
                rsp.tag,
                line,
                rsp.err
                ));
    for (int i = 0; i < LINE_BYTES; i++) begin
      value = rsp.data[8*i+:8];
      addr  = line * LINE_BYTES + i;
      if (!rec.req.sector_mask[i/SECTOR_BYTES]) begin
        if (value != 0)
          test_fail($sformatf(
                    "load warp %0d tag %0d line 0x%0h: byte %0d outside the sectors is %02h",
                    warp,
                    rsp.tag,
                    line,
                    i,
                    value
                    ));
      end else if (!mem.legal(
              addr, value, warp, rec.base_gseq, rec.own_wid[i], rec.wid_limit
          )) begin
        test_fail($sformatf(
                  "load warp %0d tag %0d scope %0d line 0x%0h byte %0d returned %02h, not a legal value (%s), accepted at %0d",
                  warp,
                  rsp.tag,
                  rec.req.scope,
                  line,
                  i,
                  value,
                  mem.describe(
                      addr, rec.base_gseq, rec.own_wid[i]
                  ),
                  rec.accept_cycle
                  ));
      end else begin
        n_bytes++;
      end
    end
    n_loads++;
  endfunction

  function automatic void check_fence(req_rec rec);
    int              warp;
    longint          ref_cycle;
    longint          latency;
    longint          last_ack;
    longint unsigned ref_gseq;
    bit              stalled;
    bit              token_ok;
    string           name;
    write_rec        write;

    warp      = int'(rec.req.warp);
    ref_cycle = rec.accept_cycle;
    ref_gseq  = rec.accept_gseq;
    if (last_ldat_rsp[warp] > ref_cycle) begin
      ref_cycle = last_ldat_rsp[warp];
      ref_gseq  = last_ldat_gseq[warp];
    end
    if (ldat_out[warp] != 0)
      test_fail($sformatf(
                "fence of warp %0d completed with %0d earlier loads or atomics unanswered",
                warp,
                ldat_out[warp]
                ));

    if (rec.req.fence == FENCE_ACQ) begin
      if (rec.req.scope == SCOPE_CTA) begin
        record_latency("cta_acquire", rec.first_valid_cycle - ref_cycle, 0);
      end else if (rec.req.scope == SCOPE_SYS && BUILD_I) begin
        token_ok = 0;
        latency  = 0;
        foreach (xbar.token_done[id]) begin
          if (id >= rec.token_mark && xbar.token_sent[id] >= rec.accept_cycle &&
              xbar.token_done[id] < rec.first_valid_cycle) begin
            token_ok = 1;
            latency  = rec.first_valid_cycle - xbar.token_done[id];
          end
        end
        if (!token_ok)
          test_fail($sformatf(
                    "SYS acquire of warp %0d completed before all %0d slices answered a SYS_ACQ token sent after it",
                    warp,
                    NUM_SLICE
                    ));
        record_latency("sys_acquire_after_tokens", latency, 0);
        if (ref_gseq > acq_gseq[warp]) acq_gseq[warp] = ref_gseq;
      end else begin
        name    = (rec.req.scope == SCOPE_GPU) ? "gpu_acquire" : "sys_acquire";
        latency = rec.first_valid_cycle - ref_cycle;
        stalled = last_rsp_stall >= ref_cycle;
        if (!stalled && latency > ACQ_LIMIT)
          test_fail($sformatf(
                    "%s of warp %0d took %0d cycles, limit %0d (accepted %0d, last answer %0d)",
                    name,
                    warp,
                    latency,
                    ACQ_LIMIT,
                    rec.accept_cycle,
                    last_ldat_rsp[warp]
                    ));
        record_latency(name, latency, stalled);
        if (ref_gseq > acq_gseq[warp]) acq_gseq[warp] = ref_gseq;
      end
    end else begin
      if (rec.req.scope == SCOPE_CTA) begin
        record_latency("cta_release", rec.first_valid_cycle - ref_cycle, 0);
      end else begin
        name     = (rec.req.scope == SCOPE_GPU) ? "gpu_release" : "sys_release";
        last_ack = ref_cycle;
        foreach (rec.older_stores[i]) begin
          write = mem.writes[rec.older_stores[i]];
          if (write.dropped) continue;
          if (write.acked_cycle < 0 || write.acked_cycle >= rec.first_valid_cycle)
            test_fail($sformatf(
                      "%s of warp %0d completed before store %0d (warp %0d) was acknowledged by L2",
                      name,
                      warp,
                      write.wid,
                      write.warp
                      ));
          if (write.acked_cycle > last_ack) last_ack = write.acked_cycle;
        end
        latency = rec.first_valid_cycle - last_ack;
        stalled = last_rsp_stall >= last_ack;
        if (!stalled && latency > REL_LIMIT)
          test_fail($sformatf(
                    "%s of warp %0d answered %0d cycles after the last acknowledge, limit %0d",
                    name,
                    warp,
                    latency,
                    REL_LIMIT
                    ));
        record_latency(name, latency, stalled);
      end
    end
    n_fences++;
  endfunction

  function automatic void on_response(sm_rsp_t rsp);
    req_rec rec;
    int     warp;
    int     key;
    warp = int'(rsp.warp);
    key  = key_of(warp, int'(rsp.tag));
    if (!outs.exists(key))
      test_fail($sformatf(
                "response for warp %0d tag %0d, which has no request outstanding", warp, rsp.tag));
    rec = outs[key];
    outs.delete(key);
    if (trace_on)
      $display(
          "%0d response op %0d warp %0d tag %0d err %0d first valid %0d",
          cycle,
          rsp.op,
          warp,
          rsp.tag,
          rsp.err,
          rec.first_valid_cycle
      );
    if (rsp.op != rec.req.op)
      test_fail(
          $sformatf(
          "response op %0d for warp %0d tag %0d, request op %0d", rsp.op, warp, rsp.tag, rec.req.op
          ));

    if (rec.malformed) begin
      if (rsp.err != ERR_MALFORMED)
        test_fail(
            $sformatf(
            "malformed request op %0d of warp %0d answered with err %0d", rec.req.op, warp, rsp.err
            ));
      n_malformed++;
    end else begin
      if (rsp.err == ERR_MALFORMED)
        test_fail($sformatf(
                  "well-formed request op %0d of warp %0d tag %0d answered ERR_MALFORMED",
                  rec.req.op,
                  warp,
                  rsp.tag
                  ));
      case (rec.req.op)
        SM_LOAD: check_load(rec, rsp);
        SM_STORE: begin
          // an ACK flit with an error makes the store answer ERR_DATA
          if (rsp.err != (xbar.ack_err_wid.exists(rec.wid) ? ERR_DATA : ERR_NONE) || rsp.data != '0)
            test_fail($sformatf(
                      "store response of warp %0d tag %0d: err %0d (ACK error %0d), data not zero %0d",
                      warp,
                      rsp.tag,
                      rsp.err,
                      xbar.ack_err_wid.exists(
                          rec.wid
                      ),
                      rsp.data != '0
                      ));
          if (rsp.err == ERR_DATA) n_ack_errors++;
          if (mem.writes[rec.wid].acked_cycle < 0 ||
              mem.writes[rec.wid].acked_cycle >= rec.first_valid_cycle)
            test_fail($sformatf(
                      "store of warp %0d tag %0d answered before L2 acknowledged every sector",
                      warp,
                      rsp.tag
                      ));
          n_stores++;
        end
        SM_ATOMIC: begin
          if (!xbar.amo_old.exists(rec.wid))
            test_fail($sformatf(
                      "atomic of warp %0d tag %0d answered before its L2 result", warp, rsp.tag));
          if (xbar.err_sector.exists(
                  line_of(rec.req) * NUM_SECTOR + longint'(rec.req.addr[LINE_OFF_W-1:SECTOR_OFF_W])
              )) begin
            if (rsp.err != ERR_DATA)
              test_fail($sformatf(
                        "atomic of warp %0d tag %0d on a sector with an error: err %0d, expected ERR_DATA",
                        warp,
                        rsp.tag,
                        rsp.err
                        ));
            n_errors++;
          end else if (rsp.err != ERR_NONE || rsp.data[63:0] != xbar.amo_old[rec.wid])
            test_fail($sformatf(
                      "atomic of warp %0d tag %0d returned %h err %0d, old value %h",
                      warp,
                      rsp.tag,
                      rsp.data[63:0],
                      rsp.err,
                      xbar.amo_old[rec.wid]
                      ));
          n_atomics++;
        end
        default: begin
          if (rsp.err != ERR_NONE || rsp.data != '0)
            test_fail($sformatf(
                      "fence response of warp %0d tag %0d: err %0d, data not zero %0d",
                      warp,
                      rsp.tag,
                      rsp.err,
                      rsp.data != '0
                      ));
          check_fence(rec);
        end
      endcase
    end

    if (rec.req.op == SM_LOAD || rec.req.op == SM_ATOMIC) begin
      ldat_out[warp]--;
      last_ldat_rsp[warp]  = cycle;
      last_ldat_gseq[warp] = mem.gseq;
    end
    if (rec.req.op == SM_FENCE) fence_pending[warp] = 0;
    warp_out[warp]--;
    done_rsp[key]   = rsp;
    done_cycle[key] = cycle;
  endfunction

  // ===========================================================================
  // Reset bookkeeping
  // ===========================================================================
  function automatic void model_reset();
    outs.delete();
    unacked.delete();
    mem.drop_pending();
    for (int w = 0; w < NUM_WARP; w++) begin
      warp_out[w]      = 0;
      fence_pending[w] = 0;
      ldat_out[w]      = 0;
      last_ldat_rsp[w] = -1;
      acq_gseq[w]      = mem.gseq;
    end
    if (have) begin
      warp_out[cur.warp] = 1;
      if (cur.op == SM_FENCE) fence_pending[cur.warp] = 1;
    end
    foreach (drv_q[i]) begin
      warp_out[drv_q[i].warp]++;
      if (drv_q[i].op == SM_FENCE) fence_pending[drv_q[i].warp] = 1;
    end
    for (int r = 0; r < (1 << SMEM_ADDR_W); r++) smem_known[r] = '0;
    for (int i = 0; i <= SMEM_LATENCY; i++) smem_pipe_valid[i] = 0;
    rsp_held  = 0;
    init_seen = 0;
  endfunction

  // ===========================================================================
  // Cycle behaviour: SM side
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles && max_cycles > 0)
      test_fail($sformatf("cycle watchdog at %0d cycles", max_cycles));

    if (!rst_n) begin
      // Readies are low in every cycle of a reset. The valids are registered
      // and the reset takes effect at its first edge, so they are checked from
      // the second cycle on.
      if (sm_req_ready || xrsp_ready)
        test_fail($sformatf(
                  "port ready in reset: sm_req_ready %0d xrsp_ready %0d", sm_req_ready, xrsp_ready
                  ));
      if (in_reset && (sm_rsp_valid || xreq_valid))
        test_fail($sformatf(
                  "port active in reset: sm_rsp_valid %0d xreq_valid %0d", sm_rsp_valid, xreq_valid
                  ));
      model_reset();
      reset_end <= cycle;
      in_reset = 1;
    end else begin
      in_reset = 0;
      // init walk
      if (!init_seen) begin
        if (sm_req_ready && !init_done) test_fail("o_sm_req_ready asserted before o_init_done");
        if (init_done) begin
          init_seen  = 1;
          init_cycle = cycle;
        end else if (cycle - reset_end > INIT_LIMIT) begin
          test_fail($sformatf("init walk did not end within %0d cycles", INIT_LIMIT));
        end
      end else if (!init_done) begin
        test_fail("o_init_done fell outside reset");
      end

      // first access after reset
      if (first_pending && init_seen) begin
        if (sm_req_valid && sm_req_ready) begin
          $display("first request after reset accepted %0d cycles after o_init_done",
                   cycle - init_cycle);
          first_pending = 0;
        end else if (cycle > init_cycle + READY_LIMIT) begin
          test_fail($sformatf(
                    "o_sm_req_ready not asserted within %0d cycles of o_init_done", READY_LIMIT));
        end
      end

      // response monitor
      if (rsp_held && !(sm_rsp_valid && sm_rsp == rsp_prev))
        test_fail("SM response changed or dropped before it was accepted");
      if (sm_rsp_valid) begin
        int key;
        key = key_of(int'(sm_rsp.warp), int'(sm_rsp.tag));
        if (outs.exists(key) && outs[key].first_valid_cycle < 0)
          outs[key].first_valid_cycle = cycle;
        if (sm_rsp_ready) on_response(sm_rsp);
      end
      rsp_held = sm_rsp_valid && !sm_rsp_ready;
      rsp_prev = sm_rsp;
      if (!sm_rsp_ready) last_rsp_stall = cycle;

      // bandwidth and full-resource monitors
      if (bw_on) begin
        bw_cycles++;
        if (sm_rsp_ready) bw_ready_cycles++;
        if (sm_req_valid && sm_req_ready) bw_accepted++;
        if (sm_rsp_valid && sm_rsp_ready && sm_rsp.op == SM_LOAD && sm_rsp.err == ERR_NONE)
          bw_line_rsp++;
      end
      if (!dut.u_pipe.mshr_ok) full_mshr_cycles++;
      if (!dut.u_pipe.outq_ok) full_outq_cycles++;
      if (!dut.u_pipe.rsp_ok) full_rsp_cycles++;
      if (sm_rsp_valid && !sm_rsp_ready) rsp_stall_cycles++;
      if (dut.u_mshr.skid_valid_r) skid_cycles++;
      if (ready_log_on) ready_log[cycle] = sm_rsp_ready;

      // merge write-back with the next operation on the same way pair in P2
      if (dut.u_pipe.p4_valid_r && dut.u_pipe.p4_merge_r && dut.u_pipe.p2_valid_r &&
          dut.u_pipe.p2_way[L1_WAY_W-1:1] == dut.u_pipe.p4_way_r[L1_WAY_W-1:1]) begin
        case (dut.u_pipe.p2_op_r.op)
          pbl_l1_pkg::OP_INSTALL: merge_next[0]++;
          pbl_l1_pkg::OP_LOAD:    merge_next[1]++;
          pbl_l1_pkg::OP_STORE:   merge_next[2]++;
          default: ;
        endcase
      end

      // request handshake
      if (sm_req_valid && sm_req_ready) begin
        on_accept(sm_req);
        have = 0;
      end

      // age watchdog
      if (cycle % 64 == 0)
        foreach (outs[key])
        if (cycle - outs[key].accept_cycle > AGE_LIMIT)
          test_fail($sformatf(
                    "request op %0d warp %0d tag %0d unanswered for %0d cycles",
                    outs[key].req.op,
                    outs[key].req.warp,
                    outs[key].req.tag,
                    AGE_LIMIT
                    ));
    end

    // next request
    if (!have && !sm_idle_req) begin
      if (drv_q.size() != 0) begin
        cur  = drv_q.pop_front();
        have = 1;
      end else if (random_on && rst_n && rng.chance(issue_pct)) begin
        have = gen_random(cur);
      end
    end
    sm_req_valid <= have;
    sm_req       <= have ? cur : '0;

    // response backpressure, in runs of at most bp_max_run cycles
    if (bp_on && bp_run < bp_max_run && rng.chance(bp_pct)) begin
      sm_rsp_ready <= 1'b0;
      bp_run++;
    end else begin
      sm_rsp_ready <= 1'b1;
      bp_run = 0;
    end

    // idle handshake
    sm_idle_ack <= sm_idle_req && !have;
  end

  // ===========================================================================
  // Cycle behaviour: shared-memory port
  // ===========================================================================
  always @(posedge clk) begin
    int                    row;
    int                    way;
    logic [NUM_SECTOR-1:0] we;
    logic [    LINE_W-1:0] data;
    if (rst_n && smem_pipe_valid[SMEM_LATENCY]) begin
      for (int s = 0; s < NUM_SECTOR; s++)
      if (smem_pipe_mask[SMEM_LATENCY][s] &&
            smem_rdata[SECTOR_W*s+:SECTOR_W] != smem_pipe_data[SMEM_LATENCY][SECTOR_W*s+:SECTOR_W])
        test_fail($sformatf("shared-memory read sector %0d differs from the expected copy", s));
      smem_checked++;
    end
    for (int i = SMEM_LATENCY; i > 0; i--) begin
      smem_pipe_valid[i] = smem_pipe_valid[i-1];
      smem_pipe_data[i]  = smem_pipe_data[i-1];
      smem_pipe_mask[i]  = smem_pipe_mask[i-1];
    end
    smem_pipe_valid[0] = 0;

    smem_en <= 1'b0;
    smem_we <= '0;
    if (rst_n && init_seen && smem_force.size() != 0 && !quiesce_req) begin
      // directed write of a whole row
      row = smem_force.pop_front();
      for (int i = 0; i < LINE_W / 32; i++) data[32*i+:32] = rng.next();
      smem_en    <= 1'b1;
      smem_addr  <= SMEM_ADDR_W'(row);
      smem_we    <= '1;
      smem_wdata <= data;
      if (row / L1_SETS < carve_ways(carveout)) begin
        smem_model[row] = data;
        smem_known[row] = '1;
      end
    end else if (rst_n && init_seen && smem_on && !smem_pause && !quiesce_req && rng.chance(
            smem_pct
        )) begin
      way = (carve_ways(carveout) != 0 && rng.chance(85)) ? rng.range(0, carve_ways(carveout) - 1) :
          rng.range(0, L1_WAYS - 1);
      row = way * L1_SETS + rng.range(0, 15) * (rng.chance(50) ? 1 : 7);
      smem_en   <= 1'b1;
      smem_addr <= SMEM_ADDR_W'(row);
      if (rng.chance(50)) begin
        we = 4'(rng.range(1, 15));
        for (int i = 0; i < LINE_W / 32; i++) data[32*i+:32] = rng.next();
        smem_we    <= we;
        smem_wdata <= data;
        if (way < carve_ways(carveout))
          for (int s = 0; s < NUM_SECTOR; s++)
          if (we[s]) begin
            smem_model[row][SECTOR_W*s+:SECTOR_W] = data[SECTOR_W*s+:SECTOR_W];
            smem_known[row][s] = 1'b1;
          end
      end else begin
        smem_wdata <= '0;
        smem_pipe_valid[0] = 1;
        smem_reads++;
        if (way < carve_ways(carveout)) begin
          smem_pipe_data[0] = smem_model[row];
          smem_pipe_mask[0] = smem_known[row];
        end else begin
          smem_pipe_data[0] = '0;
          smem_pipe_mask[0] = '1;
        end
      end
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_key(int key, int limit = 5000);
    int waited;
    waited = 0;
    while (!done_rsp.exists(
        key
    )) begin
      step();
      waited++;
      if (waited > limit)
        test_fail($sformatf(
                  "no response for warp %0d tag %0d within %0d cycles", key / 256, key % 256, limit
                  ));
    end
  endtask

  task automatic drain(int limit = 30000);
    int waited;
    random_on = 0;
    waited    = 0;
    while (drv_q.size() != 0 || have || outs.size() != 0 || !xbar.idle()) begin
      step();
      waited++;
      if (waited > limit) begin
        foreach (outs[key])
        $display(
            "outstanding: op %0d warp %0d tag %0d accepted at %0d",
            outs[key].req.op,
            outs[key].req.warp,
            outs[key].req.tag,
            outs[key].accept_cycle
        );
        test_fail(
            $sformatf(
            "traffic did not drain within %0d cycles (%0d requests outstanding)", limit, outs.size()
            ));
      end
    end
    if (xbar.expected_left() != 0)
      test_fail($sformatf("%0d store or atomic flits were never sent", xbar.expected_left()));
  endtask

  task automatic reset_dut(int count);
    step();
    rst_n = 1'b0;
    step(count);
    rst_n = 1'b1;
    resets_done++;
  endtask

  task automatic start(logic [CARVE_W-1:0] code);
    carveout = code;
    reset_dut(8);
    while (!init_seen) step();
    step(2);
  endtask

  task automatic wait_until_quiesced();
    int waited;
    waited = 0;
    while (!quiesced) begin
      step();
      waited++;
      if (waited > QUIESCE_LIMIT) begin
        $display("idle: pipe %0d mshr %0d out %0d fence %0d rsp %0d ack %0d", dut.pipe_idle,
                 dut.mshr_idle, dut.out_idle, dut.fence_idle, dut.rsp_idle, sm_idle_ack);
        test_fail("o_quiesced not asserted after a quiesce request");
      end
    end
  endtask

  task automatic change_carveout(logic [CARVE_W-1:0] code);
    int old_ways;
    int waited;
    smem_pause  = 1;
    quiesce_req = 1'b1;
    wait_until_quiesced();
    if (outs.size() != 0)
      test_fail($sformatf("o_quiesced with %0d SM requests unanswered", outs.size()));
    if (!xbar.idle()) test_fail("o_quiesced while crossbar traffic is still in flight");
    old_ways = carve_ways(carveout);
    carveout = code;
    for (int r = 0; r < (1 << SMEM_ADDR_W); r++)
      if (r / L1_SETS >= old_ways || r / L1_SETS >= carve_ways(code)) smem_known[r] = '0;
    step(4);
    quiesce_req = 1'b0;
    waited      = 0;
    while (quiesced || sm_idle_req) begin
      step();
      waited++;
      if (waited > 1000) test_fail("L1 did not leave quiesce after the request was dropped");
    end
    smem_pause = 0;
  endtask

  function automatic void expect_data(int key, longint unsigned line, logic [LINE_BYTES-1:0] mask,
                                      logic [LINE_W-1:0] data, string what);
    for (int i = 0; i < LINE_BYTES; i++)
    if (mask[i] && done_rsp[key].data[8*i+:8] != data[8*i+:8])
      test_fail($sformatf(
                "%s: line 0x%0h byte %0d is %02h, expected %02h",
                what,
                line,
                i,
                done_rsp[key].data[8*i+:8],
                data[8*i+:8]
                ));
  endfunction

  function automatic void build_pool(int per_set);
    longint unsigned base;
    int              sets [4];
    pool.delete();
    base = 64'h0_0123_4000 ^ (64'(rng.next()) & 64'h0_00FF_C000);
    sets = '{3, 64, 127, rng.range(0, 127)};
    foreach (sets[i])
    for (int t = 0; t < per_set; t++) pool.push_back(base + longint'(t * L1_SETS + sets[i]));
    for (int i = 0; i < 16; i++) pool.push_back(base + longint'(rng.range(0, 1 << 16)));
  endfunction

  function automatic void traffic_defaults();
    issue_pct     = 70;
    num_warps     = 16;
    warp_cap      = 6;
    load_pct      = 45;
    store_pct     = 25;
    amo_pct       = 12;
    gpu_pct       = 25;
    sys_pct       = 10;
    hc_pct        = 30;
    malformed_pct = 0;
    ext_pct       = 0;
  endfunction

  function automatic void fast_xbar();
    xbar.credit_pct = 100;
    xbar.proc_pct   = 100;
    xbar.rsp_pct    = 100;
    xbar.lat_min    = 1;
    xbar.lat_max    = 1;
  endfunction

  // Random traffic until count requests are accepted, with external writes
  task automatic run_random(int count);
    int              target;
    longint unsigned line;
    target    = n_accepted + count;
    random_on = 1;
    while (n_accepted < target) begin
      step();
      if (ext_pct != 0 && rng.chance(ext_pct)) begin
        line = pool[rng.range(0, pool.size()-1)];
        xbar.ext_write(line, pick_store_mask(), random_line_data());
      end
    end
    random_on = 0;
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  // Acquires cycle the epoch while fills are out; no merge into and no
  // install from the MSHRs opened before them.
  task automatic test_dr01(logic [1:0] scope);
    longint unsigned              line_x;
    longint unsigned              line_y;
    int                           key_x;
    int                           key_y;
    int                           key;
    int                           count;
    int                           waited;
    logic            [LINE_W-1:0] fresh_x;
    logic            [LINE_W-1:0] fresh_y;
    fast_xbar();
    start(0);
    line_x = fresh_line();
    line_y = fresh_line();
    xbar.hold_line[line_x] = 1;
    xbar.hold_line[line_y] = 1;
    key_x = issue(mk_load(0, line_x, 4'hF, SCOPE_CTA));
    key_y = issue(mk_load(9, line_y, 4'hF, SCOPE_CTA));
    waited = 0;
    while (xbar.reads_of(
        line_x
    ) == 0 || xbar.reads_of(
        line_y
    ) == 0) begin
      step();
      if (++waited > 200) test_fail("the two misses never reached the slice model");
    end
    xbar.ext_write(line_x, '1, random_line_data());
    xbar.ext_write(line_y, '1, random_line_data());
    fresh_x = mem.l2_line(line_x);
    fresh_y = mem.l2_line(line_y);
    for (int w = 1; w <= 8; w++) wait_key(issue(mk_fence(w, scope, FENCE_ACQ)));

    count = xbar.loads_to(line_x);
    key = issue(mk_load(8, line_x, 4'hF, SCOPE_CTA));
    waited = 0;
    while (xbar.loads_to(
        line_x
    ) == count) begin
      step();
      if (++waited > 200)
        test_fail("load after eight acquires merged into the MSHR opened before them");
    end
    xbar.hold_line.delete(line_x);
    wait_key(key_x);
    wait_key(key);
    expect_data(key, line_x, '1, fresh_x, "load after eight acquires");

    xbar.hold_line.delete(line_y);
    wait_key(key_y);
    step(20);
    count = xbar.loads_to(line_y);
    key   = issue(mk_load(8, line_y, 4'hF, SCOPE_CTA));
    wait_key(key);
    if (xbar.loads_to(line_y) != count + 1)
      test_fail("line was installed from a fill that the acquires had closed");
    expect_data(key, line_y, '1, fresh_y, "load after the closed fill");
    drain();
  endtask

  // Acquire storm under a stream of hits
  task automatic test_dr02();
    longint unsigned hot           [8];
    int              acquires;
    int              loads;
    int              warp;
    int              next_acq_warp;
    int              gap;
    fast_xbar();
    start(0);
    foreach (hot[i]) begin
      hot[i] = fresh_line();
      void'(issue(mk_load(i, hot[i], 4'hF, SCOPE_CTA)));
    end
    drain();
    acquires      = 0;
    loads         = 0;
    next_acq_warp = 48;
    for (int c = 0; c < 3000; c++) begin
      gap = (c < 1500) ? 12 : 3;
      if (drv_q.size() < 2) begin
        if (c % gap == 0 && !fence_pending[next_acq_warp]) begin
          void'(issue(mk_fence(next_acq_warp, SCOPE_GPU, FENCE_ACQ)));
          next_acq_warp = (next_acq_warp == 63) ? 48 : next_acq_warp + 1;
          acquires++;
        end else begin
          warp = c % 32;
          if (warp_out[warp] < 4) begin
            void'(issue(mk_load(warp, hot[rng.range(0, 7)], 4'hF, SCOPE_CTA)));
            loads++;
          end
        end
      end
      step();
    end
    drain();
    $display("acquire storm: %0d acquires, %0d loads, %0d LOAD flits", acquires, loads,
             xbar.load_flits_total);
    if (acquires < 200) test_fail("acquire storm issued too few acquires");
  endtask

  // Nine warps on one missing line, then a 33rd miss under 32 outstanding
  task automatic test_dr06();
    longint unsigned              line_x;
    int                           keys     [$];
    logic            [LINE_W-1:0] expected;
    fast_xbar();
    start(0);
    line_x = fresh_line();
    xbar.hold_line[line_x] = 1;
    for (int w = 0; w < 9; w++) keys.push_back(issue(mk_load(w, line_x, 4'hF, SCOPE_CTA)));
    step(100);
    if (xbar.loads_to(line_x) < 2)
      test_fail($sformatf(
                "nine loads of one line sent %0d LOAD flit(s); one MSHR merges eight",
                xbar.loads_to(
                    line_x
                )
                ));
    expected = mem.l2_line(line_x);
    xbar.hold_line.delete(line_x);
    foreach (keys[i]) begin
      wait_key(keys[i]);
      expect_data(keys[i], line_x, '1, expected, "merged load");
    end

    keys.delete();
    xbar.freeze_rsp = 1;
    for (int i = 0; i < 33; i++) keys.push_back(issue(mk_load(i, fresh_line(), 4'hF, SCOPE_CTA)));
    step(300);
    $display("misses outstanding with responses frozen: %0d", xbar.loads_open);
    if (xbar.loads_open > L1_MSHRS)
      test_fail($sformatf(
                "%0d line fetches outstanding, more than %0d MSHRs", xbar.loads_open, L1_MSHRS));
    if (done_rsp.exists(keys[32])) test_fail("33rd miss answered while every fill was held");
    xbar.freeze_rsp = 0;
    foreach (keys[i]) wait_key(keys[i], 5000);
    drain();
  endtask

  // Two-warp WRC on one SM: the release of warp b waits for warp a's store
  task automatic test_dr07();
    longint unsigned              line_x;
    int                           key_store;
    int                           key_load;
    int                           key_rel;
    int                           waited;
    logic            [LINE_W-1:0] data;
    logic            [       1:0] scope;
    fast_xbar();
    start(0);
    for (int round = 0; round < 2; round++) begin
      scope  = round == 0 ? SCOPE_GPU : SCOPE_SYS;
      line_x = fresh_line();
      wait_key(issue(mk_load(1, line_x, 4'hF, SCOPE_CTA)));
      xbar.hold_line[line_x] = 1;
      data                   = random_line_data();
      key_store              = issue(mk_store(1, line_x, sector_bytes(4'b0001), data));
      waited                 = 0;
      while (xbar.exp_store[line_x*NUM_SECTOR].size() != 0 || have || drv_q.size() != 0) begin
        step();
        if (++waited > 200) test_fail("store flit of warp a never left the L1");
      end
      key_load = issue(mk_load(2, line_x, 4'b0001, SCOPE_CTA));
      wait_key(key_load);
      expect_data(key_load, line_x, sector_bytes(4'b0001), data, "warp b load after warp a store");
      key_rel = issue(mk_fence(2, scope, FENCE_REL));
      step(60);
      if (done_rsp.exists(key_rel))
        test_fail("release of warp b completed while warp a's store was unacknowledged");
      xbar.hold_line.delete(line_x);
      wait_key(key_rel);
      wait_key(key_store);
    end
    drain();
  endtask

  // Store swept across the fill and install of the same line
  task automatic sweep_store(bit align_to_data, int first, int last, bit partial = 0);
    longint unsigned                  line_x;
    int                               key_fill;
    int                               key_store;
    int                               key_next;
    int                               waited;
    logic            [LINE_BYTES-1:0] mask;
    logic            [    LINE_W-1:0] data;
    fast_xbar();
    start(0);
    for (int offset = first; offset <= last; offset++) begin
      for (int variant = 0; variant < 3; variant++) begin
        line_x = fresh_line();
        xbar.hold_line[line_x] = 1;
        key_fill = issue(mk_load(0, line_x, 4'hF, SCOPE_CTA));
        waited = 0;
        while (xbar.reads_of(
            line_x
        ) == 0) begin
          step();
          if (++waited > 200) test_fail("miss never reached the slice model");
        end
        step(4);
        if (partial) mask = partial_mask(variant);
        else
          mask = (variant == 0) ? '1 : (variant == 1) ? sector_bytes(4'b0100) : pick_store_mask();
        data = random_line_data();
        if (align_to_data) begin
          xbar.hold_line.delete(line_x);
          while (xbar.data_to(line_x) < NUM_SECTOR) step();
          step(offset);
          key_store = issue(mk_store(1, line_x, mask, data));
        end else if (offset < 0) begin
          key_store = issue(mk_store(1, line_x, mask, data));
          step(-offset);
          xbar.hold_line.delete(line_x);
        end else begin
          xbar.hold_line.delete(line_x);
          step(offset);
          key_store = issue(mk_store(1, line_x, mask, data));
        end
        key_next = issue(mk_load(1, line_x, 4'hF, SCOPE_CTA));
        wait_key(key_fill);
        wait_key(key_next);
        expect_data(key_next, line_x, mask, data, $sformatf(
                    "load right after store, offset %0d", offset));
        wait_key(key_store);
        step(20);
        key_next = issue(mk_load(1, line_x, 4'hF, SCOPE_CTA));
        wait_key(key_next);
        expect_data(key_next, line_x, mask, data, $sformatf(
                    "later load after store, offset %0d", offset));
      end
    end
    drain();
  endtask

  // GPU-scope polling sees a value written at L2
  task automatic test_rv5();
    longint unsigned              line_x;
    int                           key;
    int                           key_cta;
    int                           count;
    int                           waited;
    logic            [LINE_W-1:0] value;
    fast_xbar();
    start(0);
    line_x = fresh_line();
    wait_key(issue(mk_load(3, line_x, 4'hF, SCOPE_CTA)));
    for (int round = 0; round < 40; round++) begin
      if (round % 4 == 3) xbar.ext_write(line_x, pick_store_mask(), random_line_data());
      value = mem.l2_line(line_x);
      key   = issue(mk_load(5, line_x, 4'hF, (round % 2 != 0) ? SCOPE_SYS : SCOPE_GPU));
      wait_key(key);
      expect_data(key, line_x, '1, value, $sformatf("GPU poll %0d", round));
    end

    // a stale MSHR of the line is open while the value changes
    xbar.hold_line[line_x] = 1;
    key_cta = issue(mk_load(3, line_x, 4'hF, SCOPE_CTA));
    waited = 0;
    while (xbar.reads_of(
        line_x
    ) == 0 || have || drv_q.size() != 0) begin
      step();
      if (++waited > 200) test_fail("CTA miss never reached the slice model");
    end
    xbar.ext_write(line_x, '1, random_line_data());
    value = mem.l2_line(line_x);
    count = xbar.loads_to(line_x);
    key = issue(mk_load(5, line_x, 4'hF, SCOPE_GPU));
    waited = 0;
    while (xbar.loads_to(
        line_x
    ) == count) begin
      step();
      if (++waited > 200) test_fail("GPU-scope load merged into an older MSHR");
    end
    xbar.hold_line.delete(line_x);
    wait_key(key_cta);
    wait_key(key);
    expect_data(key, line_x, '1, value, "GPU poll behind a stale MSHR");
    drain();
  endtask

  // Sixteen GPU acquires in consecutive cycles, then no stale hit
  task automatic test_rv6();
    longint unsigned              lines [8];
    int                           keys  [$];
    logic            [LINE_W-1:0] values[8];
    fast_xbar();
    start(0);
    foreach (lines[i]) begin
      lines[i] = fresh_line();
      void'(issue(mk_load(i, lines[i], 4'hF, SCOPE_CTA)));
    end
    drain();
    foreach (lines[i]) begin
      xbar.ext_write(lines[i], '1, random_line_data());
      values[i] = mem.l2_line(lines[i]);
    end
    for (int w = 0; w < 16; w++) keys.push_back(issue(mk_fence(w, SCOPE_GPU, FENCE_ACQ)));
    foreach (keys[i]) wait_key(keys[i]);
    keys.delete();
    for (int w = 0; w < 16; w++)
      foreach (lines[i]) begin
        keys.push_back(issue(mk_load(w, lines[i], 4'hF, SCOPE_CTA)));
        wait_key(keys[keys.size()-1]);
        expect_data(keys[keys.size()-1], lines[i], '1, values[i], "load after acquire");
      end
    drain();
  endtask

  // Partial-sector store, then a load that must merge it
  task automatic test_partial_merge();
    longint unsigned                  line_x;
    int                               key;
    logic            [LINE_BYTES-1:0] mask;
    logic            [    LINE_W-1:0] data;
    fast_xbar();
    start(0);
    for (int round = 0; round < 24; round++) begin
      line_x = fresh_line();
      if (round % 3 == 1) wait_key(issue(mk_load(0, line_x, 4'hF, SCOPE_CTA)));
      if (round % 3 == 2) xbar.hold_line[line_x] = 1;
      mask = '0;
      for (int i = 5 + round % 7; i < 21 + round % 9; i++) mask[SECTOR_BYTES*(round%4)+i] = 1'b1;
      data = random_line_data();
      void'(issue(mk_store(round % 4, line_x, mask, data)));
      key = issue(mk_load(round % 4, line_x, 4'hF, SCOPE_CTA));
      if (round % 3 == 2) begin
        step(30);
        xbar.hold_line.delete(line_x);
      end
      wait_key(key);
      expect_data(key, line_x, mask, data, "load after partial store");
    end
    drain();
  endtask

  // Malformed requests are answered and never sent on
  task automatic test_malformed();
    longint unsigned line_m;
    fast_xbar();
    start(0);
    line_m = fresh_line();
    for (int round = 0; round < 40; round++) begin
      void'(issue(malformed_req(round % 8, line_m)));
      if (round % 5 == 0) void'(issue(mk_load(8 + round % 8, line_m, 4'b1000, SCOPE_GPU)));
    end
    void'(issue(mk_load(0, line_m, 4'b0000, SCOPE_CTA)));
    void'(issue(mk_store(1, line_m, '0, random_line_data())));
    void'(issue(mk_amo(2, line_m, 6, AMO_ADD, 0, 1, 0)));
    void'(issue(mk_amo(3, line_m, 12, AMO_ADD, 1, 1, 0)));
    void'(issue(mk_amo(4, line_m, 16, AMO_FADD16X2, 1, 1, 0)));
    void'(issue(mk_fence(5, 2'd3, FENCE_REL)));
    void'(issue(mk_load(6, line_m, 4'hF, 2'd3)));
    drain();
    if (n_malformed < 47) test_fail($sformatf("only %0d malformed requests answered", n_malformed));
    if (xbar.loads_to(line_m) != 8)
      test_fail($sformatf(
                "%0d LOAD flits for the line, expected 8 from the well-formed loads",
                xbar.loads_to(
                    line_m
                )
                ));
  endtask

  // Fill with an error flag
  task automatic test_fill_err();
    longint unsigned line_x;
    int              keys   [$];
    int              count;
    int              key;
    fast_xbar();
    start(0);
    line_x = fresh_line();
    xbar.err_sector[line_x*NUM_SECTOR+2] = 1;
    wait_key(issue(mk_load(0, line_x, 4'b0110, SCOPE_CTA)));
    wait_key(issue(mk_load(1, line_x, 4'b0010, SCOPE_CTA)));
    wait_key(issue(mk_load(2, line_x, 4'b0100, SCOPE_GPU)));
    xbar.hold_line[line_x] = 1;
    keys.push_back(issue(mk_load(3, line_x, 4'b0100, SCOPE_CTA)));
    keys.push_back(issue(mk_load(4, line_x, 4'b1100, SCOPE_CTA)));
    step(40);
    xbar.hold_line.delete(line_x);
    foreach (keys[i]) wait_key(keys[i]);
    if (n_errors != 4) test_fail($sformatf("%0d loads answered ERR_DATA, expected 4", n_errors));
    xbar.err_sector.delete();
    step(10);
    count = xbar.loads_to(line_x);
    key   = issue(mk_load(5, line_x, 4'b0100, SCOPE_CTA));
    wait_key(key);
    if (xbar.loads_to(line_x) == count)
      test_fail("a sector that was filled with an error hit in L1");
    drain();
  endtask

  // Shared-memory port beside a stream of hits
  task automatic test_smem_hits();
    longint unsigned hot      [8];
    int              accepted;
    int              warp;
    fast_xbar();
    start(2'd2);
    smem_on  = 1;
    smem_pct = 100;
    foreach (hot[i]) begin
      hot[i] = fresh_line();
      void'(issue(mk_load(i, hot[i], 4'hF, SCOPE_CTA)));
    end
    drain();
    accepted = n_accepted;
    for (int c = 0; c < 2000; c++) begin
      warp = c % 32;
      if (drv_q.size() < 2 && warp_out[warp] < 4)
        void'(issue(mk_load(warp, hot[rng.range(0, 7)], 4'hF, SCOPE_CTA)));
      step();
    end
    accepted = n_accepted - accepted;
    drain();
    $display(
        "hit stream beside shared memory: %0d requests in 2000 cycles, %0d shared-memory reads checked",
        accepted, smem_checked);
    if (accepted < 1800)
      test_fail($sformatf("hit stream accepted %0d requests in 2000 cycles, below 90%%", accepted));
    if (smem_checked < 500) test_fail("too few shared-memory reads checked");
  endtask

  // ===========================================================================
  // Directed tests of the merge write-back, bypasses and response buffer
  // ===========================================================================
  // Store masks that leave at least one written sector partly covered
  function automatic logic [LINE_BYTES-1:0] partial_mask(int variant);
    logic [LINE_BYTES-1:0] mask;
    int                    sector;
    int                    first;
    mask   = '0;
    sector = rng.range(0, NUM_SECTOR - 1);
    case (variant % 3)
      0: begin
        first = rng.range(0, SECTOR_BYTES - 2);
        for (int i = first; i < rng.range(first + 1, SECTOR_BYTES - 1); i++)
        mask[SECTOR_BYTES*sector+i] = 1'b1;
        mask[SECTOR_BYTES*sector+first] = 1'b1;
      end
      1: begin
        mask[SECTOR_BYTES*((sector+1)%NUM_SECTOR)+:SECTOR_BYTES] = '1;
        first = 4 * rng.range(0, SECTOR_BYTES / 4 - 1);
        mask[SECTOR_BYTES*sector+first+:4] = '1;
      end
      default: begin
        for (int i = 0; i < LINE_BYTES; i++) mask[i] = rng.chance(25);
        mask[SECTOR_BYTES*sector]   = 1'b1;
        mask[SECTOR_BYTES*sector+1] = 1'b0;
      end
    endcase
    return mask;
  endfunction

  // GPU acquire from a spare warp, so every line of the L1 is free again
  task automatic flush_l1();
    wait_key(issue(mk_fence(63, SCOPE_GPU, FENCE_ACQ)));
    step(12);
  endtask

  // A load directly behind a partial store hit to the same sector
  task automatic test_partial_load();
    longint unsigned                  line_x;
    int                               key;
    logic            [LINE_BYTES-1:0] mask;
    logic            [    LINE_W-1:0] data;
    fast_xbar();
    start(0);
    for (int round = 0; round < 48; round++) begin
      line_x = fresh_line();
      wait_key(issue(mk_load(0, line_x, 4'hF, SCOPE_CTA)));
      mask = partial_mask(round);
      data = random_line_data();
      void'(issue(mk_store(round % 8, line_x, mask, data)));
      key = issue(mk_load((round % 2 == 0) ? round % 8 : 8 + round % 8, line_x, 4'hF, SCOPE_CTA));
      wait_key(key);
      expect_data(key, line_x, mask, data, "load directly behind a partial store hit");
      drain();
      expect_data(key, line_x, '1, mem.l2_line(line_x), "load behind a partial store, whole line");
    end
  endtask

  // Partial stores back to back to one sector, then loads
  task automatic test_partial_b2b();
    longint unsigned                  line_x;
    int                               key_now;
    int                               key_late;
    int                               sector;
    int                               count;
    logic            [LINE_BYTES-1:0] mask;
    fast_xbar();
    start(0);
    for (int round = 0; round < 32; round++) begin
      line_x = fresh_line();
      sector = round % NUM_SECTOR;
      wait_key(issue(mk_load(0, line_x, 4'hF, SCOPE_CTA)));
      count = 2 + round % 5;
      for (int i = 0; i < count; i++) begin
        mask = '0;
        for (int b = 0; b < SECTOR_BYTES; b++) mask[SECTOR_BYTES*sector+b] = rng.chance(40);
        mask[SECTOR_BYTES*sector+i] = 1'b1;
        mask[SECTOR_BYTES*sector+SECTOR_BYTES-1] = 1'b0;
        void'(issue(mk_store((round % 2 == 0) ? 1 : i, line_x, mask, random_line_data())));
      end
      key_now = issue(mk_load(1, line_x, NUM_SECTOR'(1 << sector), SCOPE_CTA));
      drain();
      key_late = issue(mk_load(2, line_x, 4'hF, SCOPE_CTA));
      wait_key(key_late);
      expect_data(key_now, line_x, sector_bytes(NUM_SECTOR'(1 << sector)), mem.l2_line(line_x),
                  "load right behind back-to-back partial stores");
      expect_data(key_late, line_x, '1, mem.l2_line(line_x), "later load after partial stores");
    end
  endtask

  // DR-14: a partial store hit followed at every distance by an install, a
  // load or a store on the other row of the same way pair
  task automatic test_dr14();
    longint unsigned                  line_a;
    longint unsigned                  line_b;
    int                               key_a;
    int                               key_b;
    int                               key_fill;
    int                               waited;
    logic            [LINE_BYTES-1:0] mask;
    logic            [    LINE_W-1:0] data;
    fast_xbar();
    start(0);
    for (int access = 0; access < 3; access ++) begin
      for (int offset = -3; offset <= 6; offset++) begin
        if (access != 0 && offset < 0) continue;
        flush_l1();
        // A lands in way 0 and B in way 1 of an empty set: one bank row pair
        line_a = fresh_line();
        line_b = line_a + L1_SETS;
        wait_key(issue(mk_load(0, line_a, 4'hF, SCOPE_CTA)));
        mask = partial_mask(offset + 3 + access);
        data = random_line_data();
        if (access == 0) begin
          xbar.hold_line[line_b] = 1;
          key_fill = issue(mk_load(2, line_b, 4'hF, SCOPE_CTA));
          waited = 0;
          while (xbar.reads_of(
              line_b
          ) == 0) begin
            step();
            if (++waited > 200) test_fail("miss of B never reached the slice model");
          end
          step(4);
          if (offset < 0) begin
            xbar.hold_line.delete(line_b);
            step(-offset);
            void'(issue(mk_store(1, line_a, mask, data)));
          end else begin
            void'(issue(mk_store(1, line_a, mask, data)));
            step(offset);
            xbar.hold_line.delete(line_b);
          end
          wait_key(key_fill);
        end else begin
          wait_key(issue(mk_load(0, line_b, 4'hF, SCOPE_CTA)));
          void'(issue(mk_store(1, line_a, mask, data)));
          if (offset > 0) step(offset);
          if (access == 1) begin
            key_b = issue(mk_load(3, line_b, 4'hF, SCOPE_CTA));
          end else begin
            void'(issue(mk_store(3, line_b, partial_mask(offset), random_line_data())));
            void'(issue(mk_store(3, line_a, partial_mask(offset + 1), random_line_data())));
          end
        end
        key_a = issue(mk_load(1, line_a, 4'hF, SCOPE_CTA));
        drain();
        key_b = issue(mk_load(4, line_b, 4'hF, SCOPE_CTA));
        wait_key(key_b);
        if (access != 2)
          expect_data(key_a, line_a, mask, data, $sformatf(
                      "DR-14 access %0d offset %0d: load of the stored line", access, offset));
        expect_data(key_b, line_b, '1, mem.l2_line(line_b), $sformatf(
                    "DR-14 access %0d offset %0d: the other row of the pair", access, offset));
        key_a = issue(mk_load(5, line_a, 4'hF, SCOPE_CTA));
        wait_key(key_a);
        expect_data(key_a, line_a, '1, mem.l2_line(line_a), $sformatf(
                    "DR-14 access %0d offset %0d: later load of the stored line", access, offset));
      end
    end
    $display(
        "merge write-backs with the next operation of the way pair in P2: install %0d, load %0d, store %0d",
        merge_next[0], merge_next[1], merge_next[2]);
    if (merge_next[0] == 0 || merge_next[1] == 0 || merge_next[2] == 0)
      test_fail("an install, load or store never came right behind a merge write-back");
  endtask

  // DR-15: a load two behind an atomic of its line, and loads around an
  // install that replaced their line
  task automatic test_dr15();
    longint unsigned line_a;
    longint unsigned line_c;
    longint unsigned lines    [L1_WAYS];
    longint unsigned line_n;
    int              keys     [      $];
    int              key_fill;
    int              waited;
    int              offset;
    fast_xbar();
    start(0);
    for (int gap = 0; gap < 4; gap++) begin
      for (int round = 0; round < 6; round++) begin
        line_a = fresh_line();
        line_c = fresh_line();
        wait_key(issue(mk_load(0, line_a, 4'hF, SCOPE_CTA)));
        wait_key(issue(mk_load(0, line_c, 4'hF, SCOPE_CTA)));
        void'(issue(
            mk_amo(1, line_a, 8 * rng.range(0, 15), AMO_ADD, 1, {rng.next(), rng.next()}, 0)
        ));
        for (int i = 0; i < gap; i++) void'(issue(mk_load(2, line_c, 4'hF, SCOPE_CTA)));
        void'(issue(mk_load(1, line_a, 4'hF, SCOPE_CTA)));
        void'(issue(mk_load(3, line_a, 4'hF, SCOPE_CTA)));
        drain();
      end
    end

    // every way of a set full, then a miss whose install evicts one of them
    for (offset = -3; offset <= 8; offset++) begin
      flush_l1();
      lines[0] = fresh_line();
      for (int w = 1; w < L1_WAYS; w++) lines[w] = lines[0] + longint'(w * L1_SETS);
      foreach (lines[w]) wait_key(issue(mk_load(w, lines[w], 4'hF, SCOPE_CTA)));
      line_n = lines[0] + longint'(L1_WAYS * L1_SETS);
      xbar.hold_line[line_n] = 1;
      key_fill = issue(mk_load(9, line_n, 4'hF, SCOPE_CTA));
      waited = 0;
      while (xbar.reads_of(
          line_n
      ) == 0) begin
        step();
        if (++waited > 200) test_fail("miss never reached the slice model");
      end
      step(4);
      if (offset < 0) begin
        foreach (lines[w]) void'(issue(mk_load(10 + w, lines[w], 4'hF, SCOPE_CTA)));
        step(-offset);
        xbar.hold_line.delete(line_n);
      end else begin
        xbar.hold_line.delete(line_n);
        step(offset);
        foreach (lines[w]) void'(issue(mk_load(10 + w, lines[w], 4'hF, SCOPE_CTA)));
      end
      void'(issue(mk_load(20, line_n, 4'hF, SCOPE_CTA)));
      drain();
    end
  endtask

  // DR-16: CoRR with a GPU- or SYS-scope load, then a CTA-scope load
  task automatic test_dr16();
    longint unsigned              line_x;
    int                           key_old;
    int                           key_new;
    int                           key;
    int                           waited;
    logic            [       1:0] scope;
    logic            [LINE_W-1:0] value;
    fast_xbar();
    start(0);
    for (int round = 0; round < 12; round++) begin
      scope  = (round % 2 == 0) ? SCOPE_GPU : SCOPE_SYS;
      line_x = fresh_line();
      case (round / 2 % 3)
        0: begin
          // cached copy, same-sector store, then a write by another agent
          wait_key(issue(mk_load(1, line_x, 4'hF, SCOPE_CTA)));
          wait_key(issue(mk_store(2, line_x, partial_mask(round), random_line_data())));
          xbar.ext_write(line_x, partial_mask(round + 1), random_line_data());
        end
        1: begin
          // an older MSHR closed by a store, its fill released after the GPU load
          xbar.hold_line[line_x] = 1;
          key_old = issue(mk_load(1, line_x, 4'hF, SCOPE_CTA));
          void'(issue(mk_store(2, line_x, partial_mask(round), random_line_data())));
          waited = 0;
          while (xbar.reads_of(
              line_x
          ) == 0 || xbar.expected_left() != 0) begin
            step();
            if (++waited > 200) test_fail("store never reached the slice model");
          end
          step(10);
          xbar.ext_write(line_x, partial_mask(round + 1), random_line_data());
          xbar.hold_line.delete(line_x);
          wait_key(key_old);
        end
        default: begin
          // two MSHRs of the line, the newer one completing first
          xbar.hold_next_load[line_x] = 1;
          key_old = issue(mk_load(1, line_x, 4'hF, SCOPE_CTA));
          waited = 0;
          while (xbar.reads_of(
              line_x
          ) == 0) begin
            step();
            if (++waited > 200) test_fail("miss never reached the slice model");
          end
          xbar.ext_write(line_x, '1, random_line_data());
        end
      endcase
      value   = mem.l2_line(line_x);
      key_new = issue(mk_load(3, line_x, 4'hF, scope));
      wait_key(key_new);
      expect_data(key_new, line_x, '1, value, $sformatf("CoRR round %0d: scoped load", round));
      if (round / 2 % 3 == 2) begin
        if (done_rsp.exists(key_old)) test_fail("held fill answered early");
        xbar.held_txn.delete();
        wait_key(key_old);
      end
      step(6);
      key = issue(mk_load(3, line_x, 4'hF, SCOPE_CTA));
      wait_key(key);
      expect_data(key, line_x, '1, value, $sformatf("CoRR round %0d: CTA load after it", round));
      drain();
    end
  endtask

  // DR-19: fence latency under a full hit stream and 8-warp answer bursts
  task automatic test_dr19();
    longint unsigned hot        [8];
    longint unsigned line_x;
    longint unsigned line_s;
    int              keys       [$];
    int              warp;
    int              fence_warp;
    int              count_acq;
    int              count_rel;
    fast_xbar();
    start(0);
    foreach (hot[i]) begin
      hot[i] = fresh_line();
      void'(issue(mk_load(i, hot[i], 4'hF, SCOPE_CTA)));
    end
    drain();
    line_s     = fresh_line();
    fence_warp = 48;
    for (int burst = 0; burst < 12; burst++) begin
      line_x = fresh_line();
      xbar.hold_line[line_x] = 1;
      for (int w = 0; w < 8; w++) void'(issue(mk_load(32 + w, line_x, 4'hF, SCOPE_CTA)));
      for (int c = 0; c < 160; c++) begin
        if (c == 40) xbar.hold_line.delete(line_x);
        if (drv_q.size() < 2) begin
          if (c % 3 == 0 && c >= 24 && c < 120 && !fence_pending[fence_warp]) begin
            if (fence_warp % 2 == 0) begin
              void'(issue(mk_store(fence_warp, line_s, partial_mask(c), random_line_data())));
              void'(issue(mk_fence(fence_warp, (c % 2 == 0) ? SCOPE_GPU : SCOPE_SYS, FENCE_REL)));
            end else begin
              void'(issue(mk_fence(fence_warp, SCOPE_GPU, FENCE_ACQ)));
            end
            fence_warp = (fence_warp == 62) ? 48 : fence_warp + 1;
          end else begin
            warp = c % 32;
            if (warp_out[warp] < 4)
              void'(issue(mk_load(warp, hot[rng.range(0, 7)], 4'hF, SCOPE_CTA)));
          end
        end
        step();
      end
      drain();
    end
    count_acq = 0;
    count_rel = 0;
    if (lat_hist.exists("gpu_acquire"))
      foreach (lat_hist["gpu_acquire"][l]) count_acq += lat_hist["gpu_acquire"][l];
    foreach (lat_hist[name])
      if (name == "gpu_release" || name == "sys_release")
        foreach (lat_hist[name][l]) count_rel += lat_hist[name][l];
    $display("fences measured beside hit stream and answer bursts: %0d acquires, %0d releases",
             count_acq, count_rel);
    if (count_acq < 40 || count_rel < 40) test_fail("too few fences measured");
  endtask

  // One request and 128 B per clock on back-to-back hits, with and without
  // SM backpressure
  task automatic test_hit_bw();
    longint unsigned hot  [16];
    int              warp;
    int              lost;
    fast_xbar();
    start(0);
    foreach (hot[i]) begin
      hot[i] = fresh_line();
      void'(issue(mk_load(i, hot[i], 4'hF, SCOPE_CTA)));
    end
    drain();
    for (int phase = 0; phase < 2; phase++) begin
      bp_on  = (phase == 1);
      bp_pct = 30;
      warp   = 0;
      // fill the pipeline before measuring
      for (int c = 0; c < 2100; c++) begin
        if (c == 100) begin
          bw_on           = 1;
          bw_cycles       = 0;
          bw_ready_cycles = 0;
          bw_accepted     = 0;
          bw_line_rsp     = 0;
        end
        while (drv_q.size() < 3) begin
          warp = (warp + 1) % NUM_WARP;
          if (warp_out[warp] < 3) void'(issue(mk_load(warp, hot[warp%16], 4'hF, SCOPE_CTA)));
        end
        step();
      end
      bw_on = 0;
      drain();
      bp_on = 0;
      lost  = bw_ready_cycles - bw_line_rsp;
      $display(
          "hit bandwidth phase %0d: %0d cycles, %0d with response ready, %0d requests accepted, %0d lines returned (%0d B/clk per ready cycle x1000)",
          phase, bw_cycles, bw_ready_cycles, bw_accepted, bw_line_rsp,
          bw_line_rsp * LINE_BYTES * 1000 / bw_ready_cycles);
      if (phase == 0 && (bw_accepted < bw_cycles || bw_line_rsp < bw_cycles))
        test_fail($sformatf(
                  "back-to-back hits: %0d accepted and %0d returned in %0d cycles",
                  bw_accepted,
                  bw_line_rsp,
                  bw_cycles
                  ));
      if (phase == 1 && lost > 0)
        test_fail($sformatf("under backpressure the port was ready and idle in %0d cycles", lost));
    end
  endtask

  // Errors on store acknowledgements reach the SM
  task automatic test_ack_err();
    longint unsigned              line_x;
    int                           key;
    logic            [LINE_W-1:0] data;
    fast_xbar();
    start(0);
    for (int round = 0; round < 24; round++) begin
      line_x = fresh_line();
      if (round % 2 == 0) wait_key(issue(mk_load(0, line_x, 4'hF, SCOPE_CTA)));
      xbar.err_ack[line_x*NUM_SECTOR+round%NUM_SECTOR] = 1;
      void'(issue(
          mk_store(
              round % 8, line_x, (round % 3 == 0) ? '1 : partial_mask(round), random_line_data())
      ));
      void'(issue(
          mk_store(
              8 + round % 8,
              line_x,
              sector_bytes(
                  NUM_SECTOR'(1 << ((round + 1) % 4))
              ),
              random_line_data())
      ));
      key = issue(mk_fence(round % 8, (round % 2 == 0) ? SCOPE_GPU : SCOPE_SYS, FENCE_REL));
      wait_key(key);
      drain();
    end
    if (n_ack_errors == 0) test_fail("no store answered ERR_DATA");
  endtask

  // Carveout 0, 2, 6 and back to 0 with traffic before and after each change
  task automatic test_carve_seq();
    longint unsigned lines[L1_WAYS];
    logic [CARVE_W-1:0] codes[4];
    int set_index;
    smem_on  = 1;
    smem_pct = 30;
    fast_xbar();
    start(0);
    codes = '{2'd0, 2'd1, 2'd3, 2'd0};
    lines[0] = fresh_line();
    for (int w = 1; w < L1_WAYS; w++) lines[w] = lines[0] + longint'(w * L1_SETS);
    set_index = int'(lines[0] % L1_SETS);
    for (int step_index = 0; step_index < 4; step_index++) begin
      if (step_index != 0) change_carveout(codes[step_index]);
      // every way that is cache now holds a line of the set
      foreach (lines[w]) wait_key(issue(mk_load(w, lines[w], 4'hF, SCOPE_CTA)));
      // every way that is shared memory now gets new data in that set
      for (int way = 0; way < carve_ways(codes[step_index]); way++)
      smem_force.push_back(way * L1_SETS + set_index);
      while (smem_force.size() != 0) step();
      step(4);
      foreach (lines[w]) void'(issue(mk_load(8 + w, lines[w], 4'hF, SCOPE_CTA)));
      drain();
      run_random(1500);
      drain();
    end
  endtask

  // Loads of eight warps to one line, while its fill is held, join the one MSHR
  // that the first of them opened; a single LOAD flit leaves the L1.
  task automatic test_mshr_merge();
    longint unsigned                  line_x;
    int                               keys   [8];
    int                               waited;
    logic            [NUM_SECTOR-1:0] masks  [8];
    logic            [    LINE_W-1:0] want;
    fast_xbar();
    start(0);
    masks = '{4'hF, 4'h1, 4'h2, 4'h4, 4'h8, 4'h6, 4'h9, 4'hF};
    for (int round = 0; round < 4; round++) begin
      line_x = fresh_line();
      xbar.hold_line[line_x] = 1;
      keys[0] = issue(mk_load(8 * round, line_x, masks[0], SCOPE_CTA));
      waited = 0;
      while (xbar.reads_of(
          line_x
      ) == 0) begin
        step();
        if (++waited > 200) test_fail("the first miss never reached the slice model");
      end
      for (int w = 1; w < 8; w++)
      keys[w] = issue(mk_load(8 * round + w, line_x, masks[w], SCOPE_CTA));
      while (drv_q.size() != 0 || have) step();
      step(40);
      if (xbar.loads_to(line_x) != 1)
        test_fail($sformatf(
                  "%0d LOAD flits for eight loads of one line during its fill, expected 1",
                  xbar.loads_to(
                      line_x
                  )
                  ));
      want = mem.l2_line(line_x);
      xbar.hold_line.delete(line_x);
      for (int w = 0; w < 8; w++) begin
        wait_key(keys[w]);
        expect_data(keys[w], line_x, sector_bytes(masks[w]), want, "merged load");
      end
    end
    drain();
  endtask

  // Eight warps wait on one fill. Their answers start 4 cycles after the last
  // fill flit and follow one per cycle, or under backpressure one in every
  // cycle in which i_sm_rsp_ready is high. The last rounds release two such
  // fills together, whose 16 answers must follow in the same way.
  task automatic test_ans_bw();
    longint unsigned                  lines        [ 2];
    int                               keys         [16];
    logic            [NUM_SECTOR-1:0] masks        [ 8];
    logic            [    LINE_W-1:0] want;
    longint                           first;
    longint                           last;
    longint                           fill_done;
    int                               waited;
    int                               ready_cycles;
    int                               bp_rounds;
    int                               num_lines;
    int                               num_keys;
    fast_xbar();
    start(0);
    masks      = '{4'hF, 4'h1, 4'h2, 4'h4, 4'h8, 4'h6, 4'h9, 4'hF};
    bp_pct     = 50;
    bp_max_run = 3;
    bp_rounds  = 0;
    for (int round = 0; round < 48; round++) begin
      num_lines = (round < 32) ? 1 : 2;
      num_keys  = 8 * num_lines;
      for (int l = 0; l < num_lines; l++) begin
        lines[l] = fresh_line();
        xbar.hold_line[lines[l]] = 1;
        keys[8*l] = issue(mk_load(16 * (round % 4) + 8 * l, lines[l], masks[0], SCOPE_CTA));
        waited = 0;
        while (xbar.reads_of(
            lines[l]
        ) == 0) begin
          step();
          if (++waited > 200) test_fail("the first miss never reached the slice model");
        end
        for (int w = 1; w < 8; w++)
        keys[8*l+w] = issue(mk_load(16 * (round % 4) + 8 * l + w, lines[l], masks[w], SCOPE_CTA));
      end
      while (drv_q.size() != 0 || have) step();
      step(8);

      // release the fills and log the port
      bp_on = (round % 16) >= 4;
      ready_log.delete();
      ready_log_on = 1;
      for (int l = 0; l < num_lines; l++) xbar.hold_line.delete(lines[l]);
      for (int k = 0; k < num_keys; k++) wait_key(keys[k]);
      ready_log_on = 0;
      bp_on        = 0;

      first        = done_cycle[keys[0]];
      last         = done_cycle[keys[0]];
      for (int k = 1; k < num_keys; k++) begin
        if (done_cycle[keys[k]] < first) first = done_cycle[keys[k]];
        if (done_cycle[keys[k]] > last) last = done_cycle[keys[k]];
      end
      fill_done = xbar.data_cycle[lines[0]];
      for (int l = 1; l < num_lines; l++)
      if (xbar.data_cycle[lines[l]] < fill_done) fill_done = xbar.data_cycle[lines[l]];
      ready_cycles = 0;
      for (longint c = first; c <= last; c++)
      if (ready_log.exists(c) && ready_log[c]) ready_cycles++;
      if (last - first + 1 > num_keys) bp_rounds++;

      if ((round % 16) < 4 && first - fill_done != 4)
        test_fail($sformatf(
                  "round %0d: first answer %0d cycles after the fill that completed first, expected 4",
                  round,
                  first - fill_done
                  ));
      if (ready_cycles != num_keys)
        test_fail($sformatf(
                  "round %0d: %0d answers over %0d cycles with the SM ready in %0d of them",
                  round,
                  num_keys,
                  last - first + 1,
                  ready_cycles
                  ));
      for (int l = 0; l < num_lines; l++) begin
        want = mem.l2_line(lines[l]);
        for (int w = 0; w < 8; w++)
        expect_data(keys[8*l+w], lines[l], sector_bytes(masks[w]), want, "answer burst");
      end
    end
    drain();
    $display(
        "answer bursts: 32 of 8 answers and 16 of 16, %0d stretched by backpressure, skid register full in %0d cycles",
        bp_rounds, skid_cycles);
    if (skid_cycles == 0) test_fail("the answer skid register was never used");
  endtask

  // A load or a store 0 to 3 operations behind a load that allocates an MSHR
  // for the same line. The lookup result for the later operation is made in P1
  // and registered, so the allocation must be seen at every spacing: the load
  // merges and the store closes the MSHR, whose fill is then never installed.
  task automatic test_lu_spacing();
    longint unsigned                  line_x;
    longint unsigned                  line_hit;
    int                               key_first;
    int                               key_next;
    int                               key_later;
    logic            [    LINE_W-1:0] want;
    logic            [    LINE_W-1:0] data;
    logic            [LINE_BYTES-1:0] mask;
    fast_xbar();
    start(0);
    line_hit = fresh_line();
    wait_key(issue(mk_load(2, line_hit, 4'hF, SCOPE_CTA)));

    // load behind load
    for (int gap = 0; gap < 4; gap++) begin
      line_x = fresh_line();
      xbar.hold_line[line_x] = 1;
      key_first = issue(mk_load(0, line_x, 4'hF, SCOPE_CTA));
      for (int f = 0; f < gap; f++) void'(issue(mk_load(2, line_hit, 4'hF, SCOPE_CTA)));
      key_next = issue(mk_load(1, line_x, 4'b0110, SCOPE_CTA));
      while (drv_q.size() != 0 || have) step();
      step(40);
      if (xbar.loads_to(line_x) != 1)
        test_fail($sformatf(
                  "load %0d behind a miss of its line sent %0d LOAD flits, expected 1",
                  gap,
                  xbar.loads_to(
                      line_x
                  )
                  ));
      want = mem.l2_line(line_x);
      xbar.hold_line.delete(line_x);
      wait_key(key_first);
      wait_key(key_next);
      expect_data(key_first, line_x, '1, want, "allocating load");
      expect_data(key_next, line_x, sector_bytes(4'b0110), want, "merged load");
    end

    // store behind load
    for (int gap = 0; gap < 4; gap++) begin
      line_x = fresh_line();
      xbar.hold_line[line_x] = 1;
      mask = sector_bytes(4'b0011);
      data = random_line_data();
      key_first = issue(mk_load(0, line_x, 4'hF, SCOPE_CTA));
      for (int f = 0; f < gap; f++) void'(issue(mk_load(2, line_hit, 4'hF, SCOPE_CTA)));
      key_next = issue(mk_store(1, line_x, mask, data));
      while (drv_q.size() != 0 || have) step();
      step(20);
      xbar.hold_line.delete(line_x);
      wait_key(key_first);
      wait_key(key_next);
      step(20);
      key_later = issue(mk_load(3, line_x, 4'hF, SCOPE_CTA));
      wait_key(key_later);
      expect_data(key_later, line_x, mask, data, $sformatf("load after store %0d behind a miss", gap
                  ));
    end
    drain();
  endtask

  // The last fill flit of a line lands in the P1 cycle of a CTA load that would
  // merge. The lookup still sees the MSHR open, P3 sees it complete, so the load
  // allocates a second MSHR. A load two behind it is in P1 during that
  // allocation and must merge into it through the same-cycle allocation match.
  // The load is swept across the fill, and the exact cycle must be hit.
  int fill_p1_seen;

  always @(posedge clk) begin
    if (rst_n && dut.u_mshr.i_fill_valid && dut.u_mshr.fill_last &&
        dut.u_mshr.open_r[dut.u_mshr.i_fill_idx] &&
        dut.u_pipe.p1_valid_r && (dut.u_pipe.p1_op_r.op == pbl_l1_pkg::OP_LOAD) &&
        (dut.u_pipe.p1_op_r.scope == SCOPE_CTA) &&
        (dut.u_pipe.p1_op_r.line == dut.u_mshr.line_r[dut.u_mshr.i_fill_idx]))
      fill_p1_seen++;
  end

  task automatic test_fill_p1();
    longint unsigned              line_x;
    longint unsigned              line_hit;
    int                           key_first;
    int                           key_merge;
    int                           key_behind;
    int                           waited;
    logic            [LINE_W-1:0] want;
    fast_xbar();
    start(0);
    line_hit = fresh_line();
    wait_key(issue(mk_load(3, line_hit, 4'hF, SCOPE_CTA)));
    fill_p1_seen = 0;

    for (int offset = 0; offset < 16; offset++) begin
      line_x = fresh_line();
      xbar.hold_line[line_x] = 1;
      key_first = issue(mk_load(0, line_x, 4'hF, SCOPE_CTA));
      waited = 0;
      while (xbar.reads_of(
          line_x
      ) == 0) begin
        step();
        if (++waited > 200) test_fail("the first miss never reached the slice model");
      end
      step(4);
      xbar.hold_line.delete(line_x);
      step(offset);
      key_merge = issue(mk_load(1, line_x, 4'b0011, SCOPE_CTA));
      void'(issue(mk_load(3, line_hit, 4'hF, SCOPE_CTA)));
      key_behind = issue(mk_load(2, line_x, 4'b0001, SCOPE_CTA));
      while (drv_q.size() != 0 || have) step();
      wait_key(key_first);
      wait_key(key_merge);
      wait_key(key_behind);
      step(20);
      if (xbar.loads_to(line_x) > 2)
        test_fail($sformatf(
                  "offset %0d: %0d LOAD flits for three loads of one line, expected at most 2",
                  offset,
                  xbar.loads_to(
                      line_x
                  )
                  ));
      want = mem.l2_line(line_x);
      expect_data(key_first, line_x, '1, want, "allocating load");
      expect_data(key_merge, line_x, sector_bytes(4'b0011), want, $sformatf(
                  "load at fill offset %0d", offset));
      expect_data(key_behind, line_x, sector_bytes(4'b0001), want, $sformatf(
                  "load two behind, offset %0d", offset));
    end
    if (fill_p1_seen == 0) test_fail("no last fill landed in the P1 cycle of a merging load");
    $display("last fill in the P1 cycle of a merging load: %0d times", fill_p1_seen);
    drain();
  endtask

  // The idle request is low after every reset edge and follows the quiesce
  // request, within two cycles, outside reset.
  task automatic watch_idle_req();
    fork
      begin
        bit rst_seen    [2];
        bit quiesce_seen[2];
        int edges;
        edges = 0;
        forever begin
          @(posedge clk);
          if (edges >= 1 && !rst_seen[0] && sm_idle_req)
            test_fail("o_sm_idle_req high after a reset edge");
          if (edges >= 2 && rst_seen[0] && rst_seen[1]) begin
            if (!quiesce_seen[0] && !quiesce_seen[1] && sm_idle_req)
              test_fail("o_sm_idle_req high with no quiesce request");
            if (quiesce_seen[0] && quiesce_seen[1] && !sm_idle_req)
              test_fail("o_sm_idle_req low during a quiesce request");
          end
          rst_seen[1]     = rst_seen[0];
          rst_seen[0]     = rst_n;
          quiesce_seen[1] = quiesce_seen[0];
          quiesce_seen[0] = quiesce_req;
          edges++;
        end
      end
    join_none
  endtask

  // ===========================================================================
  // Random tests
  // ===========================================================================
  task automatic test_random(int count, int resets, int carve_changes);
    logic [CARVE_W-1:0] code;
    int                 chunk;
    int                 pieces;
    start(2'(rng.range(0, 3)));
    pieces = 1 + resets + carve_changes;
    chunk  = count / pieces;
    for (int piece = 0; piece < pieces; piece++) begin
      run_random(chunk);
      if (piece < resets) begin
        // mid-traffic reset with a request already presented
        random_on = 1;
        step(rng.range(0, 20));
        random_on = 0;
        if (!have) void'(issue(mk_load(rng.range(0, num_warps - 1), pool[0], 4'hF, SCOPE_CTA)));
        reset_dut(rng.range(1, 12));
        first_pending = 1;
        while (!init_seen) step();
      end else if (piece < resets + carve_changes) begin
        code = 2'(rng.range(0, 3));
        change_carveout(code);
      end
    end
    drain();
  endtask

  // One-cycle resets under traffic, each in a cycle in which a request is
  // presented to a ready port. The request must wait out the reset and the
  // init walk, and then be answered once.
  task automatic test_reset_first(int rounds);
    int key;
    int waited;
    bp_on  = 1;
    bp_pct = 30;
    start(2'(rng.range(0, 3)));
    for (int round = 0; round < rounds; round++) begin
      run_random(rng.range(20, 400));

      // present requests until one meets a ready port
      random_on = 1;
      waited    = 0;
      while (!(sm_req_valid && sm_req_ready)) begin
        step();
        if (++waited > 5000) test_fail("no request met a ready port");
      end
      random_on = 0;
      key = key_of(int'(sm_req.warp), int'(sm_req.tag));
      done_rsp.delete(key);

      // reset for exactly the next edge
      rst_n = 1'b0;
      step();
      rst_n = 1'b1;
      resets_done++;
      first_pending = 1;

      while (!init_seen) step();
      wait_key(key);
      run_random(rng.range(100, 600));
    end
    drain();
  endtask

  // ===========================================================================
  // Report
  // ===========================================================================
  function automatic void report();
    string text;
    int    count;
    int    worst;
    foreach (lat_hist[name]) begin
      text  = "";
      count = 0;
      worst = 0;
      foreach (lat_hist[name][latency]) begin
        text = {text, $sformatf(" %0d:%0d", latency, lat_hist[name][latency])};
        count += lat_hist[name][latency];
        if (latency > worst) worst = latency;
      end
      $display("latency %-26s n=%0d max=%0d skipped=%0d hist%s", name, count, worst,
               lat_skipped.exists(name) ? lat_skipped[name] : 0, text);
    end
    foreach (lat_skipped[name])
    if (!lat_hist.exists(name)) $display("latency %-26s n=0 skipped=%0d", name, lat_skipped[name]);
    $display(
        "requests %0d: loads %0d (%0d bytes checked), stores %0d, atomics %0d, fences %0d, malformed %0d, data errors %0d",
        n_accepted, n_loads, n_bytes, n_stores, n_atomics, n_fences, n_malformed, n_errors);
    $display(
        "crossbar: %0d request flits, %0d response flits, %0d LOAD flits, resets %0d, shared-memory reads %0d",
        xbar.flits_in, xbar.rsp_out, xbar.load_flits_total, resets_done, smem_checked);
    $display(
        "store ACK errors answered %0d; cycles with MSHRs full %0d, outbound queue full %0d, response buffer full %0d, SM stalls %0d",
        n_ack_errors, full_mshr_cycles, full_outq_cycles, full_rsp_cycles, rsp_stall_cycles);
  endfunction

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic string base_kind(string name);
    int cut;
    cut = -1;
    for (int i = name.len() - 1; i > 0; i--) begin
      if (name[i] == "_") begin
        cut = i;
        break;
      end
      if (name[i] < "0" || name[i] > "9") break;
    end
    return (cut > 0) ? name.substr(0, cut - 1) : name;
  endfunction

  initial begin
    string  name;
    longint value;
    if (!$value$plusargs("test=%s", name)) name = "rand_basic";
    test_name = name;
    kind      = base_kind(name);
    seed      = 1;
    if ($value$plusargs("seed=%d", value)) seed = longint'(value);
    seed ^= longint'(name.len()) * 64'h1000_0001;
    foreach (name[i]) seed = seed * 31 + longint'(name[i]);
    max_cycles = 400000;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;

    mem              = new(seed);
    rng              = new(seed);
    xbar.mem         = mem;
    xbar.rng         = rng;
    xbar.trace_on    = $test$plusargs("trace");
    next_fresh       = 64'h0_0800_0000 + (seed & 64'hFFFF) * 64'd4096;

    rst_n            = 1'b0;
    cycle            = 0;
    carveout         = '0;
    quiesce_req      = 1'b0;
    sm_idle_ack      = 1'b0;
    sm_req_valid     = 1'b0;
    sm_req           = '0;
    sm_rsp_ready     = 1'b1;
    smem_en          = 1'b0;
    smem_we          = '0;
    smem_addr        = '0;
    smem_wdata       = '0;
    have             = 0;
    random_on        = 0;
    bp_on            = 0;
    bp_pct           = 0;
    bp_run           = 0;
    smem_on          = 0;
    smem_pct         = 0;
    smem_pause       = 0;
    smem_reads       = 0;
    smem_checked     = 0;
    n_ack_errors     = 0;
    bp_max_run       = 3;
    bw_on            = 0;
    bw_cycles        = 0;
    bw_ready_cycles  = 0;
    bw_accepted      = 0;
    bw_line_rsp      = 0;
    full_mshr_cycles = 0;
    full_outq_cycles = 0;
    full_rsp_cycles  = 0;
    rsp_stall_cycles = 0;
    skid_cycles      = 0;
    ready_log_on     = 0;
    merge_next       = '{0, 0, 0};
    first_pending    = 0;
    resets_done      = 0;
    last_rsp_stall   = -1;
    rsp_held         = 0;
    init_seen        = 0;
    in_reset         = 0;
    trace_on         = $test$plusargs("trace");
    reset_end        = 0;
    for (int w = 0; w < NUM_WARP; w++) tag_next[w] = '0;
    for (int i = 0; i <= SMEM_LATENCY; i++) smem_pipe_valid[i] = 0;
    traffic_defaults();
    build_pool(12);
    model_reset();

    case (kind)
      "dr01":                     test_dr01(SCOPE_GPU);
      "dr01_sys":                 test_dr01(SCOPE_SYS);
      "dr02":                     test_dr02();
      "dr06":                     test_dr06();
      "dr07":                     test_dr07();
      "dr09":                     sweep_store(0, -3, 12);
      "rv2_store_behind_install": sweep_store(1, 0, 8);
      "rv5_gpu_poll":             test_rv5();
      "rv6_acquire16":            test_rv6();
      "partial_merge":            test_partial_merge();
      "malformed":                test_malformed();
      "fill_err":                 test_fill_err();
      "smem_hits":                test_smem_hits();
      "partial_load":             test_partial_load();
      "partial_b2b":              test_partial_b2b();
      "merge_install": begin
        sweep_store(0, -3, 8, 1);
        sweep_store(1, 0, 8, 1);
      end
      "dr14":                     test_dr14();
      "dr15":                     test_dr15();
      "dr16":                     test_dr16();
      "dr19":                     test_dr19();
      "hit_bw":                   test_hit_bw();
      "ack_err":                  test_ack_err();
      "carve_seq":                test_carve_seq();
      "mshr_merge":               test_mshr_merge();
      "ans_bw":                   test_ans_bw();
      "lu_spacing":               test_lu_spacing();
      "fill_p1":                  test_fill_p1();
      "idle_req_reset": begin
        watch_idle_req();
        test_random(6000, 3, 3);
      end
      "rand_ackerr": begin
        xbar.ack_err_pct = 5;
        test_random(6000, 0, 0);
        if (n_ack_errors == 0) test_fail("no store answered ERR_DATA");
      end
      "rand_full": begin
        // DR-18: MSHRs, outbound queue and response buffer all run full
        bp_on           = 1;
        bp_pct          = 60;
        bp_max_run      = 12;
        xbar.credit_pct = 25;
        xbar.proc_pct   = 60;
        xbar.lat_min    = 40;
        xbar.lat_max    = 300;
        num_warps       = 64;
        warp_cap        = 6;
        load_pct        = 60;
        store_pct       = 20;
        amo_pct         = 8;
        gpu_pct         = 40;
        test_random(5000, 0, 0);
        // then mostly hits, so the response buffer fills behind the stalled port
        xbar.credit_pct = 60;
        xbar.lat_min    = 1;
        xbar.lat_max    = 8;
        bp_pct          = 70;
        bp_max_run      = 20;
        gpu_pct         = 5;
        sys_pct         = 0;
        run_random(5000);
        drain();
        if (full_mshr_cycles == 0 || full_outq_cycles == 0 || full_rsp_cycles == 0)
          test_fail("MSHRs, outbound queue or response buffer never ran full");
      end
      "carveout": begin
        smem_on  = 1;
        smem_pct = 40;
        test_random(6000, 0, 5);
      end
      "rand_basic":               test_random(10000, 0, 0);
      "rand_bp": begin
        bp_on           = 1;
        bp_pct          = 30;
        xbar.credit_pct = 30;
        xbar.rsp_pct    = 40;
        xbar.lat_max    = 60;
        test_random(6000, 0, 0);
      end
      "rand_ext": begin
        ext_pct = 4;
        gpu_pct = 35;
        sys_pct = 15;
        test_random(10000, 0, 0);
      end
      "rand_err": begin
        for (int i = 0; i < 4; i++) begin
          xbar.err_sector[pool[i*7]*NUM_SECTOR+longint'(rng.range(0, 3))] = 1;
        end
        test_random(6000, 0, 0);
        if (n_errors == 0) test_fail("no load met an injected error");
      end
      "reset_first":              test_reset_first(12);
      "rand_reset": begin
        smem_on  = 1;
        smem_pct = 20;
        test_random(8000, 3, 0);
      end
      "rand_warps": begin
        num_warps = 64;
        warp_cap  = 3;
        test_random(10000, 0, 0);
      end
      "rand_malformed": begin
        malformed_pct = 6;
        test_random(6000, 0, 0);
      end
      default:                    test_fail($sformatf("unknown test %s", kind));
    endcase
    report();
    if (n_accepted == 0 || n_loads == 0) test_fail("no load was checked");
    test_pass();
  end

endmodule
