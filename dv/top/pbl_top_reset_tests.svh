// =============================================================================
// pbl_top_reset_tests.svh
// Reset edges, commit outcome reads and walk hazards
// =============================================================================

// ===========================================================================
// Ports in reset
// ===========================================================================
// Every ready output and every AXI and ACE5-Lite valid must be low in each
// cycle with i_rst_n low, in every test. The check samples at the falling
// edge, when the values of the cycle have settled, so the first cycle of a
// reset is checked like every other.
int reset_cycles_checked;

always @(negedge clk) begin
  if (!rst_n) begin
    reset_cycles_checked++;
    if (apb_pready) tb_error("PREADY high in a cycle with i_rst_n low");
    if (sm_req_ready != '0)
      tb_error($sformatf("o_sm_req_ready %b high in a cycle with i_rst_n low", sm_req_ready));
    if (mem_rready != '0 || mem_bready != '0)
      tb_error(
          $sformatf(
          "memory RREADY %b or BREADY %b high in a cycle with i_rst_n low", mem_rready, mem_bready
          ));
    if (mem_awvalid != '0 || mem_wvalid != '0 || mem_arvalid != '0)
      tb_error("memory AW, W or AR valid high in a cycle with i_rst_n low");
  end
end

if (VARIANT == 0) begin : g_reset_ports_d
  always @(negedge clk) begin
    if (!rst_n && (host_awready || host_wready || host_arready))
      tb_error("host AWREADY, WREADY or ARREADY high in a cycle with i_rst_n low");
    if (!rst_n && (host_bvalid || host_rvalid))
      tb_error("host BVALID or RVALID high in a cycle with i_rst_n low");
  end
end else begin : g_reset_ports_i
  always @(negedge clk) begin
    if (!rst_n && (g_variant_i.sys_rready || g_variant_i.sys_bready))
      tb_error("system-port RREADY or BREADY high in a cycle with i_rst_n low");
    if (!rst_n && (g_variant_i.sys_awvalid || g_variant_i.sys_wvalid || g_variant_i.sys_arvalid))
      tb_error("system-port AW, W or AR valid high in a cycle with i_rst_n low");
  end
end

// ===========================================================================
// APB transfers at the pins
// ===========================================================================
typedef struct {
  bit                    write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
} pin_xfer_t;

pin_xfer_t                  pin_xfers [$];
logic      [APB_DATA_W-1:0] pin_rdata [$];
bit                         pin_slverr[$];

// Runs pin_xfers back to back, each setup phase in the cycle after the
// access phase before it, and takes each result in its access phase
task automatic apb_pin_run();
  pin_rdata.delete();
  pin_slverr.delete();
  wait (seq_apb_served == seq_apb_issued);
  @(posedge clk);
  foreach (pin_xfers[k]) begin
    int waited;
    bit ready;
    u_apb.drive_pins(1'b1, 1'b0, pin_xfers[k].write, pin_xfers[k].addr, pin_xfers[k].wdata);
    @(posedge clk);
    u_apb.drive_pins(1'b1, 1'b1, pin_xfers[k].write, pin_xfers[k].addr, pin_xfers[k].wdata);
    waited = 0;
    do begin
      @(negedge clk);
      ready = apb_pready;
      if (ready) begin
        pin_rdata.push_back(apb_prdata);
        pin_slverr.push_back(apb_pslverr);
      end
      @(posedge clk);
      waited++;
    end while (!ready && waited < 16);
    if (!ready) begin
      tb_error($sformatf("APB transfer of 0x%03x at the pins never completed", pin_xfers[k].addr));
      pin_rdata.push_back('x);
      pin_slverr.push_back(1'b1);
    end
  end
  u_apb.drive_pins(1'b0, 1'b0, 1'b0, '0, '0);
  pin_xfers.delete();
endtask

function automatic void pin_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
  pin_xfers.push_back('{write: 1'b1, addr: addr, wdata: data});
endfunction

function automatic void pin_read(logic [APB_ADDR_W-1:0] addr);
  pin_xfers.push_back('{write: 1'b0, addr: addr, wdata: '0});
endfunction

task automatic wait_init_done();
  logic   [APB_DATA_W-1:0] status;
  longint                  start;
  wait_ports_open();
  start = cycle;
  do u_apb.read(REG_STATUS, status); while (!status[0] && cycle - start < SLICE_SETS + 256);
  if (!status[0]) tb_error("STATUS.INIT_DONE still low after the init walks");
endtask

// ===========================================================================
// Outcome of COMMIT and MAINT_CMD in the first read after the write
// ===========================================================================
localparam int NUM_REJECT = 9;

// Spoils the shadow copy one way; returns the code that the commit must
// answer, or -1 where the build has no such case
function automatic int reject_case(int kind, output string what);
  int sm;
  int part;
  sm   = $urandom_range(NUM_SM - 1);
  part = $urandom_range(NUM_PART - 1, 1);
  case (kind)
    0: begin
      what = "carveout code above 3";
      cfg_carve[sm] = $urandom_range(15, 4);
      return CARVEOUT_CODE;
    end
    1: begin
      what = "quota above 96";
      cfg_quota[$urandom_range(NUM_PART-1)] = $urandom_range(127, 97);
      return QUOTA_RANGE;
    end
    2: begin
      what = "empty way mask of the partition of every SM";
      cfg_way_mask[0] = 0;
      return EMPTY_MASK;
    end
    3: begin
      what = "quota 0 of the partition of every SM";
      cfg_quota[0] = 0;
      return QUOTA_ZERO;
    end
    4: begin
      what = "empty way mask of a partition that owns one SM";
      cfg_sm_part[sm] = part;
      cfg_quota[part] = 8;
      return EMPTY_MASK;
    end
    5: begin
      what = "quota 0 of a partition that owns one SM";
      cfg_sm_part[sm] = part;
      cfg_way_mask[part] = 'h8000;
      cfg_way_mask[0] = 'h7fff;
      return QUOTA_ZERO;
    end
    6: begin
      // Every slice exists in the full build
      what = "bucket on a slice at or above NUM_SLICE";
      if (NUM_SLICE == MAX_SLICE) return -1;
      cfg_bucket[$urandom_range(NUM_BUCKET-1)] = $urandom_range(MAX_SLICE - 1, NUM_SLICE);
      return BUCKET_SLICE;
    end
    7: begin
      what = "host partition without ways";
      if (VARIANT != 0) return -1;
      cfg_host_part = part;
      return HOST_EMPTY;
    end
    default: begin
      what = "host partition with ways and quota 0";
      if (VARIANT != 0) return -1;
      cfg_host_part = part;
      cfg_way_mask[part] = 'h0001;
      cfg_way_mask[0] = 'hfffe;
      return HOST_EMPTY;
    end
  endcase
endfunction

// Every shadow register holds what write_shadow wrote
task automatic check_shadow(string what);
  logic [APB_DATA_W-1:0] word;
  int                    errors;
  errors = error_count;
  expect_reg(REG_HOST_PART, APB_DATA_W'(cfg_host_part));
  word = '0;
  for (int sm = 0; sm < NUM_SM && sm < 8; sm++) word[4*sm+:4] = 4'(cfg_carve[sm]);
  expect_reg(REG_CARVEOUT0, word);
  word = '0;
  for (int sm = 0; sm < NUM_SM && sm < 8; sm++) word[4*sm+:3] = 3'(cfg_sm_part[sm]);
  expect_reg(REG_SM_PART0, word);
  for (int p = 0; p < NUM_PART; p++) begin
    expect_reg(REG_WAY_MASK + 4 * p, APB_DATA_W'(cfg_way_mask[p]));
    expect_reg(REG_QUOTA + 4 * p, APB_DATA_W'(cfg_quota[p]));
  end
  for (int r = 0; r < 8; r++) begin
    word = '0;
    for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(cfg_bucket[8*r+k]);
    expect_reg(REG_BUCKET + 4 * r, word);
  end
  if (error_count != errors) $display("shadow registers changed by %s", what);
endtask

// The live registers hold the reset configuration
task automatic check_live_reset(string what);
  int errors;
  errors = error_count;
  expect_reg(REG_HOST_PART + LIVE_OFFSET, 32'd0);
  expect_reg(REG_CARVEOUT0 + LIVE_OFFSET, 32'd0);
  expect_reg(REG_SM_PART0 + LIVE_OFFSET, 32'd0);
  for (int p = 0; p < NUM_PART; p++) begin
    expect_reg(REG_WAY_MASK + LIVE_OFFSET + 4 * p, p == 0 ? 32'hffff : 32'd0);
    expect_reg(REG_QUOTA + LIVE_OFFSET + 4 * p, p == 0 ? 32'(L2_MSHRS) : 32'd0);
  end
  for (int r = 0; r < 8; r++) begin
    logic [APB_DATA_W-1:0] word;
    for (int k = 0; k < 8; k++) word[4*k+:4] = 4'((8 * r + k) % NUM_SLICE);
    expect_reg(REG_BUCKET + LIVE_OFFSET + 4 * r, word);
  end
  if (error_count != errors) $display("live registers not at reset values %s", what);
endtask

// Reads after a write at the pins: the first must equal first_value, and
// BUSY in every read must equal busy
function automatic void check_outcome_reads(string what, logic [APB_DATA_W-1:0] first_value,
                                            logic [APB_DATA_W-1:0] first_mask, int first_read,
                                            bit busy, int expected_code);
  if ((pin_rdata[first_read] & first_mask) != (first_value & first_mask))
    tb_error($sformatf(
             "%s: first STATUS read after the write gives %08x, expected %08x under mask %08x",
             what,
             pin_rdata[first_read],
             first_value,
             first_mask
             ));
  for (int k = first_read; k < pin_rdata.size(); k++) begin
    if (pin_rdata[k][STATUS_BUSY_BIT] != busy)
      tb_error($sformatf(
               "%s: STATUS read %0d after the write gives %08x, BUSY expected %0d",
               what,
               k - first_read,
               pin_rdata[k],
               busy
               ));
    if (int'(pin_rdata[k][STATUS_CODE_LSB+:STATUS_CODE_W]) != expected_code)
      tb_error($sformatf(
               "%s: STATUS read %0d after the write gives %08x, ERROR expected %0d",
               what,
               k - first_read,
               pin_rdata[k],
               expected_code
               ));
  end
endfunction

task automatic test_commit_outcome();
  logic   [APB_DATA_W-1:0] status;
  longint                  dirty  [$];
  longint                  start;
  int                      cases;
  cfg_reset_values();
  wait_init_done();
  u_apb.write(REG_IRQ_STATUS, 32'h7f);

  // Rejected commits, each read in the access right after the write
  cases = 0;
  for (int kind = 0; kind < NUM_REJECT; kind++) begin
    string what;
    int    code;
    cfg_reset_values();
    code = reject_case(kind, what);
    if (code < 0) continue;
    cfg_write_shadow();
    pin_write(REG_COMMIT, 32'h1);
    repeat (4) pin_read(REG_STATUS);
    apb_pin_run();
    check_outcome_reads(what, (code << STATUS_CODE_LSB) | 32'h1, 32'hffff_ffff, 1, 0, code);
    $display("[%0d] rejected commit (%s): STATUS reads %08x %08x %08x %08x", cycle, what,
             pin_rdata[1], pin_rdata[2], pin_rdata[3], pin_rdata[4]);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_REJECT, 32'h7f);
    u_apb.write(REG_IRQ_STATUS, 32'h7f);
    check_live_reset(what);
    check_shadow(what);
    cases++;
  end

  // A legal commit that moves dirty ways reads BUSY at once, and COMMIT and
  // MAINT_CMD written while it runs read their codes at once
  cfg_reset_values();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 6), 4, dirty);
  sweep(dirty, 0, NUM_SM, 1);
  cfg_way_mask[0] = 'hff00;
  cfg_way_mask[1] = 'h00ff;
  cfg_quota[0]    = 48;
  cfg_quota[1]    = 48;
  for (int sm = 0; sm < MAX_SM; sm++) cfg_sm_part[sm] = (sm < (NUM_SM + 1) / 2) ? 0 : 1;
  cfg_write_shadow();
  start = cycle;
  pin_write(REG_COMMIT, 32'h1);
  pin_read(REG_STATUS);
  pin_read(REG_STATUS);
  pin_write(REG_COMMIT, 32'h1);
  pin_read(REG_STATUS);
  pin_write(REG_MAINT_CMD, maint_cmd_word(MSEL_PART, MACT_CLEAN, 0));
  pin_read(REG_STATUS);
  apb_pin_run();
  $display("[%0d] legal commit, COMMIT and MAINT_CMD during it: STATUS reads %08x %08x %08x %08x",
           cycle, pin_rdata[1], pin_rdata[2], pin_rdata[4], pin_rdata[6]);
  if (!pin_rdata[1][STATUS_BUSY_BIT] || pin_rdata[1][STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_OK)
    tb_error($sformatf(
             "legal commit: first STATUS read after the write gives %08x, BUSY and code 0 expected",
             pin_rdata[1]
             ));
  if (!pin_rdata[2][STATUS_BUSY_BIT]) begin
    tb_error(
        $sformatf(
        "legal commit ended within 4 cycles (STATUS %08x); no commit to collide with", pin_rdata[2]
        ));
  end else begin
    if (pin_rdata[4][STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_BUSY ||
        !pin_rdata[4][STATUS_BUSY_BIT])
      tb_error($sformatf(
               "COMMIT during a commit: first STATUS read gives %08x, code %0d expected",
               pin_rdata[4],
               COMMIT_BUSY
               ));
    if (pin_rdata[6][STATUS_CODE_LSB+:STATUS_CODE_W] != MAINT_BUSY ||
        !pin_rdata[6][STATUS_BUSY_BIT])
      tb_error($sformatf(
               "MAINT_CMD during a commit: first STATUS read gives %08x, code %0d expected",
               pin_rdata[6],
               MAINT_BUSY
               ));
  end
  do u_apb.read(REG_STATUS, status); while (status[STATUS_BUSY_BIT] && cycle - start < 200000);
  if (status[STATUS_BUSY_BIT]) tb_error("legal commit still busy after 200,000 cycles");
  cfg_make_live();
  expect_reg(REG_WAY_MASK + LIVE_OFFSET, 32'hff00);

  // MAINT_CMD: SEL 3 rejected at once, then a clean that reads BUSY at once
  // and a COMMIT during it
  u_apb.write(REG_IRQ_STATUS, 32'h7f);
  start = cycle;
  pin_write(REG_MAINT_CMD, 32'h3);
  repeat (2) pin_read(REG_STATUS);
  apb_pin_run();
  check_outcome_reads("MAINT_CMD with SEL 3", (MAINT_SEL << STATUS_CODE_LSB) | 32'h1, 32'hffff_ffff,
                      1, 0, MAINT_SEL);
  pin_write(REG_MAINT_CMD, maint_cmd_word(MSEL_PART, MACT_CLEAN, 0));
  pin_read(REG_STATUS);
  pin_write(REG_COMMIT, 32'h1);
  pin_read(REG_STATUS);
  apb_pin_run();
  $display("[%0d] clean by partition, COMMIT during it: STATUS reads %08x %08x", cycle,
           pin_rdata[1], pin_rdata[3]);
  if (!pin_rdata[1][STATUS_BUSY_BIT] || pin_rdata[1][STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_OK ||
      pin_rdata[1][STATUS_STEP_LSB+:STATUS_STEP_W] != 7)
    tb_error($sformatf(
             "clean by partition: first STATUS read gives %08x, BUSY, STEP 7, code 0 expected",
             pin_rdata[1]
             ));
  if (pin_rdata[3][STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_BUSY)
    tb_error($sformatf(
             "COMMIT during maintenance: first STATUS read gives %08x, code %0d expected",
             pin_rdata[3],
             COMMIT_BUSY
             ));
  do u_apb.read(REG_STATUS, status); while (status[STATUS_BUSY_BIT] && cycle - start < 200000);
  if (status[STATUS_BUSY_BIT]) tb_error("clean still busy after 200,000 cycles");
  expect_reg(REG_WAY_MASK + LIVE_OFFSET, 32'hff00);
  rand_lines = dirty[0:15];
  read_back();
  quiesce();
  $display("%0d rejection causes read in the first access after COMMIT", cases);
endtask

// ===========================================================================
// One-cycle reset during and after a commit
// ===========================================================================
bit reset_traffic_stop;

// A commit that moves an SM, ways 4 to 7, four buckets, a carveout and
// HOST_PART, from the two-partition set-up
function automatic void moving_shadow();
  int sm;
  cfg_way_mask[0] = 'h000f;
  cfg_way_mask[1] = 'hfff0;
  cfg_sm_part[0]  = 1;
  cfg_host_part   = 1;
  for (int k = 0; k < 4; k++) begin
    int bucket;
    bucket = $urandom_range(NUM_BUCKET - 1);
    cfg_bucket[bucket] = (cfg_bucket[bucket] + $urandom_range(NUM_SLICE - 1, 1)) % NUM_SLICE;
  end
  sm = $urandom_range(NUM_SM - 1);
  cfg_carve[sm] = (cfg_carve[sm] + $urandom_range(3, 1)) % 4;
endfunction

// Registers after a reset, with the block initialised again
task automatic check_after_reset(string what);
  int errors;
  errors = error_count;
  expect_reg(REG_STATUS, 32'h1);
  expect_reg(REG_IRQ_STATUS, 32'h0);
  expect_reg(REG_IRQ_ENABLE, 32'h0);
  cfg_reset_values();
  check_shadow(what);
  check_live_reset(what);
  if (error_count != errors) $display("registers not at reset values after %s", what);
endtask

// Random traffic on fresh lines from every SM, read back through the model
task automatic traffic_after_reset(int count);
  longint base;
  base = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) rand_lines.push_back(base + k * LINE_BYTES);
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 3, count, 4, 5);
    join_none
  end
  wait fork;
  quiesce();
  read_back();
  quiesce();
endtask

// Input A resets 2 to 4 cycles after the COMMIT write, input B 5 to 25
// cycles after the commit has ended
task automatic reset_commit_round(bit after_end);
  longint dirty      [$];
  longint base;
  longint start;
  int     wait_after;
  int     first      [$];
  string  what;
  cfg_reset_values();
  wait_init_done();
  cfg_two_partitions();
  lines_per_set(alloc_lines(NUM_SLICE * SLICE_SETS * 3), 1, dirty);
  sweep(dirty, 0, (NUM_SM + 1) / 2, 1);
  u_apb.write(REG_IRQ_STATUS, 32'h7f);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
  moving_shadow();
  cfg_write_shadow();

  // Traffic from every SM until the reset
  base = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) rand_lines.push_back(base + k * LINE_BYTES);
  reset_traffic_stop = 0;
  for (int sm = 0; sm < NUM_SM; sm++) begin
    fork
      automatic int fork_sm = sm;
      while (!reset_traffic_stop) random_worker(fork_sm, 2, 20, 4, 3);
    join_none
  end
  wait_cycles($urandom_range(40));

  start = cycle;
  u_apb.write(REG_COMMIT, 32'h1);
  if (!after_end) begin
    wait_after = $urandom_range(4, 2);
    wait_cycles(wait_after);
    what = $sformatf("one-cycle reset %0d cycles after the COMMIT write", wait_after);
  end else begin
    while (!irq && cycle - start < 200000) @(posedge clk);
    if (!irq) tb_error("moving commit did not end within 200,000 cycles");
    wait_after = $urandom_range(25, 5);
    $display("[%0d] moving commit ended after %0d cycles", cycle, cycle - start);
    wait_cycles(wait_after);
    what = $sformatf("one-cycle reset %0d cycles after the commit ended", wait_after);
  end

  // One cycle of reset; the traffic stops and its requests are dropped in
  // the middle of that cycle, and a load from every SM is queued so that it
  // is presented from the first cycle after the reset
  rst_n <= 1'b0;
  @(negedge clk);
  disable fork;
  for (int sm = 0; sm < NUM_SM; sm++) drop_all(sm);
  base = alloc_lines(NUM_SM);
  for (int sm = 0; sm < NUM_SM; sm++)
    first.push_back(push_req(sm, load_req(1, base + sm * LINE_BYTES, 4'hf, SCOPE_GPU)));
  @(posedge clk);
  rst_n <= 1'b1;
  $display("[%0d] %s", cycle, what);

  foreach (first[k]) wait_done(first[k]);
  foreach (first[k]) if (ops[first[k]].dropped) tb_error("load presented after the reset was lost");
  wait_init_done();
  check_after_reset(what);
  traffic_after_reset(60);
endtask

task automatic test_reset_commit_edge();
  bit first_after_end;
  if (NUM_SM < 2 || NUM_SLICE < 2) begin
    tb_error("reset_commit_edge needs two SMs and two slices");
    return;
  end
  first_after_end = 1'($urandom_range(1));
  for (int round = 0; round < 6; round++) reset_commit_round((round % 2 == 1) ^ first_after_end);

  // The sequencer runs a commit after the last reset
  cfg_reset_values();
  cfg_two_partitions();
  traffic_after_reset(40);
endtask

// ===========================================================================
// Ready in the first cycle of a reset
// ===========================================================================
// An APB write of 7 to QUOTA[1] has its setup phase in cycle t, and i_rst_n
// is low from t+1 for length cycles, holding the access phase, while one SM
// presents a GPU load in t+1. The requester drops PSEL after t+1.
task automatic ready_reset_round(int length);
  int     target;
  int     first     [$];
  longint base;
  longint late_line;
  target = $urandom_range(NUM_SM - 1);
  base   = alloc_lines(8);
  rand_lines.delete();
  for (int k = 0; k < 8; k++) rand_lines.push_back(base + k * LINE_BYTES);
  for (int sm = 0; sm < NUM_SM; sm++) begin
    if (sm == target) continue;
    fork
      automatic int fork_sm = sm;
      random_worker(fork_sm, 0, 1000, 4, 0);
    join_none
  end
  wait_cycles($urandom_range(300, 100));
  while (sm_req_valid[target]) @(posedge clk);

  wait (seq_apb_served == seq_apb_issued);
  @(posedge clk);
  u_apb.drive_pins(1'b1, 1'b0, 1'b1, REG_QUOTA + 4, 32'd7);
  @(negedge clk);
  late_line = alloc_lines(1);
  void'(push_req(target, load_req(4, late_line, 4'hf, SCOPE_GPU)));
  @(posedge clk);
  u_apb.drive_pins(1'b1, 1'b1, 1'b1, REG_QUOTA + 4, 32'd7);
  rst_n <= 1'b0;
  for (int k = 0; k < length; k++) begin
    @(negedge clk);
    if (k == 0) begin
      if (!sm_req_valid[target] || line_base(sm_req[target].addr) != late_line)
        tb_error($sformatf("sm%0d did not present its load in the first reset cycle", target));
      disable fork;
      for (int sm = 0; sm < NUM_SM; sm++) drop_all(sm);
    end
    if (k == length - 1) begin
      base = alloc_lines(NUM_SM);
      for (int sm = 0; sm < NUM_SM; sm++)
      first.push_back(push_req(sm, load_req(1, base + sm * LINE_BYTES, 4'hf, SCOPE_GPU)));
    end
    @(posedge clk);
    if (k == 0 && length > 1) u_apb.drive_pins(1'b0, 1'b0, 1'b0, '0, '0);
  end

  // Read of QUOTA[1] with its setup phase in the first cycle after reset
  rst_n <= 1'b1;
  u_apb.drive_pins(1'b1, 1'b0, 1'b0, REG_QUOTA + 4, '0);
  @(posedge clk);
  u_apb.drive_pins(1'b1, 1'b1, 1'b0, REG_QUOTA + 4, '0);
  @(negedge clk);
  if (!apb_pready)
    tb_error("APB read set up in the first cycle after reset did not complete in its access phase");
  else if (apb_pslverr || apb_prdata != 32'd0)
    tb_error($sformatf(
             "QUOTA[1] reads %08x (PSLVERR %0d) after a write cut by reset, 0 expected",
             apb_prdata,
             apb_pslverr
             ));
  @(posedge clk);
  u_apb.drive_pins(1'b0, 1'b0, 1'b0, '0, '0);
  $display("[%0d] reset of %0d cycles from the access phase of a write, sm%0d load presented",
           cycle, length, target);

  // Loads presented from the first cycle after reset, then the port works
  foreach (first[k]) wait_done(first[k]);
  foreach (first[k]) if (ops[first[k]].dropped) tb_error("load presented after the reset was lost");
  wait_init_done();
  u_apb.write(REG_QUOTA + 4, 32'd5);
  expect_reg(REG_QUOTA + 4, 32'd5);
  u_apb.write(REG_QUOTA + 4, 32'd0);
  traffic_after_reset(40);
endtask

task automatic test_ready_in_reset();
  wait_init_done();
  for (int round = 0; round < 4; round++) ready_reset_round(round == 0 ? 1 : $urandom_range(4, 1));
  $display("%0d reset cycles checked at the ports", reset_cycles_checked);
endtask

// ===========================================================================
// Maintenance walk beside SYS acquires on a host-coherent line (I)
// ===========================================================================
// Every request of a round touches one line X, so the system port carries
// its transactions one at a time (a slice has one per line). A load needs
// at most its ReadOnce and one more after an acquire token, a store one
// write-through. Each round trip takes the fabric latency plus at most 100
// cycles of port arbitration and slice queues. The walks of the command and
// of the acquires visit every set, at 32 cycles a set at most.
function automatic longint walk_round_bound();
  return 2 * 3 * longint'(NUM_SM) * (host_lat_max + 100) + 32 * SLICE_SETS;
endfunction

function automatic string op_text(sm_req_t req);
  case (req.op)
    SM_LOAD:  return $sformatf("load %1x %s", req.sector_mask, scope_text(req.scope));
    SM_STORE: return $sformatf("store %s", scope_text(req.scope));
    SM_FENCE: return "SYS acquire";
    default:  return "other";
  endcase
endfunction

task automatic walk_round(int round);
  longint                   line;
  longint                   lo;
  longint                   hi;
  longint                   start;
  longint                   bound;
  logic    [APB_DATA_W-1:0] command;
  logic    [APB_DATA_W-1:0] status;
  int                       delay;
  int                       ids         [$];
  sm_req_t                  reqs        [$];
  int                       sms         [$];
  int                       at          [$];
  string                    text;
  int                       open;
  longint                   reads_start;

  line = alloc_lines(1);
  hc_line[line] = 1;
  lo = line - longint'($urandom_range(4)) * LINE_BYTES;
  hi = line + longint'($urandom_range(4)) * LINE_BYTES;
  u_apb.write(REG_MAINT_LO, APB_DATA_W'(lo & 64'hffff_ff80));
  u_apb.write(REG_MAINT_LO + 4, APB_DATA_W'((lo >> 32) & 64'hff));
  u_apb.write(REG_MAINT_HI, APB_DATA_W'(hi & 64'hffff_ff80));
  u_apb.write(REG_MAINT_HI + 4, APB_DATA_W'((hi >> 32) & 64'hff));
  command = maint_cmd_word(maint_sel_e'($urandom_range(1)), maint_act_e'($urandom_range(1)), 0);

  // Three requests per SM, one per warp; SM 0 has one of each kind, so
  // every round holds a two-sector load, a store and a SYS acquire
  for (int sm = 0; sm < NUM_SM; sm++) begin
    int kinds[3];
    int turn;
    turn = $urandom_range(2);
    foreach (kinds[j]) kinds[j] = (sm == 0) ? (turn + j) % 3 : $urandom_range(2);
    foreach (kinds[j]) begin
      sm_req_t req;
      case (kinds[j])
        0: begin
          logic [NUM_SECTOR-1:0] mask;
          case ($urandom_range(
              3
          ))
            0:       mask = 4'h5;
            1:       mask = 4'ha;
            2:       mask = 4'h9;
            default: mask = 4'hf;
          endcase
          req = load_req(j, line, mask, scope_e'($urandom_range(2)));
        end
        1: begin
          logic [LINE_BYTES-1:0] bytes;
          logic [    LINE_W-1:0] data;
          int                    offset;
          offset            = $urandom_range(LINE_BYTES - 1);
          bytes             = '0;
          data              = '0;
          bytes[offset]     = 1'b1;
          data[offset*8+:8] = 8'($urandom());
          req               = store_req(j, line, bytes, data, scope_e'($urandom_range(2)));
        end
        default: req = fence_req(j, SCOPE_SYS, FENCE_ACQ);
      endcase
      reqs.push_back(req);
      sms.push_back(sm);
      at.push_back($urandom_range(3));
    end
  end

  // Requests in cycles 0 to 3, MAINT_CMD written 0 to 15 cycles after the first
  delay       = $urandom_range(13);
  start       = cycle;
  reads_start = sys_reads_once;
  fork
    begin
      wait_cycles(delay);
      u_apb.write(REG_MAINT_CMD, command);
    end
  join_none
  for (int c = 0; c < 4; c++) begin
    foreach (reqs[k]) if (at[k] == c) ids.push_back(push_req(sms[k], reqs[k]));
    wait_cycles(1);
  end
  wait fork;

  text = "";
  foreach (reqs[k]) text = {text, $sformatf(" sm%0d@%0d %s;", sms[k], at[k], op_text(reqs[k]))};
  $display(
      "[%0d] round %0d: line 0x%010x, MAINT_CMD 0x%03x after %0d cycles, range 0x%010x to 0x%010x:%s",
      cycle, round, line, command, delay, lo, hi, text);

  // Every request answered and the command ended within the bound
  bound = walk_round_bound();
  do begin
    open = 0;
    foreach (ids[k]) open += !ops[ids[k]].done;
    if (open != 0) wait_cycles(8);
  end while (open != 0 && cycle - start < bound && !finished);
  if (open != 0) begin
    text = "";
    foreach (ids[k])
    if (!ops[ids[k]].done)
      text = {text, $sformatf(" sm%0d %s;", ops[ids[k]].sm, op_text(ops[ids[k]].req))};
    tb_error($sformatf(
             "round %0d: %0d of %0d requests unanswered %0d cycles after the first, %0d ReadOnce since:%s",
             round,
             open,
             ids.size(),
             bound,
             sys_reads_once - reads_start,
             text
             ));
    return;
  end
  do
    u_apb.read(REG_STATUS, status);
  while (status[STATUS_BUSY_BIT] && cycle - start < bound && !finished);
  if (status[STATUS_BUSY_BIT])
    tb_error($sformatf(
             "round %0d: MAINT_CMD 0x%03x still busy %0d cycles after it was written",
             round,
             command,
             bound
             ));
  else if (status[STATUS_CODE_LSB+:STATUS_CODE_W] != COMMIT_OK)
    tb_error($sformatf(
             "round %0d: MAINT_CMD 0x%03x answered code %0d",
             round,
             command,
             status[STATUS_CODE_LSB+:STATUS_CODE_W]
             ));
  else
    $display("[%0d] round %0d done in %0d cycles (bound %0d)", cycle, round, cycle - start, bound);
endtask

task automatic test_sys_acq_maint(int rounds);
  if (VARIANT == 0) begin
    tb_error("sys_acq_maint is a variant I test");
    return;
  end
  wait_init_done();
  host_lat_min   = 10;
  host_lat_max   = 50;
  host_stall_pct = 0;
  for (int round = 0; round < rounds && !finished; round++) walk_round(round);
  host_lat_min = 40;
  host_lat_max = 200;
endtask

// ===========================================================================
// Commit beside SYS acquires on host-coherent lines (I)
// ===========================================================================
// A round has 3 x NUM_SM requests on a few lines, and each line carries its
// system-port transactions one at a time. As in walk_round_bound, a request
// needs at most two round trips of the fabric latency plus 100 cycles, and
// the bound adds them as if every line shared one port. The commit runs one
// walk (WAYS or BUCKET_CLEAN) beside the walks of the acquires, and a token
// queued during a walk is answered after the next, so at most three passes
// over the sets run, at 32 cycles a set. The steps without work, the drain
// tokens and the STATUS polls are covered by 200 cycles.
function automatic longint commit_round_bound();
  return 2 * 3 * longint'(NUM_SM) * (host_lat_max + 100) + 3 * 32 * SLICE_SETS + 200;
endfunction

// System-port handshakes and responses of the round's lines, by cycle
bit     commit_watch_line [longint];
longint commit_line_events[longint] [$];

// Walk passes held at a set of a round line, keyed slice x SLICE_SETS + set
bit     commit_probe_key  [int];
int     commit_walk_waits;

function automatic void note_commit_event(longint line);
  if (commit_watch_line.exists(line)) commit_line_events[line].push_back(cycle);
endfunction

if (VARIANT != 0) begin : g_commit_watch_i
  longint txn_line[1<<SYS_ID_W];

  // A slice keeps a local ID for one transaction at a time, whichever channel
  // it uses, so one table maps read and write IDs to their lines
  always @(posedge clk) begin
    if (rst_n) begin
      if (g_variant_i.sys_arvalid && g_variant_i.sys_arready) begin
        txn_line[g_variant_i.sys_arid] = line_base(g_variant_i.sys_araddr);
        note_commit_event(txn_line[g_variant_i.sys_arid]);
      end
      if (g_variant_i.sys_awvalid && g_variant_i.sys_awready) begin
        txn_line[g_variant_i.sys_awid] = line_base(g_variant_i.sys_awaddr);
        note_commit_event(txn_line[g_variant_i.sys_awid]);
      end
      if (g_variant_i.sys_rvalid && g_variant_i.sys_rready && g_variant_i.sys_rlast)
        note_commit_event(txn_line[g_variant_i.sys_rid]);
      if (g_variant_i.sys_bvalid && g_variant_i.sys_bready)
        note_commit_event(txn_line[g_variant_i.sys_bid]);
    end
  end

  // Walk passes held by pending ways, at T4 of each slice
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_walk_probe
    always @(posedge clk) begin
      if (rst_n && g_variant_i.u_dut.u_core.g_slice[slice].u_slice.u_tag.u_back.t4_valid_r &&
          g_variant_i.u_dut.u_core.g_slice[slice].u_slice.u_tag.u_back.t4_act_r.walk_wait &&
          (g_variant_i.u_dut.u_core.g_slice[slice].u_slice.u_tag.u_back.t4_act_r.wait_ways != '0) &&
          commit_probe_key.exists(
              slice * SLICE_SETS + int'(longint'(
              g_variant_i.u_dut.u_core.g_slice[slice].u_slice.u_tag.u_back.t4_op_r.hdr.line
              ) % SLICE_SETS)
          ))
        commit_walk_waits++;
    end
  end
end

// Every live register equals its shadow, and both equal the set written
task automatic check_live_shadow(string what);
  logic [APB_ADDR_W-1:0] offsets[$];
  logic [APB_DATA_W-1:0] words  [$];
  logic [APB_DATA_W-1:0] word;
  int                    errors;
  errors = error_count;
  offsets.push_back(REG_HOST_PART);
  words.push_back(APB_DATA_W'(cfg_host_part));
  for (int r = 0; r < 2; r++) begin
    word = '0;
    for (int k = 0; k < 8; k++) if (8 * r + k < NUM_SM) word[4*k+:3] = 3'(cfg_sm_part[8*r+k]);
    offsets.push_back(REG_SM_PART0 + 4 * r);
    words.push_back(word);
    word = '0;
    for (int k = 0; k < 8; k++) if (8 * r + k < NUM_SM) word[4*k+:4] = 4'(cfg_carve[8*r+k]);
    offsets.push_back(REG_CARVEOUT0 + 4 * r);
    words.push_back(word);
  end
  for (int p = 0; p < NUM_PART; p++) begin
    offsets.push_back(REG_WAY_MASK + 4 * p);
    words.push_back(APB_DATA_W'(cfg_way_mask[p]));
    offsets.push_back(REG_QUOTA + 4 * p);
    words.push_back(APB_DATA_W'(cfg_quota[p]));
  end
  for (int r = 0; r < 8; r++) begin
    word = '0;
    for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(cfg_bucket[8*r+k]);
    offsets.push_back(REG_BUCKET + 4 * r);
    words.push_back(word);
  end
  foreach (offsets[k]) begin
    expect_reg(offsets[k], words[k]);
    expect_reg(offsets[k] + LIVE_OFFSET, words[k]);
  end
  if (error_count != errors) $display("live and shadow registers differ after %s", what);
endtask

// Events of the lines inside a window of cycles
function automatic int events_within(longint lines[$], longint first, longint last);
  int count;
  count = 0;
  foreach (lines[k]) begin
    if (!commit_line_events.exists(lines[k])) continue;
    foreach (commit_line_events[lines[k]][n])
    count += commit_line_events[lines[k]][n] >= first && commit_line_events[lines[k]][n] <= last;
  end
  return count;
endfunction

int commit_rounds_ways;
int commit_rounds_ways_pending;
int commit_rounds_ways_waited;
int commit_rounds_bucket;
int commit_rounds_drain_pending;

task automatic commit_round(int round, bit move_ways);
  longint                   lines       [$];
  longint                   moving      [$];
  longint                   start;
  longint                   bound;
  longint                   poll_start;
  longint                   seen_first  [8];
  longint                   seen_last   [8];
  logic    [APB_DATA_W-1:0] status;
  int                       delay;
  int                       ids         [$];
  sm_req_t                  reqs        [$];
  int                       sms         [$];
  int                       at          [$];
  string                    text;
  string                    what;
  int                       open;
  int                       events;
  string                    step_name;
  int                       waits;
  longint                   reads_start;

  // Lines and the shadow set
  if (move_ways) begin
    int free;
    int new_mask;
    lines.delete();
    begin
      longint base;
      int     count;
      count = $urandom_range(3, 1);
      base  = alloc_lines(count);
      for (int k = 0; k < count; k++) lines.push_back(base + k * LINE_BYTES);
    end
    moving = lines;

    // Every way of partition 0 moves, so a pending line is in a moving way
    free   = 'hffff & ~live_way_mask[0];
    do begin
      new_mask = 0;
      for (int way = 0; way < L2_WAYS; way++)
      if (free[way] && $urandom_range(1)) new_mask |= 1 << way;
    end while ($countones(
        new_mask
    ) < 2 || $countones(
        new_mask
    ) > 8);
    cfg_way_mask[0] = new_mask;
    what = $sformatf("partition 0 ways %04x to %04x", live_way_mask[0], new_mask);
  end else begin
    int     bucket;
    int     old_slice;
    longint addr;
    bucket    = $urandom_range(NUM_BUCKET - 1);
    old_slice = bucket_slice[bucket];
    lines_in_bucket(alloc_lines(1), bucket, $urandom_range(3, 1), lines);
    moving = lines;

    // A line of another bucket on the old slice stays put
    if ($urandom_range(1)) begin
      addr = next_line_addr;
      while (bucket_hash(
          addr
      ) == bucket || slice_of_line(
          addr, NUM_SLICE
      ) != old_slice)
      addr += LINE_BYTES;
      next_line_addr = addr + LINE_BYTES;
      lines.push_back(addr);
    end
    cfg_bucket[bucket] = (old_slice + $urandom_range(NUM_SLICE - 1, 1)) % NUM_SLICE;
    what = $sformatf("bucket %0d from slice %0d to %0d", bucket, old_slice, cfg_bucket[bucket]);
  end
  commit_watch_line.delete();
  commit_line_events.delete();
  commit_probe_key.delete();
  foreach (lines[k]) begin
    hc_line[lines[k]] = 1;
    commit_watch_line[lines[k]] = 1;
    commit_probe_key[
        slice_of_line(lines[k], NUM_SLICE)*SLICE_SETS+int'((lines[k]>>LINE_OFF_W)%SLICE_SETS)] = 1;
  end
  commit_walk_waits = 0;
  cfg_write_shadow();
  u_apb.write(REG_IRQ_STATUS, 32'h7f);

  // Three requests per SM, one per warp, each to one of the lines, with one
  // of each kind from SM 0
  for (int sm = 0; sm < NUM_SM; sm++) begin
    int kinds[3];
    int turn;
    turn = $urandom_range(2);
    foreach (kinds[j]) kinds[j] = (sm == 0) ? (turn + j) % 3 : $urandom_range(2);
    foreach (kinds[j]) begin
      sm_req_t req;
      longint  line;
      line = lines[$urandom_range(lines.size()-1)];
      case (kinds[j])
        0: begin
          logic [NUM_SECTOR-1:0] mask;
          case ($urandom_range(
              3
          ))
            0:       mask = 4'h5;
            1:       mask = 4'ha;
            2:       mask = 4'h9;
            default: mask = 4'hf;
          endcase
          req = load_req(j, line, mask, scope_e'($urandom_range(2)));
        end
        1: begin
          logic [LINE_BYTES-1:0] bytes;
          logic [    LINE_W-1:0] data;
          int                    offset;
          offset            = $urandom_range(LINE_BYTES - 1);
          bytes             = '0;
          data              = '0;
          bytes[offset]     = 1'b1;
          data[offset*8+:8] = 8'($urandom());
          req               = store_req(j, line, bytes, data, scope_e'($urandom_range(2)));
        end
        default: req = fence_req(j, SCOPE_SYS, FENCE_ACQ);
      endcase
      reqs.push_back(req);
      sms.push_back(sm);
      at.push_back($urandom_range(3));
    end
  end

  // Requests in cycles 0 to 3, COMMIT written 0 to 15 cycles after the
  // first, then STATUS polled until BUSY falls. A poll's value is that of a
  // cycle between its start and its end, so a step seen from the end of its
  // first poll to the start of its last one ran throughout.
  delay       = $urandom_range(15);
  bound       = commit_round_bound();
  start       = cycle;
  reads_start = sys_reads_once;
  foreach (seen_first[step]) begin
    seen_first[step] = NEVER;
    seen_last[step]  = -1;
  end
  status = '0;
  fork
    begin
      wait_cycles(delay);
      u_apb.write(REG_COMMIT, 32'h1);
      do begin
        int step;
        poll_start = cycle;
        u_apb.read(REG_STATUS, status);
        step = int'(status[STATUS_STEP_LSB+:STATUS_STEP_W]) % 8;
        if (status[STATUS_BUSY_BIT]) begin
          if (seen_first[step] == NEVER) seen_first[step] = cycle;
          seen_last[step] = poll_start;
        end
      end while (status[STATUS_BUSY_BIT] && cycle - start < bound && !finished);
    end
  join_none
  for (int c = 0; c < 4; c++) begin
    foreach (reqs[k]) if (at[k] == c) ids.push_back(push_req(sms[k], reqs[k]));
    wait_cycles(1);
  end

  text = "";
  foreach (reqs[k]) text = {text, $sformatf(" sm%0d@%0d %s;", sms[k], at[k], op_text(reqs[k]))};
  $display("[%0d] round %0d: %s, COMMIT after %0d cycles, %0d lines from 0x%010x:%s", cycle, round,
           what, delay, lines.size(), lines[0], text);

  // Every request answered and the commit ended within the bound
  do begin
    open = 0;
    foreach (ids[k]) open += !ops[ids[k]].done;
    if (open != 0) wait_cycles(8);
  end while (open != 0 && cycle - start < bound && !finished);
  if (open != 0) begin
    text = "";
    foreach (ids[k])
    if (!ops[ids[k]].done)
      text = {text, $sformatf(" sm%0d %s;", ops[ids[k]].sm, op_text(ops[ids[k]].req))};
    tb_error($sformatf(
             "round %0d: %0d of %0d requests unanswered %0d cycles after the first, %0d ReadOnce since:%s",
             round,
             open,
             ids.size(),
             bound,
             sys_reads_once - reads_start,
             text
             ));
    return;
  end
  wait fork;
  if (status[STATUS_BUSY_BIT]) begin
    tb_error($sformatf(
             "round %0d: commit (%s) still busy %0d cycles after the first request, STATUS %08x",
             round,
             what,
             bound,
             status
             ));
    return;
  end
  if (int'(status[STATUS_CODE_LSB+:STATUS_CODE_W]) != COMMIT_OK)
    tb_error($sformatf(
             "round %0d: commit (%s) answered code %0d",
             round,
             what,
             status[STATUS_CODE_LSB+:STATUS_CODE_W]
             ));
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE, 32'h7f);
  cfg_make_live();
  check_live_shadow($sformatf("round %0d", round));

  // A system-port event of a moving line while its step ran shows a line
  // pending in a moving way, or in a draining bucket
  waits = commit_walk_waits;
  if (move_ways) begin
    events    = events_within(moving, seen_first[2], seen_last[2]);
    step_name = "WAYS";
    commit_rounds_ways++;
    commit_rounds_ways_pending += events != 0;
    commit_rounds_ways_waited += waits != 0;
  end else begin
    events    = events_within(moving, seen_first[3], seen_last[3]);
    step_name = "DRAIN";
    commit_rounds_bucket++;
    commit_rounds_drain_pending += events != 0;
  end
  $display(
      "[%0d] round %0d done in %0d cycles (bound %0d): %0d port events of moving lines in step %s, %0d walk waits",
      cycle, round, cycle - start, bound, events, step_name, waits);
endtask

task automatic test_sys_acq_commit(int rounds);
  bit first_ways;
  if (VARIANT == 0 || NUM_SLICE < 2) begin
    tb_error("sys_acq_commit is a variant I test with two slices or more");
    return;
  end
  wait_init_done();
  cfg_reset_values();
  host_lat_min = 10;
  host_lat_max = 50;
  host_stall_pct = 0;

  // Partition 0 on eight ways, so that each way move can be to a disjoint mask
  cfg_way_mask[0] = 'h00ff;
  cfg_apply("partition 0 on ways 0 to 7");
  check_live_shadow("the first commit");

  commit_rounds_ways          = 0;
  commit_rounds_ways_pending  = 0;
  commit_rounds_ways_waited   = 0;
  commit_rounds_bucket        = 0;
  commit_rounds_drain_pending = 0;
  first_ways                  = 1'($urandom_range(1));
  for (int round = 0; round < rounds && !finished; round++)
    commit_round(round, (round % 2 == 0) ^ first_ways);
  quiesce();
  $display("%0d of %0d way rounds had a pending line in a moving way (%0d with walk waits)",
           commit_rounds_ways_pending, commit_rounds_ways, commit_rounds_ways_waited);
  $display("%0d of %0d bucket rounds had a pending line of the bucket in DRAIN",
           commit_rounds_drain_pending, commit_rounds_bucket);
  if (!finished && commit_rounds_ways_waited == 0)
    tb_error("no WAYS walk waited on a pending line of a round");
  if (!finished && commit_rounds_ways_pending == 0)
    tb_error("no round line was pending in a moving way during WAYS");
  if (!finished && commit_rounds_drain_pending == 0)
    tb_error("no round line of a moving bucket was pending during DRAIN");
  host_lat_min = 40;
  host_lat_max = 200;
endtask

// ===========================================================================
// Dispatch
// ===========================================================================
`define PBL_RESET_TEST(NAME, CALL) \
  initial begin \
    wait (dispatched); \
    if (test_family == NAME) begin \
      claimed = 1; \
      CALL; \
      $display("%s: %0d cycles simulated", test_name, cycle); \
      finish_test(); \
    end \
  end

`PBL_RESET_TEST("commit_outcome", test_commit_outcome())
`PBL_RESET_TEST("reset_commit_edge", test_reset_commit_edge())
`PBL_RESET_TEST("ready_in_reset", test_ready_in_reset())
`PBL_RESET_TEST("sys_acq_maint", test_sys_acq_maint(test_rounds == 500 ? 64 : 12))
`PBL_RESET_TEST("sys_acq_commit", test_sys_acq_commit(test_rounds == 500 ? 64 : 12))

`undef PBL_RESET_TEST
