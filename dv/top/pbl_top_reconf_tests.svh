// =============================================================================
// pbl_top_reconf_tests.svh
// Reconfiguration and maintenance tests, included in module tb
// =============================================================================

// ===========================================================================
// Illegal shadow sets
// ===========================================================================
// Shadow-set faults, each with the code a commit must answer
localparam int NUM_ILLEGAL = 9;

function automatic string illegal_name(int kind);
  case (kind)
    0: return "way in two masks";
    1: return "empty mask of a partition with an SM";
    2: return "quota of 97";
    3: return "quota 0 of a partition with an SM";
    4: return "bucket to a missing slice";
    5: return "carveout code 4";
    6: return "empty mask of the host partition";
    7: return "quota 0 of the host partition";
    default: return "overlap and quota of 97 together";
  endcase
endfunction

// Spoils the shadow copy one way; returns the code the commit must answer
function automatic int make_illegal(int kind);
  case (kind)
    0: begin
      cfg_way_mask[1] |= 'h0001;
      return WAY_OVERLAP;
    end
    1: begin
      cfg_way_mask[1] = 0;
      return EMPTY_MASK;
    end
    2: begin
      cfg_quota[$urandom_range(NUM_PART-1)] = 97;
      return QUOTA_RANGE;
    end
    3: begin
      cfg_quota[1] = 0;
      return QUOTA_ZERO;
    end
    4: begin
      // Every slice exists in the full build, so a slice number past the
      // build needs a reduced one
      if (NUM_SLICE == MAX_SLICE) return COMMIT_OK;
      cfg_bucket[$urandom_range(NUM_BUCKET-1)] = NUM_SLICE +
          $urandom_range(MAX_SLICE - 1 - NUM_SLICE);
      return BUCKET_SLICE;
    end
    5: begin
      cfg_carve[$urandom_range(NUM_SM-1)] = 4 + $urandom_range(11);
      return CARVEOUT_CODE;
    end
    6: begin
      // Partition 7 owns no SM; only the host makes its empty mask illegal
      cfg_host_part = 7;
      return VARIANT == 0 ? HOST_EMPTY : COMMIT_OK;
    end
    7: begin
      cfg_host_part   = 7;
      cfg_way_mask[7] = 'h8000;
      cfg_way_mask[1] &= 'h7fff;
      return VARIANT == 0 ? HOST_EMPTY : COMMIT_OK;
    end
    default: begin
      cfg_way_mask[0] |= 'h0100;
      cfg_quota[1] = 97;
      return WAY_OVERLAP;
    end
  endcase
endfunction

// The shadow copy of the two-partition set-up, without a commit
function automatic void cfg_two_partitions_shadow();
  cfg_host_part = 0;
  foreach (cfg_bucket[b]) cfg_bucket[b] = bucket_slice[b];
  for (int p = 0; p < NUM_PART; p++) begin
    cfg_way_mask[p] = live_way_mask[p];
    cfg_quota[p]    = (p < 2) ? 48 : 0;
  end
  for (int sm = 0; sm < MAX_SM; sm++) begin
    cfg_sm_part[sm] = live_sm_part[sm];
    cfg_carve[sm]   = smem_ways[sm] / 2;
  end
endfunction

task automatic read_commit_code(output int code);
  logic [APB_DATA_W-1:0] status;
  u_apb.read(REG_STATUS, status);
  code = int'(status[STATUS_CODE_LSB+:STATUS_CODE_W]);
endtask

task automatic cfg_commit_wait(output int code);
  logic [APB_DATA_W-1:0] status;
  do u_apb.read(REG_STATUS, status); while (status[STATUS_BUSY_BIT] && !finished);
  code = int'(status[STATUS_CODE_LSB+:STATUS_CODE_W]);
  if (code == COMMIT_OK) cfg_make_live();
endtask

