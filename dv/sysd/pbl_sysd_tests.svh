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

task automatic run_test(string name);
  case (name)
    "directed":  test_directed();
    "rand":      test_rand(3000, 4, 16384);
    "rand_hot":  test_rand(3000, 8, 1024);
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
    "errors":    test_errors();
    "reset_mid": test_reset_mid();
    "stream":    test_stream();
    default:     tb_error($sformatf("unknown test %s", name));
  endcase
endtask
