// =============================================================================
// pbl_top_cover_tests.svh
// Tests written for cover points, included in module tb
// =============================================================================

bit cover_stop;

// Loads and stores on the shared lines and 64-bit adds on a word of the
// warp's own, kept going until cover_stop
task automatic mixed_worker(int sm, int warp, longint amo_word);
  int live[$];
  while (!cover_stop) begin
    longint addr;
    int     pick;
    addr = rand_lines[$urandom_range(rand_lines.size()-1)];
    pick = $urandom_range(99);
    while (live.size() >= 4) begin
      wait_done(live[0]);
      void'(live.pop_front());
    end
    if (pick < 40)
      live.push_back(push_req(
                     sm, load_req(warp, addr, NUM_SECTOR'($urandom_range(15, 1)), random_scope())));
    else if (pick < 70)
      live.push_back(push_req(
                     sm, store_req(warp, addr, random_byte_mask(), random_line(), random_scope())));
    else
      live.push_back(
          push_req(
          sm, atomic_req(warp, amo_word, AMO_ADD, 1, 64'($urandom_range(1000, 1)), 0, SCOPE_GPU)));
  end
  foreach (live[k]) wait_done(live[k]);
endtask

// ===========================================================================
// Every commit step and maintenance beside loads, stores and atomics
// ===========================================================================
task automatic test_cover_step_traffic();
  longint amo_base;
  longint base;
  cfg_reset_values();
  wait_ports_open();
  cfg_two_partitions();

  base = alloc_lines(16);
  rand_lines.delete();
  for (int k = 0; k < 16; k++) rand_lines.push_back(base + k * LINE_BYTES);
  amo_base   = alloc_lines(NUM_SM);

  cover_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    for (int warp = 0; warp < 4; warp++) begin
      fork
        automatic int fork_sm = sm;
        automatic int fork_warp = warp;
        mixed_worker(fork_sm, fork_warp, amo_base + fork_sm * LINE_BYTES + fork_warp * 8);
      join_none
    end
  end

  for (int round = 0; round < 4; round++) begin
    int moved;

    // Ways move between the partitions
    wait_cycles($urandom_range(60, 20));
    cfg_way_mask[0] = (round % 2 == 0) ? 'h0fff : 'h00ff;
    cfg_way_mask[1] = 'hffff & ~cfg_way_mask[0];
    cfg_apply("ways");

    // Buckets of the shared lines move to other slices
    wait_cycles($urandom_range(60, 20));
    for (int k = 0; k < 4; k++) begin
      int bucket;
      bucket = bucket_hash(rand_lines[$urandom_range(rand_lines.size()-1)]);
      cfg_bucket[bucket] = (NUM_SLICE == 1) ? 0 : (cfg_bucket[bucket] + 1) % NUM_SLICE;
    end
    cfg_apply("buckets");

    // An SM changes partition and every carveout changes
    wait_cycles($urandom_range(60, 20));
    moved = $urandom_range(NUM_SM - 1);
    cfg_sm_part[moved] = 1 - cfg_sm_part[moved];
    for (int sm = 0; sm < NUM_SM; sm++) cfg_carve[sm] = (cfg_carve[sm] + 1) % 4;
    cfg_apply("SM and carveouts");

    // Maintenance of each partition
    wait_cycles($urandom_range(60, 20));
    maint_run(MSEL_PART, maint_act_e'(round % 2), round % 2, 0, 0, "partition");
  end

  cover_stop = 1;
  wait fork;
  quiesce();
  read_back();
  quiesce();
  clean_and_compare(rand_lines, "after commits under mixed traffic");
  $display("commit steps under loads, stores and atomics: %0d commits", commit_count);
endtask

// ===========================================================================
// Request, response and memory backpressure together
// ===========================================================================
// 48 warps per SM each keep one miss to a line of its own in flight, so the
// 32 MSHRs run out and loads wait at the port, while the SM stalls its
// responses and the memory its ready signals (set by the test's plusargs)
task automatic test_cover_backpressure();
  longint base;
  base = alloc_lines(NUM_SM * 48 * 6);
  for (int sm = 0; sm < NUM_SM; sm++) begin
    for (int warp = 0; warp < 48; warp++) begin
      fork
        automatic int fork_sm = sm;
        automatic int fork_warp = warp;
        for (int k = 0; k < 6; k++) begin
          longint addr;
          int     id;
          addr = base + longint'((fork_sm * 48 + fork_warp) * 6 + k) * LINE_BYTES;
          run_op(fork_sm, load_req(fork_warp, addr, 4'hf, SCOPE_CTA), id);
        end
      join_none
    end
  end
  wait fork;
  quiesce();
endtask

// ===========================================================================
// Test dispatch
// ===========================================================================
initial begin
  wait (dispatched);
  if (test_family == "cover_step_traffic") begin
    claimed = 1;
    test_cover_step_traffic();
    finish_test();
  end
end

initial begin
  wait (dispatched);
  if (test_family == "cover_backpressure") begin
    claimed = 1;
    test_cover_backpressure();
    finish_test();
  end
end
