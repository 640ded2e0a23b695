==========================
L2 Slice Back End
==========================

1. Design
=========

The back end of an L2 slice (``pbl_l2_back``) holds the slice's data, runs
the atomic operations, keeps evicted lines until memory has them and drives
the slice's AXI4 memory port. The tag pipeline drives it from stage T4 with
bank commands, write-back allocations and direct responses, and from the
MSHRs with memory reads. The back end returns response flits to the
crossbar and one fill pulse per fetched sector to the MSHRs.

The back end is built from the modules below, listed in compile order.

=========================  ===============================================
Module                     Function
=========================  ===============================================
``pbl_l2_data_pkg``        Internal types and sizes (package)
``pbl_l2_atomic_fadd``     Three-stage IEEE 754 adder, fp32 or fp16
``pbl_l2_atomic``          Atomic ALU, one per bank
``pbl_l2_data_rbuf``       Header FIFO with payloads in RAM
``pbl_l2_data_bank``       One sector bank with its command queue
``pbl_l2_data_rsp``        Response merge to the crossbar
``pbl_l2_data``            Four banks and the fill pulse merge
``pbl_l2_wbb``             Write-back buffer and pending-write table
``pbl_l2_mem_axi``         AXI4 memory master
``pbl_l2_sys``             System-port engine, variant I only
``pbl_l2_back``            Back-end wrapper
=========================  ===============================================

In variant I the back end also sends host-coherent reads, write-throughs and
atomics to the system port, merges their fill beats with those of the memory
port and their completions with the bank fill pulses, as described in
:doc:`sys_i`.

2. Interface
============

The ports of ``pbl_l2_back`` are listed below. Types are those of
``pbl_pkg``. All ports are synchronous to ``i_clk``.

=============================  =====  ==================================================
Port                           Dir    Description
=============================  =====  ==================================================
``i_bank_valid[b]``            in     Bank command for bank ``b`` (sector ``b``)
``i_bank_cmd[b]``              in     ``bank_cmd_t``
``o_bank_afull[b]``            out    Queue ``b`` is almost full or a fill waits (3.2, 3.3)
``o_bank_issue[b]``            out    A T4 command left queue ``b`` in the last cycle
``i_drsp_valid``               in     Direct response flit
``i_drsp``                     in     ``xrsp_flit_t``
``o_drsp_afull``               out    Direct response buffer (8) has four or fewer free
``i_wb_alloc_valid``           in     Write-back allocation
``i_wb_alloc``                 in     ``wb_alloc_t`` (line, dirty sectors, bucket)
``o_wb_alloc_idx``             out    Entry the next allocation takes
``o_wb_free_cnt``              out    Allocations that can be taken (0 to 16)
``i_pw_line[k]``               in     Lookup line (k = 0 for T1, k = 1 for T3)
``o_pw_hit[k]``                out    Line has a write-back or pending write
``o_pw_release``               out    A pending write ended in the last cycle
``i_mrd_valid``                in     Memory read request
``i_mrd``                      in     ``mem_rd_t``
``o_mrd_ready``                out    Memory read accepted
``o_fill_valid``               out    One sector of a memory read is complete
``o_fill``                     out    ``fill_done_t`` (MSHR, sector, error)
``o_rd_done_valid[e]``         out    The last beat of a read was accepted (e = 0 for
                                      the memory port, 1 for the system port)
``o_rd_done_mshr[e]``          out    MSHR of that read
``o_rsp_valid``                out    Response flit to the crossbar
``o_rsp_flit``                 out    ``xrsp_flit_t``
``i_rsp_ready``                in     Crossbar accepts the flit
``o_mem_*``, ``i_mem_*``       both   AXI4 256-bit master (section 7)
``o_bucket_busy[n]``           out    Bucket ``n`` has a write-back or pending write
``o_evt``                      out    ECC and memory error events (section 8)
=============================  =====  ==================================================

3. Data Banks
=============

3.1 Array
---------

