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
so a reset of ``i_rst_n`` resets everything. A reset takes effect at the first
rising edge of ``i_clk`` with ``i_rst_n`` low, so one cycle of reset is enough.
The host port is synchronous to ``i_clk``; the clock crossing to the host fabric
lives outside the block.

Every ready and accept output is low in every cycle in which ``i_rst_n`` is
low (``o_sm_req_ready``, ``o_apb_pready``, the host-port AWREADY, WREADY and
ARREADY, and the RREADY and BREADY of the memory and system ports), so no
transfer is accepted in a reset cycle. The valid outputs of the AXI and
ACE5-Lite ports (memory-port AW, W and AR, system-port AR, AW and W, host-port
B and R) are also low in every such cycle, as AXI requires. The other outputs
come from registers, and in the first cycle of a reset they can still show
the state from before the reset edge. These are the SM response valids with
their payloads, ``o_sm_idle_req`` and ``o_irq``. From the second cycle of a
reset every valid output is low.

After reset each L1 and each L2 slice clears its tag array by an init walk.
``o_sm_req_ready`` of an SM stays low until that SM's L1 walk has ended, 128
cycles after reset. A slice accepts crossbar flits into its input queues
during its walk (``SLICE_SETS`` cycles) but performs none until the walk
ends, so early requests are delayed, never lost. ``STATUS[0]`` rises when
every walk has ended. The first request presented in the cycle after
``o_sm_req_ready`` rises is accepted and answered normally.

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
       ``AMO_FADD16X2`` are malformed. 32-bit operands sit in bits 31:0. An
       fp32 add whose sum is a NaN stores the canonical quiet NaN
       0x7FC00000, and an fp16x2 add stores 0x7E00 in each half whose sum is
       a NaN.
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
requests. The SM may hold ``i_sm_rsp_ready`` low. The L1 then keeps up to 8 hit
responses in a buffer and holds further loads at the port, while fence
responses keep priority. ``o_sm_req_ready`` may depend combinationally on
``i_sm_req``, as the valid/ready rules allow, so the SM must not make
``i_sm_req_valid`` depend on ``o_sm_req_ready``. It does not depend on
``i_sm_rsp_ready``.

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
     - ``ERR_MALFORMED``, or ``ERR_DATA`` when the acknowledgement of any
       written sector carried an error (L2 reported an uncorrectable error
       while merging it)
   * - ``SM_ATOMIC``
     - The old value in bits 63:0 (32-bit results zero-extended)
     - ``ERR_DATA`` on an uncorrectable error in the word
   * - ``SM_FENCE``
     - Zero. Sent when the fence completes (section 4).
     - ``ERR_NONE`` or ``ERR_MALFORMED``

2.4 Shared-memory port
----------------------

Ways 0 to N-1 of the L1 data array belong to the shared-memory port, where N is
0, 2, 4 or 6 for carveout codes 0 to 3 (registers ``CARVEOUT0`` and
``CARVEOUT1``). The port reads
or writes one 128 B row per cycle with no arbitration against the cache. A read
(``i_smem_en`` high, ``i_smem_we`` zero) in cycle t returns the row on
``o_smem_rdata`` in cycle t+2. A write stores the sectors whose ``i_smem_we`` bit is set. An
access to a way outside the carveout is ignored and reads as zero. The contents
of carveout ways are not initialised by reset.

A carveout change is made by a commit (section 6.4) while the SM is idle: the
sequencer raises the L1's quiesce request, which the L1 passes to the SM as
``o_sm_idle_req``, waits until the L1 is quiesced (every request answered and
nothing in flight), changes the carveout and holds the request for at least 2
more cycles. The L1 takes the new carveout only while it is quiesced. Lines in
ways that move between the cache and the shared memory are invalidated, so no
later load returns data from before the change, and the shared-memory contents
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
byte that was never written is never written to memory. AR and AW use their
IDs independently (``ARID`` is the MSHR index, ``AWID`` the pending-write
entry), so one value can be in use on both channels at once. A line can have
up to four reads outstanding at once under one ID, its first read and reads
that add sectors for later requests, and no sector is requested by two of
them. A read's burst runs from its lowest to its highest requested sector,
and the beats of the sectors between that it did not request are taken and
dropped, so a sector that one read only spans can be requested by a later
read of the same ID. An error on a beat that a read only spans is dropped
with the beat and is not logged. The sector is read again when a request
needs it. As AXI4 requires, the fabric returns the reads of one ID in the
order of their AR handshakes. It may return R beats of different IDs
interleaved and in any order across IDs. A write-back and a later read of the same line are ordered by
the slice: the read is issued only after the write's B response. A write
acknowledged on one port is expected to be visible to a later read on any port.

