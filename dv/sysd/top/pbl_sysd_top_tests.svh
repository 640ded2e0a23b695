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

// =============================================================================
// Host writes checked by the memory model through SM loads
// =============================================================================
localparam longint MODEL_BASE = 64'h00_0010_0000;

longint model_line = MODEL_BASE;

function automatic longint new_line();
  longint line;
  line = model_line;
  model_line += LINE_BYTES;
  return line;
endfunction

function automatic logic [LINE_W-1:0] random_line_data();
  logic [LINE_W-1:0] data;
  for (int word = 0; word < LINE_W / 32; word++) data[word*32+:32] = $urandom;
  return data;
endfunction

function automatic logic [LINE_BYTES-1:0] random_line_mask();
  logic [LINE_BYTES-1:0] mask;
  for (int word = 0; word < LINE_BYTES / 32; word++) mask[word*32+:32] = $urandom;
  return mask;
endfunction

function automatic pbl_tb_pkg::host_txn model_txn(bit write, int id, longint addr, int len,
                                                  int size, logic [1:0] burst);
  pbl_tb_pkg::host_txn txn;
  txn        = new();
  txn.write  = write;
  txn.id     = 8'(id);
  txn.thread = id;
  txn.addr   = addr;
  txn.len    = len;
  txn.size   = 3'(size);
  txn.burst  = burst;
  return txn;
endfunction

