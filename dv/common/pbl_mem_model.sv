// =============================================================================
// pbl_mem_model.sv
// HBM pseudo-channel model, AXI4 256-bit slave
// =============================================================================

// Error responses held back per port. While hold is set, a port keeps every
// R beat and B response with an error until its release cycle and then
// offers it without a stall, so that a test can hand several error reports
// to the block in one cycle.
package pbl_mem_hold_pkg;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;

  bit hold[MAX_SLICE];
  longint release_cycle[MAX_SLICE];
  bit held_r[MAX_SLICE];
  bit held_b[MAX_SLICE];
endpackage

module pbl_mem_model
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_ref_model::*;
#(
    parameter int PORT = 0,
    parameter int ID_W = MEM_ID_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Write address
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [      ID_W-1:0] i_awid,
    input  logic [      PA_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    // Write data
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    // Write response
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [      ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    // Read address
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [      ID_W-1:0] i_arid,
    input  logic [      PA_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    // Read data
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [      ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  // ---------------------------------------------------------------------------
  // Outstanding transactions
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [ID_W-1:0] id;
    longint          addr;
    int              len;
    logic [1:0]      burst;
    longint          due;
    logic [1:0]      resp;
    int              beat;
  } txn_t;

  txn_t                             aw_q              [$];
  txn_t                             b_q               [$];
  txn_t                             ar_q              [$];
  int                               w_beat;
  int                               r_index = -1;
  logic   [               ID_W-1:0] r_last_id = '0;
  int                               r_held = 0;
  bit                               flood_open = 0;
  longint                           r_due_min = NEVER;
  logic                             aw_held;
  logic                             w_held;
  logic                             ar_held;
  logic   [         ID_W+PA_W+12:0] aw_last;
  logic   [AXI_DATA_W+AXI_STRB_W:0] w_last;
  logic   [         ID_W+PA_W+12:0] ar_last;

  initial begin
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_bvalid  = 1'b0;
    o_bid     = '0;
    o_bresp   = '0;
    o_arready = 1'b0;
    o_rvalid  = 1'b0;
    o_rid     = '0;
    o_rdata   = '0;
    o_rresp   = '0;
    o_rlast   = 1'b0;
  end

  function automatic bit error_held(logic [1:0] resp);
    return pbl_mem_hold_pkg::hold[PORT] && resp != AXI_RESP_OKAY &&
        cycle < pbl_mem_hold_pkg::release_cycle[PORT];
  endfunction

  function automatic bit error_released(logic [1:0] resp);
    return pbl_mem_hold_pkg::hold[PORT] && resp != AXI_RESP_OKAY &&
        cycle >= pbl_mem_hold_pkg::release_cycle[PORT];
  endfunction

  // A released error response goes out without a stall
  function automatic bit offer_now(logic [1:0] resp);
    if (error_released(resp)) return 1'b1;
    return $urandom_range(99) >= mem_stall_pct;
  endfunction

  function automatic longint latency();
    if (mem_fixed_lat) return longint'(mem_lat);
    return longint'($urandom_range(mem_lat_max, mem_lat_min));
  endfunction

  function automatic longint beat_addr(txn_t txn, int beat);
    longint start;
    longint wrap_bytes;
    start = txn.addr & ~longint'(AXI_STRB_W - 1);
    case (txn.burst)
      AXI_BURST_FIXED: return start;
      AXI_BURST_WRAP: begin
        wrap_bytes = longint'(txn.len + 1) * AXI_STRB_W;
        return (start & ~(wrap_bytes - 1)) | ((start + beat * AXI_STRB_W) & (wrap_bytes - 1));
      end
      default: return start + beat * AXI_STRB_W;
    endcase
  endfunction

  // Bursts from the slices are INCR, whole 32 B beats and inside one line
  function automatic void check_burst(string channel, longint addr, int len, logic [2:0] size,
                                      logic [1:0] burst);
    if (size != AXI_SIZE_32B || burst != AXI_BURST_INCR || addr[4:0] != 5'd0 ||
        int'(addr[6:5]) + len > NUM_SECTOR - 1)
      tb_error($sformatf(
               "port %0d %s burst addr 0x%010x len %0d size %0d burst %0d is malformed",
               PORT,
               channel,
               addr,
               len,
               size,
               burst
               ));
  endfunction

  function automatic logic [NUM_SECTOR-1:0] burst_ends(longint addr, int len);
    logic [NUM_SECTOR-1:0] ends;
    int                    first;
    int                    last;
    first = int'(addr[6:5]);
    last = (first + len < NUM_SECTOR) ? first + len : NUM_SECTOR - 1;
    ends = '0;
    ends[first] = 1'b1;
    ends[last] = 1'b1;
    return ends;
  endfunction

  // Reads of one ID belong to one MSHR, so they name one line, no requested
  // sector is in two of them, and there are at most four. A burst spans the
  // sectors between the lowest and the highest it requests, and only those
  // two ends are known to be requested, so the check compares ends.
  function automatic void check_read_id(longint addr, int len, logic [ID_W-1:0] id);
    int                    reads;
    logic [NUM_SECTOR-1:0] ends;
    logic [NUM_SECTOR-1:0] busy;
    reads = 1;
    busy  = '0;
    ends  = burst_ends(addr, len);
    foreach (ar_q[k]) begin
      // A burst whose last beat is taken at this edge is no longer in flight
      if (ar_q[k].id != id || (k == r_index && o_rvalid && i_rready && o_rlast)) continue;
      reads++;
      if ((ar_q[k].addr >> LINE_OFF_W) != (addr >> LINE_OFF_W))
        tb_error($sformatf(
                 "port %0d AR id %0d for line 0x%010x while a read of line 0x%010x is in flight",
                 PORT,
                 id,
                 addr,
                 ar_q[k].addr
                 ));
      busy |= burst_ends(ar_q[k].addr, ar_q[k].len);
    end
    if ((ends & busy) != '0)
      tb_error($sformatf(
               "port %0d AR id %0d requests sectors %b of 0x%010x with %b requested by reads in flight",
               PORT,
               id,
               ends,
               addr,
               busy
               ));
    if (reads > NUM_SECTOR)
      tb_error($sformatf(
               "port %0d AR id %0d makes %0d reads of one ID in flight, above four", PORT, id, reads
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Outputs of the block must be idle in every reset cycle
      if (i_awvalid || i_wvalid || i_arvalid)
        tb_error($sformatf("port %0d memory request valid while in reset", PORT));
      aw_q.delete();
      b_q.delete();
      ar_q.delete();
      w_beat    = 0;
      r_index   = -1;
      r_held    = 0;
      flood_open = 0;
      r_due_min = NEVER;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rvalid  <= 1'b0;
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      ar_held   <= 1'b0;
    end else begin
      // Valid must hold with stable payload until the handshake
      if (aw_held && !(i_awvalid && {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst} == aw_last))
        tb_error($sformatf("port %0d AW changed before it was accepted", PORT));
      if (w_held && !(i_wvalid && {i_wdata, i_wstrb, i_wlast} == w_last))
        tb_error($sformatf("port %0d W changed before it was accepted", PORT));
      if (ar_held && !(i_arvalid && {i_arid, i_araddr, i_arlen, i_arsize, i_arburst} == ar_last))
        tb_error($sformatf("port %0d AR changed before it was accepted", PORT));
      aw_held <= i_awvalid && !o_awready;
      w_held  <= i_wvalid && !o_wready;
      ar_held <= i_arvalid && !o_arready;
      aw_last <= {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_last  <= {i_wdata, i_wstrb, i_wlast};
      ar_last <= {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};

      // Write address
      if (i_awvalid && o_awready) begin
        check_burst("AW", longint'(i_awaddr), int'(i_awlen), i_awsize, i_awburst);
        aw_q.push_back('{id: i_awid, addr: longint'(i_awaddr), len: int'(i_awlen),
                       burst: i_awburst, due: 0, resp: mem_resp_of(longint'(i_awaddr)), beat: 0
                       });
      end

      // Write data, applied to the image as it arrives
      if (i_wvalid && o_wready) take_write_beat();

      // Write response
      if (o_bvalid && i_bready) void'(b_q.pop_front());
      if (!(o_bvalid && !i_bready)) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle && error_held(b_q[0].resp)) begin
          pbl_mem_hold_pkg::held_b[PORT] = 1'b1;
          o_bvalid <= 1'b0;
        end else if (b_q.size() != 0 && b_q[0].due <= cycle && offer_now(b_q[0].resp)) begin
          o_bvalid <= 1'b1;
          o_bid    <= b_q[0].id;
          o_bresp  <= b_q[0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Read address
      if (i_arvalid && o_arready) begin
        check_burst("AR", longint'(i_araddr), int'(i_arlen), i_arsize, i_arburst);
        check_read_id(longint'(i_araddr), int'(i_arlen), i_arid);
        ar_q.push_back('{id: i_arid, addr: longint'(i_araddr), len: int'(i_arlen),
                       burst: i_arburst, due: cycle + latency(),
                       resp: mem_resp_of(longint'(i_araddr)), beat: 0});
        if (mem_r_mode == MEM_R_GATHER) gather(i_arid);
        if (ar_q[$].due < r_due_min) r_due_min = ar_q[$].due;
        mem_rd_bursts[PORT]++;
        mem_ar_beats[PORT] += longint'(i_arlen) + 1;
      end

      // Read data
      drive_read();

      o_awready <= $urandom_range(99) >= mem_stall_pct;
      o_wready  <= aw_q.size() != 0 && $urandom_range(99) >= mem_stall_pct;
      o_arready <= $urandom_range(99) >= mem_stall_pct;
    end
  end

  // State at the end of a failing run, for the failure report
  final begin
    if (error_count != 0 && (aw_q.size() + b_q.size() + ar_q.size() != 0 || r_index >= 0))
      $display(
          "port %0d at end: %0d AW, %0d B, %0d AR waiting, read burst %0d in progress",
          PORT,
          aw_q.size(),
          b_q.size(),
          ar_q.size(),
          r_index
      );
  end

  task automatic take_write_beat();
    longint addr;
    if (aw_q.size() == 0) begin
      tb_error($sformatf("port %0d W beat with no write address", PORT));
      return;
    end
    addr = beat_addr(aw_q[0], w_beat);
    mem_writes.push_back('{port: PORT, addr: addr, strb: i_wstrb, data: i_wdata, when: cycle});
    mem_wr_beats[PORT]++;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (!i_wstrb[i]) continue;
      if (!value_was_written(addr + i, i_wdata[i*8+:8]))
        tb_error($sformatf(
                 "port %0d wrote %02x to 0x%010x, a value no SM wrote there",
                 PORT,
                 i_wdata[i*8+:8],
                 addr + i
                 ));
      if (aw_q[0].resp == AXI_RESP_OKAY) mem_image[addr+i] = i_wdata[i*8+:8];
    end
    if ((w_beat == aw_q[0].len) != i_wlast)
      tb_error($sformatf("port %0d WLAST wrong on beat %0d of %0d", PORT, w_beat, aw_q[0].len + 1));
    if (i_wlast || w_beat == aw_q[0].len) begin
      txn_t txn;
      txn     = aw_q.pop_front();
      txn.due = cycle + latency() + mem_b_extra[PORT];
      b_q.push_back(txn);
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endtask

  // Reads of one ID not yet started all become due with the latest of them
  function automatic void gather(logic [ID_W-1:0] id);
    longint last_due;
    last_due = 0;
    foreach (ar_q[k])
    if (ar_q[k].id == id && ar_q[k].beat == 0 && ar_q[k].due > last_due) last_due = ar_q[k].due;
    foreach (ar_q[k])
    if (ar_q[k].id == id && ar_q[k].beat == 0 && k != r_index) ar_q[k].due = last_due;
  endfunction

  function automatic bit flood_ready();
    int due;
    due = 0;
    foreach (ar_q[k]) if (ar_q[k].due <= cycle) due++;
    return due >= 32 || r_due_min + 100 <= cycle;
  endfunction

  // Oldest due burst of an ID with no older burst in flight, preferring the
  // ID of the last beat (gather) or any other ID (interleave)
  function automatic int pick_read();
    logic [(1<<ID_W)-1:0] id_busy;
    int                   first;
    id_busy = '0;
    first   = -1;
    foreach (ar_q[k]) begin
      if (ar_q[k].due <= cycle && !id_busy[ar_q[k].id]) begin
        if (mem_r_mode == MEM_R_INTERLEAVE && ar_q[k].id != r_last_id) return k;
        if (mem_r_mode == MEM_R_GATHER && ar_q[k].id == r_last_id) return k;
        if (first < 0) first = k;
        if (mem_r_mode != MEM_R_INTERLEAVE && mem_r_mode != MEM_R_GATHER) return first;
      end
      id_busy[ar_q[k].id] = 1'b1;
    end
    return first;
  endfunction

  // Bursts of different IDs may pass each other; one ID stays in order
  task automatic drive_read();
    if (o_rvalid && !i_rready) return;
    if (o_rvalid && i_rready) begin
      mem_rd_beats[PORT]++;
      r_last_id = ar_q[r_index].id;
      if (ar_q[r_index].beat == ar_q[r_index].len) begin
        ar_q.delete(r_index);
        r_index   = -1;
        r_due_min = NEVER;
        foreach (ar_q[k]) if (ar_q[k].due < r_due_min) r_due_min = ar_q[k].due;
      end else begin
        ar_q[r_index].beat++;
        if (mem_r_mode == MEM_R_INTERLEAVE) r_index = -1;
      end
    end
    if (r_index < 0 && r_due_min <= cycle) begin
      if (mem_r_mode == MEM_R_FLOOD && !flood_open) flood_open = flood_ready();
      if (mem_r_mode != MEM_R_FLOOD || flood_open) begin
        r_index = pick_read();
        r_held  = 0;
        if (r_index < 0) flood_open = 0;
      end
    end else if (r_index < 0) begin
      flood_open = 0;
    end

    // A beat waits for a cycle in which R ready was low, for at most 6 cycles
    if (r_index >= 0 && mem_r_mode == MEM_R_AFTER_LOW && !o_rvalid && i_rready && r_held < 6) begin
      r_held++;
      o_rvalid <= 1'b0;
      return;
    end
    if (r_index >= 0 && error_held(ar_q[r_index].resp)) begin
      pbl_mem_hold_pkg::held_r[PORT] = 1'b1;
      o_rvalid <= 1'b0;
      return;
    end
    if (r_index >= 0 && offer_now(ar_q[r_index].resp)) begin
      longint                  addr;
      logic   [AXI_DATA_W-1:0] data;
      addr = beat_addr(ar_q[r_index], ar_q[r_index].beat);
      for (int i = 0; i < AXI_STRB_W; i++) data[i*8+:8] = mem_read_byte(addr + i);
      if (!o_rvalid && !i_rready) mem_rwait_raises[PORT]++;
      o_rvalid <= 1'b1;
      o_rid    <= ar_q[r_index].id;
      o_rdata  <= data;
      o_rresp  <= ar_q[r_index].resp;
      o_rlast  <= ar_q[r_index].beat == ar_q[r_index].len;
    end else begin
      o_rvalid <= 1'b0;
    end
  endtask

endmodule