``RREADY`` depends only on the slice's own R buffer of two beats. It is high
outside reset while that buffer has room, whether or not ``RVALID`` is
asserted, and it never depends on the ID or data of the beat offered.
``BREADY`` is high outside reset.

A read beat with ``RRESP`` SLVERR or DECERR makes its own sector answer
``ERR_DATA`` and leaves it not valid in L2. The other sectors of the line, of
the same read or of another read, are answered and installed as usual. A B response with an error is
logged and raises the interrupt; the data is not retried.

5. System port
==============

In ``pbl_top_d`` the system port is an AXI4 256-bit slave (``i_host_*`` /
``o_host_*``) for host and peer traffic, whose requests enter the slices
through the same address hash as SM requests, so L2 is the point of coherence
for the host as well. In ``pbl_top_i`` it is an ACE5-Lite 256-bit master
(``o_sys_*`` / ``i_sys_*``) to the coherent host fabric. Sections 5.1 to 5.5
cover the D slave and section 5.6 the I master.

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
  restricted to the byte lanes of the beat. These are the AXI4 byte lanes,
  from the beat address to the end of its size-aligned container of
  ``2^AxSIZE`` bytes, so the lanes below an unaligned address are excluded
  (the first beat of an INCR burst and every beat of a FIXED burst). Strobes
  outside those lanes are ignored, and a beat with no remaining strobe sends
  no store.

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

* R beats of one ID return in ``AR`` order, beat by beat, and B responses of
  one ID in ``AW`` order. The host must accept R bursts and B responses of
  different IDs in any order, and R beats of different IDs interleaved.
* B is sent only after every W beat of the burst has been accepted and every
  store of the burst has been acknowledged by L2.
* A read is issued to L2 only when its data has a reserved place in the read
  buffer, so responses never wait on requests.
* Completion is per ID. An R beat is returned once its sector is in the read
  buffer and every earlier beat of its ID has been returned, whatever the
  bursts of other IDs are waiting for. A B is returned once the rule above
  holds for its burst and every earlier B of its ID has been returned. When
  beats or B responses of several IDs are ready in one cycle, the order
  among them is free.

