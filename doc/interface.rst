=====================================
Poblano-L2 Interface Specification
=====================================

This document specifies what is seen at the ports and registers of ``pbl_top_d``
and ``pbl_top_i``. It is written so that a testbench can be built from it alone.
Types and widths are those of ``pbl_pkg``; a field named here is a field of the
package structure with the same name.

1. Clock, reset and build parameters
====================================

The block has one clock ``i_clk`` (533 MHz target) and one synchronous
active-low reset ``i_rst_n``. There is no second clock domain inside the block,
so a reset of ``i_rst_n`` resets everything. The host port is synchronous to
``i_clk``; the clock crossing to the host fabric lives outside the block.

While ``i_rst_n`` is low no port accepts a transfer, and memory-port and
system-port outputs are idle (every valid low). After reset each L1 and each L2
slice clears its tag array by an init walk. ``o_sm_req_ready`` of an SM stays
low until that SM's L1 walk has ended, 128 cycles after reset. A slice accepts
crossbar flits into its input queues during its walk (``SLICE_SETS`` cycles)
but performs none until the walk ends, so early requests are delayed, never
lost. ``STATUS[0]`` rises when every walk has ended. The first request
presented in the cycle after ``o_sm_req_ready`` rises is accepted and answered
normally. Note that in the first cycle of a synchronous reset the outputs still
show the state from before the edge.

The top parameters below select the build.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Full build
     - Reduced layout build
     - Meaning
   * - ``NUM_SM``
     - 16
     - 4
     - SM ports
   * - ``NUM_SLICE``
     - 16
     - 4
     - L2 slices and memory ports
   * - ``SLICE_SETS``
     - 256
     - 64
     - Sets per slice (16 ways of 128 B lines)

The variant is fixed by the top module: ``pbl_top_d`` (AXI4 slave system port)
or ``pbl_top_i`` (ACE5-Lite master system port).

2. SM port
==========

2.1 Signals
-----------

Each SM has one request channel, one response channel, a shared-memory SRAM
port and an idle handshake. All signals are packed arrays indexed by SM number.

.. list-table:: SM port signals
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Description
   * - ``i_sm_req_valid``, ``o_sm_req_ready``
     - in, out
     - 1
     - Request handshake; a request is accepted when both are high
   * - ``i_sm_req``
     - in
     - ``sm_req_t``
     - Coalesced warp request
   * - ``o_sm_rsp_valid``, ``i_sm_rsp_ready``
     - out, in
     - 1
     - Response handshake
   * - ``o_sm_rsp``
     - out
     - ``sm_rsp_t``
     - Response
   * - ``i_smem_en``
     - in
     - 1
     - Shared-memory access this cycle
   * - ``i_smem_we``
     - in
     - 4
     - Write enable per 32 B sector of the 128 B row
   * - ``i_smem_addr``
     - in
     - 10
     - Row: ``{way[2:0], set[6:0]}``
   * - ``i_smem_wdata``, ``o_smem_rdata``
     - in, out
     - 1024
     - Row data
   * - ``o_sm_idle_req``, ``i_sm_idle_ack``
     - out, in
     - 1
     - Idle request and acknowledge for reconfiguration

2.2 Requests
------------

A request is one coalesced warp operation on one 128 B line. The fields used by
each operation are listed below; fields not listed are ignored.

.. list-table:: Request fields by operation
   :header-rows: 1

   * - ``op``
     - Fields
     - Rules
   * - ``SM_LOAD``
     - ``warp``, ``tag``, ``scope``, ``hc``, ``addr``, ``sector_mask``
     - ``addr[6:0]`` is ignored. ``sector_mask`` must be non-zero.
   * - ``SM_STORE``
     - ``warp``, ``tag``, ``scope``, ``hc``, ``addr``, ``byte_mask``, ``data``
     - ``addr[6:0]`` is ignored. Byte ``i`` of the line is ``data[8i+7:8i]``
       and is written when ``byte_mask[i]`` is set. ``byte_mask`` must be
       non-zero.
   * - ``SM_ATOMIC``
     - ``warp``, ``tag``, ``scope``, ``hc``, ``addr``, ``amo_op``,
       ``amo_64``, ``amo_operand``, ``amo_compare``
     - ``addr`` is the byte address of the word and must be aligned to 8 bytes
       when ``amo_64`` is set and to 4 bytes otherwise. ``AMO_FADD32`` and
       ``AMO_FADD16X2`` are 32-bit only. ``amo_op`` values above
       ``AMO_FADD16X2`` are malformed. 32-bit operands sit in bits 31:0.
   * - ``SM_FENCE``
     - ``warp``, ``tag``, ``scope``, ``fence``
     - ``fence`` selects acquire or release.