Bank ``b`` holds sector ``b`` of every line of the slice. A row is
addressed by ``{set, way}`` and holds four granules, one per 64-bit word.
Each granule contains the word, the eight byte-dirty bits of that word and
eight SECDED check bits computed over both, so the byte-dirty mask is
protected with the data. The array is single-ported (``pbl_sram_sp``) and
written per granule.

=================  ========================================
Quantity           Value
=================  ========================================
Rows per bank      SLICE_SETS x 16
Row width          320 bits (4 granules of 80 bits)
Granule            check[7:0], dirty[7:0], data[63:0]
Check code         extended Hamming over 72 bits
=================  ========================================

3.2 Command Queue
-----------------

Each bank has an in-order command queue of 16 entries, with the headers in
flops. A push from T4 is always accepted, because ``o_bank_afull[b]`` is
asserted while four or fewer entries are free and T0 issues nothing that
needs a bank while any bank is almost full.

Memory fills enter the same queue. A fetched sector is first placed in the
bank's fill buffer (eight sectors), and it is moved into the queue only
while at least five entries remain free after it and any push from T4 in
the same cycle, so the reserve that T4 relies on is never used by a fill.
While a fill waits and fewer than seven entries are free, ``o_bank_afull[b]`` is also
asserted. T0 then stops, the queue drains and the fill enters, so a
continuous stream of T4 commands cannot starve fills, and fills never block
T4 pushes.

3.3 Payload RAM
---------------

The write data of queued writes and atomics and the sectors of the fill
buffer are kept in one payload RAM per bank, of 24 rows of 256 bits with
one read port and one write port (``pbl_sram_2p``). The table gives its
rows.

==========  ===============================  ==================================
Rows        Content                          Written by
==========  ===============================  ==================================
n           Write data of queue entry n      T4 push of BANK_WRITE or
            (n = 0 to 15)                    BANK_ATOMIC
16 + n      Fill buffer entry n              Fill beat, directly or from the
            (n = 0 to 7)                     fill stage
==========  ===============================  ==================================

A bank issues at most one command per cycle. The row of the command at the
head of the queue is read in every cycle and taken when the command
issues, so one read port serves both kinds. A T4 push with
write data and an arriving fill sector can need the write port in the same
cycle. The T4 data is then written, and the fill sector waits in a
two-entry fill stage. Staged sectors are written in arrival order, one in
each later cycle without T4 write data, before any newly arriving sector.
A fill sector is offered to the queue only once it is in the RAM, so a
fill never issues ahead of its data.

Two rules bound the stage:

* The fill room that the memory and system ports check one cycle before
  a beat lands requires two free fill buffer entries and room in the
  stage for the sector landing now and the next one, should both meet T4
  write data. With an empty stage, sectors for one bank can land in
  every cycle.
* When T4 write data keeps a staged sector off the port, ``o_bank_afull[b]``
  is asserted in the next cycle. T0 stops, and the stage drains within
  the commands already in T1 to T4.

A staged sector adds the cycles it waits to the fill latencies of
section 3.5.

3.4 Commands
------------

A command is taken from the head of the queue when its array port slot, its
result buffer space and its data hazards allow (section 4). The table gives
the array access and the result of each command. The byte-dirty mask stored
with a sector is used only when the command says it is valid
(``dirty_valid``), and is otherwise treated as zero.

=======================  ====================  ==========================================
Command                  Array access          Result
=======================  ====================  ==========================================
BANK_READ                read                  XRSP_DATA flit with the corrected sector
BANK_WRITE, all bytes    write                 mask = all ones, XRSP_ACK
BANK_WRITE,              write                 written bytes, zero elsewhere,
sector_valid = 0                               mask = byte_mask, XRSP_ACK
BANK_WRITE, partial      read, merge, write    mask = byte_mask or (old mask or
                                               byte_mask) when dirty_valid, XRSP_ACK
BANK_EVICT               read                  sector and mask into write-back
                                               entry ``wbb_idx``, no response
BANK_ATOMIC              read, ALU, write      new word and its dirty bytes set,
                                               XRSP_ATOMIC with the old value