Per-ID completion covers the port's own buffers only. Requests of every ID
enter the crossbar through one host source in issue order, so a host request
that waits at a slice (for example a miss that waits for an MSHR of
``HOST_PART``'s quota) can fill the partition queue, stall the host source
and delay the issue of later requests of every ID. Responses of requests
already issued are not delayed by it.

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
A commit that would leave ``HOST_PART`` with an empty way mask or a zero
quota is rejected (code 10, section 6.3), because a host miss would then wait
forever.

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
queue is full, and ``ARREADY`` while the read address queue is full. Both are
also low while a commit holds the port idle (section 5.5.1). A read burst
longer than the buffer streams through it. With ``RREADY`` high and no other
traffic, the 256 beats of an INCR read whose sectors all hit in L2 are
returned within 268 cycles from the first beat to the last. The rate stays
below one beat per cycle because beats that meet in one slice, or that
return from different slices at different times, leave idle cycles.
``WREADY`` is high only while the burst that the next W beat belongs to has
been accepted on AW, so a W beat sent ahead of its AW waits. One request
enters the crossbar per cycle, and read and write beats share it round-robin.

While ``i_rst_n`` is low and until the tag init walks have ended
(``STATUS[0]``), ``o_host_awready``, ``o_host_wready`` and ``o_host_arready``
are low. They can rise in the cycle after ``STATUS[0]`` rises, and a transfer
presented in that cycle is accepted and answered normally. ``o_host_bvalid``
and ``o_host_rvalid`` are low in every cycle of a reset (section 1). A
reset in the middle of traffic abandons every transfer in flight: no B or R
follows for it, and the bytes of an unfinished write burst may or may not have
been written.

5.5.1 Idle during a commit
^^^^^^^^^^^^^^^^^^^^^^^^^^

A commit that changes ``HOST_PART`` holds the host port idle from its start
until its end (section 6.4), so that no host request is in flight while the
host partition and the way masks change. A commit that leaves ``HOST_PART``
unchanged never closes the port, and a rejected commit never does. The host
sees the following.

* ``o_host_arready`` and ``o_host_awready`` are low from the second cycle
  after the access phase of the accepted ``COMMIT`` write until the commit
  ends. A burst accepted before that is performed normally.
* Every accepted burst is completed while the port is held: the W beats of
  accepted write bursts are taken (``o_host_wready`` as in section 5.5), and
  every R beat and B response is returned under the rules of section 5.3. A
  W beat whose ``AW`` was not accepted before the hold waits with
  ``o_host_wready`` low until the port reopens.
* ``STATUS.HOST_HOLD`` is 1 while the port is held. ``STATUS.HOST_IDLE`` is
  1 only while the port is held and every accepted burst has completed,
  meaning every W beat was taken and every R beat and B response was accepted
  by the host, and it rises within 4 cycles once that holds. The commit does
  not pass step ``QUIESCE`` until ``HOST_IDLE`` is 1, so the host must take
  its responses and send the W beats of accepted bursts.
* The port reopens in the cycle in which ``STATUS.BUSY`` falls at the end of
  the commit: ``o_host_arready`` and ``o_host_awready`` can be high in the
  first cycle in which ``BUSY`` reads 0, and a transfer presented in that
  cycle is accepted.

A reset during a commit that holds the port idle ends the commit and drops
the hold with every other register. The port then behaves as after any reset
(section 5.5): it opens when the tag init walks have ended, and a transfer
presented in its first open cycle is accepted and answered normally.

5.6 ACE5-Lite master (variant I)
--------------------------------

Every line has a host-coherent attribute, the ``hc`` bit of the request that
allocated it, which the line keeps until it leaves L2. In ``pbl_top_i`` a line
with ``hc`` set is backed by host memory through the system port, and every
other line by device memory through the memory ports. Software must give
every access to one page the same ``hc`` value; mixing the two on one line
leaves its contents undefined. In ``pbl_top_d`` the bit only marks the line
for a maintenance command with ``SEL`` = 2 (section 6.5), and host requests
carry it clear.

Host-coherent lines are write-through and never dirty in L2. The table gives
the transaction that each kind of request makes on the system port.

.. list-table:: System-port transactions
   :header-rows: 1

   * - Request to an ``hc`` line
     - Transaction
     - Channels
     - Size and length
   * - Load that misses in L2
     - ReadOnce (``ARSNOOP = 0000``)
     - AR, R
     - ``ARSIZE = 5``, INCR from the lowest to the highest sector it
       fetches. A load that joins a pending fill sends its own ReadOnce for
       the sectors it adds.
   * - Store
     - WriteUniqueFull (``AWSNOOP = 0001``) when all 32 strobes are set,
       else WriteUniquePtl (``AWSNOOP = 0000``)
     - AW, W, B
     - One 32 B beat, ``AWSIZE = 5``, ``WSTRB`` from the byte mask
   * - Integer atomic, exchange, CAS
     - AtomicLoad, AtomicSwap or AtomicCompare (``AWSNOOP = 0000``)
     - AW, W, R, B
     - One beat, ``AWLEN = 0``; ``AWSIZE`` 2 or 3, or 3 or 4 for
       AtomicCompare
   * - fp32 or fp16x2 add
     - ReadOnce of the word, then AtomicCompare, repeated until the compare
       succeeds
     - as above
     - as above

The atomic opcodes are those of the AMBA AXI5 specification, little-endian.
Because AXI5 has no AND, the AND operation is sent as AtomicLoad CLR with the
operand inverted.

.. list-table:: Atomic opcodes
   :header-rows: 1

   * - ``amo_op``
     - Transaction
     - ``AWATOP``
   * - ``AMO_ADD``
     - AtomicLoad ADD
     - ``100000``
   * - ``AMO_AND``
     - AtomicLoad CLR, operand inverted
     - ``100001``
   * - ``AMO_XOR``
     - AtomicLoad EOR
     - ``100010``
   * - ``AMO_OR``
     - AtomicLoad SET
     - ``100011``
   * - ``AMO_SMAX``, ``AMO_SMIN``
     - AtomicLoad SMAX, SMIN
     - ``100100``, ``100101``
   * - ``AMO_UMAX``, ``AMO_UMIN``
     - AtomicLoad UMAX, UMIN
     - ``100110``, ``100111``
   * - ``AMO_EXCH``
     - AtomicSwap
     - ``110000``
   * - ``AMO_CAS``, and the fp add loop
     - AtomicCompare
     - ``110001``

Write data sits on the byte lanes of the addressed word. An AtomicCompare
sends twice the operand size, aligned to that size: the compare value is on
the lanes of the addressed word and the swap value on the other half. The old
value returns in R on the lanes of the addressed word.

Every atomic to an ``hc`` line is performed by the host, whatever its scope,
and the slice invalidates its own copy of the sector first. An atomic to a
line without ``hc`` is performed in L2 at every scope. Performing a CTA- or
GPU-scope atomic in L2 on an ``hc`` line would make the line dirty, and a
dirty ``hc`` line has no path back to the host.

5.6.1 Signals and attributes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The port carries the AXI4 signals of the memory port (section 4) on all five
channels with an 8-bit ID, plus the signals below. The attributes are the same
for every transaction.

.. list-table:: ACE5-Lite attributes
   :header-rows: 1

   * - Signal
     - Value
   * - ``o_sys_arsnoop``, ``o_sys_awsnoop``
     - per transaction, as above
   * - ``o_sys_ardomain``, ``o_sys_awdomain``
     - ``01`` (inner shareable)
   * - ``o_sys_arcache``, ``o_sys_awcache``
     - ``1111`` (write-back, read and write allocate)
   * - ``o_sys_arprot``, ``o_sys_awprot``
     - ``010`` (unprivileged, non-secure, data)
   * - ``o_sys_arlock``, ``o_sys_awlock``
     - 0
   * - ``o_sys_awatop``
     - per transaction, as above; zero on writes
   * - ``o_sys_arburst``, ``o_sys_awburst``
     - INCR, except WRAP for an AtomicCompare whose address is the upper
       half of its data (the operand of a CAS or fp add at an odd word or
       doubleword)

5.6.2 IDs and ordering
^^^^^^^^^^^^^^^^^^^^^^

Bits 7:4 of ``ARID`` and ``AWID`` hold the slice number and bits 3:0 a local ID
chosen by the slice. A slice never reuses a local ID while a transaction with
that ID is outstanding, so up to 16 transactions per slice, and 256 in all, can
be in flight, and the fabric may answer them in any order and interleave R
beats of different IDs. An atomic returns its R and B with its ``AWID``, in
either order. ``RID`` and ``BID`` are routed back by bits 7:4; a response to a
slice that does not exist, or to an ID that is not outstanding, is a protocol
error of the fabric.

AR and AW requests of the slices are arbitrated round-robin, each channel on
its own, and leave through two-entry buffers, so a slice that keeps requesting
waits behind at most ``NUM_SLICE - 1`` grants to other slices. W beats leave
in the order of the AW handshakes at the slices, which is the order of
``AWVALID`` on the port, and may precede their AW on the port.

``BREADY`` and ``RREADY`` are high outside reset. A slice reserves the return
space of every transaction that carries R data when it issues it (a ReadOnce
at its AR, an AtomicLoad, AtomicSwap or AtomicCompare at its AW), so the port
takes every R beat in the cycle it is offered, whatever the state of the
slice's fill path or responses. R data of one slice never waits behind
another slice.

A slice can have up to four ReadOnce of one line outstanding at once, with
disjoint sectors, because a load that joins a pending fill sends a ReadOnce
of its own for the sectors it adds. A write-through or an atomic is never
outstanding beside another transaction of its line, and later requests to
the line wait in L2 until it completes. No order is kept between
transactions to different lines.

5.6.3 Outcomes
^^^^^^^^^^^^^^

The table states the outcome wherever host traffic and SM requests meet on one
line, and for system-port errors. "Host write" means a write by any other
agent of the coherent fabric, made visible there.

.. list-table:: Outcomes on host-coherent lines
   :header-rows: 1

   * - Case
     - Outcome
   * - SM load while a host write is in flight
     - Returns the old or the new bytes, per ReadOnce
   * - Host write after an SM load filled the line in L2
     - Later SM loads may keep returning the L2 copy until a SYS-scope
       acquire; after the acquire they return the host write or a later value
   * - SM store, then a host read
     - The SM's store response is sent only after the B response, so a host
       read ordered after the SM's release sees the store
   * - SM store, then a load or atomic of any SM to the line
     - The later request waits in L2 for the B response and sees the store
   * - Two SM stores to one line
     - Written through one at a time in L2 arrival order; the second is sent
       after the B of the first
   * - SM atomic and host write or atomic to one word
     - Ordered by the host; the SM's result is the value the host held just
       before the atomic
   * - fp add while the host changes the word
     - The AtomicCompare fails and the slice adds again to the value returned;
       no update is lost and the result returned is the old value of the
       successful compare
   * - SYS-scope acquire while a ReadOnce of the slice is outstanding
     - The slice answers the acquire token only after every ReadOnce that
       was outstanding when the token arrived has returned, and installs none
       of them as valid. Loads that joined the fill before the token are
       answered from its data. A load that joined after the token and needs
       a sector that is not valid waits for a new ReadOnce issued after the
       token.
   * - ReadOnce with SLVERR or DECERR
     - The sectors are not installed; the waiting loads get ``ERR_DATA``. An
       error on a beat that the ReadOnce only spans is dropped with the beat
       and is not logged.
   * - Write-through with a B error
     - The store response carries ``ERR_DATA``, the L2 copy is not updated,
       the error is logged in ``MEM_*`` as a write error and raises
       ``IRQ_STATUS[3]``
   * - Atomic with an error in R or B
     - The atomic response carries ``ERR_DATA``; the host word is as the host
       left it

A SYS-scope release behaves as a GPU-scope release, because every store to an
``hc`` line is acknowledged only after its B response.

6. APB registers
================

6.1 Access
----------

The APB4 slave has a 12-bit address and 32-bit data. ``o_apb_pready`` is low
in every cycle in which ``i_rst_n`` is low and in the first cycle after reset,
and high from then on, so every access takes two cycles. A read returns
the register's value in the setup phase, the cycle before the access phase.
``PSTRB`` selects
the bytes written. An access to an address not in the map, a write to a
read-only register, and a write to a shadow register while a commit runs
complete with ``PSLVERR`` and have no effect. A read of a write-only register
returns zero. ``PPROT`` is not checked. Bits not listed in a register read as
zero and ignore writes. The software view is the C header ``sw/pbl_regs.h``.

6.2 Register map
----------------

The configuration is held twice. Software writes the shadow registers (offsets
0x020 to 0x0BC) and then writes ``COMMIT``. The reconfiguration sequencer checks
the shadow set and, if it is legal, moves the block to it step by step (section
6.4). The live registers (offsets 0x420 to 0x4BC) are read-only copies of the
configuration in force, each at its shadow offset plus 0x400. Shadow and live
registers have the same reset values, which are the configuration in force
after reset. Fields of SMs at or above ``NUM_SM`` read as zero and ignore
writes.

The register map is given below.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 20 8 16 42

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
     - [0] ``INIT_DONE`` (every tag array cleared), [1] ``BUSY`` (a commit or
       maintenance command runs), [2] ``HOST_HOLD`` (a commit holds the host
       port closed), [3] ``HOST_IDLE`` (held, and every accepted host burst
       has completed), [7:4] ``STEP``, [11:8] ``ERROR`` (section 6.3).
       Bits 2 and 3 read 0 in variant I.
   * - 0x00C
     - ``COMMIT``
     - WO
     - 0
     - [0] write 1 to commit the shadow set; a write of 0 has no effect
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] uncorrectable data error, [1] uncorrectable tag error,
       [2] memory read error, [3] memory write error, [4] ``COMMIT_DONE``,
       [5] ``MAINT_DONE``, [6] ``REJECT``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [6:0] enable per ``IRQ_STATUS`` bit
   * - 0x020
     - ``HOST_PART``
     - RW shadow
     - 0
     - [2:0] partition of host requests
   * - 0x028, 0x02C
     - ``SM_PART0``, ``SM_PART1``
     - RW shadow
     - 0
     - Bits [4k+2:4k] partition of SM k (``SM_PART0``) or SM 8+k (``SM_PART1``)
   * - 0x030, 0x034
     - ``CARVEOUT0``, ``CARVEOUT1``
     - RW shadow
     - 0
     - Bits [4k+3:4k] carveout code of SM k (``CARVEOUT0``) or SM 8+k
       (``CARVEOUT1``). Codes 0, 1, 2, 3 give 0, 2, 4, 6 ways; codes 4 to 15
       are illegal.
   * - 0x040 + 4p
     - ``WAY_MASK[p]``
     - RW shadow
     - 0xFFFF for p = 0, else 0
     - [15:0] ways partition p may allocate in, in every slice
   * - 0x060 + 4p
     - ``QUOTA[p]``
     - RW shadow
     - 96 for p = 0, else 0
     - [6:0] MSHRs partition p may hold in each slice
   * - 0x080 + 4r
     - ``BUCKET[r]``
     - RW shadow
     - bucket b maps to slice b mod ``NUM_SLICE``
     - Bits [4k+3:4k] slice of bucket 8r+k, r = 0 to 7
   * - 0x0C0, 0x0C4
     - ``MAINT_LO_LO``, ``MAINT_LO_HI``
     - RW
     - 0
     - First line of an address range: [31:7] byte address bits 31:7, then
       [7:0] bits 39:32
   * - 0x0C8, 0x0CC
     - ``MAINT_HI_LO``, ``MAINT_HI_HI``
     - RW
     - 0
     - Last line of an address range, same layout
   * - 0x0D0
     - ``MAINT_CMD``
     - RW
     - 0
     - [2:0] ``SEL`` (0 partition, 1 address range, 2 host-coherent lines),
       [4] ``ACT`` (0 clean, 1 clean-invalidate), [10:8] ``PART``. A write
       starts the command (section 6.5).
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
     - Byte address of the first memory-port error (bits 31:0, then 39:32):
       the failing sector for a read error, the line for a write (B) error
   * - 0x118
     - ``MEM_INFO``
     - RW
     - 0
     - [0] valid, [1] 1 for a write (B) error, [5:2] slice; any write clears valid
   * - 0x200 + 8p
     - ``HIT_COUNT[p]``
     - RO
     - 0
     - L2 hits of partition p, wrapping, counted as stated after the table
   * - 0x204 + 8p
     - ``MISS_COUNT[p]``
     - RO
     - 0
     - L2 misses of partition p, wrapping, counted as stated after the table
   * - 0x420 to 0x4BC
     - ``LIVE_*``
     - RO
     - as the shadow
     - Live copy of the shadow register at offset minus 0x400, same fields
       (``LIVE_HOST_PART``, ``LIVE_SM_PART0`` and so on)

