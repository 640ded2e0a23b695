// =============================================================================
// pbl_host_axi_bfm.sv
// Host AXI4 256-bit master for the variant D system port
// =============================================================================

// Host agent of variant I, with direct accesses to host memory. The
// simulator inlines a module task at every call, so these are class methods.
package pbl_host_agent_pkg;
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_ref_model::*;

  class pbl_host_agent;
    static task write(int thread, longint addr, logic [LINE_BYTES-1:0] mask,
                      logic [LINE_W-1:0] data);
      int     widx;
      longint base;
      base = line_base(PA_W'(addr));
      widx = host_write(thread, cycle, base, mask, data);
      host_write_done(widx, cycle);
      for (int i = 0; i < LINE_BYTES; i++) if (mask[i]) host_image[base+i] = data[i*8+:8];
    endtask

    static task write_byte(int thread, longint addr, byte unsigned value);
      logic [LINE_BYTES-1:0] mask;
      logic [    LINE_W-1:0] data;
      mask = '0;
      data = '0;
      mask[addr%LINE_BYTES] = 1'b1;
      data[(addr%LINE_BYTES)*8+:8] = value;
      write(thread, addr, mask, data);
    endtask

    static task read_byte(int thread, longint addr, output byte unsigned value);
      floor_t floor;
      floor = host_floor(thread, addr);
      value = host_read_byte(addr);
      void'(host_check(thread, addr, value, floor, cycle, "agent read"));
    endtask

    // Read-modify-write of one word of host memory in one step, as the host's
    // own atomics are; returns the old value
    static task rmw(int thread, longint addr, int bytes, bit fp, logic [63:0] operand,
                    output logic [63:0] old_value);
      logic [          63:0] result;
      logic [LINE_BYTES-1:0] mask;
      logic [    LINE_W-1:0] data;
      old_value = '0;
      for (int i = 0; i < bytes; i++) begin
        byte unsigned value;
        read_byte(thread, addr + i, value);
        old_value[i*8+:8] = value;
      end
      result = fp ? {32'd0, f32_add(old_value[31:0], operand[31:0])} : old_value + operand;
      mask   = '0;
      data   = '0;
      for (int i = 0; i < bytes; i++) begin
        mask[(addr+i)%LINE_BYTES] = 1'b1;
        data[((addr+i)%LINE_BYTES)*8+:8] = result[i*8+:8];
      end
      write(thread, addr, mask, data);
    endtask
  endclass

endpackage

module pbl_host_axi_bfm
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_ref_model::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_enable,
    // Write address
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [ HOST_ID_W-1:0] o_awid,
    output logic [      PA_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    // Write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    // Write response
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [ HOST_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    // Read address
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [ HOST_ID_W-1:0] o_arid,
    output logic [      PA_W-1:0] o_araddr,
    output logic [           7:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    // Read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [ HOST_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast
);

  // ---------------------------------------------------------------------------
  // Transaction queues
  // ---------------------------------------------------------------------------
  host_txn txns               [int];
  bit      open_txns          [int];
  int      next_handle;
  int      aw_queue           [$];
  int      w_queue            [$];
  int      ar_queue           [$];
  int      b_wait             [int] [$];
  int      r_wait             [int] [$];
  int      w_beat;
  int      r_beat             [int];
  int      aw_current = -1;
  int      ar_current = -1;
  int      w_current = -1;
  floor_t  read_floor         [int] [int][AXI_STRB_W];
  longint  host_bytes_read;
  longint  host_bytes_written;
  longint  host_txn_count;

  initial begin
    o_awvalid = 1'b0;
    o_awid    = '0;
    o_awaddr  = '0;
    o_awlen   = '0;
    o_awsize  = '0;
    o_awburst = '0;
    o_awlock  = 1'b0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_wlast   = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_arid    = '0;
    o_araddr  = '0;
    o_arlen   = '0;
    o_arsize  = '0;
    o_arburst = '0;
    o_arlock  = 1'b0;
    o_rready  = 1'b0;
  end

  function automatic int issue(host_txn txn);
    int handle;
    handle            = next_handle++;
    txn.t_push        = cycle;
    txn.t_accept      = NEVER;
    txn.t_first       = NEVER;
    txn.t_wdone       = NEVER;
    txn.t_done        = NEVER;
    txns[handle]      = txn;
    open_txns[handle] = 1;
    if (txn.write) begin
      aw_queue.push_back(handle);
      w_queue.push_back(handle);
    end else begin
      ar_queue.push_back(handle);
    end
    return handle;
  endfunction

  task automatic wait_txn(int handle);
    while (!txns[handle].done) @(posedge i_clk);
  endtask

  function automatic int outstanding_txns();
    return open_txns.num();
  endfunction

  // A reset abandons every transaction, answered or not
  function automatic void drop_all_txns();
    foreach (open_txns[h]) begin
      txns[h].dropped = 1;
      txns[h].done    = 1;
    end
    open_txns.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_wait.delete();
    r_wait.delete();
    r_beat.delete();
    aw_current = -1;
    ar_current = -1;
    w_current  = -1;
    w_beat     = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model hooks
  // ---------------------------------------------------------------------------
  function automatic void note_write(int handle);
    host_txn txn;
    txn = txns[handle];
    for (int beat = 0; beat <= txn.len; beat++) begin
      longint                  addr;
      logic   [LINE_BYTES-1:0] mask;
      logic   [    LINE_W-1:0] data;
      logic   [AXI_STRB_W-1:0] strb;
      addr = axi_beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
      strb = txn.strb[beat] & axi_beat_lanes(txn.addr, txn.len, txn.size, txn.burst, beat);
      if (strb == '0) continue;
      mask = '0;
      data = '0;
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        longint byte_addr;
        int     offset;
        if (!strb[lane]) continue;
        byte_addr = (addr & ~longint'(AXI_STRB_W - 1)) + lane;
        offset = int'(byte_addr % LINE_BYTES);
        mask[offset] = 1'b1;
        data[offset*8+:8] = txn.data[beat][lane*8+:8];
      end
      txn.widx.push_back(host_write(txn.thread, cycle, line_base(PA_W'(addr)), mask, data));
      host_bytes_written += $countones(strb);
      if (line_base(PA_W'(addr)) == trace_line)
        $display(
            "[%0d] trace host id %0d write 0x%010x len %0d size %0d burst %0d beat %0d mask %032x w%0d byte %0d: %s%02x",
            cycle,
            txn.id,
            txn.addr,
            txn.len,
            txn.size,
            txn.burst,
            beat,
            mask,
            txn.widx[$],
            trace_byte,
            mask[trace_byte] ? "write " : "-- ",
            data[trace_byte*8+:8]
        );
    end
  endfunction

  function automatic void note_read(int handle);
    host_txn txn;
    txn = txns[handle];
    for (int beat = 0; beat <= txn.len; beat++) begin
      longint                  addr;
      logic   [AXI_STRB_W-1:0] lanes;
      addr  = axi_beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
      lanes = axi_beat_lanes(txn.addr, txn.len, txn.size, txn.burst, beat);
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if (lanes[lane])
          read_floor[handle][beat][lane] = host_floor(
              txn.thread, (addr & ~longint'(AXI_STRB_W - 1)) + lane
          );
      end
    end
  endfunction

  // An error response is legal only where the test injects a memory error
  function automatic bit read_may_fail(host_txn txn);
    for (int beat = 0; beat <= txn.len; beat++) begin
      if (line_has_error(
              line_base(PA_W'(axi_beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat)))
          ))
        return 1;
    end
    return 0;
  endfunction

  function automatic void check_read_beat(int handle, int beat, logic [AXI_DATA_W-1:0] data,
                                          logic [1:0] resp);
    host_txn                  txn;
    longint                   addr;
    logic    [AXI_STRB_W-1:0] lanes;
    string                    what;
    txn   = txns[handle];
    addr  = axi_beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
    lanes = axi_beat_lanes(txn.addr, txn.len, txn.size, txn.burst, beat);
    txn.data.push_back(data);
    txn.resp.push_back(resp);
    if (resp != AXI_RESP_OKAY) begin
      if (!(resp == AXI_RESP_SLVERR && read_may_fail(txn)))
        tb_error($sformatf(
                 "host read id %0d addr 0x%010x beat %0d answered RRESP %0d",
                 txn.id,
                 txn.addr,
                 beat,
                 resp
                 ));
      return;
    end
    if (line_base(PA_W'(addr)) == trace_line)
      $display(
          "[%0d] trace host id %0d read 0x%010x beat %0d answered byte %0d: %s%02x",
          cycle,
          txn.id,
          txn.addr,
          beat,
          trace_byte,
          (addr & ~longint'(AXI_STRB_W - 1)) == trace_line + (trace_byte & ~(AXI_STRB_W - 1)) &&
               lanes[trace_byte%AXI_STRB_W] ? "read " : "-- ",
          data[(trace_byte%AXI_STRB_W)*8+:8]
      );
    what = $sformatf("read id %0d beat %0d", txn.id, beat);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      if (!lanes[lane]) continue;
      host_bytes_read++;
      if (!host_check(
              txn.thread,
              (addr & ~longint'(AXI_STRB_W - 1)) + lane,
              data[lane*8+:8],
              read_floor[handle][beat][lane],
              txn.t_accept,
              what
          ))
        return;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_arvalid <= 1'b0;
      o_bready  <= 1'b0;
      o_rready  <= 1'b0;
    end else begin
      // Write address
      if (o_awvalid && i_awready && aw_current >= 0) begin
        txns[aw_current].accepted = 1;
        txns[aw_current].t_accept = cycle;
        note_write(aw_current);
        b_wait[int'(txns[aw_current].id)].push_back(aw_current);
        aw_current = -1;
      end
      if (aw_current < 0 && aw_queue.size() != 0 && i_enable && $urandom_range(
              99
          ) >= host_stall_pct) begin
        host_txn txn;
        aw_current = aw_queue.pop_front();
        txn        = txns[aw_current];
        o_awvalid <= 1'b1;
        o_awid    <= txn.id;
        o_awaddr  <= PA_W'(txn.addr);
        o_awlen   <= 8'(txn.len);
        o_awsize  <= txn.size;
        o_awburst <= txn.burst;
        o_awlock  <= txn.lock;
      end else if (aw_current < 0) begin
        o_awvalid <= 1'b0;
      end

      // Write data, in AW order, without waiting for AWREADY
      if (o_wvalid && i_wready && w_current >= 0) begin
        if (w_beat == txns[w_current].len) begin
          txns[w_current].t_wdone = cycle;
          w_current = -1;
          w_beat    = 0;
        end else begin
          w_beat++;
        end
      end
      if (w_current < 0 && w_queue.size() != 0 && i_enable) w_current = w_queue.pop_front();
      if (w_current >= 0 && (o_wvalid && !i_wready || $urandom_range(99) >= host_stall_pct)) begin
        o_wvalid <= 1'b1;
        o_wdata  <= txns[w_current].data[w_beat];
        o_wstrb  <= txns[w_current].strb[w_beat];
        o_wlast  <= w_beat == txns[w_current].len;
      end else begin
        o_wvalid <= 1'b0;
      end

      // Write response
      if (i_bvalid && o_bready) take_b();
      o_bready <= !host_bready_hold && $urandom_range(99) >= host_stall_pct;

      // Read address
      if (o_arvalid && i_arready && ar_current >= 0) begin
        txns[ar_current].accepted = 1;
        txns[ar_current].t_accept = cycle;
        note_read(ar_current);
        r_wait[int'(txns[ar_current].id)].push_back(ar_current);
        r_beat[ar_current] = 0;
        ar_current = -1;
      end
      if (ar_current < 0 && ar_queue.size() != 0 && i_enable && $urandom_range(
              99
          ) >= host_stall_pct) begin
        host_txn txn;
        ar_current = ar_queue.pop_front();
        txn        = txns[ar_current];
        o_arvalid <= 1'b1;
        o_arid    <= txn.id;
        o_araddr  <= PA_W'(txn.addr);
        o_arlen   <= 8'(txn.len);
        o_arsize  <= txn.size;
        o_arburst <= txn.burst;
        o_arlock  <= txn.lock;
      end else if (ar_current < 0) begin
        o_arvalid <= 1'b0;
      end

      // Read data
      if (i_rvalid && o_rready) take_r();
      o_rready <= !host_rready_hold && $urandom_range(99) >= host_stall_pct;
    end
  end

  task automatic take_b();
    int handle;
    if (!b_wait.exists(int'(i_bid)) || b_wait[int'(i_bid)].size() == 0) begin
      tb_error($sformatf("host B with id %0d and no write outstanding", i_bid));
      return;
    end
    handle = b_wait[int'(i_bid)].pop_front();
    if (w_current == handle || txns[handle].done) begin
      tb_error($sformatf("host B for id %0d before its last W beat", i_bid));
      return;
    end
    txns[handle].resp.push_back(i_bresp);
    txns[handle].t_first = cycle;
    if (i_bresp != AXI_RESP_OKAY)
      tb_error(
          $sformatf(
          "host write id %0d addr 0x%010x answered BRESP %0d", i_bid, txns[handle].addr, i_bresp));
    foreach (txns[handle].widx[k]) host_write_done(txns[handle].widx[k], cycle);
    if (line_base(PA_W'(txns[handle].addr)) == trace_line)
      $display(
          "[%0d] trace host id %0d write 0x%010x B %0d", cycle, i_bid, txns[handle].addr, i_bresp
      );
    txns[handle].t_done = cycle;
    txns[handle].done   = 1;
    open_txns.delete(handle);
    host_txn_count++;
  endtask

  task automatic take_r();
    int handle;
    int beat;
    if (!r_wait.exists(int'(i_rid)) || r_wait[int'(i_rid)].size() == 0) begin
      tb_error($sformatf("host R with id %0d and no read outstanding", i_rid));
      return;
    end
    handle = r_wait[int'(i_rid)][0];
    beat   = r_beat[handle];
    if (beat == 0) txns[handle].t_first = cycle;
    check_read_beat(handle, beat, i_rdata, i_rresp);
    if ((beat == txns[handle].len) != i_rlast)
      tb_error(
          $sformatf(
          "host R id %0d: RLAST %0d on beat %0d of %0d", i_rid, i_rlast, beat, txns[handle].len + 1
          ));
    if (beat == txns[handle].len) begin
      void'(r_wait[int'(i_rid)].pop_front());
      r_beat.delete(handle);
      read_floor.delete(handle);
      txns[handle].t_done = cycle;
      txns[handle].done   = 1;
      open_txns.delete(handle);
      host_txn_count++;
    end else begin
      r_beat[handle] = beat + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (i_rst_n && cycle % 64 == 0) begin
      foreach (open_txns[h]) begin
        if (cycle - txns[h].t_push > host_timeout) begin
          tb_error($sformatf(
                   "host %s id %0d addr 0x%010x issued at %0d: %s time-out",
                   txns[h].write ? "write" : "read",
                   txns[h].id,
                   txns[h].addr,
                   txns[h].t_push,
                   txns[h].accepted ? "response" : "address"
                   ));
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bvalid && !o_bready |=> i_bvalid && $stable(
      {i_bid, i_bresp}
  ))
  else tb_error("host B changed or dropped before it was taken");

  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else tb_error("host R changed or dropped before it was taken");

  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr, o_awlen}
  ));

  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  ));

  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  ));

endmodule
