// =============================================================================
// pbl_top_host_tests.svh
// System-port tests of both variants, included in module tb
// =============================================================================

// ===========================================================================
// Host requests, variant D
// ===========================================================================
function automatic host_txn new_host_txn(bit write, int id, longint addr, int len, logic [2:0] size,
                                         logic [1:0] burst);
  host_txn txn;
  txn        = new();
  txn.write  = write;
  txn.id     = 8'(id);
  txn.thread = id;
  txn.addr   = addr;
  txn.len    = len;
  txn.size   = size;
  txn.burst  = burst;
  return txn;
endfunction

function automatic logic [AXI_STRB_W-1:0] random_strobe(logic [AXI_STRB_W-1:0] lanes);
  case ($urandom_range(
      5
  ))
    0: return lanes;
    1: return lanes & {$urandom()};
    2: return lanes & (AXI_STRB_W'(1) << $urandom_range(AXI_STRB_W - 1));
    3: return '0;
    default: return {$urandom()};
  endcase
endfunction

// A random burst of any type and size that stays inside [base, limit)
function automatic host_txn random_host_txn(bit write, int id, longint base, longint limit);
  host_txn       txn;
  logic    [1:0] burst;
  logic    [2:0] size;
  int            len;
  longint        bytes;
  longint        addr;
  bytes = 0;
  case ($urandom_range(
      3
  ))
    0: burst = AXI_BURST_WRAP;
    1: burst = AXI_BURST_FIXED;
    default: burst = AXI_BURST_INCR;
  endcase
  size = 3'($urandom_range(5));
  case (burst)
    AXI_BURST_WRAP:  len = (2 << $urandom_range(3)) - 1;
    AXI_BURST_FIXED: len = $urandom_range(3);
    default:         len = $urandom_range(15);
  endcase
  bytes = longint'(len + 1) << size;
  if (burst == AXI_BURST_FIXED) bytes = longint'(1) << size;
  while (bytes > limit - base) begin
    if (burst == AXI_BURST_WRAP && len > 1) len = (len + 1) / 2 - 1;
    else if (burst == AXI_BURST_INCR && len > 0) len = len / 2;
    else size--;
    bytes = (burst == AXI_BURST_FIXED) ? longint'(1) << size : longint'(len + 1) << size;
  end

  // Aligned for WRAP; INCR and FIXED may start anywhere in their first beat
  addr = base + (longint'($urandom()) % ((limit - base) - bytes + 1));
  if (burst == AXI_BURST_WRAP || $urandom_range(1) == 0) addr &= ~((longint'(1) << size) - 1);
  if (burst == AXI_BURST_INCR) begin
    // Keep the burst in one 4 KiB page
    while ((addr & 64'hfff) + bytes > 4096) addr -= longint'(1) << size;
  end
  if (addr < base) addr = base;
  txn = new_host_txn(write, id, addr, len, size, burst);
  if (write) begin
    for (int beat = 0; beat <= len; beat++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int w = 0; w < AXI_DATA_W / 32; w++) data[w*32+:32] = $urandom();
      txn.data.push_back(data);
      txn.strb.push_back(random_strobe(axi_beat_lanes(addr, len, size, burst, beat)));
    end
  end
  return txn;
endfunction

task automatic host_run(host_txn txn);
  wait_host(u_host.issue(txn));
endtask

task automatic wait_host(int handle);
  u_host.wait_txn(handle);
endtask

// One byte written by a single-beat burst, waiting for its B
task automatic host_write_byte(int thread, longint addr, byte unsigned value);
  host_txn                  txn;
  logic    [AXI_DATA_W-1:0] data;
  txn = new_host_txn(1, thread, addr, 0, 3'd0, AXI_BURST_INCR);
  data = '0;
  data[(addr%AXI_STRB_W)*8+:8] = value;
  txn.data.push_back(data);
  txn.strb.push_back(AXI_STRB_W'(1) << (addr % AXI_STRB_W));
  host_run(txn);
endtask

task automatic host_read_byte_d(int thread, longint addr, output byte unsigned value);
  host_txn txn;
  txn = new_host_txn(0, thread, addr, 0, 3'd0, AXI_BURST_INCR);
  host_run(txn);
  value = txn.data.size() != 0 ? txn.data[0][(addr%AXI_STRB_W)*8+:8] : 8'd0;
endtask

task automatic host_read_lines(int thread, longint lines[$]);
  int handles[$];
  foreach (lines[k])
    handles.push_back(u_host.issue(new_host_txn(0, thread, lines[k], 3, 3'd5, AXI_BURST_INCR)));
  foreach (handles[k]) wait_host(handles[k]);
endtask

task automatic host_quiesce();
  while (u_host.outstanding_txns() != 0) @(posedge clk);
endtask

// ===========================================================================
// Host agent of variant I: direct accesses to host memory
// ===========================================================================
task automatic agent_write(int thread, longint addr, logic [LINE_BYTES-1:0] mask,
                           logic [LINE_W-1:0] data);
  pbl_host_agent_pkg::pbl_host_agent::write(thread, addr, mask, data);
endtask

task automatic agent_write_byte(int thread, longint addr, byte unsigned value);
  pbl_host_agent_pkg::pbl_host_agent::write_byte(thread, addr, value);
endtask

task automatic agent_read_byte(int thread, longint addr, output byte unsigned value);
  pbl_host_agent_pkg::pbl_host_agent::read_byte(thread, addr, value);
endtask

task automatic agent_rmw(int thread, longint addr, int bytes, bit fp, logic [63:0] operand,
                         output logic [63:0] old_value);
  pbl_host_agent_pkg::pbl_host_agent::rmw(thread, addr, bytes, fp, operand, old_value);
endtask

// ===========================================================================
// Host and SM traffic on the same lines
// ===========================================================================
bit host_stop;

task automatic host_random_worker(int id, longint base, longint limit, int count);
  int live[$];
  for (int k = 0; k < count && !host_stop; k++) begin
    while (live.size() >= 3) begin
      wait_host(live[0]);
      void'(live.pop_front());
    end
    live.push_back(u_host.issue(random_host_txn($urandom_range(1), id, base, limit)));
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(20));
  end
  foreach (live[k]) wait_host(live[k]);
endtask

task automatic agent_random_worker(int thread, int count);
  for (int k = 0; k < count && !host_stop; k++) begin
    longint addr;
    addr = rand_lines[$urandom_range(rand_lines.size()-1)] + $urandom_range(LINE_BYTES - 1);
    if ($urandom_range(1) == 0) agent_write_byte(thread, addr, 8'($urandom()));
    else begin
      byte unsigned value;
      agent_read_byte(thread, addr, value);
    end
    wait_cycles($urandom_range(30, 1));
  end
endtask

task automatic test_host_rand();
  longint base;
  int     lines;
  lines = 8;
  rand_lines.delete();
  base = alloc_lines(lines);
  for (int k = 0; k < lines; k++) begin
    rand_lines.push_back(base + k * LINE_BYTES);
    if (VARIANT != 0) hc_line[base+k*LINE_BYTES] = 1;
  end
  host_stall_pct = 20;
  host_stop      = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 0, 120, 4, 4);
    join_none
  end
  for (int id = 0; id < 4; id++) begin
    fork
      automatic int fork_id = id;
      if (VARIANT == 0) host_random_worker(fork_id, base, base + lines * LINE_BYTES, 60);
      else agent_random_worker(fork_id, 150);
    join_none
  end
  wait fork;
  quiesce();

  // Final values: SM read-back, host read-back, and in I the host memory
  // itself, which write-through keeps current
  read_back();
  quiesce();
  if (VARIANT == 0) begin
    host_read_lines(9, rand_lines);
    $display("host: %0d bursts, %0d bytes written, %0d bytes read and checked",
             u_host.host_txn_count, u_host.host_bytes_written, u_host.host_bytes_read);
  end else begin
    void'(check_image(base, lines * LINE_BYTES, 1, "host memory after traffic"));
    $display("system port: %0d ReadOnce, %0d WriteUnique", sys_reads_once, sys_writes_unique);
  end
endtask

// ===========================================================================
// Message passing between the host and the SMs at system scope
// ===========================================================================
// Instance state lives here, because Verilator shares the locals of a task
// that forks among its concurrent calls; the thread task does not fork
longint hmp_x[6];
longint hmp_y[6];
byte unsigned hmp_flag[6];
byte unsigned hmp_data[6];

// Instances 0 to 2 pass from the host to an SM, 3 to 5 from an SM to the
// host; role 0 writes, role 1 reads
task automatic host_mp_thread(int inst, int role, int sm, int warp, scope_e scope);
  longint x;
  longint y;
  x = hmp_x[inst];
  y = hmp_y[inst];
  if (inst < 3 && role == 0) begin
    // The agent of variant I writes host memory at once, so its writes are
    // spread over a ReadOnce round trip to land after the warming fill in
    // some rounds and leave a stale copy in L2
    wait_cycles($urandom_range(VARIANT == 0 ? 40 : 400));
    if (VARIANT == 0) begin
      host_write_byte(inst, x, new_value(x));
      host_fence(inst, FENCE_REL);
      host_write_byte(inst, y, new_value(y));
    end else begin
      agent_write_byte(inst, x, new_value(x));
      wait_cycles($urandom_range(4));
      host_fence(inst, FENCE_REL);
      agent_write_byte(inst, y, new_value(y));
    end
  end else if (inst < 3) begin
    warm(sm, warp, x);
    wait_cycles($urandom_range(80));
    load_byte(sm, warp, y, scope, hmp_flag[inst]);
    fence(sm, warp, scope, FENCE_ACQ);
    load_byte(sm, warp, x, scope, hmp_data[inst]);
  end else if (role == 0) begin
    wait_cycles($urandom_range(40));
    store_byte(sm, warp, x, new_value(x), scope);
    fence(sm, warp, scope, FENCE_REL);
    store_byte(sm, warp, y, new_value(y), scope);
  end else begin
    // The agent of variant I reads at once and the SM's stores are written
    // through, so its reads are spread past two write-through round trips
    wait_cycles($urandom_range(VARIANT == 0 ? 120 : 600));
    if (VARIANT == 0) begin
      host_read_byte_d(inst, y, hmp_flag[inst]);
      host_fence(inst, FENCE_ACQ);
      host_read_byte_d(inst, x, hmp_data[inst]);
    end else begin
      agent_read_byte(inst, y, hmp_flag[inst]);
      host_fence(inst, FENCE_ACQ);
      wait_cycles($urandom_range(4));
      agent_read_byte(inst, x, hmp_data[inst]);
    end
  end
endtask

// Three instances per direction run side by side, one per SM scope, with
// background SM traffic on other lines
task automatic test_host_mp(int rounds);
  longint background;
  background = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) rand_lines.push_back(background + k * LINE_BYTES);
  for (int round = 0; round < rounds; round++) begin
    for (int inst = 0; inst < 6; inst++) begin
      hmp_x[inst] = alloc_lines(1) + $urandom_range(LINE_BYTES - 1);
      hmp_y[inst] = alloc_lines(1) + $urandom_range(LINE_BYTES - 1);
      if (VARIANT != 0) begin
        hc_line[line_base(PA_W'(hmp_x[inst]))] = 1;
        hc_line[line_base(PA_W'(hmp_y[inst]))] = 1;
      end
      for (int role = 0; role < 2; role++) begin
        fork
          automatic int fork_inst = inst;
          automatic int fork_role = role;
          automatic int fork_sm = (round + inst) % NUM_SM;
          automatic scope_e fork_scope = scope_e'(inst % 3);
          host_mp_thread(fork_inst, fork_role, fork_sm, 10 + 2 * fork_inst + fork_role, fork_scope);
        join_none
      end
    end
    fork
      random_worker(round % NUM_SM, 40, 6, 2, 0);
    join_none
    wait fork;
    for (int inst = 0; inst < 6; inst++) begin
      string  outcome;
      scope_e scope;
      bit     ordered;
      scope = scope_e'(inst % 3);

      // A GPU acquire keeps the host-coherent copies in the L2 of variant I,
      // so only host-to-SM passing at GPU scope there may read old data
      ordered = scope == SCOPE_SYS || (scope == SCOPE_GPU && !(VARIANT != 0 && inst < 3));
      outcome = $sformatf(
          "%0d%0d",
          hmp_flag[inst] == new_value(
              hmp_y[inst]
          ),
          hmp_data[inst] == new_value(
              hmp_x[inst]
          )
      );
      record($sformatf("%s mp %s", inst < 3 ? "host-to-sm" : "sm-to-host", scope_text(scope)),
             outcome, outcome == "10" && ordered);
    end
  end
  quiesce();
  print_litmus();
endtask

// ===========================================================================
// Host write to a line with partial dirty bytes in L2 (D)
// ===========================================================================
task automatic test_host_partial();
  for (int round = 0; round < 24; round++) begin
    longint                   line;
    logic    [LINE_BYTES-1:0] sm_mask;
    logic    [    LINE_W-1:0] sm_data;
    logic    [    LINE_W-1:0] rdata;
    host_txn                  txn;
    line    = alloc_lines(1);
    sm_mask = random_byte_mask();
    sm_data = random_line();

    // Partial dirty bytes in L2, no fill
    store(round % NUM_SM, 0, line, sm_mask, sm_data, SCOPE_GPU);

    // Host write over part of them, any burst, with its B awaited or not
    txn = random_host_txn(1, round % 8, line, line + LINE_BYTES);
    if (round % 2 == 0) host_run(txn);
    else void'(u_host.issue(txn));
    if (round % 3 == 0)
      store(round % NUM_SM, 0, line, random_byte_mask(), random_line(), SCOPE_GPU);
    host_quiesce();

    // Both sides read the merged line
    load((round + 1) % NUM_SM, 1, line, 4'hf, SCOPE_GPU, rdata);
    host_read_lines(9, '{line});

    // A later eviction writes back exactly the merged bytes
    if (round % 4 == 3) begin
      test_evict_set(line);
      void'(check_image(line, LINE_BYTES, 0, "line after host merge and eviction"));
    end
  end
  quiesce();
endtask

// Loads 32 lines of the same set and slice from far memory, so the line
// leaves its 16 ways
task automatic test_evict_set(longint line);
  int     ids    [$];
  longint stride;
  longint other;
  int     found;
  stride = longint'(SLICE_SETS) * LINE_BYTES;
  other  = line + (longint'(1) << 34);
  found  = 0;
  while (found < 32) begin
    other += stride;
    if (slice_of_line(other, NUM_SLICE) != slice_of_line(line, NUM_SLICE)) continue;
    ids.push_back(push_req(0, load_req(2 + found, other, 4'hf, SCOPE_GPU)));
    found++;
  end
  foreach (ids[k]) wait_done(ids[k]);
endtask

// ===========================================================================
// Error responses
// ===========================================================================
task automatic test_host_err();
  longint              base;
  logic   [LINE_W-1:0] rdata;
  int                  id;
  base = alloc_lines(8);
  if (VARIANT == 0) begin
    err_ranges.push_back('{base: base, limit: base + 2 * LINE_BYTES, resp: AXI_RESP_SLVERR});
    err_ranges.push_back('{base: base + 2 * LINE_BYTES, limit: base + 4 * LINE_BYTES,
                         resp: AXI_RESP_DECERR});

    // A host read of a line whose memory read fails answers SLVERR
    for (int k = 0; k < 4; k++) begin
      host_txn txn;
      txn = new_host_txn(0, k, base + k * LINE_BYTES, 3, 3'd5, AXI_BURST_INCR);
      host_run(txn);
      if (txn.resp.size() == 0 || txn.resp[0] != AXI_RESP_SLVERR)
        tb_error($sformatf(
                 "host read of a failing line 0x%010x answered %0d",
                 txn.addr,
                 txn.resp.size() ? txn.resp[0] : 2'bxx
                 ));
    end

    // Exclusive accesses answer OKAY, and good lines still work
    begin
      host_txn txn;
      txn = random_host_txn(1, 5, base + 4 * LINE_BYTES, base + 6 * LINE_BYTES);
      txn.lock = 1;
      host_run(txn);
      txn = new_host_txn(0, 5, base + 4 * LINE_BYTES, 3, 3'd5, AXI_BURST_INCR);
      txn.lock = 1;
      host_run(txn);
    end
    load(0, 0, base + 4 * LINE_BYTES, 4'hf, SCOPE_GPU, rdata);
  end else begin
    for (int k = 0; k < 8; k++) hc_line[base+k*LINE_BYTES] = 1;
    host_err_ranges.push_back('{base: base, limit: base + 2 * LINE_BYTES, resp: AXI_RESP_SLVERR
                              });
    host_err_ranges.push_back('{base: base + 2 * LINE_BYTES, limit: base + 4 * LINE_BYTES,
                              resp: AXI_RESP_DECERR});

    // ReadOnce errors answer ERR_DATA and leave nothing installed, so the
    // second pass over the four failing lines fails again
    for (int k = 0; k < 8; k++) begin
      run_op(0, load_req(0, base + k % 4 * LINE_BYTES, 4'hf, SCOPE_SYS), id);
      if (ops[id].rsp.err != ERR_DATA)
        tb_error($sformatf("hc load of a failing host line answered err %0d", ops[id].rsp.err));
      run_op(1 % NUM_SM, atomic_req(1, base + k % 4 * LINE_BYTES + 8, AMO_ADD, 1, 1, 0, SCOPE_SYS),
             id);
      if (ops[id].rsp.err != ERR_DATA)
        tb_error($sformatf("hc atomic on a failing host line answered err %0d", ops[id].rsp.err));
    end

    // A write-through answered with an error returns ERR_DATA and logs a
    // memory write error
    u_apb.write(REG_MEM_INFO, 32'h0);
    u_apb.write(REG_IRQ_STATUS, 32'hf);
    run_op(0, store_req(2, base + LINE_BYTES, random_byte_mask(), random_line(), SCOPE_SYS), id);
    if (ops[id].rsp.err != ERR_DATA)
      tb_error($sformatf("hc store answered with a B error returned err %0d", ops[id].rsp.err));
    expect_reg(REG_IRQ_STATUS, 32'h8, 32'h8);
    expect_reg(REG_MEM_INFO, 32'h3, 32'h3);

    // Lines outside the error ranges still work
    load(0, 0, base + 5 * LINE_BYTES, 4'hf, SCOPE_SYS, rdata);
    store(0, 0, base + 6 * LINE_BYTES, '1, random_line(), SCOPE_SYS);
    load(1 % NUM_SM, 0, base + 6 * LINE_BYTES, 4'hf, SCOPE_SYS, rdata);
  end
  quiesce();
  begin
    logic [APB_DATA_W-1:0] status;
    u_apb.read(REG_IRQ_STATUS, status);
    $display("IRQ_STATUS after the host errors: %08x", status);
  end
endtask

// ===========================================================================
// Variant I: SYS acquire racing a host-coherent fill
// ===========================================================================
// The host writes the line while an SM's ReadOnce of it is in flight, and
// a SYS acquire arrives at a swept offset; loads after the acquire must
// see the host write, which the model requires
task automatic test_sys_acq_fill();
  for (int round = 0; round < 40; round++) begin
    longint       addr;
    int           sm;
    int           load_id;
    byte unsigned value;
    addr = alloc_lines(1) + $urandom_range(LINE_BYTES - 1);
    hc_line[line_base(PA_W'(addr))] = 1;
    sm = round % NUM_SM;
    host_lat_min = 150;
    host_lat_max = 300;
    load_id = push_req(sm, load_req(0, addr, 4'hf, SCOPE_SYS));
    wait_cycles(2 + round * 5 % 200);
    agent_write_byte(0, addr, 8'(round + 1));
    wait_cycles(round % 3);
    fence(sm, 1, SCOPE_SYS, FENCE_ACQ);
    load_byte(sm, 1, addr, SCOPE_SYS, value);
    load_byte((sm + 1) % NUM_SM, 2, addr, SCOPE_CTA, value);
    wait_done(load_id);
    if (value != 8'(round + 1) && ops[load_id].done)
      $display("round %0d: CTA load of another SM read %02x (allowed)", round, value);
  end
  host_lat_min = 40;
  host_lat_max = 200;
  quiesce();
endtask

// ===========================================================================
// Variant I: AXI5 atomics on host-coherent words under host contention
// ===========================================================================
typedef struct {
  amo_op_e     op;
  logic [31:0] old_value;
  logic [31:0] operand;
  logic [31:0] new_value;
} fp_vector_t;

fp_vector_t fp_vectors[$];

task automatic load_fp_vectors();
  int    file;
  string line;
  file = $fopen("dv/tests/cases/amo_fp_vectors.txt", "r");
  if (file == 0) begin
    tb_error("dv/tests/cases/amo_fp_vectors.txt not found");
    return;
  end
  while (!$feof(
      file
  )) begin
    string      name;
    fp_vector_t vector;
    int         count;
    void'($fgets(line, file));
    if (line.len() < 4 || line.substr(0, 0) == "#") continue;
    name  = "";
    count = $sscanf(line, "%s %h %h %h", name, vector.old_value, vector.operand, vector.new_value);
    if (count != 4) continue;
    vector.op = (name == "FADD32") ? AMO_FADD32 : AMO_FADD16X2;
    fp_vectors.push_back(vector);
  end
  $fclose(file);
endtask

bit agent_stop;

task automatic agent_hammer(int thread, longint line);
  while (!agent_stop) begin
    logic [63:0] old_value;
    agent_rmw(thread, line + 64 + 8 * $urandom_range(7), 8, 0, 64'($urandom()), old_value);
    wait_cycles($urandom_range(12, 1));
  end
endtask

int fp_vectors_run;
int fp_vectors_wrong;

// Vector v runs on SM v % NUM_SM, at word v % 16 of that SM's own line. A
// slice sends the atomics of one line one at a time, so streams that shared
// a line would run one after another.
task automatic fp_vector_stream(int sm, longint line);
  foreach (fp_vectors[v]) begin
    longint        addr;
    int            id;
    logic   [63:0] old_word;
    logic   [63:0] operand;
    logic   [31:0] returned;
    logic   [31:0] settled;
    // The special cases lead the file; a sample of the random ones follows
    if (v >= 16 && v % 8 != 0) continue;
    if (v % NUM_SM != sm) continue;
    addr = line + 4 * (v % 16);
    old_word = {32'd0, fp_vectors[v].old_value};
    operand = {32'd0, fp_vectors[v].operand};
    run_op(sm, atomic_req(1, addr, AMO_EXCH, 0, old_word, 0, SCOPE_SYS), id);
    run_op(sm, atomic_req(1, addr, fp_vectors[v].op, 0, operand, 0, SCOPE_SYS), id);
    returned = ops[id].rsp.data[31:0];
    run_op(sm, atomic_req(1, addr, AMO_OR, 0, 0, 0, SCOPE_SYS), id);
    settled = ops[id].rsp.data[31:0];
    fp_vectors_run++;
    if (returned != fp_vectors[v].old_value || settled != fp_vectors[v].new_value) begin
      if (fp_vectors_wrong++ == 0)
        tb_error($sformatf(
                 "%s %08x + %08x: add returned %08x, left %08x, softfloat gives %08x",
                 fp_vectors[v].op.name(),
                 fp_vectors[v].old_value,
                 fp_vectors[v].operand,
                 returned,
                 settled,
                 fp_vectors[v].new_value
                 ));
    end
  end
endtask

task automatic test_sys_atomic();
  longint        base;
  longint        fp_base;
  int            id;
  logic   [63:0] expect_word;
  logic   [63:0] operand;
  logic   [63:0] compare;
  base = alloc_lines(4);
  for (int k = 0; k < 4; k++) hc_line[base+k*LINE_BYTES] = 1;
  check_f32_add();

  // Every integer op at both widths, step by step, while the host agent
  // updates other words of the same lines
  agent_stop = 0;
  fork
    agent_hammer(3, base);
  join_none
  for (int width = 0; width < 2; width++) begin
    longint addr;
    addr = base + 8 * width;
    expect_word = 0;
    for (int k = 0; k < (width ? 8 : 4); k++) expect_word[k*8+:8] = mem_default(addr + k);
    for (int step = 0; step < 40; step++) begin
      amo_op_e op;
      op      = amo_op_e'(step % (int'(AMO_CAS) + 1));
      operand = {$urandom(), $urandom()};
      compare = ($urandom_range(1) == 1) ? expect_word : {$urandom(), $urandom()};
      run_op(step % NUM_SM, atomic_req(0, addr, op, width == 1, operand, compare, SCOPE_SYS), id);
      if (ops[id].rsp.err == ERR_NONE && ops[id].rsp.data[63:0] != expect_word)
        tb_error($sformatf(
                 "hc %s (%0d-bit) returned %016x, expected %016x",
                 op.name(),
                 width ? 64 : 32,
                 ops[id].rsp.data[63:0],
                 expect_word
                 ));
      expect_word = amo_apply(op, width == 1, expect_word, operand, compare);
    end
  end

  // fp32 and fp16x2 add against the softfloat vectors, one stream per SM
  load_fp_vectors();
  fp_base = alloc_lines(NUM_SM);
  for (int sm = 0; sm < NUM_SM; sm++) hc_line[fp_base+sm*LINE_BYTES] = 1;
  fp_vectors_run   = 0;
  fp_vectors_wrong = 0;
  fork
    begin
      for (int sm = 0; sm < NUM_SM; sm++) begin
        fork
          automatic int fork_sm = sm;
          fp_vector_stream(fork_sm, fp_base + fork_sm * LINE_BYTES);
        join_none
      end
      wait fork;
    end
  join
  $display("fp vectors: %0d of %0d run, %0d wrong", fp_vectors_run, fp_vectors.size(),
           fp_vectors_wrong);
  agent_stop = 1;
  wait fork;

  // Integer and fp32 add chains on one word shared with the host agent
  test_shared_chain(base + 2 * LINE_BYTES, 0);
  test_shared_chain(base + 3 * LINE_BYTES + 4, 1);
  quiesce();
  foreach (sys_atomics_done[name])
    $display("  system port %-20s %0d", name, sys_atomics_done[name]);
endtask

// SM adds and host agent adds to one word; the old values must chain into
// one order that covers every add exactly once
typedef struct {
  logic [63:0] old_value;
  logic [63:0] operand;
  bit          from_host;
} chain_link_t;

chain_link_t chain_links[$];

localparam int CHAIN_ROUNDS = 6;
localparam int CHAIN_WARPS = 2;
localparam int CHAIN_HOST_ADDS = 24;
// Fixed cycles of one system-port round trip beyond the fabric latency
localparam longint SYS_TRIP_CYCLES = 50;

function automatic longint chain_timeout(int sm_adds, int trips_per_add, int host_adds);
  longint trips;
  longint trip_cycles;
  trips       = longint'(sm_adds) * trips_per_add + host_adds;
  trip_cycles = (longint'(host_lat_max) + SYS_TRIP_CYCLES) * 100 / (100 - host_stall_pct);
  return (2 * trips * trip_cycles > rsp_timeout) ? 2 * trips * trip_cycles : rsp_timeout;
endfunction

task automatic test_shared_chain(longint addr, bit fp);
  int            ids           [$];
  logic   [63:0] start;
  logic   [63:0] value;
  int            id;
  int            bytes;
  longint        saved_timeout;
  bytes = fp ? 4 : 8;
  chain_links.delete();

  // Response time-out for the chain. The adds to the word reach the host one
  // at a time, so the last SM add can wait for the whole chain:
  //   sm_adds * trips_per_add + host_adds   system-port round trips, each at
  //   most host_lat_max + SYS_TRIP_CYCLES, stretched by host_stall_pct,
  // with a factor of two to spare. An fp32 add takes two trips (ReadOnce and
  // AtomicCompare), and each host add can fail one compare, costing one more.
  saved_timeout = rsp_timeout;
  rsp_timeout   = chain_timeout(CHAIN_ROUNDS * NUM_SM * CHAIN_WARPS, fp ? 2 : 1, CHAIN_HOST_ADDS);
  if (fp) begin
    run_op(0, atomic_req(0, addr, AMO_EXCH, 0, {32'd0, 32'h3f80_0000}, 0, SCOPE_SYS), id);
    start = {32'd0, 32'h3f80_0000};
  end else begin
    start = 0;
    for (int k = 0; k < 8; k++) start[k*8+:8] = mem_default(addr + k);
  end
  agent_stop = 0;
  fork
    begin
      for (int k = 0; k < CHAIN_HOST_ADDS; k++) begin
        logic [63:0] old_value;
        logic [63:0] operand;
        // Powers of two keep fp sums exact and distinct
        operand = fp ? {32'd0, 1'b0, 8'(127 + $urandom_range(6)), 23'd0} : 64'(k * 2 + 1) << 32;
        if (VARIANT != 0) begin
          agent_rmw(7, addr, bytes, fp, operand, old_value);
          chain_links.push_back('{old_value: old_value, operand: operand, from_host: 1});
        end
        wait_cycles($urandom_range(40, 5));
      end
    end
  join_none
  for (int round = 0; round < CHAIN_ROUNDS; round++) begin
    for (int sm = 0; sm < NUM_SM; sm++) begin
      for (int warp = 0; warp < CHAIN_WARPS; warp++) begin
        logic [63:0] operand;
        operand = fp ? {32'd0, 1'b0, 8'(120 + $urandom_range(6)), 23'd0} :
            64'(ids.size() * 2 + 1) << 8;
        ids.push_back(
            push_req(
            sm, atomic_req(8 + warp, addr, fp ? AMO_FADD32 : AMO_ADD, !fp, operand, 0, SCOPE_SYS)));
      end
    end
  end
  foreach (ids[k]) wait_done(ids[k]);
  wait fork;
  rsp_timeout = saved_timeout;
  foreach (ids[k])
    chain_links.push_back(
        '{old_value: fp ? {32'd0, ops[ids[k]].rsp.data[31:0]} : ops[ids[k]].rsp.data[63:0],
        operand: ops[ids[k]].req.amo_operand, from_host: 0});
  value = start;
  while (chain_links.size() != 0) begin
    int found;
    found = -1;
    foreach (chain_links[k]) begin
      if (chain_links[k].old_value == value) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      tb_error($sformatf(
               "%s add chain with the host broken at %016x, %0d adds left",
               fp ? "fp32" : "integer",
               value,
               chain_links.size()
               ));
      return;
    end
    value = fp ? {32'd0, f32_add(value[31:0], chain_links[found].operand[31:0])} :
        value + chain_links[found].operand;
    chain_links.delete(found);
  end
  run_op(0, atomic_req(0, addr, AMO_OR, !fp, 0, 0, SCOPE_SYS), id);
  if ((fp ? {32'd0, ops[id].rsp.data[31:0]} : ops[id].rsp.data[63:0]) != value)
    tb_error($sformatf(
             "shared %s chain left %016x, expected %016x",
             fp ? "fp32" : "integer",
             ops[id].rsp.data[63:0],
             value
             ));
  $display("%s add chain: %0d SM adds and the host's chained to %016x", fp ? "fp32" : "integer",
           ids.size(), value);
endtask

// ===========================================================================
// Variant I: every atomic the SM port can send, at every word of a line
// ===========================================================================
// Each stream owns one word of a line of its own, so its operations reach
// the host one after another and the expected values chain without a host
// agent. Streams of different words run side by side.
int amo_ops_run;
int amo_ops_wrong;

function automatic logic [63:0] host_word(longint addr, int bytes);
  logic [63:0] value;
  value = '0;
  for (int i = 0; i < bytes; i++) value[i*8+:8] = host_read_byte(addr + i);
  return value;
endfunction

task automatic amo_op_check(int sm, int warp, longint addr, amo_op_e op, bit is64,
                            logic [63:0] operand, logic [63:0] compare, logic [63:0] expect_old,
                            logic [63:0] expect_new);
  int          id;
  logic [63:0] returned;
  logic [63:0] left;
  run_op(sm, atomic_req(warp, addr, op, is64, operand, compare, SCOPE_SYS), id);
  returned = ops[id].rsp.data[63:0];
  left     = host_word(addr, is64 ? 8 : 4);
  amo_ops_run++;
  if (ops[id].rsp.err != ERR_NONE || returned != expect_old || left != expect_new) begin
    amo_ops_wrong++;
    tb_error($sformatf(
             "hc %s (%0d-bit) at 0x%010x operand %016x compare %016x: err %0d, returned %016x, host holds %016x; expected %016x and %016x",
             op.name(),
             is64 ? 64 : 32,
             addr,
             operand,
             compare,
             ops[id].rsp.err,
             returned,
             left,
             expect_old,
             expect_new
             ));
  end
endtask

task automatic amo_word_stream(int sm, int warp, longint addr, bit is64, int rounds);
  amo_op_e        int_ops [$];
  logic    [63:0] word;
  logic    [63:0] operand;
  logic    [63:0] compare;
  logic    [63:0] result;
  int_ops = '{
      AMO_ADD,
      AMO_AND,
      AMO_OR,
      AMO_XOR,
      AMO_SMIN,
      AMO_SMAX,
      AMO_UMIN,
      AMO_UMAX,
      AMO_EXCH,
      AMO_CAS,
      AMO_CAS
  };
  word = host_word(addr, is64 ? 8 : 4);
  for (int round = 0; round < rounds; round++) begin
    foreach (int_ops[k]) begin
      operand = {$urandom(), $urandom()};

      // Half the operands are small, so the min and max see both signs win
      if ($urandom_range(1) == 1)
        operand = is64 ? 64'($signed(operand[15:0])) : {32'd0, 32'($signed(operand[15:0]))};
      if (!is64) operand[63:32] = 32'd0;
      compare = word;
      if (k == int_ops.size() - 1) compare = word ^ (64'd1 << $urandom_range(is64 ? 63 : 31));
      result = amo_apply(int_ops[k], is64, word, operand, compare);
      amo_op_check(sm, warp, addr, int_ops[k], is64, operand, compare, word, result);
      word = result;
    end

    // fp adds start from a softfloat vector's old value, set by an exchange
    if (!is64) begin
      for (int fp = 0; fp < 2; fp++) begin
        int picks[$];
        int v;
        picks.delete();
        foreach (fp_vectors[n])
        if ((fp_vectors[n].op == AMO_FADD32) == (fp == 0)) picks.push_back(n);
        v = picks[$urandom_range(picks.size()-1)];
        amo_op_check(sm, warp, addr, AMO_EXCH, 0, {32'd0, fp_vectors[v].old_value}, 0, word, {
                     32'd0, fp_vectors[v].old_value});
        amo_op_check(sm, warp, addr, fp_vectors[v].op, 0, {32'd0, fp_vectors[v].operand}, 0, {
                     32'd0, fp_vectors[v].old_value}, {32'd0, fp_vectors[v].new_value});
        word = {32'd0, fp_vectors[v].new_value};
      end
    end
  end
endtask

// Count of the model's AtomicCompare executions by size and half
function automatic longint compares_done(int bytes, bit upper);
  string name;
  name = $sformatf("AtomicCompare %0dB, compare in %s half", bytes, upper ? "upper" : "lower");
  return sys_atomics_done.exists(name) ? sys_atomics_done[name] : 0;
endfunction

task automatic test_sys_atomic_ops();
  longint base;
  longint compares_before[2][2];
  int     words;
  load_fp_vectors();
  for (int width = 0; width < 2; width++)
    for (int upper = 0; upper < 2; upper++)
      compares_before[width][upper] = compares_done(8 << width, upper);

  // One stream per 32-bit and per 64-bit word offset of a line
  words = LINE_BYTES / 4 + LINE_BYTES / 8;
  base  = alloc_lines(words);
  for (int k = 0; k < words; k++) hc_line[base+k*LINE_BYTES] = 1;
  amo_ops_run   = 0;
  amo_ops_wrong = 0;
  for (int k = 0; k < words; k++) begin
    fork
      automatic int fork_k = k;
      automatic bit fork_is64 = fork_k >= LINE_BYTES / 4;
      automatic
      longint
      fork_addr = base + fork_k * LINE_BYTES +
          (fork_is64 ? 8 * (fork_k - LINE_BYTES / 4) : 4 * fork_k);
      amo_word_stream(fork_k % NUM_SM, fork_k / NUM_SM, fork_addr, fork_is64, 2);
    join_none
  end
  wait fork;
  quiesce();
  $display("atomic ops: %0d checked, %0d wrong", amo_ops_run, amo_ops_wrong);

  // The CAS and fp add streams reach both halves of both compare sizes
  for (int width = 0; width < 2; width++) begin
    for (int upper = 0; upper < 2; upper++) begin
      longint count;
      count = compares_done(8 << width, upper) - compares_before[width][upper];
      $display("  AtomicCompare %0d B, compare in %s half: %0d", 8 << width,
               upper ? "upper" : "lower", count);
      if (count == 0)
        tb_error($sformatf(
                 "no AtomicCompare of %0d B with the compare value in the %s half",
                 8 << width,
                 upper ? "upper" : "lower"
                 ));
    end
  end
  foreach (sys_atomics_done[name])
    $display("  system port %-50s %0d", name, sys_atomics_done[name]);
endtask

initial begin
  wait (dispatched);
  if (test_family == "sys_atomic_ops") begin
    claimed = 1;
    if (VARIANT == 0) tb_error("sys_atomic_ops needs variant I");
    else test_sys_atomic_ops();
    finish_test();
  end
end

// The fp32 chain with one AtomicCompare never answered, run with
// +sys_hold_atomic and +expect_error=timeout: the scaled time-out must fire
task automatic test_sys_atomic_hang();
  longint base;
  base = alloc_lines(1);
  hc_line[base] = 1;
  test_shared_chain(base, 1);
  tb_error("fp32 chain with a withheld atomic response completed");
endtask

initial begin
  wait (dispatched);
  if (test_family == "sys_atomic_hang") begin
    claimed = 1;
    if (VARIANT == 0) tb_error("sys_atomic_hang needs variant I");
    else test_sys_atomic_hang();
    finish_test();
  end
end

// f32_add of the testbench agrees with softfloat on every fp32 vector
task automatic check_f32_add();
  int wrong;
  wrong = 0;
  load_fp_vectors();
  foreach (fp_vectors[v]) begin
    if (fp_vectors[v].op != AMO_FADD32) continue;
    if (f32_add(fp_vectors[v].old_value, fp_vectors[v].operand) != fp_vectors[v].new_value) wrong++;
  end
  if (wrong != 0)
    tb_error($sformatf("testbench fp32 add disagrees with %0d softfloat vectors", wrong));
endtask

// ===========================================================================
// Reset in mid host traffic, then host and SM accesses in the first cycle
// ===========================================================================
task automatic test_host_reset();
  longint base;
  int     handle;
  int     first_sm;
  longint reset_end;
  base = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) begin
    rand_lines.push_back(base + k * LINE_BYTES);
    if (VARIANT != 0) hc_line[base+k*LINE_BYTES] = 1;
  end
  host_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 0, 1000, 4, 0);
    join_none
  end
  for (int id = 0; id < 2; id++) begin
    fork
      automatic int fork_id = id;
      if (VARIANT == 0) host_random_worker(fork_id, base, base + 8 * LINE_BYTES, 1000);
      else agent_random_worker(fork_id, 1000);
    join_none
  end
  wait_cycles(600 + $urandom_range(400));
  rst_n <= 1'b0;
  wait_cycles(2);
  host_stop = 1;
  disable fork;
  wait_cycles(8);
  for (int sm = 0; sm < NUM_SM; sm++) drop_all(sm);
  u_host.drop_all_txns();

  // Fresh lines: dirty data of the old ones went with the reset
  base = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) begin
    rand_lines.push_back(base + k * LINE_BYTES);
    if (VARIANT != 0) hc_line[base+k*LINE_BYTES] = 1;
  end
  first_sm = push_req(0, load_req(1, base, 4'hf, SCOPE_SYS));
  handle   = -1;
  if (VARIANT == 0)
    handle = u_host.issue(new_host_txn(0, 3, base + LINE_BYTES, 3, 3'd5, AXI_BURST_INCR));
  @(negedge clk);
  rst_n <= 1'b1;
  reset_end = cycle;
  wait_done(first_sm);
  if (handle >= 0) begin
    wait_host(handle);
    $display("host read presented from the first cycle after reset: accepted %0d cycles later",
             u_host.txns[handle].t_accept - reset_end);
  end
  $display("sm0 load presented from the first cycle after reset: accepted %0d cycles later",
           ops[first_sm].t_accept - reset_end);
  host_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 2, 100, 4, 5);
    join_none
  end
  fork
    if (VARIANT == 0) host_random_worker(4, base, base + 8 * LINE_BYTES, 40);
    else agent_random_worker(4, 100);
  join_none
  wait fork;
  quiesce();
  read_back();
  quiesce();
endtask

// ===========================================================================
// Host read rate on L2 hits (D)
// ===========================================================================
localparam int RATE_BEATS = 256;
localparam longint RATE_LIMIT = 268;

bit rate_watch;

always @(posedge clk) begin
  if (rate_watch && rst_n && !host_rready) tb_error("host R ready low during the rate read");
end

task automatic read_counter(int part, bit miss, output longint value);
  logic [APB_DATA_W-1:0] data;
  u_apb.read(REG_HIT_COUNT + APB_ADDR_W'(8 * part) + (miss ? 12'h4 : 12'h0), data);
  value = longint'(data);
endtask

// Writes every byte of a 256-beat range, reads it once so that every sector
// is present, then times a second read of it
task automatic host_rate_round(int round, output longint span);
  longint                   start;
  longint                   hits_before;
  longint                   misses_before;
  longint                   hits_after;
  longint                   misses_after;
  host_txn                  write_txn;
  host_txn                  read_txn;
  logic    [AXI_DATA_W-1:0] written       [$];
  int                       slices        [int];
  span  = NEVER;
  start = alloc_lines(2 * RATE_BEATS / NUM_SECTOR) + longint'($urandom_range(63)) * LINE_BYTES;
  for (int line = 0; line < RATE_BEATS / NUM_SECTOR; line++)
    slices[slice_of_line(start+line*LINE_BYTES, NUM_SLICE)] = 1;

  // Every byte written, then read once
  write_txn = new_host_txn(1, 1, start, RATE_BEATS - 1, 3'd5, AXI_BURST_INCR);
  for (int beat = 0; beat < RATE_BEATS; beat++) begin
    logic [AXI_DATA_W-1:0] data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) data[w*32+:32] = $urandom();
    write_txn.data.push_back(data);
    write_txn.strb.push_back('1);
    written.push_back(data);
  end
  host_run(write_txn);
  host_run(new_host_txn(0, 2, start, RATE_BEATS - 1, 3'd5, AXI_BURST_INCR));

  // Block quiet before the timed read
  wait_cycles(500);
  for (int port = 0; port < NUM_SLICE; port++) begin
    if (mem_open_reads[port] != 0 || mem_awvalid[port] || mem_arvalid[port])
      tb_error($sformatf("memory port %0d still busy before the timed read", port));
  end
  read_counter(cfg_host_part, 0, hits_before);
  read_counter(cfg_host_part, 1, misses_before);

  // Timed read with R ready high throughout
  read_txn   = new_host_txn(0, 3, start, RATE_BEATS - 1, 3'd5, AXI_BURST_INCR);
  rate_watch = 1;
  host_run(read_txn);
  rate_watch = 0;

  // Every beat OKAY with the written bytes
  if (read_txn.resp.size() != RATE_BEATS || read_txn.data.size() != RATE_BEATS) begin
    tb_error($sformatf(
             "rate read returned %0d beats, expected %0d", read_txn.resp.size(), RATE_BEATS));
    return;
  end
  for (int beat = 0; beat < RATE_BEATS; beat++) begin
    if (read_txn.resp[beat] != AXI_RESP_OKAY || read_txn.data[beat] !== written[beat]) begin
      tb_error($sformatf(
               "rate read beat %0d at 0x%010x: RRESP %0d, data %s the written bytes",
               beat,
               start + beat * AXI_STRB_W,
               read_txn.resp[beat],
               read_txn.data[beat] === written[beat] ? "matches" : "differs from"
               ));
      return;
    end
  end

  // Every sector hit
  read_counter(cfg_host_part, 0, hits_after);
  read_counter(cfg_host_part, 1, misses_after);
  if (((misses_after - misses_before) & 64'hffff_ffff) != 0 ||
      ((hits_after - hits_before) & 64'hffff_ffff) != RATE_BEATS)
    tb_error($sformatf(
             "rate read counted %0d hits and %0d misses, expected %0d hits",
             (hits_after - hits_before) & 64'hffff_ffff,
             (misses_after - misses_before) & 64'hffff_ffff,
             RATE_BEATS
             ));
  span = read_txn.t_done - read_txn.t_first;
  $display(
      "host_read_rate seed %0d round %0d: %0d beats at 0x%010x over %0d slices in %0d cycles from the first beat to the last (limit %0d)",
      seed, round, RATE_BEATS, start, slices.num(), span, RATE_LIMIT);
endtask

task automatic test_host_read_rate();
  longint spans [$];
  longint worst;
  host_stall_pct   = 0;
  host_rready_hold = 0;
  worst            = 0;
  for (int round = 0; round < 4 && error_count == 0; round++) begin
    longint span;
    host_rate_round(round, span);
    spans.push_back(span);
    if (span > worst) worst = span;
  end
  $display("host_read_rate: worst %0d cycles over %0d reads of %0d L2-hit beats (limit %0d)",
           worst, spans.size(), RATE_BEATS, RATE_LIMIT);
  if (worst > RATE_LIMIT)
    tb_error($sformatf("256-beat host read of L2 hits took %0d cycles, above %0d", worst, RATE_LIMIT
             ));
endtask

initial begin
  wait (dispatched);
  if (test_family == "host_read_rate") begin
    claimed = 1;
    if (VARIANT != 0) tb_error("host_read_rate needs variant D");
    else test_host_read_rate();
    finish_test();
  end
end

// ===========================================================================
// Memory error reports in one cycle
// ===========================================================================
// First R beat and first B with an error taken at each memory port since
// the watch was cleared, seen from the testbench side of the ports
longint err_r_taken[MAX_SLICE];
longint err_b_taken[MAX_SLICE];

for (genvar port = 0; port < NUM_SLICE; port++) begin : g_err_taken
  always @(posedge clk) begin
    if (rst_n && mem_rvalid[port] && mem_rready[port] && mem_rresp[port] != AXI_RESP_OKAY &&
        err_r_taken[port] == NEVER)
      err_r_taken[port] = cycle;
    if (rst_n && mem_bvalid[port] && mem_bready[port] && mem_bresp[port] != AXI_RESP_OKAY &&
        err_b_taken[port] == NEVER)
      err_b_taken[port] = cycle;
  end
end

function automatic longint line_on_slice(int slice);
  longint line;
  do line = alloc_lines(1); while (slice_of_line(line, NUM_SLICE) != slice);
  return line;
endfunction

// Cases whose log or interrupt bits broke the rule. Every case runs and
// prints its outcome, and the test fails at the end if any was wrong.
int mem_err_wrong;
int mem_err_cases;

// One read error on each slice of read_slices and one write (B) error on
// each slice of write_slices, all handed to the block at one clock edge.
// The ports of skew_slices are released one cycle late.
task automatic mem_err_case(string name, int read_slices[$], int write_slices[$],
                            int skew_slices[$] = '{});
  longint                  write_lines  [$];
  longint                  read_addrs   [$];
  int                      load_ids     [$];
  int                      ports        [int];
  int                      expect_slice;
  bit                      expect_write;
  longint                  expect_addr;
  longint                  start;
  longint                  taken;
  logic   [APB_DATA_W-1:0] data;
  logic   [APB_DATA_W-1:0] info;
  logic   [APB_DATA_W-1:0] addr_lo;
  logic   [APB_DATA_W-1:0] addr_hi;
  string                   seen;
  bit                      wrong;

  // Logs cleared, ports held
  u_apb.write(REG_MEM_INFO, 32'h0);
  u_apb.write(REG_IRQ_STATUS, 32'hc);
  expect_reg(REG_MEM_INFO, 32'h0, 32'h1);
  expect_reg(REG_IRQ_STATUS, 32'h0, 32'hc);
  foreach (read_slices[k]) ports[read_slices[k]] = 1;
  foreach (write_slices[k]) ports[write_slices[k]] = 1;
  for (int port = 0; port < NUM_SLICE; port++) begin
    err_r_taken[port] = NEVER;
    err_b_taken[port] = NEVER;
    pbl_mem_hold_pkg::held_r[port] = 0;
    pbl_mem_hold_pkg::held_b[port] = 0;
    pbl_mem_hold_pkg::release_cycle[port] = NEVER;
    pbl_mem_hold_pkg::hold[port] = ports.exists(port);
  end

  // Expected log entry: the lowest slice, and there the read
  expect_slice = NUM_SLICE;
  expect_write = 0;
  expect_addr  = 0;

  // Dirty sectors 1 to 3 of one line per write slice, so the write-back
  // starts above the line address that the log must hold
  foreach (write_slices[k]) begin
    int id;
    write_lines.push_back(line_on_slice(write_slices[k]));
    err_ranges.push_back('{base: write_lines[k], limit: write_lines[k] + LINE_BYTES,
                         resp: AXI_RESP_SLVERR});
    run_op(k % NUM_SM, store_req(
           k,
           write_lines[k],
           {
             {(LINE_BYTES - SECTOR_BYTES) {1'b1}}, {SECTOR_BYTES{1'b0}}
           },
           random_line(),
           SCOPE_GPU
           ), id);
    if (ops[id].rsp.err != ERR_NONE)
      tb_error($sformatf("store to 0x%010x answered err %0d", write_lines[k], ops[id].rsp.err));
    if (write_slices[k] < expect_slice) begin
      expect_slice = write_slices[k];
      expect_write = 1;
      expect_addr  = write_lines[k];
    end
  end

  // One sector above sector 0 of a line per read slice, on lines above
  // the cleaned range, so the walk never waits for their fills
  foreach (read_slices[k]) begin
    int sector;
    sector = $urandom_range(NUM_SECTOR - 1, 1);
    read_addrs.push_back(line_on_slice(read_slices[k]) + sector * SECTOR_BYTES);
    err_ranges.push_back('{base: line_base(PA_W'(read_addrs[k])),
                         limit: line_base(PA_W'(read_addrs[k])) + LINE_BYTES,
                         resp: AXI_RESP_SLVERR});
    if (read_slices[k] <= expect_slice) begin
      expect_slice = read_slices[k];
      expect_write = 0;
      expect_addr  = read_addrs[k];
    end
  end

  // Write-backs by a clean of the written lines, and the loads
  if (write_lines.size() != 0) begin
    longint lo;
    longint hi;
    lo = write_lines[0];
    hi = write_lines[0];
    foreach (write_lines[k]) begin
      if (write_lines[k] < lo) lo = write_lines[k];
      if (write_lines[k] > hi) hi = write_lines[k];
    end
    u_apb.write(REG_MAINT_LO, APB_DATA_W'(lo & 64'hffff_ff80));
    u_apb.write(REG_MAINT_LO + 4, APB_DATA_W'((lo >> 32) & 64'hff));
    u_apb.write(REG_MAINT_HI, APB_DATA_W'(hi & 64'hffff_ff80));
    u_apb.write(REG_MAINT_HI + 4, APB_DATA_W'((hi >> 32) & 64'hff));
    u_apb.write(REG_MAINT_CMD, maint_cmd_word(MSEL_RANGE, MACT_CLEAN, 0));
  end
  foreach (read_addrs[k])
    load_ids.push_back(push_req(
                       k % NUM_SM,
                       load_req(
                           8 + k,
                           read_addrs[k],
                           NUM_SECTOR'(1) << ((read_addrs[k] % LINE_BYTES) / SECTOR_BYTES),
                           SCOPE_GPU)
                       ));

  // Every error response waiting at its port, then all offered at once
  start = cycle;
  while (cycle - start < 20000) begin
    bit ready;
    ready = 1;
    foreach (read_slices[k]) ready &= pbl_mem_hold_pkg::held_r[read_slices[k]];
    foreach (write_slices[k]) ready &= pbl_mem_hold_pkg::held_b[write_slices[k]];
    if (ready) break;
    @(posedge clk);
  end
  if (cycle - start >= 20000) begin
    tb_error($sformatf("%s: error responses not all at the memory ports after 20,000 cycles", name
             ));
    return;
  end
  @(posedge clk);
  foreach (ports[port]) pbl_mem_hold_pkg::release_cycle[port] = cycle + 2;
  foreach (skew_slices[k]) pbl_mem_hold_pkg::release_cycle[skew_slices[k]] = cycle + 3;

  // Every error handshake at one edge
  start = cycle;
  while (cycle - start < 200) begin
    bit done;
    done = 1;
    foreach (read_slices[k]) done &= err_r_taken[read_slices[k]] != NEVER;
    foreach (write_slices[k]) done &= err_b_taken[write_slices[k]] != NEVER;
    if (done) break;
    @(posedge clk);
  end
  taken = NEVER;
  seen  = "";
  foreach (read_slices[k]) begin
    seen = {seen, $sformatf(" R%0d@%0d", read_slices[k], err_r_taken[read_slices[k]])};
    if (taken == NEVER) taken = err_r_taken[read_slices[k]];
    if (err_r_taken[read_slices[k]] != taken || taken == NEVER)
      tb_error($sformatf("%s: memory error handshakes not in one cycle:%s", name, seen));
  end
  foreach (write_slices[k]) begin
    seen = {seen, $sformatf(" B%0d@%0d", write_slices[k], err_b_taken[write_slices[k]])};
    if (taken == NEVER) taken = err_b_taken[write_slices[k]];
    if (err_b_taken[write_slices[k]] != taken || taken == NEVER)
      tb_error($sformatf("%s: memory error handshakes not in one cycle:%s", name, seen));
  end
  foreach (ports[port]) pbl_mem_hold_pkg::hold[port] = 0;

  // Loads answer ERR_DATA, the clean ends
  foreach (load_ids[k]) begin
    wait_done(load_ids[k]);
    if (ops[load_ids[k]].rsp.err != ERR_DATA)
      tb_error($sformatf(
               "%s: load of 0x%010x with a read error answered err %0d",
               name,
               read_addrs[k],
               ops[load_ids[k]].rsp.err
               ));
  end
  start = cycle;
  do u_apb.read(REG_STATUS, data); while (data[STATUS_BUSY_BIT] && cycle - start < 20000);
  if (data[STATUS_BUSY_BIT]) tb_error($sformatf("%s: clean still busy", name));

  // Both interrupt bits where both kinds failed, the log by the rule
  u_apb.read(REG_IRQ_STATUS, data);
  u_apb.read(REG_MEM_INFO, info);
  u_apb.read(REG_MEM_ADDR_LO, addr_lo);
  u_apb.read(REG_MEM_ADDR_LO + 4, addr_hi);
  wrong = data[3:2] != {write_slices.size() != 0, read_slices.size() != 0} ||
      info[5:0] != {4'(expect_slice), expect_write, 1'b1} ||
      {addr_hi[7:0], addr_lo} != 40'(expect_addr);
  mem_err_cases++;
  if (wrong) mem_err_wrong++;
  $display(
      "%s:%s taken at cycle %0d; IRQ_STATUS %08x, MEM_INFO %08x, MEM_ADDR %02x_%08x; expected IRQ_STATUS[3:2] %0d%0d, slice %0d %s 0x%010x%s",
      name, seen, taken, data, info, addr_hi[7:0], addr_lo, write_slices.size() != 0,
      read_slices.size() != 0, expect_slice, expect_write ? "write" : "read", expect_addr,
      wrong ? ": against the rule" : "");
  err_ranges.delete();
endtask

task automatic test_mem_err_same_cycle(bit skew);
  int low;
  int high;
  if (NUM_SLICE < 2) begin
    tb_error("mem_err_same_cycle needs two slices");
    return;
  end
  low  = $urandom_range(NUM_SLICE - 2);
  high = $urandom_range(NUM_SLICE - 1, low + 1);
  if (skew) begin
    mem_err_case("write low, read high, high a cycle late", '{high}, '{low}, '{high});
    return;
  end
  mem_err_case("write low, read high", '{high}, '{low});
  mem_err_case("read low, write high", '{low}, '{high});
  mem_err_case("reads in two slices", '{low, high}, '{});
  mem_err_case("writes in two slices", '{}, '{low, high});
  mem_err_case("read and write in one slice", '{low}, '{low});
  mem_err_case("read and write in one slice", '{high}, '{high});
  mem_err_case("read and write low, read and write high", '{low, high}, '{low, high});
  quiesce();
  $display("mem_err_same_cycle: %0d of %0d cases logged by the rule",
           mem_err_cases - mem_err_wrong, mem_err_cases);
  if (mem_err_wrong != 0)
    tb_error($sformatf(
             "%0d of %0d cases of errors in one cycle logged against the rule",
             mem_err_wrong,
             mem_err_cases
             ));
endtask

initial begin
  wait (dispatched);
  if (test_family == "mem_err_same_cycle" || test_family == "mem_err_apart") begin
    claimed = 1;
    test_mem_err_same_cycle(test_family == "mem_err_apart");
    finish_test();
  end
end
