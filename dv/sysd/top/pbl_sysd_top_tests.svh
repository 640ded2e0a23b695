// =============================================================================
// pbl_sysd_top_tests.svh
// Host port scenarios through the whole block
// =============================================================================

function automatic ax_t make_ax(int id, longint addr, int len, int size, logic [1:0] burst,
                                bit lock = 0);
  ax_t ax;
  ax.id    = id;
  ax.addr  = addr;
  ax.len   = len;
  ax.size  = size;
  ax.burst = burst;
  ax.lock  = lock;
  return ax;
endfunction

function automatic ax_t rand_ax(int num_ids, longint window);
  ax_t ax;
  int  kind;
  ax.id   = $urandom % num_ids;
  ax.size = $urandom % 6;
  ax.lock = ($urandom % 8) == 0;
  kind    = $urandom % 10;
  ax.addr = WINDOW_BASE + ($urandom % window);
  if (kind < 6) begin
    ax.burst = AXI_BURST_INCR;
    ax.len   = (($urandom % 6) == 0) ? $urandom % 32 : $urandom % 8;
  end else if (kind < 8) begin
    ax.burst = AXI_BURST_WRAP;
    ax.len   = (2 << ($urandom % 4)) - 1;
    ax.addr  = (ax.addr >> ax.size) << ax.size;
  end else begin
    ax.burst = AXI_BURST_FIXED;
    ax.len   = $urandom % 8;
  end
  return ax;
endfunction

// Every line of the window read back in full-width bursts
task automatic read_back(longint window);
  for (longint offset = 0; offset < window; offset += 512)
    u_host.read_burst(make_ax(int'(offset / 512) % 4, WINDOW_BASE + offset, 15, 5, AXI_BURST_INCR));
  u_host.wait_idle(50000);
endtask

// -----------------------------------------------------------------------------
// First access at port opening, then one burst of each kind
// -----------------------------------------------------------------------------
task automatic test_smoke();
  u_host.aw_gap_pct = 0;
  u_host.ar_gap_pct = 0;
  u_host.w_gap_pct  = 0;
  u_host.write_burst(make_ax(1, WINDOW_BASE, 3, 5, AXI_BURST_INCR), 1);
  u_host.read_burst(make_ax(2, WINDOW_BASE + 64'h800, 3, 5, AXI_BURST_INCR));
  u_host.wait_idle(20000);
  if (first_aw != first_open || first_ar != first_open)
    tb_error($sformatf(
             "first AW at %0d, AR at %0d, port open at %0d", first_aw, first_ar, first_open));
  u_host.aw_gap_pct = 20;
  u_host.ar_gap_pct = 20;
  u_host.w_gap_pct  = 20;

  u_host.read_burst(make_ax(1, WINDOW_BASE, 3, 5, AXI_BURST_INCR));
  u_host.write_burst(make_ax(3, WINDOW_BASE + 64'h105, 9, 2, AXI_BURST_INCR));
  u_host.write_burst(make_ax(4, WINDOW_BASE + 64'h240, 7, 4, AXI_BURST_WRAP));
  u_host.write_burst(make_ax(5, WINDOW_BASE + 64'h302, 5, 1, AXI_BURST_FIXED));
  u_host.write_burst(make_ax(6, WINDOW_BASE + 64'hfe0, 3, 5, AXI_BURST_INCR, 1));
  u_host.wait_idle(20000);
  u_host.read_burst(make_ax(3, WINDOW_BASE + 64'h100, 15, 2, AXI_BURST_INCR));
  u_host.read_burst(make_ax(4, WINDOW_BASE + 64'h260, 7, 4, AXI_BURST_WRAP));
  u_host.read_burst(make_ax(5, WINDOW_BASE + 64'h302, 1, 1, AXI_BURST_FIXED, 1));
  u_host.read_burst(make_ax(6, WINDOW_BASE + 64'hfc0, 7, 5, AXI_BURST_INCR));
  u_host.wait_idle(20000);
  read_back(64'h2000);
  $display("%0d writes, %0d reads, %0d R beats", u_host.writes_done, u_host.reads_done,
           u_host.beats_read);
endtask

// -----------------------------------------------------------------------------
// Random bursts on several IDs, then every line read back
// -----------------------------------------------------------------------------
task automatic test_rand();
  ax_t ax;
  while (!(rst_n && init_d)) @(posedge clk);
  for (int n = 0; n < 400; n++) begin
    ax = rand_ax(4, 64'h2000);
    while (u_host.outstanding > 32) @(posedge clk);
    if (($urandom % 2) == 0) u_host.write_burst(ax);
    else u_host.read_burst(ax);
  end
  u_host.wait_idle(100000);
  read_back(64'h2000 + 64'h400);
  $display("%0d writes, %0d reads, %0d R beats", u_host.writes_done, u_host.reads_done,
           u_host.beats_read);
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "rand":  test_rand();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
