// =============================================================================
// pbl_ace_slave_model.sv
// Coherent host fabric model, ACE5-Lite slave with AXI5 atomics
// =============================================================================

module pbl_ace_slave_model
  import pbl_pkg::*;
  import pbl_tb_pkg::*;
  import pbl_ref_model::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Write address
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  SYS_ID_W-1:0] i_awid,
    input  logic [      PA_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic [           3:0] i_awsnoop,
    input  logic [           5:0] i_awatop,
    // Write data
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    // Write response
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  SYS_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    // Read address
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  SYS_ID_W-1:0] i_arid,
    input  logic [      PA_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic [           3:0] i_arsnoop,
    // Read data
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  SYS_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  // ---------------------------------------------------------------------------
  // AWATOP encoding (AXI5)
  // ---------------------------------------------------------------------------
  localparam logic [1:0] ATOP_STORE = 2'b01;
  localparam logic [1:0] ATOP_LOAD = 2'b10;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;

  typedef struct {
    logic [SYS_ID_W-1:0]   id;
    longint                addr;
    int                    len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            snoop;
    logic [5:0]            atop;
    longint                due;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] rdata;
  } txn_t;

  txn_t   aw_q              [$];
  txn_t   b_q               [$];
  txn_t   ar_q              [$];
  int     w_beat;
  int     r_index = -1;
  int     r_beat;
  longint r_due_min = NEVER;
  logic   rst_d_n = 1'b1;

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

  function automatic longint latency();
    return longint'($urandom_range(host_lat_max, host_lat_min));
  endfunction

  function automatic string atop_name(logic [5:0] atop);
    string names[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    if (atop == ATOP_SWAP) return "AtomicSwap";
    if (atop == ATOP_COMPARE) return "AtomicCompare";
    if (atop[5:4] == ATOP_LOAD) return {"AtomicLoad ", names[atop[2:0]]};
    if (atop[5:4] == ATOP_STORE) return {"AtomicStore ", names[atop[2:0]]};
    return $sformatf("AWATOP %02x", atop);
  endfunction

  // ---------------------------------------------------------------------------
  // Atomic arithmetic on up to 8 bytes, little endian
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] atomic_result(logic [5:0] atop, int bytes, logic [63:0] old,
                                                logic [63:0] operand);
    logic [63:0] mask;
    logic [63:0] sign;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] a_biased;
    logic [63:0] b_biased;
    mask     = (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
    sign     = 64'd1 << (8 * bytes - 1);
    a        = old & mask;
    b        = operand & mask;
    a_biased = a ^ sign;
    b_biased = b ^ sign;
    if (atop == ATOP_SWAP) return b;
    case (atop[2:0])
      3'd0: return (a + b) & mask;
      3'd1: return a & ~b;
      3'd2: return a ^ b;
      3'd3: return a | b;
      3'd4: return (a_biased > b_biased) ? a : b;
      3'd5: return (a_biased < b_biased) ? a : b;
      3'd6: return (a > b) ? a : b;
      default: return (a < b) ? a : b;
    endcase
  endfunction

  // The whole atomic, performed on host memory when its W beat arrives
  function automatic logic [AXI_DATA_W-1:0] do_atomic(txn_t txn, logic [AXI_DATA_W-1:0] wdata,
                                                      logic [AXI_STRB_W-1:0] wstrb);
    int                    total;
    int                    bytes;
    int                    lane;
    int                    other;
    logic [AXI_DATA_W-1:0] rdata;
    logic [         127:0] old_value;
    logic [         127:0] compare;
    logic [         127:0] swap;
    total = 1 << txn.size;
    bytes = (txn.atop == ATOP_COMPARE) ? total / 2 : total;
    lane  = int'(txn.addr % AXI_STRB_W);
    rdata = '0;

    // Alignment and width rules of the AXI5 atomics
    if (txn.len != 0 || (txn.atop == ATOP_COMPARE ? (total < 2 || total > 32) : total > 8) ||
        txn.addr % bytes != 0 || txn.atop[3] != 1'b0)
      tb_error($sformatf(
               "system port %s at 0x%010x size %0d len %0d is malformed",
               atop_name(
                   txn.atop
               ),
               txn.addr,
               total,
               txn.len + 1
               ));
    old_value = '0;
    for (int i = 0; i < bytes; i++) old_value[i*8+:8] = host_read_byte(txn.addr + i);
    for (int i = 0; i < bytes; i++) rdata[(lane+i)*8+:8] = old_value[i*8+:8];

    if (txn.atop == ATOP_COMPARE) begin
      // The compare value sits in the lanes of the address, the swap value
      // in the other half of the window
      other   = (lane % total < bytes) ? lane + bytes : lane - bytes;
      compare = '0;
      swap    = '0;
      for (int i = 0; i < bytes; i++) begin
        compare[i*8+:8] = wdata[(lane+i)*8+:8];
        swap[i*8+:8]    = wdata[(other+i)*8+:8];
      end
      if (old_value == compare)
        for (int i = 0; i < bytes; i++) host_image[txn.addr+i] = swap[i*8+:8];
    end else begin
      logic [63:0] operand;
      logic [63:0] result;
      operand = '0;
      for (int i = 0; i < bytes; i++) operand[i*8+:8] = wdata[(lane+i)*8+:8];
      result = atomic_result(txn.atop, bytes, old_value[63:0], operand);
      for (int i = 0; i < bytes; i++) host_image[txn.addr+i] = result[i*8+:8];
    end
    if (!sys_atomics_done.exists(atop_name(txn.atop))) sys_atomics_done[atop_name(txn.atop)] = 0;
    sys_atomics_done[atop_name(txn.atop)]++;
    if (wstrb == '0) tb_error("system port atomic with no write strobe");
    return rdata;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    rst_d_n <= i_rst_n;
    if (!i_rst_n) begin
      if (!rst_d_n && (i_awvalid || i_wvalid || i_arvalid))
        tb_error("system port request valid while in reset");
      aw_q.delete();
      b_q.delete();
      ar_q.delete();
      w_beat    = 0;
      r_index   = -1;
      r_due_min = NEVER;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rvalid  <= 1'b0;
    end else begin
      // Write address
      if (i_awvalid && o_awready) begin
        if (i_awatop == 6'd0 && i_awsnoop != ACE_AWSNOOP_WRITE_UNIQUE_PTL &&
            i_awsnoop != ACE_AWSNOOP_WRITE_UNIQUE_FULL)
          tb_error($sformatf("system port write with AWSNOOP %0d", i_awsnoop));
        aw_q.push_back('{id: i_awid, addr: longint'(i_awaddr), len: int'(i_awlen),
                       size: i_awsize, burst: i_awburst, snoop: i_awsnoop, atop: i_awatop,
                       due: 0, resp: host_resp_of(longint'(i_awaddr)), rdata: '0});
      end

      // Write data
      if (i_wvalid && o_wready) take_write_beat();

      // Write response
      if (o_bvalid && i_bready) void'(b_q.pop_front());
      if (!(o_bvalid && !i_bready)) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle && $urandom_range(99) >= host_stall_pct) begin
          o_bvalid <= 1'b1;
          o_bid    <= b_q[0].id;
          o_bresp  <= b_q[0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Read address
      if (i_arvalid && o_arready) begin
        if (i_arsnoop != ACE_ARSNOOP_READ_ONCE)
          tb_error($sformatf("system port read with ARSNOOP %0d", i_arsnoop));
        ar_q.push_back('{id: i_arid, addr: longint'(i_araddr), len: int'(i_arlen),
                       size: i_arsize, burst: i_arburst, snoop: i_arsnoop, atop: 6'd0,
                       due: cycle + latency(), resp: host_resp_of(longint'(i_araddr)), rdata: '0
                       });
        if (ar_q[$].due < r_due_min) r_due_min = ar_q[$].due;
        sys_reads_once++;
      end

      drive_read();

      o_awready <= $urandom_range(99) >= host_stall_pct;
      o_wready  <= aw_q.size() != 0 && $urandom_range(99) >= host_stall_pct;
      o_arready <= $urandom_range(99) >= host_stall_pct;
    end
  end

  task automatic take_write_beat();
    longint addr;
    if (aw_q.size() == 0) begin
      tb_error("system port W beat with no write address");
      return;
    end
    if (aw_q[0].atop != 6'd0) begin
      txn_t txn;
      txn = aw_q.pop_front();
      if (!i_wlast) tb_error("system port atomic W beat without WLAST");
      if (txn.resp == AXI_RESP_OKAY) txn.rdata = do_atomic(txn, i_wdata, i_wstrb);
      txn.due = cycle + latency();
      b_q.push_back(txn);

      // Every atomic but AtomicStore returns the old value on R
      if (txn.atop[5:4] != ATOP_STORE) begin
        ar_q.push_back(txn);
        if (txn.due < r_due_min) r_due_min = txn.due;
      end
      return;
    end
    addr = axi_beat_addr(aw_q[0].addr, aw_q[0].len, aw_q[0].size, aw_q[0].burst, w_beat);
    addr = addr & ~longint'(AXI_STRB_W - 1);
    if (aw_q[0].snoop == ACE_AWSNOOP_WRITE_UNIQUE_FULL && i_wstrb != '1)
      tb_error($sformatf("WriteUniqueFull at 0x%010x with WSTRB %08x", addr, i_wstrb));
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (!i_wstrb[i]) continue;
      if (!value_was_written(addr + i, i_wdata[i*8+:8]))
        tb_error($sformatf(
                 "system port wrote %02x to 0x%010x, a value no agent wrote there",
                 i_wdata[i*8+:8],
                 addr + i
                 ));
      if (aw_q[0].resp == AXI_RESP_OKAY) host_image[addr+i] = i_wdata[i*8+:8];
    end
    if ((w_beat == aw_q[0].len) != i_wlast)
      tb_error($sformatf("system port WLAST wrong on beat %0d of %0d", w_beat, aw_q[0].len + 1));
    if (i_wlast || w_beat == aw_q[0].len) begin
      txn_t txn;
      txn     = aw_q.pop_front();
      txn.due = cycle + latency();
      b_q.push_back(txn);
      sys_writes_unique++;
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endtask

  // Reads of different IDs may pass each other; one ID stays in order
  task automatic drive_read();
    if (o_rvalid && !i_rready) return;
    if (o_rvalid && i_rready) begin
      if (r_beat == ar_q[r_index].len) begin
        ar_q.delete(r_index);
        r_index   = -1;
        r_due_min = NEVER;
        foreach (ar_q[k]) if (ar_q[k].due < r_due_min) r_due_min = ar_q[k].due;
      end else begin
        r_beat++;
      end
    end
    if (r_index < 0 && r_due_min <= cycle) begin
      logic [(1<<SYS_ID_W)-1:0] id_busy;
      id_busy = '0;
      foreach (ar_q[k]) begin
        if (ar_q[k].due <= cycle && !id_busy[ar_q[k].id]) begin
          r_index = k;
          r_beat  = 0;
          break;
        end
        id_busy[ar_q[k].id] = 1'b1;
      end
    end
    if (r_index >= 0 && $urandom_range(99) >= host_stall_pct) begin
      longint                  addr;
      logic   [AXI_DATA_W-1:0] data;
      if (ar_q[r_index].atop != 6'd0) begin
        data = ar_q[r_index].rdata;
      end else begin
        addr = axi_beat_addr(ar_q[r_index].addr, ar_q[r_index].len, ar_q[r_index].size,
                             ar_q[r_index].burst, r_beat) & ~longint'(AXI_STRB_W - 1);
        for (int i = 0; i < AXI_STRB_W; i++) data[i*8+:8] = host_read_byte(addr + i);
      end
      o_rvalid <= 1'b1;
      o_rid    <= ar_q[r_index].id;
      o_rdata  <= data;
      o_rresp  <= ar_q[r_index].resp;
      o_rlast  <= r_beat == ar_q[r_index].len;
    end else begin
      o_rvalid <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_awvalid && !o_awready |=> i_awvalid &&
                   $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awsnoop, i_awatop}
  ))
  else tb_error("system port AW changed before it was accepted");

  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else tb_error("system port W changed before it was accepted");

  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_arvalid && !o_arready |=> i_arvalid &&
                   $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arsnoop}
  ))
  else tb_error("system port AR changed before it was accepted");

  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rlast}
  ));

  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ));

endmodule