The first-error logs keep the first error after their valid bit was cleared.
When several slices report in one cycle, the lowest-numbered slice is logged,
and when one slice reports a read and a write error in one cycle, the read
error is logged.

``HIT_COUNT`` and ``MISS_COUNT`` count every load, store and atomic flit once,
in the partition of its queue, when it acts in the slice. It is a hit when
the line is present with every sector that the request reads and no MSHR
holds the line, so a store to such a line is a hit. Otherwise it is a miss:
it allocates an MSHR, joins one or writes an absent line. In variant I every
host-coherent store or atomic is a miss. Replays are not counted.

6.3 Status and error codes
--------------------------

``STATUS.BUSY`` is set from the cycle after a ``COMMIT`` or ``MAINT_CMD`` write
that is accepted until the command has ended, and ``STATUS.STEP`` then names the
step in progress. The steps are listed below in the order a commit runs them.
A commit passes through every step from 1 to 6, and a step in which it has no
work is shown in ``STEP`` for one to four cycles. ``STEP`` reads 1 from the
first cycle of a commit and 7 from the first cycle of a maintenance command,
so it never reads 0 while ``BUSY`` is set.

.. list-table:: STATUS.STEP values
   :header-rows: 1
   :widths: 8 18 74

   * - Value
     - Step
     - Work in progress
   * - 0
     - ``IDLE``
     - Nothing runs
   * - 1
     - ``QUIESCE``
     - The SMs that change partition are being idled and drained, and in
       variant D the host port, when ``HOST_PART`` changes
   * - 2
     - ``WAYS``
     - The moving ways are frozen and clean-invalidated in every slice; the
       new way masks and quotas are installed at the end of the step
   * - 3
     - ``DRAIN``
     - The moving buckets are held in the crossbar; drain tokens are sent to
       their old slices, which answer every earlier request of those buckets
   * - 4
     - ``BUCKET_CLEAN``
     - The lines of the moving buckets are clean-invalidated in their old
       slices, and the old slices finish every write of those buckets
   * - 5
     - ``RELEASE``
     - The bucket table has flipped and the held requests are released
   * - 6
     - ``SMS``
     - The SMs that change partition or carveout are idled, given their new
       settings and released
   * - 7
     - ``MAINT``
     - A maintenance command runs in every slice

