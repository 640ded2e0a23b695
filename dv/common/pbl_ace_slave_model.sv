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
    input  logic                  i_awlock,
    input  logic [           3:0] i_awcache,
    input  logic [           2:0] i_awprot,
    input  logic [           1:0] i_awdomain,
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
    input  logic                  i_arlock,
    input  logic [           3:0] i_arcache,
    input  logic [           2:0] i_arprot,
    input  logic [           1:0] i_ardomain,
    // Read data
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  SYS_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  // ---------------------------------------------------------------------------
  // AWATOP encodings
  // ---------------------------------------------------------------------------
  // AMBA AXI Protocol Specification, Issue H, section A7.4 (Atomic
  // transactions). AtomicStore and AtomicLoad carry the endianness in bit 3
  // and the operation in bits 2:0. Every other non-zero value is reserved.
  localparam logic [5:0] AWATOP_NON_ATOMIC = 6'b00_0000;
  localparam logic [1:0] AWATOP_TYPE_STORE = 2'b01;
  localparam logic [1:0] AWATOP_TYPE_LOAD = 2'b10;
  localparam logic [5:0] AWATOP_SWAP = 6'b11_0000;
  localparam logic [5:0] AWATOP_COMPARE = 6'b11_0001;
  localparam int AWATOP_BIG_ENDIAN_BIT = 3;

  localparam logic [2:0] ATOMIC_ADD = 3'b000;
  localparam logic [2:0] ATOMIC_CLR = 3'b001;
  localparam logic [2:0] ATOMIC_EOR = 3'b010;
  localparam logic [2:0] ATOMIC_SET = 3'b011;
  localparam logic [2:0] ATOMIC_SMAX = 3'b100;
  localparam logic [2:0] ATOMIC_SMIN = 3'b101;
  localparam logic [2:0] ATOMIC_UMAX = 3'b110;
  localparam logic [2:0] ATOMIC_UMIN = 3'b111;

  localparam logic [2:0] BUS_SIZE = 3'($clog2(AXI_STRB_W));

  typedef enum {
    KIND_NONE,
    KIND_STORE,
    KIND_LOAD,
    KIND_SWAP,
    KIND_COMPARE,
    KIND_RESERVED
  } atomic_kind_e;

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

  txn_t   aw_q              [          $];
  txn_t   b_q               [          $];
  txn_t   ar_q              [          $];
  int     w_beat;
  int     r_index = -1;
  int     r_beat;
  longint r_due_min = NEVER;

  // Outstanding responses per AXI ID: a read or plain write holds one until
  // it completes, an atomic one for its B and one for its R
  int     id_users          [1<<SYS_ID_W];
  bit     id_atomic         [1<<SYS_ID_W];

  // Fault injection: +sys_hold_atomic=<n> never returns the R beat of the
  // n-th atomic of the run that returns data
  int     hold_atomic = 0;
  int     atomics_seen = 0;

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
    void'($value$plusargs("sys_hold_atomic=%d", hold_atomic));
  end

  function automatic longint latency();
    return longint'($urandom_range(host_lat_max, host_lat_min));
  endfunction

  // ===========================================================================
  // AXI5 atomics
  // ===========================================================================
  function automatic atomic_kind_e kind_of(logic [5:0] atop);
    if (atop == AWATOP_NON_ATOMIC) return KIND_NONE;
    if (atop[5:4] == AWATOP_TYPE_STORE) return KIND_STORE;
    if (atop[5:4] == AWATOP_TYPE_LOAD) return KIND_LOAD;
    if (atop == AWATOP_SWAP) return KIND_SWAP;
    if (atop == AWATOP_COMPARE) return KIND_COMPARE;
    return KIND_RESERVED;
  endfunction

  function automatic string atop_name(logic [5:0] atop);
    string operations[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    string endian;
    endian = atop[AWATOP_BIG_ENDIAN_BIT] ? " big-endian" : "";
    case (kind_of(
        atop
    ))
      KIND_STORE:   return {"AtomicStore ", operations[atop[2:0]], endian};
      KIND_LOAD:    return {"AtomicLoad ", operations[atop[2:0]], endian};
      KIND_SWAP:    return "AtomicSwap";
      KIND_COMPARE: return "AtomicCompare";
      default:      return $sformatf("AWATOP %06b", atop);
    endcase
  endfunction

  // Outbound data size in bytes
  function automatic int atomic_bytes_out(txn_t txn);
    return (txn.len + 1) << txn.size;
  endfunction

  // ---------------------------------------------------------------------------
  // Request rules
  // ---------------------------------------------------------------------------
  // AtomicStore, AtomicLoad and AtomicSwap send 1, 2, 4 or 8 bytes, aligned
  // to that size, as INCR. AtomicCompare sends 2 to 32 bytes aligned to half
  // that size, as INCR when the address is in the lower half of the data and
  // as WRAP when it is in the upper half. A burst of more than one beat must
  // use the whole bus width, so on this port every atomic is one beat long.
  function automatic string atomic_request_fault(txn_t txn);
    atomic_kind_e       kind;
    int                 total;
    int                 value_bytes;
    logic         [1:0] burst_needed;
    kind  = kind_of(txn.atop);
    total = atomic_bytes_out(txn);
    if (kind == KIND_RESERVED) return "reserved AWATOP";
    if (txn.len != 0 && txn.size != BUS_SIZE) return "AWLEN above 0 with AWSIZE below the bus";
    if (kind == KIND_COMPARE) begin
      if (total < 2 || total > 32 || total & (total - 1)) return "AtomicCompare size not 2 to 32";
      value_bytes = total / 2;
    end else begin
      if (total > 8 || total & (total - 1)) return "data size not 1, 2, 4 or 8";
      value_bytes = total;
    end
    if (txn.addr % value_bytes != 0) return "address not aligned to the data value";
    burst_needed = (kind == KIND_COMPARE && txn.addr % total != 0) ? AXI_BURST_WRAP :
        AXI_BURST_INCR;
    if (txn.burst != burst_needed)
      return $sformatf("AWBURST %0d where %0d is required", txn.burst, burst_needed);
    if (txn.snoop != ACE_AWSNOOP_WRITE_UNIQUE_PTL) return "AWSNOOP not 0000";
    return "";
  endfunction

  // Every lane of the data window strobed and no other
  function automatic logic [AXI_STRB_W-1:0] atomic_window(txn_t txn);
    logic [AXI_STRB_W-1:0] lanes;
    int                    total;
    int                    first;
    total = atomic_bytes_out(txn);
    first = int'(txn.addr % AXI_STRB_W) & ~(total - 1);
    lanes = '0;
    for (int i = 0; i < total && first + i < AXI_STRB_W; i++) lanes[first+i] = 1'b1;
    return lanes;
  endfunction

  // ---------------------------------------------------------------------------
  // Transactions the slice may send
  // ---------------------------------------------------------------------------
  // The interface specification narrows the AXI5 rules above: every
  // transaction carries the same attributes, reads are INCR bursts of 32 B
  // beats inside one line or one word for an fp add, writes are single
  // 32 B sectors, and atomics are one beat of the little-endian AtomicLoad,
  // AtomicSwap or AtomicCompare.
  localparam logic [1:0] SPEC_DOMAIN = 2'b01;
  localparam logic [3:0] SPEC_CACHE = 4'b1111;
  localparam logic [2:0] SPEC_PROT = 3'b010;
  localparam logic [2:0] SECTOR_SIZE = 3'd5;
  localparam logic [2:0] WORD_SIZE = 3'd2;

  function automatic string attribute_fault(logic lock, logic [3:0] cache, logic [2:0] prot,
                                            logic [1:0] domain);
    if (lock != 1'b0) return "AxLOCK 1";
    if (cache != SPEC_CACHE) return $sformatf("AxCACHE %04b", cache);
    if (prot != SPEC_PROT) return $sformatf("AxPROT %03b", prot);
    if (domain != SPEC_DOMAIN) return $sformatf("AxDOMAIN %02b", domain);
    return "";
  endfunction

  // The ReadOnce of an fp add reads its 32-bit word in one beat
  function automatic string read_spec_fault(longint addr, int len, logic [2:0] size,
                                            logic [1:0] burst);
    if (size == WORD_SIZE) begin
      if (len != 0 || burst != AXI_BURST_INCR || addr % 4 != 0)
        return "word ReadOnce not one aligned INCR beat";
      return "";
    end
    if (size != SECTOR_SIZE) return $sformatf("ARSIZE %0d", size);
    if (burst != AXI_BURST_INCR) return $sformatf("ARBURST %0d", burst);
    if (addr % AXI_STRB_W != 0) return "address not sector aligned";
    if (int'((addr % LINE_BYTES) / AXI_STRB_W) + len > NUM_SECTOR - 1)
      return "burst leaves the line";
    return "";
  endfunction

  function automatic string write_spec_fault(txn_t txn);
    atomic_kind_e kind;
    int           total;
    kind = kind_of(txn.atop);
    if (kind == KIND_NONE) begin
      if (txn.len != 0 || txn.size != SECTOR_SIZE || txn.burst != AXI_BURST_INCR)
        return "WriteUnique not one INCR beat of 32 B";
      return "";
    end
    if (kind == KIND_STORE) return "AtomicStore, which the slice never sends";
    if (kind == KIND_RESERVED) return "reserved AWATOP";
    if (kind == KIND_LOAD && txn.atop[AWATOP_BIG_ENDIAN_BIT])
      return "big-endian AtomicLoad, where the slice sends little-endian only";
    total = atomic_bytes_out(txn);
    if (txn.len != 0) return "atomic of more than one beat";
    if (kind == KIND_COMPARE && total != 8 && total != 16) return "AtomicCompare AWSIZE not 3 or 4";
    if (kind != KIND_COMPARE && total != 4 && total != 8) return "atomic AWSIZE not 2 or 3";
    return "";
  endfunction

  function automatic void spec_check(string what, longint addr, string fault);
    if (fault == "") begin
      if (!sys_kinds_checked.exists(what)) sys_kinds_checked[what] = 0;
      sys_kinds_checked[what]++;
      return;
    end
    tb_error($sformatf("system port %s at 0x%010x: %s", what, addr, fault));
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  // Byte i of a value is the byte at address i, so big-endian values are
  // assembled from the top byte down
  function automatic logic [63:0] bytes_to_value(logic [63:0] bytes, int size, bit big_endian);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < size; i++) value[(big_endian?size-1-i : i)*8+:8] = bytes[i*8+:8];
    return value;
  endfunction

  function automatic logic [63:0] value_to_bytes(logic [63:0] value, int size, bit big_endian);
    return bytes_to_value(value, size, big_endian);
  endfunction

  function automatic logic [63:0] atomic_operation(logic [2:0] operation, int size,
                                                   logic [63:0] original, logic [63:0] sent);
    logic [63:0] mask;
    logic [63:0] sign;
    logic [63:0] a;
    logic [63:0] b;
    bit          signed_greater;
    mask = (size == 8) ? '1 : (64'd1 << (8 * size)) - 64'd1;
    sign = 64'd1 << (8 * size - 1);
    a    = original & mask;
    b    = sent & mask;

    // Flipping the sign bits turns a signed compare into an unsigned one
    signed_greater = (a ^ sign) > (b ^ sign);
    case (operation)
      ATOMIC_ADD:  return (a + b) & mask;
      ATOMIC_CLR:  return a & ~b;
      ATOMIC_EOR:  return a ^ b;
      ATOMIC_SET:  return a | b;
      ATOMIC_SMAX: return signed_greater ? a : b;
      ATOMIC_SMIN: return signed_greater ? b : a;
      ATOMIC_UMAX: return (a > b) ? a : b;
      default:     return (a > b) ? b : a;
    endcase
  endfunction

  function automatic void count_atomic(string name);
    if (!sys_atomics_done.exists(name)) sys_atomics_done[name] = 0;
    sys_atomics_done[name]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Execution on host memory, when the W beat arrives
  // ---------------------------------------------------------------------------
  // Returns the R beat. Lanes outside the returned value carry random bytes,
  // because the master must not take anything from them.
  function automatic logic [AXI_DATA_W-1:0] perform_atomic(txn_t txn, logic [AXI_DATA_W-1:0] wdata);
    atomic_kind_e                  kind;
    int                            total;
    int                            lane;
    longint                        base;
    logic         [AXI_DATA_W-1:0] rdata;
    string                         name;
    kind  = kind_of(txn.atop);
    total = atomic_bytes_out(txn);
    base  = txn.addr & ~longint'(total - 1);
    lane  = int'(base % AXI_STRB_W);
    for (int i = 0; i < AXI_DATA_W / 32; i++) rdata[i*32+:32] = $urandom();
    name = $sformatf("%s %0dB", atop_name(txn.atop), total);

    if (kind == KIND_COMPARE) begin
      int               half;
      bit               upper;
      bit               equal;
      logic [15:0][7:0] first_half;
      logic [15:0][7:0] second_half;
      logic [15:0][7:0] compare;
      logic [15:0][7:0] swap;
      logic [15:0][7:0] original;

      // The half sent first holds the compare value when the address is in
      // the lower half, and the swap value when it is in the upper half
      half  = total / 2;
      upper = txn.addr != base;
      for (int i = 0; i < half; i++) begin
        first_half[i]  = wdata[(lane+i)*8+:8];
        second_half[i] = wdata[(lane+half+i)*8+:8];
        original[i]    = host_read_byte(txn.addr + i);
      end
      compare = upper ? second_half : first_half;
      swap    = upper ? first_half : second_half;
      equal   = 1'b1;
      for (int i = 0; i < half; i++) equal &= original[i] == compare[i];
      if (equal) for (int i = 0; i < half; i++) host_image[txn.addr+i] = swap[i];

      // The original value returns on the lanes of the address
      for (int i = 0; i < half; i++) rdata[(int'(txn.addr%AXI_STRB_W)+i)*8+:8] = original[i];
      name = {name, upper ? ", compare in upper half" : ", compare in lower half"};
      if (!equal) count_atomic({name, ", no match"});
    end else begin
      logic [63:0] original;
      logic [63:0] sent;
      logic [63:0] result;
      bit          big_endian;
      original = '0;
      sent     = '0;
      for (int i = 0; i < total; i++) begin
        original[i*8+:8] = host_read_byte(base + i);
        sent[i*8+:8]     = wdata[(lane+i)*8+:8];
      end
      if (kind == KIND_SWAP) begin
        result = sent;
      end else begin
        big_endian = txn.atop[AWATOP_BIG_ENDIAN_BIT];
        result = value_to_bytes(
            atomic_operation(
                txn.atop[2:0],
                total,
                bytes_to_value(
                    original, total, big_endian
                ),
                bytes_to_value(
                    sent, total, big_endian)
            ),
            total,
            big_endian
        );
      end
      for (int i = 0; i < total; i++) begin
        host_image[base+i]   = result[i*8+:8];
        rdata[(lane+i)*8+:8] = original[i*8+:8];
      end
    end
    count_atomic(name);
    return rdata;
  endfunction

  // ===========================================================================
  // AXI ID use
  // ===========================================================================
  // An atomic must not share its ID with any transaction outstanding at the
  // same time, atomic or not (section A7.4 of the specification)
  function automatic void id_take(logic [SYS_ID_W-1:0] id, bit atomic, int responses, string what);
    if (id_atomic[id])
      tb_error($sformatf(
               "system port %s with ID %02x while an atomic on that ID is outstanding", what, id));
    else if (atomic && id_users[id] != 0)
      tb_error($sformatf(
               "system port %s with ID %02x while %0d responses on that ID are due",
               what,
               id,
               id_users[id]
               ));
    id_users[id] += responses;
    if (atomic) id_atomic[id] = 1'b1;
  endfunction

  function automatic void id_release(logic [SYS_ID_W-1:0] id);
    id_users[id]--;
    if (id_users[id] == 0) id_atomic[id] = 1'b0;
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_awvalid || i_wvalid || i_arvalid) tb_error("system port request valid while in reset");
      aw_q.delete();
      b_q.delete();
      ar_q.delete();
      foreach (id_users[id]) begin
        id_users[id]  = 0;
        id_atomic[id] = 1'b0;
      end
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
      if (i_awvalid && o_awready) take_write_address();

      // Write data
      if (i_wvalid && o_wready) take_write_beat();

      // Write response
      if (o_bvalid && i_bready) begin
        txn_t answered;
        answered = b_q.pop_front();
        id_release(answered.id);
      end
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
        spec_check("ReadOnce attributes", longint'(i_araddr), attribute_fault(
                   i_arlock, i_arcache, i_arprot, i_ardomain));
        spec_check("ReadOnce", longint'(i_araddr), read_spec_fault(
                   longint'(i_araddr), int'(i_arlen), i_arsize, i_arburst));
        id_take(i_arid, 1'b0, 1, "ReadOnce");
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

  task automatic take_write_address();
    txn_t         txn;
    atomic_kind_e kind;
    string        fault;
    txn = '{
        id: i_awid,
        addr: longint'(i_awaddr),
        len: int'(i_awlen),
        size: i_awsize,
        burst: i_awburst,
        snoop: i_awsnoop,
        atop: i_awatop,
        due: 0,
        resp: host_resp_of(longint'(i_awaddr)),
        rdata: '0
    };
    kind = kind_of(txn.atop);
    spec_check({kind == KIND_NONE ? "WriteUnique" : atop_name(txn.atop), " attributes"}, txn.addr,
               attribute_fault(i_awlock, i_awcache, i_awprot, i_awdomain));
    spec_check(kind == KIND_NONE ? "WriteUnique" : atop_name(txn.atop), txn.addr, write_spec_fault(
               txn));
    if (kind == KIND_NONE) begin
      if (txn.snoop != ACE_AWSNOOP_WRITE_UNIQUE_PTL && txn.snoop != ACE_AWSNOOP_WRITE_UNIQUE_FULL)
        tb_error($sformatf("system port write with AWSNOOP %0d", txn.snoop));
      id_take(txn.id, 1'b0, 1, "WriteUnique");
    end else begin
      fault = atomic_request_fault(txn);
      if (fault != "")
        tb_error($sformatf(
                 "system port %s at 0x%010x AWSIZE %0d AWLEN %0d AWBURST %0d: %s",
                 atop_name(
                     txn.atop
                 ),
                 txn.addr,
                 txn.size,
                 txn.len,
                 txn.burst,
                 fault
                 ));
      id_take(txn.id, 1'b1, kind == KIND_STORE ? 1 : 2, atop_name(txn.atop));
    end
    aw_q.push_back(txn);
  endtask

  task automatic take_write_beat();
    longint addr;
    if (aw_q.size() == 0) begin
      tb_error("system port W beat with no write address");
      return;
    end
    if (kind_of(aw_q[0].atop) != KIND_NONE) begin
      txn_t                  txn;
      txn_t                  read;
      logic [AXI_STRB_W-1:0] window;
      txn    = aw_q.pop_front();
      window = atomic_window(txn);
      if (!i_wlast) tb_error("system port atomic W beat without WLAST");
      if (i_wstrb != window)
        tb_error($sformatf(
                 "system port %s at 0x%010x with WSTRB %08x, data window %08x",
                 atop_name(
                     txn.atop
                 ),
                 txn.addr,
                 i_wstrb,
                 window
                 ));
      read = txn;
      if (txn.resp == AXI_RESP_OKAY) read.rdata = perform_atomic(txn, i_wdata);
      else for (int i = 0; i < AXI_DATA_W / 32; i++) read.rdata[i*32+:32] = $urandom();
      txn.due = cycle + latency();
      b_q.push_back(txn);

      // Every atomic but AtomicStore returns the original value in one R beat
      if (kind_of(txn.atop) != KIND_STORE) begin
        atomics_seen++;
        read.len = 0;
        read.due = (atomics_seen == hold_atomic) ? NEVER : cycle + latency();
        ar_q.push_back(read);
        if (read.due < r_due_min) r_due_min = read.due;
      end
      return;
    end
    addr = axi_beat_addr(aw_q[0].addr, aw_q[0].len, aw_q[0].size, aw_q[0].burst, w_beat);
    addr = addr & ~longint'(AXI_STRB_W - 1);
    if (aw_q[0].snoop == ACE_AWSNOOP_WRITE_UNIQUE_FULL && i_wstrb != '1)
      tb_error($sformatf("WriteUniqueFull at 0x%010x with WSTRB %08x", addr, i_wstrb));
    if (aw_q[0].snoop == ACE_AWSNOOP_WRITE_UNIQUE_PTL && i_wstrb == '1)
      tb_error($sformatf("WriteUniquePtl at 0x%010x with every strobe set", addr));
    spec_check(
        aw_q[0].snoop == ACE_AWSNOOP_WRITE_UNIQUE_FULL ? "WriteUniqueFull" : "WriteUniquePtl", addr,
        "");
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
        id_release(ar_q[r_index].id);
        ar_q.delete(r_index);
        r_index   = -1;
        r_due_min = NEVER;
        foreach (ar_q[k]) if (ar_q[k].due < r_due_min) r_due_min = ar_q[k].due;
      end else begin
        r_beat++;
      end
    end

    // The oldest entry of each ID blocks the younger ones, due or not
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
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awsnoop, i_awatop, i_awlock, i_awcache,
       i_awprot, i_awdomain}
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
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arsnoop, i_arlock, i_arcache, i_arprot,
       i_ardomain}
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