// ===========================================================================
// Configuration steps
// ===========================================================================
function automatic void cfg_reset_values();
  foreach (cfg_way_mask[p]) begin
    cfg_way_mask[p] = (p == 0) ? 'hffff : 0;
    cfg_quota[p]    = (p == 0) ? L2_MSHRS : 0;
  end
  foreach (cfg_sm_part[sm]) begin
    cfg_sm_part[sm] = 0;
    cfg_carve[sm]   = 0;
  end
  foreach (cfg_bucket[b]) cfg_bucket[b] = b % NUM_SLICE;
  cfg_host_part = 0;
  cfg_make_live();
endfunction

task automatic cfg_write_shadow();
  pbl_top_cfg::write_shadow();
endtask

// Writes COMMIT and polls STATUS until the sequencer is idle; returns the
// error code and the cycles from the COMMIT write to the idle read
task automatic cfg_commit(output int code, output longint took, input bit wait_idle = 1);
  pbl_top_cfg::commit(code, took, wait_idle);
endtask

task automatic cfg_apply(string what);
  pbl_top_cfg::apply(what);
endtask

// Two partitions: the lower half of the SMs in partition 0 with ways
// 0 to 7, the upper half in partition 1 with ways 8 to 15
task automatic cfg_two_partitions(int mask0 = 'h00ff, int mask1 = 'hff00);
  cfg_way_mask[0] = mask0;
  cfg_way_mask[1] = mask1;
  cfg_quota[0]    = 48;
  cfg_quota[1]    = 48;
  for (int sm = 0; sm < MAX_SM; sm++) cfg_sm_part[sm] = (sm < (NUM_SM + 1) / 2) ? 0 : 1;
  cfg_apply("two partitions");
endtask

// ===========================================================================
// Maintenance through the registers
// ===========================================================================
task automatic maint_run(maint_sel_e sel, maint_act_e act, int part, longint lo, longint hi,
                         string what);
  pbl_top_cfg::maint_run(sel, act, part, lo, hi, what);
endtask

// Clean of every partition that owns ways, then the memory image of the
// lines must equal the model's final values
task automatic clean_and_compare(longint lines[$], string what);
  int wrong;
  quiesce();
  for (int p = 0; p < NUM_PART; p++) begin
    if (live_way_mask[p] != 0)
      maint_run(MSEL_PART, MACT_CLEAN, p, 0, 0, $sformatf("clean p%0d", p));
  end
  wrong = 0;
  foreach (lines[k]) wrong += check_image(lines[k], LINE_BYTES, 0, what);
  $display("%s: %0d lines compared with the model, %0d wrong bytes", what, lines.size(), wrong);
endtask

// ===========================================================================
// Address helpers
// ===========================================================================
// Lines from base upward, count per (slice, set) under the current table
function automatic void lines_per_set(longint base, int count, ref longint lines[$]);
  int     taken[int];
  longint addr;
  addr = base;
  while (lines.size() < count * NUM_SLICE * SLICE_SETS) begin
    int key;
    key = slice_of_line(addr, NUM_SLICE) * SLICE_SETS + int'((addr >> LINE_OFF_W) % SLICE_SETS);
    if (!taken.exists(key)) taken[key] = 0;
    if (taken[key] < count) begin
      taken[key]++;
      lines.push_back(addr);
    end
    addr += LINE_BYTES;
  end
  if (addr > next_line_addr) next_line_addr = addr;
endfunction

function automatic void lines_in_bucket(longint base, int bucket, int count, ref longint lines[$]);
  longint addr;
  addr = base;
  while (lines.size() < count) begin
    if (bucket_hash(addr) == bucket) lines.push_back(addr);
    addr += LINE_BYTES;
  end
  if (addr > next_line_addr) next_line_addr = addr;
endfunction

task automatic sweep(longint lines[$], int first_sm, int num_sms, bit write, bit sparse = 0);
  pbl_top_cfg::sweep(lines, first_sm, num_sms, write, sparse);
endtask

function automatic longint total_mem_reads();
  longint sum;
  sum = 0;
  for (int port = 0; port < NUM_SLICE; port++) sum += mem_rd_bursts[port];
  return sum;
endfunction