BANK_ATOMIC,             ALU, write            old value taken as zero, whole sector
sector_valid = 0                               written, mask = byte_mask
fill, dirty bit 0        write                 whole sector, mask cleared
fill, dirty bit 1        read, merge, write    only bytes not dirty written, mask kept
fill with error          none                  nothing written
=======================  ====================  ==========================================

A partial write with ``dirty_valid = 0`` and an atomic with
``dirty_valid = 0`` rewrite all four granules of the row, because the stored
masks of the other words are stale and must be cleared. With
``dirty_valid = 1`` only the touched words are written.

The response header is the ``rsp`` field of the command, with ``err`` set to
ERR_DATA when the command found an uncorrectable word (section 9). For an
atomic, ``data[63:0]`` holds the old value, zero-extended for 32-bit
operations, and the rest of the payload is zero. A BANK_WRITE flit payload
is zero.

3.5 Pipeline and Latency
------------------------

A command issues at stage 0 and accesses the array at stage 1. The word
check and correction take stage 2, and results, merges and the atomic
operands are formed at stage 3. Merged rows are written back at stage 6,
the same stage at which atomic results are written, so every
read-modify-write holds the array port twice and costs one issue slot. The
latencies below are counted in cycles with no stall.

=====================================================  ========
Path                                                   Cycles
=====================================================  ========
``i_bank_valid`` to ``o_rsp_valid`` (idle slice)        7
R handshake to the fill written (clean sector)          5
R handshake to ``o_fill_valid``                         9
Issue to array write of a read-modify-write             6
=====================================================  ========

Each bank issues at most one command per cycle and has a result buffer of
eight flits. A command that produces a flit issues only when the buffer has
room for it and for every flit already in the pipeline, so the crossbar can
stall the back end but no result is ever dropped. Fill completions wait in a
four-entry buffer per bank, and one ``o_fill`` pulse leaves per cycle,
chosen round-robin over the banks.

4. Ordering
===========

The back end keeps the order below. Anything not listed is unordered.

* Commands of one bank issue in push order. Fills take their place in that
  order when they enter the queue.
* A command that touches a word on which an earlier read-modify-write or
  atomic has not yet written waits at the head of the queue, and every
  command behind it waits too. A command that touches only other words, or
  another row, issues while the earlier write is still pending, so it
  passes that write.
* An integer atomic whose only pending overlap is an integer atomic on the
  same 64-bit word, issued exactly two cycles earlier (and that atomic's own
  chain), takes the older result from the ALU, so a same-word integer
  stream runs at one atomic per two cycles. A floating-point atomic, and any
  other command on the word, waits until the earlier write is done, which
  gives one operation per six cycles on one word.
* Flits of one bank reach ``o_rsp_flit`` in issue order. Flits of different
  banks and direct responses are merged round-robin and may overtake one
  another.
* ``o_fill`` for a sector is pulsed after its data is in the queue ahead of
  any later command, so a target replayed after the pulse reads the filled
  data.

5. Atomics
==========

The atomic unit takes its operands at stage 3 and writes the new value at
stage 6. The integer part has two stages, and the floating-point adders
have three. The operand is ``wdata[63:0]`` and the CAS compare value is
``wdata[127:64]``. A 32-bit operation uses the half of the 64-bit word that
``byte_mask`` selects, and leaves the other half unchanged. The operations
are listed below.

================  =======  ==================================================
Operation         Widths   New value
================  =======  ==================================================
AMO_ADD           32, 64   old + operand, wrapping
AMO_SMIN/SMAX     32, 64   signed minimum or maximum
AMO_UMIN/UMAX     32, 64   unsigned minimum or maximum
AMO_AND/OR/XOR    32, 64   bitwise
AMO_EXCH          32, 64   operand
AMO_CAS           32, 64   operand if old equals compare, else old
AMO_FADD32        32       IEEE 754 binary32 sum
AMO_FADD16X2      32       two independent binary16 sums, one per half
================  =======  ==================================================

