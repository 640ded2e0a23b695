=================================
Poblano-L2 Design Specification
=================================

Poblano-L2 is the cache hierarchy of a 16-SM inference GPU. Each SM has a
128 KiB sectored L1 data cache with a fence engine. A 16 x 16 crossbar connects
the L1s to an 8 MiB write-back L2 built of sixteen 512 KiB slices. Coherence is
scoped: stores write through to L2, and acquires invalidate the L1 by epoch, so
no L1 is ever snooped. L2 performs atomics, owns the memory ports and is split
among up to eight partitions by way masks, MSHR quotas and per-partition input
queues. This document refines the architecture plan (Poblano-L2 architecture
plan, all sections) and its design review; the port-level contract is in
:doc:`interface`, and each unit has its own section document.

1. Units
========

The table lists the units and the modules that hold them.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Modules
     - Instances
     - Section
   * - L1 tag and data pipeline, MSHRs, fence engine
     - ``pbl_l1``, ``pbl_l1_pipe``, ``pbl_l1_mshr``, ``pbl_l1_fence``
     - one per SM
     - :doc:`l1`
   * - Crossbar
     - ``pbl_xbar`` and ``pbl_xbar_*``
     - one
     - :doc:`xbar`
   * - L2 input queues, tag pipeline, MSHRs
     - ``pbl_l2_slice``, ``pbl_l2_inq``, ``pbl_l2_tag``, ``pbl_l2_mshr``
     - one per slice
     - :doc:`l2_slice`
   * - L2 data banks, write-back, memory port, atomics
     - ``pbl_l2_back``, ``pbl_l2_data``, ``pbl_l2_wbb``, ``pbl_l2_mem_axi``, ``pbl_l2_atomic``
     - one per slice
     - :doc:`l2_back`
   * - Registers
     - ``pbl_regs``
     - one
     - :doc:`interface` section 6
   * - Variant I system port
     - ``pbl_sys_i``, ``pbl_l2_sys``
     - one, and one engine per slice
     - :doc:`sys_i`
   * - Reconfiguration sequencer
     - ``pbl_reconfig``, ``pbl_reconfig_check``
     - one
     - :doc:`reconfig`
   * - Core and tops
     - ``pbl_core``, ``pbl_top_d``, ``pbl_top_i``
     - one
     - this document
   * - Common library
     - ``pbl_pkg``, ``pbl_fifo``, ``pbl_rr_arb``, ``pbl_credit``,
       ``pbl_lowest_set``, ``pbl_secded_enc``, ``pbl_secded_dec``,
       ``pbl_sram_sp``, ``pbl_sram_2p``
     - shared
     - this document

The variant D host port (``pbl_sys_d``) is described in :doc:`sys_d`, the
variant I system port (``pbl_sys_i``) in :doc:`sys_i` and the
reconfiguration sequencer in :doc:`reconfig`.

2. Data flow
============

A load leaves the SM as one coalesced warp request. The L1 looks it up in a
five-stage pipeline. A hit returns 128 B in one beat. A miss allocates or joins
an L1 MSHR and sends one LOAD flit through the crossbar request network to the
slice that the address hash selects. The slice looks the line up in its own
five-stage tag pipeline. A hit reads the sector banks and returns one DATA flit
per sector through the response network; a miss allocates an L2 MSHR and reads
the missing sectors from memory on the slice's AXI port, after which the
waiting requests replay through the tag pipeline. A load or atomic that meets
the outstanding read and needs other sectors adds a read of its own sectors
to the same MSHR, so the line costs one memory round trip, not one per
request. The L1 collects the sectors
in the MSHR's fill buffer and answers the waiting warps.

A store updates the L1 only where it hits, and always leaves as one STORE flit
per written sector. The slice merges it byte by byte without a fill and
acknowledges each flit. The L1 answers the SM when every sector is
acknowledged. An atomic invalidates its L1 sector and is performed by the
atomic unit of the sector's bank. Each bank has its own atomic unit, so four
per slice, because same-word chaining happens inside one bank queue and a
shared unit would need arbitration for no gain.

3. Address mapping
==================

The line address is bits 39:7 of the byte address. The crossbar folds it into a
6-bit bucket by XOR (bit ``i`` of the line address goes to bucket bit
``i mod 6``), and the bucket table maps each of the 64 buckets to a slice. The
slice uses the low ``log2(SLICE_SETS)`` bits of the line address as the set
index and keeps the rest as the tag, so any line can live in any slice. Sector
``s`` of a line is held in data bank ``s`` of the slice.

4. Ordering
===========

Same-address order per SM is kept end to end by three rules. The L1 sends the
flits of one SM in the order its pipeline performs them. The crossbar keeps the
flits of one source to one slice in order, and one address always maps to one
slice. The slice keeps the requests of one partition queue in order at T4,
where they act, and when an operation must wait (park or replay), every younger
operation of the same queue that has not acted is squashed and reissued behind
it.