function automatic longint total_mem_write_beats();
  longint sum;
  sum = 0;
  for (int port = 0; port < NUM_SLICE; port++) sum += mem_wr_beats[port];
  return sum;
endfunction

function automatic longint bytes_of(int first_sm, int num_sms);
  longint sum;
  sum = 0;
  for (int sm = first_sm; sm < first_sm + num_sms; sm++) sum += sm_rsp_bytes[sm];
  return sum;
endfunction

// ===========================================================================
// Isolation target
// ===========================================================================
// Partition 0 holds 8 dirty lines in every set of every slice and shrinks
// to 4 ways while partition 1 streams hits from its own 8 ways
task automatic test_isolation();
  longint p0_lines     [$];
  longint p1_lines     [$];
  longint fresh        [$];
  int     half;
  int     code;
  longint took;
  longint bytes_start;
  longint window_start;
  real    bw_alone;
  real    bw_shrink;
  longint beats_start;
  longint beats;
  longint reads_before;
  half = (NUM_SM + 1) / 2;
  rsp_stall_pct = 0;
  req_gap_pct = 0;
  mem_stall_pct = 0;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();

  // Partition 0: every set of its 8 ways dirty; partition 1: 4 lines per set.
  // The dirty lines are written sparsely because the reference model keeps
  // about 4 KB per written byte, and whole lines at full size (32,768 of
  // them) took it past 18 GB.
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 12), 8, p0_lines);
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 8), 4, p1_lines);
  sweep(p0_lines, 0, half, 1, 1);
  sweep(p1_lines, half, NUM_SM - half, 0);
  quiesce();

  // Undisturbed bandwidth of partition 1
  feed_stop = 0;
  for (int sm = half; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      feed_loads(fork_sm, p1_lines, 0, 48);
    join_none
  end
  wait_cycles(1000);
  bytes_start  = bytes_of(half, NUM_SM - half);
  window_start = cycle;
  wait_cycles(4000);
  bw_alone = real'(bytes_of(half, NUM_SM - half) - bytes_start) / real'(cycle - window_start);

  // Shrink partition 0 while the stream runs
  cfg_way_mask[0] = 'h000f;
  cfg_write_shadow();
  beats_start = total_mem_write_beats();
  bytes_start = bytes_of(half, NUM_SM - half);
  cfg_commit(code, took);
  bw_shrink = real'(bytes_of(half, NUM_SM - half) - bytes_start) / real'(took);
  beats = total_mem_write_beats() - beats_start;
  feed_stop = 1;
  wait fork;
  quiesce();
  if (code != COMMIT_OK) begin
    tb_error($sformatf("shrink commit rejected with code %0d", code));
    return;
  end

  $display("isolation: partition 1 hit bandwidth %0.2f B/clk alone, %0.2f B/clk during the shrink",
           bw_alone, bw_shrink);
  $display(
      "isolation: partition 1 kept %0.1f%% (target 90%%); shrink took %0d cycles (target 12000)",
      100.0 * bw_shrink / bw_alone, took);
  $display("isolation: %0d write-back beats during the shrink, %0d expected for 4 dirty ways",
           beats, NUM_SLICE * SLICE_SETS * 4 * NUM_SECTOR);
  if (beats < NUM_SLICE * SLICE_SETS * 4 * NUM_SECTOR * 9 / 10)
    tb_error($sformatf("only %0d write-back beats: the leaving ways were not all dirty", beats));
  if (bw_shrink < 0.9 * bw_alone)
    tb_error($sformatf(
             "partition 1 kept %0.1f%% of its bandwidth, target 90%%", 100.0 * bw_shrink / bw_alone
             ));
  if (took > 12000) tb_error($sformatf("shrink took %0d cycles, target 12000", took));

  // Partition 0 now thrashes its 4 ways; partition 1 must still hit in all
  // of its lines, so no partition allocated outside its mask
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 12), 8, fresh);
  sweep(fresh, 0, half, 0);
  quiesce();
  reads_before = total_mem_reads();
  sweep(p1_lines, half, NUM_SM - half, 0);
  quiesce();
  if (total_mem_reads() != reads_before)
    tb_error($sformatf(
             "partition 1 missed %0d times after partition 0 thrashed its new ways",
             total_mem_reads() - reads_before
             ));

  // Every dirty byte of partition 0 is still there
  sweep(p0_lines, 0, half, 0);
  quiesce();