// Strobes of one beat, sometimes on lanes outside the transfer, which the
// port must ignore
function automatic logic [AXI_STRB_W-1:0] model_strobe(logic [AXI_STRB_W-1:0] lanes);
  int pick;
  pick = $urandom % 6;
  unique case (pick)
    0:       return lanes;
    1:       return lanes & AXI_STRB_W'($urandom);
    2:       return '1;
    3:       return AXI_STRB_W'($urandom);
    4:       return '0;
    default: return lanes & (AXI_STRB_W'(1) << ($urandom % AXI_STRB_W));
  endcase
endfunction

function automatic void add_beats(pbl_tb_pkg::host_txn txn, bit all_lanes);
  for (int beat = 0; beat <= txn.len; beat++) begin
    logic [AXI_STRB_W-1:0] lanes;
    logic [AXI_DATA_W-1:0] data;
    lanes = pbl_tb_pkg::axi_beat_lanes(txn.addr, txn.len, txn.size, txn.burst, beat);
    for (int word = 0; word < AXI_DATA_W / 32; word++) data[word*32+:32] = $urandom;
    txn.data.push_back(data);
    txn.strb.push_back(all_lanes ? '1 : model_strobe(lanes));
  end
endfunction

// Any burst that stays inside one line
function automatic pbl_tb_pkg::host_txn line_write(int id, longint line);
  logic   [1:0] burst;
  int           size;
  int           len;
  longint       bytes;
  longint       addr;
  int           pick;
  pick = $urandom % 4;
  unique case (pick)
    0:       burst = AXI_BURST_WRAP;
    1:       burst = AXI_BURST_FIXED;
    default: burst = AXI_BURST_INCR;
  endcase
  size = $urandom % 6;
  unique case (burst)
    AXI_BURST_WRAP:  len = (2 << ($urandom % 4)) - 1;
    AXI_BURST_FIXED: len = $urandom % 4;
    default:         len = $urandom % 16;
  endcase

  // Shrink to the line
  forever begin
    bytes = (burst == AXI_BURST_FIXED) ? longint'(1) << size : longint'(len + 1) << size;
    if (bytes <= LINE_BYTES) break;
    if (burst == AXI_BURST_WRAP && len > 1) len = (len + 1) / 2 - 1;
    else if (burst == AXI_BURST_INCR && len > 0) len = len / 2;
    else size--;
  end

  // WRAP starts aligned, INCR and FIXED anywhere in their first beat
  addr = line + longint'($urandom % (LINE_BYTES - bytes + 1));
  if (burst == AXI_BURST_WRAP || ($urandom % 2) == 0) addr &= ~((longint'(1) << size) - 1);
  line_write = model_txn(1, id, addr, len, size, burst);
  add_beats(line_write, 1'b0);
endfunction

task automatic model_host_run(pbl_tb_pkg::host_txn txn);
  u_model_host.wait_txn(u_model_host.issue(txn));
endtask

task automatic model_host_idle();
  while (u_model_host.outstanding_txns() != 0) @(posedge clk);
endtask

task automatic sm_op(sm_req_t req);
  int id;
  id = pbl_tb_pkg::push_req(0, req);
  while (id >= 0 && !pbl_tb_pkg::ops[id].done) @(posedge clk);
endtask

function automatic sm_req_t sm_store_req(int warp, longint line, logic [LINE_BYTES-1:0] bytes,
                                         logic [LINE_W-1:0] data);
  sm_req_t req;
  req           = '0;
  req.op        = SM_STORE;
  req.warp      = WARP_W'(warp);
  req.scope     = SCOPE_GPU;
  req.addr      = PA_W'(line);
  req.byte_mask = bytes;
  req.data      = data;
  return req;
endfunction

function automatic sm_req_t sm_load_req(int warp, longint line);
  sm_req_t req;
  req             = '0;
  req.op          = SM_LOAD;
  req.warp        = WARP_W'(warp);
  req.scope       = SCOPE_GPU;
  req.addr        = PA_W'(line);
  req.sector_mask = '1;
  return req;
endfunction

// An integer atomic on an aligned word of the line
function automatic sm_req_t sm_atomic_req(int warp, longint line);
  sm_req_t req;
  int      pick;
  req             = '0;
  req.op          = SM_ATOMIC;
  req.warp        = WARP_W'(warp);
  req.scope       = SCOPE_GPU;
  req.amo_64      = ($urandom % 2) == 1;
  req.addr        = PA_W'(line + (req.amo_64 ? 8 * ($urandom % 16) : 4 * ($urandom % 32)));
  req.amo_operand = {$urandom, $urandom};
  pick            = $urandom % 3;
  req.amo_op      = (pick == 0) ? AMO_ADD : (pick == 1) ? AMO_XOR : AMO_EXCH;
  return req;
endfunction

// The whole line read back by the host
task automatic model_host_read_line(int id, longint line);
  model_host_run(model_txn(0, id, line, 3, 5, AXI_BURST_INCR));
endtask

function automatic void model_summary();
  $display("memory model: %0d SM loads, %0d bytes checked, %0d host bytes written",
           pbl_ref_model::loads_checked, pbl_ref_model::bytes_checked,
           u_model_host.host_bytes_written);
  if (pbl_ref_model::loads_checked == 0) tb_error("no SM load was checked");
endfunction

// -----------------------------------------------------------------------------
// Unaligned and narrow writes over partial dirty bytes, all strobes set
// -----------------------------------------------------------------------------
// Every strobe is high, so a lane below an unaligned start address would be
// written if the port did not drop it.
typedef struct {
  int         offset;
  int         len;
  int         size;
  logic [1:0] burst;
} shape_t;

task automatic test_unaligned();
  shape_t shapes[$];
  shapes = '{
      '{offset: 'h05, len: 2, size: 3, burst: AXI_BURST_INCR},
      '{offset: 'h13, len: 1, size: 4, burst: AXI_BURST_FIXED},
      '{offset: 'h29, len: 1, size: 5, burst: AXI_BURST_INCR},
      '{offset: 'h3e, len: 3, size: 2, burst: AXI_BURST_INCR},
      '{offset: 'h41, len: 3, size: 0, burst: AXI_BURST_INCR},
      '{offset: 'h68, len: 3, size: 2, burst: AXI_BURST_WRAP},
      '{offset: 'h07, len: 0, size: 5, burst: AXI_BURST_FIXED}
  };
  model_host = 1'b1;
  foreach (shapes[k]) begin
    longint              line;
    pbl_tb_pkg::host_txn txn;
    line = new_line();
    sm_op(sm_store_req(0, line, random_line_mask(), random_line_data()));
    txn = model_txn(1, k % 4, line + shapes[k].offset, shapes[k].len, shapes[k].size,
                    shapes[k].burst);
    add_beats(txn, 1'b1);
    model_host_run(txn);
    sm_op(sm_load_req(1, line));
    model_host_read_line(4 + k % 4, line);
  end
  model_summary();
endtask

// -----------------------------------------------------------------------------
// Random host writes over partial dirty bytes, then SM and host reads
// -----------------------------------------------------------------------------
task automatic test_partial();
  model_host = 1'b1;
  for (int round = 0; round < 64; round++) begin
    longint line;
    int     handle;
    line = new_line();
    sm_op(sm_store_req(0, line, random_line_mask(), random_line_data()));

    // One or two host writes, B awaited or not, an SM store racing some
    handle = u_model_host.issue(line_write(round % 8, line));
    if (round % 3 == 1) void'(u_model_host.issue(line_write((round + 3) % 8, line)));
    if (round % 2 == 0) u_model_host.wait_txn(handle);
    if (round % 4 == 2) sm_op(sm_store_req(2, line, random_line_mask(), random_line_data()));
    model_host_idle();

    sm_op(sm_load_req(1, line));
    model_host_read_line(9, line);
  end
  model_summary();
endtask

// -----------------------------------------------------------------------------
// SM and host traffic at once on a few shared lines
// -----------------------------------------------------------------------------
// The SM sends loads, stores and integer atomics, the host full-line reads and
// writes of any burst inside one line.
function automatic scope_e any_scope();
  int pick;
  pick = $urandom % 3;
  return (pick == 0) ? SCOPE_CTA : (pick == 1) ? SCOPE_GPU : SCOPE_SYS;
endfunction

task automatic mixed_traffic(longint lines[8], int sm_count, int host_count);
  fork
    // SM worker
    for (int n = 0; n < sm_count; n++) begin
      sm_req_t req;
      longint  line;
      int      pick;
      line = lines[$urandom%8];
      pick = $urandom % 8;
      if (pick < 3) begin
        req       = sm_store_req($urandom % 4, line, random_line_mask(), random_line_data());
        req.scope = any_scope();
      end else if (pick < 7) begin
        req             = sm_load_req($urandom % 4, line);
        req.sector_mask = NUM_SECTOR'($urandom % 15 + 1);
        req.scope       = any_scope();
      end else begin
        req = sm_atomic_req($urandom % 4, line);
      end
      while (pbl_tb_pkg::outstanding(0) >= 8) @(posedge clk);
      void'(pbl_tb_pkg::push_req(0, req));
      if (($urandom % 4) == 0) @(posedge clk);
    end
    // Host worker
    for (int n = 0; n < host_count; n++) begin
      longint line;
      line = lines[$urandom%8];
      while (u_model_host.outstanding_txns() >= 8) @(posedge clk);
      if (($urandom % 2) == 0) void'(u_model_host.issue(line_write($urandom % 8, line)));
      else void'(u_model_host.issue(model_txn(0, $urandom % 8, line, 3, 5, AXI_BURST_INCR)));
      if (($urandom % 4) == 0) @(posedge clk);
    end
  join
  while (pbl_tb_pkg::outstanding(0) != 0) @(posedge clk);
  model_host_idle();
endtask

// Every line read back by both sides
task automatic read_lines_back(longint lines[8]);
  foreach (lines[k]) begin
    sm_op(sm_load_req(1, lines[k]));
    model_host_read_line(9, lines[k]);
  end
endtask

task automatic test_mixed();
  longint lines[8];
  model_host = 1'b1;
  foreach (lines[k]) lines[k] = new_line();
  mixed_traffic(lines, 600, 300);
  read_lines_back(lines);
  model_summary();
endtask

// -----------------------------------------------------------------------------
// Reset in the middle of SM and host traffic
// -----------------------------------------------------------------------------
// The old lines lose their dirty bytes with the reset, so the traffic after
// it uses fresh lines. An SM load and a host read wait at the ports from the
// first cycle after the reset.
task automatic test_reset();
  longint lines      [8];
  int     sm_first;
  int     host_first;
  longint reset_end;
  model_host = 1'b1;
  foreach (lines[k]) lines[k] = new_line();
  fork
    mixed_traffic(lines, 100000, 100000);
  join_none
  repeat (600 + $urandom % 400) @(posedge clk);
  rst_n <= 1'b0;
  repeat (2) @(posedge clk);
  disable fork;
  repeat (8) @(posedge clk);
  pbl_tb_pkg::drop_all(0);
  u_model_host.drop_all_txns();

  foreach (lines[k]) lines[k] = new_line();
  sm_first   = pbl_tb_pkg::push_req(0, sm_load_req(1, lines[0]));
  host_first = u_model_host.issue(model_txn(0, 3, lines[1], 3, 5, AXI_BURST_INCR));
  @(negedge clk) rst_n = 1'b1;
  reset_end = pbl_tb_pkg::cycle;
  while (!pbl_tb_pkg::ops[sm_first].done) @(posedge clk);
  u_model_host.wait_txn(host_first);
  $display("after reset: SM load accepted %0d cycles, host read %0d cycles after release",
           pbl_tb_pkg::ops[sm_first].t_accept - reset_end,
           u_model_host.txns[host_first].t_accept - reset_end);
  if (u_model_host.txns[host_first].t_accept != last_open)
    tb_error($sformatf(
             "host read waiting at reopening accepted at %0d, port open at %0d",
             u_model_host.txns[host_first].t_accept,
             last_open
             ));

  mixed_traffic(lines, 300, 150);
  read_lines_back(lines);
  model_summary();
endtask

task automatic run_test(string name);
  case (name)
    "smoke":     test_smoke();
    "rand":      test_rand();
    "unaligned": test_unaligned();
    "partial":   test_partial();
    "mixed":     test_mixed();
    "reset":     test_reset();
    default:     tb_error($sformatf("unknown test %s", name));
  endcase
endtask