``STATUS.ERROR`` holds the outcome of the latest ``COMMIT`` or ``MAINT_CMD``
write: 0 when it was accepted, otherwise the code of the rule it broke. A
rejected request changes nothing else: the live configuration, the shadow
registers and a command already running are unaffected, and ``STATUS.BUSY``
does not rise. When a shadow set breaks several rules, the lowest code is
shown, so a partition that owns both an SM and the host and has an empty
mask gives code 3. The codes are listed below.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Rejected request
   * - 0
     - ``OK``
     - None; the latest request was accepted
   * - 1
     - ``COMMIT_BUSY``
     - ``COMMIT`` while a commit or a maintenance command runs
   * - 2
     - ``WAY_OVERLAP``
     - ``COMMIT`` with a way set in the shadow ``WAY_MASK`` of two partitions
   * - 3
     - ``EMPTY_MASK``
     - ``COMMIT`` with an empty ``WAY_MASK`` for a partition that owns an SM in
       the shadow ``SM_PART`` registers
   * - 4
     - ``QUOTA_RANGE``
     - ``COMMIT`` with a ``QUOTA`` above 96
   * - 5
     - ``QUOTA_ZERO``
     - ``COMMIT`` with a ``QUOTA`` of 0 for a partition that owns an SM
   * - 6
     - ``BUCKET_SLICE``
     - ``COMMIT`` with a bucket mapped to a slice at or above ``NUM_SLICE``
   * - 7
     - ``CARVEOUT_CODE``
     - ``COMMIT`` with a carveout code above 3
   * - 8
     - ``MAINT_BUSY``
     - ``MAINT_CMD`` while a commit or a maintenance command runs
   * - 9
     - ``MAINT_SEL``
     - ``MAINT_CMD`` with a ``SEL`` value above 2
   * - 10
     - ``HOST_EMPTY``
     - ``COMMIT``, in variant D, with an empty ``WAY_MASK`` or a ``QUOTA`` of 0
       for the partition named by the shadow ``HOST_PART``. Variant I never
       returns it.