endtask

// ===========================================================================
// Directed corner cases
// ===========================================================================
// Atomics from every SM to one word, and stores and loads to other lines of
// the bucket, while the bucket moves to another slice
task automatic test_reconf_atomic_migrate();
  longint lines  [$];
  int     bucket;
  int     code;
  longint took;
  cfg_reset_values();
  wait_ports_open();
  for (int round = 0; round < 4; round++) begin
    lines.delete();
    bucket = $urandom_range(NUM_BUCKET - 1);
    lines_in_bucket(alloc_lines(4096), bucket, 8, lines);
    rand_lines.delete();
    for (int k = 1; k < 8; k++) rand_lines.push_back(lines[k]);
    sweep(rand_lines, 0, NUM_SM, 1);
    fork
      test_atomic_stream(lines[0] + 8 * $urandom_range(15));
      for (int sm = 0; sm < NUM_SM; sm++) begin
        fork
          automatic int fork_sm = sm;
          random_worker(fork_sm, 20, 40, 4, 0);
        join_none
      end
      begin
        wait_cycles($urandom_range(60, 5));
        cfg_bucket[bucket] = (cfg_bucket[bucket] + 1 + $urandom_range(NUM_SLICE - 1)) % NUM_SLICE;
        if (NUM_SLICE == 1) cfg_bucket[bucket] = 0;
        cfg_apply($sformatf("bucket %0d to slice %0d", bucket, cfg_bucket[bucket]));
      end
    join
    wait fork;
    quiesce();
  end
  read_back();
  quiesce();
endtask

// Misses in flight with 400-cycle memory latency when partition 0's ways
// leave it
task automatic test_reconf_way_mshr();
  longint lines        [$];
  longint fresh        [$];
  int     ids          [$];
  int     half;
  longint reads_before;
  half = (NUM_SM + 1) / 2;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  mem_fixed_lat = 1;
  mem_lat       = 400;
  for (int round = 0; round < 3; round++) begin
    lines.delete();
    lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 4), 2, lines);

    // Half the lines dirty, then misses on the rest while the ways move
    for (int k = 0; k < lines.size(); k += 2)
    ids.push_back(
        push_req(k % half, store_req(k % 32, lines[k], random_byte_mask(), random_line(), SCOPE_GPU)
        ));
    foreach (ids[k]) wait_done(ids[k]);
    ids.delete();
    for (int k = 1; k < lines.size(); k += 2) begin
      while (outstanding(k % half) >= 48) @(posedge clk);
      ids.push_back(push_req(k % half, load_req(k % 32, lines[k], 4'hf, SCOPE_GPU)));
      if (k == 41) begin
        fork
          begin
            cfg_way_mask[0] = (round % 2 == 0) ? 'h000f : 'h00ff;
            cfg_apply("partition 0 ways with misses outstanding");
          end
        join_none
      end
    end
    foreach (ids[k]) wait_done(ids[k]);
    ids.delete();
    wait fork;
    quiesce();

    // Read back every line from all SMs at once. One blocking load at a
    // time took about 100,000 cycles a round at this memory latency.
    sweep(lines, 0, NUM_SM, 0);
    quiesce();
  end
  mem_fixed_lat = 0;

  // After the last commit partition 0 allocates only in its own ways
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 6), 4, fresh);
  sweep(fresh[0:NUM_SLICE*SLICE_SETS*2-1], half, NUM_SM - half, 0);
  sweep(lines, 0, half, 0);
  sweep(fresh, 0, half, 0);
  reads_before = total_mem_reads();
  sweep(fresh[0:NUM_SLICE*SLICE_SETS*2-1], half, NUM_SM - half, 0);
  if (total_mem_reads() != reads_before)
    tb_error($sformatf("partition 1 lost %0d lines to partition 0", total_mem_reads() - reads_before
             ));
endtask

// Every SM of partition 1 moves to partition 0 and partition 1's ways go
// to partition 0 in one commit, while those SMs have traffic in flight
task automatic test_reconf_empty_part();
  longint lines     [$];
  int     idle_seen;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  rand_lines.delete();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 2), 1, lines);
  for (int k = 0; k < 16; k++) rand_lines.push_back(lines[k]);
  for (int round = 0; round < 2; round++) begin
    for (int sm = 0; sm < NUM_SM; sm++) begin
      fork
        automatic int fork_sm = sm;
        random_worker(fork_sm, 0, 100, 4, 3);
      join_none
    end
    wait_cycles($urandom_range(200, 50));
    if (round == 0) begin
      for (int sm = 0; sm < MAX_SM; sm++) cfg_sm_part[sm] = 0;
      cfg_way_mask[0] = 'hffff;
      cfg_way_mask[1] = 0;
      cfg_quota[0]    = 96;
      cfg_quota[1]    = 0;
      cfg_apply("empty partition 1");
    end else begin
      cfg_two_partitions();
    end
    wait fork;
    quiesce();
  end
  read_back();
  quiesce();
  clean_and_compare(rand_lines, "after emptying a partition");
