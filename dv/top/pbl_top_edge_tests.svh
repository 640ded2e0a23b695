// =============================================================================
// pbl_top_edge_tests.svh
// Commit edges, memory R order, system-port rules, fp atomic streams
// =============================================================================

// ===========================================================================
// Configuration in force from the end of a commit
// ===========================================================================
localparam int EDGE_SETS = 4;
localparam int EDGE_QUOTA = 4;
localparam int EDGE_MOVER = 1;
localparam int EDGE_MOVER_LOADS = 8;
localparam int EDGE_THRASH_PER_WAY = 3;

longint edge_stream_lines[$];
longint edge_mover_lines[$];
longint edge_store_lines[$];
bit edge_stop;
longint edge_idle_fall;
longint edge_mover_accept;

// A fresh line of one slice in sets 0 to EDGE_SETS - 1
function automatic longint edge_line(int slice);
  longint addr;
  do
  addr = alloc_lines(1);
  while (slice_of_line(
      addr, NUM_SLICE
  ) != slice || int'((addr >> LINE_OFF_W) % SLICE_SETS) >= EDGE_SETS);
  return addr;
endfunction

// Whole-line loads of fresh lines in the edge sets of every slice but the
// last, 32 in flight, and sparse stores to fresh lines of any slice, until
// edge_stop
task automatic edge_stream(int sm);
  int ids[$];
  int count;
  count = 0;
  while (!edge_stop) begin
    longint addr;
    while (outstanding(sm) >= 32 && !edge_stop) @(posedge clk);
    if (edge_stop) break;
    if (count % 4 == 3) begin
      addr = alloc_lines(1);
      edge_store_lines.push_back(addr);
      ids.push_back(push_req(sm, store_req(16, addr, random_byte_mask(), random_line(), SCOPE_GPU)
                    ));
    end else begin
      addr = edge_line($urandom_range(NUM_SLICE - 2));
      edge_stream_lines.push_back(addr);
      ids.push_back(push_req(sm, load_req(count % 16, addr, 4'hf, SCOPE_GPU)));
    end
    count++;
  end
  foreach (ids[k]) wait_done(ids[k]);
endtask

// Loads queued at the moving SM while it is idle, so they are presented
// from the first cycle after its idle request falls
task automatic edge_mover();
  int ids[$];
  while (!sm_idle_req[EDGE_MOVER] && !finished) @(posedge clk);
  for (int k = 0; k < EDGE_MOVER_LOADS; k++) begin
    edge_mover_lines.push_back(edge_line(NUM_SLICE - 1));
    ids.push_back(push_req(EDGE_MOVER, load_req(k, edge_mover_lines[$], 4'hf, SCOPE_GPU)));
  end
  while (sm_idle_req[EDGE_MOVER] && !finished) @(posedge clk);
  edge_idle_fall = cycle;
  wait_done(ids[0]);
  edge_mover_accept = ops[ids[0]].t_accept;
  foreach (ids[k]) wait_done(ids[k]);
endtask

// Every shadow field that a test commits reads back from its live copy
task automatic edge_check_live(string what);
  for (int p = 0; p < NUM_PART; p++) begin
    expect_reg(REG_WAY_MASK + LIVE_OFFSET + 4 * p, APB_DATA_W'(cfg_way_mask[p]), 32'hffff);
    expect_reg(REG_QUOTA + LIVE_OFFSET + 4 * p, APB_DATA_W'(cfg_quota[p]), 32'h7f);
  end
  for (int r = 0; r < 2; r++) begin
    logic [APB_DATA_W-1:0] word;
    logic [APB_DATA_W-1:0] mask;
    word = '0;
    mask = '0;
    for (int k = 0; k < 8 && 8 * r + k < NUM_SM; k++) begin
      word[4*k+:3] = 3'(cfg_sm_part[8*r+k]);
      mask[4*k+:3] = 3'h7;
    end
    expect_reg(REG_SM_PART0 + LIVE_OFFSET + 4 * r, word, mask);
  end
  if (error_count != 0) $display("live registers differ from the shadow set after %s", what);
endtask

// One commit that moves ways 4 to 7 away from the shrinking partition,
// sets its quota to EDGE_QUOTA and moves one SM to the other partition,
// with the shrinking partition missing all the time and the moving SM's
// loads waiting for the end of its idle request
task automatic edge_round(int shrink, int stream_sm);
  logic   [APB_DATA_W-1:0] status;
  longint                  done_at;
  longint                  reads_before;
  longint                  thrash       [$];
  int                      grow;
  grow = 1 - shrink;
  edge_stream_lines.delete();
  edge_mover_lines.delete();
  edge_stop = 0;

  // Shadow set of the round
  if (shrink == 0) begin
    cfg_way_mask[0] = 'h000f;
    cfg_way_mask[1] = 'hfff0;
  end else begin
    cfg_way_mask[0] = 'h00ff;
    cfg_way_mask[1] = 'hff00;
  end
  cfg_quota[shrink]       = EDGE_QUOTA;
  cfg_quota[grow]         = 48;
  cfg_sm_part[EDGE_MOVER] = grow;
  cfg_write_shadow();

  // Traffic across the commit
  fork
    edge_stream(stream_sm);
  join_none
  for (int k = 0; k < 8; k++)
    void'(push_req(EDGE_MOVER, load_req(24 + k, alloc_lines(1), 4'hf, SCOPE_GPU)));
  wait_cycles(200);
  fork
    edge_mover();
  join_none
  commit_started = cycle;
  pbl_tb_seq::apb_write(REG_COMMIT, 32'h1, 0);
  do
    pbl_tb_seq::apb_read(REG_STATUS, status, 0);
  while (status[STATUS_BUSY_BIT] && cycle - commit_started < 200000);
  done_at = cycle;
  if (status[STATUS_BUSY_BIT] || status[STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_OK) begin
    tb_error($sformatf("edge commit %0d: STATUS %08x", shrink, status));
    return;
  end
  cfg_make_live();

  // A read that opens a new line must find fewer than EDGE_QUOTA open on
  // its port. Reads of lines allocated before the install have left their
  // two-entry AR buffers 16 cycles after BUSY reads 0.
  quota_watch_limit = EDGE_QUOTA;
  quota_watch_peak  = 0;
  quota_watch_from  = done_at + 16;
  wait_cycles(300);
  edge_stop = 1;
  wait fork;
  quota_watch_from = NEVER;
  $display(
      "[%0d] round %0d: commit done at %0d after %0d cycles, SM %0d idle request fell at %0d, first load accepted at %0d, %0d streamed lines, at most %0d reads open at a new read",
      cycle, shrink, done_at, done_at - commit_started, EDGE_MOVER, edge_idle_fall,
      edge_mover_accept, edge_stream_lines.size(), quota_watch_peak);
  quiesce();
  edge_check_live($sformatf("round %0d", shrink));

  // The shrinking partition fills its own ways in the edge sets three
  // times over, which evicts every line it holds there
  for (int slice = 0; slice < NUM_SLICE; slice++) begin
    for (int k = 0; k < EDGE_SETS * EDGE_THRASH_PER_WAY * $countones(cfg_way_mask[shrink]); k++)
    thrash.push_back(edge_line(slice));
  end
  if (!$test$plusargs("edge_skip_thrash")) sweep(thrash, stream_sm, 1, 0);

  // None of its streamed lines may still hit, because a line that does sat
  // in a way outside its mask
  reads_before = total_mem_reads();
  sweep(edge_stream_lines, stream_sm, 1, 0);
  if (total_mem_reads() - reads_before != edge_stream_lines.size())
    tb_error($sformatf(
             "round %0d: %0d of %0d lines of partition %0d still hit after it thrashed its ways, so it allocated outside its mask",
             shrink,
             edge_stream_lines.size() - (total_mem_reads() - reads_before),
             edge_stream_lines.size(),
             shrink
             ));

  // The moved SM's first loads belong to its new partition, whose ways the
  // thrash did not touch
  reads_before = total_mem_reads();
  sweep(edge_mover_lines, EDGE_MOVER, 1, 0);
  if (total_mem_reads() != reads_before)
    tb_error($sformatf(
             "round %0d: %0d of SM %0d's first %0d lines after its move to partition %0d were lost to partition %0d's thrash",
             shrink,
             total_mem_reads() - reads_before,
             EDGE_MOVER,
             EDGE_MOVER_LOADS,
             grow,
             shrink
             ));
endtask

task automatic test_reconf_edge();
  if (NUM_SLICE < 2 || NUM_SM < 4) begin
    tb_error("reconf_edge needs two slices and four SMs");
    return;
  end
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  mem_fixed_lat = 1;
  mem_lat       = 150;
  for (int port = 0; port < NUM_SLICE - 1; port++) quota_watch_port[port] = 1;
  edge_store_lines.delete();
  edge_round(0, 0);
  edge_round(1, NUM_SM - 1);
  mem_fixed_lat = 0;
  for (int port = 0; port < NUM_SLICE; port++) quota_watch_port[port] = 0;
  sweep(edge_store_lines, 0, NUM_SM, 0);
  clean_and_compare(edge_store_lines, "after the edge commits");
endtask

// ===========================================================================
// Memory R channel order
// ===========================================================================
// The interface specification bounds no R ready low time, so the watch
// uses a limit far above any fill-buffer stall
localparam longint MEM_RWAIT_WATCHDOG = 1000;

longint rstress_hot[$];

// Three of four lines in slice 0, so port 0 returns beats back to back
function automatic longint rstress_line();
  return line_in_slice(0, $urandom_range(3) != 0);
endfunction

// Single-sector loads of sector 0 of fresh lines, so every fill lands in
// bank 0, beside sector 0 hits and stores on resident lines of slice 0,
// which give bank 0 more commands than it can take in a cycle
task automatic rstress_bank(int sm, int count);
  int ids[$];
  for (int k = 0; k < count; k++) begin
    longint                  hot;
    logic   [LINE_BYTES-1:0] mask;
    while (outstanding(sm) >= 48) @(posedge clk);
    hot = rstress_hot[$urandom_range(rstress_hot.size()-1)];
    ids.push_back(push_req(sm, load_req(k % 8, rstress_line(), 4'b0001, SCOPE_GPU)));
    ids.push_back(push_req(sm, load_req(8 + k % 8, hot, 4'b0001, SCOPE_GPU)));
    if (k % 4 == 0) begin
      mask = '0;
      mask[$urandom_range(SECTOR_BYTES-1)] = 1'b1;
      ids.push_back(push_req(sm, store_req(16 + k % 4, hot, mask, random_line(), SCOPE_GPU)));
    end
  end
  foreach (ids[k]) wait_done(ids[k]);
endtask

// The four sectors of a fresh line loaded by four SMs in the same cycle, so
// the line's MSHR issues up to four reads under one ID; a partial store to
// one sector leads some of them
task automatic rstress_quad(int count);
  int ids[$];
  for (int k = 0; k < count; k++) begin
    longint addr;
    addr = rstress_line();
    if (k % 3 == 0) begin
      logic [LINE_BYTES-1:0] mask;
      mask = random_byte_mask() & sector_bytes(4'(1 << (k % NUM_SECTOR)));
      mask[(k%NUM_SECTOR)*SECTOR_BYTES] = 1'b1;
      rstress_hot.push_back(addr);
      ids.push_back(push_req(k % NUM_SM, store_req(20, addr, mask, random_line(), SCOPE_GPU)));
    end
    for (int s = 0; s < NUM_SECTOR; s++)
    ids.push_back(push_req((k + s) % NUM_SM, load_req(24 + s, addr, 4'(1 << s), SCOPE_GPU)));
    while (outstanding(0) >= 48) @(posedge clk);
  end
  foreach (ids[k]) wait_done(ids[k]);
endtask

// Whole-line loads of fresh lines, four beats each
task automatic rstress_whole(int sm, int count);
  int ids[$];
  for (int k = 0; k < count; k++) begin
    while (outstanding(sm) >= 48) @(posedge clk);
    ids.push_back(push_req(sm, load_req(28 + k % 4, rstress_line(), 4'hf, SCOPE_GPU)));
  end
  foreach (ids[k]) wait_done(ids[k]);
endtask

task automatic rstress_window(mem_r_mode_e mode, int latency);
  longint start;
  start         = cycle;
  mem_r_mode    = mode;
  mem_fixed_lat = 1;
  mem_lat       = latency;
  fork
    rstress_quad(32);
    for (int sm = 0; sm < NUM_SM; sm++) begin
      fork
        automatic int fork_sm = sm;
        begin
          rstress_bank(fork_sm, 64);
          rstress_whole(fork_sm, 24);
        end
      join_none
    end
  join
  wait fork;
  quiesce();
  $display("[%0d] R order %s at %0d cycles: %0d cycles", cycle, mode.name(), latency,
           cycle - start);
endtask

task automatic test_mem_r_stress();
  int ids[$];
  cfg_reset_values();
  wait_ports_open();
  mem_rwait_limit = MEM_RWAIT_WATCHDOG;
  for (int k = 0; k < 32; k++) begin
    rstress_hot.push_back(line_in_slice(0, 1));
    ids.push_back(push_req(k % NUM_SM, load_req(0, rstress_hot[k], 4'hf, SCOPE_GPU)));
  end
  foreach (ids[k]) wait_done(ids[k]);
  for (int pass = 0; pass < 2; pass++) begin
    rstress_window(MEM_R_INTERLEAVE, pass == 0 ? 150 : 400);
    rstress_window(MEM_R_GATHER, pass == 0 ? 150 : 400);
    rstress_window(MEM_R_AFTER_LOW, pass == 0 ? 150 : 400);
    rstress_window(MEM_R_FLOOD, pass == 0 ? 150 : 400);
  end
  mem_r_mode    = MEM_R_BURSTS;
  mem_fixed_lat = 0;

  // Every read answered with exactly its beats
  for (int port = 0; port < NUM_SLICE; port++) begin
    $display(
        "port %0d: %0d R beats of %0d read, %0d cycles R valid with R ready low, longest %0d, %0d beats raised while R ready was low, at most %0d reads open on one ID",
        port, mem_rd_beats[port], mem_ar_beats[port], mem_rwait_cycles[port],
        mem_rwait_longest[port], mem_rwait_raises[port], mem_id_reads_peak[port]);
    if (mem_open_beats[port] != 0 || mem_rd_beats[port] != mem_ar_beats[port])
      tb_error($sformatf(
               "port %0d: %0d beats still open, %0d beats taken for %0d requested",
               port,
               mem_open_beats[port],
               mem_rd_beats[port],
               mem_ar_beats[port]
               ));
  end
  foreach (rstress_hot[k]) rand_lines.push_back(rstress_hot[k]);
  read_back();
  quiesce();
  clean_and_compare(rstress_hot, "after the R order windows");
  mem_rwait_limit = 0;
endtask

// ===========================================================================
// System-port attributes and transaction kinds (I)
// ===========================================================================
task automatic test_sys_attrs();
  longint                  base;
  int                      id;
  logic   [    LINE_W-1:0] data;
  logic   [LINE_BYTES-1:0] mask;
  string                   kinds[$];
  if (VARIANT == 0) begin
    tb_error("sys_attrs runs in variant I only");
    return;
  end
  cfg_reset_values();
  wait_ports_open();
  base = alloc_lines(2 * NUM_SLICE);
  for (int k = 0; k < 2 * NUM_SLICE; k++) hc_line[base+k*LINE_BYTES] = 1;

  // Loads that miss (ReadOnce of one sector and of the whole line)
  for (int k = 0; k < NUM_SLICE; k++) begin
    load(k % NUM_SM, 0, base + k * LINE_BYTES, 4'b0100, SCOPE_SYS, data);
    load(k % NUM_SM, 0, base + (NUM_SLICE + k) * LINE_BYTES, 4'hf, SCOPE_GPU, data);
  end

  // Stores of a whole sector and of part of one
  for (int k = 0; k < NUM_SLICE; k++) begin
    mask = sector_bytes(4'b0001);
    store(k % NUM_SM, 1, base + k * LINE_BYTES, mask, random_line(), SCOPE_GPU);
    mask = random_byte_mask() & sector_bytes(4'b0010);
    mask[SECTOR_BYTES] = 1'b1;
    store(k % NUM_SM, 1, base + k * LINE_BYTES, mask, random_line(), SCOPE_SYS);
  end

  // Every atomic at both widths, at a lower and an upper word, and fp adds
  for (int width = 0; width < 2; width++) begin
    for (int upper = 0; upper < 2; upper++) begin
      longint addr;
      addr = base + LINE_BYTES + 64 + (upper ? (width ? 8 : 4) : 0);
      for (int op = 0; op <= int'(AMO_CAS); op++) begin
        logic [63:0] old_value;
        logic [63:0] operand;
        logic [63:0] compare;
        old_value = host_word(addr, width ? 8 : 4);
        operand   = {$urandom(), $urandom()};
        if (!width) operand[63:32] = 0;
        compare = ((upper + width) % 2 == 0) ? old_value : ~old_value;
        amo_op_check(op % NUM_SM, 2, addr, amo_op_e'(op), width == 1, operand, compare, old_value,
                     amo_apply(amo_op_e'(op), width == 1, old_value, operand, compare));
      end
    end
  end
  run_op(0, atomic_req(3, base + 2 * LINE_BYTES + 96, AMO_FADD32, 0, 64'h3f80_0000, 0, SCOPE_GPU),
         id);
  run_op(1, atomic_req(3, base + 2 * LINE_BYTES + 100, AMO_FADD16X2, 0, 64'h3c00_3c00, 0, SCOPE_SYS
         ), id);
  quiesce();

  // Every kind the slice sends was seen, with its attributes
  kinds = {
    "ReadOnce",
    "WriteUniquePtl",
    "WriteUniqueFull",
    "AtomicLoad ADD",
    "AtomicLoad CLR",
    "AtomicLoad EOR",
    "AtomicLoad SET",
    "AtomicLoad SMAX",
    "AtomicLoad SMIN",
    "AtomicLoad UMAX",
    "AtomicLoad UMIN",
    "AtomicSwap",
    "AtomicCompare"
  };
  foreach (kinds[k]) begin
    if (!sys_kinds_checked.exists(kinds[k]))
      tb_error($sformatf("no %s seen on the system port", kinds[k]));
  end
  foreach (sys_kinds_checked[name]) $display("  %-32s %0d", name, sys_kinds_checked[name]);
endtask

// ===========================================================================
// fp atomics back to back
// ===========================================================================
localparam int FP_ADDS_PER_SM = 12;

typedef struct {
  int     id;
  longint addr;
} fp_add_t;

fp_add_t fp_adds[$];

// The testbench's fp16 add agrees with softfloat on every fp16x2 vector
task automatic check_f16x2_add();
  int wrong;
  wrong = 0;
  load_fp_vectors();
  foreach (fp_vectors[v]) begin
    if (fp_vectors[v].op != AMO_FADD16X2) continue;
    if (f16x2_add(fp_vectors[v].old_value, fp_vectors[v].operand) != fp_vectors[v].new_value) begin
      if (wrong++ == 0)
        $display(
            "f16x2_add %08x + %08x gives %08x, softfloat %08x",
            fp_vectors[v].old_value,
            fp_vectors[v].operand,
            f16x2_add(
                fp_vectors[v].old_value, fp_vectors[v].operand
            ),
            fp_vectors[v].new_value
        );
    end
  end
  if (wrong != 0)
    tb_error($sformatf("testbench fp16x2 add disagrees with %0d softfloat vectors", wrong));
endtask

function automatic logic [31:0] fp_sum(amo_op_e op, logic [31:0] a, logic [31:0] b);
  return (op == AMO_FADD32) ? f32_add(a, b) : f16x2_add(a, b);
endfunction

// Operands in [1, 2) with random fractions, so every add changes the word
// and most round
function automatic logic [31:0] fp_operand(amo_op_e op);
  if (op == AMO_FADD32) return {9'h07f, 23'($urandom())};
  return {6'h0f, 10'($urandom()), 6'h0f, 10'($urandom())};
endfunction

// The old values of the adds to one word must chain from the start value,
// each add reading the sum left by one other
task automatic fp_chain(longint addr, amo_op_e op, logic [31:0] start, string what);
  int          links [$];
  logic [31:0] value;
  int          id;
  foreach (fp_adds[k]) if (fp_adds[k].addr == addr) links.push_back(fp_adds[k].id);
  value = start;
  while (links.size() != 0) begin
    int found;
    found = -1;
    foreach (links[k]) begin
      if (ops[links[k]].rsp.data[31:0] == value) begin
        if (found >= 0) tb_error($sformatf("%s: two adds both read %08x", what, value));
        found = k;
      end
    end
    if (found < 0) begin
      tb_error($sformatf("%s: no add read %08x, %0d adds left", what, value, links.size()));
      return;
    end
    value = fp_sum(op, value, ops[links[found]].req.amo_operand[31:0]);
    links.delete(found);
  end
  run_op(0, atomic_req(0, addr, AMO_OR, 0, 0, 0, SCOPE_GPU), id);
  if (ops[id].rsp.data[31:0] != value)
    tb_error(
        $sformatf(
        "%s: word holds %08x, the chain of adds gives %08x", what, ops[id].rsp.data[31:0], value));
endtask

// Adds from every SM pushed at once, word k of the list taking add k mod
// the list's length, so adds to one word and to its neighbours arrive at
// the slice back to back
task automatic fp_burst(amo_op_e op, longint words[$], string what);
  logic [31:0] start[$];
  int          id;
  fp_adds.delete();
  foreach (words[w]) begin
    start.push_back((op == AMO_FADD32) ? 32'h3f80_0000 : 32'h3c00_3c00);
    run_op(w % NUM_SM, atomic_req(0, words[w], AMO_EXCH, 0, {32'd0, start[w]}, 0, SCOPE_GPU), id);
  end
  for (int k = 0; k < FP_ADDS_PER_SM; k++) begin
    for (int sm = 0; sm < NUM_SM; sm++) begin
      longint addr;
      addr = words[(k*NUM_SM+sm)%words.size()];
      fp_adds.push_back('{
                        id:
                        push_req
                        (
                            sm,
                            atomic_req
                            (
                                1 + k % 8, addr, op, 0, {32'd0, fp_operand(op)}, 0, SCOPE_GPU)
                        ),
                        addr: addr});
    end
  end
  foreach (fp_adds[k]) wait_done(fp_adds[k].id);
  foreach (words[w]) fp_chain(words[w], op, start[w], $sformatf("%s word 0x%010x", what, words[w]));
  $display("%s: %0d %s adds on %0d words chained", what, fp_adds.size(), op.name(), words.size());
endtask

task automatic test_amo_fp_b2b();
  longint base;
  longint words[$];
  check_f32_add();
  check_f16x2_add();
  wait_ports_open();
  base = alloc_lines(8);
  for (int pass = 0; pass < 2; pass++) begin
    amo_op_e op;
    op = pass ? AMO_FADD16X2 : AMO_FADD32;

    // One word
    words = {base};
    fp_burst(op, words, "one word");

    // Neighbouring words of one sector, of two sectors and of two lines
    words = {base + LINE_BYTES, base + LINE_BYTES + 4};
    fp_burst(op, words, "two neighbours");
    words = {
      base + 2 * LINE_BYTES + 24,
      base + 2 * LINE_BYTES + 28,
      base + 2 * LINE_BYTES + 32,
      base + 2 * LINE_BYTES + 36
    };
    fp_burst(op, words, "across sectors");
    words = {base + 3 * LINE_BYTES + 124, base + 4 * LINE_BYTES};
    fp_burst(op, words, "across lines");
    base = alloc_lines(8);
  end

  // fp32 and fp16x2 adds on neighbouring words at once
  fp_adds.delete();
  begin
    logic [31:0] start32;
    logic [31:0] start16;
    int          id;
    start32 = 32'h3f80_0000;
    start16 = 32'h3c00_3c00;
    run_op(0, atomic_req(0, base, AMO_EXCH, 0, {32'd0, start32}, 0, SCOPE_GPU), id);
    run_op(1, atomic_req(0, base + 4, AMO_EXCH, 0, {32'd0, start16}, 0, SCOPE_GPU), id);
    for (int k = 0; k < FP_ADDS_PER_SM; k++) begin
      for (int sm = 0; sm < NUM_SM; sm++) begin
        amo_op_e op;
        op = ((k + sm) % 2 == 0) ? AMO_FADD32 : AMO_FADD16X2;
        fp_adds.push_back('{
                          id:
                          push_req
                          (
                              sm,
                              atomic_req
                              (
                                  1 +
                                  k
                                  % 8,
                                  base
                                  + (
                                  op == AMO_FADD32 ? 0 : 4
                                  ),
                                  op,
                                  0,
                                  {
                                    32'd0, fp_operand(op)
                                  },
                                  0,
                                  SCOPE_GPU)
                          ),
                          addr: base + (op == AMO_FADD32 ? 0 : 4)});
      end
    end
    foreach (fp_adds[k]) wait_done(fp_adds[k].id);
    fp_chain(base, AMO_FADD32, start32, "mixed, fp32 word");
    fp_chain(base + 4, AMO_FADD16X2, start16, "mixed, fp16x2 word");
  end
  quiesce();
endtask

// ===========================================================================
// Dispatch
// ===========================================================================
`define PBL_EDGE_TEST(NAME, CALL) \
  initial begin \
    wait (dispatched); \
    if (test_family == NAME) begin \
      claimed = 1; \
      CALL; \
      $display("%s: %0d cycles simulated", test_name, cycle); \
      finish_test(); \
    end \
  end

`PBL_EDGE_TEST("reconf_edge", test_reconf_edge())
`PBL_EDGE_TEST("mem_r_stress", test_mem_r_stress())
`PBL_EDGE_TEST("sys_attrs", test_sys_attrs())
`PBL_EDGE_TEST("amo_fp_b2b", test_amo_fp_b2b())

`undef PBL_EDGE_TEST