A rejected request sets ``IRQ_STATUS.REJECT`` and leaves ``BUSY`` low. Software
can read the outcome in any access after the write. The check of the shadow
set is registered in every cycle, so the sequencer decides a ``COMMIT`` in the
access phase of the write, and ``BUSY`` or ``ERROR`` is updated by the setup
phase of the next access, in which a read takes its data (section 6.1).

6.4 Commit sequence
-------------------

A legal commit moves the block from the live configuration to the shadow
configuration. Only what differs moves: a way moves when its owning partition
differs (including a way that leaves every partition or joins one), a bucket
moves when its slice differs, and an SM changes when its partition or its
carveout code differs. The steps run in the order below. Each starts when the
previous one has ended, and the partitions, buckets and SMs that do not move
keep running throughout.

.. list-table:: Commit steps
   :header-rows: 1
   :widths: 6 16 78

   * - Order
     - Step
     - Actions and end condition
   * - 1
     - Start
     - The quiesce request of every SM that changes partition is raised. In
       variant D, when ``HOST_PART`` changes, the host port is held closed
       (section 5.5.1).
   * - 2
     - ``QUIESCE``
     - Ends when every such SM has acknowledged idle and its L1 holds no
       request, MSHR, unacknowledged store or unreturned credit, and a held
       host port reports ``HOST_IDLE``. ``LIVE_HOST_PART`` takes the shadow
       value as the step ends.
   * - 3
     - ``WAYS``
     - The moving ways are frozen: no partition allocates a new line in them.
       Every slice then clean-invalidates the lines in those ways, writing every
       dirty byte back and waiting for each write's B response. Then the new
       ``WAY_MASK`` and ``QUOTA`` values are installed in one cycle and the
       ways are unfrozen. When no way moves, the freeze and the clean are
       skipped and the values are installed at once. A slice samples the
       quota one cycle before its allocation check, so in the cycle of the
       install a lowered ``QUOTA`` can be passed by one allocation per slice.
       MSHRs held above a lowered quota are kept until they complete.
   * - 4
     - ``DRAIN``
     - The moving buckets are held at every crossbar input: their new requests
       wait in hold queues. One drain token is sent from every input to each
       old slice. Ends when the old slices have taken every drain token and
       hold no request of a moving bucket.
   * - 5
     - ``BUCKET_CLEAN``
     - Each old slice clean-invalidates the lines of the moving buckets. Ends
       when no old slice holds a line, request, write-back, pending write,
       write-through or system-port atomic of them.
   * - 6
     - ``RELEASE``
     - The ``BUCKET`` entries of the moving buckets take the shadow values in
       one cycle and the held requests are released, in order, to the new
       slices. Ends when every hold queue is empty.
   * - 7
     - ``SMS``
     - The quiesce request of every SM that changes carveout is raised as well.
       When every SM that changes is quiesced, its ``SM_PART`` and ``CARVEOUT``
       entries take the shadow values in one cycle, and two cycles later the
       quiesce requests fall.
   * - 8
     - End
     - ``BUSY`` falls, ``STEP`` returns to 0 and ``IRQ_STATUS.COMMIT_DONE`` is
       set. A held host port reopens in the same cycle.