Floating-point sums are rounded to nearest, ties to even. Denormal inputs
and results are handled as IEEE 754 specifies, with no flush to zero. A sum
that overflows becomes infinity of the proper sign. Any NaN input, or the
sum of opposite infinities, gives the canonical quiet NaN (0x7FC00000 for
binary32, 0x7E00 for each binary16 lane). An exact zero from operands of
opposite sign is +0. No exception flags are kept.

6. Write-Back Buffer and Pending Writes
=======================================

A write-back allocation takes one of 16 write-back entries and one of 64
pending-write entries in the same cycle. The write-back entry holds the
line's evicted sectors and their byte-dirty masks until the last W beat of
its burst is accepted. The pending-write entry holds the line address and
bucket until the B response. ``o_wb_free_cnt`` reports the smaller of the
two free counts, and ``o_wb_alloc_idx`` names the lowest free write-back
entry. The pending-write entry that an allocation takes is chosen one cycle
ahead, so an entry released by a B response can be taken again, and is
counted as free, from the second cycle after the handshake.

The BANK_EVICT commands of an allocation carry its ``wbb_idx``. When every
sector in the allocation's ``sector_mask`` has arrived, the entry is chosen
round-robin among complete entries and copied into a one-entry request
register, from which the memory port takes it. A new entry is chosen in the
cycle in which the register is empty or taken, so one write-back can leave
per cycle.

``o_pw_hit[k]`` compares ``i_pw_line[k]`` with every valid pending-write
entry in the same cycle, and so covers the write-back entries as well. An
entry is visible from the cycle after its allocation, and is gone in the
cycle after its B handshake, when ``o_pw_release`` is asserted for one
cycle. ``o_bucket_busy[n]`` is set in the same cycles for the bucket of
every valid entry.

7. Memory Port
==============

7.1 Bursts
----------

Every transfer is an INCR burst with AxSIZE = 5 (32 bytes) on the 256-bit
data bus, within one 128-byte line. The fields at the AXI pins are given
below.

=====  ==================================  ==========================================
Chan   Field                               Value
=====  ==================================  ==========================================
AR     ARID                                MSHR index of the read (0 to 95)
AR     ARADDR                              line, lowest sector in ``sector_mask``
AR     ARLEN                               highest sector minus lowest sector
AW     AWID                                pending-write entry (0 to 63)
AW     AWADDR                              line, lowest sector in the write-back
AW     AWLEN                               highest sector minus lowest sector
W      WDATA, WSTRB                        sector data and its byte-dirty mask
W      WDATA, WSTRB (sector not evicted)   zero, zero
=====  ==================================  ==========================================

A read fetches every sector between the lowest and highest requested
sectors. Beats of sectors that were not requested are accepted and dropped.
An MSHR can have up to four reads outstanding, its first read and the reads
that widen it, all with its index as ARID. Their sector masks never
overlap. Memory returns reads of one ID in AR order, so the port keeps, per
ID, a queue of up to four sector masks in AR order and the beat position in
the oldest. The read table keeps the line and row of each ID, written by the
first read only, and the dirty mask per sector, so a widening read never
overwrites the dirty bits of an earlier read still in flight.
``o_rd_done_valid[0]`` is asserted one cycle after the last beat of a read
leaves the R buffer (section 7.2), which is at least two cycles before the
``o_fill`` pulse of that beat, so the MSHR has counted the read done before
it sees its last sector arrive. ``o_rd_done_valid[1]`` does the same for a ReadOnce, one
cycle after its last beat leaves the return rows of the system-port engine.
A strobe is set only for a byte that was written in the slice, so no
other byte reaches memory.

7.2 Channel Behaviour
---------------------

The memory may stall any channel, answer reads and writes in any order the
protocol allows, and interleave R beats of different IDs. The rules seen at
the pins are these:

* AR and AW are offered from two-entry buffers, and ARVALID, AWVALID and
  WVALID stay asserted until their handshakes.
* The W beats of a write-back follow its AW handshake, and bursts send
  their W beats in AW order.
* BREADY is always high outside reset.
* RREADY is low while the two-entry R buffer is full and high otherwise, so
  it depends on no beat and may be high before RVALID. A beat leaves the
  buffer when its target bank has two free fill buffer entries and room in
  its fill stage (section 3.3). A beat that is dropped leaves at once.
