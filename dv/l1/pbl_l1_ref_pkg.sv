// =============================================================================
// pbl_l1_ref_pkg.sv
// Memory reference and request records for the L1 testbench
// =============================================================================

package pbl_l1_ref_pkg;
  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // One xorshift stream for the whole testbench, so a run depends only on the
  // seed and not on the order in which the simulator resumes processes.
  class rng_t;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // uniform in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    // true with the given percentage
    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Byte histories
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned gseq;
    byte unsigned    value;
    int              wid;
  } version_t;

  typedef struct {
    int           wid;
    bit           has_value;
    byte unsigned value;
  } pending_t;

  // One SM write (store or atomic) from acceptance to its last acknowledge
  class write_rec;
    int              wid;
    int              warp;
    bit              is_atomic;
    bit              applied;
    bit              dropped;
    longint unsigned gseq;
    int              sectors_left;
    longint          accept_cycle;
    longint          acked_cycle;
  endclass

  // One accepted SM request until its response
  class req_rec;
    sm_req_t         req;
    bit              malformed;
    longint          accept_cycle;
    longint          first_valid_cycle;
    longint unsigned base_gseq;
    int              wid_limit;
    int              own_wid           [LINE_BYTES];
    int              wid;
    int              older_stores      [         $];
    longint unsigned accept_gseq;
    int              token_mark;
  endclass

  // ---------------------------------------------------------------------------
  // Memory reference
  // ---------------------------------------------------------------------------
  // Every byte keeps the values it has held at L2 in coherence order, each with
  // the global write sequence number at which it was applied. SM writes that
  // were accepted but have not reached L2 are kept per byte in order.
  class mem_ref;
    longint unsigned seed;
    longint unsigned gseq;
    int              next_wid;
    version_t        history[longint unsigned]    [$];
    pending_t        pend[longint unsigned]       [$];
    write_rec        writes[int];
    int              last_write[longint unsigned];
    string           error_text;

    function new(longint unsigned seed_value);
      seed     = seed_value;
      gseq     = 1;
      next_wid = 0;
    endfunction

    function byte unsigned initial_byte(longint unsigned addr);
      longint unsigned mix;
      mix = (addr ^ seed) * 64'hD6E8_FEB8_6659_FD93;
      mix ^= mix >> 29;
      mix *= 64'hBF58_476D_1CE4_E5B9;
      return mix[47:40];
    endfunction

    function void touch(longint unsigned addr);
      version_t first;
      if (history.exists(addr)) return;
      first.gseq  = 0;
      first.value = initial_byte(addr);
      first.wid   = -1;
      history[addr].push_back(first);
    endfunction

    function byte unsigned l2_byte(longint unsigned addr);
      touch(addr);
      return history[addr][history[addr].size()-1].value;
    endfunction

    function logic [LINE_W-1:0] l2_line(longint unsigned line);
      logic [LINE_W-1:0] data;
      for (int i = 0; i < LINE_BYTES; i++) data[8*i+:8] = l2_byte(line * LINE_BYTES + i);
      return data;
    endfunction

    // SM write accepted
    function int new_write(int warp, bit is_atomic, longint cycle);
      write_rec rec;
      rec              = new();
      rec.wid          = next_wid;
      rec.warp         = warp;
      rec.is_atomic    = is_atomic;
      rec.applied      = 0;
      rec.dropped      = 0;
      rec.gseq         = 0;
      rec.sectors_left = 0;
      rec.accept_cycle = cycle;
      rec.acked_cycle  = -1;
      writes[next_wid] = rec;
      next_wid++;
      return rec.wid;
    endfunction

    function void add_pending(longint unsigned addr, int wid, bit has_value, byte unsigned value);
      pending_t entry;
      entry.wid       = wid;
      entry.has_value = has_value;
      entry.value     = value;
      touch(addr);
      pend[addr].push_back(entry);
      last_write[addr] = wid;
    endfunction

    // Start of one write at L2; all its bytes share one sequence number
    function longint unsigned begin_apply(int wid);
      gseq++;
      if (wid >= 0) begin
        writes[wid].applied = 1;
        writes[wid].gseq    = gseq;
      end
      return gseq;
    endfunction

    // Returns 0 and sets error_text when an SM write reaches L2 out of order
    function bit apply_byte(longint unsigned addr, byte unsigned value, int wid);
      version_t entry;
      touch(addr);
      if (wid >= 0) begin
        if (!pend.exists(addr) || pend[addr].size() == 0) begin
          error_text =
              $sformatf("write %0d reached L2 at byte 0x%0h with nothing pending", wid, addr);
          return 0;
        end
        if (pend[addr][0].wid != wid) begin
          error_text = $sformatf(
              "write %0d reached L2 at byte 0x%0h ahead of older write %0d",
              wid,
              addr,
              pend[addr][0].wid
          );
          return 0;
        end
        void'(pend[addr].pop_front());
      end
      entry.gseq  = gseq;
      entry.value = value;
      entry.wid   = wid;
      history[addr].push_back(entry);
      return 1;
    endfunction

    // Whole-block reset: writes that never reached L2 are gone
    function void drop_pending();
      foreach (writes[wid]) if (!writes[wid].applied) writes[wid].dropped = 1;
      pend.delete();
      last_write.delete();
    endfunction

    // Newest SM write to the byte, from any warp; every later load of the SM
    // must see it or a newer value
    function int own_wid(longint unsigned addr);
      if (!last_write.exists(addr)) return -1;
      return last_write[addr];
    endfunction

    // Whether the write was made by this warp after the load was accepted
    function bit is_future(int wid, int warp, int wid_limit);
      if (wid < 0) return 0;
      return writes[wid].warp == warp && wid >= wid_limit;
    endfunction

    // Legal value of one loaded byte
    function bit legal(longint unsigned addr, byte unsigned value, int warp,
                       longint unsigned base_gseq, int own_write, int wid_limit);
      longint unsigned bound;
      bit              own_pending;
      int              last;
      touch(addr);
      bound       = base_gseq;
      own_pending = 0;
      if (own_write >= 0) begin
        if (writes[own_write].applied) begin
          if (writes[own_write].gseq > bound) bound = writes[own_write].gseq;
        end else if (!writes[own_write].dropped) begin
          own_pending = 1;
        end
      end

      // SM writes still on their way to L2
      if (pend.exists(addr)) begin
        foreach (pend[addr][i]) begin
          if (!pend[addr][i].has_value) continue;
          if (own_pending && pend[addr][i].wid < own_write) continue;
          if (is_future(pend[addr][i].wid, warp, wid_limit)) continue;
          if (pend[addr][i].value == value) return 1;
        end
      end
      if (own_pending) return 0;

      // L2 values from the bound on
      last = history[addr].size() - 1;
      for (int i = last; i >= 0; i--) begin
        if (!is_future(history[addr][i].wid, warp, wid_limit) && history[addr][i].value == value)
          return 1;
        if (history[addr][i].gseq <= bound) break;
      end
      return 0;
    endfunction

    // Oldest legal value, for failure messages
    function string describe(longint unsigned addr, longint unsigned base_gseq, int own_write);
      string text;
      text = $sformatf("L2 now 0x%02h, bound gseq %0d, own write %0d", l2_byte(addr), base_gseq,
                       own_write);
      if (own_write >= 0)
        text = {
          text,
          $sformatf(" (applied %0d at gseq %0d)", writes[own_write].applied, writes[own_write].gseq)
        };
      if (pend.exists(addr)) text = {text, $sformatf(", %0d SM writes pending", pend[addr].size())};
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Atomic reference
  // ---------------------------------------------------------------------------
  function automatic real fp_decode(longint unsigned bits, int exp_w, int man_w);
    int              exp_field;
    longint unsigned man_field;
    real             magnitude;
    bit              sign;
    sign      = bits[exp_w+man_w];
    exp_field = int'((bits >> man_w) & ((64'd1 << exp_w) - 1));
    man_field = bits & ((64'd1 << man_w) - 1);
    if (exp_field == 0) magnitude = real'(man_field) * (2.0 ** (2 - (1 << (exp_w - 1)) - man_w));
    else
      magnitude = (1.0 + real'(man_field) / (2.0 ** man_w)) *
          (2.0 ** (exp_field - ((1 << (exp_w - 1)) - 1)));
    return sign ? -magnitude : magnitude;
  endfunction

  // Round to nearest even into a binary format; NaN and infinity are handled
  // by the caller.
  function automatic longint unsigned fp_encode(real value, int exp_w, int man_w);
    longint unsigned sign;
    real             magnitude;
    real             scaled;
    real             fraction;
    longint unsigned mantissa;
    int              exponent;
    int              bias;
    longint unsigned result;
    bias      = (1 << (exp_w - 1)) - 1;
    sign      = (value < 0.0) ? 64'd1 : 64'd0;
    magnitude = (value < 0.0) ? -value : value;
    if (magnitude == 0.0) return sign << (exp_w + man_w);
    exponent = 0;
    while (magnitude >= 2.0 ** (exponent + 1)) exponent++;
    while (magnitude < 2.0 ** exponent) exponent--;
    if (exponent < 1 - bias) exponent = 1 - bias;
    scaled   = magnitude / (2.0 ** (exponent - man_w));
    mantissa = longint'($floor(scaled));
    fraction = scaled - $floor(scaled);
    if (fraction > 0.5 || (fraction == 0.5 && mantissa[0])) mantissa++;
    if (mantissa >= (64'd2 << man_w)) begin
      mantissa >>= 1;
      exponent++;
    end
    if (exponent > bias) return (sign << (exp_w + man_w)) | (((64'd1 << exp_w) - 1) << man_w);
    if (mantissa < (64'd1 << man_w)) result = mantissa;
    else result = (longint'(exponent + bias) << man_w) | (mantissa & ((64'd1 << man_w) - 1));
    return (sign << (exp_w + man_w)) | result;
  endfunction

  function automatic longint unsigned fp_add(longint unsigned a, longint unsigned b, int exp_w,
                                             int man_w);
    longint unsigned exp_ones;
    bit a_special;
    bit b_special;
    exp_ones  = (64'd1 << exp_w) - 1;
    a_special = ((a >> man_w) & exp_ones) == exp_ones;
    b_special = ((b >> man_w) & exp_ones) == exp_ones;
    if (a_special || b_special) begin
      // canonical quiet NaN for any NaN input or inf - inf
      if ((a_special && (a & ((64'd1 << man_w) - 1)) != 0) ||
          (b_special && (b & ((64'd1 << man_w) - 1)) != 0) ||
          (a_special && b_special && a[exp_w+man_w] != b[exp_w+man_w]))
        return (exp_ones << man_w) | (64'd1 << (man_w - 1));
      return a_special ? a : b;
    end
    return fp_encode(fp_decode(a, exp_w, man_w) + fp_decode(b, exp_w, man_w), exp_w, man_w);
  endfunction

  // New value of the word after an atomic; old and result are zero-extended
  function automatic logic [63:0] amo_apply(amo_op_e op, bit is_64, logic [63:0] old_value,
                                            logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    logic signed [63:0] a_signed;
    logic signed [63:0] b_signed;
    mask     = is_64 ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
    a        = old_value & mask;
    b        = operand & mask;
    a_signed = is_64 ? $signed(a) : $signed({{32{a[31]}}, a[31:0]});
    b_signed = is_64 ? $signed(b) : $signed({{32{b[31]}}, b[31:0]});
    case (op)
      AMO_ADD:    result = a + b;
      AMO_SMIN:   result = (a_signed < b_signed) ? a : b;
      AMO_SMAX:   result = (a_signed > b_signed) ? a : b;
      AMO_UMIN:   result = (a < b) ? a : b;
      AMO_UMAX:   result = (a > b) ? a : b;
      AMO_AND:    result = a & b;
      AMO_OR:     result = a | b;
      AMO_XOR:    result = a ^ b;
      AMO_EXCH:   result = b;
      AMO_CAS:    result = (a == (compare & mask)) ? b : a;
      AMO_FADD32: result = fp_add(a, b, 8, 23);
      AMO_FADD16X2: begin
        result[15:0]  = 16'(fp_add({48'd0, a[15:0]}, {48'd0, b[15:0]}, 5, 10));
        result[31:16] = 16'(fp_add({48'd0, a[31:16]}, {48'd0, b[31:16]}, 5, 10));
        result[63:32] = '0;
      end
      default:    result = a;
    endcase
    return result & mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Flits the L1 must send for accepted writes
  // ---------------------------------------------------------------------------
  typedef struct {
    int                      wid;
    logic [SECTOR_BYTES-1:0] byte_mask;
    logic [SECTOR_W-1:0]     data;
  } exp_store_t;

  typedef struct {
    int                      wid;
    logic [NUM_SECTOR-1:0]   sector_mask;
    logic [SECTOR_BYTES-1:0] byte_mask;
    amo_op_e                 amo_op;
    bit                      amo_64;
    logic [63:0]             operand;
    logic [63:0]             compare;
  } exp_amo_t;

  // ---------------------------------------------------------------------------
  // Closing line
  // ---------------------------------------------------------------------------
  string test_name = "unknown";
  bit test_over = 0;

  function automatic void test_fail(string why);
    if (test_over) return;
    test_over = 1;
    $display("TEST FAILED %s: %s", test_name, why);
    $finish;
  endfunction

  function automatic void test_pass();
    if (test_over) return;
    test_over = 1;
    $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

endpackage