Software sees the following during a commit.

* Shadow registers keep the values written. A write to a shadow register while
  ``BUSY`` is set by a commit completes with ``PSLVERR``; the live registers are
  read-only. Every other register can be read and written as usual, and a
  ``MAINT_CMD`` write is rejected with code 8.
* The live registers change only at the points in the table above, each group
  in a single cycle. Entries that do not move never change. After the end,
  every live register equals its shadow.
* An SM that changes partition sees ``o_sm_idle_req`` high from step 1 until
  step 7 ends. An SM that changes only its carveout sees it during step 7. The
  SM must stop issuing new requests while ``o_sm_idle_req`` is high and answer
  with ``i_sm_idle_ack``. A request already presented when ``o_sm_idle_req``
  rises stays valid and is accepted and answered, and the SM raises
  ``i_sm_idle_ack`` only while it presents no request. The SM holds
  ``i_sm_idle_ack`` high until ``o_sm_idle_req`` falls, because the L1 counts
  as quiesced only while the acknowledge is high. Its outstanding requests
  are answered normally. The carveout ways of an SM whose carveout changes
  lose their contents (section 2.4).
* Requests of every source to a moving bucket are held from step 4 until step 6
  and are then performed in order at the new slice; none is lost or
  duplicated. A source whose hold queue is full (8 flits) stalls until the
  release. Requests to other buckets pass the held ones.
