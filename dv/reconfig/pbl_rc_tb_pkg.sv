// =============================================================================
// pbl_rc_tb_pkg.sv
// Sequencer testbench settings, expected sets and event log
// =============================================================================

package pbl_rc_tb_pkg;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Traffic and model timing
  // ---------------------------------------------------------------------------
  int traffic_pct = 0;
  bit host_traffic = 1'b0;
  int store_pct = 50;
  int line_pool = 512;
  int route_stall_pct = 10;
  int xbar_lat_min = 2;
  int xbar_lat_max = 6;
  int hit_lat_max = 4;
  int miss_lat_min = 10;
  int miss_lat_max = 80;
  int walk_min = 20;
  int walk_max = 200;
  int b_lat_min = 5;
  int b_lat_max = 60;
  int drain_sent_delay_max = 6;
  int sm_outstanding_max = 8;
  int host_idle_delay_max = 4;
  longint hang_limit = 20000;

  // ---------------------------------------------------------------------------
  // What the running commit is expected to move
  // ---------------------------------------------------------------------------
  bit commit_open;
  cfg_t exp_cfg;
  logic [L2_WAYS-1:0] exp_move_ways;
  logic [NUM_BUCKET-1:0] exp_move_buckets;
  logic [MAX_SLICE-1:0] exp_old_slices;
  logic [MAX_SM-1:0] exp_sm_move;
  logic [MAX_SM-1:0] exp_sm_change;
  bit exp_quota_change;
  bit exp_host_move;

  // ---------------------------------------------------------------------------
  // Event log of one commit, in the order the steps must run
  // ---------------------------------------------------------------------------
  typedef enum int {
    EV_NONE       = 0,
    EV_QUIESCE    = 1,
    EV_HOST_HOLD  = 2,
    EV_HOST_PART  = 3,
    EV_FREEZE     = 4,
    EV_WAYS_MAINT = 5,
    EV_INSTALL    = 6,
    EV_HOLD       = 7,
    EV_DRAIN      = 8,
    EV_BKT_MAINT  = 9,
    EV_FLIP       = 10,
    EV_SM_APPLY   = 11,
    EV_UNQUIESCE  = 12,
    EV_DONE       = 13
  } event_e;

  localparam int NUM_EVENT = 14;

  event_e last_event = EV_NONE;
  bit seen_event[NUM_EVENT];
  longint event_cycle[NUM_EVENT];

  // Completions of untouched work while a commit ran
  longint flow_done_during_commit;
  longint flow_done_during_ways;
  longint commits_done;
  longint maint_cmds_done;


  // ---------------------------------------------------------------------------
  // Build, set by the testbench top at time zero
  // ---------------------------------------------------------------------------
  int num_sm;
  int num_slice;
  bit host_port;

  // ---------------------------------------------------------------------------
  // Register map, from the interface specification
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_HOST_PART = 12'h020;
  localparam logic [11:0] REG_SM_PART0 = 12'h028;
  localparam logic [11:0] REG_CARVEOUT0 = 12'h030;
  localparam logic [11:0] REG_WAY_MASK = 12'h040;
  localparam logic [11:0] REG_QUOTA = 12'h060;
  localparam logic [11:0] REG_BUCKET = 12'h080;
  localparam logic [11:0] REG_MAINT_LO_LO = 12'h0C0;
  localparam logic [11:0] REG_MAINT_LO_HI = 12'h0C4;
  localparam logic [11:0] REG_MAINT_HI_LO = 12'h0C8;
  localparam logic [11:0] REG_MAINT_HI_HI = 12'h0CC;
  localparam logic [11:0] REG_MAINT_CMD = 12'h0D0;
  localparam logic [11:0] REG_ECC_COUNT = 12'h100;
  localparam logic [11:0] REG_MEM_INFO = 12'h118;
  localparam logic [11:0] REG_HIT_COUNT = 12'h200;
  localparam logic [11:0] LIVE = 12'h400;

  localparam logic [31:0] STATUS_INIT_DONE = 32'h001;
  localparam logic [31:0] STATUS_BUSY = 32'h002;
  // A legal commit reads STEP 1 (QUIESCE) from its first busy cycle
  localparam logic [31:0] STATUS_FIRST_STEP = 32'h010;

  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_MAINT_DONE = 5;
  localparam int IRQ_REJECT = 6;

  localparam int E_OK = 0;
  localparam int E_COMMIT_BUSY = 1;
  localparam int E_WAY_OVERLAP = 2;
  localparam int E_EMPTY_MASK = 3;
  localparam int E_QUOTA_RANGE = 4;
  localparam int E_QUOTA_ZERO = 5;
  localparam int E_BUCKET_SLICE = 6;
  localparam int E_CARVEOUT_CODE = 7;
  localparam int E_MAINT_BUSY = 8;
  localparam int E_MAINT_SEL = 9;
  localparam int E_HOST_EMPTY = 10;

  // ===========================================================================
  // APB driver; outputs sampled at the falling edge of the access cycle
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // APB requests, performed one at a time by the testbench top
  // ---------------------------------------------------------------------------
  // A chained request starts its setup phase in the cycle after the access
  // phase of the one before it, with no idle cycle between them
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          chain;
  } apb_req_t;

  apb_req_t apb_q[$];
  int apb_issued = 0;
  int apb_done = 0;
  logic [31:0] apb_rdata;
  bit apb_err;

  // ---------------------------------------------------------------------------
  // Reference configuration
  // ---------------------------------------------------------------------------
  // Packed, so copies into the many inlined calls stay small
  typedef struct packed {
    logic [3:0]                 host_part;
    logic [MAX_SM-1:0][3:0]     sm_part;
    logic [MAX_SM-1:0][3:0]     carve;
    logic [NUM_PART-1:0][15:0]  way_mask;
    logic [NUM_PART-1:0][6:0]   quota;
    logic [NUM_BUCKET-1:0][3:0] slice_of;
  } conf_t;

  conf_t ref_live;
  conf_t ref_shadow;
  logic [11:0] cfg_addrs[$];
  logic [MAX_SLICE-1:0] drains_seen;
  maint_cmd_t exp_maint;
  bit maint_open;
  int maint_starts;

  // Class methods are not inlined at each call, which keeps the testbench
  // build small
  class rc;
    static function void init_addrs();
      cfg_addrs.delete();
      cfg_addrs.push_back(REG_HOST_PART);
      cfg_addrs.push_back(REG_SM_PART0);
      cfg_addrs.push_back(REG_SM_PART0 + 4);
      cfg_addrs.push_back(REG_CARVEOUT0);
      cfg_addrs.push_back(REG_CARVEOUT0 + 4);
      for (int k = 0; k < 8; k++) cfg_addrs.push_back(REG_WAY_MASK + 12'(4 * k));
      for (int k = 0; k < 8; k++) cfg_addrs.push_back(REG_QUOTA + 12'(4 * k));
      for (int k = 0; k < 8; k++) cfg_addrs.push_back(REG_BUCKET + 12'(4 * k));
    endfunction

    static task apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                    input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      apb_req_t req;
      int       ticket;
      req.write = write;
      req.addr  = addr;
      req.wdata = wdata;
      req.strb  = strb;
      req.chain = 0;
      apb_q.push_back(req);
      apb_issued++;
      ticket = apb_issued;
      wait (apb_done == ticket);
      rdata = apb_rdata;
      err   = apb_err;
    endtask

    // A write, then a read whose setup phase is in the cycle after the
    // access phase of the write
    static task wr_rd(input logic [11:0] waddr, input logic [31:0] wdata, input logic [11:0] raddr,
                      output logic [31:0] rdata);
      apb_req_t req;
      int       ticket;
      req.write = 1;
      req.addr  = waddr;
      req.wdata = wdata;
      req.strb  = 4'hF;
      req.chain = 0;
      apb_q.push_back(req);
      req.write = 0;
      req.addr  = raddr;
      req.wdata = '0;
      req.strb  = '0;
      req.chain = 1;
      apb_q.push_back(req);
      apb_issued += 2;
      ticket = apb_issued;
      wait (apb_done == ticket - 1);
      if (apb_err) tb_error($sformatf("write 0x%03x: PSLVERR 1, expected 0", waddr));
      wait (apb_done == ticket);
      rdata = apb_rdata;
      if (apb_err) tb_error($sformatf("read 0x%03x: PSLVERR 1, expected 0", raddr));
    endtask

    static task wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0,
                   input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      bit          err;
      apb(1, addr, data, strb, unused, err);
      if (err != expect_err)
        tb_error($sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
    endtask

    static task rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
      bit err;
      apb(0, addr, '0, '0, data, err);
      if (err != expect_err)
        tb_error($sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
    endtask

    static task expect_rd(input logic [11:0] addr, input logic [31:0] value,
                          input logic [31:0] mask = '1);
      logic [31:0] data;
      rd(addr, data);
      if ((data & mask) != (value & mask))
        tb_error($sformatf("0x%03x reads %08x, expected %08x", addr, data & mask, value & mask));
    endtask

    static task wait_cycles(int count);
      longint stop_at;
      stop_at = cycle + longint'(count);
      wait (cycle >= stop_at);
    endtask

    // ---------------------------------------------------------------------------
    // Reference configuration and the rules of a commit
    // ---------------------------------------------------------------------------


    static function conf_t conf_default();
      conf_t conf;
      conf.host_part = 0;
      for (int sm = 0; sm < MAX_SM; sm++) begin
        conf.sm_part[sm] = 0;
        conf.carve[sm]   = 0;
      end
      for (int part = 0; part < NUM_PART; part++) begin
        conf.way_mask[part] = (part == 0) ? 'hFFFF : 0;
        conf.quota[part]    = (part == 0) ? 96 : 0;
      end
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++)
      conf.slice_of[bucket] = bucket % num_slice;
      return conf;
    endfunction

    // The rule a shadow set breaks first, by the order of the code table
    static function int ref_code(conf_t conf);
      bit owns[NUM_PART];
      for (int part = 0; part < NUM_PART; part++) owns[part] = 0;
      for (int sm = 0; sm < num_sm; sm++) owns[conf.sm_part[sm]] = 1;
      for (int a = 0; a < NUM_PART; a++)
      for (int b = a + 1; b < NUM_PART; b++)
      if ((conf.way_mask[a] & conf.way_mask[b]) != 0) return E_WAY_OVERLAP;
      for (int part = 0; part < NUM_PART; part++)
      if (owns[part] && conf.way_mask[part] == 0) return E_EMPTY_MASK;
      for (int part = 0; part < NUM_PART; part++) if (conf.quota[part] > 96) return E_QUOTA_RANGE;
      for (int part = 0; part < NUM_PART; part++)
      if (owns[part] && conf.quota[part] == 0) return E_QUOTA_ZERO;
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++)
      if (conf.slice_of[bucket] >= num_slice) return E_BUCKET_SLICE;
      for (int sm = 0; sm < num_sm; sm++) if (conf.carve[sm] > 3) return E_CARVEOUT_CODE;
      if (host_port && (conf.way_mask[conf.host_part] == 0 || conf.quota[conf.host_part] == 0))
        return E_HOST_EMPTY;
      return E_OK;
    endfunction

    // Register words of a configuration, by shadow offset
    static function logic [31:0] conf_word(conf_t conf, logic [11:0] addr);
      logic [31:0] word;
      word = '0;
      if (addr == REG_HOST_PART) word = 32'(conf.host_part);
      else if (addr == REG_SM_PART0 || addr == REG_SM_PART0 + 4) begin
        for (int k = 0; k < 8; k++) begin
          int sm = k + ((addr == REG_SM_PART0) ? 0 : 8);
          if (sm < num_sm) word[4*k+:4] = 4'(conf.sm_part[sm]);
        end
      end else if (addr == REG_CARVEOUT0 || addr == REG_CARVEOUT0 + 4) begin
        for (int k = 0; k < 8; k++) begin
          int sm = k + ((addr == REG_CARVEOUT0) ? 0 : 8);
          if (sm < num_sm) word[4*k+:4] = 4'(conf.carve[sm]);
        end
      end else if (addr >= REG_WAY_MASK && addr < REG_WAY_MASK + 32) begin
        word = 32'(conf.way_mask[(addr-REG_WAY_MASK)/4]);
      end else if (addr >= REG_QUOTA && addr < REG_QUOTA + 32) begin
        word = 32'(conf.quota[(addr-REG_QUOTA)/4]);
      end else if (addr >= REG_BUCKET && addr < REG_BUCKET + 32) begin
        for (int k = 0; k < 8; k++) word[4*k+:4] = 4'(conf.slice_of[8*((addr-REG_BUCKET)/4)+k]);
      end
      return word;
    endfunction


    static task write_shadow(conf_t conf, bit expect_err = 0);
      foreach (cfg_addrs[k]) wr(cfg_addrs[k], conf_word(conf, cfg_addrs[k]), expect_err);
      if (!expect_err) ref_shadow = conf;
    endtask

    static task check_regs(conf_t conf, logic [11:0] offset);
      foreach (cfg_addrs[k]) expect_rd(cfg_addrs[k] + offset, conf_word(conf, cfg_addrs[k]));
    endtask

    // The live configuration as the sequencer drives it
    static function cfg_t cfg_of(conf_t conf);
      cfg_t value;
      value = '0;
      value.host_part = PART_W'(conf.host_part);
      for (int sm = 0; sm < num_sm; sm++) begin
        value.sm_part[sm]  = PART_W'(conf.sm_part[sm]);
        value.carveout[sm] = CARVE_W'(conf.carve[sm]);
      end
      for (int part = 0; part < NUM_PART; part++) begin
        value.way_mask[part] = L2_WAYS'(conf.way_mask[part]);
        value.quota[part]    = QUOTA_W'(conf.quota[part]);
      end
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++)
      value.bucket_slice[bucket] = SLICE_W'(conf.slice_of[bucket]);
      return value;
    endfunction

    // ---------------------------------------------------------------------------
    // Commit and maintenance
    // ---------------------------------------------------------------------------
    static function void expect_moves(conf_t from, conf_t to);
      exp_cfg          = cfg_of(to);
      exp_move_ways    = '0;
      exp_move_buckets = '0;
      exp_old_slices   = '0;
      exp_sm_move      = '0;
      exp_sm_change    = '0;
      exp_quota_change = 0;
      exp_host_move    = host_port && (from.host_part != to.host_part);
      for (int part = 0; part < NUM_PART; part++) begin
        exp_move_ways |= L2_WAYS'(from.way_mask[part] ^ to.way_mask[part]);
        if (from.quota[part] != to.quota[part]) exp_quota_change = 1;
      end
      for (int bucket = 0; bucket < NUM_BUCKET; bucket++) begin
        if (from.slice_of[bucket] != to.slice_of[bucket]) begin
          exp_move_buckets[bucket] = 1'b1;
          exp_old_slices[from.slice_of[bucket]] = 1'b1;
        end
      end
      for (int sm = 0; sm < num_sm; sm++) begin
        exp_sm_move[sm]   = (from.sm_part[sm] != to.sm_part[sm]);
        exp_sm_change[sm] = exp_sm_move[sm] || (from.carve[sm] != to.carve[sm]);
      end
      for (int ev = 0; ev < NUM_EVENT; ev++) begin
        seen_event[ev]  = 0;
        event_cycle[ev] = -1;
      end
      last_event = EV_NONE;
      drains_seen = '0;
      flow_done_during_commit = 0;
      flow_done_during_ways = 0;
    endfunction


    static task read_status(output int busy, output int step, output int err);
      logic [31:0] data;
      rd(REG_STATUS, data);
      busy = int'(data[1]);
      step = int'(data[7:4]);
      err  = int'(data[11:8]);
    endtask

    static task clear_irq();
      wr(REG_IRQ_STATUS, 32'h7F);
    endtask

    // Write the shadow set, commit, check the outcome and wait for the end
    static task commit(conf_t conf, input longint limit = 200000, input bit poll_steps = 0);
      int            code;
      int            busy;
      int            step;
      int            err;
      int            last_step;
      logic   [31:0] data;
      longint        start;
      write_shadow(conf);
      code = ref_code(conf);
      clear_irq();
      if (code == E_OK) begin
        expect_moves(ref_live, conf);
        commit_open = 1;
      end
      // The first read after the write shows the outcome
      wr_rd(REG_COMMIT, 32'h1, REG_STATUS, data);
      start = cycle;
      busy  = int'(data[1]);
      step  = int'(data[7:4]);
      err   = int'(data[11:8]);
      if (code != E_OK) begin
        if (data != (32'(code) << 8 | STATUS_INIT_DONE))
          tb_error($sformatf(
                   "illegal set: first STATUS %08x, expected %08x",
                   data,
                   32'(code) << 8 | STATUS_INIT_DONE
                   ));
        expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_REJECT), 32'h70);
        check_regs(ref_live, LIVE);
        return;
      end
      if (data != (STATUS_FIRST_STEP | STATUS_BUSY | STATUS_INIT_DONE))
        tb_error($sformatf(
                 "legal set: first STATUS %08x, expected %08x",
                 data,
                 STATUS_FIRST_STEP | STATUS_BUSY | STATUS_INIT_DONE
                 ));
      last_step = 0;
      while (busy != 0 && cycle - start < limit) begin
        if (poll_steps) begin
          if (step < last_step)
            tb_error($sformatf("STATUS.STEP went back from %0d to %0d", last_step, step));
          if (step == 0 || step == 7) tb_error($sformatf("STATUS.STEP %0d during a commit", step));
          last_step = step;
        end else begin
          wait_cycles(20);
        end
        read_status(busy, step, err);
      end
      if (busy != 0) tb_error("commit did not end");
      if (step != 0) tb_error("STATUS.STEP not zero after the commit");
      expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT_DONE), 32'h70);
      if (commit_open) tb_error("commit ended without its done event");
      ref_live = conf;
      check_regs(ref_live, LIVE);
      check_regs(ref_live, 0);
      commits_done++;
    endtask

    // Start a legal commit and return once it is running
    static task commit_start(conf_t conf);
      write_shadow(conf);
      if (ref_code(conf) != E_OK) tb_error("commit_start given an illegal set");
      clear_irq();
      expect_moves(ref_live, conf);
      commit_open = 1;
      wr(REG_COMMIT, 32'h1);
    endtask

    static task commit_finish(conf_t conf);
      int busy;
      int step;
      int err;
      longint start;
      start = cycle;
      read_status(busy, step, err);
      while (busy != 0 && cycle - start < 200000) begin
        wait_cycles(10);
        read_status(busy, step, err);
      end
      if (busy != 0) tb_error("commit did not end");
      ref_live = conf;
      check_regs(ref_live, LIVE);
    endtask

    static task maint(int sel, int act, int part, longint lo, longint hi, int expect_code = 0);
      int busy;
      int step;
      int err;
      logic [31:0] data;
      longint start;
      wr(REG_MAINT_LO_LO, 32'(lo << 7));
      wr(REG_MAINT_LO_HI, 32'(lo >> 25));
      wr(REG_MAINT_HI_LO, 32'(hi << 7));
      wr(REG_MAINT_HI_HI, 32'(hi >> 25));
      clear_irq();
      exp_maint         = '0;
      exp_maint.sel     = maint_sel_e'(sel);
      exp_maint.act     = maint_act_e'(act);
      exp_maint.part    = PART_W'(part);
      exp_maint.line_lo = LINE_ADDR_W'(lo);
      exp_maint.line_hi = LINE_ADDR_W'(hi);
      maint_open        = (expect_code == E_OK);
      maint_starts      = 0;
      wr_rd(REG_MAINT_CMD, 32'(sel) | 32'(act << 4) | 32'(part << 8), REG_STATUS, data);
      start = cycle;
      busy  = int'(data[1]);
      step  = int'(data[7:4]);
      err   = int'(data[11:8]);
      if (err != expect_code)
        tb_error($sformatf("MAINT_CMD error %0d, expected %0d", err, expect_code));
      if (expect_code == E_OK && (!busy || step != 7))
        tb_error($sformatf("first STATUS %08x after MAINT_CMD, expected BUSY and STEP 7", data));
      if (expect_code != E_OK) begin
        if (busy != 0) tb_error("refused maintenance command shows busy");
        expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_REJECT), 32'h70);
        return;
      end
      while (busy != 0 && cycle - start < 100000) begin
        if (step != 7) tb_error($sformatf("STATUS.STEP %0d during a maintenance command", step));
        wait_cycles(5);
        read_status(busy, step, err);
      end
      if (busy != 0) tb_error("maintenance command did not end");
      expect_rd(REG_IRQ_STATUS, 32'(1 << IRQ_MAINT_DONE), 32'h70);
      if (maint_starts != 1)
        tb_error($sformatf("%0d maintenance starts, expected 1", maint_starts));
      maint_open = 0;
      maint_cmds_done++;
    endtask

  endclass

endpackage
