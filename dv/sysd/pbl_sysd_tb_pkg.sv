// =============================================================================
// pbl_sysd_tb_pkg.sv
// Host port bench state and AXI reference model
// =============================================================================

package pbl_sysd_tb_pkg;
  import pbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Time and errors
  // ---------------------------------------------------------------------------
  longint cycle;
  int error_count;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // One AXI burst as the tests describe it
  // ---------------------------------------------------------------------------
  typedef struct {
    int         id;
    longint     addr;
    int         len;
    int         size;
    logic [1:0] burst;
    bit         lock;
  } ax_t;

  // ---------------------------------------------------------------------------
  // Memory images: the expected one and the one behind the crossbar model
  // ---------------------------------------------------------------------------
  byte unsigned ref_mem[longint];
  byte unsigned l2_mem[longint];
  bit poison[longint];

  // Untouched memory reads as the shared memory model's default
  function automatic byte unsigned init_byte(longint addr);
    return pbl_tb_pkg::mem_default(addr);
  endfunction

  function automatic byte unsigned ref_read(longint addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : init_byte(addr);
  endfunction

  function automatic byte unsigned l2_read(longint addr);
    return l2_mem.exists(addr) ? l2_mem[addr] : init_byte(addr);
  endfunction

  function automatic bit is_poisoned(longint addr);
    return poison.exists(addr / SECTOR_BYTES);
  endfunction

  // Sectors to check for unacknowledged stores when a B arrives, filled by
  // the master and drained by a model that sees the stores
  bit ack_check_on;
  longint ack_check_q[$];

  // ---------------------------------------------------------------------------
  // AXI4 beat addresses and byte lanes, after the pseudo-code of the
  // protocol specification (Number_Bytes, Aligned_Address, Wrap_Boundary)
  // ---------------------------------------------------------------------------
  localparam int DBB = AXI_DATA_W / 8;

  function automatic longint axi_beat_addr(longint start, int size, int len, logic [1:0] burst,
                                           int n);
    longint number_bytes;
    longint burst_length;
    longint aligned;
    longint wrap_boundary;
    longint address;
    number_bytes = longint'(1) << size;
    burst_length = len + 1;
    aligned      = (start / number_bytes) * number_bytes;
    if (burst == AXI_BURST_FIXED || n == 0) return start;
    if (burst == AXI_BURST_WRAP) begin
      wrap_boundary = (start / (number_bytes * burst_length)) * (number_bytes * burst_length);
      address       = aligned + n * number_bytes;
      while (address >= wrap_boundary + number_bytes * burst_length)
      address -= number_bytes * burst_length;
      return address;
    end
    return aligned + n * number_bytes;
  endfunction

  // Lanes carrying data of beat n, as a 32-bit mask
  function automatic logic [DBB-1:0] axi_beat_lanes(longint start, int size, int len,
                                                    logic [1:0] burst, int n);
    longint number_bytes;
    longint address;
    longint aligned;
    int lower;
    int upper;
    logic [DBB-1:0] lanes;
    number_bytes = longint'(1) << size;
    address      = axi_beat_addr(start, size, len, burst, n);
    aligned      = (address / number_bytes) * number_bytes;
    lower        = int'(address - (address / DBB) * DBB);
    upper        = int'(aligned + number_bytes - 1 - (address / DBB) * DBB);
    lanes        = '0;
    for (int lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

endpackage