Fences order through the L1 fence engine alone, because L2 is the point of
coherence. A GPU release waits for L2 acknowledgements of every older store of
the SM, and a GPU acquire invalidates the whole L1 by bumping a 3-bit epoch.
Because an acquire completes only after the warp's earlier loads and atomics
are answered, a load that waits in a hold queue or a paused partition queue can
never return a value older than one a later load of that warp already saw.

5. Flow control and deadlock
============================

Every link uses credits or valid/ready, and a credit stands for a buffer entry
at the receiver. Responses never wait on requests:

* the L1 reserves its fill buffer when it allocates an MSHR, counts store
  acknowledgements in counters, and reserves room for atomic results, so it
  always sinks response flits;
* the L1 admits an operation at P0 only when its MSHR, store or atomic slot,
  outbound queue entry and hit response entry are reserved, so its pipeline
  never stalls after P0 and SM backpressure only holds new loads at the port;
* the slice admits an operation at T0 only while its bank queues and its
  response buffers have room for everything already in T1 to T4;
* the slice reserves its MSHR and fill path before it issues a memory read.

The request network can stall on a full partition queue. That stalls only the
sources whose head flit goes to that queue, and each SM belongs to one
partition, so one partition never blocks another at a slice.

6. Rules adopted from the second review
=======================================

A second review of the plan found six cases. The rules below close them and are
part of this specification. Each case is listed in :doc:`design_review`.

.. list-table:: Adopted rules
   :header-rows: 1

   * - Case
     - Rule
   * - Stale T1 lookups
     - The slice repeats its MSHR and pending-write lookups in T3 and also
       compares against the eviction address of the operation in T4. An MSHR
       is never freed while a matching request is in T3 or T4.
   * - Tag write coinciding with the read
     - T3 takes its set's state from the operation in T4, the tag writes
       retired one and two cycles earlier and the RAM read. In the L1, P2 takes
       it from P3, the write retired last cycle and the RAM.
   * - SYS acquire in variant I
     - The L1 sends SYS_ACQ to every slice first and bumps its epoch only after
       every slice has answered. Then the acquire completes.
   * - Commit that empties a partition
     - SMs that change partition are idled and drained before any way moves,
       and remapped and released after the new masks are installed.
   * - Polling with GPU-scope loads
     - GPU- and SYS-scope loads never hit in the L1. They invalidate the
       sectors they read and fetch them from L2 through a new MSHR, closing
       older open MSHRs of the line.
   * - Epoch values running out
     - The scrub walks continuously and is never restarted. An epoch value is
       free once all eight set groups have been visited since it was last
       current.

7. Errors
=========

The table gives the action for each error.

.. list-table:: Error actions
   :header-rows: 1

   * - Event
     - Action
   * - Correctable tag or data error
     - Corrected, counted in ``ECC_COUNT``
   * - Uncorrectable data error
     - The response carries ``ERR_DATA``; logged in ``ECC_*``; interrupt
   * - Uncorrectable tag error
     - The way is invalidated, logged as possible data loss; interrupt. A way
       with a fill outstanding stays reserved by its MSHR and is rebuilt by
       the fill, with the line's host-coherent attribute kept in the MSHR
   * - Memory SLVERR or DECERR on a read
     - The fill completes with the error flag on the failed sectors only.
       They are not installed, and a request is answered ``ERR_DATA`` only
       for a failed sector that it reads. The clean sectors, including those
       of other reads of the same MSHR, are installed and answered with
       data. Logged; interrupt
   * - Memory B error on a write-back
     - Logged in ``MEM_*``; interrupt
   * - Malformed SM request
     - Answered ``ERR_MALFORMED`` by the L1; nothing leaves the L1
   * - APB access to an unmapped address or a read-only register write
     - ``PSLVERR``
   * - Illegal commit or maintenance command
     - Rejected whole, nothing changes; error code in ``STATUS``; interrupt

8. Reset
========

There is one clock domain and one synchronous reset, so there is no partial
reset to specify: ``i_rst_n`` resets every unit together. Control state is
reset; SRAM contents are not. Each tag array (one per L1, one per slice) is
cleared by an init walk after reset. An SM port opens when its own L1 walk
ends, and a slice queues crossbar flits during its walk and performs them once
it ends, so ``STATUS[0]``, which rises when every walk has ended, may rise after
the SM ports open. A reset in mid-traffic abandons every request in
flight: no response is sent for a request accepted before the reset, and
memory-port transactions in flight are dropped by the block, so the memory
model or fabric must be reset with it.

