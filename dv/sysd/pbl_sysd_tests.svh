// =============================================================================
// pbl_sysd_tests.svh
// Host port test scenarios
// =============================================================================

task automatic wait_open();
  while (!(rst_n && init_d)) @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Directed bursts of every type
// -----------------------------------------------------------------------------
task automatic test_directed();
  longint page;
  page = WINDOW_BASE + 64'h1000;
  wait_open();

  // Full-width INCR write and read back
  u_host.write_burst(make_ax(1, page, 3, 5, AXI_BURST_INCR), 1);
  u_host.wait_idle(2000);
  u_host.read_burst(make_ax(1, page, 3, 5, AXI_BURST_INCR));
  u_host.wait_idle(2000);

  // Narrow INCR from an unaligned address, every size
  for (int size = 0; size < 5; size++) begin
    u_host.write_burst(make_ax(2, page + 64'h100 + size * 64'h40 + 3, 9, size, AXI_BURST_INCR));
    u_host.wait_idle(2000);
    u_host.read_burst(make_ax(2, page + 64'h100 + size * 64'h40, 12, size, AXI_BURST_INCR));
    u_host.wait_idle(2000);
  end

  // Unaligned INCR and FIXED beats with every strobe high: the lanes below
  // the address are outside the transfer and keep their bytes
  u_host.write_burst(make_ax(2, page + 64'h305, 2, 3, AXI_BURST_INCR), 3);
  u_host.write_burst(make_ax(2, page + 64'h353, 1, 4, AXI_BURST_FIXED), 3);
  u_host.write_burst(make_ax(2, page + 64'h389, 1, 5, AXI_BURST_INCR), 3);
  u_host.wait_idle(2000);
  u_host.read_burst(make_ax(2, page + 64'h300, 6, 5, AXI_BURST_INCR));
  u_host.wait_idle(2000);

  // WRAP of 2, 4, 8 and 16 beats starting mid-container
  for (int shift = 0; shift < 4; shift++) begin
    u_host.write_burst(
        make_ax(3, page + 64'h400 + shift * 64'h80 + 64'h20, (2 << shift) - 1, 3, AXI_BURST_WRAP));
    u_host.read_burst(
        make_ax(4, page + 64'h800 + shift * 64'h200 + 64'h60, (2 << shift) - 1, 5, AXI_BURST_WRAP));
    u_host.wait_idle(2000);
    u_host.read_burst(
        make_ax(3, page + 64'h400 + shift * 64'h80 + 64'h8, (2 << shift) - 1, 3, AXI_BURST_WRAP));
    u_host.wait_idle(2000);
  end

  // FIXED: later beats overwrite earlier ones in order
  u_host.write_burst(make_ax(5, page + 64'hc04, 7, 2, AXI_BURST_FIXED), 1);
  u_host.wait_idle(2000);
  u_host.read_burst(make_ax(5, page + 64'hc04, 3, 2, AXI_BURST_FIXED));
  u_host.wait_idle(2000);

  // No strobes at all: no store, OKAY
  u_host.write_burst(make_ax(6, page + 64'hd00, 3, 5, AXI_BURST_INCR), 2);
  u_host.wait_idle(2000);

  // Exclusive read and write: OKAY, and the write updates memory
  u_host.read_burst(make_ax(7, page + 64'he00, 0, 3, AXI_BURST_INCR, 1));
  u_host.write_burst(make_ax(7, page + 64'hf00, 0, 3, AXI_BURST_INCR, 1), 1);
  u_host.wait_idle(2000);
  u_host.read_burst(make_ax(7, page + 64'hf00, 0, 3, AXI_BURST_INCR, 1));
  u_host.wait_idle(2000);

  // Bursts across a 4 KiB boundary are performed as addressed
  u_host.write_burst(make_ax(8, page + 64'hfc0, 7, 5, AXI_BURST_INCR), 1);
  u_host.wait_idle(2000);
  u_host.read_burst(make_ax(8, page + 64'hf80, 15, 4, AXI_BURST_INCR));
  u_host.read_burst(make_ax(9, page + 64'hffe, 3, 1, AXI_BURST_INCR));
  u_host.wait_idle(2000);

  // Longest burst
  u_host.write_burst(make_ax(10, page + 64'h2000, 255, 5, AXI_BURST_INCR));
  u_host.wait_idle(5000);
  u_host.read_burst(make_ax(10, page + 64'h2000, 255, 5, AXI_BURST_INCR));
  u_host.wait_idle(5000);
  check_memory();
endtask

// -----------------------------------------------------------------------------
// Random traffic on several IDs
// -----------------------------------------------------------------------------
task automatic test_rand(int count, int num_ids, longint window);
  wait_open();
  random_traffic(count, num_ids, window);
  u_host.wait_idle(100000);
  $display("%0d writes, %0d reads, %0d R beats; %0d loads and %0d stores at L2",
           u_host.writes_done, u_host.reads_done, u_host.beats_read, u_xbar.loads, u_xbar.stores);
  $display("SLVERR on %0d R beats and %0d B; input queue peak %0d of %0d credits",
           u_host.slverr_beats, u_host.slverr_writes, u_xbar.occupancy_max, XBAR_IN_DEPTH);
  check_memory();
endtask

// -----------------------------------------------------------------------------
// Uncorrectable data errors on some sectors
// -----------------------------------------------------------------------------
task automatic test_errors();
  longint sector;
  for (int n = 0; n < 24; n++) begin
    sector = (WINDOW_BASE + ($urandom % 4096)) / SECTOR_BYTES;
    poison[sector] = 1'b1;
  end
  test_rand(800, 4, 4096);
  if (u_host.slverr_beats == 0 || u_host.slverr_writes == 0)
    tb_error("no SLVERR was returned on R or B");
endtask

// -----------------------------------------------------------------------------
// Reset in mid-traffic, then an access in the first open cycle
// -----------------------------------------------------------------------------
task automatic test_reset_mid();
  for (int round = 0; round < 3; round++) begin
    wait_open();
    stop_traffic = 0;
    fork
      random_traffic(100000, 4, 16384);
    join_none
    repeat (300 + $urandom % 700) @(posedge clk);
    stop_traffic = 1;
    wait fork;
    init_delay = 5 + $urandom % 60;
    do_reset(2 + $urandom % 6);
    resync_memory();

    // Present one write and one read from reset release on; both must be
    // taken in the first cycle the port opens
    u_host.aw_gap_pct = 0;
    u_host.ar_gap_pct = 0;
    u_host.w_gap_pct  = 0;
    u_host.write_burst(make_ax(1, WINDOW_BASE + 64'h3000, 1, 5, AXI_BURST_INCR), 1);
    u_host.read_burst(make_ax(2, WINDOW_BASE + 64'h3800, 1, 5, AXI_BURST_INCR));
    wait_open();
    @(posedge clk);
    @(posedge clk);
    if (first_aw != first_open || first_ar != first_open)
      tb_error($sformatf(
               "first AW at %0d, AR at %0d, port open at %0d", first_aw, first_ar, first_open));
    u_host.wait_idle(4000);
    u_host.aw_gap_pct = 20;
    u_host.ar_gap_pct = 20;
    u_host.w_gap_pct  = 20;
  end
  test_rand(400, 4, 16384);
endtask

// -----------------------------------------------------------------------------
// Read streaming when every sector hits
// -----------------------------------------------------------------------------
task automatic test_stream();
  longint span;
  int     beats;
  real    rate;
  u_xbar.lat_min    = 20;
  u_xbar.lat_max    = 20;
  u_xbar.take_pct   = 100;
  u_host.rready_pct = 100;
  u_host.ar_gap_pct = 0;
  wait_open();
  u_host.r_beat_cycles.delete();
  for (int n = 0; n < 8; n++)
    u_host.read_burst(make_ax(n, WINDOW_BASE + n * 64'h400, 31, 5, AXI_BURST_INCR));
  u_host.wait_idle(4000);
  beats = u_host.r_beat_cycles.size();
  span  = u_host.r_beat_cycles[beats-1] - u_host.r_beat_cycles[0] + 1;
  rate  = real'(beats) / real'(span);
  $display("read stream: %0d beats in %0d cycles, %0.3f beats per cycle", beats, span, rate);
  if (rate < 0.98) tb_error($sformatf("read stream at %0.3f beats per cycle, below 1", rate));
endtask

// -----------------------------------------------------------------------------
// Per-ID completion: a read that misses does not hold up a hit of another ID
// -----------------------------------------------------------------------------
// Two lines on different lanes of the model, one slow and one fast
function automatic void pick_lines(output longint slow, output longint fast);
  slow = WINDOW_BASE + 64'h4000;
  fast = slow + 64'h80;
  while (u_xbar.lane_of(
      LINE_ADDR_W'(fast >> LINE_OFF_W)
  ) == u_xbar.lane_of(
      LINE_ADDR_W'(slow >> LINE_OFF_W)
  ))
  fast += 64'h80;
  u_xbar.line_lat[slow>>LINE_OFF_W] = 400;
  u_xbar.line_lat[fast>>LINE_OFF_W] = 4;
endfunction

// Serial numbers of the bursts in the order they completed
function automatic void expect_first(int first, int second, string what);
  int at_first;
  int at_second;
  at_first  = -1;
  at_second = -1;
  foreach (u_host.done_log[k]) begin
    if (u_host.done_log[k].serial == first) at_first = k;
    if (u_host.done_log[k].serial == second) at_second = k;
  end
  if (at_first < 0 || at_second < 0) tb_error($sformatf("%s: a burst did not complete", what));
  else if (at_first > at_second)
    tb_error($sformatf("%s: burst %0d completed after burst %0d", what, first, second));
endfunction

task automatic test_id_miss_hit();
  longint slow;
  longint fast;
  int     miss;
  int     hit;
  int     same;
  wait_open();
  pick_lines(slow, fast);
  u_host.ar_gap_pct = 0;
  u_host.aw_gap_pct = 0;
  u_host.w_gap_pct = 0;
  u_host.rready_pct = 100;
  u_host.bready_pct = 100;
  u_xbar.take_pct = 100;

  // One beat each: ID 1 hits behind the miss of ID 0
  miss = u_host.serial_next;
  u_host.read_burst(make_ax(0, slow, 0, 5, AXI_BURST_INCR));
  hit = u_host.serial_next;
  u_host.read_burst(make_ax(1, fast, 0, 5, AXI_BURST_INCR));
  u_host.wait_idle(2000);
  expect_first(hit, miss, "single-beat read of ID 1 behind a miss of ID 0");

  // Four beats each, and a hit of the missing ID itself, which must wait
  miss = u_host.serial_next;
  u_host.read_burst(make_ax(0, slow, 3, 5, AXI_BURST_INCR));
  same = u_host.serial_next;
  u_host.read_burst(make_ax(0, fast + 64'h1000, 0, 5, AXI_BURST_INCR));
  hit = u_host.serial_next;
  u_host.read_burst(make_ax(1, fast, 3, 5, AXI_BURST_INCR));
  u_host.wait_idle(2000);
  expect_first(hit, miss, "four-beat read of ID 1 behind a miss of ID 0");
  expect_first(miss, same, "reads of one ID");

  // The same for B: the write of ID 1 is acknowledged first
  miss = u_host.serial_next;
  u_host.write_burst(make_ax(0, slow + 64'h20, 1, 4, AXI_BURST_INCR), 1);
  hit = u_host.serial_next;
  u_host.write_burst(make_ax(1, fast + 64'h20, 1, 4, AXI_BURST_INCR), 1);
  u_host.wait_idle(2000);
  expect_first(hit, miss, "write of ID 1 behind a slow write of ID 0");

  miss = u_host.serial_next;
  u_host.write_burst(make_ax(2, slow + 64'h40, 0, 5, AXI_BURST_INCR), 1);
  same = u_host.serial_next;
  u_host.write_burst(make_ax(2, fast + 64'h40, 0, 5, AXI_BURST_INCR), 1);
  u_host.wait_idle(2000);
  expect_first(miss, same, "writes of one ID");

  // Reads of a missing ID beside a hit stream of another
  miss = u_host.serial_next;
  u_host.read_burst(make_ax(3, slow + 64'h60, 0, 5, AXI_BURST_INCR));
  for (int n = 0; n < 8; n++) u_host.read_burst(make_ax(4, fast, 3, 5, AXI_BURST_INCR));
  hit = u_host.serial_next - 1;
  u_host.wait_idle(4000);
  expect_first(hit, miss, "eight reads of ID 4 behind a miss of ID 3");
  $display("completion order checked on %0d bursts", u_host.done_log.size());
  check_memory();
endtask

// Random traffic on 16 IDs with misses, the read buffer or the write table full
task automatic test_id_rand(int write_pct);
  wait_open();
  u_xbar.miss_pct     = 25;
  u_xbar.miss_lat_min = 150;
  u_xbar.miss_lat_max = 400;
  u_xbar.lat_min      = 2;
  u_xbar.lat_max      = 20;
  u_xbar.take_pct     = 100;
  u_host.rready_pct   = 90;
  u_host.bready_pct   = 90;
  u_host.ar_gap_pct   = 0;
  u_host.aw_gap_pct   = 0;
  u_host.w_gap_pct    = 0;
  random_traffic(2500, 16, 65536, write_pct);
  u_host.wait_idle(200000);
  $display("%0d writes, %0d reads; %0d reads and %0d writes completed ahead of an older burst",
           u_host.writes_done, u_host.reads_done, u_host.r_overtakes, u_host.b_overtakes);
  $display("read buffer peak %0d of %0d slots, write bursts awaiting B peak %0d of %0d",
           read_fill_max, RD_SLOTS_TB, write_fill_max, WR_BURSTS_TB);
  if (write_pct < 100 && u_host.r_overtakes == 0)
    tb_error("no read completed ahead of an older read of another ID");
  if (write_pct > 0 && u_host.b_overtakes == 0)
    tb_error("no B returned ahead of an older write of another ID");
  if (write_pct < 50 && read_fill_max < RD_SLOTS_TB) tb_error("the read buffer never filled");
  if (write_pct >= 50 && write_fill_max < WR_BURSTS_TB) tb_error("the write table never filled");
  check_memory();
endtask

// -----------------------------------------------------------------------------
// Idle handshake: hold the port under traffic, wait for idle, reopen
// -----------------------------------------------------------------------------
task automatic test_idle(int rounds);
  longint start;
  int     waiting;
  wait_open();
  stop_traffic = 0;
  fork
    random_traffic(100000, 16, 16384);
  join_none
  for (int round = 0; round < rounds; round++) begin
    repeat (200 + $urandom % 600) @(posedge clk);
    @(negedge clk) hold = 1'b1;
    waiting = accepted_open;
    start   = cycle;
    while (!idle && cycle - start < 50000) @(posedge clk);
    if (!idle) tb_error("port never reported idle");
    $display("round %0d: %0d bursts open at the hold, idle after %0d cycles", round, waiting,
             cycle - start);
    if (waiting == 0) tb_error("nothing was open when the hold was raised");
    repeat ($urandom % 200) @(posedge clk);
    if (!idle) tb_error("idle dropped while held");
    @(negedge clk) hold = 1'b0;
  end
  stop_traffic = 1;
  wait fork;
  u_host.wait_idle(100000);
  $display("%0d cycles held, %0d idle; %0d writes, %0d reads", held_cycles, idle_cycles,
           u_host.writes_done, u_host.reads_done);
  check_memory();
endtask

// Reset while held, before or after idle, then AR and AW in the first open cycle
task automatic test_idle_reset();
  for (int round = 0; round < 4; round++) begin
    wait_open();
    stop_traffic = 0;
    fork
      random_traffic(100000, 8, 16384);
    join_none
    repeat (300 + $urandom % 500) @(posedge clk);
    @(negedge clk) hold = 1'b1;
    if (round % 2 == 1) begin
      while (!idle) @(posedge clk);
      repeat ($urandom % 20) @(posedge clk);
    end else begin
      repeat ($urandom % 4) @(posedge clk);
      if (accepted_open == 0) tb_error("nothing open at the reset");
    end
    $display("round %0d: reset with the port held, idle %0d, %0d bursts open", round, idle,
             accepted_open);
    // Bursts that the hold kept out may keep the traffic thread waiting for
    // a sector, so its waiting call is cancelled
    stop_traffic  = 1;
    u_host.cancel = 1;
    wait fork;
    u_host.cancel = 0;
    init_delay    = 5 + $urandom % 60;
    do_reset(2 + $urandom % 6);
    resync_memory();

    u_host.aw_gap_pct = 0;
    u_host.ar_gap_pct = 0;
    u_host.w_gap_pct  = 0;
    u_host.write_burst(make_ax(1, WINDOW_BASE + 64'h3000, 1, 5, AXI_BURST_INCR), 1);
    u_host.read_burst(make_ax(2, WINDOW_BASE + 64'h3800, 1, 5, AXI_BURST_INCR));
    wait_open();
    @(posedge clk);
    @(posedge clk);
    if (first_aw != first_open || first_ar != first_open)
      tb_error($sformatf(
               "first AW at %0d, AR at %0d, port open at %0d", first_aw, first_ar, first_open));
    u_host.wait_idle(4000);
    u_host.aw_gap_pct = 20;
    u_host.ar_gap_pct = 20;
    u_host.w_gap_pct  = 20;
  end
  test_rand(400, 8, 16384);
endtask

task automatic run_test(string name);
  case (name)
    "directed":    test_directed();
    "rand":        test_rand(3000, 4, 16384);
    "rand_hot":    test_rand(3000, 8, 1024);
    "rand_bp": begin
      u_host.rready_pct = 35;
      u_host.bready_pct = 35;
      u_host.w_gap_pct  = 50;
      u_host.aw_gap_pct = 5;
      u_xbar.lat_max    = 200;
      u_xbar.take_pct   = 40;
      test_rand(1500, 4, 8192);
    end
    "junk_strobe": begin
      u_host.junk_strobe_pct = 50;
      test_rand(1000, 4, 8192);
    end
    "errors":      test_errors();
    "reset_mid":   test_reset_mid();
    "stream":      test_stream();
    "id_miss_hit": test_id_miss_hit();
    "id_rand":     test_id_rand(10);
    "id_rand_b":   test_id_rand(90);
    "idle":        test_idle(10);
    "idle_bp": begin
      u_host.rready_pct = 30;
      u_host.bready_pct = 30;
      u_host.w_gap_pct  = 50;
      u_xbar.lat_max    = 200;
      u_xbar.take_pct   = 40;
      test_idle(6);
    end
    "idle_reset":  test_idle_reset();
    default:       tb_error($sformatf("unknown test %s", name));
  endcase
endtask