endtask

// Every SM streams requests to lines of one bucket while it moves and the
// old slice's write responses are slow, so the hold queues fill
task automatic test_reconf_hold_full();
  longint lines     [$];
  int     bucket;
  int     old_slice;
  cfg_reset_values();
  wait_ports_open();
  bucket    = $urandom_range(NUM_BUCKET - 1);
  old_slice = cfg_bucket[bucket];
  lines_in_bucket(alloc_lines(8192), bucket, 24, lines);
  rand_lines = lines;
  sweep(lines, 0, NUM_SM, 1);

  // Dirty lines of the bucket leave the old slice slowly
  mem_b_extra[old_slice] = 1500;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    for (int warp = 0; warp < 8; warp++) begin
      fork
        automatic int fork_sm = sm;
        automatic int fork_warp = warp;
        random_worker(fork_sm, fork_warp, 60, 8, 0);
      join_none
    end
  end
  wait_cycles(100);
  cfg_bucket[bucket] = (old_slice + 1) % NUM_SLICE;
  cfg_apply($sformatf("bucket %0d from slice %0d with slow write responses", bucket, old_slice));
  wait fork;
  mem_b_extra[old_slice] = 0;
  quiesce();
  read_back();
  quiesce();
  clean_and_compare(lines, "bucket moved with full hold queues");
endtask