* Lines of moving ways and of moving buckets are not in L2 after the commit, so
  the next access to them misses. Every store acknowledged before the commit
  remains visible.
* A partition whose ways move may park its misses while it has no allocatable
  way in a set; they resume when the masks are installed.
* A commit in which nothing differs changes no live register. ``STEP`` still
  shows the values 1 to 6 in turn, and ``BUSY`` is set for 11 cycles, so it
  reads 0 again from the 12th cycle after the ``COMMIT`` access.
* In variant D a commit that changes ``HOST_PART`` holds the host port from
  step 1 to step 8 (section 5.5.1). No host request is in flight when
  ``LIVE_HOST_PART`` changes, so none can be left in the old partition when
  that partition loses its ways in step 3. Software need not idle the host
  itself. A commit that leaves ``HOST_PART`` unchanged does not hold the
  port, and host requests to moving buckets are held in the crossbar like
  those of any source.

The time a commit takes is set by the maintenance walks and the write-backs in
steps 3 and 5, plus the drains of the SMs that change. With the block otherwise
idle, the sequencer adds a few cycles per step.

6.5 Maintenance commands
------------------------

A write to ``MAINT_CMD`` starts a maintenance command in every slice. The
command selects lines by partition (the lines in the ways of ``PART``'s live
way mask), by address range (every line from ``MAINT_LO`` to ``MAINT_HI``
inclusive; a range with ``MAINT_LO`` above ``MAINT_HI`` selects nothing) or by
the host-coherent attribute (section 5.6), in either variant. A clean writes
the dirty bytes of every selected line back to memory and leaves the line
valid and clean. A clean-invalidate also invalidates it. ``MAINT_LO_*`` and
``MAINT_HI_*`` must be written before ``MAINT_CMD``.

``STATUS.BUSY`` is set and ``STATUS.STEP`` reads 7 until every slice has ended
the command, which includes the B response of every write-back it issued. Then
``BUSY`` falls and ``IRQ_STATUS.MAINT_DONE`` is set. Every byte that L2 had
acknowledged before the ``MAINT_CMD`` write and that the command selects is then
in memory. SM and host traffic keeps running during the command; a store that
meets the command on one line may be performed before or after the line is
cleaned, so the line may be dirty again at the end. A ``COMMIT`` write while a
maintenance command runs is rejected with code 1.

Each slice walks its sets one at a time in the background. A line that is
filled into the selection after the walk has passed its set is outside the
command, and so is a write to a selected line after that pass. A request that
meets the walk on one line is performed either before the line is cleaned,
and is then part of the write-back, or after it. After a clean-invalidate
such a request waits for the write-back's B response and then finds the line
absent, so a load returns the written-back bytes from memory. After a clean a
load of a valid sector hits, and a store, an atomic or a load that must fetch
waits for the B response. A selected line with a fill outstanding holds the
walk until the fill and the requests waiting on it are done, and is then
cleaned. In variant I a SYS acquire invalidates every host-coherent line of
the slice once, a line with a fill outstanding included, and a walk that
waits for a pending line ends once the fill and the requests waiting on it
are done.

6.6 Interrupt
-------------

``o_irq`` is a level output, high while any bit of ``IRQ_STATUS`` is set with
its enable bit. It falls the cycle after software clears the bit.
``COMMIT_DONE`` and ``MAINT_DONE`` are set in the cycle in which ``BUSY`` falls
at the end of a commit or a maintenance command, and ``REJECT`` in the cycle in
which ``ERROR`` takes the code of a rejected request, so each is visible to the
first read that sees the status change.

6.7 Reset
---------

A reset during a commit or a maintenance command ends it at once. Every
register, shadow and live, returns to its reset value, the crossbar holds,
the slice freezes and a host port hold are dropped, and every unit returns to
its reset state, as in section 1. Dirty data that had not been written back is lost with the rest
of the L2 contents, and write-backs in flight on the memory ports are
abandoned. An APB transfer whose setup phase is in the first cycle after reset
completes normally in the next cycle.