A request that breaks a rule in the table, or whose ``scope`` is 3, is
malformed. It is answered with ``err = ERR_MALFORMED`` and has no other effect.

2.3 Responses
-------------

Every accepted request gets exactly one response, carrying the request's
``op``, ``warp`` and ``tag``. Responses may leave in any order, both across
warps and within a warp, except where section 3.2 orders a fence after earlier
requests. The SM may hold ``i_sm_rsp_ready`` low, and the L1 then stalls, so it
should do so only briefly. ``o_sm_req_ready`` may depend combinationally on
``i_sm_req`` and ``i_sm_rsp_ready``, as the valid/ready rules allow, so the SM
must not make ``i_sm_req_valid`` depend on ``o_sm_req_ready``.

.. list-table:: Response contents
   :header-rows: 1

   * - ``op``
     - ``data``
     - ``err``
   * - ``SM_LOAD``
     - The requested sectors at their line positions; other bytes are zero
     - ``ERR_DATA`` if any requested sector had an uncorrectable ECC error or a
       memory read error; the data of such a sector is undefined
   * - ``SM_STORE``
     - Zero. Sent once L2 has acknowledged every written sector.
     - ``ERR_MALFORMED``, or ``ERR_DATA`` when L2 reported an uncorrectable
       error while merging a sector
   * - ``SM_ATOMIC``
     - The old value in bits 63:0 (32-bit results zero-extended)
     - ``ERR_DATA`` on an uncorrectable error in the word
   * - ``SM_FENCE``
     - Zero. Sent when the fence completes (section 4).
     - ``ERR_NONE`` or ``ERR_MALFORMED``

2.4 Shared-memory port
----------------------

Ways 0 to N-1 of the L1 data array belong to the shared-memory port, where N is
0, 2, 4 or 6 for carveout codes 0 to 3 (register ``CARVEOUT``). The port reads
or writes one 128 B row per cycle with no arbitration against the cache. A read
(``i_smem_en`` high, ``i_smem_we`` zero) in cycle t returns the row on
``o_smem_rdata`` in cycle t+2. A write stores the sectors whose ``i_smem_we`` bit is set. An
access to a way outside the carveout is ignored and reads as zero. The contents
of carveout ways are not initialised by reset.

A carveout change is made while the SM is idle. Lines in ways that move between
the cache and the shared memory are invalidated, and the shared-memory contents
of a way that leaves the carveout are lost.

3. Memory model
===============

3.1 Scopes and visibility
-------------------------

Stores are write-through. A store is visible to every later CTA-scope load of
the same SM once it has passed the L1 ordering point, and to every load of any
SM once L2 has acknowledged it. L2 is the point of coherence for the device
(and, in D, for host traffic). Loads and stores of one SM to one address are
performed in the order the SM issued them.

A CTA-scope load may hit in the L1. A GPU- or SYS-scope load never hits in the
L1: it invalidates the L1 sectors it reads and fetches them from L2, so a warp
that polls a flag with GPU-scope loads sees another SM's acknowledged store
without an acquire.

Atomics are performed in L2 (far atomics) and invalidate the touched L1 sector.

3.2 Fences
----------

The table gives the completion rule of each fence. "Earlier" means accepted
before the fence from the same warp.