* Reads outstanding are limited by the MSHRs (96 IDs, up to four reads per
  ID, one per sector), writes by the pending-write table (64, one per ID).

The read path keeps no per-read state machine, only a mask queue and a beat
position per ID.
The slice testbench streams whole-line loads of distinct missing lines, one
per MSHR, at a fixed memory latency. The port accepted 1.000 R beats per
cycle (32 bytes per clock) at 300 cycles and 0.994 at 150 cycles. At 400
cycles the 96 MSHRs bound it to 0.882, because one line per 4 cycles would
need 100 reads outstanding (``stream_bw`` in ``dv/l2``, ``make test``).

An R beat with SLVERR or DECERR completes its sector with ``o_fill.err``
set and writes nothing into the bank.

8. Status Outputs
=================

``o_bucket_busy`` is described in section 6. ``o_evt`` carries one-cycle
pulses, listed below. Fields not listed are driven to zero by the back end.

==================  ==================================================
Field               Meaning
==================  ==================================================
``data_corr``       A command corrected a single-bit error
``data_uncorr``     A command found an uncorrectable word
``ecc_addr``        Byte address of the first failing word
``ecc_syndrome``    Syndrome of that word
``mem_rd_err``      An R beat of a requested sector had SLVERR or DECERR
``mem_wr_err``      A B response had SLVERR or DECERR
``mem_err_addr``    Sector address of the read, or line address of the write
==================  ==================================================

When several banks report in one cycle, the event bits are merged and the
address and syndrome are those of the lowest bank. When a read and a write
error coincide, ``mem_err_addr`` holds the write's address.

9. Errors
=========

The table gives the action taken for each error.

=========================================  ===============================================
Error                                      Action
=========================================  ===============================================
Single-bit error in a word read            corrected in the result, counted with
                                           ``data_corr``, not written back by itself
Uncorrectable word in a BANK_READ          flit with ERR_DATA, ``data_uncorr``
Uncorrectable word in a BANK_WRITE         ERR_DATA on the ACK, the word keeps its bad
                                           check bits unless all eight bytes are written
Uncorrectable word in a BANK_ATOMIC        ERR_DATA, nothing written, and an atomic that
                                           took its old value from it also answers ERR_DATA
Uncorrectable word in a BANK_EVICT         written back as read, ``data_uncorr``
Uncorrectable word in a dirty fill         that word is not written
R beat with SLVERR or DECERR               ``o_fill.err``, nothing written, ``mem_rd_err``
B with SLVERR or DECERR                    ``mem_wr_err``, the pending write still ends
=========================================  ===============================================

10. Reset
=========

``i_rst_n`` is synchronous and active low. It clears every queue, buffer,
pending-write entry, MSHR read state and valid bit. RAM contents are not
reset and need no initialization, since a sector is never read before it is
written (``sector_valid`` decides). In every cycle in which ``i_rst_n`` is
low, the first included, the memory port drives AWVALID, WVALID and ARVALID
low (each is ANDed with ``i_rst_n``) and RREADY and BREADY low, and
``o_mrd_ready`` is low. Transfers in flight at reset are abandoned, so the
memory model must be reset together with the slice. The first command may
be pushed in the first cycle after reset.

11. Verification Status
=======================

The back end is verified through the slice testbench (dv/l2), whose tests
and expected values are written from this section and the back-end
contract. The floating-point adders were also compared on their own with
Berkeley SoftFloat (round to nearest even, canonical NaN) on 120,000
binary32 and binary16 operand pairs, weighted towards zeros, denormals,
infinities, NaNs, overflow and cancellation, and on every pair in
``dv/tests/cases/amo_fp_vectors.txt``, with no mismatch. Timing at 533 MHz
has not been run.

Several reads per ID need a memory model that accepts up to four reads on
one ID and returns them in AR order. The top-level memory model does so. The
model of the slice testbench accepts one read per ID, so the ``dv/l2``
figures above come from a run with that model extended to four reads per
ID, which the slice testbench does not contain yet.
