// =============================================================================
// pbl_rc_tests.svh
// Sequencer and register tests, included in the testbench top
// =============================================================================

string test_name = "regs_reset";
string test_name_base;
int seed = 1;
int rseed = 0;
int iters = 20;
longint max_cycles = 3_000_000;

// =============================================================================
// Helpers
// =============================================================================
function automatic int count_bits(logic [31:0] value);
  return $countones(value);
endfunction

// Two partitions sharing the ways and the MSHRs, odd SMs in partition 1
function automatic conf_t conf_split(conf_t base);
  conf_t conf;
  conf = base;
  conf.way_mask[0] = 'h00FF;
  conf.way_mask[1] = 'hFF00;
  conf.quota[0]    = 64;
  conf.quota[1]    = 32;
  for (int sm = 0; sm < NUM_SM; sm++) conf.sm_part[sm] = sm % 2;
  return conf;
endfunction

// Move count buckets that live on different slices to other slices
function automatic conf_t conf_move_buckets(conf_t base, int count);
  conf_t conf;
  conf = base;
  for (int k = 0; k < count; k++) begin
    int bucket;
    bucket = int'($urandom_range(NUM_BUCKET - 1));
    conf.slice_of[bucket] = (base.slice_of[bucket] + 1 + int'($urandom_range(NUM_SLICE - 2))) %
        NUM_SLICE;
  end
  return conf;
endfunction

// A random legal set with up to four partitions in use
function automatic conf_t conf_random(conf_t base);
  conf_t conf;
  int    used;
  int    cut[5];
  conf = base;
  used = 1 + int'($urandom_range(3));
  cut[0] = 0;
  cut[used] = 16;
  for (int k = 1; k < used; k++)
  cut[k] = cut[k-1] + 1 + int'($urandom_range(16 - cut[k-1] - (used - k) - 1));
  for (int part = 0; part < NUM_PART; part++) begin
    conf.way_mask[part] = 0;
    conf.quota[part]    = int'($urandom_range(96));
  end
  // Partitions in use take a random rotation of the way ranges
  begin
    int rot;
    rot = int'($urandom_range(NUM_PART - 1));
    for (int k = 0; k < used; k++) begin
      int part;
      part = (k + rot) % NUM_PART;
      for (int w = cut[k]; w < cut[k+1]; w++) conf.way_mask[part] |= (1 << w);
      conf.quota[part] = 1 + int'($urandom_range(95));
    end
    for (int sm = 0; sm < NUM_SM; sm++) begin
      if ($urandom_range(2) == 0)
        conf.sm_part[sm] = (int'($urandom_range(used - 1)) + rot) % NUM_PART;
      else if (conf.way_mask[conf.sm_part[sm]] == 0) conf.sm_part[sm] = rot;
      if ($urandom_range(3) == 0) conf.carve[sm] = int'($urandom_range(3));
    end
    if ($urandom_range(3) == 0 || conf.way_mask[conf.host_part] == 0) conf.host_part = rot;
  end
  if ($urandom_range(1) == 0) conf = conf_move_buckets(conf, 1 + int'($urandom_range(6)));
  return conf;
endfunction

// Break one rule of a legal set
function automatic conf_t conf_break(conf_t conf, output int code);
  int pick;
  int part;
  pick = int'($urandom_range(5));
  case (pick)
    0: begin
      int other;
      part  = int'($urandom_range(NUM_PART - 1));
      other = (part + 1) % NUM_PART;
      for (int p = 0; p < NUM_PART; p++) if (conf.way_mask[p] != 0 && p != part) other = p;
      conf.way_mask[part] |= conf.way_mask[other] & -conf.way_mask[other];
      code = E_WAY_OVERLAP;
    end
    1: begin
      conf.way_mask[conf.sm_part[0]] = 0;
      code = E_EMPTY_MASK;
    end
    2: begin
      conf.quota[int'($urandom_range(NUM_PART-1))] = 97 + int'($urandom_range(30));
      code = E_QUOTA_RANGE;
    end
    3: begin
      conf.quota[conf.sm_part[NUM_SM-1]] = 0;
      code = E_QUOTA_ZERO;
    end
    4: begin
      if (NUM_SLICE < 16) begin
        conf.slice_of[int'($urandom_range(NUM_BUCKET-1))] = NUM_SLICE +
            int'($urandom_range(15 - NUM_SLICE));
        code = E_BUCKET_SLICE;
      end else begin
        conf.carve[0] = 4 + int'($urandom_range(11));
        code = E_CARVEOUT_CODE;
      end
    end
    default: begin
      conf.carve[int'($urandom_range(NUM_SM-1))] = 4 + int'($urandom_range(11));
      code = E_CARVEOUT_CODE;
    end
  endcase
  code = rc::ref_code(conf);
  return conf;
endfunction

task automatic drain_traffic(longint limit = 100000);
  int     saved;
  longint start;
  saved = traffic_pct;
  traffic_pct = 0;
  start = cycle;
  while (u_env.total_outstanding() != 0 && cycle - start < limit) rc::wait_cycles(1);
  if (u_env.total_outstanding() != 0)
    tb_error($sformatf(
             "%0d requests still outstanding after %0d cycles", u_env.total_outstanding(), limit));
  traffic_pct = saved;
endtask

// =============================================================================
// Register map and reset values
// =============================================================================
task automatic test_regs_reset();
  logic  [11:0] holes[$];
  logic  [31:0] data;
  conf_t        conf;

  rc::expect_rd(REG_ID, 32'h5042_4C32);
  rc::expect_rd(REG_BUILD, {VAR == VARIANT_I, 3'd0, 12'(SLICE_SETS), 8'(NUM_SLICE), 8'(NUM_SM)});
  rc::expect_rd(REG_STATUS, 32'h1);
  rc::expect_rd(REG_IRQ_STATUS, 32'h0);
  rc::expect_rd(REG_IRQ_ENABLE, 32'h0);
  rc::expect_rd(REG_COMMIT, 32'h0);
  rc::check_regs(rc::conf_default(), 0);
  rc::check_regs(rc::conf_default(), LIVE);
  rc::expect_rd(REG_MAINT_CMD, 32'h0);
  rc::expect_rd(REG_ECC_COUNT, 32'h0);
  rc::expect_rd(REG_MEM_INFO, 32'h0);
  for (int part = 0; part < NUM_PART; part++) rc::expect_rd(REG_HIT_COUNT + 12'(8 * part), 32'h0);

  // Holes and read-only registers
  holes = '{
      12'h018,
      12'h01C,
      12'h024,
      12'h038,
      12'h03C,
      12'h0A0,
      12'h0BC,
      12'h0D4,
      12'h0FC,
      12'h11C,
      12'h240,
      12'h3FC,
      12'h400,
      12'h40C,
      12'h41C,
      12'h424,
      12'h438,
      12'h4A0,
      12'h4C0,
      12'h4D0,
      12'h800,
      12'hFFC
  };
  foreach (holes[k]) begin
    rc::rd(holes[k], data, 1);
    if (data != 0) tb_error($sformatf("hole 0x%03x reads %08x", holes[k], data));
    rc::wr(holes[k], 32'hFFFF_FFFF, 1);
  end
  rc::wr(REG_ID, 32'h0, 1);
  rc::wr(REG_BUILD, 32'h0, 1);
  rc::wr(REG_STATUS, 32'hFFFF_FFFF, 1);
  foreach (cfg_addrs[k]) rc::wr(cfg_addrs[k] + LIVE, 32'h0, 1);
  rc::expect_rd(REG_ID, 32'h5042_4C32);
  rc::expect_rd(REG_STATUS, 32'h1);
  rc::check_regs(rc::conf_default(), LIVE);

  // A COMMIT write of 0 does nothing
  rc::wr(REG_COMMIT, 32'h0);
  rc::expect_rd(REG_IRQ_STATUS, 32'h0);

  // Shadow writes leave the live copy alone; byte strobes
  rc::wr(REG_WAY_MASK + 12, 32'h0000_00F0);
  rc::expect_rd(REG_WAY_MASK + 12, 32'h0000_00F0);
  rc::expect_rd(REG_WAY_MASK + 12 + LIVE, 32'h0);
  rc::wr(REG_WAY_MASK + 12, 32'hFFFF_ABCD, 0, 4'b0001);
  rc::expect_rd(REG_WAY_MASK + 12, 32'h0000_00CD);
  rc::wr(REG_WAY_MASK + 12, 32'hFFFF_ABCD, 0, 4'b0010);
  rc::expect_rd(REG_WAY_MASK + 12, 32'h0000_ABCD);
  rc::wr(REG_QUOTA + 8, 32'hFFFF_FFFF);
  rc::expect_rd(REG_QUOTA + 8, 32'h7F);
  rc::wr(REG_HOST_PART, 32'hFFFF_FFFF);
  rc::expect_rd(REG_HOST_PART, 32'h7);
  rc::wr(REG_BUCKET + 4, 32'h1234_5678, 0, 4'b0100);
  conf = rc::conf_default();
  data = rc::conf_word(conf, REG_BUCKET + 4);
  data[23:16] = 8'h34;
  rc::expect_rd(REG_BUCKET + 4, data);

  // Fields of SMs that do not exist read as zero
  rc::wr(REG_SM_PART0, 32'hFFFF_FFFF);
  rc::wr(REG_SM_PART0 + 4, 32'hFFFF_FFFF);
  rc::wr(REG_CARVEOUT0, 32'hFFFF_FFFF);
  rc::wr(REG_CARVEOUT0 + 4, 32'hFFFF_FFFF);
  for (int reg_idx = 0; reg_idx < 2; reg_idx++) begin
    logic [31:0] part_word;
    logic [31:0] carve_word;
    part_word  = '0;
    carve_word = '0;
    for (int k = 0; k < 8; k++) begin
      if (8 * reg_idx + k < NUM_SM) begin
        part_word[4*k+:4]  = 4'h7;
        carve_word[4*k+:4] = 4'hF;
      end
    end
    rc::expect_rd(REG_SM_PART0 + 12'(4 * reg_idx), part_word);
    rc::expect_rd(REG_CARVEOUT0 + 12'(4 * reg_idx), carve_word);
    rc::expect_rd(REG_SM_PART0 + 12'(4 * reg_idx) + LIVE, 32'h0);
  end

  // Maintenance arguments
  rc::wr(REG_MAINT_LO_LO, 32'hFFFF_FFFF);
  rc::expect_rd(REG_MAINT_LO_LO, 32'hFFFF_FF80);
  rc::wr(REG_MAINT_LO_HI, 32'hFFFF_FFFF);
  rc::expect_rd(REG_MAINT_LO_HI, 32'hFF);
  rc::wr(REG_MAINT_HI_LO, 32'h1234_5678);
  rc::expect_rd(REG_MAINT_HI_LO, 32'h1234_5600);
  rc::wr(REG_MAINT_HI_HI, 32'h0000_0155);
  rc::expect_rd(REG_MAINT_HI_HI, 32'h55);

  // Interrupt enable and the output
  rc::wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  rc::expect_rd(REG_IRQ_ENABLE, 32'h7F);
  if (irq !== 1'b0) tb_error("o_irq high with nothing pending");
  rc::wr(REG_COMMIT, 32'h1);
  rc::wait_cycles(2);
  if (irq !== 1'b1) tb_error("o_irq low after a rejected commit with REJECT enabled");
  rc::wr(REG_IRQ_STATUS, 32'h40);
  @(negedge clk);
  if (irq !== 1'b0) tb_error("o_irq high after REJECT was cleared");
  rc::wr(REG_IRQ_ENABLE, 32'h0);
  rc::write_shadow(rc::conf_default());
endtask

// =============================================================================
// Every error code, alone and together
// =============================================================================
task automatic test_errors();
  conf_t conf;
  conf_t legal;
  int    code;

  // Way masks of two partitions overlap
  conf = rc::conf_default();
  conf.way_mask[1] = 'h0001;
  conf.quota[1] = 8;
  rc::commit(conf);
  rc::check_regs(conf, 0);

  // Partition of an SM with no ways
  conf = rc::conf_default();
  conf.sm_part[NUM_SM-1] = 2;
  conf.quota[2] = 10;
  rc::commit(conf);

  // Host partition with no ways
  conf = rc::conf_default();
  conf.host_part = 3;
  conf.quota[3] = 10;
  rc::commit(conf);
  if (!HOST_PORT) begin
    // Variant I has no host port, so the set above was legal; undo it
    rc::commit(rc::conf_default());
  end

  // Quota over 96, and exactly 96 in another partition
  conf = rc::conf_default();
  conf.quota[5] = 97;
  rc::commit(conf);
  conf.quota[5] = 127;
  rc::commit(conf);

  // Zero quota for an owning partition
  conf = rc::conf_default();
  conf.way_mask[0] = 'hFF00;
  conf.way_mask[1] = 'h00FF;
  conf.sm_part[0] = 1;
  conf.quota[1] = 0;
  rc::commit(conf);

  // Bucket on a slice that does not exist
  conf = rc::conf_default();
  if (NUM_SLICE < 16) begin
    conf.slice_of[37] = NUM_SLICE;
    rc::commit(conf);
    conf.slice_of[37] = 15;
    rc::commit(conf);
  end else begin
    $display("bucket slice code unreachable with 16 slices");
  end

  // Unknown carveout codes
  for (int value = 4; value < 16; value += 5) begin
    conf = rc::conf_default();
    conf.carve[NUM_SM/2] = value;
    rc::commit(conf);
  end

  // Several rules broken: the lowest code is shown
  conf = rc::conf_default();
  conf.way_mask[1] = 'h0001;
  conf.quota[4] = 100;
  conf.carve[0] = 9;
  rc::commit(conf);
  conf.way_mask[1] = 0;
  rc::commit(conf);
  conf.quota[4] = 0;
  rc::commit(conf);

  // Random breaks of random legal sets
  for (int k = 0; k < 12; k++) begin
    legal = conf_random(ref_live);
    conf  = conf_break(legal, code);
    if (code == E_OK) continue;
    rc::commit(conf);
  end

  // A legal set at the limits is accepted and clears the error
  legal = rc::conf_default();
  legal.quota[0] = 96;
  legal.quota[7] = 96;
  legal.slice_of[0] = NUM_SLICE - 1;
  legal.carve[0] = 3;
  rc::commit(legal);
  rc::expect_rd(REG_STATUS, 32'h1, 32'hF03);

  // Software selectors other than partition, range and hc
  for (int sel = 3; sel < 8; sel++) rc::maint(sel, 1, 0, 0, 0, E_MAINT_SEL);
endtask

// =============================================================================
// Requests while busy
// =============================================================================
task automatic test_busy();
  conf_t        conf;
  logic  [31:0] data;
  int           busy;
  int           step;
  int           err;

  walk_min = 1500;
  walk_max = 2500;
  traffic_pct = 30;
  conf = conf_split(ref_live);
  rc::commit_start(conf);
  rc::read_status(busy, step, err);
  if (!busy) tb_error("commit not running");

  rc::wr_rd(REG_COMMIT, 32'h1, REG_STATUS, data);
  if (!data[1] || data[11:8] != 4'(E_COMMIT_BUSY))
    tb_error($sformatf("commit while busy: first STATUS %08x", data));
  rc::expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_REJECT), 32'h70);
  rc::wr_rd(REG_MAINT_CMD, 32'h10, REG_STATUS, data);
  if (!data[1] || data[11:8] != 4'(E_MAINT_BUSY))
    tb_error($sformatf("maintenance while busy: first STATUS %08x", data));
  rc::wr(REG_WAY_MASK + 8, 32'h1, 1);
  rc::wr(REG_CARVEOUT0, 32'h1, 1);
  rc::wr(REG_BUCKET, 32'h0, 1);
  rc::check_regs(conf, 0);
  rc::rd(REG_WAY_MASK + LIVE, data);
  rc::wr(REG_IRQ_ENABLE, 32'h0);
  rc::commit_finish(conf);

  // A commit or a second command while software maintenance runs
  rc::clear_irq();
  exp_maint      = '0;
  exp_maint.sel  = MSEL_PART;
  exp_maint.act  = MACT_CLEAN;
  exp_maint.part = 1;
  rc::wr(REG_MAINT_LO_LO, 32'h0);
  rc::wr(REG_MAINT_LO_HI, 32'h0);
  rc::wr(REG_MAINT_HI_LO, 32'h0);
  rc::wr(REG_MAINT_HI_HI, 32'h0);
  maint_open   = 1;
  maint_starts = 0;
  rc::wr_rd(REG_MAINT_CMD, 32'h100, REG_STATUS, data);
  if (data != 32'h073) tb_error($sformatf("maintenance command: first STATUS %08x", data));
  rc::wr_rd(REG_COMMIT, 32'h1, REG_STATUS, data);
  if (data != 32'h173) tb_error($sformatf("commit during maintenance: first STATUS %08x", data));
  rc::wr_rd(REG_MAINT_CMD, 32'h102, REG_STATUS, data);
  if (data != 32'h873)
    tb_error($sformatf("maintenance during maintenance: first STATUS %08x", data));
  rc::read_status(busy, step, err);
  // Shadow registers stay writable while only maintenance runs
  rc::wr(REG_QUOTA + 28, 32'd5);
  rc::expect_rd(REG_QUOTA + 28, 32'd5);
  while (busy) begin
    rc::wait_cycles(10);
    rc::read_status(busy, step, err);
  end
  rc::expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_MAINT_DONE) | 32'(1 << IRQ_REJECT), 32'h70);
  if (maint_starts != 1) tb_error("software command started more than once");
  maint_open = 0;
  rc::wr(REG_QUOTA + 28, 32'd0);
  traffic_pct = 0;
endtask

// =============================================================================
// Commit with nothing to move
// =============================================================================
task automatic test_nothing();
  longint start;
  int     busy;
  int     step;
  int     err;
  rc::write_shadow(ref_live);
  rc::clear_irq();
  rc::expect_moves(ref_live, ref_live);
  commit_open = 1;
  rc::wr(REG_COMMIT, 32'h1);
  start = cycle;
  rc::read_status(busy, step, err);
  while (busy) rc::read_status(busy, step, err);
  if (cycle - start > 40) tb_error($sformatf("empty commit took %0d cycles", cycle - start));
  $display("empty commit: BUSY set for %0d cycles after the COMMIT access", busy_cycles);
  if (busy_cycles != 11)
    tb_error($sformatf("empty commit busy for %0d cycles, expected 11", busy_cycles));
  rc::expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT_DONE), 32'h70);
  if (commit_open) tb_error("empty commit gave no done event");
  commit_open = 0;
endtask

// =============================================================================
// Way repartitioning with dirty lines and traffic
// =============================================================================
task automatic test_ways();
  conf_t  conf;
  longint start;
  traffic_pct = 40;
  walk_min = 400;
  walk_max = 800;
  u_env.preload_dirty(0, 600);
  rc::wait_cycles(200);
  conf = ref_live;
  conf.way_mask[0] = 'h00FF;
  conf.way_mask[1] = 'hFF00;
  conf.quota[0] = 64;
  conf.quota[1] = 32;
  for (int sm = 0; sm < NUM_SM; sm += 2) conf.sm_part[sm] = 1;
  start = cycle;
  rc::commit(conf, 200000, 1);
  $display("shrink: %0d cycles, %0d untouched requests done during the way clean", cycle - start,
           flow_done_during_ways);
  if (flow_done_during_ways == 0) tb_error("no untouched request completed during the way clean");

  // Give partition 1 all ways back to partition 0 with no SM in it
  conf.way_mask[0] = 'hFFF0;
  conf.way_mask[1] = 'h000F;
  for (int sm = 0; sm < NUM_SM; sm++) conf.sm_part[sm] = 0;
  rc::commit(conf, 200000, 1);
  conf.way_mask[0] = 'hFFFF;
  conf.way_mask[1] = 'h0000;
  conf.quota[1] = 0;
  rc::commit(conf);
  drain_traffic();
endtask

// =============================================================================
// Bucket migration with traffic from every source
// =============================================================================
task automatic test_buckets();
  conf_t conf;
  conf_t back;
  traffic_pct  = 60;
  host_traffic = HOST_PORT;
  miss_lat_max = 200;
  for (int round = 0; round < 4; round++) begin
    // Long crossbar latency in some rounds widens the window a late drain
    // check would miss
    xbar_lat_max = (round % 2 == 0) ? 6 : 40;
    back = ref_live;
    conf = conf_move_buckets(ref_live, 4 + round * 4);
    rc::commit(conf, 200000, round == 0);
    $display("buckets: round %0d, %0d untouched requests done during the commit", round,
             flow_done_during_commit);
    if (flow_done_during_commit == 0) tb_error("no untouched request completed during migration");
    if (round % 2 == 1) rc::commit(back);
  end
  drain_traffic();
  host_traffic = 0;
  xbar_lat_max = 6;
endtask

// =============================================================================
// SMs changing partition and carveout
// =============================================================================
task automatic test_sms();
  conf_t conf;
  traffic_pct = 50;
  conf = ref_live;
  conf.way_mask[0] = 'h0FFF;
  conf.way_mask[1] = 'hF000;
  conf.quota[1] = 16;
  rc::commit(conf);
  conf.sm_part[0] = 1;
  conf.carve[1] = 2;
  conf.carve[NUM_SM-1] = 3;
  conf.sm_part[NUM_SM-1] = 1;
  rc::commit(conf, 200000, 1);
  conf.carve[1] = 0;
  rc::commit(conf);
  conf.sm_part[0] = 0;
  conf.sm_part[NUM_SM-1] = 0;
  conf.way_mask[0] = 'hFFFF;
  conf.way_mask[1] = 0;
  conf.quota[1] = 0;
  rc::commit(conf);
  drain_traffic();
endtask

// =============================================================================
// Ways, buckets and SMs in one commit
// =============================================================================
task automatic test_mixed();
  conf_t conf;
  traffic_pct  = 50;
  host_traffic = HOST_PORT;
  u_env.preload_dirty(0, 300);
  conf = conf_move_buckets(conf_split(ref_live), 10);
  conf.carve[0] = 1;
  conf.carve[1] = 3;
  rc::commit(conf, 200000, 1);
  conf = conf_move_buckets(ref_live, 6);
  conf.way_mask[0] = 'h0003;
  conf.way_mask[1] = 'hFFF0;
  conf.way_mask[2] = 'h000C;
  conf.quota[2] = 96;
  for (int sm = 0; sm < NUM_SM; sm++) conf.sm_part[sm] = (sm % 3 == 2) ? 2 : sm % 2;
  rc::commit(conf, 200000, 1);
  drain_traffic();
  host_traffic = 0;
endtask

// =============================================================================
// Software maintenance commands
// =============================================================================
task automatic test_maint();
  maint_cmd_t cmd;
  traffic_pct = 0;
  walk_min = 20;
  walk_max = 400;
  for (int sel = 0; sel < 3; sel++) begin
    for (int act = 0; act < 2; act++) begin
      longint lo;
      longint hi;
      u_env.preload_dirty(0, 200);
      lo = 64'h0010_0000 + longint'($urandom_range(2000));
      hi = lo + longint'($urandom_range(5000));
      rc::maint(sel, act, 0, lo, hi);
      cmd = exp_maint;
      if (u_env.lines_matching(cmd, 1) != 0)
        tb_error($sformatf("selector %0d action %0d left selected lines dirty", sel, act));
      if (act == 1 && u_env.lines_matching(cmd, 0) != 0)
        tb_error($sformatf("selector %0d left selected lines valid", sel));
    end
  end
  // An empty range ends normally
  rc::maint(1, 1, 0, 64'h2000, 64'h1000);
  // Maintenance beside traffic
  traffic_pct = 50;
  rc::maint(0, 1, 0, 0, 0);
  rc::maint(2, 0, 0, 0, 0);
  drain_traffic();
endtask

// =============================================================================
// Reset in every step, then an access in the first cycle after it
// =============================================================================
task automatic reset_now();
  @(posedge clk);
  rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  repeat (2) @(negedge clk);
  if (hold_mask != '0 || frozen_ways != '0 || quiesce_req != '0 || maint_start != '0 ||
      drain_req || hold_release || pready || host_hold)
    tb_error("sequencer outputs not idle in reset");
  if (cfg != rc::cfg_of(rc::conf_default()))
    tb_error("live configuration not at its reset value in reset");
  commit_open = 0;
  maint_open  = 0;
  ref_live    = rc::conf_default();
  ref_shadow  = rc::conf_default();

  // Setup phase in the first cycle after reset
  @(posedge clk);
  rst_n   <= 1'b1;
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  paddr   <= REG_STATUS;
  @(posedge clk);
  penable <= 1'b1;
  @(negedge clk);
  if (!pready || pslverr || prdata != 32'h1)
    tb_error($sformatf(
             "first access after reset: ready %0d error %0d data %08x", pready, pslverr, prdata));
  @(posedge clk);
  psel    <= 1'b0;
  penable <= 1'b0;
endtask

task automatic test_reset_mid();
  conf_t conf;
  walk_min = 300;
  walk_max = 600;
  miss_lat_min = 100;
  miss_lat_max = 300;
  for (int target = 1; target <= 7; target++) begin
    int gap;
    traffic_pct  = 60;
    host_traffic = HOST_PORT;
    rc::wait_cycles(300);
    if (target == 7) begin
      exp_maint     = '0;
      exp_maint.sel = MSEL_RANGE;
      exp_maint.act = MACT_CLEAN_INV;
      maint_open    = 1;
      maint_starts  = 0;
      rc::wr(REG_MAINT_CMD, 32'h11);
    end else begin
      conf = conf_move_buckets(conf_split(ref_live), 6);
      conf.carve[0] = 2;
      rc::commit_start(conf);
    end
    gap = 0;
    while (rc_step != step_e'(target) && gap < 50000) begin
      @(negedge clk);
      gap++;
    end
    if (rc_step != step_e'(target)) tb_error($sformatf("step %0d never reached", target));
    rc::wait_cycles(int'($urandom_range(3)));
    $display("reset in step %0d at cycle %0d", target, cycle);
    reset_now();
    rc::expect_rd(REG_STATUS, 32'h1);
    rc::expect_rd(REG_IRQ_STATUS, 32'h0);
    rc::check_regs(rc::conf_default(), 0);
    rc::check_regs(rc::conf_default(), LIVE);
    // A write in the first cycle after a second reset
    reset_now();
    rc::wr(REG_WAY_MASK + 4, 32'h00F0);
    rc::expect_rd(REG_WAY_MASK + 4, 32'h00F0);
    rc::write_shadow(rc::conf_default());
  end
  // Everything works again after the last reset
  traffic_pct = 40;
  conf = conf_move_buckets(conf_split(ref_live), 6);
  rc::commit(conf);
  drain_traffic();
  host_traffic = 0;
endtask

// =============================================================================
// Outcome of a COMMIT in the first read after the write
// =============================================================================
bit watch_busy = 0;
bit busy_seen = 0;

always @(negedge clk) if (watch_busy && rc_busy) busy_seen = 1;

// A set that breaks one rule: the read right after the COMMIT write and the
// read after it show the code, and BUSY never rises
task automatic reject_at_once(conf_t conf, int code, string what);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] expected;
  if (rc::ref_code(conf) != code) begin
    tb_error($sformatf("%s: set gives code %0d, not %0d", what, rc::ref_code(conf), code));
    return;
  end
  expected = 32'(code) << 8 | STATUS_INIT_DONE;
  rc::write_shadow(conf);
  rc::clear_irq();
  busy_seen  = 0;
  watch_busy = 1;
  rc::wr_rd(REG_COMMIT, 32'h1, REG_STATUS, first);
  rc::rd(REG_STATUS, second);
  watch_busy = 0;
  $display("%s: STATUS %08x then %08x", what, first, second);
  if (first != expected)
    tb_error($sformatf("%s: first STATUS %08x, expected %08x", what, first, expected));
  if (second != expected)
    tb_error($sformatf("%s: second STATUS %08x, expected %08x", what, second, expected));
  if (busy_seen) tb_error($sformatf("%s: BUSY rose for a rejected commit", what));
  rc::expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_REJECT), 32'h70);
  rc::check_regs(conf, 0);
  rc::check_regs(ref_live, LIVE);
endtask

task automatic test_reject_first();
  conf_t        conf;
  logic  [31:0] data;

  conf = rc::conf_default();
  conf.carve[1] = 4;
  reject_at_once(conf, E_CARVEOUT_CODE, "carveout code 4");
  conf.carve[1] = 15;
  reject_at_once(conf, E_CARVEOUT_CODE, "carveout code 15");

  conf = rc::conf_default();
  conf.quota[3] = 97;
  reject_at_once(conf, E_QUOTA_RANGE, "quota 97");

  conf = rc::conf_default();
  conf.sm_part[NUM_SM-1] = 5;
  conf.quota[5] = 10;
  reject_at_once(conf, E_EMPTY_MASK, "owner without ways");

  conf = rc::conf_default();
  conf.way_mask[0] = 'hFF00;
  conf.way_mask[1] = 'h00FF;
  conf.sm_part[0] = 1;
  conf.quota[1] = 0;
  reject_at_once(conf, E_QUOTA_ZERO, "owner with quota 0");

  conf = rc::conf_default();
  conf.way_mask[2] = 'h8000;
  reject_at_once(conf, E_WAY_OVERLAP, "way overlap");

  if (NUM_SLICE < 16) begin
    conf = rc::conf_default();
    conf.slice_of[NUM_BUCKET-1] = NUM_SLICE;
    reject_at_once(conf, E_BUCKET_SLICE, "bucket slice NUM_SLICE");
  end

  if (HOST_PORT) begin
    conf = rc::conf_default();
    conf.host_part = 3;
    conf.quota[3] = 10;
    reject_at_once(conf, E_HOST_EMPTY, "host partition without ways");
    conf = rc::conf_default();
    conf.way_mask[0] = 'hFF00;
    conf.way_mask[1] = 'h00FF;
    conf.host_part = 1;
    reject_at_once(conf, E_HOST_EMPTY, "host partition with quota 0");
  end

  // A legal commit shows BUSY and its first step at once; rc::commit checks
  // the first read
  rc::write_shadow(rc::conf_default());
  rc::commit(conf_move_buckets(conf_split(ref_live), 3));
  rc::commit(conf_move_buckets(ref_live, 2));
  rc::commit(ref_live);

  // Rejections that do not depend on the shadow set
  rc::maint(3, 0, 0, 0, 0, E_MAINT_SEL);
  rc::write_shadow(ref_live);
  walk_min = 400;
  walk_max = 600;
  conf = conf_split(ref_live);
  rc::commit_start(conf);
  rc::wr_rd(REG_COMMIT, 32'h1, REG_STATUS, data);
  if (!data[1] || data[11:8] != 4'(E_COMMIT_BUSY))
    tb_error($sformatf("commit while busy: first STATUS %08x", data));
  rc::wr_rd(REG_MAINT_CMD, 32'h0, REG_STATUS, data);
  if (!data[1] || data[11:8] != 4'(E_MAINT_BUSY))
    tb_error($sformatf("maintenance while busy: first STATUS %08x", data));
  rc::commit_finish(conf);
endtask

// =============================================================================
// APB access phase in a reset cycle
// =============================================================================
// Drives the pins itself while the request queue is empty
task automatic apb_in_reset(logic [11:0] addr, logic [31:0] wdata, int reset_cycles);
  @(posedge clk);
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b1;
  paddr   <= addr;
  pwdata  <= wdata;
  pstrb   <= 4'hF;
  @(posedge clk);
  penable <= 1'b1;
  rst_n   <= 1'b0;
  for (int k = 0; k < reset_cycles; k++) begin
    @(negedge clk);
    if (pready !== 1'b0 || pslverr !== 1'b0 || commit_req !== 1'b0 || maint_req !== 1'b0)
      tb_error($sformatf(
               "reset cycle %0d of %0d: ready %0d error %0d commit %0d maint %0d",
               k + 1,
               reset_cycles,
               pready,
               pslverr,
               commit_req,
               maint_req
               ));
    @(posedge clk);
  end
  rst_n   <= 1'b1;
  psel    <= 1'b0;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  commit_open = 0;
  maint_open  = 0;
  ref_live    = rc::conf_default();
  ref_shadow  = rc::conf_default();
endtask

task automatic test_apb_reset();
  conf_t conf;

  // The write of 7 to QUOTA[1] whose access phase is in reset is not performed
  for (int cycles = 1; cycles <= 3; cycles++) begin
    rc::wr(REG_QUOTA + 4, 32'd3);
    apb_in_reset(REG_QUOTA + 4, 32'd7, cycles);
    rc::expect_rd(REG_QUOTA + 4, 32'd0);
    rc::expect_rd(REG_STATUS, 32'h1);
    rc::expect_rd(REG_IRQ_STATUS, 32'h0);
  end

  // Neither does a COMMIT of a legal set that moves buckets
  conf = conf_move_buckets(rc::conf_default(), 4);
  rc::write_shadow(conf);
  apb_in_reset(REG_COMMIT, 32'h1, 1);
  rc::wait_cycles(4);
  if (rc_busy) tb_error("commit started by an access phase in reset");
  rc::check_regs(rc::conf_default(), 0);
  rc::check_regs(rc::conf_default(), LIVE);

  // Nor a maintenance command
  apb_in_reset(REG_MAINT_CMD, 32'h10, 1);
  rc::wait_cycles(4);
  if (rc_busy) tb_error("maintenance started by an access phase in reset");
  rc::expect_rd(REG_MAINT_CMD, 32'h0);

  // The block works after it
  rc::commit(conf);
endtask

// =============================================================================
// One-cycle reset during a commit and just after one
// =============================================================================
task automatic reset_one_cycle();
  @(posedge clk);
  rst_n   <= 1'b0;
  psel    <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  commit_open = 0;
  maint_open  = 0;
  ref_live    = rc::conf_default();
  ref_shadow  = rc::conf_default();
endtask

// Moves SMs, ways, buckets, a carveout and, in variant D, HOST_PART
function automatic conf_t conf_move_all(conf_t base);
  conf_t conf;
  conf = conf_move_buckets(conf_split(base), 4);
  conf.carve[0] = 2;
  conf.host_part = 1;
  return conf;
endfunction

// Reset a few cycles after the COMMIT write
task automatic test_reset_in_commit();
  conf_t conf;
  walk_min = 20;
  walk_max = 60;
  for (int delay = 0; delay <= 5; delay++) begin
    conf = conf_move_all(ref_live);
    rc::commit_start(conf);
    rc::wait_cycles(delay);
    $display("one-cycle reset %0d cycles after the COMMIT access, cycle %0d", delay, cycle);
    reset_one_cycle();
    rc::expect_rd(REG_STATUS, 32'h1);
    rc::check_regs(rc::conf_default(), 0);
    rc::check_regs(rc::conf_default(), LIVE);
  end
  rc::commit(conf_move_all(ref_live));
endtask

// Reset shortly after a commit has ended
task automatic test_reset_after_commit();
  conf_t conf;
  walk_min = 20;
  walk_max = 60;
  for (int gap = 5; gap <= 25; gap += 5) begin
    conf = conf_move_all(ref_live);
    rc::commit(conf);
    rc::wait_cycles(gap);
    $display("one-cycle reset %0d cycles after a commit, cycle %0d", gap, cycle);
    reset_one_cycle();
    rc::expect_rd(REG_STATUS, 32'h1);
    rc::check_regs(rc::conf_default(), 0);
    rc::check_regs(rc::conf_default(), LIVE);
  end
  rc::commit(conf_move_all(ref_live));
endtask

// =============================================================================
// Random commits, some of them illegal, under random traffic
// =============================================================================
task automatic test_random();
  conf_t conf;
  int    code;
  walk_min = 20;
  walk_max = 600;
  miss_lat_max = 150;
  host_traffic = HOST_PORT;
  for (int k = 0; k < iters; k++) begin
    traffic_pct = int'($urandom_range(70));
    conf = conf_random(ref_live);
    if ($urandom_range(4) == 0) conf = conf_break(conf, code);
    if ($urandom_range(5) == 0) u_env.preload_dirty(int'($urandom_range(NUM_PART - 1)), 100);
    rc::commit(conf, 400000, k % 3 == 0);
    if ($urandom_range(4) == 0)
      rc::maint(int'($urandom_range(2)), int'($urandom_range(1)), 0, 0, 64'hFFFF_FFFF);
  end
  $display("random: %0d commits done", commits_done);
  drain_traffic();
  host_traffic = 0;
endtask

// =============================================================================
// Host port hold during commits that change HOST_PART (variant D)
// =============================================================================
localparam logic [31:0] STATUS_HOST_HOLD = 32'h4;
localparam logic [31:0] STATUS_HOST_IDLE = 32'h8;

// Commit and poll STATUS until the end: the hold bits must follow the rules
// of a commit that does or does not move the host
task automatic host_commit(conf_t conf, output int held_reads, output int idle_reads);
  logic   [31:0] data;
  longint        start;
  bit            moves;
  moves      = (conf.host_part != ref_live.host_part);
  held_reads = 0;
  idle_reads = 0;
  rc::commit_start(conf);
  start = cycle;
  rc::rd(REG_STATUS, data);
  while (data[1] && cycle - start < 200000) begin
    if (data[2]) held_reads++;
    if (data[3]) idle_reads++;
    if (data[3] && !data[2]) tb_error("STATUS.HOST_IDLE without HOST_HOLD");
    if (!moves && data[2]) tb_error("host port held by a commit that keeps HOST_PART");
    if (moves && !data[2]) tb_error("STATUS.HOST_HOLD low during a commit that moves the host");
    if (data[3] && u_env.host_outstanding() != 0)
      tb_error("STATUS.HOST_IDLE with host requests outstanding");
    rc::rd(REG_STATUS, data);
  end
  if (data[1]) tb_error("commit did not end");
  if (data[3:2] != 0) tb_error($sformatf("STATUS host bits %0d after the commit", data[3:2]));
  rc::commit_finish(conf);
  rc::check_regs(conf, 0);
  commits_done++;
endtask

task automatic test_host_idle();
  conf_t  conf;
  int     held_reads;
  int     idle_reads;
  longint busy_before;
  longint issued;
  traffic_pct = 50;
  host_traffic = 1;
  miss_lat_min = 60;
  miss_lat_max = 300;
  host_idle_delay_max = 12;
  rc::commit(conf_split(ref_live));
  for (int round = 0; round < 8; round++) begin
    rc::wait_cycles(200 + int'($urandom_range(400)));
    conf = ref_live;
    conf.host_part = (ref_live.host_part == 0) ? 1 : 0;
    if (round % 3 == 1) conf = conf_move_buckets(conf, 4);
    if (round % 4 == 2) begin
      conf.sm_part[0] = (ref_live.sm_part[0] == 0) ? 1 : 0;
      conf.carve[1]   = int'($urandom_range(3));
    end
    busy_before = u_env.host_outstanding();
    host_commit(conf, held_reads, idle_reads);
    $display(
        "host_idle round %0d: %0d host requests in flight at the commit, STATUS read %0d times held, %0d idle",
        round, busy_before, held_reads, idle_reads);
    if (held_reads == 0) tb_error("STATUS.HOST_HOLD never read as 1");
  end

  // Commits that keep HOST_PART never hold the port, and host traffic runs
  for (int round = 0; round < 3; round++) begin
    conf = conf_move_buckets(ref_live, 6);
    if (round == 1) conf.way_mask[1] = 'hF000;
    issued = u_env.host_issued;
    host_commit(conf, held_reads, idle_reads);
    if (u_env.host_issued == issued)
      tb_error("no host request issued during a commit that keeps it");
  end
  drain_traffic();
  host_traffic = 0;
endtask

// The commit of the review case: HOST_PART moves from partition 2 to 3 and
// partition 2 loses every way, with host misses in flight in partition 2
task automatic test_host_dr21();
  conf_t  conf;
  longint start;
  longint issued;
  traffic_pct  = 60;
  host_traffic = 1;
  miss_lat_min = 200;
  miss_lat_max = 400;
  conf = rc::conf_default();
  conf.way_mask[0] = 'h00FF;
  conf.way_mask[2] = 'h0F00;
  conf.quota[0]    = 64;
  conf.quota[2]    = 16;
  conf.host_part   = 2;
  rc::commit(conf);
  for (int round = 0; round < 4; round++) begin
    u_env.preload_dirty(int'(ref_live.host_part), 100);
    rc::wait_cycles(300 + int'($urandom_range(300)));
    if (u_env.host_outstanding() == 0) tb_error("no host request in flight before the commit");
    $display("host_dr21 round %0d: %0d host requests in flight in partition %0d", round,
             u_env.host_outstanding(), ref_live.host_part);
    conf = ref_live;
    conf.way_mask[conf.host_part == 2 ? 3 : 2] = conf.way_mask[conf.host_part];
    conf.quota[conf.host_part == 2 ? 3 : 2]    = 16;
    conf.way_mask[conf.host_part] = 0;
    conf.quota[conf.host_part]    = 0;
    conf.host_part = (conf.host_part == 2) ? 3 : 2;
    start = cycle;
    rc::commit(conf, 60000);
    $display("host_dr21 round %0d: commit took %0d cycles", round, cycle - start);
    issued = u_env.host_issued;
    rc::wait_cycles(500);
    if (u_env.host_issued == issued) tb_error("host traffic did not resume after the commit");
  end
  drain_traffic(20000);
  host_traffic = 0;
endtask

// A commit that would leave the host partition without ways or MSHRs is
// rejected with its own code and never holds the port
task automatic test_host_reject();
  conf_t  conf;
  conf_t  bad;
  longint issued;
  traffic_pct = 50;
  host_traffic = 1;
  conf = conf_split(ref_live);
  rc::commit(conf);
  for (int round = 0; round < 6; round++) begin
    bad = ref_live;
    case (round)
      0: begin
        // HOST_PART names a partition with no ways
        bad.host_part = 3;
        bad.quota[3]  = 10;
      end
      1: begin
        // The host partition keeps MSHRs and loses its ways
        bad.way_mask[ref_live.host_part] = 0;
        for (int sm = 0; sm < NUM_SM; sm++) bad.sm_part[sm] = (ref_live.host_part == 0) ? 1 : 0;
      end
      2: begin
        // Ways but no MSHRs
        bad.way_mask[1] = 'hF000;
        bad.way_mask[2] = 'h0F00;
        bad.quota[2]    = 0;
        bad.host_part   = 2;
      end
      3: begin
        // The host partition keeps its ways and loses its MSHRs
        bad.quota[ref_live.host_part] = 0;
        for (int sm = 0; sm < NUM_SM; sm++) bad.sm_part[sm] = (ref_live.host_part == 0) ? 1 : 0;
      end
      4: begin
        // Shared with an SM: the lower code of the SM rule is shown
        bad.host_part   = 1;
        bad.way_mask[1] = 0;
      end
      default: begin
        bad.host_part = 1;
        bad.quota[1]  = 0;
      end
    endcase
    issued = u_env.host_issued;
    rc::commit(bad);
    if (rc::ref_code(
            bad
        ) != ((round < 4) ? E_HOST_EMPTY : (round == 4) ? E_EMPTY_MASK : E_QUOTA_ZERO))
      tb_error($sformatf("round %0d: reference code %0d", round, rc::ref_code(bad)));
    rc::expect_rd(
        REG_STATUS,
        32'h1 | 32'((round < 4 ? E_HOST_EMPTY : round == 4 ? E_EMPTY_MASK : E_QUOTA_ZERO) << 8),
        32'hF0F);
    rc::wait_cycles(200);
    if (u_env.host_issued == issued) tb_error("host traffic stopped by a rejected commit");
  end
  // The same change made legal is accepted and holds the port
  bad = ref_live;
  bad.way_mask[1] = 'hF000;
  bad.way_mask[2] = 'h0F00;
  bad.quota[2]    = 8;
  bad.host_part   = 2;
  rc::commit(bad);
  drain_traffic();
  host_traffic = 0;
endtask

// Reset while a commit holds the host port, before and after it is idle
task automatic test_host_reset_mid();
  conf_t  conf;
  longint gap;
  walk_min            = 300;
  walk_max            = 600;
  miss_lat_min        = 200;
  miss_lat_max        = 500;
  host_idle_delay_max = 20;
  for (int round = 0; round < 4; round++) begin
    traffic_pct  = 60;
    host_traffic = 1;
    rc::wait_cycles(300);
    conf = conf_split(ref_live);
    conf.host_part = 1;
    if (round >= 2) conf = conf_move_buckets(conf, 4);
    rc::commit_start(conf);
    gap = 0;
    while (!host_hold && gap < 50000) begin
      @(negedge clk);
      gap++;
    end
    if (!host_hold) tb_error("host hold never raised");
    // Even rounds reset while the host drains, odd rounds after it is idle
    if (round % 2 == 1) begin
      gap = 0;
      while (!(host_hold && host_idle) && gap < 50000) begin
        @(negedge clk);
        gap++;
      end
      if (!host_idle) tb_error("host port never reported idle");
      rc::wait_cycles(int'($urandom_range(3)));
    end else begin
      if (u_env.host_outstanding() == 0) tb_error("no host request in flight at the reset");
      rc::wait_cycles(int'($urandom_range(5)));
    end
    $display("host_reset_mid round %0d: reset at cycle %0d in step %0d, host idle %0d", round,
             cycle, rc_step, host_idle);
    traffic_pct = 100;
    reset_now();
    // The host is admitted from the first cycle after reset
    if (u_env.host_first_issue != u_env.run_start)
      tb_error($sformatf(
               "first host request after reset at cycle %0d, reset ended at %0d",
               u_env.host_first_issue,
               u_env.run_start
               ));
    rc::expect_rd(REG_STATUS, 32'h1);
    rc::check_regs(rc::conf_default(), LIVE);
  end
  // A full commit that moves the host works after the last reset
  traffic_pct = 40;
  conf = conf_split(ref_live);
  conf.host_part = 1;
  rc::commit(conf);
  drain_traffic();
  host_traffic = 0;
endtask

// =============================================================================
// Slice events: error logs, counters and interrupt
// =============================================================================
localparam logic [11:0] REG_ECC_ADDR_LO = 12'h104;
localparam logic [11:0] REG_ECC_ADDR_HI = 12'h108;
localparam logic [11:0] REG_ECC_INFO = 12'h10C;
localparam logic [11:0] REG_MEM_ADDR_LO = 12'h110;
localparam logic [11:0] REG_MEM_ADDR_HI = 12'h114;
localparam logic [11:0] REG_MISS_COUNT = 12'h204;

// Events of one cycle, then a few quiet cycles
task automatic send_events(l2_evt_t [NUM_SLICE-1:0] events);
  @(negedge clk);
  slice_evt = events;
  @(negedge clk);
  slice_evt = '0;
  rc::wait_cycles(6);
endtask

function automatic l2_evt_t ecc_event(bit is_tag, logic [PA_W-1:0] addr, logic [7:0] syndrome);
  l2_evt_t evt;
  evt              = '0;
  evt.tag_uncorr   = is_tag;
  evt.data_uncorr  = !is_tag;
  evt.ecc_addr     = addr;
  evt.ecc_syndrome = syndrome;
  return evt;
endfunction

function automatic l2_evt_t mem_event(bit is_write, logic [PA_W-1:0] addr);
  l2_evt_t evt;
  evt              = '0;
  evt.mem_wr_err   = is_write;
  evt.mem_rd_err   = !is_write;
  evt.mem_err_addr = addr;
  return evt;
endfunction

function automatic logic [PA_W-1:0] random_addr();
  return PA_W'({$urandom, $urandom});
endfunction

task automatic expect_ecc_log(bit is_tag, logic [PA_W-1:0] addr, logic [7:0] syndrome);
  rc::expect_rd(REG_ECC_INFO, {22'd0, is_tag, 1'b1, syndrome});
  rc::expect_rd(REG_ECC_ADDR_LO, addr[31:0]);
  rc::expect_rd(REG_ECC_ADDR_HI, 32'(addr[PA_W-1:32]));
endtask

task automatic expect_mem_log(bit is_write, int slice, logic [PA_W-1:0] addr);
  rc::expect_rd(REG_MEM_INFO, {26'd0, 4'(slice), is_write, 1'b1});
  rc::expect_rd(REG_MEM_ADDR_LO, addr[31:0]);
  rc::expect_rd(REG_MEM_ADDR_HI, 32'(addr[PA_W-1:32]));
endtask

task automatic test_slice_events();
  l2_evt_t [NUM_SLICE-1:0] events;
  logic    [     PA_W-1:0] addr_a;
  logic    [     PA_W-1:0] addr_b;
  logic    [     PA_W-1:0] addr_c;
  logic    [         31:0] hits      [NUM_PART];
  logic    [         31:0] misses    [NUM_PART];
  int                      top_slice;
  top_slice = NUM_SLICE - 1;
  addr_a    = random_addr();
  addr_b    = random_addr();
  addr_c    = random_addr();
  rc::expect_rd(REG_IRQ_STATUS, 32'h0);
  rc::expect_rd(REG_ECC_INFO, 32'h0);
  rc::expect_rd(REG_MEM_INFO, 32'h0);
  rc::wr(REG_IRQ_ENABLE, 32'h2);

  // Uncorrectable tag error
  events = '0;
  events[top_slice] = ecc_event(1, addr_a, 8'h5A);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'h2);
  if (irq !== 1'b1) tb_error("o_irq low after an uncorrectable tag error with its enable set");
  expect_ecc_log(1, addr_a, 8'h5A);

  // A later error sets its status bit and keeps the first log
  events = '0;
  events[0] = ecc_event(0, addr_b, 8'h21);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'h3);
  expect_ecc_log(1, addr_a, 8'h5A);

  // Clear one status bit, then the log
  rc::wr(REG_IRQ_STATUS, 32'h2);
  rc::expect_rd(REG_IRQ_STATUS, 32'h1);
  if (irq !== 1'b0) tb_error("o_irq high after the enabled status bit was cleared");
  rc::wr(REG_ECC_INFO, 32'h0);
  rc::expect_rd(REG_ECC_INFO, 32'h0, 32'h100);

  // Errors of two slices in one cycle log the lower slice
  events = '0;
  events[top_slice] = ecc_event(0, addr_c, 8'h77);
  if (NUM_SLICE > 2) events[1] = ecc_event(1, addr_b, 8'h0F);
  else events[0] = ecc_event(1, addr_b, 8'h0F);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'h3);
  expect_ecc_log(1, addr_b, 8'h0F);
  rc::wr(REG_IRQ_STATUS, 32'h7F);
  rc::wr(REG_ECC_INFO, 32'hFFFF_FFFF);
  rc::expect_rd(REG_ECC_INFO, 32'h0, 32'h100);

  // Data error alone
  events = '0;
  events[0] = ecc_event(0, addr_c, 8'hC3);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'h1);
  if (irq !== 1'b0) tb_error("o_irq high for a status bit that is not enabled");
  expect_ecc_log(0, addr_c, 8'hC3);
  rc::wr(REG_IRQ_STATUS, 32'h1);
  rc::wr(REG_ECC_INFO, 32'h0);

  // Memory write error, then a read error that keeps the first log
  events = '0;
  events[top_slice] = mem_event(1, addr_a);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'h8);
  expect_mem_log(1, top_slice, addr_a);
  events = '0;
  events[0] = mem_event(0, addr_b);
  send_events(events);
  rc::expect_rd(REG_IRQ_STATUS, 32'hC);
  expect_mem_log(1, top_slice, addr_a);
  rc::wr(REG_MEM_INFO, 32'h0);
  rc::expect_rd(REG_MEM_INFO, 32'h0, 32'h1);
  events = '0;
  events[top_slice] = mem_event(0, addr_c);
  send_events(events);
  expect_mem_log(0, top_slice, addr_c);
  rc::wr(REG_IRQ_STATUS, 32'hC);
  rc::wr(REG_MEM_INFO, 32'h0);
  rc::expect_rd(REG_IRQ_STATUS, 32'h0);

  // Corrected errors and hit and miss counts, twice over
  rc::wr(REG_ECC_COUNT, 32'h1234);
  rc::expect_rd(REG_ECC_COUNT, 32'h0);
  for (int part = 0; part < NUM_PART; part++) begin
    rc::rd(REG_HIT_COUNT + 12'(8 * part), hits[part]);
    rc::rd(REG_MISS_COUNT + 12'(8 * part), misses[part]);
  end
  events = '0;
  for (int slice = 0; slice < NUM_SLICE; slice++) begin
    events[slice].data_corr = (slice % 2 == 0);
    events[slice].tag_corr  = (slice % 2 == 1);
    events[slice].hit       = (slice % 3 != 2);
    events[slice].miss      = (slice % 3 == 2);
    events[slice].part      = PART_W'(slice % NUM_PART);
  end
  send_events(events);
  send_events(events);
  rc::expect_rd(REG_ECC_COUNT, 32'(2 * NUM_SLICE));
  for (int slice = 0; slice < NUM_SLICE; slice++) begin
    if (slice % 3 != 2) hits[slice%NUM_PART] += 2;
    else misses[slice%NUM_PART] += 2;
  end
  for (int part = 0; part < NUM_PART; part++) begin
    rc::expect_rd(REG_HIT_COUNT + 12'(8 * part), hits[part]);
    rc::expect_rd(REG_MISS_COUNT + 12'(8 * part), misses[part]);
  end
  rc::expect_rd(REG_IRQ_STATUS, 32'h0);
  rc::wr(REG_ECC_COUNT, 32'h0);
  rc::expect_rd(REG_ECC_COUNT, 32'h0);
  rc::wr(REG_IRQ_ENABLE, 32'h0);
endtask

// =============================================================================
// Main
// =============================================================================
initial begin
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("rseed=%d", rseed));
  void'($value$plusargs("iters=%d", iters));
  void'($urandom(seed * 7919 + rseed));
  num_sm    = NUM_SM;
  num_slice = NUM_SLICE;
  host_port = HOST_PORT;
  rc::init_addrs();
  rst_n = 1'b0;
  ref_live = rc::conf_default();
  ref_shadow = rc::conf_default();
  commit_open = 0;
  maint_open = 0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  rc::wait_cycles(2);
  // Names such as random_2 run the random test with their own arguments
  if (test_name.len() > 6 && test_name.substr(0, 6) == "random_") test_name_base = "random";
  else test_name_base = test_name;
  case (test_name_base)
    "regs_reset":         test_regs_reset();
    "errors":             test_errors();
    "busy":               test_busy();
    "nothing":            test_nothing();
    "ways":               test_ways();
    "buckets":            test_buckets();
    "sms":                test_sms();
    "mixed":              test_mixed();
    "maint":              test_maint();
    "reset_mid":          test_reset_mid();
    "random":             test_random();
    "host_idle":          test_host_idle();
    "host_dr21":          test_host_dr21();
    "host_reject":        test_host_reject();
    "host_reset_mid":     test_host_reset_mid();
    "slice_events":       test_slice_events();
    "reject_first":       test_reject_first();
    "apb_reset":          test_apb_reset();
    "reset_in_commit":    test_reset_in_commit();
    "reset_after_commit": test_reset_after_commit();
    default:              tb_error($sformatf("unknown test %s", test_name));
  endcase
  rc::wait_cycles(20);
  if (commit_open) tb_error("a commit was left open");
  if (error_count == 0) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s: %0d errors, first: %s", test_name, error_count, first_error);
  $finish;
end

initial begin
  void'($value$plusargs("max_cycles=%d", max_cycles));
  wait (cycle > max_cycles);
  tb_error("cycle limit reached");
  $display("TEST FAILED %s: %s", test_name, first_error);
  $finish;
end