.. list-table:: Fence completion
   :header-rows: 1

   * - Fence
     - Completes when
   * - CTA acquire
     - The warp's earlier loads and atomics are answered
   * - CTA release
     - The warp's earlier loads and atomics are answered and its earlier stores
       have passed the L1 ordering point
   * - GPU acquire
     - The warp's earlier loads and atomics are answered, and then the L1 has
       invalidated every line (epoch bump). At most 4 cycles after the later of
       acceptance and the answer to the warp's last earlier load or atomic.
   * - GPU release
     - The warp's earlier loads and atomics are answered and every store of the
       SM (any warp) accepted before the release is acknowledged by L2. At most
       10 cycles after the last of those acknowledgements.
   * - SYS acquire (D)
     - As GPU acquire
   * - SYS acquire (I)
     - The warp's earlier loads and atomics are answered, every slice has
       invalidated its host-coherent lines, and then the L1 has invalidated
       every line
   * - SYS release
     - As GPU release, in both variants

A release followed by an acquire in one warp orders every earlier store of the
warp before every later load, because the release waits for L2 to acknowledge
the stores and the acquire then invalidates the L1. The 10-cycle release bound
counts from the cycle in which the last acknowledgement reaches the L1; the
response to the acknowledged store itself is sent no earlier than that cycle,
so a release may be answered before it. A warp issues no request after a fence
until the fence has been answered; the
L1 does not hold such requests back. A release is cumulative: a store by
another warp of the same SM that this warp has read is ordered before the
release. For fence purposes a malformed load or atomic counts as an earlier
load, and a malformed store or fence counts as nothing. The latency bounds hold
for one fence becoming ready in a cycle; fences that become ready in the same
cycle are answered one per cycle, GPU and SYS acquires first, then the oldest. An acquire's reference point is the later of
its acceptance and the answer to the warp's last earlier load or atomic. Every
load that the warp issues after the acquire's response returns the value that
L2 held at that point, or a later one. The legal values of a load follow
from these rules, the per-address order of stores at L2, and happens-before through
a release and a matching-scope acquire that reads the released value.

3.3 Same address or resource
----------------------------

The table states the outcome wherever requests can meet on one address or one
resource.

.. list-table:: Outcomes of requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Two stores of one SM to one byte
     - Performed in issue order; the later value remains
   * - Stores of two SMs to one byte
     - Order is free; L2 picks one order and every SM observes that order
   * - Load of one SM after its own store to the same byte
     - Returns the store's value or a later one
   * - Store and load of different SMs to one byte, no fence
     - Order is free; the load returns the old or the new value
   * - Two atomics to one word
     - Performed one after the other in L2; no update is lost
   * - Atomic and store to one word
     - Performed in L2 arrival order; the atomic's old value reflects every
       store performed before it
   * - Atomic then load of one word, same SM
     - The load returns the atomic's result or a later value
   * - Store that covers part of a sector, then a read miss on the line
     - The read returns the stored bytes merged with memory
   * - Host write (D) to a line with partial dirty bytes in L2
     - Merged byte by byte; the later write wins per byte
   * - Fill returning after an acquire
     - Not installed in the L1; the waiting loads are answered from it
   * - Requests to a bucket that is migrating
     - Held and released in order after the move; none is lost or duplicated
   * - Shared-memory access beside a cache access
     - No interaction; both proceed in the same cycle

4. Memory ports
===============

Each slice has one AXI4 master with 256-bit data, reaching all of device
memory. Only the signals below are present; a fabric that needs others ties
them to their AXI defaults (for example ``AxCACHE = 0``).

.. list-table:: Memory port signals (per slice)
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``o_mem_awvalid``, ``i_mem_awready``, ``o_mem_awid`` (8), ``o_mem_awaddr`` (40),
       ``o_mem_awlen``, ``o_mem_awsize``, ``o_mem_awburst``
   * - W
     - ``o_mem_wvalid``, ``i_mem_wready``, ``o_mem_wdata`` (256), ``o_mem_wstrb`` (32),
       ``o_mem_wlast``
   * - B
     - ``i_mem_bvalid``, ``o_mem_bready``, ``i_mem_bid``, ``i_mem_bresp``
   * - AR
     - ``o_mem_arvalid``, ``i_mem_arready``, ``o_mem_arid``, ``o_mem_araddr``,
       ``o_mem_arlen``, ``o_mem_arsize``, ``o_mem_arburst``
   * - R
     - ``i_mem_rvalid``, ``o_mem_rready``, ``i_mem_rid``, ``i_mem_rdata``,
       ``i_mem_rresp``, ``i_mem_rlast``