// Illegal commits are rejected whole with their code and change nothing
task automatic expect_code(int expected, string what);
  logic [APB_DATA_W-1:0] status;
  u_apb.read(REG_STATUS, status);
  if (int'(status[STATUS_CODE_LSB+:STATUS_CODE_W]) != expected)
    tb_error(
        $sformatf(
        "%s: STATUS.ERROR %0d, expected %0d", what, status[STATUS_CODE_LSB+:STATUS_CODE_W], expected
        ));
  else $display("%s: code %0d", what, expected);
endtask

// The live registers must equal the model's committed configuration
task automatic check_live(string what);
  for (int p = 0; p < NUM_PART; p++)
    expect_reg(REG_WAY_MASK + LIVE_OFFSET + 4 * p, APB_DATA_W'(live_way_mask[p]), 32'hffff);
  for (int r = 0; r < 8; r++) begin
    logic [APB_DATA_W-1:0] word;
    for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(bucket_slice[8*r+k]);
    expect_reg(REG_BUCKET + LIVE_OFFSET + 4 * r, word);
  end
  if (error_count != 0) $display("live registers differ from the model after %s", what);
endtask

task automatic test_reconf_illegal();
  int     code;
  longint took;
  longint lines[$];
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 2), 1, lines);
  rand_lines = lines[0:15];
  u_apb.write(REG_IRQ_STATUS, 32'h7f);
  for (int kind = 0; kind < NUM_ILLEGAL; kind++) begin
    int expected;
    cfg_two_partitions_shadow();
    expected = make_illegal(kind);
    if (expected == COMMIT_OK) continue;
    cfg_write_shadow();
    cfg_commit(code, took);
    if (code != expected)
      tb_error(
          $sformatf(
          "illegal commit (%s) answered code %0d, expected %0d", illegal_name(kind), code, expected
          ));
    else $display("illegal commit (%s): code %0d in %0d cycles", illegal_name(kind), code, took);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_REJECT, 32'h1 << IRQ_REJECT);
    u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_REJECT);
    check_live(illegal_name(kind));

    // Traffic still runs in the committed configuration
    fork
      random_worker(0, 1, 20, 4, 0);
      random_worker(NUM_SM - 1, 1, 20, 4, 0);
    join
  end
  cfg_two_partitions_shadow();
  cfg_write_shadow();

  // Requests while a long shrink runs: COMMIT (code 1), a shadow write
  // (PSLVERR), MAINT_CMD (code 8); the shrink still completes
  begin
    longint dirty[$];
    lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 12), 8, dirty);
    sweep(dirty, 0, (NUM_SM + 1) / 2, 1);
    cfg_way_mask[0] = 'h000f;
    cfg_write_shadow();
    cfg_commit(code, took, 0);
    wait_cycles(10);
    expect_code(COMMIT_OK, "shrink accepted");
    u_apb.write(REG_COMMIT, 32'h1);
    expect_code(COMMIT_BUSY, "COMMIT while a commit runs");
    u_apb.write(REG_WAY_MASK, 32'h00ff, 1);
    u_apb.write(REG_MAINT_CMD, maint_cmd_word(MSEL_PART, MACT_CLEAN, 0));
    expect_code(MAINT_BUSY, "MAINT_CMD while a commit runs");
    cfg_commit_wait(code);
    cfg_make_live();
    expect_reg(REG_WAY_MASK, 32'h000f, 32'hffff);
    check_live("a commit with rejected requests beside it");
    sweep(dirty, 0, (NUM_SM + 1) / 2, 0);
  end

  // MAINT_CMD with SEL 3, and COMMIT while a maintenance command runs
  u_apb.write(REG_MAINT_CMD, 32'h3);
  expect_code(MAINT_SEL, "MAINT_CMD with SEL 3");
  u_apb.write(REG_MAINT_CMD, maint_cmd_word(MSEL_PART, MACT_CLEAN, 0));
  u_apb.write(REG_COMMIT, 32'h1);
  expect_code(COMMIT_BUSY, "COMMIT while maintenance runs");
  cfg_commit_wait(code);
  quiesce();
  read_back();
  quiesce();
endtask

// Reset while a shrink with dirty ways runs, then requests from the first
// cycle after reset, and a commit after it
task automatic test_reconf_reset();
  longint dirty     [$];
  int     first     [$];
  longint reset_end;
  longint base;
  int     code;
  longint took;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 12), 8, dirty);
  sweep(dirty, 0, (NUM_SM + 1) / 2, 1);
  rand_lines = dirty[0:15];
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 0, 1000, 4, 0);
    join_none
  end
  cfg_way_mask[0] = 'h000f;
  cfg_write_shadow();
  cfg_commit(code, took, 0);
  wait_cycles($urandom_range(300, 50));
  rst_n <= 1'b0;
  wait_cycles(2);
  disable fork;
  wait_cycles(8);
  for (int sm = 0; sm < NUM_SM; sm++) drop_all(sm);
  cfg_reset_values();

  base = alloc_lines(8);
  for (int sm = 0; sm < NUM_SM; sm++)
    first.push_back(push_req(sm, load_req(1, base + sm % 8 * LINE_BYTES, 4'hf, SCOPE_GPU)));
  @(negedge clk);
  rst_n <= 1'b1;
  reset_end = cycle;
  foreach (first[k]) wait_done(first[k]);
  $display("first requests after a reset in mid-commit accepted %0d cycles after reset",
           ops[first[0]].t_accept - reset_end);

  // Reset values are back and a new commit works
  expect_reg(REG_WAY_MASK, 32'hffff, 32'hffff);
  expect_reg(REG_WAY_MASK + LIVE_OFFSET, 32'hffff, 32'hffff);
  cfg_two_partitions();

  // Reset in the middle of a maintenance command, then a load in the
  // first cycle after it
  dirty.delete();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 6), 4, dirty);
  sweep(dirty, 0, (NUM_SM + 1) / 2, 1);
  u_apb.write(REG_MAINT_CMD, maint_cmd_word(MSEL_PART, MACT_CLEAN_INV, 0));
  wait_cycles($urandom_range(100, 20));
  rst_n <= 1'b0;
  wait_cycles(10);
  cfg_reset_values();
  first.delete();
  base = alloc_lines(8);
  for (int sm = 0; sm < NUM_SM; sm++)
    first.push_back(push_req(sm, load_req(1, base + sm % 8 * LINE_BYTES, 4'hf, SCOPE_GPU)));
  @(negedge clk);
  rst_n <= 1'b1;
  foreach (first[k]) wait_done(first[k]);
  expect_reg(REG_STATUS, 32'h1, 32'h3);
  cfg_two_partitions();
  rand_lines.delete();
  for (int k = 0; k < 8; k++) rand_lines.push_back(base + k * LINE_BYTES);
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 2, 100, 4, 5);
    join_none
  end
  wait fork;
  quiesce();
  read_back();
  quiesce();
endtask

// DR-04: lines of a bucket are evicted dirty just before the bucket moves,
// the old slice's B responses are slow, and another SM reads the lines
// after the flip
task automatic test_reconf_dr04();
  cfg_reset_values();
  wait_ports_open();
  for (int round = 0; round < 3; round++) begin
    longint              lines     [$];
    int                  bucket;
    int                  old_slice;
    logic   [LINE_W-1:0] rdata;
    bucket    = $urandom_range(NUM_BUCKET - 1);
    old_slice = cfg_bucket[bucket];
    lines_in_bucket(alloc_lines(16384), bucket, 4, lines);

    // Dirty the lines, then push them out with 20 more lines of their set
    // and slice, loaded through another SM
    foreach (lines[k]) store(0, k, lines[k], random_byte_mask(), random_line(), SCOPE_GPU);
    mem_b_extra[old_slice] = 2000 + 500 * round;
    foreach (lines[k]) test_evict_set(lines[k]);

    cfg_bucket[bucket] = (old_slice + 1 + round) % NUM_SLICE;
    cfg_apply($sformatf("bucket %0d from slice %0d just after evictions", bucket, old_slice));
    foreach (lines[k]) load(NUM_SM - 1, 3, lines[k], 4'hf, SCOPE_GPU, rdata);
    mem_b_extra[old_slice] = 0;
    quiesce();
  end
endtask

// ===========================================================================
// Random traffic across repeated commits
// ===========================================================================
bit reconf_stop;

task automatic random_commit();
  case ($urandom_range(
      3
  ))
    0: begin
      int split;
      split = 4 * $urandom_range(3, 1);
      cfg_way_mask[0] = (1 << split) - 1;
      cfg_way_mask[1] = 'hffff & ~cfg_way_mask[0];
    end
    1: begin
      repeat ($urandom_range(4, 1))
          cfg_bucket[$urandom_range(NUM_BUCKET-1)] = $urandom_range(NUM_SLICE - 1);
    end
    2: begin
      for (int sm = 0; sm < NUM_SM; sm++) cfg_carve[sm] = $urandom_range(3);
    end
    default: begin
      int sm;
      sm = $urandom_range(NUM_SM - 1);
      cfg_sm_part[sm] = 1 - cfg_sm_part[sm];
    end
  endcase
  cfg_apply("random");
endtask

task automatic test_reconf_rand(int commits);
  longint base;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();
  rand_lines.delete();
  base = alloc_lines(24 * SLICE_SETS);
  for (int k = 0; k < 24; k++) rand_lines.push_back(base + longint'(k) * SLICE_SETS * LINE_BYTES);
  for (int k = 0; k < 8; k++) rand_lines.push_back(base + k * LINE_BYTES + 7 * LINE_BYTES);
  reconf_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    for (int warp = 0; warp < 3; warp++) begin
      fork
        automatic int fork_sm = sm;
        automatic int fork_warp = warp;
        while (!reconf_stop) random_worker(fork_sm, fork_warp, 20, 4, 3);
      join_none
    end
  end
  for (int k = 0; k < commits; k++) begin
    wait_cycles($urandom_range(400, 50));
    random_commit();
  end
  reconf_stop = 1;
  wait fork;
  quiesce();
  read_back();
  quiesce();
  $display("%0d commits under random traffic", commits);
  clean_and_compare(rand_lines, "after random commits");
endtask

// ===========================================================================
// Maintenance by partition, range and host-coherent attribute
// ===========================================================================
task automatic test_maint();
  longint part_lines [$];
  longint range_lines[$];
  longint hc_lines   [$];
  longint busy_lines [$];
  longint base;
  int     half;
  half = (NUM_SM + 1) / 2;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();

  // Partition 1's lines, a range of partition 0's, and hc lines of
  // partition 0, all dirty; other lines stay busy throughout
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 3), 2, part_lines);
  base = alloc_lines(64);
  for (int k = 0; k < 64; k++) range_lines.push_back(base + k * LINE_BYTES);
  base = alloc_lines(32);
  for (int k = 0; k < 32; k++) begin
    hc_lines.push_back(base + k * LINE_BYTES);
    hc_line[base+k*LINE_BYTES] = 1;
  end
  base = alloc_lines(16);
  for (int k = 0; k < 16; k++) busy_lines.push_back(base + k * LINE_BYTES);
  sweep(part_lines, half, NUM_SM - half, 1);
  sweep(range_lines, 0, half, 1);
  sweep(hc_lines, 0, half, 1);

  rand_lines  = busy_lines;
  reconf_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      while (!reconf_stop) random_worker(fork_sm, 5, 20, 4, 3);
    join_none
  end

  for (int act = 0; act < 2; act++) begin
    int wrong;
    maint_run(MSEL_PART, maint_act_e'(act), 1, 0, 0, "partition 1");
    maint_run(MSEL_RANGE, maint_act_e'(act), 0, range_lines[0], range_lines[$], "range");
    maint_run(MSEL_HC, maint_act_e'(act), 0, 0, 0, "hc lines");
    wrong = 0;
    foreach (part_lines[k]) wrong += check_image(part_lines[k], LINE_BYTES, 0, "partition clean");
    foreach (range_lines[k]) wrong += check_image(range_lines[k], LINE_BYTES, 0, "range clean");
    // The hc bit is ignored in D, so the command selects nothing there
    if (VARIANT != 0)
      foreach (hc_lines[k]) wrong += check_image(hc_lines[k], LINE_BYTES, 1, "hc clean");

    // After a clean-invalidate by hc, the next GPU-scope load misses and
    // reads what the host wrote since
    if (VARIANT != 0 && act == int'(MACT_CLEAN_INV)) begin
      foreach (hc_lines[k]) begin
        byte unsigned value;
        agent_write_byte(0, hc_lines[k] + 5, 8'(k + 1));
        load_byte(0, 0, hc_lines[k] + 5, SCOPE_GPU, value);
        if (value != 8'(k + 1))
          tb_error($sformatf(
                   "hc line 0x%010x still cached after clean-invalidate by hc", hc_lines[k]));
      end
    end
    $display("maintenance %s: %0d lines compared, %0d wrong bytes",
             act ? "clean-invalidate" : "clean",
             part_lines.size() + range_lines.size() + hc_lines.size(), wrong);

    // New data for the next pass, read back through the model
    sweep(range_lines, 0, half, 1);
    sweep(part_lines, half, NUM_SM - half, 0);
  end
  reconf_stop = 1;
  wait fork;
  quiesce();
  read_back();
  quiesce();
endtask
