// =============================================================================
// pbl_tb_pkg.sv
// Shared testbench state, memory image and request table
// =============================================================================

package pbl_tb_pkg;
  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Time and errors
  // ---------------------------------------------------------------------------
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  longint cycle;
  int error_count;
  string first_error = "";

  // The body of tb_error is placed in a class, because the simulator inlines
  // a package or module function at every call but never a class method.
  class pbl_tb_report;
    static function void error(string msg);
      if (error_count == 0) first_error = msg;
      error_count++;
      if (error_count <= 10) $display("[%0d] ERROR %s", cycle, msg);
    endfunction
  endclass

  function automatic void tb_error(string msg);
    pbl_tb_report::error(msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  // R beat order of the memory model: bursts one at a time in due order;
  // each beat from another ID than the last where one is due; every read
  // of an ID held until the last of them is due, then all back to back;
  // a beat offered only in a cycle after R ready was low, or after a wait;
  // due reads held until 32 are due or the oldest has waited 100 cycles,
  // then streamed until none is due
  typedef enum int {
    MEM_R_BURSTS     = 0,
    MEM_R_INTERLEAVE = 1,
    MEM_R_GATHER     = 2,
    MEM_R_AFTER_LOW  = 3,
    MEM_R_FLOOD      = 4
  } mem_r_mode_e;

  // Percentages are per cycle and per channel
  int rsp_stall_pct = 0;
  int req_gap_pct = 0;
  int mem_stall_pct = 0;
  bit mem_fixed_lat = 0;
  int mem_lat = 300;
  int mem_lat_min = 150;
  int mem_lat_max = 400;
  longint rsp_timeout = 20000;
  // Extra B latency per memory port, for slow write responses on one port
  int mem_b_extra[MAX_SLICE];
  // Order of R beats at the memory ports, one of the mem_r_mode_e values
  int mem_r_mode = 0;
  // Longest run of cycles with R valid and R ready low at a memory port
  // before the port watch fails the test; 0 leaves it off
  longint mem_rwait_limit = 0;
  bit variant_i = 0;
  longint trace_line = -1;
  int trace_byte = 0;

  // ---------------------------------------------------------------------------
  // Sparse memory image shared by every memory port
  // ---------------------------------------------------------------------------
  byte unsigned mem_image[longint];

  // Untouched bytes read as a hash of their address, so a stale or
  // misplaced line is unlikely to look right
  function automatic byte unsigned mem_default(longint addr);
    logic [63:0] hash;
    hash = 64'(addr) * 64'h9e37_79b9_7f4a_7c15;
    return hash[63:56] ^ hash[31:24];
  endfunction

  function automatic byte unsigned mem_read_byte(longint addr);
    if (mem_image.exists(addr)) return mem_image[addr];
    return mem_default(addr);
  endfunction

  // Host memory behind the variant I system port, with the same initial
  // values as device memory
  byte unsigned host_image[longint];

  function automatic byte unsigned host_read_byte(longint addr);
    if (host_image.exists(addr)) return host_image[addr];
    return mem_default(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Host agent
  // ---------------------------------------------------------------------------
  // The host takes the SM index after the last SM in the reference model
  localparam int HOST_SM = MAX_SM;
  localparam int NUM_AGENT = MAX_SM + 1;

  // ---------------------------------------------------------------------------
  // Error injection ranges
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     base;
    longint     limit;
    logic [1:0] resp;
  } err_range_t;

  err_range_t err_ranges[$];

  function automatic logic [1:0] mem_resp_of(longint addr);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].base && addr < err_ranges[i].limit) return err_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic bit line_has_error(longint line_base);
    return mem_resp_of(line_base) != AXI_RESP_OKAY || host_resp_of(line_base) != AXI_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory write log and port statistics
  // ---------------------------------------------------------------------------
  typedef struct {
    int                    port;
    longint                addr;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
    longint                when;
  } mem_write_t;

  mem_write_t mem_writes[$];
  longint mem_rd_beats[MAX_SLICE];
  longint mem_wr_beats[MAX_SLICE];
  longint mem_rd_bursts[MAX_SLICE];
  longint mem_ar_beats[MAX_SLICE];
  longint mem_rwait_cycles[MAX_SLICE];
  longint mem_rwait_longest[MAX_SLICE];
  longint mem_rwait_raises[MAX_SLICE];

  // ---------------------------------------------------------------------------
  // Request table
  // ---------------------------------------------------------------------------
  typedef struct {
    int      sm;
    sm_req_t req;
    longint  t_push;
    longint  t_accept;
    longint  t_resp;
    bit      accepted;
    bit      done;
    bit      dropped;
    sm_rsp_t rsp;
  } op_rec_t;

  op_rec_t ops[int];
  int next_id;
  int issue_q[MAX_SM][$];
  int pending[MAX_SM][int];
  logic [REQ_TAG_W-1:0] next_tag[MAX_SM][NUM_WARP];
  longint sm_rsp_count[MAX_SM];
  longint sm_rsp_bytes[MAX_SM];

  // Shared-memory accesses queued for each SM model
  typedef struct {
    logic [NUM_SECTOR-1:0]  we;
    logic [SMEM_ADDR_W-1:0] addr;
    logic [LINE_W-1:0]      data;
  } smem_op_t;

  smem_op_t smem_q[MAX_SM][$];
  int smem_ways[MAX_SM];
  longint smem_checks;

  function automatic int tag_key(logic [WARP_W-1:0] warp, logic [REQ_TAG_W-1:0] tag);
    return int'(warp) * 256 + int'(tag);
  endfunction

  // Queue a request and give it a free tag of its warp
  function automatic int push_req(int sm, sm_req_t req);
    int id;
    int key;
    logic [REQ_TAG_W-1:0] tag;
    tag = next_tag[sm][req.warp];
    for (int tries = 0; tries < 256; tries++) begin
      if (!pending[sm].exists(tag_key(req.warp, tag))) break;
      tag++;
    end
    key = tag_key(req.warp, tag);
    if (pending[sm].exists(key)) begin
      tb_error($sformatf("sm%0d warp %0d has no free tag", sm, req.warp));
      return -1;
    end
    next_tag[sm][req.warp] = tag + 1;
    req.tag = tag;
    id = next_id++;
    ops[id] = '{
        sm: sm,
        req: req,
        t_push: cycle,
        t_accept: NEVER,
        t_resp: NEVER,
        accepted: 0,
        done: 0,
        dropped: 0,
        rsp: '0
    };
    pending[sm][key] = id;
    issue_q[sm].push_back(id);
    return id;
  endfunction

  function automatic int outstanding(int sm);
    return pending[sm].num();
  endfunction

  // A reset drops every request of the SM, answered or not
  function automatic void drop_all(int sm);
    foreach (pending[sm][key]) begin
      ops[pending[sm][key]].dropped = 1;
      ops[pending[sm][key]].done    = 1;
    end
    pending[sm].delete();
    issue_q[sm].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Request checks shared by the model and the tests
  // ---------------------------------------------------------------------------
  function automatic bit is_malformed(sm_req_t req);
    if (req.scope == scope_e'(2'd3)) return 1;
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

  function automatic longint line_base(logic [PA_W-1:0] addr);
    return longint'({addr[PA_W-1:LINE_OFF_W], 7'd0});
  endfunction

  // Bytes a load covers: every byte of each requested sector
  function automatic logic [LINE_BYTES-1:0] sector_bytes(logic [NUM_SECTOR-1:0] sector_mask);
    logic [LINE_BYTES-1:0] bytes;
    for (int sector = 0; sector < NUM_SECTOR; sector++) begin
      bytes[sector*SECTOR_BYTES+:SECTOR_BYTES] = {SECTOR_BYTES{sector_mask[sector]}};
    end
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // fp32 through real, which holds every fp32 exactly; one rounding of an
  // exact-in-double sum to fp32 is correctly rounded
  // ---------------------------------------------------------------------------
  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int i = 0; i < exponent; i++) value = value * 2.0;
    for (int i = 0; i < -exponent; i++) value = value / 2.0;
    return value;
  endfunction

  function automatic real f32_to_real(logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 8'hff) return $bitstoreal({bits[31], 11'h7ff, bits[22:0] != 0, 51'd0});
    if (bits[30:23] == 8'd0) magnitude = real'(bits[22:0]) * pow2(-149);
    else magnitude = real'({1'b1, bits[22:0]}) * pow2(int'(bits[30:23]) - 150);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  function automatic logic [31:0] real_to_f32(real value);
    logic [63:0] bits;
    logic [52:0] mantissa;
    logic [52:0] keep;
    logic [52:0] rest;
    logic [52:0] half;
    int          exponent;
    int          shift;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7ff) return {bits[63], 8'hff, bits[51:0] != 0, 22'd0};
    if (bits[62:52] == 11'd0) return {bits[63], 31'd0};
    mantissa = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023 + 127;
    shift    = (exponent <= 0) ? 30 - exponent : 29;
    if (shift > 53) return {bits[63], 31'd0};
    keep = mantissa >> shift;
    rest = mantissa & ((53'd1 << shift) - 1);
    half = 53'd1 << (shift - 1);
    if (rest > half || (rest == half && keep[0])) keep++;

    // Subnormal results carry into the exponent field by themselves
    if (exponent <= 0) return {bits[63], keep[30:0]};
    if (keep[24]) begin
      keep = keep >> 1;
      exponent++;
    end
    if (exponent >= 255) return {bits[63], 8'hff, 23'd0};
    return {bits[63], 8'(exponent), keep[22:0]};
  endfunction

  // Any NaN input, or a NaN sum, gives the canonical quiet NaN
  function automatic bit f32_is_nan(logic [31:0] bits);
    return bits[30:23] == 8'hff && bits[22:0] != 0;
  endfunction

  function automatic logic [31:0] f32_add(logic [31:0] a, logic [31:0] b);
    logic [31:0] sum;
    if (f32_is_nan(a) || f32_is_nan(b)) return 32'h7fc0_0000;
    sum = real_to_f32(f32_to_real(a) + f32_to_real(b));
    return f32_is_nan(sum) ? 32'h7fc0_0000 : sum;
  endfunction


  // fp16 in the same way: a sum of two fp16 values is exact in double, so
  // one rounding to fp16 is correctly rounded
  function automatic real f16_to_real(logic [15:0] bits);
    real magnitude;
    if (bits[14:10] == 5'h1f) return $bitstoreal({bits[15], 11'h7ff, bits[9:0] != 0, 51'd0});
    if (bits[14:10] == 5'd0) magnitude = real'(bits[9:0]) * pow2(-24);
    else magnitude = real'({1'b1, bits[9:0]}) * pow2(int'(bits[14:10]) - 25);
    return bits[15] ? -magnitude : magnitude;
  endfunction

  function automatic logic [15:0] real_to_f16(real value);
    logic [63:0] bits;
    logic [52:0] mantissa;
    logic [52:0] keep;
    logic [52:0] rest;
    logic [52:0] half;
    int          exponent;
    int          shift;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7ff) return {bits[63], 5'h1f, bits[51:0] != 0, 9'd0};
    if (bits[62:52] == 11'd0) return {bits[63], 15'd0};
    mantissa = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023 + 15;
    shift    = (exponent <= 0) ? 43 - exponent : 42;
    if (shift > 53) return {bits[63], 15'd0};
    keep = mantissa >> shift;
    rest = mantissa & ((53'd1 << shift) - 1);
    half = 53'd1 << (shift - 1);
    if (rest > half || (rest == half && keep[0])) keep++;
    if (exponent <= 0) return {bits[63], keep[14:0]};
    if (keep[11]) begin
      keep = keep >> 1;
      exponent++;
    end
    if (exponent >= 31) return {bits[63], 5'h1f, 10'd0};
    return {bits[63], 5'(exponent), keep[9:0]};
  endfunction

  function automatic logic [15:0] f16_add(logic [15:0] a, logic [15:0] b);
    logic [15:0] sum;
    if (a[14:10] == 5'h1f && a[9:0] != 0 || b[14:10] == 5'h1f && b[9:0] != 0) return 16'h7e00;
    sum = real_to_f16(f16_to_real(a) + f16_to_real(b));
    return (sum[14:10] == 5'h1f && sum[9:0] != 0) ? 16'h7e00 : sum;
  endfunction

  function automatic logic [31:0] f16x2_add(logic [31:0] a, logic [31:0] b);
    return {f16_add(a[31:16], b[31:16]), f16_add(a[15:0], b[15:0])};
  endfunction

  // ---------------------------------------------------------------------------
  // Host transactions (AXI4 master in D, host agent in I)
  // ---------------------------------------------------------------------------
  int host_stall_pct = 0;
  int host_lat_min = 40;
  int host_lat_max = 200;
  longint host_timeout = 20000;
  // Host R and B ready held low while set, for a full read buffer
  bit host_rready_hold = 0;
  bit host_bready_hold = 0;
  // System port of I: R valid must never wait for R ready while set
  bit sys_rready_check = 0;
  longint sys_rvalid_cycles;
  longint sys_rwait_cycles;
  err_range_t host_err_ranges[$];
  longint sys_reads_once;
  longint sys_writes_unique;
  longint sys_atomics_done[string];
  // System-port transactions of each kind that passed the interface rules
  longint sys_kinds_checked[string];

  function automatic logic [1:0] host_resp_of(longint addr);
    foreach (host_err_ranges[i]) begin
      if (addr >= host_err_ranges[i].base && addr < host_err_ranges[i].limit)
        return host_err_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  class host_txn;
    bit                      write;
    int                      thread;
    logic   [           7:0] id;
    longint                  addr;
    int                      len;
    logic   [           2:0] size;
    logic   [           1:0] burst;
    bit                      lock;
    logic   [AXI_STRB_W-1:0] strb     [$];
    logic   [AXI_DATA_W-1:0] data     [$];
    logic   [           1:0] resp     [$];
    int                      widx     [$];
    longint                  t_push;
    longint                  t_accept;
    longint                  t_first;
    longint                  t_wdone;
    longint                  t_done;
    bit                      accepted;
    bit                      done;
    bit                      dropped;
  endclass

  // Byte address of one beat (AXI4 address rules)
  function automatic longint axi_beat_addr(longint start, int len, logic [2:0] size,
                                           logic [1:0] burst, int beat);
    longint bytes;
    longint aligned;
    longint wrap_bytes;
    longint boundary;
    longint addr;
    bytes   = longint'(1) << size;
    aligned = start & ~(bytes - 1);
    case (burst)
      AXI_BURST_FIXED: return start;
      AXI_BURST_WRAP: begin
        wrap_bytes = bytes * longint'(len + 1);
        boundary   = start & ~(wrap_bytes - 1);
        addr       = aligned + longint'(beat) * bytes;
        if (addr >= boundary + wrap_bytes) addr -= wrap_bytes;
        return addr;
      end
      default:         return beat == 0 ? start : aligned + longint'(beat) * bytes;
    endcase
  endfunction

  // Byte lanes of one beat on the 32 B bus
  function automatic logic [AXI_STRB_W-1:0] axi_beat_lanes(longint start, int len, logic [2:0] size,
                                                           logic [1:0] burst, int beat);
    longint                  addr;
    longint                  bytes;
    logic   [AXI_STRB_W-1:0] lanes;
    bytes = longint'(1) << size;
    addr  = axi_beat_addr(start, len, size, burst, beat);
    lanes = '0;
    for (longint b = addr; b < ((addr & ~(bytes - 1)) + bytes); b++) lanes[b%AXI_STRB_W] = 1'b1;
    return lanes;
  endfunction

  // ---------------------------------------------------------------------------
  // Address hash and the bucket table as last committed
  // ---------------------------------------------------------------------------
  // Bit i of the line address goes to bucket bit i mod 6
  function automatic int bucket_hash(longint line_base_addr);
    logic [LINE_ADDR_W-1:0] line;
    logic [BUCKET_W-1:0]    hash;
    line = LINE_ADDR_W'(line_base_addr >> LINE_OFF_W);
    hash = '0;
    for (int i = 0; i < LINE_ADDR_W; i++) hash[i%BUCKET_W] ^= line[i];
    return int'(hash);
  endfunction

  int bucket_slice[NUM_BUCKET];
  bit bucket_table_set;

  function automatic int slice_of_line(longint line_base_addr, int num_slice);
    int bucket;
    bucket = bucket_hash(line_base_addr);
    if (!bucket_table_set) return bucket % num_slice;
    return bucket_slice[bucket];
  endfunction

  // ---------------------------------------------------------------------------
  // Request builders
  // ---------------------------------------------------------------------------
  // Lines that carry the host-coherent attribute in every request
  bit hc_line[longint];

  function automatic sm_req_t make_req(sm_op_e op, int warp, longint addr, scope_e scope);
    sm_req_t req;
    req       = '0;
    req.op    = op;
    req.warp  = WARP_W'(warp);
    req.scope = scope;
    req.addr  = PA_W'(addr);
    req.hc    = op != SM_FENCE && hc_line.exists(line_base(PA_W'(addr)));
    return req;
  endfunction

  function automatic sm_req_t load_req(int warp, longint addr, logic [NUM_SECTOR-1:0] sectors,
                                       scope_e scope);
    sm_req_t req;
    req             = make_req(SM_LOAD, warp, addr & ~longint'(LINE_BYTES - 1), scope);
    req.sector_mask = sectors;
    return req;
  endfunction

  function automatic sm_req_t store_req(int warp, longint addr, logic [LINE_BYTES-1:0] bytes,
                                        logic [LINE_W-1:0] data, scope_e scope);
    sm_req_t req;
    req           = make_req(SM_STORE, warp, addr & ~longint'(LINE_BYTES - 1), scope);
    req.byte_mask = bytes;
    req.data      = data;
    return req;
  endfunction

  function automatic sm_req_t atomic_req(int warp, longint addr, amo_op_e op, bit is64,
                                         logic [63:0] operand, logic [63:0] compare, scope_e scope);
    sm_req_t req;
    req             = make_req(SM_ATOMIC, warp, addr, scope);
    req.amo_op      = op;
    req.amo_64      = is64;
    req.amo_operand = operand;
    req.amo_compare = compare;
    return req;
  endfunction

  function automatic sm_req_t fence_req(int warp, scope_e scope, fence_e kind);
    sm_req_t req;
    req       = make_req(SM_FENCE, warp, 0, scope);
    req.fence = kind;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Random data and traffic lines
  // ---------------------------------------------------------------------------
  longint rand_lines[$];

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LINE_W / 32; i++) data[i*32+:32] = $urandom();
    return data;
  endfunction

  function automatic scope_e random_scope();
    return scope_e'($urandom_range(2));
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_byte_mask();
    logic [LINE_BYTES-1:0] bytes;
    int                    sector;
    case ($urandom_range(
        3
    ))
      0: bytes = '1;
      1: begin
        sector = $urandom_range(NUM_SECTOR - 1);
        bytes = '0;
        bytes[sector*SECTOR_BYTES+:SECTOR_BYTES] = '1;
      end
      2: begin
        bytes = '0;
        for (int i = 0; i < 4; i++) bytes[$urandom_range(LINE_BYTES-1)] = 1'b1;
      end
      default: begin
        for (int i = 0; i < 4; i++) bytes[i*32+:32] = $urandom();
      end
    endcase
    if (bytes == '0) bytes[0] = 1'b1;
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Litmus instances
  // ---------------------------------------------------------------------------
  // Litmus instances run side by side, one per scope pair, and keep their
  // state here by instance number. Thread tasks hold no fork of their own
  // because Verilator shares the locals of a task that forks among its
  // concurrent calls.
  longint litmus_x[int];
  longint litmus_y[int];
  int litmus_sm[int][4];
  byte unsigned litmus_result[int][4];

  function automatic byte unsigned new_value(longint addr);
    return ~mem_default(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // APB request queue
  // ---------------------------------------------------------------------------
  // The one APB requester of a testbench serves these in order
  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } seq_apb_req_t;

  seq_apb_req_t seq_apb_queue[$];
  logic [APB_DATA_W-1:0] seq_apb_rdata[int];
  bit seq_apb_slverr[int];
  int seq_apb_issued;
  int seq_apb_served;

  // ---------------------------------------------------------------------------
  // Blocking test steps
  // ---------------------------------------------------------------------------
  // Copy of the testbench clock, toggled in the same statement group
  bit seq_clk;

  // Every task that tests call at many places has its body here. A module
  // task is inlined at each call with every task it calls, and a class
  // method never is.
  class pbl_tb_seq;
    static task wait_cycles(int count);
      repeat (count) @(posedge seq_clk);
    endtask

    static task wait_done(int id);
      while (id >= 0 && !ops[id].done) @(posedge seq_clk);
    endtask

    static task run_op(int sm, sm_req_t req, output int id);
      id = push_req(sm, req);
      wait_done(id);
    endtask

    static task load(int sm, int warp, longint addr, logic [NUM_SECTOR-1:0] sectors, scope_e scope,
                     output logic [LINE_W-1:0] data);
      int id;
      run_op(sm, load_req(warp, addr, sectors, scope), id);
      data = ops[id].rsp.data;
    endtask

    static task store(int sm, int warp, longint addr, logic [LINE_BYTES-1:0] bytes,
                      logic [LINE_W-1:0] data, scope_e scope);
      int id;
      run_op(sm, store_req(warp, addr, bytes, data, scope), id);
    endtask

    static task fence(int sm, int warp, scope_e scope, fence_e kind);
      int id;
      run_op(sm, fence_req(warp, scope, kind), id);
    endtask

    // Byte store: the byte lands at its line offset
    static task store_byte(int sm, int warp, longint addr, byte unsigned value, scope_e scope);
      logic [LINE_BYTES-1:0] bytes;
      logic [    LINE_W-1:0] data;
      int                    offset;
      offset            = int'(addr & (LINE_BYTES - 1));
      bytes             = '0;
      data              = '0;
      bytes[offset]     = 1'b1;
      data[offset*8+:8] = value;
      store(sm, warp, addr, bytes, data, scope);
    endtask

    static task load_byte(int sm, int warp, longint addr, scope_e scope,
                          output byte unsigned value);
      logic [LINE_W-1:0] data;
      int                offset;
      offset = int'(addr & (LINE_BYTES - 1));
      load(sm, warp, addr, 4'b1 << (offset / SECTOR_BYTES), scope, data);
      value = data[offset*8+:8];
    endtask

    // A load that brings the line into the L1 of the SM half of the time
    static task warm(int sm, int warp, longint addr);
      byte unsigned value;
      if ($urandom_range(1) == 1) load_byte(sm, warp, addr, SCOPE_CTA, value);
    endtask

    // One thread of one instance; scope_a and scope_b are the pair under test
    static task litmus_thread(string name, int inst, int thread, scope_e scope_a, scope_e scope_b,
                              int warp);
      longint x;
      longint y;
      int     sm;
      x  = litmus_x[inst];
      y  = litmus_y[inst];
      sm = litmus_sm[inst][thread];
      case (name)
        // MP: st x; rel; st y  ||  ld y; acq; ld x
        "mp": begin
          if (thread == 0) begin
            warm(sm, warp, x);
            wait_cycles($urandom_range(20));
            store_byte(sm, warp, x, new_value(x), scope_a);
            fence(sm, warp, scope_a, FENCE_REL);
            store_byte(sm, warp, y, new_value(y), scope_a);
          end else begin
            warm(sm, warp, x);
            warm(sm, warp, y);
            wait_cycles($urandom_range(60));
            load_byte(sm, warp, y, scope_b, litmus_result[inst][0]);
            fence(sm, warp, scope_b, FENCE_ACQ);
            load_byte(sm, warp, x, scope_b, litmus_result[inst][1]);
          end
        end

        // SB: st x; rel; acq; ld y  ||  st y; rel; acq; ld x
        "sb": begin
          scope_e scope;
          longint mine;
          longint other;
          scope = (thread == 0) ? scope_a : scope_b;
          mine  = (thread == 0) ? x : y;
          other = (thread == 0) ? y : x;
          warm(sm, warp, other);
          wait_cycles($urandom_range(20));
          store_byte(sm, warp, mine, new_value(mine), scope);
          fence(sm, warp, scope, FENCE_REL);
          fence(sm, warp, scope, FENCE_ACQ);
          load_byte(sm, warp, other, scope, litmus_result[inst][thread]);
        end

        // WRC: st x  ||  ld x; rel; st y  ||  ld y; acq; ld x
        "wrc": begin
          if (thread == 0) begin
            wait_cycles($urandom_range(20));
            store_byte(sm, warp, x, new_value(x), SCOPE_GPU);
          end else if (thread == 1) begin
            warm(sm, warp, x);
            wait_cycles($urandom_range(40));
            load_byte(sm, warp, x, scope_a, litmus_result[inst][0]);
            fence(sm, warp, scope_a, FENCE_REL);
            store_byte(sm, warp, y, new_value(y), scope_a);
          end else begin
            warm(sm, warp, x);
            wait_cycles($urandom_range(80));
            load_byte(sm, warp, y, scope_b, litmus_result[inst][1]);
            fence(sm, warp, scope_b, FENCE_ACQ);
            load_byte(sm, warp, x, scope_b, litmus_result[inst][2]);
          end
        end

        // IRIW: st x  ||  st y  ||  ld x; acq; ld y  ||  ld y; acq; ld x
        "iriw": begin
          if (thread < 2) begin
            wait_cycles($urandom_range(30));
            store_byte(sm, warp, thread == 0 ? x : y, new_value(thread == 0 ? x : y), SCOPE_GPU);
          end else begin
            scope_e scope;
            longint first;
            longint second;
            scope  = (thread == 2) ? scope_a : scope_b;
            first  = (thread == 2) ? x : y;
            second = (thread == 2) ? y : x;
            warm(sm, warp, second);
            wait_cycles($urandom_range(30));
            load_byte(sm, warp, first, scope, litmus_result[inst][2*(thread-2)]);
            fence(sm, warp, scope, FENCE_ACQ);
            load_byte(sm, warp, second, scope, litmus_result[inst][2*(thread-2)+1]);
          end
        end

        // CoRR: st x  ||  ld x; ld x
        default: begin
          if (thread == 0) begin
            wait_cycles($urandom_range(30));
            store_byte(sm, warp, x, new_value(x), SCOPE_GPU);
          end else begin
            warm(sm, warp, x);
            wait_cycles($urandom_range(30));
            load_byte(sm, warp, x, scope_a, litmus_result[inst][0]);
            load_byte(sm, warp, x, scope_b, litmus_result[inst][1]);
          end
        end
      endcase
    endtask

    static task random_worker(int sm, int warp, int count, int depth, int fence_pct);
      int live[$];
      for (int k = 0; k < count; k++) begin
        longint addr;
        int     pick;
        addr = rand_lines[$urandom_range(rand_lines.size()-1)];
        pick = $urandom_range(99);
        if (pick < fence_pct) begin
          int id;
          foreach (live[j]) wait_done(live[j]);
          live.delete();
          run_op(sm, fence_req(warp, random_scope(), fence_e'($urandom_range(1))), id);
          continue;
        end
        while (live.size() >= depth) begin
          wait_done(live[0]);
          void'(live.pop_front());
        end
        if (pick < 55)
          live.push_back(
              push_req(sm, load_req(warp, addr, NUM_SECTOR'($urandom_range(15, 1)), random_scope())
              ));
        else
          live.push_back(
              push_req(sm, store_req(warp, addr, random_byte_mask(), random_line(), random_scope())
              ));
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(4));
      end
      foreach (live[j]) wait_done(live[j]);
    endtask

    static task quiesce(int num_sm);
      bit busy;
      do begin
        @(posedge seq_clk);
        busy = 0;
        for (int sm = 0; sm < num_sm; sm++) busy |= outstanding(sm) != 0;
      end while (busy);
    endtask

    // The requester takes the transfer at its next clock edge, as a call of
    // its own transfer task would
    static task apb_transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                             output logic [APB_DATA_W-1:0] rdata, output bit slverr);
      int ticket;
      ticket = seq_apb_issued;
      seq_apb_queue.push_back('{write: write, addr: addr, wdata: wdata});
      seq_apb_issued++;
      wait (seq_apb_served > ticket);
      rdata  = seq_apb_rdata[ticket];
      slverr = seq_apb_slverr[ticket];
      seq_apb_rdata.delete(ticket);
      seq_apb_slverr.delete(ticket);
    endtask

    static task apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, bit expect_err);
      logic [APB_DATA_W-1:0] unused;
      bit                    slverr;
      apb_transfer(1, addr, data, unused, slverr);
      if (slverr != expect_err)
        tb_error($sformatf("APB write 0x%03x: PSLVERR %0d, expected %0d", addr, slverr, expect_err
                 ));
    endtask

    static task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                         input bit expect_err);
      bit slverr;
      apb_transfer(0, addr, '0, data, slverr);
      if (slverr != expect_err)
        tb_error($sformatf("APB read 0x%03x: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    endtask

    static task expect_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value,
                           logic [APB_DATA_W-1:0] mask);
      logic [APB_DATA_W-1:0] data;
      apb_read(addr, data, 0);
      if ((data & mask) != (value & mask))
        tb_error(
            $sformatf(
            "register 0x%03x reads %08x, expected %08x under mask %08x", addr, data, value, mask));
    endtask
  endclass

endpackage

// =============================================================================
// Register map, configuration and sequencer steps of the top-level tests
// =============================================================================
package pbl_top_cfg_pkg;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers and status fields
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_PART = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SM_PART0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CARVEOUT0 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CARVEOUT1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_WAY_MASK = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_QUOTA = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_BUCKET = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_LO = 12'h0c0;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_HI = 12'h0c8;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h0d0;
  localparam logic [APB_ADDR_W-1:0] REG_MEM_ADDR_LO = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_MEM_INFO = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_COUNT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_MISS_COUNT = 12'h204;
  localparam logic [APB_ADDR_W-1:0] LIVE_OFFSET = 12'h400;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5042_4c32;

  localparam int STATUS_BUSY_BIT = 1;
  localparam int STATUS_HOST_HOLD_BIT = 2;
  localparam int STATUS_HOST_IDLE_BIT = 3;
  localparam int STATUS_STEP_LSB = 4;
  localparam int STATUS_STEP_W = 4;
  localparam int STATUS_CODE_LSB = 8;
  localparam int STATUS_CODE_W = 4;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_MAINT_DONE = 5;
  localparam int IRQ_REJECT = 6;

  // Outcome codes of COMMIT and MAINT_CMD
  localparam int COMMIT_OK = 0;
  localparam int COMMIT_BUSY = 1;
  localparam int WAY_OVERLAP = 2;
  localparam int EMPTY_MASK = 3;
  localparam int QUOTA_RANGE = 4;
  localparam int QUOTA_ZERO = 5;
  localparam int BUCKET_SLICE = 6;
  localparam int CARVEOUT_CODE = 7;
  localparam int MAINT_BUSY = 8;
  localparam int MAINT_SEL = 9;
  localparam int HOST_EMPTY = 10;

  // ---------------------------------------------------------------------------
  // Configuration as written to the shadow registers and as committed
  // ---------------------------------------------------------------------------
  int cfg_way_mask[NUM_PART];
  int cfg_quota[NUM_PART];
  int cfg_sm_part[MAX_SM];
  int cfg_carve[MAX_SM];
  int cfg_bucket[NUM_BUCKET];
  int cfg_host_part;
  int live_way_mask[NUM_PART];
  int live_sm_part[MAX_SM];

  longint commit_started;
  longint commit_count;

  // Model state follows a commit that was accepted
  function automatic void cfg_make_live();
    foreach (cfg_bucket[b]) bucket_slice[b] = cfg_bucket[b];
    bucket_table_set = 1;
    foreach (cfg_sm_part[sm]) begin
      smem_ways[sm]    = 2 * cfg_carve[sm];
      live_sm_part[sm] = cfg_sm_part[sm];
    end
    foreach (cfg_way_mask[p]) live_way_mask[p] = cfg_way_mask[p];
  endfunction

  function automatic logic [APB_DATA_W-1:0] maint_cmd_word(maint_sel_e sel, maint_act_e act,
                                                           int part);
    logic [APB_DATA_W-1:0] word;
    word       = '0;
    word[2:0]  = 3'(sel);
    word[4]    = 1'(act);
    word[10:8] = 3'(part);
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer and maintenance steps
  // ---------------------------------------------------------------------------
  class pbl_top_cfg;
    static task write_shadow();
      logic [APB_DATA_W-1:0] word;
      pbl_tb_seq::apb_write(REG_HOST_PART, APB_DATA_W'(cfg_host_part), 0);
      for (int r = 0; r < 2; r++) begin
        word = '0;
        for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(cfg_carve[8*r+k]);
        pbl_tb_seq::apb_write(REG_CARVEOUT0 + 4 * r, word, 0);
      end
      for (int r = 0; r < 2; r++) begin
        word = '0;
        for (int k = 0; k < 8; k++) word[4*k+:3] = 3'(cfg_sm_part[8*r+k]);
        pbl_tb_seq::apb_write(REG_SM_PART0 + 4 * r, word, 0);
      end
      for (int p = 0; p < NUM_PART; p++) begin
        pbl_tb_seq::apb_write(REG_WAY_MASK + 4 * p, APB_DATA_W'(cfg_way_mask[p]), 0);
        pbl_tb_seq::apb_write(REG_QUOTA + 4 * p, APB_DATA_W'(cfg_quota[p]), 0);
      end
      for (int r = 0; r < 8; r++) begin
        word = '0;
        for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(cfg_bucket[8*r+k]);
        pbl_tb_seq::apb_write(REG_BUCKET + 4 * r, word, 0);
      end
    endtask

    static task commit(output int code, output longint took, input bit wait_idle);
      logic [APB_DATA_W-1:0] status;
      commit_started = cycle;
      pbl_tb_seq::apb_write(REG_COMMIT, 32'h1, 0);
      code = -1;
      took = 0;
      if (!wait_idle) return;
      do begin
        pbl_tb_seq::apb_read(REG_STATUS, status, 0);
      end while (status[STATUS_BUSY_BIT] && cycle - commit_started < 200000);
      took = cycle - commit_started;
      if (status[STATUS_BUSY_BIT]) tb_error("commit still busy after 200,000 cycles");
      code = int'(status[STATUS_CODE_LSB+:STATUS_CODE_W]);
      if (code == COMMIT_OK) begin
        cfg_make_live();
        commit_count++;
      end
    endtask

    static task apply(string what);
      int     code;
      longint took;
      write_shadow();
      commit(code, took, 1);
      if (code != COMMIT_OK) tb_error($sformatf("commit (%s) rejected with code %0d", what, code));
      else $display("[%0d] commit (%s) done in %0d cycles", cycle, what, took);
    endtask

    static task maint_run(maint_sel_e sel, maint_act_e act, int part, longint lo, longint hi,
                          string what);
      logic   [APB_DATA_W-1:0] status;
      longint                  start;
      pbl_tb_seq::apb_write(REG_MAINT_LO, APB_DATA_W'(lo & 64'hffff_ff80), 0);
      pbl_tb_seq::apb_write(REG_MAINT_LO + 4, APB_DATA_W'((lo >> 32) & 64'hff), 0);
      pbl_tb_seq::apb_write(REG_MAINT_HI, APB_DATA_W'(hi & 64'hffff_ff80), 0);
      pbl_tb_seq::apb_write(REG_MAINT_HI + 4, APB_DATA_W'((hi >> 32) & 64'hff), 0);
      start = cycle;
      pbl_tb_seq::apb_write(REG_MAINT_CMD, maint_cmd_word(sel, act, part), 0);
      pbl_tb_seq::apb_read(REG_STATUS, status, 0);
      if (status[STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_OK) begin
        tb_error(
            $sformatf(
            "maintenance (%s) rejected with code %0d", what, status[STATUS_CODE_LSB+:STATUS_CODE_W]
            ));
        return;
      end
      while (status[STATUS_BUSY_BIT] && cycle - start < 400000)
        pbl_tb_seq::apb_read(REG_STATUS, status, 0);
      if (status[STATUS_BUSY_BIT]) tb_error($sformatf("maintenance (%s) still busy", what));
      else $display("[%0d] maintenance %s done in %0d cycles", cycle, what, cycle - start);
    endtask

    // Pushes one request per line from the given SMs, at most depth
    // outstanding per SM, and waits for all. A sparse write stores one random
    // byte of each sector, which dirties every sector as a whole-line write does.
    static task sweep(longint lines[$], int first_sm, int num_sms, bit write, bit sparse);
      int ids[$];
      foreach (lines[k]) begin
        int                    sm;
        logic [LINE_BYTES-1:0] mask;
        sm   = first_sm + k % num_sms;
        mask = '1;
        if (sparse) begin
          mask = '0;
          for (int s = 0; s < NUM_SECTOR; s++)
          mask[s*SECTOR_BYTES+$urandom_range(SECTOR_BYTES-1)] = 1'b1;
        end
        while (outstanding(sm) >= 32) @(posedge seq_clk);
        if (write)
          ids.push_back(push_req(sm, store_req(k % 32, lines[k], mask, random_line(), SCOPE_GPU)));
        else ids.push_back(push_req(sm, load_req(k % 32, lines[k], 4'hf, SCOPE_GPU)));
      end
      foreach (ids[k]) pbl_tb_seq::wait_done(ids[k]);
    endtask
  endclass

endpackage