Every burst is INCR with 32 B beats (``AxSIZE = 5``) inside one 128 B line, so
``AxLEN`` is at most 3. A read fetches the sectors that a miss needs, from the
lowest to the highest. A write-back writes the dirty sectors of one line, from
the lowest to the highest, and ``WSTRB`` marks exactly the dirty bytes, so a
byte that was never written is never written to memory. Read and write IDs are
distinct. The fabric may return R beats of different IDs interleaved and in any
order across IDs. A write-back and a later read of the same line are ordered by
the slice: the read is issued only after the write's B response. A write
acknowledged on one port is expected to be visible to a later read on any port.

A read with ``RRESP`` SLVERR or DECERR makes the affected sectors answer
``ERR_DATA`` and leaves them not valid in L2. A B response with an error is
logged and raises the interrupt; the data is not retried.

5. System port
==============

In ``pbl_top_d`` the system port is an AXI4 256-bit slave (``i_host_*`` /
``o_host_*``) for host and peer traffic, whose requests enter the slices
through the same address hash as SM requests, so L2 is the point of coherence
for the host as well. In ``pbl_top_i`` it is an ACE5-Lite 256-bit master
(``o_sys_*`` / ``i_sys_*``) to the coherent host fabric. The bridge behind the
I master is not built yet, and until it is, the I master never asserts a valid
signal.

5.1 Variant D signals
---------------------

The AXI4 slave carries the signals below. ``AxLOCK``, ``AxCACHE`` and
``AxPROT`` are accepted and have no effect other than the one stated for
``AxLOCK`` in section 5.4.

.. list-table:: Host port signals
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``i_host_awvalid``, ``o_host_awready``, ``i_host_awid`` (8), ``i_host_awaddr`` (40),
       ``i_host_awlen``, ``i_host_awsize``, ``i_host_awburst``, ``i_host_awlock``,
       ``i_host_awcache``, ``i_host_awprot``
   * - W
     - ``i_host_wvalid``, ``o_host_wready``, ``i_host_wdata`` (256), ``i_host_wstrb`` (32),
       ``i_host_wlast``
   * - B
     - ``o_host_bvalid``, ``i_host_bready``, ``o_host_bid``, ``o_host_bresp``
   * - AR
     - ``i_host_arvalid``, ``o_host_arready``, ``i_host_arid``, ``i_host_araddr``,
       ``i_host_arlen``, ``i_host_arsize``, ``i_host_arburst``, ``i_host_arlock``,
       ``i_host_arcache``, ``i_host_arprot``
   * - R
     - ``o_host_rvalid``, ``i_host_rready``, ``o_host_rid``, ``o_host_rdata``,
       ``o_host_rresp``, ``o_host_rlast``

5.2 Bursts and beats
--------------------

FIXED, INCR and WRAP bursts of 1 to 256 beats are supported, with beats of 1
to 32 B (``AxSIZE`` 0 to 5) and any strobe pattern. The address of every beat
follows the AXI4 rules. A WRAP burst must have 2, 4, 8 or 16 beats and a start
address aligned to the beat size. ``AxSIZE`` above 5 is performed as 5, and
the reserved ``AxBURST`` value 3 as INCR.

Every beat becomes one request for the 32 B sector that holds the beat
address, in beat order:

* a read beat sends one load for that sector, and the R beat carries the
  whole sector on all 32 byte lanes, so lanes outside the transfer hold the
  neighbouring bytes of memory;
* a write beat sends one store for that sector whose byte mask is ``WSTRB``
  restricted to the byte lanes of the beat (the ``2^AxSIZE`` bytes of the
  size-aligned container of the beat address). Strobes outside those lanes
  are ignored, and a beat with no remaining strobe sends no store.

Only the strobed bytes are written in L2, so a host write to a line that holds
partial dirty bytes merges byte by byte and needs no fill. The number of W
beats is taken from ``AWLEN`` and ``WLAST`` is not checked. ``RLAST`` is high
on the last beat of each read burst.

A burst that crosses a 4 KiB boundary is performed as addressed: the beat
addresses continue across the boundary, every beat is performed, and the
responses are those of an ordinary burst.