A reset during a commit or a maintenance command ends it. Every register
returns to its reset value, the shadow and the live configuration included,
and every unit returns to its reset state: the crossbar holds, the frozen ways,
the quiesce requests and a host port hold are dropped, and no drain is left
pending. Dirty data that the command had not yet written back is lost with the
rest of the L2 contents. A host port that a commit held idle when the reset
came opens as after any reset, once the init walks have ended.

9. RAMs
=======

Every array of more than 4,096 bits, and every queue that carries 32 B
payloads, sits behind ``pbl_sram_sp`` (single port) or ``pbl_sram_2p`` (one read
and one write port), each with a write granule parameter. The behavioural
models return undefined data for a read in the cycle after a write on the
single-port model and for a read of the row written in the same cycle on the
1R1W model, so a design that relied on either would fail in simulation. The
layout build maps the wrappers onto the ASAP7 fakeram and fakeregfile macros.

10. Host port and commits
=========================

The variant D host port completes transfers per AXI ID. Its read buffer is
reserved one beat at a time before each load is issued, as before, but a
beat leaves it once its data is in and every earlier beat of its ID has
left, and a B leaves once its burst is acknowledged and every earlier B of
its ID has left. A read that misses in L2 therefore no longer holds up the
reads of other IDs in the port. Only the port's buffers are independent
across IDs. Every host request enters the crossbar through one source, so a
host miss that waits in a slice for an MSHR of ``HOST_PART``'s quota can fill
the partition queue, stall the host source and delay later requests of every
ID (DR-24 in :doc:`design_review`).

A commit that changes ``HOST_PART`` holds the host port idle from its start,
together with the SMs that change partition and before any way moves, and
reopens it when the commit ends. The port stops accepting AR and AW bursts,
completes every burst it accepted, with every response returned, and then
reports idle. ``LIVE_HOST_PART`` changes only while the port is idle, so no
host request can be left in a partition that loses its ways (DR-21). The
commit check also rejects an empty way mask or a zero MSHR quota for the
partition named by ``HOST_PART``, with its own error code. What the host and
software see is specified in :doc:`interface` sections 5.3, 5.5.1, 6.3 and
6.4.

11. Protocol models
===================

The L1 epochs, the L2 slice pipeline, the fences and bucket migration were
model-checked in Murphi (``make model``). The models, what they leave out and
the counterexamples they found are in :doc:`protocol_models`. The rules below
were settled by those runs and are part of this specification.

.. list-table:: Rules settled by the protocol models
   :header-rows: 1

   * - Area
     - Rule
   * - L2 MSHR lifetime
     - An MSHR is freed only after the T4 of its last replay, with its target
       list empty, no read in flight and no matching request in T3 or T4.
       Its fetch completes only when every fetched sector has arrived and
       none of its reads (at most four, one per sector) is in flight. Its way stays reserved,
       and is never a victim, until then. The reservation is held by the MSHR,
       outside the SECDED tag entry, so it survives an uncorrectable tag error,
       and a maintenance walk waits for such a way. An MSHR has one replay in
       flight at a time.
   * - L2 T3 decision
     - T3 decides on its repeated MSHR and pending-write lookups only, and
       forwards the tag write retired two cycles earlier.
   * - L2 parking
     - A full target list is a park reason of its own. A retry slot re-enters
       T0 when its park reason clears, and it may park again.
   * - L1 merging
     - A load merges only into an open MSHR whose install has not yet been
       selected at P0. An install's MSHR stays visible until the install
       leaves P3.
   * - Release generations
     - A GPU or SYS release closes the open write generation and waits for it
       to empty. A generation may be closed only when the older one is empty.
   * - SYS acquire (I)
     - A slice answers SYS_ACQ only after every host-coherent read that it had
       outstanding when the token arrived has returned, and none of those
       reads installs its data. The slice drops its host-coherent lines and
       clears the sectors of those owned by an MSHR.
   * - Host-coherent write-through (I)
     - A write-through or host atomic holds the line's MSHR and reserves its
       way until the host answers. Every later request to the line joins the
       target list, and a store or atomic in the list is sent to the host only
       when it replays, after the fill of the line has completed. A
       write-through or host atomic is therefore never outstanding beside
       another system-port transaction of its line. A fill can have up to
       four ReadOnce of disjoint sectors outstanding, because a load that
       joins it sends its own ReadOnce for the sectors it adds.
   * - Host-coherent atomics (I)
     - Every atomic to a host-coherent line is performed by the host, at any
       scope, because an atomic performed in L2 would leave a dirty
       host-coherent line. Atomics to other lines are performed in L2.
   * - Bucket migration
     - A drain token is answered when the bucket has no MSHR in the old slice.
       The table flips only when that slice holds no line, MSHR or pending
       write of the bucket.
