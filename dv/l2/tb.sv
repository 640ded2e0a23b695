// =============================================================================
// tb.sv
// L2 slice testbench
// =============================================================================

module tb
  import pbl_pkg::*;
#(
    parameter int SLICE_SETS = 64
);

  localparam int SLICE_ID = 5;
  localparam int SET_W = $clog2(SLICE_SETS);
  localparam int NUM_SRC = HOST_SRC + 1;
  localparam int TXN_COUNT = 1 << XTXN_W;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int STALL_LIMIT = 20000;
  localparam longint FLUSH_TAG = 64'h40000;

  // ===========================================================================
  // Clock, reset and slice
  // ===========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                      rst_n;
  logic       [SLICE_LANES-1:0]              req_valid;
  xreq_flit_t [SLICE_LANES-1:0]              req_flit;
  logic       [   NUM_PART-1:0]              req_credit;
  logic                                      rsp_valid;
  xrsp_flit_t                                rsp_flit;
  logic                                      rsp_ready;
  logic                                      mem_awvalid;
  mem_ax_t                                   mem_aw;
  logic                                      mem_awready;
  logic                                      mem_wvalid;
  mem_w_t                                    mem_w;
  logic                                      mem_wready;
  logic                                      mem_bvalid;
  mem_b_t                                    mem_b;
  logic                                      mem_bready;
  logic                                      mem_arvalid;
  mem_ax_t                                   mem_ar;
  logic                                      mem_arready;
  logic                                      mem_rvalid;
  mem_r_t                                    mem_r;
  logic                                      mem_rready;
  logic       [   NUM_PART-1:0][L2_WAYS-1:0] way_mask;
  logic       [   NUM_PART-1:0][QUOTA_W-1:0] quota;
  logic       [    L2_WAYS-1:0]              frozen_ways;
  logic                                      init_done;
  l2_evt_t                                   evt;
  logic       [ NUM_BUCKET-1:0]              bucket_busy;
  logic                                      drain_seen;
  logic                                      maint_start;
  maint_cmd_t                                maint_cmd;
  logic                                      maint_busy;

  pbl_l2_slice #(
      .VARIANT   (VARIANT_D),
      .SLICE_SETS(SLICE_SETS)
  ) u_slice (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slice_id   (SLICE_W'(SLICE_ID)),
      .i_req_valid  (req_valid),
      .i_req_flit   (req_flit),
      .o_req_credit (req_credit),
      .o_rsp_valid  (rsp_valid),
      .o_rsp_flit   (rsp_flit),
      .i_rsp_ready  (rsp_ready),
      .o_mem_awvalid(mem_awvalid),
      .o_mem_aw     (mem_aw),
      .i_mem_awready(mem_awready),
      .o_mem_wvalid (mem_wvalid),
      .o_mem_w      (mem_w),
      .i_mem_wready (mem_wready),
      .i_mem_bvalid (mem_bvalid),
      .i_mem_b      (mem_b),
      .o_mem_bready (mem_bready),
      .o_mem_arvalid(mem_arvalid),
      .o_mem_ar     (mem_ar),
      .i_mem_arready(mem_arready),
      .i_mem_rvalid (mem_rvalid),
      .i_mem_r      (mem_r),
      .o_mem_rready (mem_rready),
      .o_sys_arvalid(),
      .o_sys_ar     (),
      .i_sys_arready(1'b0),
      .o_sys_awvalid(),
      .o_sys_aw     (),
      .i_sys_awready(1'b0),
      .o_sys_wvalid (),
      .o_sys_w      (),
      .i_sys_wready (1'b0),
      .i_sys_bvalid (1'b0),
      .i_sys_b      ('0),
      .o_sys_bready (),
      .i_sys_rvalid (1'b0),
      .i_sys_r      ('0),
      .o_sys_rready (),
      .i_maint_start(maint_start),
      .i_maint_cmd  (maint_cmd),
      .o_maint_busy (maint_busy),
      .i_way_mask   (way_mask),
      .i_quota      (quota),
      .i_frozen_ways(frozen_ways),
      .o_init_done  (init_done),
      .o_evt        (evt),
      .o_bucket_busy(bucket_busy),
      .o_drain_seen (drain_seen)
  );

  pbl_l2_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(mem_awvalid),
      .i_aw     (mem_aw),
      .o_awready(mem_awready),
      .i_wvalid (mem_wvalid),
      .i_w      (mem_w),
      .o_wready (mem_wready),
      .o_bvalid (mem_bvalid),
      .o_b      (mem_b),
      .i_bready (mem_bready),
      .i_arvalid(mem_arvalid),
      .i_ar     (mem_ar),
      .o_arready(mem_arready),
      .o_rvalid (mem_rvalid),
      .o_r      (mem_r),
      .i_rready (mem_rready)
  );

  bind pbl_sram_2p pbl_l2_tag_inject #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_tag_inject (.i_clk(i_clk));

  bind pbl_sram_sp pbl_l2_ecc_inject #(
      .WIDTH (WIDTH),
      .NUM_GR(NUM_GR),
      .ADDR_W(ADDR_W)
  ) u_ecc_inject (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  string                 test_name;
  int                    seed;
  int                    salt;
  longint unsigned       rng_state;
  longint                cycle;
  longint                cycle_limit;
  longint                last_progress;
  bit                    finished;
  int                    gap_pct;
  int                    rsp_stall_pct;
  int                    src_part          [NUM_SRC];
  bit                    track_default;
  bit                    stop_traffic;
  bit                    record_sets;
  bit                    send_at_release;
  int                    pair_pct;
  int                    hit_count;
  int                    miss_count;
  int                    drain_count;
  int                    drain_issued;
  int                    traffic_src       [      4];
  int                    wr_err_count;
  int                    rd_err_count;
  longint                wr_err_line;
  longint                ecc_line;
  logic            [3:0] ecc_sectors;
  int                    corrected_count;
  int                    uncorrected_count;
  bit                    hc_by_tag;
  int                    tag_corr_count;
  int                    tag_uncorr_count;
  longint                tag_ecc_addr;
  int                    held_bucket;
  bit                    maint_start_prev;
  longint                maint_end;
  longint                last_b_cycle;
  longint                last_aw_cycle;
  int                    aw_during_maint;
  int                    uid_dummy;

  // ---------------------------------------------------------------------------
  // Driver state
  // ---------------------------------------------------------------------------
  typedef struct {
    xreq_flit_t flit;
    int         gap;
  } send_t;

  send_t  send_q    [ NUM_SRC] [        $];
  int     credit    [NUM_PART];
  longint last_issue[ NUM_SRC];
  int     next_txn  [ NUM_SRC];
  bit     txn_busy  [ NUM_SRC] [TXN_COUNT];
  int     rr_src;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    byte unsigned value;
    int           src;
    longint       issue;
    longint       ack;
  } version_t;

  typedef struct {
    int                    uid;
    xreq_kind_e            kind;
    int                    src;
    longint                line;
    logic [NUM_SECTOR-1:0] left;
    longint                issue;
    bit                    issued;
    bit                    track;
    logic [NUM_SECTOR-1:0] err_sectors;
    token_e                token;
    logic [63:0]           exp_old;
    bit                    amo_64;
    logic [63:0]           new_override;
    bit                    use_override;
  } pending_t;

  version_t              history        [longint] [$];
  int                    owner          [longint];
  int                    seen           [longint];
  bit                    written_any    [longint];
  int                    wb_bytes       [longint];
  pending_t              pending        [int];
  longint                ack_addr       [int]     [$];
  int                    ack_index      [int]     [$];
  logic     [LINE_W-1:0] load_data      [int];
  err_e                  result_err     [int];
  logic     [      63:0] amo_old        [int];
  longint                done_at        [int];
  longint                issued_at      [int];
  bit                    touched_set    [int];
  int                    uid_count;
  longint                flush_count;
  int                    response_count;

  // ===========================================================================
  // Utilities
  // ===========================================================================
  function automatic void fail(string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("TEST FAILED %s: %s (seed %0d, cycle %0d)", test_name, reason, seed, cycle);
    end
    $finish;
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (range == 0) ? 0 : int'(rng_state[43:12] % range);
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF)} ^ {rnd(2), 31'd0, rnd(2), 31'd0};
  endfunction

  function automatic logic [SECTOR_W-1:0] rnd_sector();
    logic [SECTOR_W-1:0] value;
    for (int idx = 0; idx < SECTOR_W / 64; idx++) value[64*idx+:64] = rnd64();
    return value;
  endfunction

  function automatic longint make_line(longint tag, int set);
    return (tag << SET_W) | longint'(set % SLICE_SETS);
  endfunction

  // Host-coherent attribute of a line, fixed per line as a page attribute would be
  function automatic bit hc_of(longint line);
    return line[SET_W];
  endfunction

  function automatic int set_of(longint line);
    return int'(line % SLICE_SETS);
  endfunction

  function automatic int popcount16(logic [L2_WAYS-1:0] value);
    int count;
    count = 0;
    for (int idx = 0; idx < L2_WAYS; idx++) count += int'(value[idx]);
    return count;
  endfunction

  function automatic byte unsigned latest_byte(longint addr);
    if (history.exists(addr)) return history[addr][history[addr].size()-1].value;
    return u_mem.peek(addr);
  endfunction

  // ===========================================================================
  // Atomic reference
  // ===========================================================================
  function automatic logic [63:0] amo_ref(amo_op_e op, bit is_64, logic [63:0] old,
                                          logic [63:0] operand, logic [63:0] compare);
    logic [63:0] result;
    if (is_64) begin
      case (op)
        AMO_ADD:  result = old + operand;
        AMO_SMIN: result = ($signed(old) < $signed(operand)) ? old : operand;
        AMO_SMAX: result = ($signed(old) > $signed(operand)) ? old : operand;
        AMO_UMIN: result = (old < operand) ? old : operand;
        AMO_UMAX: result = (old > operand) ? old : operand;
        AMO_AND:  result = old & operand;
        AMO_OR:   result = old | operand;
        AMO_XOR:  result = old ^ operand;
        AMO_EXCH: result = operand;
        AMO_CAS:  result = (old == compare) ? operand : old;
        default:  result = old;
      endcase
    end else begin
      logic [31:0] low_old;
      logic [31:0] low_operand;
      logic [31:0] low_result;
      low_old = old[31:0];
      low_operand = operand[31:0];
      case (op)
        AMO_ADD:  low_result = low_old + low_operand;
        AMO_SMIN: low_result = ($signed(low_old) < $signed(low_operand)) ? low_old : low_operand;
        AMO_SMAX: low_result = ($signed(low_old) > $signed(low_operand)) ? low_old : low_operand;
        AMO_UMIN: low_result = (low_old < low_operand) ? low_old : low_operand;
        AMO_UMAX: low_result = (low_old > low_operand) ? low_old : low_operand;
        AMO_AND:  low_result = low_old & low_operand;
        AMO_OR:   low_result = low_old | low_operand;
        AMO_XOR:  low_result = low_old ^ low_operand;
        AMO_EXCH: low_result = low_operand;
        AMO_CAS:  low_result = (low_old == compare[31:0]) ? low_operand : low_old;
        default:  low_result = low_old;
      endcase
      result = {32'd0, low_result};
    end
    return result;
  endfunction

  // ===========================================================================
  // Reference model updates
  // ===========================================================================
  function automatic int add_version(int key, longint addr, byte unsigned value, int src,
                                     longint issue);
    version_t version;
    if (!history.exists(addr)) begin
      version.value = u_mem.peek(addr);
      version.src   = -1;
      version.issue = 0;
      version.ack   = 0;
      history[addr].push_back(version);
    end
    if (owner.exists(addr) && owner[addr] != src)
      fail($sformatf(
           "testbench error: byte %h written by sources %0d and %0d", addr, owner[addr], src));
    owner[addr]   = src;
    version.value = value;
    version.src   = src;
    version.issue = issue;
    version.ack   = NEVER;
    history[addr].push_back(version);
    ack_addr[key].push_back(addr);
    ack_index[key].push_back(history[addr].size() - 1);
    return history[addr].size() - 1;
  endfunction

  // Legal value window for one byte of a load
  function automatic void check_byte(int src, longint addr, byte unsigned got, longint issue,
                                     longint now);
    int     low;
    int     high;
    int     size;
    longint seen_key;
    if (!history.exists(addr)) begin
      if (got != u_mem.peek(addr))
        fail($sformatf(
             "load by source %0d of byte %h returned %h, memory holds %h",
             src,
             addr,
             got,
             u_mem.peek(
                 addr
             )
             ));
      return;
    end
    size = history[addr].size();
    seen_key = addr * 32 + longint'(src);

    // Writer reads its own byte exactly
    if (owner.exists(addr) && owner[addr] == src) begin
      for (int idx = size - 1; idx >= 0; idx--) begin
        if (history[addr][idx].issue < issue) begin
          if (history[addr][idx].value != got)
            fail($sformatf(
                 "load by source %0d of byte %h returned %h, expected %h (version %0d)",
                 src,
                 addr,
                 got,
                 history[addr][idx].value,
                 idx
                 ));
          seen[seen_key] = idx;
          return;
        end
      end
    end

    // Other readers: acknowledged before issue up to issued before the response
    low = 0;
    for (int idx = size - 1; idx >= 0; idx--) begin
      if (history[addr][idx].ack <= issue) begin
        low = idx;
        break;
      end
    end
    if (seen.exists(seen_key) && seen[seen_key] > low) low = seen[seen_key];
    high = 0;
    for (int idx = size - 1; idx >= 0; idx--) begin
      if (history[addr][idx].issue < now) begin
        high = idx;
        break;
      end
    end
    for (int idx = low; idx <= high; idx++) begin
      if (history[addr][idx].value == got) begin
        seen[seen_key] = idx;
        return;
      end
    end
    fail($sformatf(
         "load by source %0d of byte %h returned %h, legal versions %0d..%0d (%h..%h)",
         src,
         addr,
         got,
         low,
         high,
         history[addr][low].value,
         history[addr][high].value
         ));
  endfunction

  // Every byte that reaches memory must have been stored
  function automatic void check_memory_write(longint addr, byte unsigned value);
    bit matched;
    if (!written_any.exists(addr))
      fail($sformatf("write-back strobes byte %h that no store wrote", addr));
    wb_bytes[addr] = wb_bytes.exists(addr) ? wb_bytes[addr] + 1 : 1;
    if (!history.exists(addr)) return;
    matched = 1'b0;
    for (int idx = 1; idx < history[addr].size(); idx++) begin
      if (history[addr][idx].value == value) matched = 1'b1;
    end
    if (!matched) fail($sformatf("write-back of byte %h carries %h, never stored", addr, value));
  endfunction

  // ===========================================================================
  // Issue and response bookkeeping
  // ===========================================================================
  function automatic void note_issue(xreq_flit_t flit, longint now);
    int     key;
    longint base;
    key = int'(flit.hdr.src) * TXN_COUNT + int'(flit.hdr.txn);
    if (!pending.exists(key)) fail("testbench error: flit without a pending entry");
    pending[key].issued = 1'b1;
    pending[key].issue = now;
    issued_at[pending[key].uid] = now;
    base = longint'(flit.hdr.line) * LINE_BYTES;
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      if (flit.hdr.sector_mask[sector]) base = longint'(flit.hdr.line) * LINE_BYTES + sector * 32;
    end

    case (flit.hdr.kind)
      XREQ_STORE: begin
        for (int idx = 0; idx < SECTOR_BYTES; idx++) begin
          if (flit.hdr.byte_mask[idx]) begin
            written_any[base+idx] = 1'b1;
            if (pending[key].track)
              void'(add_version(key, base + idx, flit.data[8*idx+:8], int'(flit.hdr.src), now));
          end
        end
      end
      XREQ_ATOMIC: begin
        logic [63:0] old_value;
        logic [63:0] new_value;
        int          first;
        int          width;
        first = -1;
        width = flit.hdr.amo_64 ? 8 : 4;
        for (int idx = SECTOR_BYTES - 1; idx >= 0; idx--) begin
          if (flit.hdr.byte_mask[idx]) first = idx;
        end
        old_value = '0;
        for (int idx = 0; idx < width; idx++) begin
          written_any[base+first+idx] = 1'b1;
          old_value[8*idx+:8] = latest_byte(base + first + idx);
        end
        pending[key].exp_old = old_value;
        if (pending[key].track) begin
          if (pending[key].use_override) new_value = pending[key].new_override;
          else
            new_value = amo_ref(
                flit.hdr.amo_op, flit.hdr.amo_64, old_value, flit.data[63:0], flit.data[127:64]
            );
          for (int idx = 0; idx < width; idx++) begin
            void'(
                add_version(key, base + first + idx, new_value[8*idx+:8], int'(flit.hdr.src), now));
          end
        end
      end
      XREQ_TOKEN: begin
        // Drain tokens get no response, only an o_drain_seen pulse
        if (flit.hdr.token == TOKEN_DRAIN) begin
          drain_issued++;
          complete(key, now);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void complete(int key, longint now);
    done_at[pending[key].uid] = now;
    txn_busy[pending[key].src][key%TXN_COUNT] = 1'b0;
    pending.delete(key);
    ack_addr.delete(key);
    ack_index.delete(key);
  endfunction

  function automatic void check_response(xrsp_flit_t flit, longint now);
    int       key;
    pending_t entry;
    key = int'(flit.hdr.dst) * TXN_COUNT + int'(flit.hdr.txn);
    if (!pending.exists(key))
      fail($sformatf(
           "response kind %0d to source %0d txn %0d matches no request",
           flit.hdr.kind,
           flit.hdr.dst,
           flit.hdr.txn
           ));
    entry = pending[key];
    if (!entry.issued)
      fail($sformatf("response to source %0d txn %0d before its request", flit.hdr.dst, flit.hdr.txn
           ));
    if (int'(flit.hdr.slice) != SLICE_ID)
      fail($sformatf("response names slice %0d", flit.hdr.slice));
    response_count++;
    last_progress = now;

    case (entry.kind)
      XREQ_LOAD: begin
        longint base;
        if (flit.hdr.kind != XRSP_DATA)
          fail($sformatf("load txn %0d answered with kind %0d", flit.hdr.txn, flit.hdr.kind));
        if (!entry.left[flit.hdr.sector])
          fail($sformatf(
               "load of line %h got sector %0d twice or unrequested", entry.line, flit.hdr.sector));
        pending[key].left[flit.hdr.sector] = 1'b0;
        load_data[entry.uid][SECTOR_W*flit.hdr.sector+:SECTOR_W] = flit.data;
        if (entry.err_sectors[flit.hdr.sector]) begin
          if (flit.hdr.err != ERR_DATA)
            fail($sformatf(
                 "load of error line %h sector %0d returned err %0d",
                 entry.line,
                 flit.hdr.sector,
                 flit.hdr.err
                 ));
          result_err[entry.uid] = ERR_DATA;
        end else begin
          if (flit.hdr.err != ERR_NONE)
            fail($sformatf(
                 "load of line %h sector %0d returned err %0d",
                 entry.line,
                 flit.hdr.sector,
                 flit.hdr.err
                 ));
          if (entry.track) begin
            base = entry.line * LINE_BYTES + longint'(flit.hdr.sector) * SECTOR_BYTES;
            for (int idx = 0; idx < SECTOR_BYTES; idx++)
            check_byte(entry.src, base + idx, flit.data[8*idx+:8], entry.issue, now);
          end
        end
        if (pending[key].left == '0) complete(key, now);
      end
      XREQ_STORE: begin
        if (flit.hdr.kind != XRSP_ACK)
          fail($sformatf("store txn %0d answered with kind %0d", flit.hdr.txn, flit.hdr.kind));
        if (flit.hdr.err != ERR_NONE) fail($sformatf("store ack with err %0d", flit.hdr.err));
        for (int idx = 0; idx < ack_addr[key].size(); idx++)
        history[ack_addr[key][idx]][ack_index[key][idx]].ack = now;
        complete(key, now);
      end
      XREQ_ATOMIC: begin
        logic [63:0] got;
        if (flit.hdr.kind != XRSP_ATOMIC)
          fail($sformatf("atomic txn %0d answered with kind %0d", flit.hdr.txn, flit.hdr.kind));
        if (flit.hdr.err != ERR_NONE) fail($sformatf("atomic answered with err %0d", flit.hdr.err));
        got = flit.data[63:0];
        if (!entry.amo_64) got[63:32] = '0;
        amo_old[entry.uid] = got;
        if (entry.track && got != entry.exp_old)
          fail(
              $sformatf(
              "atomic on line %h returned old value %h, expected %h", entry.line, got, entry.exp_old
              ));
        for (int idx = 0; idx < ack_addr[key].size(); idx++)
        history[ack_addr[key][idx]][ack_index[key][idx]].ack = now;
        complete(key, now);
      end
      default: begin
        if (flit.hdr.kind != XRSP_TOKEN || flit.hdr.token != entry.token)
          fail($sformatf(
               "token txn %0d answered with kind %0d token %0d",
               flit.hdr.txn,
               flit.hdr.kind,
               flit.hdr.token
               ));
        complete(key, now);
      end
    endcase
  endfunction

  // Open requests, oldest first, for hang reports
  function automatic void dump_open();
    int shown;
    shown = 0;
    for (int part = 0; part < NUM_PART; part++) begin
      if (credit[part] != PARTQ_DEPTH) $display("partition %0d credits %0d", part, credit[part]);
    end
    $display("memory: %0d reads, %0d writes waiting for data, %0d W beats, %0d B open",
             u_mem.read_q.size(), u_mem.aw_q.size(), u_mem.w_q.size(), u_mem.b_q.size());
    $display("memory port: arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d", mem_arvalid,
             mem_awvalid, mem_wvalid, mem_rready, mem_bready);
    foreach (pending[key]) begin
      if (shown < 12 && pending[key].issued) begin
        $display("open: kind %0d source %0d txn %0d line %h sectors left %b issued at %0d",
                 pending[key].kind, pending[key].src, key % TXN_COUNT, pending[key].line,
                 pending[key].left, pending[key].issue);
        shown++;
      end
    end
  endfunction

  // ===========================================================================
  // Crossbar-side driver, response sink and global checks
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) fail($sformatf("watchdog at %0d cycles", cycle_limit));

    if (rst_n) begin
      // Credits and responses are only legal after the init walk
      if (!init_done && req_credit != '0) fail("credit returned before the init walk ended");
      if (!init_done && rsp_valid) fail("response before the init walk ended");
      for (int part = 0; part < NUM_PART; part++) begin
        if (req_credit[part]) credit[part]++;
        if (credit[part] > PARTQ_DEPTH) fail($sformatf("partition %0d credit overflow", part));
      end
      if (rsp_valid && rsp_ready) check_response(rsp_flit, cycle);
      if (evt.data_corr) corrected_count++;
      if (evt.data_uncorr) uncorrected_count++;
      if (evt.tag_corr) tag_corr_count++;
      if (evt.tag_uncorr) tag_uncorr_count++;
      if (evt.tag_corr || evt.tag_uncorr) tag_ecc_addr = longint'(evt.ecc_addr);
      if (evt.mem_rd_err) rd_err_count++;
      if (evt.hit) hit_count++;
      if (evt.miss) miss_count++;
      if (drain_seen) begin
        if (drain_count >= drain_issued) fail("o_drain_seen pulse without a drain token");
        drain_count++;
      end
      if (maint_start_prev && !maint_busy)
        fail("o_maint_busy did not rise in the cycle after the start pulse");
      if (maint_start && maint_busy) fail("testbench error: start pulse while busy");
      maint_start_prev = maint_start;
      if (mem_bvalid && mem_bready) last_b_cycle = cycle;
      if (mem_awvalid && mem_awready) begin
        last_aw_cycle = cycle;
        if (maint_busy) aw_during_maint++;
      end
      if (evt.mem_wr_err) begin
        wr_err_count++;
        wr_err_line = longint'(evt.mem_err_addr >> LINE_OFF_W);
      end
      if (pending.size() != 0 && cycle - last_progress > STALL_LIMIT) begin
        dump_open();
        fail($sformatf(
             "no response for %0d cycles with %0d requests open", STALL_LIMIT, pending.size()));
      end
    end

    // Memory model findings
    while (u_mem.wr_event_addr.size() != 0) begin
      check_memory_write(u_mem.wr_event_addr.pop_front(), u_mem.wr_event_data.pop_front());
    end
    if (u_mem.error_count != 0) fail(u_mem.error_text);

    // Next request flits, at most one per source
    req_valid <= '0;
    if (rst_n || send_at_release) begin
      int lanes;
      lanes = 0;
      for (int step = 0; step < NUM_SRC && lanes < SLICE_LANES; step++) begin
        int    src;
        send_t head;
        int    part;
        src = (rr_src + step) % NUM_SRC;
        if (send_q[src].size() == 0) continue;
        head = send_q[src][0];
        part = int'(head.flit.hdr.part);
        if (cycle + 1 - last_issue[src] < longint'(head.gap)) continue;
        if (credit[part] == 0) continue;
        if (head.gap != 0 && rnd(100) < gap_pct) continue;
        credit[part]--;
        void'(send_q[src].pop_front());
        last_issue[src] = cycle + 1;
        note_issue(head.flit, cycle + 1);
        req_valid[lanes] <= 1'b1;
        req_flit[lanes]  <= head.flit;
        lanes++;
      end
      rr_src = (rr_src + 1) % NUM_SRC;
    end
    rsp_ready <= rnd(100) >= rsp_stall_pct;
  end

  // ===========================================================================
  // Request tasks
  // ===========================================================================
  task automatic send(int src, xreq_flit_t flit, int gap, output int uid);
    int       txn;
    int       key;
    pending_t entry;
    while (txn_busy[src][next_txn[src]]) @(posedge clk);
    txn                = next_txn[src];
    next_txn[src]      = (txn + 1) % TXN_COUNT;
    txn_busy[src][txn] = 1'b1;
    flit.hdr.src       = src[SRC_W-1:0];
    flit.hdr.part      = src_part[src][PART_W-1:0];
    flit.hdr.bucket    = bucket_of(flit.hdr.line);
    flit.hdr.txn       = txn[XTXN_W-1:0];
    flit.hdr.scope     = SCOPE_GPU;
    flit.hdr.hc        = hc_by_tag && hc_of(longint'(flit.hdr.line));
    key                = src * TXN_COUNT + txn;
    uid                = uid_count++;
    entry.uid          = uid;
    entry.kind         = flit.hdr.kind;
    entry.src          = src;
    entry.line         = longint'(flit.hdr.line);
    entry.left         = (flit.hdr.kind == XREQ_LOAD) ? flit.hdr.sector_mask : '0;
    entry.issue        = 0;
    entry.issued       = 1'b0;
    entry.track        = track_default;
    entry.err_sectors  = '0;
    if (flit.hdr.kind == XREQ_LOAD && u_mem.err_line.exists(entry.line))
      entry.err_sectors = flit.hdr.sector_mask;
    if (flit.hdr.kind == XREQ_LOAD && u_mem.err_sectors.exists(entry.line))
      entry.err_sectors = flit.hdr.sector_mask & u_mem.err_sectors[entry.line];
    if (flit.hdr.kind == XREQ_LOAD && entry.line == ecc_line)
      entry.err_sectors = flit.hdr.sector_mask & ecc_sectors;
    entry.token        = flit.hdr.token;
    entry.exp_old      = '0;
    entry.amo_64       = flit.hdr.amo_64;
    entry.new_override = '0;
    entry.use_override = 1'b0;
    pending[key]       = entry;
    load_data[uid]     = '0;
    result_err[uid]    = ERR_NONE;
    if (record_sets && flit.hdr.kind != XREQ_TOKEN) touched_set[set_of(entry.line)] = 1'b1;
    send_q[src].push_back('{flit, gap});
  endtask

  function automatic xreq_flit_t blank_flit(xreq_kind_e kind, longint line);
    xreq_flit_t flit;
    flit = '0;
    flit.hdr.kind = kind;
    flit.hdr.line = line[LINE_ADDR_W-1:0];
    flit.hdr.amo_op = AMO_ADD;
    flit.hdr.token = TOKEN_SYS_ACQ;
    return flit;
  endfunction

  task automatic load(int src, longint line, logic [NUM_SECTOR-1:0] sectors, int gap,
                      output int uid);
    xreq_flit_t flit;
    flit = blank_flit(XREQ_LOAD, line);
    flit.hdr.sector_mask = sectors;
    send(src, flit, gap, uid);
  endtask

  task automatic store(int src, longint line, int sector, logic [SECTOR_BYTES-1:0] bytes,
                       logic [SECTOR_W-1:0] data, int gap, output int uid);
    xreq_flit_t flit;
    flit = blank_flit(XREQ_STORE, line);
    flit.hdr.sector_mask = 4'b0001 << sector;
    flit.hdr.byte_mask = bytes;
    flit.data = data;
    send(src, flit, gap, uid);
  endtask

  // Store of one naturally aligned word of 4 or 8 bytes
  task automatic store_word(int src, longint addr, int width, logic [63:0] value, int gap,
                            output int uid);
    logic [    SECTOR_W-1:0] data;
    logic [SECTOR_BYTES-1:0] bytes;
    int                      offset;
    offset = int'(addr % SECTOR_BYTES);
    data   = '0;
    bytes  = '0;
    for (int idx = 0; idx < width; idx++) begin
      data[8*(offset+idx)+:8] = value[8*idx+:8];
      bytes[offset+idx] = 1'b1;
    end
    store(src, addr / LINE_BYTES, int'((addr % LINE_BYTES) / SECTOR_BYTES), bytes, data, gap, uid);
  endtask

  task automatic atomic(int src, longint addr, amo_op_e op, bit is_64, logic [63:0] operand,
                        logic [63:0] compare, int gap, output int uid);
    xreq_flit_t flit;
    int         offset;
    offset = int'(addr % SECTOR_BYTES);
    flit = blank_flit(XREQ_ATOMIC, addr / LINE_BYTES);
    flit.hdr.sector_mask = 4'b0001 << ((addr % LINE_BYTES) / SECTOR_BYTES);
    flit.hdr.byte_mask = (is_64 ? 32'hFF : 32'hF) << offset;
    flit.hdr.amo_op = op;
    flit.hdr.amo_64 = is_64;
    flit.data[63:0] = operand;
    flit.data[127:64] = compare;
    send(src, flit, gap, uid);
  endtask

  // Atomic whose new value comes from a vector file
  task automatic atomic_expect(int src, longint addr, amo_op_e op, logic [31:0] operand,
                               logic [31:0] new_value, int gap, output int uid);
    int key;
    atomic(src, addr, op, 1'b0, {32'd0, operand}, '0, gap, uid);
    foreach (pending[k]) begin
      if (pending[k].uid == uid) key = k;
    end
    pending[key].new_override = {32'd0, new_value};
    pending[key].use_override = 1'b1;
  endtask

  task automatic token(int src, token_e kind, output int uid);
    xreq_flit_t flit;
    flit = blank_flit(XREQ_TOKEN, longint'(rnd(1 << 20)));
    flit.hdr.token = kind;
    send(src, flit, 1, uid);
  endtask

  // ===========================================================================
  // Waits, reset and flush
  // ===========================================================================
  function automatic bit queues_empty();
    for (int src = 0; src < NUM_SRC; src++) begin
      if (send_q[src].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_all();
    last_progress = cycle;
    while (!(queues_empty() && pending.size() == 0)) @(posedge clk);
  endtask

  task automatic wait_done(int uid);
    last_progress = cycle;
    while (!done_at.exists(uid)) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int     calm;
    longint start;
    wait_all();
    calm  = 0;
    start = cycle;
    while (calm < 40) begin
      @(posedge clk);
      if (cycle - start > STALL_LIMIT) begin
        $display("bucket_busy %h, memory %s", bucket_busy, u_mem.idle() ? "idle" : "busy");
        check_memory();
        fail($sformatf(
             "bucket_busy still %h %0d cycles after the last response", bucket_busy, STALL_LIMIT));
      end
      if (u_mem.idle() && bucket_busy == '0 && !mem_awvalid && !mem_wvalid && !mem_arvalid) calm++;
      else calm = 0;
    end
  endtask

  function automatic void clear_model();
    for (int src = 0; src < NUM_SRC; src++) begin
      send_q[src].delete();
      last_issue[src] = -1000;
      next_txn[src]   = 0;
      for (int txn = 0; txn < TXN_COUNT; txn++) txn_busy[src][txn] = 1'b0;
    end
    for (int part = 0; part < NUM_PART; part++) credit[part] = PARTQ_DEPTH;
    pending.delete();
    ack_addr.delete();
    ack_index.delete();
    history.delete();
    owner.delete();
    seen.delete();
  endfunction

  task automatic do_reset(int length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    longint start;
    start = cycle;
    @(posedge clk);
    while (!init_done) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("init walk did not end within 20000 cycles");
    end
    last_progress = cycle;
  endtask

  task automatic default_config();
    way_mask = '0;
    quota = '0;
    frozen_ways = '0;
    way_mask[0] = 16'h00FF;
    way_mask[1] = 16'hFF00;
    quota[0] = 7'd48;
    quota[1] = 7'd48;
    for (int src = 0; src < NUM_SRC; src++) src_part[src] = src % 2;
  endtask

  // Evict everything written so far by loading twice the allocatable ways of every set touched
  task automatic flush_by_eviction();
    bit part_done[NUM_PART];
    int uid;
    bit sets_before;
    sets_before = record_sets;
    record_sets = 1'b0;
    foreach (part_done[part]) part_done[part] = 1'b0;
    foreach (traffic_src[slot]) begin
      int src;
      int part;
      int ways;
      src  = traffic_src[slot];
      part = src_part[src];
      if (part_done[part]) continue;
      part_done[part] = 1'b1;
      ways = popcount16(way_mask[part] & ~frozen_ways);
      foreach (touched_set[set]) begin
        for (int idx = 0; idx < 2 * ways; idx++) begin
          load(src, make_line(FLUSH_TAG + flush_count, set), 4'hF, 1, uid);
          flush_count++;
        end
      end
    end
    wait_quiet();
    record_sets = sets_before;
  endtask

  // Memory must hold the last acknowledged value of every stored byte
  function automatic void check_memory();
    int checked;
    checked = 0;
    foreach (history[addr]) begin
      byte unsigned want;
      want = history[addr][history[addr].size()-1].value;
      if (u_mem.peek(addr) != want)
        fail($sformatf(
             "dirty byte dropped: memory %h holds %h, last store wrote %h",
             addr,
             u_mem.peek(
                 addr
             ),
             want
             ));
      checked++;
    end
    $display("memory check: %0d stored bytes match", checked);
  endfunction

  function automatic int reads_of(longint line);
    return u_mem.read_count.exists(line) ? u_mem.read_count[line] : 0;
  endfunction

  function automatic int writes_of(longint line);
    return u_mem.write_count.exists(line) ? u_mem.write_count[line] : 0;
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // Byte ownership: 8-byte chunk c of a line is written only by source c mod sources
  task automatic random_traffic(int ops, int sources, longint tag_base, int tags, int sets[$],
                                int load_pct, int store_pct, int amo_pct);
    int uid;
    for (int op = 0; op < ops && !stop_traffic; op++) begin
      int     slot;
      int     src;
      longint line;
      int     pick;
      int     gap;
      slot = int'(rnd(sources));
      src  = traffic_src[slot];
      line = make_line(tag_base + longint'(rnd(tags)), sets[rnd(sets.size())]);
      if (held_bucket >= 0 && int'(bucket_of(line[LINE_ADDR_W-1:0])) == held_bucket) begin
        @(posedge clk);
        continue;
      end
      pick = int'(rnd(100));
      gap  = (rnd(8) == 0) ? int'(rnd(20)) + 1 : 1;
      while (send_q[src].size() > 12 && !stop_traffic) @(posedge clk);
      if (stop_traffic) break;
      // The bucket may have been held while the source queue was full
      if (held_bucket >= 0 && int'(bucket_of(line[LINE_ADDR_W-1:0])) == held_bucket) continue;
      if (rnd(100) < pair_pct) begin
        // Same-source read after write and write after read on one sector
        int                      sector;
        logic [SECTOR_BYTES-1:0] bytes;
        sector = int'(rnd(NUM_SECTOR));
        bytes  = '0;
        for (int chunk = 0; chunk < 4; chunk++) begin
          if (((sector * 4 + chunk) % sources) == slot) bytes[8*chunk+:8] = 8'(rnd(255) + 1);
        end
        load(src, line, 4'b0001 << sector, gap, uid);
        store(src, line, sector, bytes, rnd_sector(), 1, uid);
        load(src, line, 4'b0001 << sector, 1, uid);
        if (rnd(2) == 0) store(src, line, sector, bytes, rnd_sector(), 1, uid);
      end else if (pick < load_pct) begin
        logic [NUM_SECTOR-1:0] sectors;
        sectors = 4'(rnd(15) + 1);
        load(src, line, sectors, gap, uid);
      end else if (pick < load_pct + store_pct) begin
        int flits;
        int sector;
        flits  = (rnd(4) == 0) ? 4 : 1;
        sector = int'(rnd(NUM_SECTOR));
        for (int flit = 0; flit < flits; flit++) begin
          logic [SECTOR_BYTES-1:0] bytes;
          bytes = '0;
          for (int chunk = 0; chunk < 4; chunk++) begin
            if (((sector * 4 + chunk) % sources) == slot) begin
              logic [7:0] chunk_mask;
              chunk_mask = (rnd(3) == 0) ? 8'hFF : 8'(rnd(255) + 1);
              bytes[8*chunk+:8] = chunk_mask;
            end
          end
          store(src, line, sector, bytes, rnd_sector(), (flit == 0) ? gap : 1, uid);
          sector = (sector + 1) % NUM_SECTOR;
        end
      end else if (pick < load_pct + store_pct + amo_pct) begin
        int      chunk;
        bit      is_64;
        longint  addr;
        amo_op_e amo_kind;
        chunk = int'(rnd(16 / sources)) * sources + slot;
        is_64 = rnd(2) == 1;
        addr = line * LINE_BYTES + chunk * 8 + ((is_64 || rnd(2) == 0) ? 0 : 4);
        amo_kind = amo_op_e'(rnd(10));
        atomic(src, addr, amo_kind, is_64, rnd64(), (rnd(2) == 0) ? {2{latest_word32(addr
               )}} : rnd64(), gap, uid);
      end else begin
        token(src, token_e'(rnd(2)), uid);
      end
    end
  endtask

  function automatic logic [31:0] latest_word32(longint addr);
    logic [31:0] value;
    for (int idx = 0; idx < 4; idx++) value[8*idx+:8] = latest_byte(addr + idx);
    return value;
  endfunction

  function automatic void pick_sets(int count, ref int sets[$]);
    sets.delete();
    for (int idx = 0; idx < count; idx++) sets.push_back(int'(rnd(SLICE_SETS)));
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  task automatic test_hits();
    longint lines        [$];
    int     uid;
    int     reads_before;
    for (int idx = 0; idx < 16; idx++) lines.push_back(make_line(64'h100 + idx, idx % 4));
    foreach (lines[idx]) load(idx % 4, lines[idx], 4'hF, 1, uid);
    wait_all();
    reads_before = u_mem.ar_log_addr.size();
    for (int op = 0; op < 600; op++) begin
      int     src;
      longint line;
      src  = int'(rnd(4));
      line = lines[rnd(16)];
      if (rnd(3) == 0) begin
        int                      sector;
        logic [SECTOR_BYTES-1:0] bytes;
        sector = int'(rnd(NUM_SECTOR));
        bytes  = '0;
        for (int chunk = 0; chunk < 4; chunk++) begin
          if (((sector * 4 + chunk) % 4) == src) bytes[8*chunk+:8] = 8'(rnd(255) + 1);
        end
        store(src, line, sector, bytes, rnd_sector(), 1, uid);
      end else begin
        load(src, line, 4'(rnd(15) + 1), 1, uid);
      end
    end
    wait_all();
    if (u_mem.ar_log_addr.size() != reads_before)
      fail($sformatf(
           "%0d memory reads during a hit-only phase", u_mem.ar_log_addr.size() - reads_before));
  endtask

  // Check the shape of the newest memory read of a line
  function automatic void expect_read(longint line, int first_sector, int last_sector,
                                      int from_index);
    bit found;
    found = 1'b0;
    for (int idx = from_index; idx < u_mem.ar_log_addr.size(); idx++) begin
      if ((u_mem.ar_log_addr[idx] >> LINE_OFF_W) == line) begin
        if (found) fail($sformatf("line %h read twice", line));
        found = 1'b1;
        if (u_mem.ar_log_addr[idx] != line * LINE_BYTES + first_sector * SECTOR_BYTES ||
            u_mem.ar_log_len[idx] != last_sector - first_sector)
          fail($sformatf(
               "read of line %h at %h length %0d, expected sectors %0d..%0d",
               line,
               u_mem.ar_log_addr[idx],
               u_mem.ar_log_len[idx],
               first_sector,
               last_sector
               ));
      end
    end
    if (!found && first_sector >= 0) fail($sformatf("line %h was not read", line));
  endfunction

  task automatic test_sector_miss();
    longint line;
    int     uid;
    int     mark;
    for (int trial = 0; trial < 4; trial++) begin
      line = make_line(64'h200 + trial, trial);
      mark = u_mem.ar_log_addr.size();
      load(0, line, 4'b0001 << trial, 1, uid);
      wait_all();
      expect_read(line, trial, trial, mark);
      mark = u_mem.ar_log_addr.size();
      load(1, line, 4'b1100, 1, uid);
      wait_all();
      if (trial < 2) expect_read(line, 2, 3, mark);
      mark = u_mem.ar_log_addr.size();
      load(2, line, 4'b0011, 1, uid);
      wait_all();
      if (trial >= 2) expect_read(line, 0, 1, mark);
      mark = u_mem.ar_log_addr.size();
      load(3, line, 4'b1111, 1, uid);
      wait_all();
      if (u_mem.ar_log_addr.size() != mark) fail("load of a complete line went to memory");
    end
    line = make_line(64'h210, 5);
    mark = u_mem.ar_log_addr.size();
    load(0, line, 4'b1010, 1, uid);
    wait_all();
    expect_read(line, 1, 3, mark);
  endtask

  task automatic test_line_miss();
    int uid;
    int mark;
    mark = u_mem.ar_log_addr.size();
    for (int idx = 0; idx < 24; idx++) load(idx % 4, make_line(64'h300 + idx, idx), 4'hF, 1, uid);
    wait_all();
    for (int idx = 0; idx < 24; idx++) expect_read(make_line(64'h300 + idx, idx), 0, 3, mark);

    // Each load counts once in the event record: 24 misses, then 24 hits
    hit_count  = 0;
    miss_count = 0;
    for (int idx = 0; idx < 24; idx++) load(idx % 4, make_line(64'h320 + idx, idx), 4'hF, 1, uid);
    wait_all();
    for (int idx = 0; idx < 24; idx++) load(idx % 4, make_line(64'h320 + idx, idx), 4'hF, 1, uid);
    wait_all();
    repeat (10) @(posedge clk);
    if (hit_count != 24 || miss_count != 24)
      fail($sformatf(
           "event record counted %0d hits and %0d misses, expected 24 and 24", hit_count, miss_count
           ));
  endtask

  task automatic test_merge();
    longint line_a;
    longint line_b;
    int     uid;
    u_mem.read_lat_min = 300;
    u_mem.read_lat_max = 400;
    line_a = make_line(64'h400, 3);
    line_b = make_line(64'h401, 3);
    for (int idx = 0; idx < 8; idx++) load(idx % 4, line_a, 4'hF, 1, uid);
    for (int idx = 0; idx < 8; idx++) load(idx % 4, line_b, 4'(1 << (idx % 4)), 1, uid);
    wait_all();
    if (reads_of(line_a) != 1)
      fail($sformatf("eight loads to one missing line made %0d memory reads", reads_of(line_a)));
    if (reads_of(line_b) > 4)
      fail($sformatf("sector loads to one missing line made %0d memory reads", reads_of(line_b)));
  endtask

  task automatic test_partial_merge();
    int     uid;
    longint line;
    for (int trial = 0; trial < 8; trial++) begin
      logic [SECTOR_BYTES-1:0] bytes;
      line  = make_line(64'h500 + trial, trial);
      bytes = 32'(rnd(32'hFFFF_FFFF)) & ~32'hFF00_0000;
      if (bytes == '0) bytes = 32'h0000_0F0F;
      if (trial % 2 == 0) begin
        // Store, then a merging read miss of the whole line
        store(0, line, trial % 4, bytes, rnd_sector(), 1, uid);
        load(0, line, 4'hF, 1, uid);
        load(1, line, 4'hF, 3, uid);
      end else begin
        // Store while the fill of the same line is in flight
        load(0, line, 4'hF, 1, uid);
        store(0, line, trial % 4, bytes, rnd_sector(), 1, uid);
        load(0, line, 4'hF, 1, uid);
      end
      wait_all();
      load(0, line, 4'hF, 1, uid);
      wait_all();
    end
    flush_by_eviction();
    check_memory();
  endtask

  task automatic test_evict_partial();
    int     uid;
    longint dirty_line [4];
    int     low_sector [4];
    int     high_sector[4];
    way_mask[0] = 16'h000F;
    for (int idx = 0; idx < 4; idx++) begin
      int sector_count;
      dirty_line[idx]  = make_line(64'h600 + idx, 9);
      low_sector[idx]  = idx % 2;
      high_sector[idx] = (idx < 2) ? 2 + idx : low_sector[idx];
      for (int sector = low_sector[idx]; sector <= high_sector[idx]; sector++) begin
        // Leave a clean sector inside the burst
        if (sector == low_sector[idx] + 1 && high_sector[idx] - low_sector[idx] >= 2) continue;
        store(0, dirty_line[idx], sector, 32'(rnd(32'hFFFF_FFFF)) | 32'h8000_0001, rnd_sector(), 1,
              uid);
      end
    end
    wait_all();
    for (int idx = 0; idx < 8; idx++) load(0, make_line(64'h610 + idx, 9), 4'hF, 1, uid);
    wait_quiet();
    for (int idx = 0; idx < 4; idx++) begin
      bit found;
      if (writes_of(dirty_line[idx]) != 1)
        fail($sformatf("line %h written back %0d times", dirty_line[idx], writes_of(dirty_line[idx])
             ));
      found = 1'b0;
      for (int entry = 0; entry < u_mem.aw_log_addr.size(); entry++) begin
        if ((u_mem.aw_log_addr[entry] >> LINE_OFF_W) == dirty_line[idx]) begin
          found = 1'b1;
          if (u_mem.aw_log_addr[entry] != dirty_line[idx] * LINE_BYTES + low_sector[idx] * 32 ||
              u_mem.aw_log_len[entry] != high_sector[idx] - low_sector[idx])
            fail($sformatf(
                 "write-back of %h at %h length %0d, expected sectors %0d..%0d",
                 dirty_line[idx],
                 u_mem.aw_log_addr[entry],
                 u_mem.aw_log_len[entry],
                 low_sector[idx],
                 high_sector[idx]
                 ));
        end
      end
      if (!found) fail($sformatf("line %h not written back", dirty_line[idx]));
      for (int offset = 0; offset < LINE_BYTES; offset++) begin
        longint addr;
        addr = dirty_line[idx] * LINE_BYTES + offset;
        if (written_any.exists(addr) && (!wb_bytes.exists(addr) || wb_bytes[addr] != 1))
          fail($sformatf(
               "dirty byte %h written to memory %0d times",
               addr,
               wb_bytes.exists(
                   addr
               ) ? wb_bytes[addr] : 0
               ));
      end
    end
    check_memory();
  endtask

  task automatic test_quota();
    longint hot       [$];
    int     uid;
    longint start;
    longint hits_done;
    int     hit_uid   [$];
    quota[0] = 7'd4;
    u_mem.read_lat_min = 300;
    u_mem.read_lat_max = 400;
    for (int idx = 0; idx < 8; idx++) hot.push_back(make_line(64'h700 + idx, idx));
    foreach (hot[idx]) load(1, hot[idx], 4'hF, 1, uid);
    wait_all();
    u_mem.reads_in_flight_peak = 0;
    start = cycle;
    for (int idx = 0; idx < 24; idx++) load(0, make_line(64'h710 + idx, idx), 4'hF, 1, uid);
    for (int idx = 0; idx < 64; idx++) begin
      load(1, hot[idx%8], 4'hF, 1, uid);
      hit_uid.push_back(uid);
    end
    foreach (hit_uid[idx]) wait_done(hit_uid[idx]);
    hits_done = cycle;
    if (pending.size() == 0) fail("partition 0 finished before the hits of partition 1");
    if (hits_done - start > 1500)
      fail($sformatf(
           "partition 1 hits took %0d cycles while partition 0 was at quota", hits_done - start));
    wait_all();
    if (u_mem.reads_in_flight_peak > 4)
      fail($sformatf("%0d reads in flight with a quota of 4", u_mem.reads_in_flight_peak));
    if (cycle - start < 1500) fail("misses beyond the quota did not wait");
  endtask

  task automatic test_dr03();
    int uid;
    quota[0] = 7'd2;
    u_mem.read_lat_min = 400;
    u_mem.read_lat_max = 400;
    gap_pct = 0;
    for (int trial = 0; trial < 4; trial++) begin
      longint line_p;
      longint line_q;
      longint line_a;
      longint line_b;
      line_p = make_line(64'h800 + 4 * trial, trial);
      line_q = make_line(64'h801 + 4 * trial, trial + 8);
      line_a = make_line(64'h802 + 4 * trial, trial + 16);
      line_b = make_line(64'h803 + 4 * trial, trial + 24);
      u_mem.reads_in_flight_peak = 0;
      load(0, line_p, 4'hF, 1, uid);
      load(0, line_q, 4'hF, 1, uid);
      load(0, line_a, 4'hF, 1, uid);
      load(0, line_b, 4'hF, 1, uid);
      store(0, line_a, trial, 32'hFFFF_0000 >> trial, rnd_sector(), 1, uid);
      load(0, line_a, 4'hF, 1, uid);
      wait_all();
      if (u_mem.reads_in_flight_peak > 2)
        fail($sformatf("%0d reads in flight with a quota of 2", u_mem.reads_in_flight_peak));
    end

    // Flush at the default quota and latency. With two MSHRs and 400-cycle
    // reads the flush alone took about 50,000 cycles.
    default_config();
    u_mem.read_lat_min = 150;
    u_mem.read_lat_max = 400;
    flush_by_eviction();
    check_memory();
  endtask

  task automatic test_case1();
    int uid;
    way_mask[0] = 16'h0001;
    u_mem.b_lat_min = 300;
    u_mem.b_lat_max = 400;
    gap_pct = 0;
    for (int trial = 0; trial < 9; trial++) begin
      longint line_x;
      longint line_y;
      line_x = make_line(64'h900 + 2 * trial, trial);
      line_y = make_line(64'h901 + 2 * trial, trial);
      store(0, line_x, trial % 4, 32'h00FF_FF00 << (trial % 8), rnd_sector(), 1, uid);
      wait_all();
      load(0, line_y, 4'hF, 1, uid);
      load(0, line_x, 4'hF, 1 + trial % 3, uid);
      wait_all();
    end
    flush_by_eviction();
    check_memory();
  endtask

  task automatic test_case2();
    int uid;
    way_mask[0] = 16'h000F;
    gap_pct = 0;
    for (int trial = 0; trial < 8; trial++) begin
      longint line;
      int     second_sector;
      line = make_line(64'hA00 + trial, 12 + trial);
      second_sector = (trial < 4) ? 2 : 0;
      store(0, line, 0, 32'h0000_00FF, rnd_sector(), 1, uid);
      store(0, line, second_sector, 32'h0000_FF00, rnd_sector(), 1 + trial % 4, uid);
      wait_all();
      load(0, line, 4'hF, 1, uid);
      wait_all();
      for (int idx = 0; idx < 8; idx++)
      load(0, make_line(64'hA10 + 8 * trial + idx, 12 + trial), 4'hF, 1, uid);
      wait_quiet();
      if (writes_of(line) != 1)
        fail($sformatf(
             "line %h with two partial writes was written back %0d times", line, writes_of(line)));
    end
    check_memory();
  endtask

  task automatic test_mem_err();
    int     uid;
    longint line_e;
    longint line_d;
    int     reads_e;
    line_e = make_line(64'hB00, 4);
    line_d = make_line(64'hB01, 5);
    u_mem.err_line[line_e] = AXI_RESP_SLVERR;
    u_mem.err_line[line_d] = AXI_RESP_DECERR;
    load(0, line_e, 4'hF, 1, uid);
    load(1, line_e, 4'hF, 1, uid);
    load(2, line_e, 4'b0100, 1, uid);
    load(3, line_d, 4'b0110, 1, uid);
    load(1, line_d, 4'b0110, 1, uid);
    wait_all();
    if (rd_err_count == 0) fail("no o_evt.mem_rd_err pulse for failing reads");
    reads_e = reads_of(line_e) + reads_of(line_d);
    if (reads_e > 5) fail($sformatf("%0d memory reads for five loads of failing lines", reads_e));
    repeat (3000) @(posedge clk);
    if (reads_of(line_e) + reads_of(line_d) != reads_e) fail("failing line is fetched again");
    u_mem.err_line.delete();
    load(0, line_e, 4'hF, 1, uid);
    load(3, line_d, 4'hF, 1, uid);
    wait_all();
  endtask

  // Every token copy is answered, after the earlier flits of its source
  task automatic test_tokens(token_e kind);
    int uid;
    for (int round = 0; round < 8; round++) begin
      for (int src = 0; src < 4; src++) begin
        load(src, make_line(64'hB80 + round, round * 4 + src), 4'hF, 1, uid);
        store(src, make_line(64'hB90 + round, round * 4 + src), src, 32'hFF << (8 * src),
              rnd_sector(), 1, uid);
        token(src, kind, uid);
      end
    end
    if (kind == TOKEN_DRAIN) begin
      longint start;
      start = cycle;
      while (drain_count < 32 && cycle - start < 5000) @(posedge clk);
      if (drain_count != 32)
        fail($sformatf("%0d o_drain_seen pulses for 32 drain tokens", drain_count));
    end
    wait_all();
  endtask

  // Allocation stays inside the partition mask and out of frozen ways
  task automatic test_way_masks();
    int     uid;
    longint own          [$];
    int     reads_before;
    for (int idx = 0; idx < 8; idx++) own.push_back(make_line(64'h1500 + idx, 20));
    foreach (own[idx]) load(0, own[idx], 4'hF, 1, uid);
    wait_all();
    for (int idx = 0; idx < 32; idx++) load(1, make_line(64'h1510 + idx, 20), 4'hF, 1, uid);
    wait_all();
    reads_before = u_mem.ar_log_addr.size();
    foreach (own[idx]) load(0, own[idx], 4'hF, 1, uid);
    wait_all();
    if (u_mem.ar_log_addr.size() != reads_before)
      fail($sformatf(
           "partition 1 evicted %0d lines of partition 0", u_mem.ar_log_addr.size() - reads_before
           ));

    // Seven of the eight ways frozen: two lines of one set cannot both stay
    frozen_ways = 16'h00FE;
    for (int trial = 0; trial < 4; trial++) begin
      longint line_a;
      longint line_b;
      line_a = make_line(64'h1540 + 2 * trial, 24 + trial);
      line_b = make_line(64'h1541 + 2 * trial, 24 + trial);
      load(0, line_a, 4'hF, 1, uid);
      wait_all();
      load(0, line_b, 4'hF, 1, uid);
      wait_all();
      load(0, line_a, 4'hF, 1, uid);
      wait_all();
      if (reads_of(line_a) != 2)
        fail($sformatf("line %h read %0d times with one allocatable way", line_a, reads_of(line_a)
             ));
    end
  endtask

  // A write-back answered with SLVERR is logged and still ends
  task automatic test_mem_write_err();
    int uid;
    way_mask[0] = 16'h0001;
    for (int trial = 0; trial < 3; trial++) begin
      longint line_w;
      longint line_y;
      line_w = make_line(64'h1600 + 2 * trial, 30 + trial);
      line_y = make_line(64'h1601 + 2 * trial, 30 + trial);
      store(0, line_w, trial, '1, rnd_sector(), 1, uid);
      wait_all();
      u_mem.err_line[line_w] = AXI_RESP_SLVERR;
      wr_err_count = 0;
      load(0, line_y, 4'hF, 1, uid);
      wait_quiet();
      if (wr_err_count != 1)
        fail($sformatf("%0d o_evt.mem_wr_err pulses for one failing write-back", wr_err_count));
      if (wr_err_line != line_w)
        fail($sformatf("write error logged for line %h, expected %h", wr_err_line, line_w));
      u_mem.err_line.delete();
      load(1, line_w, 4'hF, 1, uid);
      wait_all();
    end
  endtask

  // ===========================================================================
  // Reset tests
  // ===========================================================================
  task automatic test_init_access();
    int uid_during;
    int uid_after;
    int uid;
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    clear_model();
    gap_pct = 0;

    // One flit is offered in the first cycle out of reset, one when init ends
    load(0, make_line(64'hC00, 0), 4'hF, 0, uid_during);
    send_at_release = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    send_at_release = 1'b0;
    while (!init_done) @(posedge clk);
    store(1, make_line(64'hC01, 1), 0, 32'hFFFF_FFFF, rnd_sector(), 0, uid_after);
    load(1, make_line(64'hC01, 1), 4'hF, 1, uid);
    wait_all();
    flush_by_eviction();
    check_memory();
  endtask

  task automatic test_reset_mid();
    int sets[$];
    for (int round = 0; round < 3; round++) begin
      pick_sets(6, sets);
      stop_traffic = 1'b0;
      fork
        random_traffic(100000, 4, 64'hD00 + 64 * round, 30, sets, 50, 40, 0);
      join_none
      repeat (1500 + rnd(2000)) @(posedge clk);
      stop_traffic = 1'b1;
      @(posedge clk);
      do_reset(1 + int'(rnd(20)));
      wait_init();
    end
    stop_traffic = 1'b0;
    pick_sets(6, sets);
    random_traffic(800, 4, 64'hE00, 30, sets, 50, 40, 0);
    wait_all();
    flush_by_eviction();
    check_memory();
  endtask

  // One-cycle resets under backpressure. Handshakes held at the reset edge
  // are counted so that the test shows it reached them.
  bit reset_watch = 1'b0;
  int held_at_reset[string];

  always @(posedge clk) begin
    if (reset_watch && !rst_n) begin
      if (rsp_valid && !rsp_ready) held_at_reset["response"]++;
      if (mem_arvalid && !mem_arready) held_at_reset["AR"]++;
      if (mem_awvalid && !mem_awready) held_at_reset["AW"]++;
      if (mem_wvalid && !mem_wready) held_at_reset["W"]++;
    end
  end

  task automatic test_reset_one_cycle();
    int    sets    [$];
    string channels[4];
    channels = '{"response", "AR", "AW", "W"};
    held_at_reset.delete();
    foreach (channels[idx]) held_at_reset[channels[idx]] = 0;
    reset_watch = 1'b1;
    for (int round = 0; round < 24; round++) begin
      pick_sets(6, sets);
      rsp_stall_pct = 60;
      u_mem.ready_pct = 10;
      stop_traffic = 1'b0;
      fork
        random_traffic(100000, 4, 64'hF00 + 64 * round, 30, sets, 50, 40, 0);
      join_none
      repeat (400 + rnd(800)) @(posedge clk);
      stop_traffic = 1'b1;
      do_reset(1);
      wait_init();
    end
    reset_watch = 1'b0;
    foreach (channels[idx]) begin
      $display("%s held at a reset edge in %0d rounds", channels[idx],
               held_at_reset[channels[idx]]);
      if (held_at_reset[channels[idx]] == 0)
        fail($sformatf("no reset met a held %s handshake", channels[idx]));
    end

    // Traffic after the last reset
    rsp_stall_pct = 20;
    u_mem.ready_pct = 70;
    stop_traffic = 1'b0;
    pick_sets(6, sets);
    random_traffic(800, 4, 64'hE40, 30, sets, 50, 40, 0);
    wait_all();
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Random mixes
  // ===========================================================================
  // Plusargs override the mix so that a failing case can be narrowed without a rebuild
  task automatic test_random(int ops, int tags, int set_count, int amo_pct);
    int sets[$];
    int load_pct;
    int store_pct;
    int ways;
    int quota_value;
    load_pct  = 45;
    store_pct = 45 - amo_pct;
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("tags=%d", tags));
    void'($value$plusargs("nsets=%d", set_count));
    void'($value$plusargs("load_pct=%d", load_pct));
    void'($value$plusargs("store_pct=%d", store_pct));
    void'($value$plusargs("amo_pct=%d", amo_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_pct=%d", rsp_stall_pct));
    void'($value$plusargs("pair_pct=%d", pair_pct));
    void'($value$plusargs("mem_ready_pct=%d", u_mem.ready_pct));
    void'($value$plusargs("lat_min=%d", u_mem.read_lat_min));
    void'($value$plusargs("lat_max=%d", u_mem.read_lat_max));
    void'($value$plusargs("b_lat_min=%d", u_mem.b_lat_min));
    void'($value$plusargs("b_lat_max=%d", u_mem.b_lat_max));
    if ($value$plusargs("ways=%d", ways)) begin
      way_mask[0] = (16'h1 << ways) - 16'h1;
      way_mask[1] = ((16'h1 << ways) - 16'h1) << 8;
    end
    if ($value$plusargs("quota=%d", quota_value)) begin
      quota[0] = 7'(quota_value);
      quota[1] = 7'(quota_value);
    end
    pick_sets(set_count, sets);
    random_traffic(ops, 4, 64'h1000, tags, sets, load_pct, store_pct, amo_pct);
    wait_all();
    repeat (100) @(posedge clk);
    if (drain_count != drain_issued)
      fail($sformatf("%0d o_drain_seen pulses for %0d drain tokens", drain_count, drain_issued));
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Atomic tests
  // ===========================================================================
  task automatic test_amo_fp();
    int           file;
    int           count;
    string        op_name;
    logic  [31:0] old_value;
    logic  [31:0] operand;
    logic  [31:0] new_value;
    string        path;
    int           uid;
    string        text;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/amo_fp_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    count = 0;
    while (!$feof(
        file
    )) begin
      longint  addr;
      amo_op_e op;
      if ($fgets(text, file) == 0) break;
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%s %h %h %h", op_name, old_value, operand, new_value) != 4) continue;
      op   = (op_name == "FADD32") ? AMO_FADD32 : AMO_FADD16X2;
      addr = make_line(64'hF00 + count / 32, count / 32) * LINE_BYTES + (count % 32) * 4;
      store_word(0, addr, 4, {32'd0, old_value}, 1, uid);
      atomic_expect(0, addr, op, operand, new_value, 1, uid);
      load(0, addr / LINE_BYTES, 4'b0001 << ((addr % LINE_BYTES) / SECTOR_BYTES), 1, uid);
      count++;
    end
    $fclose(file);
    if (count < 100) fail($sformatf("only %0d vectors read from %s", count, path));
    wait_all();
    $display("fp vectors run: %0d", count);
  endtask

  task automatic test_amo_int();
    logic [63:0] corner[$];
    int          uid;
    int          count;
    corner = '{
        64'd0,
        64'd1,
        '1,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'h0000_0000_8000_0000,
        64'h0000_0000_FFFF_FFFF
    };
    count = 0;
    for (int op = 0; op <= int'(AMO_CAS); op++) begin
      for (int trial = 0; trial < 16; trial++) begin
        bit            is_64;
        longint        addr;
        logic   [63:0] initial_value;
        logic   [63:0] operand;
        logic   [63:0] compare;
        is_64 = trial % 2 == 1;
        addr = make_line(64'h1100 + count / 16, count / 16) * LINE_BYTES + (count % 16) * 8;
        initial_value = (trial < 8) ? corner[trial] : rnd64();
        operand = (trial < 8) ? corner[7-trial] : rnd64();
        compare = (trial % 4 < 2) ? initial_value : rnd64();
        store_word(0, addr, is_64 ? 8 : 4, initial_value, 1, uid);
        atomic(0, addr, amo_op_e'(op), is_64, operand, compare, 1, uid);
        load(0, addr / LINE_BYTES, 4'b0001 << ((addr % LINE_BYTES) / SECTOR_BYTES), 1, uid);
        count++;
      end
    end
    wait_all();
  endtask

  // Two sources add into one word: the returned old values must form one chain
  task automatic check_chain(logic [63:0] start, bit is_64, int uids[$], logic [63:0] incs[$],
                             int srcs[$], logic [63:0] final_value);
    logic [63:0] current;
    bit          used    [      $];
    int          next_seq[NUM_SRC];
    int          seq     [      $];
    int          counter [NUM_SRC];
    foreach (counter[idx]) counter[idx] = 0;
    foreach (next_seq[idx]) next_seq[idx] = 0;
    foreach (uids[idx]) begin
      used.push_back(1'b0);
      seq.push_back(counter[srcs[idx]]);
      counter[srcs[idx]]++;
    end
    current = start;
    for (int step = 0; step < uids.size(); step++) begin
      int hit;
      hit = -1;
      foreach (uids[idx]) begin
        if (!used[idx] && amo_old[uids[idx]] == current && seq[idx] == next_seq[srcs[idx]])
          hit = idx;
      end
      if (hit < 0)
        fail($sformatf("lost or reordered update: no atomic returned %h at step %0d", current, step
             ));
      used[hit] = 1'b1;
      next_seq[srcs[hit]]++;
      current = current + incs[hit];
      if (!is_64) current[63:32] = '0;
    end
    if (final_value != current)
      fail($sformatf("word holds %h after the chain, expected %h", final_value, current));
  endtask

  task automatic test_amo_two_source();
    int            uids        [$];
    logic   [63:0] incs        [$];
    int            srcs        [$];
    int            uid;
    longint        addr;
    logic   [63:0] start;
    logic   [63:0] final_value;
    track_default = 1'b0;
    gap_pct = 0;
    for (int width = 4; width <= 8; width += 4) begin
      uids.delete();
      incs.delete();
      srcs.delete();
      addr  = make_line(64'h1200 + width, width) * LINE_BYTES + 40;
      start = '0;
      for (int idx = 0; idx < width; idx++) start[8*idx+:8] = u_mem.peek(addr + idx);
      for (int idx = 0; idx < 48; idx++) begin
        for (int src = 0; src < 2; src++) begin
          logic [63:0] inc;
          inc = 64'(src * 1000 + idx + 1) << (width == 8 ? 33 : 0);
          atomic(src, addr, AMO_ADD, width == 8, inc, '0, 1, uid);
          uids.push_back(uid);
          incs.push_back(inc);
          srcs.push_back(src);
        end
      end
      wait_all();
      load(0, addr / LINE_BYTES, 4'b0001 << ((addr % LINE_BYTES) / SECTOR_BYTES), 1, uid);
      wait_all();
      final_value = '0;
      for (int idx = 0; idx < width; idx++)
      final_value[8*idx+:8] = load_data[uid][8*(int'(addr%LINE_BYTES)+idx)+:8];
      check_chain(start, width == 8, uids, incs, srcs, final_value);
    end
  endtask

  task automatic test_amo_dr08();
    int uid;
    gap_pct = 0;

    // One source, back to back: atomic then load, atomic then store, store then atomic
    for (int trial = 0; trial < 24; trial++) begin
      longint  addr;
      bit      is_64;
      amo_op_e op;
      is_64 = trial % 2 == 1;
      op = amo_op_e'(trial % 10);
      addr = make_line(64'h1300 + trial / 8, trial / 8) * LINE_BYTES + (trial % 8) * 16;
      atomic(0, addr, op, is_64, rnd64(), rnd64(), 1, uid);
      load(0, addr / LINE_BYTES, 4'hF, 1, uid);
      atomic(0, addr, AMO_ADD, is_64, 64'd5, '0, 1, uid);
      store_word(0, addr, is_64 ? 8 : 4, rnd64(), 1, uid);
      atomic(0, addr, AMO_XOR, is_64, rnd64(), '0, 1, uid);
      load(0, addr / LINE_BYTES, 4'hF, 1, uid);
    end
    wait_all();

    // Two sources in the same cycle: either order is legal, nothing is lost
    track_default = 1'b0;
    for (int trial = 0; trial < 16; trial++) begin
      longint        addr;
      logic   [31:0] start;
      logic   [31:0] stored;
      logic   [31:0] operand;
      logic   [31:0] final_value;
      int            amo_uid;
      int            load_uid;
      addr = make_line(64'h1340 + trial, trial) * LINE_BYTES + 8 * (trial % 16);
      for (int idx = 0; idx < 4; idx++) start[8*idx+:8] = u_mem.peek(addr + idx);
      stored  = rnd(32'hFFFF_FFFF);
      operand = rnd(32'hFFFF_FFFF);
      atomic(0, addr, AMO_ADD, 1'b0, {32'd0, operand}, '0, 1, amo_uid);
      store_word(1, addr, 4, {32'd0, stored}, 1, uid);
      wait_all();
      load(0, addr / LINE_BYTES, 4'hF, 1, load_uid);
      wait_all();
      for (int idx = 0; idx < 4; idx++)
      final_value[8*idx+:8] = load_data[load_uid][8*(int'(addr%LINE_BYTES)+idx)+:8];
      if (!((amo_old[amo_uid][31:0] == start && final_value == stored) ||
            (amo_old[amo_uid][31:0] == stored && final_value == stored + operand)))
        fail($sformatf(
             "atomic and store on %h: old %h final %h (start %h store %h add %h)",
             addr,
             amo_old[amo_uid][31:0],
             final_value,
             start,
             stored,
             operand
             ));
    end
  endtask

  // ===========================================================================
  // Maintenance tests
  // ===========================================================================
  function automatic maint_cmd_t make_cmd(maint_sel_e sel, maint_act_e act);
    maint_cmd_t cmd;
    cmd     = '0;
    cmd.sel = sel;
    cmd.act = act;
    return cmd;
  endfunction

  // Reference selection; part is the partition that allocated the line
  function automatic bit maint_selects(maint_cmd_t cmd, longint line, int part);
    case (cmd.sel)
      MSEL_PART:   return int'(cmd.part) == part;
      MSEL_RANGE:  return line >= longint'(cmd.line_lo) && line <= longint'(cmd.line_hi);
      MSEL_HC:     return hc_of(line);
      MSEL_BUCKET: return cmd.buckets[bucket_of(line[LINE_ADDR_W-1:0])];
      default:     return (cmd.ways & way_mask[part]) != '0;
    endcase
  endfunction

  // Start pulse, then wait for o_maint_busy to fall
  task automatic maint_run(maint_cmd_t cmd);
    longint start;
    while (maint_busy) @(posedge clk);
    maint_cmd   <= cmd;
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    start = cycle;
    @(posedge clk);
    while (maint_busy) begin
      @(posedge clk);
      if (cycle - start > 100000) fail("maintenance command still busy after 100000 cycles");
    end
    maint_end = cycle;
  endtask

  // Memory must hold the last version of every stored byte of the line
  function automatic void check_line_memory(longint line);
    for (int offset = 0; offset < LINE_BYTES; offset++) begin
      longint addr;
      addr = line * LINE_BYTES + offset;
      if (history.exists(addr) && u_mem.peek(addr) != history[addr][history[addr].size()-1].value)
        fail($sformatf(
             "after the command, memory %h holds %h, last store wrote %h",
             addr,
             u_mem.peek(
                 addr
             ),
             history[addr][history[addr].size()-1].value
             ));
    end
  endfunction

  // Whole-line loads and one partial store per line, from the line's own source
  task automatic dirty_lines(longint lines[$], int srcs[$]);
    int uid;
    foreach (lines[idx]) load(srcs[idx], lines[idx], 4'hF, 1, uid);
    wait_all();
    foreach (lines[idx]) begin
      logic [SECTOR_BYTES-1:0] bytes;
      bytes = 32'(rnd(32'hFFFF_FFFF)) | 32'h0000_0100;
      store(srcs[idx], lines[idx], int'(rnd(NUM_SECTOR)), bytes, rnd_sector(), 1, uid);
    end
    wait_quiet();
  endtask

  // Every selection on a quiet slice: exactly the chosen dirty lines are
  // written back once, and only clean-invalidate makes their next load miss
  task automatic test_maint_sel(maint_act_e act);
    longint     lines  [$];
    int         srcs   [$];
    int         parts  [$];
    int         sets   [$];
    int         writes [$];
    int         reads  [$];
    maint_cmd_t cmds   [$];
    maint_cmd_t cmd;
    int         uid;
    int         chosen;
    hc_by_tag = 1'b1;
    way_mask  = '0;
    for (int part = 0; part < 4; part++) begin
      way_mask[part] = 16'h000F << (4 * part);
      quota[part] = 7'd12;
    end
    for (int src = 0; src < NUM_SRC; src++) src_part[src] = src % 4;
    pick_sets(6, sets);
    foreach (sets[idx]) sets[idx] = (sets[idx] & ~3) + idx % 4;
    for (int part = 0; part < 4; part++) begin
      foreach (sets[idx]) begin
        for (int tag = 0; tag < 3; tag++) begin
          lines.push_back(make_line(64'h2000 + 16 * part + tag, sets[idx]));
          srcs.push_back(part);
          parts.push_back(part);
        end
      end
    end

    cmd = make_cmd(MSEL_PART, act);
    cmd.part = 3'd1;
    cmds.push_back(cmd);
    cmd = make_cmd(MSEL_RANGE, act);
    cmd.line_lo = make_line(64'h2011, 0);
    cmd.line_hi = make_line(64'h2021, SLICE_SETS / 2);
    cmds.push_back(cmd);
    cmds.push_back(make_cmd(MSEL_HC, act));
    cmd = make_cmd(MSEL_BUCKET, act);
    cmd.buckets = {rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF)};
    cmds.push_back(cmd);
    cmd = make_cmd(MSEL_WAYS, act);
    cmd.ways = 16'h0F0F;
    cmds.push_back(cmd);
    cmd = make_cmd(MSEL_PART, act);
    cmd.part = 3'd2;
    cmds.push_back(cmd);

    foreach (cmds[round]) begin
      dirty_lines(lines, srcs);
      writes.delete();
      reads.delete();
      foreach (lines[idx]) begin
        writes.push_back(writes_of(lines[idx]));
        reads.push_back(reads_of(lines[idx]));
      end
      maint_run(cmds[round]);
      wait_quiet();
      chosen = 0;
      foreach (lines[idx]) begin
        bit sel;
        sel = maint_selects(cmds[round], lines[idx], parts[idx]);
        chosen += int'(sel);
        if (writes_of(lines[idx]) != writes[idx] + int'(sel))
          fail($sformatf(
               "command %0d selection %0d: line %h (partition %0d, selected %0d) written back %0d times",
               round,
               cmds[round].sel,
               lines[idx],
               parts[idx],
               sel,
               writes_of(
                   lines[idx]
               ) - writes[idx]
               ));
        if (sel) check_line_memory(lines[idx]);
      end
      foreach (lines[idx]) load(srcs[idx], lines[idx], 4'hF, 1, uid);
      wait_all();
      foreach (lines[idx]) begin
        bit missed;
        missed = maint_selects(cmds[round], lines[idx], parts[idx]) && act == MACT_CLEAN_INV;
        if (reads_of(lines[idx]) != reads[idx] + int'(missed))
          fail($sformatf(
               "command %0d selection %0d: line %h read %0d times after the command, expected %0d",
               round,
               cmds[round].sel,
               lines[idx],
               reads_of(
                   lines[idx]
               ) - reads[idx],
               missed
               ));
      end
      $display("command %0d selection %0d: %0d of %0d lines chosen", round, cmds[round].sel,
               chosen, lines.size());
      if (chosen == 0 || chosen == lines.size())
        fail($sformatf("command %0d chose %0d of %0d lines", round, chosen, lines.size()));
    end
    flush_by_eviction();
    check_memory();
  endtask

  function automatic maint_cmd_t random_cmd();
    maint_cmd_t cmd;
    cmd = make_cmd(maint_sel_e'(rnd(5)), maint_act_e'(rnd(2)));
    cmd.part = 3'(rnd(2));
    cmd.line_lo = LINE_ADDR_W'(make_line(64'h1000 + rnd(20), int'(rnd(SLICE_SETS))));
    cmd.line_hi = cmd.line_lo + LINE_ADDR_W'(rnd(40 * SLICE_SETS));
    cmd.buckets = {rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF)};
    cmd.ways = 16'(rnd(32'hFFFF));
    return cmd;
  endfunction

  // Commands of every kind while random traffic runs; a last clean of every
  // way must leave memory holding every stored byte without a flush
  task automatic test_maint_rand(int ops);
    int sets[$];
    int commands;
    hc_by_tag = 1'b1;
    pick_sets(8, sets);
    commands = 0;
    fork
      begin
        random_traffic(ops, 4, 64'h1000, 40, sets, 45, 45, 5);
        stop_traffic = 1'b1;
      end
      begin
        while (!stop_traffic) begin
          repeat (int'(rnd(300))) @(posedge clk);
          if (!stop_traffic) begin
            longint start;
            maint_cmd_t cmd;
            start = cycle;
            cmd   = random_cmd();
            maint_run(cmd);
            $display("command selection %0d action %0d took %0d cycles", cmd.sel, cmd.act,
                     maint_end - start);
            commands++;
          end
        end
      end
    join
    stop_traffic = 1'b0;
    wait_all();
    $display("%0d maintenance commands under traffic", commands);
    if (commands < 5) fail($sformatf("only %0d commands ran", commands));
    maint_run(make_cmd(MSEL_WAYS, MACT_CLEAN));
    begin
      maint_cmd_t cmd;
      cmd = make_cmd(MSEL_WAYS, MACT_CLEAN);
      cmd.ways = '1;
      maint_run(cmd);
    end
    wait_quiet();
    check_memory();
    flush_by_eviction();
    check_memory();
  endtask

  // A way leaves its partition while its MSHR waits for memory: the walk holds
  // at that set until the fill and its targets are done, then writes the line back
  task automatic test_maint_pend();
    int         uid_load;
    int         uid;
    longint     line;
    longint     start;
    maint_cmd_t cmd;
    u_mem.read_lat_min = 400;
    u_mem.read_lat_max = 400;
    gap_pct = 0;
    for (int trial = 0; trial < 3; trial++) begin
      line = make_line(64'h2100 + trial, 5 + 17 * trial);
      load(0, line, 4'hF, 1, uid_load);
      store(0, line, trial, 32'h00FF_FF00, rnd_sector(), 1, uid);
      repeat (60) @(posedge clk);
      frozen_ways = way_mask[0];
      cmd = make_cmd(MSEL_WAYS, MACT_CLEAN_INV);
      cmd.ways = way_mask[0];
      start = cycle;
      maint_run(cmd);
      if (!done_at.exists(uid_load) || done_at[uid_load] > maint_end)
        fail("the command ended before the fill of a pending way in its selection");
      if (maint_end - start < 300) fail("the command did not wait for the pending way");
      wait_quiet();
      if (writes_of(line) != 1)
        fail($sformatf(
             "line %h with a store on its target list written back %0d times", line, writes_of(line)
             ));
      check_line_memory(line);
      frozen_ways = '0;
      load(0, line, 4'hF, 1, uid);
      wait_all();
      if (reads_of(line) != 2) fail($sformatf("line %h not invalidated by the command", line));
    end
    flush_by_eviction();
    check_memory();
  endtask

  // o_maint_busy falls only after the B of the last write-back it issued
  task automatic test_maint_slow_b();
    longint     lines [$];
    int         srcs  [$];
    longint     start;
    maint_cmd_t cmd;
    u_mem.b_lat_min = 800;
    u_mem.b_lat_max = 900;
    for (int idx = 0; idx < 24; idx++) begin
      lines.push_back(make_line(64'h2300 + idx, idx * 2));
      srcs.push_back(0);
    end
    dirty_lines(lines, srcs);
    aw_during_maint = 0;
    cmd = make_cmd(MSEL_PART, MACT_CLEAN);
    cmd.part = 3'd0;
    start = cycle;
    maint_run(cmd);
    $display("command took %0d cycles, %0d write-backs, last B %0d cycles before busy fell",
             maint_end - start, aw_during_maint, maint_end - last_b_cycle);
    if (aw_during_maint != 24)
      fail($sformatf("%0d write-backs for 24 dirty lines", aw_during_maint));
    if (last_b_cycle >= maint_end) fail("o_maint_busy fell before the last B response");
    if (maint_end - last_b_cycle > 8)
      fail($sformatf("o_maint_busy fell %0d cycles after the last B", maint_end - last_b_cycle));
    if (u_mem.b_q.size() != 0 || u_mem.aw_q.size() != 0)
      fail("write-backs still open when o_maint_busy fell");
    foreach (lines[idx]) check_line_memory(lines[idx]);
    check_memory();
  endtask

  // A store and loads meet the walk on one line at every offset around the
  // walk's visit to its set
  task automatic test_maint_race();
    int         uid;
    int         ahead;
    int         behind;
    maint_cmd_t cmd;
    gap_pct = 0;
    rsp_stall_pct = 0;
    ahead = 0;
    behind = 0;
    for (int offset = 0; offset < 48; offset++) begin
      longint                    line;
      logic   [SECTOR_BYTES-1:0] bytes;
      int                        writes;
      bit                        stored_before;
      line = make_line(64'h2400 + offset, 24);
      load(0, line, 4'hF, 1, uid);
      store(0, line, 0, 32'h0000_00FF, rnd_sector(), 1, uid);
      wait_quiet();
      writes = writes_of(line);
      cmd = make_cmd(MSEL_RANGE, (offset % 2 == 0) ? MACT_CLEAN_INV : MACT_CLEAN);
      cmd.line_lo = LINE_ADDR_W'(line);
      cmd.line_hi = LINE_ADDR_W'(line);
      fork
        maint_run(cmd);
        begin
          repeat (offset) @(posedge clk);
          bytes = 32'h00FF_0000;
          load(0, line, 4'b0001, 1, uid);
          store(0, line, 0, bytes, rnd_sector(), 1, uid);
          load(0, line, 4'b0001, 1, uid);
          load(1, line, 4'b0001, 1, uid);
        end
      join
      wait_quiet();
      if (writes_of(line) != writes + 1)
        fail($sformatf(
             "line %h written back %0d times by one command", line, writes_of(line) - writes));
      stored_before = 1'b1;
      for (int idx = 16; idx < 24; idx++) begin
        longint addr;
        addr = line * LINE_BYTES + idx;
        if (u_mem.peek(addr) != history[addr][history[addr].size()-1].value) stored_before = 1'b0;
      end
      if (stored_before) ahead++;
      else behind++;
    end
    $display("store ahead of the walk %0d times, behind it %0d times", ahead, behind);
    if (ahead == 0 || behind == 0) fail("the sweep did not cross the walk");
    flush_by_eviction();
    check_memory();
  endtask

  // Migration steps seen by one slice: hold, drain tokens, clean-invalidate of
  // the bucket, then o_bucket_busy must fall with memory holding every byte
  task automatic test_bucket_drain();
    int         sets    [$];
    int         bucket;
    int         uid;
    int         drained;
    int         tokens  [$];
    longint     start;
    maint_cmd_t cmd;
    pick_sets(6, sets);
    for (int round = 0; round < 4; round++) begin
      longint lines[$];
      stop_traffic = 1'b0;
      held_bucket  = -1;
      fork
        random_traffic(100000, 4, 64'h3000, 24, sets, 45, 50, 5);
      join_none
      repeat (1500) @(posedge clk);
      bucket = int'(bucket_of(LINE_ADDR_W'(make_line(64'h3000 + rnd(24), sets[rnd(6)]))));
      held_bucket = bucket;
      // Flits already queued at a source still go out ahead of its token
      tokens.delete();
      for (int src = 0; src < 4; src++) begin
        token(src, TOKEN_DRAIN, uid);
        tokens.push_back(uid);
      end
      start = cycle;
      foreach (tokens[idx]) begin
        while (!done_at.exists(tokens[idx])) @(posedge clk);
      end
      while (drain_count != drain_issued) begin
        @(posedge clk);
        if (cycle - start > 20000) fail("drain tokens not seen");
      end
      if (!queues_empty_of(bucket)) fail("testbench error: held flit still queued");
      cmd = make_cmd(MSEL_BUCKET, MACT_CLEAN_INV);
      cmd.buckets = 64'd1 << bucket;
      maint_run(cmd);
      start = cycle;
      while (bucket_busy[bucket]) begin
        @(posedge clk);
        if (cycle - start > 20000) fail($sformatf("bucket %0d still busy", bucket));
      end
      drained = 0;
      foreach (pending[key]) begin
        if (int'(bucket_of(
                LINE_ADDR_W'(pending[key].line)
            )) == bucket && pending[key].kind != XREQ_TOKEN)
          fail($sformatf("bucket %0d idle with a request of line %h open", bucket, pending[key].line
               ));
      end
      foreach (history[addr]) begin
        if (int'(bucket_of(LINE_ADDR_W'(addr / LINE_BYTES))) == bucket) begin
          if (u_mem.peek(addr) != history[addr][history[addr].size()-1].value)
            fail($sformatf(
                 "bucket %0d drained but memory %h holds %h, last store %h",
                 bucket,
                 addr,
                 u_mem.peek(
                     addr
                 ),
                 history[addr][history[addr].size()-1].value
                 ));
          drained++;
        end
      end
      $display("round %0d: bucket %0d drained with %0d stored bytes in memory", round, bucket,
               drained);
      stop_traffic = 1'b1;
      @(posedge clk);
      wait_all();
    end
    stop_traffic = 1'b0;
    held_bucket  = -1;
    flush_by_eviction();
    check_memory();
  endtask

  // Reset in the middle of a command, then a start pulse in the first cycle
  // after reset, during the init walk
  task automatic test_maint_reset();
    longint     lines      [$];
    int         srcs       [$];
    maint_cmd_t cmd;
    longint     init_cycle;
    u_mem.b_lat_min = 300;
    u_mem.b_lat_max = 400;
    for (int round = 0; round < 3; round++) begin
      lines.delete();
      srcs.delete();
      for (int idx = 0; idx < 12; idx++) begin
        lines.push_back(make_line(64'h2900 + 16 * round + idx, 5 * idx));
        srcs.push_back(idx % 2);
      end
      dirty_lines(lines, srcs);
      cmd = make_cmd(MSEL_WAYS, MACT_CLEAN_INV);
      cmd.ways = '1;
      fork
        maint_run(cmd);
      join_none
      repeat (3 + rnd(120)) @(posedge clk);
      if (!maint_busy) fail("testbench error: command ended before the reset");
      // The first cycle of a synchronous reset still shows the old state
      rst_n <= 1'b0;
      @(posedge clk);
      repeat (2 + rnd(
          8
      )) begin
        @(posedge clk);
        if (maint_busy) fail("o_maint_busy high during reset");
      end
      clear_model();
      rst_n <= 1'b1;
      fork
        maint_run(cmd);
      join_none
      @(posedge clk);
      while (!init_done) @(posedge clk);
      init_cycle = cycle;
      while (maint_busy) @(posedge clk);
      if (cycle - init_cycle < SLICE_SETS)
        fail($sformatf(
             "a command started in the init walk ended %0d cycles after it", cycle - init_cycle));
      last_progress = cycle;
      foreach (lines[idx])
      store(srcs[idx], lines[idx], 1, 32'hF0F0_0000, rnd_sector(), 1, uid_dummy);
      wait_quiet();
      maint_run(cmd);
      wait_quiet();
      foreach (lines[idx]) check_line_memory(lines[idx]);
    end
  endtask

  // A store that has passed T4 but whose bank command cannot leave its bank
  // queue, because the crossbar takes no responses, keeps its bucket busy
  task automatic test_bucket_bank_queue();
    longint line_other;
    longint line_held;
    int     bucket;
    int     uid;
    int     store_uid;
    gap_pct = 0;
    line_other = make_line(64'h2800, 9);
    line_held = make_line(64'h2801, 10);
    if (bucket_of(LINE_ADDR_W'(line_other)) == bucket_of(LINE_ADDR_W'(line_held)))
      line_held = make_line(64'h2803, 10);
    bucket = int'(bucket_of(LINE_ADDR_W'(line_held)));
    for (int trial = 0; trial < 3; trial++) begin
      load(0, line_other, 4'hF, 1, uid);
      load(1, line_held, 4'hF, 1, uid);
      wait_quiet();
      rsp_stall_pct = 100;
      repeat (2) @(posedge clk);
      // Twelve flits fill the bank's result buffer and the response merge; the
      // rest wait in the bank queue ahead of the store
      for (int idx = 0; idx < 20; idx++) load(idx % 16, line_other, 4'b0001, 0, uid);
      while (!queues_empty()) @(posedge clk);
      repeat (20) @(posedge clk);
      store(12, line_held, 0, 32'h0000_FF00 << trial, rnd_sector(), 0, store_uid);
      repeat (100) @(posedge clk);
      if (done_at.exists(store_uid)) fail("testbench error: store answered during the stall");
      // Every queue entry has been popped, so the store has passed T4
      if (credit[0] != PARTQ_DEPTH || credit[1] != PARTQ_DEPTH || !queues_empty())
        fail("testbench error: the store did not reach T4 during the stall");
      if (!store_queued(line_held))
        fail("testbench error: the store is not in its bank queue during the stall");
      for (int idx = 0; idx < 300; idx++) begin
        @(posedge clk);
        if (!bucket_busy[bucket])
          fail($sformatf("bucket %0d idle while its store waits in a bank queue", bucket));
      end
      rsp_stall_pct = 0;
      wait_quiet();
    end
    flush_by_eviction();
    check_memory();
  endtask

  // The bank 0 queue holds a command for the line
  function automatic bit store_queued(longint line);
    int count;
    int head;
    count = int'(u_slice.u_back.u_data.g_bank[0].u_bank.q_count_r);
    head  = int'(u_slice.u_back.u_data.g_bank[0].u_bank.q_rd_r);
    for (int idx = 0; idx < count; idx++) begin
      if (longint'(u_slice.u_back.u_data.g_bank[0].u_bank.q_entry_r[(head+idx)%16].line) == line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit queues_empty_of(int bucket);
    for (int src = 0; src < NUM_SRC; src++) begin
      foreach (send_q[src][idx]) begin
        if (send_q[src][idx].flit.hdr.kind != XREQ_TOKEN &&
            int'(send_q[src][idx].flit.hdr.bucket) == bucket)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // ECC injection
  // ===========================================================================
  task automatic test_ecc(bit double_error);
    int     uid;
    longint line;
    int     expected;
    line = make_line(64'h1400, 7);
    store(0, line, 0, '1, rnd_sector(), 1, uid);
    wait_all();
    repeat (50) @(posedge clk);

    // Rewrite the row just stored with one or two flipped bits in one granule
    pbl_l2_ecc_tb_pkg::flip_bit.delete();
    pbl_l2_ecc_tb_pkg::flip_bit.push_back(5);
    if (double_error) pbl_l2_ecc_tb_pkg::flip_bit.push_back(9);
    pbl_l2_ecc_tb_pkg::armed = 1'b1;
    repeat (20) @(posedge clk);
    if (pbl_l2_ecc_tb_pkg::injected != 1) fail("no data-bank row write was captured for injection");

    if (double_error) begin
      ecc_line = line;
      ecc_sectors = 4'b0001;
    end
    corrected_count   = 0;
    uncorrected_count = 0;
    for (int idx = 0; idx < 2; idx++) begin
      load(idx, line, 4'hF, 1, uid);
      wait_all();
    end
    repeat (20) @(posedge clk);
    expected = 2;
    if (!double_error && (corrected_count != expected || uncorrected_count != 0))
      fail($sformatf(
           "single-bit error: %0d corrected and %0d uncorrectable events, expected %0d and 0",
           corrected_count,
           uncorrected_count,
           expected
           ));
    if (double_error && (uncorrected_count != expected || corrected_count != 0))
      fail($sformatf(
           "double-bit error: %0d corrected and %0d uncorrectable events, expected 0 and %0d",
           corrected_count,
           uncorrected_count,
           expected
           ));
  endtask

  // ===========================================================================
  // Miss stream bandwidth
  // ===========================================================================
  // Cycles of the R beats taken from memory, and MSHRs busy per cycle
  longint r_beat_cycle[$];
  longint busy_sum;

  always @(posedge clk) begin
    if (rst_n && mem_rvalid && mem_rready) r_beat_cycle.push_back(cycle);
    if (rst_n) busy_sum += longint'($countones(u_slice.u_mshr.u_table.busy));
  end

  // Whole-line loads of distinct missing lines from 16 sources at a fixed
  // memory latency, so that every MSHR holds one target. The window runs from
  // the 256th to the 1280th of 1536 answered lines. Where the 96 MSHRs cover
  // the latency at one line per 4 cycles, the port must deliver at least
  // 0.95 R beats per cycle. At a longer latency the MSHRs bound the rate, and
  // by Little's law at least 90% of them must be waiting for memory on
  // average, which the replay stream decides once the reads are issued.
  task automatic test_stream_bw();
    localparam int LINES = 1536;
    localparam int FIRST = 256;
    localparam int LAST = 1280;
    localparam int LAT[3] = '{150, 300, 400};
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.valid_pct = 100;
    u_mem.ready_pct = 100;
    for (int src = 0; src < 16; src++) src_part[src] = 0;
    quota[0] = 7'd96;
    way_mask[0] = '1;
    for (int trial = 0; trial < 3; trial++) begin
      int     uids       [$];
      longint done       [$];
      longint beats;
      longint span;
      longint busy_start;
      real    beat_rate;
      real    line_rate;
      u_mem.read_lat_min = LAT[trial];
      u_mem.read_lat_max = LAT[trial];
      for (int idx = 0; idx < LINES; idx++) begin
        int uid;
        load(idx % 16, make_line(64'h3000 + 64'(trial * LINES + idx) / SLICE_SETS, idx), 4'b1111, 0,
             uid);
        uids.push_back(uid);
      end
      r_beat_cycle.delete();
      busy_start = busy_sum;
      wait_all();
      foreach (uids[idx]) done.push_back(done_at[uids[idx]]);
      done.sort();
      span  = done[LAST] - done[FIRST];
      beats = 0;
      foreach (r_beat_cycle[idx]) begin
        if (r_beat_cycle[idx] > done[FIRST] && r_beat_cycle[idx] <= done[LAST]) beats++;
      end
      beat_rate = real'(beats) / real'(span);
      line_rate = real'(LAST - FIRST) / real'(span);
      $display(
          "latency %0d: %0.3f R beats per cycle, %0.4f lines answered per cycle, %0.1f MSHRs busy",
          LAT[trial], beat_rate, line_rate,
          real'(busy_sum - busy_start) / real'(done[LINES-1] - done[0] + 1));
      if (real'(L2_MSHRS) >= real'(LAT[trial]) / 4.0) begin
        if (beat_rate < 0.95)
          fail($sformatf(
               "memory port at %0.3f beats per cycle at latency %0d", beat_rate, LAT[trial]));
      end else if (line_rate * real'(LAT[trial]) < 0.9 * real'(L2_MSHRS)) begin
        fail($sformatf(
             "%0.1f of %0d MSHRs waiting for memory at latency %0d",
             line_rate * real'(LAT[trial]),
             L2_MSHRS,
             LAT[trial]
             ));
      end
    end
  endtask

  // ===========================================================================
  // Target replay
  // ===========================================================================
  // Cycle of the last fill completion inside the slice, and of the last R beat
  longint last_fill_cycle;
  longint last_r_cycle;

  always @(posedge clk) begin
    if (rst_n && u_slice.fill_valid) last_fill_cycle = cycle;
    if (rst_n && mem_rvalid && mem_rready && mem_r.last) last_r_cycle = cycle;
  end

  // DR-20: 16 sources load one sector of one missing line; the last answer
  // must leave within 40 cycles of the fill
  task automatic test_replay_burst();
    int     uids  [$];
    longint worst;
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.read_lat_min = 300;
    u_mem.read_lat_max = 300;
    u_mem.valid_pct = 100;
    for (int src = 0; src < 16; src++) src_part[src] = 0;
    quota[0] = 7'd96;
    way_mask[0] = '1;
    worst = 0;
    for (int trial = 0; trial < 6; trial++) begin
      longint line;
      longint last_rsp;
      line = make_line(64'h2600 + trial, 7 * trial);
      uids.delete();
      for (int src = 0; src < 16; src++) begin
        int uid;
        load(src, line, 4'b0001 << (trial % 4), 0, uid);
        uids.push_back(uid);
      end
      wait_all();
      last_rsp = 0;
      foreach (uids[idx]) if (done_at[uids[idx]] > last_rsp) last_rsp = done_at[uids[idx]];
      if (reads_of(line) != 1)
        fail($sformatf("16 loads of one line made %0d reads", reads_of(line)));
      $display("trial %0d: last answer %0d cycles after the fill completion, %0d after the R beat",
               trial, last_rsp - last_fill_cycle, last_rsp - last_r_cycle);
      if (last_rsp - last_fill_cycle > worst) worst = last_rsp - last_fill_cycle;
    end
    $display("worst case: %0d cycles from the fill to the last answer", worst);
    if (worst > 40) fail($sformatf("last of 16 answers left %0d cycles after the fill", worst));
  endtask

  // DR-17: fifteen loads and a store wait on one fill; the storing source's
  // load and a second store arrive while the targets replay
  task automatic test_replay_dr17();
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.read_lat_min = 200;
    u_mem.read_lat_max = 200;
    for (int trial = 0; trial < 10; trial++) begin
      longint line;
      int     sector;
      int     uid;
      int     store_uid;
      int     first_uid;
      line   = make_line(64'h2700 + trial, 3 * trial + 1);
      sector = trial % 4;
      for (int src = 0; src < 15; src++) begin
        load(src, line, 4'b0001 << sector, 0, uid);
        if (src == 0) first_uid = uid;
      end
      store(15, line, sector, 32'hFFFF_FFFF, rnd_sector(), 0, store_uid);
      // The first answer comes early in the replays, which last about 30 cycles
      while (!done_at.exists(first_uid)) @(posedge clk);
      repeat (2 * trial) @(posedge clk);
      load(15, line, 4'b0001 << sector, 0, uid);
      store(15, line, sector, 32'h0000_FF0F, rnd_sector(), 0, uid);
      load(15, line, 4'b0001 << sector, 0, uid);
      load(3, line, 4'b0001 << sector, 0, uid);
      wait_all();
    end
    flush_by_eviction();
    check_memory();
  endtask

  // Targets of every kind wait on one fill in random order, so replays follow
  // each other directly behind loads and two cycles apart behind the others;
  // more requests arrive while the list replays. Source n writes only bytes
  // 8n to 8n+7 of the line.
  function automatic logic [SECTOR_BYTES-1:0] owned_bytes(int src);
    logic [7:0] chunk_mask;
    chunk_mask = (rnd(3) == 0) ? 8'hFF : 8'(rnd(255) + 1);
    return SECTOR_BYTES'(chunk_mask) << (8 * (src % 4));
  endfunction

  task automatic test_replay_mix();
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.read_lat_min = 150;
    u_mem.read_lat_max = 150;
    for (int trial = 0; trial < 24; trial++) begin
      longint line;
      int     uid;
      int     first_uid;
      line = make_line(64'h2800 + trial, 5 * trial + 2);
      for (int src = 0; src < 16; src++) begin
        int pick;
        pick = rnd(100);
        if (src == 0 || pick < 55) begin
          load(src, line, 4'(1 + rnd(15)), 0, uid);
        end else if (pick < 85) begin
          store(src, line, src / 4, owned_bytes(src), rnd_sector(), 0, uid);
        end else begin
          atomic(src, line * LINE_BYTES + 8 * src + 4 * rnd(2), AMO_ADD, 1'b0, 64'(1 + rnd(1000)),
                 '0, 0, uid);
        end
        if (src == 0) first_uid = uid;
      end
      while (!done_at.exists(first_uid)) @(posedge clk);
      repeat (trial % 7) @(posedge clk);
      for (int extra = 0; extra < 3; extra++) begin
        int src;
        src = rnd(16);
        if (rnd(2) == 0) load(src, line, 4'(1 + rnd(15)), 0, uid);
        else store(src, line, src / 4, owned_bytes(src), rnd_sector(), 0, uid);
      end
      wait_all();
    end
    flush_by_eviction();
    check_memory();
  endtask

  // Way of the set that holds the line, read from the tag RAM itself
  function automatic int find_way(longint line);
    logic [pbl_l2_ecc_tb_pkg::TAG_ROW_W-1:0] row;
    row = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[set_of(line)];
    for (int way = 0; way < L2_WAYS; way++) begin
      logic [37:0] entry;
      entry = row[way*pbl_l2_ecc_tb_pkg::TAG_CODE_W+:38];
      if (entry[9] && longint'(entry[37:11]) == (line >> SET_W)) return way;
    end
    return -1;
  endfunction

  // Tag entry errors: one flipped bit is corrected in place and the request
  // goes on; two invalidate the way, so a clean line is read again from memory
  task automatic test_tag_ecc(bit double_error);
    int positions[$];
    int uid;
    // Entry bits: dirty 3:0, valid 7:4, pend 8, lv 9, hc 10, tag 37:11, check 44:38
    positions = '{20, 9, 5, 1, 41, 36};
    foreach (positions[trial]) begin
      longint line;
      int     way;
      int     reads;
      line = make_line(64'h2500 + trial, 10 + 3 * trial);
      load(0, line, 4'hF, 1, uid);
      wait_all();
      if (!double_error) store(0, line, trial % 4, 32'h0FF0_0FF0, rnd_sector(), 1, uid);
      wait_quiet();
      way = find_way(line);
      if (way < 0) fail($sformatf("line %h not found in the tag RAM", line));
      pbl_l2_ecc_tb_pkg::tag_set = set_of(line);
      pbl_l2_ecc_tb_pkg::tag_flip_bit.delete();
      pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(
          way * pbl_l2_ecc_tb_pkg::TAG_CODE_W + positions[trial]);
      if (double_error)
        pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(
            way * pbl_l2_ecc_tb_pkg::TAG_CODE_W + (positions[trial] + 13) % 45);
      pbl_l2_ecc_tb_pkg::tag_injected = 0;
      pbl_l2_ecc_tb_pkg::tag_armed = 1'b1;
      repeat (4) @(posedge clk);
      if (pbl_l2_ecc_tb_pkg::tag_injected != 1) fail("tag row not rewritten for injection");
      tag_corr_count = 0;
      tag_uncorr_count = 0;
      reads = reads_of(line);
      load(1, line, 4'hF, 1, uid);
      wait_all();
      repeat (10) @(posedge clk);
      if (!double_error) begin
        if (tag_corr_count != 1 || tag_uncorr_count != 0)
          fail($sformatf(
               "bit %0d of way %0d: %0d corrected and %0d uncorrectable tag events, expected 1 and 0",
               positions[trial],
               way,
               tag_corr_count,
               tag_uncorr_count
               ));
        if (tag_ecc_addr != line * LINE_BYTES)
          fail($sformatf("tag error logged at %h, expected %h", tag_ecc_addr, line * LINE_BYTES));
        if (reads_of(line) != reads) fail("a corrected tag entry lost its line");
        // Corrected in place: the next access finds no error
        load(2, line, 4'hF, 1, uid);
        wait_all();
        repeat (10) @(posedge clk);
        if (tag_corr_count != 1) fail("the corrected tag entry was not written back");
      end else begin
        if (tag_uncorr_count != 1 || tag_corr_count != 0)
          fail($sformatf(
               "bits %0d of way %0d: %0d corrected and %0d uncorrectable tag events, expected 0 and 1",
               positions[trial],
               way,
               tag_corr_count,
               tag_uncorr_count
               ));
        if (reads_of(line) != reads + 1)
          fail($sformatf(
               "line %h with a lost tag entry read %0d times, expected once",
               line,
               reads_of(
                   line
               ) - reads
               ));
      end
    end
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Lost tag entry of a way with a fill outstanding
  // ===========================================================================
  // Flips two tag bits of the entry of a line whose fill is outstanding, so
  // that the next operation on the set finds an uncorrectable error
  task automatic wipe_pending(longint line, output int way);
    logic [pbl_l2_ecc_tb_pkg::TAG_ROW_W-1:0] row;
    way = find_way(line);
    if (way < 0) fail($sformatf("line %h not found in the tag RAM", line));
    row = u_slice.u_tag.u_front.u_tag_ram.g_model.mem_r[set_of(line)];
    if (!row[way*pbl_l2_ecc_tb_pkg::TAG_CODE_W+8])
      fail($sformatf("entry of line %h has no fill pending", line));
    pbl_l2_ecc_tb_pkg::tag_set = set_of(line);
    pbl_l2_ecc_tb_pkg::tag_flip_bit.delete();
    pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(way * pbl_l2_ecc_tb_pkg::TAG_CODE_W + 15);
    pbl_l2_ecc_tb_pkg::tag_flip_bit.push_back(way * pbl_l2_ecc_tb_pkg::TAG_CODE_W + 30);
    pbl_l2_ecc_tb_pkg::tag_injected = 0;
    pbl_l2_ecc_tb_pkg::tag_armed = 1'b1;
    repeat (4) @(posedge clk);
    if (pbl_l2_ecc_tb_pkg::tag_injected != 1) fail("tag row not rewritten for injection");
  endtask

  // Partial store to line B after line A's entry is lost; B must not take
  // A's pending way
  task automatic dr22_store_beside(int trial, longint line_b, int uid_a, int way_a);
    int uid_b;
    int way_b;
    store(0, line_b, (trial + 1) % 4, 32'h00FF_FF00, rnd_sector(), 1, uid_b);
    wait_done(uid_b);
    if (tag_uncorr_count != 1)
      fail($sformatf("%0d uncorrectable tag events, expected 1", tag_uncorr_count));
    if (done_at.exists(uid_a)) fail("the fill of line A returned before the test ran");
    way_b = find_way(line_b);
    if (way_b == way_a)
      fail($sformatf("store to line %h placed in way %0d, whose fill is pending", line_b, way_b));
  endtask

  // Line B written back once, line A rebuilt in its own way, then every byte
  // of the three lines
  task automatic dr22_check_rebuilt(longint line_a, longint line_b, longint line_c, int way_a);
    int uid;
    if (writes_of(line_b) != 1)
      fail($sformatf("line %h written back %0d times, expected once", line_b, writes_of(line_b)));
    if (find_way(line_a) != way_a)
      fail($sformatf(
           "line %h rebuilt in way %0d, not in its own way %0d", line_a, find_way(line_a), way_a));
    load(0, line_a, 4'hF, 1, uid);
    load(0, line_b, 4'hF, 1, uid);
    load(2, line_c, 4'hF, 1, uid);
    wait_all();
  endtask

  // A load and a store wait on line A when its entry is lost. A partial store
  // to line B and a load miss of line C of the same set follow before the
  // fill. Partition 0 has two ways, the lost one and one other, so B must go
  // to the other way and C must evict B there, and the fill rebuilds A.
  task automatic test_dr22_victim();
    int uid;
    int uid_a;
    int uid_c;
    int way_a;
    u_mem.read_lat_min = 500;
    u_mem.read_lat_max = 500;
    gap_pct = 0;
    way_mask[0] = 16'h0003;
    for (int trial = 0; trial < 4; trial++) begin
      longint line_a;
      longint line_b;
      longint line_c;
      line_a = make_line(64'h2700 + trial, 30 + 5 * trial);
      line_b = make_line(64'h2710 + trial, 30 + 5 * trial);
      line_c = make_line(64'h2720 + trial, 30 + 5 * trial);
      load(0, line_a, 4'b0011 << (trial % 3), 1, uid_a);
      store(0, line_a, trial % 4, 32'h0FF0_F00F, rnd_sector(), 1, uid);
      repeat (60) @(posedge clk);
      wipe_pending(line_a, way_a);
      tag_uncorr_count = 0;

      dr22_store_beside(trial, line_b, uid_a, way_a);

      load(2, line_c, 4'hF, 1, uid_c);
      wait_all();
      dr22_check_rebuilt(line_a, line_b, line_c, way_a);
    end
    flush_by_eviction();
    check_memory();
  endtask

  // The same lost entry meets a clean-invalidate of the partition's ways. The
  // walk must wait at the set until the fill has rebuilt line A and its store
  // has acted, and then write the store's bytes back to A's address.
  task automatic test_dr22_maint();
    int         uid;
    int         uid_a;
    int         uid_b;
    int         way_a;
    longint     start;
    maint_cmd_t cmd;
    u_mem.read_lat_min = 900;
    u_mem.read_lat_max = 900;
    gap_pct = 0;
    way_mask[0] = 16'h0003;
    for (int trial = 0; trial < 3; trial++) begin
      longint line_a;
      longint line_b;
      line_a = make_line(64'h2800 + trial, 7 + 11 * trial);
      line_b = make_line(64'h2810 + trial, 7 + 11 * trial);
      load(0, line_a, 4'hF, 1, uid_a);
      store(0, line_a, trial, 32'h00FF_FF00, rnd_sector(), 1, uid);
      repeat (60) @(posedge clk);
      wipe_pending(line_a, way_a);
      store(0, line_b, 3 - trial, 32'hF00F_0FF0, rnd_sector(), 1, uid_b);
      wait_done(uid_b);

      frozen_ways = way_mask[0];
      cmd = make_cmd(MSEL_WAYS, MACT_CLEAN_INV);
      cmd.ways = way_mask[0];
      start = cycle;
      maint_run(cmd);
      if (!done_at.exists(uid_a) || done_at[uid_a] > maint_end)
        fail("the command ended before the fill of the way whose entry was lost");
      wait_quiet();
      if (writes_of(line_a) != 1)
        fail($sformatf(
             "line %h with a store on its target list written back %0d times",
             line_a,
             writes_of(
                 line_a
             )
             ));
      if (writes_of(line_b) != 1)
        fail($sformatf("line %h written back %0d times", line_b, writes_of(line_b)));
      check_line_memory(line_a);
      check_line_memory(line_b);
      frozen_ways = '0;
      load(0, line_a, 4'hF, 1, uid);
      wait_all();
      if (reads_of(line_a) != 2) fail($sformatf("line %h not invalidated by the command", line_a));
    end
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Widened fetch
  // ===========================================================================
  // Replay bounds of the MSHR section of the slice specification. L is the
  // memory latency from AR handshake to first R beat.
  localparam int FILL_BOUND = 32;  // answer after the last R beat of its MSHR
  localparam int JOIN_BOUND = 64;  // answer after L from the first load's arrival
  localparam int ISSUE_BOUND = 16;  // widening reads after the first read

  // AR and R handshakes of each line, through the ID of its reads
  longint id_line      [int];
  longint ar_first_line[longint];
  longint ar_last_line [longint];
  longint r_first_line [longint];
  longint r_done_line  [longint];

  always @(posedge clk) begin
    if (rst_n && mem_arvalid && mem_arready) begin
      longint line;
      line = longint'(mem_ar.addr >> LINE_OFF_W);
      id_line[int'(mem_ar.id)] = line;
      if (!ar_first_line.exists(line)) ar_first_line[line] = cycle;
      ar_last_line[line] = cycle;
    end
    if (rst_n && mem_rvalid && mem_rready && id_line.exists(int'(mem_r.id))) begin
      longint line;
      line = id_line[int'(mem_r.id)];
      if (!r_first_line.exists(line)) r_first_line[line] = cycle;
      if (mem_r.last) r_done_line[line] = cycle;
    end
  end

  // Memory latency L of the first read of a line
  function automatic longint latency_of(longint line);
    if (!ar_first_line.exists(line) || !r_first_line.exists(line))
      fail($sformatf("line %h has no read with data", line));
    return r_first_line[line] - ar_first_line[line];
  endfunction

  function automatic int sector_reads_of(longint line, int sector);
    longint key;
    key = line * NUM_SECTOR + longint'(sector);
    return u_mem.sector_reads.exists(key) ? u_mem.sector_reads[key] : 0;
  endfunction

  // Every sector of the line read exactly as often as expected
  function automatic void expect_sector_reads(longint line, int want[NUM_SECTOR], string what);
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      if (sector_reads_of(line, sector) != want[sector])
        fail($sformatf(
             "%s: sector %0d of line %h read %0d times, expected %0d",
             what,
             sector,
             line,
             sector_reads_of(
                 line, sector
             ),
             want[sector]
             ));
    end
  endfunction

  // Answer of one request no later than a deadline; returns its cycle
  function automatic longint expect_by(int uid, longint deadline, string what);
    if (!done_at.exists(uid)) fail($sformatf("%s: not answered", what));
    if (done_at[uid] > deadline)
      fail($sformatf(
           "%s: answered at cycle %0d, %0d cycles after its bound",
           what,
           done_at[uid],
           done_at[uid] - deadline
           ));
    return done_at[uid];
  endfunction

  // Worst measured time per kind, printed at the end of a test
  longint worst_of[string];

  function automatic void note(string kind, longint value);
    if (!worst_of.exists(kind) || value > worst_of[kind]) worst_of[kind] = value;
  endfunction

  function automatic void print_worst();
    foreach (worst_of[kind]) $display("worst %s: %0d cycles", kind, worst_of[kind]);
  endfunction

  task automatic exact_memory(int latency);
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.read_lat_min = latency;
    u_mem.read_lat_max = latency;
    u_mem.valid_pct = 100;
    u_mem.ready_pct = 100;
  endtask

  // One flit per source, a cycle apart
  task automatic load_next_cycle(int src, longint line, logic [NUM_SECTOR-1:0] sectors,
                                 output int uid);
    load(src, line, sectors, 0, uid);
    @(posedge clk);
  endtask

  // Four sources load the four sectors of one missing line a cycle apart
  task automatic test_widen_four();
    localparam int LATENCY = 400;
    longint worst_arrival;
    longint worst_fill;
    exact_memory(LATENCY);
    for (int src = 0; src < 4; src++) src_part[src] = 0;
    worst_arrival = 0;
    worst_fill = 0;
    for (int trial = 0; trial < 6; trial++) begin
      longint line;
      int     uids          [NUM_SECTOR];
      int     order         [NUM_SECTOR];
      int     once          [NUM_SECTOR];
      longint first_arrival;
      longint mem_latency;
      line = make_line(64'h3800 + trial, 9 * trial + 1);

      // Sector order rotates, and reverses in odd trials
      for (int step = 0; step < NUM_SECTOR; step++) begin
        order[step] = (trial % 2 == 0) ? (step + trial) % NUM_SECTOR :
            (NUM_SECTOR - 1 - step + trial) % NUM_SECTOR;
        once[step] = 1;
      end
      for (int step = 0; step < NUM_SECTOR; step++)
      load_next_cycle(step, line, 4'b0001 << order[step], uids[step]);
      wait_all();

      first_arrival = issued_at[uids[0]];
      mem_latency   = latency_of(line);
      $display("trial %0d: L %0d, reads over %0d cycles, last answer %0d cycles after arrival",
               trial, mem_latency, ar_last_line[line] - ar_first_line[line],
               done_at[uids[NUM_SECTOR-1]] - first_arrival);
      expect_sector_reads(line, once, "four sector loads");
      if (ar_last_line[line] - ar_first_line[line] > ISSUE_BOUND)
        fail($sformatf(
             "reads of line %h issued over %0d cycles",
             line,
             ar_last_line[line] - ar_first_line[line]
             ));
      foreach (uids[step]) begin
        string what;
        what = $sformatf("load of sector %0d", order[step]);
        void'(expect_by(uids[step], first_arrival + mem_latency + JOIN_BOUND, what));
        void'(expect_by(uids[step], r_done_line[line] + FILL_BOUND, what));
        if (done_at[uids[step]] - first_arrival - mem_latency > worst_arrival)
          worst_arrival = done_at[uids[step]] - first_arrival - mem_latency;
        if (done_at[uids[step]] - r_done_line[line] > worst_fill)
          worst_fill = done_at[uids[step]] - r_done_line[line];
      end
    end
    $display("worst answer: L + %0d after the first arrival, %0d after the last R beat",
             worst_arrival, worst_fill);
    wait_quiet();
  endtask

  // Background misses of partition 1 keep MSHRs turning over while a test
  // waits on its own line
  bit background_on;

  task automatic background_misses(longint tag_base);
    int count;
    count = 0;
    while (background_on) begin
      int uid;
      load(5 + 2 * (count % 3), make_line(tag_base + count / SLICE_SETS, count),
           4'b0001 << (count % 4), 0, uid);
      count++;
      repeat (3 + rnd(4)) @(posedge clk);
    end
  endtask

  // DR-25: two loads of one new sector while the line's first read is out
  task automatic test_widen_same_sector();
    localparam int LATENCY = 300;
    exact_memory(LATENCY);
    background_on = 1'b1;
    fork
      background_misses(64'h4000);
    join_none
    for (int trial = 0; trial < 12; trial++) begin
      longint line;
      int     first;
      int     second;
      int     uids     [         3];
      int     want     [NUM_SECTOR];
      longint deadline;
      line   = make_line(64'h3900 + trial, 5 * trial + 3);
      first  = trial % 4;
      second = (first + 1 + (trial / 4)) % 4;
      load(0, line, 4'b0001 << first, 0, uids[0]);
      repeat (20 + 9 * trial) @(posedge clk);

      // Same cycle on two lanes, one cycle apart, or one source twice
      case (trial % 3)
        0: begin
          load(2, line, 4'b0001 << second, 0, uids[1]);
          load(4, line, 4'b0001 << second, 0, uids[2]);
        end
        1: begin
          load_next_cycle(2, line, 4'b0001 << second, uids[1]);
          load(4, line, 4'b0001 << second, 0, uids[2]);
        end
        default: begin
          load(2, line, 4'b0001 << second, 0, uids[1]);
          load(2, line, 4'b0001 << second, 0, uids[2]);
        end
      endcase
      foreach (uids[idx]) wait_done(uids[idx]);

      foreach (want[sector]) want[sector] = (sector == first || sector == second) ? 1 : 0;
      expect_sector_reads(line, want, "two loads of one new sector");
      deadline = issued_at[uids[2]] + latency_of(line) + JOIN_BOUND;
      foreach (uids[idx]) begin
        void'(expect_by(uids[idx], deadline, $sformatf("load %0d", idx)));
        void'(expect_by(uids[idx], r_done_line[line] + FILL_BOUND, $sformatf("load %0d", idx)));
        note("answer after L from the last arrival",
             done_at[uids[idx]] - issued_at[uids[2]] - latency_of(line));
        note("answer after the last R beat", done_at[uids[idx]] - r_done_line[line]);
      end
    end
    print_worst();

    // The MSHRs of these lines serve other lines afterwards
    repeat (200) @(posedge clk);
    background_on = 1'b0;
    for (int idx = 0; idx < 160; idx++) begin
      int uid;
      load(idx % 4 * 2, make_line(64'h3980 + idx / SLICE_SETS, idx), 4'(1 + rnd(15)), 0, uid);
    end
    wait_all();
    for (int trial = 0; trial < 12; trial++) begin
      int uid;
      load(trial % 4, make_line(64'h3900 + trial, 5 * trial + 3), 4'hF, 0, uid);
    end
    wait_quiet();
  endtask

  // DR-25: a widening lands on the fill. The second load sweeps a window of
  // offsets around the first load's R beats, at an exact memory latency, for
  // a first read of one beat and of two.
  task automatic test_widen_last_beat();
    localparam int LATENCY = 200;
    longint r_offset;
    int     hist     [int];
    exact_memory(LATENCY);

    // Arrival to R beat of a lone miss
    begin
      longint line;
      int     uid;
      line = make_line(64'h3A00, 0);
      load(0, line, 4'b0011, 0, uid);
      wait_all();
      r_offset = r_done_line[line] - issued_at[uid];
      $display("lone miss: last R beat %0d cycles after arrival, answer after %0d", r_offset,
               done_at[uid] - issued_at[uid]);
    end

    for (int trial = 0; trial < 48; trial++) begin
      longint                  line;
      logic   [NUM_SECTOR-1:0] first_mask;
      logic   [NUM_SECTOR-1:0] second_mask;
      int                      uid_first;
      int                      uid_second;
      longint                  target;
      longint                  meet;
      line        = make_line(64'h3A01 + trial, trial + 1);
      first_mask  = (trial % 2 == 0) ? 4'b0011 : 4'b0001;
      second_mask = (trial % 4 < 2) ? 4'b1000 : 4'b0100;
      load(0, line, first_mask, 0, uid_first);
      while (!issued_at.exists(uid_first)) @(posedge clk);
      target = issued_at[uid_first] + r_offset - 14 + trial / 2;
      while (cycle < target - 1) @(posedge clk);
      load(2, line, second_mask, 0, uid_second);
      wait_all();
      meet = issued_at[uid_second] - r_first_line[line];
      hist[int'(meet)] = hist.exists(int'(meet)) ? hist[int'(meet)] + 1 : 1;

      // Granted or refused, two one-sector loads are answered after the last
      // R beat of their MSHR, and a refused one costs one more fetch
      if (first_mask == 4'b0001) begin
        void'(expect_by(uid_first, r_done_line[line] + FILL_BOUND, "first load"));
        void'(expect_by(uid_second, r_done_line[line] + FILL_BOUND, "second load"));
        note("one-sector answer after the last R beat", done_at[uid_second] - r_done_line[line]);
      end
      note("second load answer after arrival", done_at[uid_second] - issued_at[uid_second]);
      void'(expect_by(
          uid_second, issued_at[uid_second] + 2 * (latency_of(line) + JOIN_BOUND), "second load"
      ));
      for (int sector = 0; sector < NUM_SECTOR; sector++) begin
        if (sector_reads_of(line, sector) > 1)
          fail($sformatf(
               "sector %0d of line %h read %0d times", sector, line, sector_reads_of(line, sector)
               ));
      end

      // No read may be left over once both loads are answered
      wait_quiet();
    end
    foreach (hist[meet])
      $display(
          "second load arrived %0d cycles from the first R beat of its line: %0d trials",
          meet,
          hist[meet]
      );
    print_worst();
  endtask

  // DR-27: only the widened read fails
  task automatic test_widen_read_err();
    localparam int LATENCY = 300;
    exact_memory(LATENCY);
    for (int trial = 0; trial < 4; trial++) begin
      longint                  line;
      logic   [NUM_SECTOR-1:0] clean_mask;
      logic   [NUM_SECTOR-1:0] wide_mask;
      int                      bad;
      int                      uid_clean;
      int                      uid_wide;
      int                      uid;
      int                      events;
      int                      want       [NUM_SECTOR];
      line = make_line(64'h3B00 + trial, 11 * trial + 5);
      if (trial < 2) begin
        clean_mask = 4'b0001 << trial;
        bad        = 2 + trial;
        wide_mask  = 4'b0001 << bad;
      end else begin
        clean_mask = 4'b0011;
        bad        = 5 - trial;
        wide_mask  = 4'b1100;
      end
      u_mem.err_sectors[line] = 4'b0001 << bad;
      events = rd_err_count;
      load(0, line, clean_mask, 0, uid_clean);
      repeat (30) @(posedge clk);
      load(2, line, wide_mask, 0, uid_wide);
      wait_all();

      // Error on the failed sector alone, with zero data
      if (result_err[uid_clean] != ERR_NONE) fail("the load of clean sectors got the error");
      if (result_err[uid_wide] != ERR_DATA) fail("the load of the failed sector got no error");
      if (load_data[uid_wide][SECTOR_W*bad+:SECTOR_W] != '0)
        fail("the failed sector was answered with data");
      if (rd_err_count == events) fail("no o_evt.mem_rd_err pulse for the failed read");
      void'(expect_by(
          uid_clean, issued_at[uid_wide] + latency_of(line) + JOIN_BOUND, "load of clean sectors"
      ));
      void'(expect_by(
          uid_wide,
          issued_at[uid_wide] + latency_of(
              line
          ) + JOIN_BOUND,
          "load with the failed sector"
      ));
      if (trial < 2) begin
        void'(expect_by(uid_clean, r_done_line[line] + FILL_BOUND, "load of clean sectors"));
        void'(expect_by(uid_wide, r_done_line[line] + FILL_BOUND, "load with the failed sector"));
        note("one-sector answer after the last R beat", done_at[uid_wide] - r_done_line[line]);
      end
      note("answer after L from the last arrival",
           done_at[uid_wide] - issued_at[uid_wide] - latency_of(line));
      foreach (want[sector]) want[sector] = (clean_mask[sector] || wide_mask[sector]) ? 1 : 0;
      expect_sector_reads(line, want, "widened read with an error");

      // Clean sectors were installed, the failed one was not
      u_mem.err_sectors.delete();
      load(0, line, clean_mask | (wide_mask & ~(4'b0001 << bad)), 0, uid);
      wait_all();
      expect_sector_reads(line, want, "load of the installed sectors");
      load(2, line, 4'b0001 << bad, 0, uid);
      wait_all();
      want[bad]++;
      expect_sector_reads(line, want, "reload of the failed sector");
      if (result_err[uid] != ERR_NONE) fail("the failed sector still reports an error");
    end
    print_worst();
    wait_quiet();
  endtask

  // DR-22 during a widening: the entry of line A is lost while two reads of
  // A are out. A load of A after the loss cannot widen and fetches at replay.
  task automatic test_widen_dr22();
    localparam int LATENCY = 500;
    exact_memory(LATENCY);
    way_mask[0] = 16'h0003;
    for (int trial = 0; trial < 4; trial++) begin
      longint line_a;
      longint line_b;
      longint line_c;
      int     first;
      int     uid;
      int     uid_a  [3];
      int     uid_c;
      int     way_a;
      longint fetch;
      line_a = make_line(64'h3C00 + trial, 40 + 5 * trial);
      line_b = make_line(64'h3C10 + trial, 40 + 5 * trial);
      line_c = make_line(64'h3C20 + trial, 40 + 5 * trial);
      first  = trial % 4;
      load(0, line_a, 4'b0001 << first, 0, uid_a[0]);
      repeat (20) @(posedge clk);
      load(2, line_a, 4'b0001 << ((first + 2) % 4), 0, uid_a[1]);
      store(0, line_a, (first + 1) % 4, 32'h0FF0_F00F, rnd_sector(), 1, uid);
      repeat (40) @(posedge clk);
      wipe_pending(line_a, way_a);
      tag_uncorr_count = 0;

      dr22_store_beside(trial, line_b, uid_a[0], way_a);

      load(2, line_a, 4'b0001 << ((first + 3) % 4), 0, uid_a[2]);
      load(2, line_c, 4'hF, 1, uid_c);
      wait_all();

      // Both reads of A before the loss make one fetch; the last load may take two
      fetch = latency_of(line_a) + JOIN_BOUND;
      void'(expect_by(uid_a[0], issued_at[uid_a[1]] + fetch, "first load of line A"));
      void'(expect_by(uid_a[1], issued_at[uid_a[1]] + fetch, "widening load of line A"));
      void'(expect_by(uid_a[2], issued_at[uid_a[1]] + 2 * fetch, "load of line A after the loss"));
      note("answer after L from the widening load",
           done_at[uid_a[1]] - issued_at[uid_a[1]] - latency_of(line_a));
      note("answer of the load after the loss, from the widening load",
           done_at[uid_a[2]] - issued_at[uid_a[1]]);
      for (int sector = 0; sector < NUM_SECTOR; sector++) begin
        if (sector_reads_of(line_a, sector) > 1)
          fail($sformatf(
               "sector %0d of line %h read %0d times",
               sector,
               line_a,
               sector_reads_of(
                   line_a, sector
               )
               ));
      end
      dr22_check_rebuilt(line_a, line_b, line_c, way_a);
    end
    print_worst();
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Bank payload RAM write port
  // ===========================================================================
  // Bank 0 events seen since the last reset: T4 write data and a fill sector
  // for the one write port in one cycle, a T4 push and a fill entering the
  // queue in one cycle, the fill stage and queue occupancy
  int payload_meet_count;
  int push_pair_count;
  int stage_held_count;
  int stage_peak;
  int queue_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_meet_count = 0;
      push_pair_count    = 0;
      stage_held_count   = 0;
      stage_peak         = 0;
      queue_peak         = 0;
    end else begin
      if (u_slice.u_back.u_data.g_bank[0].u_bank.t4_payload &&
          u_slice.u_back.u_data.g_bank[0].u_bank.i_fill_valid)
        payload_meet_count++;
      if (u_slice.u_back.u_data.g_bank[0].u_bank.t4_push &&
          u_slice.u_back.u_data.g_bank[0].u_bank.fill_push)
        push_pair_count++;
      if (u_slice.u_back.u_data.g_bank[0].u_bank.stage_blocked_r) stage_held_count++;
      if (int'(u_slice.u_back.u_data.g_bank[0].u_bank.stage_count) > stage_peak)
        stage_peak = int'(u_slice.u_back.u_data.g_bank[0].u_bank.stage_count);
      if (int'(u_slice.u_back.u_data.g_bank[0].u_bank.q_count_r) > queue_peak)
        queue_peak = int'(u_slice.u_back.u_data.g_bank[0].u_bank.q_count_r);
    end
  end

  // Sector-0 loads that miss return their fills into bank 0 while partial
  // stores to sector 0 stream into the same bank, each source on its own
  // word. Then, with the crossbar taking no responses, stores fill the bank
  // queue to its last entry while more sector-0 fills arrive.
  task automatic test_bank_payload();
    longint store_lines[$];
    longint miss_lines [$];
    int     uid;
    longint start;
    gap_pct = 0;
    rsp_stall_pct = 0;
    u_mem.read_lat_min = 150;
    u_mem.read_lat_max = 150;
    for (int idx = 0; idx < 8; idx++) store_lines.push_back(make_line(64'h3000 + idx, idx));

    // Write data and fill sectors meet. Dense store rounds fill the stage;
    // sparser ones leave the queue room for a fill push beside a T4 push.
    for (int round = 0; round < 30; round++) begin
      if (round >= 6 && payload_meet_count != 0 && push_pair_count != 0 &&
          stage_peak >= pbl_l2_data_pkg::FILL_STAGE_DEPTH)
        break;
      miss_lines.delete();
      for (int idx = 0; idx < 16; idx++)
      miss_lines.push_back(make_line(64'h3100 + round * 16 + idx, 8 + idx));
      foreach (miss_lines[idx]) load(idx % 4, miss_lines[idx], 4'b0001, 0, uid);
      for (int op = 0; op < 240; op++) begin
        int     src;
        longint line;
        src  = op % 4;
        line = (op % 6 == 5) ? miss_lines[rnd(16)] : store_lines[rnd(8)];
        store(src, line, 0, 32'hFF << (8 * src), rnd_sector(), 4 * (round % 3), uid);
      end
      wait_all();
    end
    $display(
        "bank 0: %0d write-port meetings, %0d T4 and fill pushes together, stage peak %0d, held %0d cycles",
        payload_meet_count, push_pair_count, stage_peak, stage_held_count);
    if (payload_meet_count == 0) fail("testbench error: T4 write data never met a fill sector");
    if (stage_peak < pbl_l2_data_pkg::FILL_STAGE_DEPTH)
      fail("testbench error: the fill stage was never full");
    if (push_pair_count == 0) fail("testbench error: a T4 push never met a fill push");

    // Full queue behind stalled responses. Stores go to eight sets in turn, so
    // T0 issues one per cycle and the four in T1 to T4 land in the reserve.
    queue_peak = 0;
    for (int trial = 0; trial < 4 && queue_peak < pbl_l2_data_pkg::BANK_QDEPTH; trial++) begin
      rsp_stall_pct = 100;
      repeat (2) @(posedge clk);
      queue_peak = 0;
      miss_lines.delete();
      for (int idx = 0; idx < 8; idx++)
      miss_lines.push_back(make_line(64'h3300 + trial * 8 + idx, 8 + idx));
      foreach (miss_lines[idx]) load(idx % 4, miss_lines[idx], 4'b0001, 0, uid);
      for (int op = 0; op < 40; op++) begin
        store(op % 4, store_lines[op%8], 0, 32'hFF << (8 * (op % 4)), rnd_sector(), 0, uid);
      end
      start = cycle;
      while (queue_peak < pbl_l2_data_pkg::BANK_QDEPTH && cycle - start < 2000) @(posedge clk);
      $display("full-queue trial %0d: bank 0 queue reached %0d entries", trial, queue_peak);
      repeat (400) @(posedge clk);
      rsp_stall_pct = 0;
      wait_all();
    end
    if (queue_peak < pbl_l2_data_pkg::BANK_QDEPTH)
      fail($sformatf(
           "testbench error: bank 0 queue reached %0d entries, not %0d",
           queue_peak,
           pbl_l2_data_pkg::BANK_QDEPTH
           ));
    flush_by_eviction();
    check_memory();
  endtask

  // ===========================================================================
  // Partition queue backlog
  // ===========================================================================
  // Credit pulses of one partition while a rate is measured
  int     rate_part = -1;
  longint rate_pop_cycle [$];

  always @(posedge clk) begin
    if (rst_n && rate_part >= 0 && req_credit[rate_part]) rate_pop_cycle.push_back(cycle);
  end

  // Hits from two sources of partition 0 arrive two per cycle, so its queue
  // stays close to PARTQ_DEPTH entries, well past the head window, until the
  // last loads are sent. Each load uses a different set from the one before.
  task automatic test_partq_backlog();
    localparam int LOADS = 128;
    localparam int SETS = 8;
    // Cycles from the first pop to the last. Nothing here may hold T0 (all
    // hits, no same-set pair, no fill or replay, responses always taken), so
    // the stream gets one pop per cycle with no slack.
    localparam int POP_BOUND = LOADS;
    longint lines       [$];
    int     uid;
    int     hits_before;
    longint span;
    int     longest_gap;
    rsp_stall_pct = 0;
    for (int idx = 0; idx < SETS; idx++) lines.push_back(make_line(64'h5200 + idx, 24 + idx));
    foreach (lines[idx]) load(0, lines[idx], 4'hF, 1, uid);
    wait_all();
    repeat (20) @(posedge clk);

    // Backlogged hit stream
    hits_before = hit_count;
    rate_pop_cycle.delete();
    rate_part = 0;
    for (int op = 0; op < LOADS; op++) begin
      load(2 * (op % 2), lines[op%SETS], 4'b0001 << ((op / SETS) % NUM_SECTOR), 0, uid);
    end
    wait_all();
    repeat (4) @(posedge clk);
    rate_part = -1;

    // Rate check
    if (hit_count - hits_before != LOADS)
      fail($sformatf("%0d hits of %0d loads", hit_count - hits_before, LOADS));
    if (rate_pop_cycle.size() != LOADS)
      fail($sformatf("%0d credits returned for %0d loads", rate_pop_cycle.size(), LOADS));
    span = rate_pop_cycle[LOADS-1] - rate_pop_cycle[0] + 1;
    longest_gap = 0;
    for (int idx = 1; idx < LOADS; idx++) begin
      if (rate_pop_cycle[idx] - rate_pop_cycle[idx-1] > longest_gap)
        longest_gap = int'(rate_pop_cycle[idx] - rate_pop_cycle[idx-1]);
    end
    $display("%0d pops in %0d cycles, longest gap %0d", LOADS, span, longest_gap);
    if (span > POP_BOUND)
      fail($sformatf("%0d pops took %0d cycles, bound %0d", LOADS, span, POP_BOUND));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hits";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("salt=%d", salt)) salt = 0;
    rng_state = 64'h0123_4567_89AB_CDEF ^ (longint'(seed + 7919 * salt) * 64'h9E37_79B9_7F4A_7C15);
    u_mem.rng_state = rng_state ^ 64'h5555_AAAA_5555_AAAA;
    cycle = 0;
    cycle_limit = 400000;
    last_progress = 0;
    finished = 1'b0;
    gap_pct = 30;
    rsp_stall_pct = 25;
    track_default = 1'b1;
    stop_traffic = 1'b0;
    record_sets = 1'b1;
    uid_count = 0;
    flush_count = 0;
    response_count = 0;
    rr_src = 0;
    send_at_release = 1'b0;
    pair_pct = 10;
    hit_count = 0;
    miss_count = 0;
    drain_count = 0;
    drain_issued = 0;
    traffic_src = '{0, 1, 2, 3};
    wr_err_count = 0;
    rd_err_count = 0;
    wr_err_line = -1;
    ecc_line = -1;
    ecc_sectors = '0;
    corrected_count = 0;
    uncorrected_count = 0;
    hc_by_tag = 1'b0;
    tag_corr_count = 0;
    tag_uncorr_count = 0;
    tag_ecc_addr = -1;
    held_bucket = -1;
    maint_start = 1'b0;
    maint_cmd = '0;
    maint_start_prev = 1'b0;
    maint_end = 0;
    last_b_cycle = 0;
    last_aw_cycle = 0;
    aw_during_maint = 0;
    rst_n = 1'b0;
    default_config();
    clear_model();
    $display("test %s seed %0d sets %0d", test_name, seed, SLICE_SETS);

    repeat (4) @(posedge clk);
    if (test_name != "init_access") begin
      do_reset(6);
      wait_init();
    end

    case (test_name)
      "hits":                       test_hits();
      "sector_miss":                test_sector_miss();
      "line_miss":                  test_line_miss();
      "merge_miss":                 test_merge();
      "partial_merge":              test_partial_merge();
      "evict_partial":              test_evict_partial();
      "quota_isolation":            test_quota();
      "dr03_park_order":            test_dr03();
      "case1_evict_reload":         test_case1();
      "case2_one_way":              test_case2();
      "mem_read_err":               test_mem_err();
      "init_access":                test_init_access();
      "reset_mid":                  test_reset_mid();
      "reset_one_cycle":            test_reset_one_cycle();
      "rand_mix", "rand_mix_b":     test_random(3000, 40, 8, 0);
      "rand_mix_amo":               test_random(3000, 40, 8, 10);
      "rand_hot": begin
        u_mem.ready_pct = 40;
        u_mem.valid_pct = 50;
        rsp_stall_pct = 50;
        quota[0] = 7'd6;
        test_random(2000, 24, 2, 0);
      end
      "rand_parts": begin
        for (int src = 0; src < NUM_SRC; src++) src_part[src] = src % 4;
        way_mask = '0;
        for (int part = 0; part < 4; part++) begin
          way_mask[part] = 16'h000F << (4 * part);
          quota[part] = 7'd12;
        end
        test_random(3000, 30, 6, 0);
      end
      "rand_s256":                  test_random(3000, 40, 24, 0);
      "amo_fp_vectors":             test_amo_fp();
      "amo_int_ops":                test_amo_int();
      "amo_two_source":             test_amo_two_source();
      "amo_dr08":                   test_amo_dr08();
      "way_masks":                  test_way_masks();
      "mem_write_err":              test_mem_write_err();
      "rand_one_way": begin
        way_mask[0] = 16'h0001;
        way_mask[1] = 16'h0100;
        quota[0] = 7'd2;
        quota[1] = 7'd2;
        u_mem.read_lat_min = 150;
        u_mem.read_lat_max = 150;
        u_mem.ready_pct = 40;
        u_mem.valid_pct = 50;
        rsp_stall_pct = 50;
        test_random(2000, 24, 2, 0);
      end
      "rand_tight": begin
        way_mask[0] = 16'h0003;
        way_mask[1] = 16'h0300;
        quota[0] = 7'd2;
        quota[1] = 7'd2;
        u_mem.b_lat_min = 300;
        u_mem.b_lat_max = 400;
        test_random(2000, 12, 3, 10);
      end
      "rand_host": begin
        traffic_src = '{0, 1, 2, HOST_SRC};
        src_part[HOST_SRC] = 2;
        way_mask[1] = 16'h0F00;
        way_mask[2] = 16'hF000;
        quota[2] = 7'd16;
        test_random(3000, 40, 8, 0);
      end
      "token_sys_acq":              test_tokens(TOKEN_SYS_ACQ);
      "token_drain":                test_tokens(TOKEN_DRAIN);
      "maint_clean":                test_maint_sel(MACT_CLEAN);
      "maint_clean_inv":            test_maint_sel(MACT_CLEAN_INV);
      "maint_rand", "maint_rand_b": test_maint_rand(4000);
      "maint_pend":                 test_maint_pend();
      "maint_slow_b":               test_maint_slow_b();
      "maint_race":                 test_maint_race();
      "bucket_drain":               test_bucket_drain();
      "maint_reset":                test_maint_reset();
      "bucket_queued":              test_bucket_bank_queue();
      "replay_burst_dr20":          test_replay_burst();
      "replay_dr17":                test_replay_dr17();
      "replay_mix":                 test_replay_mix();
      "tag_ecc_single":             test_tag_ecc(1'b0);
      "tag_ecc_double":             test_tag_ecc(1'b1);
      "dr22_victim":                test_dr22_victim();
      "dr22_maint":                 test_dr22_maint();
      "ecc_single":                 test_ecc(1'b0);
      "ecc_double":                 test_ecc(1'b1);
      "bank_payload":               test_bank_payload();
      "stream_bw":                  test_stream_bw();
      "widen_four":                 test_widen_four();
      "widen_same_sector_dr25":     test_widen_same_sector();
      "widen_last_beat_dr25":       test_widen_last_beat();
      "widen_read_err_dr27":        test_widen_read_err();
      "widen_dr22":                 test_widen_dr22();
      "partq_backlog":              test_partq_backlog();
      default:                      fail("unknown test");
    endcase

    wait_all();
    if (!finished) begin
      finished = 1'b1;
      $display("responses checked: %0d, cycles: %0d", response_count, cycle);
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  end

endmodule