5.3 Ordering and responses
--------------------------

Reads enter the block in ``AR`` acceptance order and writes in ``AW``
acceptance order, each burst beat by beat. Read and write beats are
interleaved, and the order between the read and write channels is not
defined. The responses follow the rules below.

* R beats of one ID return in ``AR`` order, and B responses of one ID in
  ``AW`` order. The host must accept R bursts and B responses of different
  IDs in any order, and R beats of different IDs interleaved.
* B is sent only after every W beat of the burst has been accepted and every
  store of the burst has been acknowledged by L2.
* A read is issued to L2 only when its data has a reserved place in the read
  buffer, so responses never wait on requests.

The table gives the outcome wherever host requests meet each other or SM
requests on one address.

.. list-table:: Outcomes of host requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Two host writes to one byte
     - Performed in ``AW`` acceptance order, whatever their IDs; the later
       value remains
   * - Host read and host write to one byte, the read accepted after the B
     - The read returns the write's value or a later one
   * - Host read and host write to one byte, neither waiting for the other
     - Order is free; the read returns the old or the new value
   * - Host write and SM store to one byte
     - Order is free; L2 picks one order, which every later reader sees
   * - Host write to a line with partial dirty bytes in L2
     - Merged byte by byte; the later write wins per byte
   * - Host write and SM atomic to one word
     - Performed in L2 arrival order; the atomic's old value reflects every
       write performed before it
   * - SM load after the B of a host write
     - A GPU- or SYS-scope load returns the written value or a later one. A
       CTA-scope load does so only after a GPU or SYS acquire of its warp
       that completed after the B, because the L1 may hold an older copy.
   * - Host read after an SM store
     - Returns the stored value or a later one when the read is accepted
       after a GPU or SYS release of the storing warp has completed;
       otherwise the old or the new value
   * - Host request to a bucket that is migrating
     - Held and released in order after the move; none is lost or duplicated

Host requests are of system scope and belong to partition ``HOST_PART``, so
they use that partition's input queue, MSHR quota and way mask in every slice.
The way mask of ``HOST_PART`` must not be empty, or a host read miss waits
until it is given ways.

5.4 Errors and exclusive accesses
---------------------------------

The table gives the response for each case. ``DECERR`` is never returned.

.. list-table:: Host port responses
   :header-rows: 1

   * - Case
     - Response
   * - Read beat whose sector is read without error
     - ``RRESP`` OKAY
   * - Read beat whose sector has an uncorrectable data error in L2, or whose
       fill from memory failed
     - ``RRESP`` SLVERR on that beat only, data undefined; the other beats
       of the burst are unaffected
   * - Write burst whose stores are all acknowledged without error
     - ``BRESP`` OKAY
   * - Write burst in which a store meets an uncorrectable data error
     - ``BRESP`` SLVERR; every strobed byte is still written
   * - Exclusive read or write (``AxLOCK`` = 1)
     - Performed as a normal access, with OKAY; EXOKAY is never returned
   * - Burst crossing a 4 KiB boundary
     - Performed as addressed (section 5.2), with the ordinary responses

The port has no exclusive monitor. An exclusive write therefore always updates
memory, and the OKAY to an exclusive read tells the host that exclusive access
is not supported.

5.5 Capacity, throughput and reset
----------------------------------

The table gives the sizes that bound the traffic in flight.

.. list-table:: Host port capacity
   :header-rows: 1

   * - Resource
     - Size
   * - Read address queue
     - 8 bursts
   * - Read data buffer
     - 64 beats, reserved one beat at a time as each load is issued
   * - Write address queue
     - 8 bursts
   * - Write bursts awaiting B
     - 16, counted from ``AW`` acceptance to the B handshake

``AWREADY`` is low while 16 write bursts await their B or the write address
queue is full, and ``ARREADY`` while the read address queue is full. A read
burst longer than the buffer streams through it. When sectors hit in L2 and
``RREADY`` is high, R beats stream at one per cycle. ``WREADY`` is high only
while the burst that the next W beat belongs to has been accepted on AW, so a
W beat sent ahead of its AW waits. One request enters the crossbar per cycle,
and read and write beats share it round-robin.

While ``i_rst_n`` is low and until the tag init walks have ended
(``STATUS[0]``), ``o_host_awready``, ``o_host_wready`` and ``o_host_arready``
are low. They can rise in the cycle after ``STATUS[0]`` rises, and a transfer
presented in that cycle is accepted and answered normally. ``o_host_bvalid``
and ``o_host_rvalid`` are low during reset. A reset in the middle of traffic
abandons every transfer in flight: no B or R follows for it, and the bytes of
an unfinished write burst may or may not have been written.

6. APB registers
================

6.1 Access
----------

The APB4 slave has a 12-bit address and 32-bit data. ``o_apb_pready`` is high
in every cycle after reset, so every access takes two cycles. ``PSTRB`` selects
the bytes written. An access to an address not in the map, or a write to a
read-only register, completes with ``PSLVERR`` and has no effect. ``PPROT`` is
not checked. The software view is the C header ``sw/pbl_regs.h``.

6.2 Register map
----------------

The configuration registers (``HOST_PART`` to ``BUCKET``) are live: a write
takes effect at once. Software must change them only while the affected SMs are
idle and the affected lines have been cleaned, because the reconfiguration
sequencer that does this in hardware is not built yet.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50424C32
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] ``NUM_SM``, [15:8] ``NUM_SLICE``, [27:16] ``SLICE_SETS``, [31] 1 for variant I
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] init done (every tag array cleared)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] uncorrectable data error, [1] uncorrectable tag error,
       [2] memory read error, [3] memory write error
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable per ``IRQ_STATUS`` bit; ``o_irq`` is the OR of enabled set bits
   * - 0x020
     - ``HOST_PART``
     - RW
     - 0
     - [2:0] partition of host requests (D)
   * - 0x024
     - ``CARVEOUT``
     - RW
     - 0
     - Bits [2s+1:2s] carveout code of SM s (0, 1, 2, 3 for 0, 2, 4, 6 ways)
   * - 0x028, 0x02C
     - ``SM_PART0``, ``SM_PART1``
     - RW
     - 0
     - Bits [4k+2:4k] partition of SM k (``SM_PART0``) or SM 8+k (``SM_PART1``)
   * - 0x040 + 4p
     - ``WAY_MASK[p]``
     - RW
     - 0xFFFF for p = 0, else 0
     - [15:0] ways partition p may allocate in, in every slice
   * - 0x060 + 4p
     - ``QUOTA[p]``
     - RW
     - 96 for p = 0, else 0
     - [6:0] MSHRs partition p may hold in each slice
   * - 0x080 + 4r
     - ``BUCKET[r]``
     - RW
     - bucket b maps to slice b mod ``NUM_SLICE``
     - Bits [4k+3:4k] slice of bucket 8r+k, r = 0 to 7
   * - 0x100
     - ``ECC_COUNT``
     - RW
     - 0
     - Corrected tag and data errors, saturating; any write clears it
   * - 0x104, 0x108
     - ``ECC_ADDR_LO``, ``ECC_ADDR_HI``
     - RO
     - 0
     - Address of the first uncorrectable error (bits 31:0, then 39:32)
   * - 0x10C
     - ``ECC_INFO``
     - RW
     - 0
     - [7:0] syndrome, [8] valid, [9] 1 for a tag error; any write clears valid
   * - 0x110, 0x114
     - ``MEM_ADDR_LO``, ``MEM_ADDR_HI``
     - RO
     - 0
     - Address of the first memory-port error
   * - 0x118
     - ``MEM_INFO``
     - RW
     - 0
     - [0] valid, [1] 1 for a write (B) error, [5:2] slice; any write clears valid
   * - 0x200 + 8p
     - ``HIT_COUNT[p]``
     - RO
     - 0
     - L2 hits of partition p, wrapping
   * - 0x204 + 8p
     - ``MISS_COUNT[p]``
     - RO
     - 0
     - L2 misses of partition p, wrapping

The first-error logs keep the first error after their valid bit was cleared.
When several slices report in one cycle, the lowest-numbered slice is logged.

6.3 Interrupt
-------------

``o_irq`` is a level output, high while any bit of ``IRQ_STATUS`` is set with
its enable bit. It falls the cycle after software clears the bit.
