==========================
L1 Data Cache (``pbl_l1``)
==========================

Each SM has one L1 data cache of 128 KiB, organised as 128 sets of 8 ways with
128 B lines of four 32 B sectors. Stores write through to L2 and never
allocate, acquires invalidate the cache by bumping a 3-bit epoch, and misses
are tracked by 32 line MSHRs that merge up to 8 warp requests each. Ways 0 to
N-1 can be given to the shared-memory port as a plain SRAM. ``pbl_l1`` is a
wrapper around the units below, which are compiled in the order given.

.. list-table:: Modules and file order
   :header-rows: 1

   * - File
     - Contents
   * - ``pbl_l1_pkg.sv``
     - Internal sizes, pipeline operation, MSHR target and outbound entry types
   * - ``pbl_l1_data.sv``
     - The 16 data banks and the shared-memory port
   * - ``pbl_l1_mshr.sv``
     - MSHR entries and lookup, target lists, fill buffers, answer engine
   * - ``pbl_l1_out.sv``
     - Outbound flit queue, store data slots, credits, store and atomic tables
   * - ``pbl_l1_fence.sv``
     - Per-warp counts, fence table, write generations, epoch and scrub
   * - ``pbl_l1_rsp.sv``
     - Hit response buffer, response select and output register toward the SM
   * - ``pbl_l1_lines.sv``
     - Line-valid and epoch flops, scrub clears, registered set read
   * - ``pbl_l1_pipe.sv``
     - Request select, tag pipeline P0 to P4, tag RAM, store data RAM
   * - ``pbl_l1.sv``
     - Wrapper, crossbar response routing and quiesce handshake

``pbl_l1_pkg.sv`` must follow ``pbl_pkg.sv``. The units use ``pbl_fifo``,
``pbl_rr_arb``, ``pbl_credit``, ``pbl_sram_sp`` and ``pbl_sram_2p``.

1. Parameters and sizes
=======================

The wrapper has two parameters. ``VARIANT`` selects how a SYS-scope acquire is
performed (section 7) and ``NUM_SLICE`` is the number of token answers that
such an acquire waits for.

The table gives the fixed sizes that bound what the L1 holds at once. P0
reserves every resource an operation can need before it admits it, so a
request that finds a resource exhausted keeps ``o_sm_req_ready`` low until it
frees, and requests behind it wait too. Nothing waits after P0.

.. list-table:: Sizes
   :header-rows: 1

   * - Resource
     - Size
     - Effect when exhausted
   * - MSHRs
     - 32 lines
     - Loads wait at the port
   * - Warp requests merged per MSHR
     - 8
     - The next load allocates another MSHR
   * - Store data slots (stores and atomics between acceptance and send)
     - 8
     - Stores and atomics wait at the port
   * - Store table (stores awaiting L2 acknowledgement)
     - 16
     - Stores wait at the port
   * - Atomic table (atomics awaiting their result)
     - 8
     - Atomics wait at the port
   * - Outbound flit queue (reserved at P0 by every load, store, atomic and
       token)
     - 8 requests
     - Loads, stores, atomics and tokens wait at P0
   * - Hit response buffer (reserved at P0 by every load and malformed
       request)
     - 8 responses
     - Loads, stores, atomics and malformed requests wait at the port
   * - Crossbar credits
     - ``XBAR_IN_DEPTH`` (8) at reset
     - No flit is sent
   * - Write generations
     - 4
     - A GPU or SYS release waits at the port
   * - Fences in progress per warp
     - 1
     - Not checked at the port, because the SM issues nothing on the warp
       until the fence is answered

2. Ports
========

The port list is fixed by ``pbl_l1.sv``. The table describes the behaviour seen
at each group of ports.

.. list-table:: Port behaviour
   :header-rows: 1

   * - Ports
     - Behaviour
   * - ``i_sm_req_valid``, ``i_sm_req``, ``o_sm_req_ready``
     - One request is accepted per cycle. ``o_sm_req_ready`` is low while
       ``i_rst_n`` is low, until ``o_init_done`` and while ``o_quiesced`` is
       high. It depends
       combinationally on ``i_sm_req`` (``op``, ``warp``, ``scope`` and
       ``fence`` only) because admission checks the resources of the
       presented request, and on registered state and ``i_rst_n`` only
       otherwise. It does
       not depend on ``i_sm_rsp_ready``. The SM must hold a request stable while it is not
       accepted.
   * - ``o_sm_rsp_valid``, ``o_sm_rsp``, ``i_sm_rsp_ready``
     - Driven from a register. A response is held stable until accepted.
       Backpressure fills the hit response buffer and then holds loads at
       the port. The pipeline never stalls on it.
   * - ``o_xreq_valid``, ``o_xreq``, ``i_xreq_credit``
     - At most one flit per cycle, each using one credit. ``src``, ``part``
       and ``bucket`` are sent as zero for the crossbar to fill in.
   * - ``i_xrsp_valid``, ``i_xrsp``, ``o_xrsp_ready``
     - ``o_xrsp_ready`` is ``o_init_done`` ANDed with ``i_rst_n``. Every response flit lands in
       space reserved when its request was issued, so it is never lowered
       after the init walk. Flits are registered before they are decoded.
   * - ``i_smem_*``, ``o_smem_rdata``
     - Shared-memory port (section 8).
   * - ``i_carveout``, ``i_quiesce_req``, ``o_sm_idle_req``, ``i_sm_idle_ack``,
       ``o_quiesced``
     - Carveout and quiesce handshake (section 8).
   * - ``o_init_done``
     - Rises 128 cycles after ``i_rst_n`` rises and stays high until the next
       reset.

3. Pipeline
===========

Requests, fill installs and SYS_ACQ tokens share one five-stage pipeline. P0
admits an operation only when everything it can need later is reserved, from
counts held in registers. P1 to P4 then move every cycle: no stage holds on a
condition of a later stage, and no operation is ever replayed or dropped after
P0.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - Select an install (first), a token, or the SM request; check and take
       reservations, classify malformed requests, allocate a store slot,
       write store or atomic data into the slot RAM of the pipeline
   * - P1
     - Tag RAM read of the set (one RAM per way), line-state read and MSHR
       compare, both registered for P2; store or atomic table entry taken
   * - P2
     - Tag compare with line-valid and epoch check, MSHR lookup result,
       victim choice, store slot read, fill buffer read for an install
   * - P3
     - Data bank read of the requested sectors of the hit way pair, or
       whole-sector write of a store or install, or merge read of the sectors
       of a partial store; MSHR allocate, merge or
       close; tag write; copy of the store or atomic data into the outbound
       slot RAM. P3 is the L1 ordering point.
   * - P4
     - Hit or malformed response into the output register or the hit
       response buffer; merge write of a partial store; outbound entry into
       the outbound queue

The data banks return the sectors read in the previous cycle and zero in
every other sector, which masks the hit response, so the response port is
driven by P4 registers and the bank read data alone.

The table lists the reservations P0 takes. Each is a registered count, so
``o_sm_req_ready`` never depends on a later stage in the same cycle.

.. list-table:: Reservations at P0
   :header-rows: 1

   * - Resource
     - Taken by
     - Released
   * - MSHR
     - Load (the number of free MSHRs must exceed the loads in P1 to P3)
     - When the MSHR frees
   * - Store slot and store or atomic table entry
     - Store, atomic (a table entry is counted at P0 and chosen in P1)
     - The cycle after the last flit is sent, and the cycle after the
       response is accepted
   * - Outbound queue entry
     - Load, store, atomic, token
     - A load that hits releases it in P3, others when their last flit is
       sent
   * - Hit response buffer entry
     - Load, malformed request
     - A load that does not hit releases it in P3, others when the response
       enters the output register
   * - The next P0 slot
     - Store with a sector that is written in part
     - Taken by the merge write in P4

P2 takes the state of its set from the newest of three sources: the tag write
and line-state change made by the operation in P3 in the same cycle, the tag
write retired in the previous cycle, and the tag RAM. The line-state read of P1
registers the next state of the set, so it already holds the changes made in
the P1 cycle. The MSHR compare of P1 likewise treats an allocation made in the
same cycle as present, and P2 treats an allocation being made in P3 for the
same line as present. The match vector is masked with the MSHR valid bits in
P2. P3 checks again that an MSHR chosen for a merge is still open, not yet
filled and not full, and otherwise allocates a new one.

Installs take P0 ahead of tokens and SM requests and need no reservation. A
SYS_ACQ token of the fence engine passes the pipeline as an operation of its
own, so it leaves in order with the flits around it.

The table gives the latencies at the ports when nothing stalls. Cycle 0 is the
cycle in which the request is accepted.

.. list-table:: Latencies
   :header-rows: 1

   * - Event
     - Cycle
   * - Hit or malformed response valid
     - 5
   * - First outbound flit of a miss, store or atomic (``o_xreq_valid``)
     - 6
   * - Answer to the first waiting load, counted from the handshake of the
       last fill flit
     - 4, then one further waiting load per cycle
   * - Atomic response, counted from the handshake of the ATOMIC flit
     - 3
   * - Store response, counted from the handshake of the last ACK flit
     - 3

Back-to-back CTA hits are accepted one per cycle and return 128 B per cycle.
Under SM backpressure the hit response buffer (8 entries) keeps the port busy
in every cycle that ``i_sm_rsp_ready`` is high.

4. State
========

The table lists the state of the L1.

.. list-table:: L1 state
   :header-rows: 1

   * - State
     - Held in
     - Reset
   * - Tag and 4 sector-valid bits per line
     - 8 tag arrays (one per way) of 128 x 30 bits behind the 1R1W wrapper
     - Cleared by the 128-cycle init walk
   * - Line-valid bit and 3-bit epoch per line
     - Flops (1,024 lines) in ``pbl_l1_lines``
     - Line-valid cleared
   * - Line data
     - 16 single-port SRAMs of 256 x 256 bits, one per way pair and sector
       index; the row is the set and the low way bit
     - Not reset
   * - Hit responses waiting for the port
     - 8 entries, headers in flops, data in a 1R1W RAM of 8 x 1024 bits
     - Empty
   * - Current epoch
     - Flops
     - 0
   * - MSHRs
     - Flops (line, requested, arrived and error sector masks, open and
       complete bits, merge count); target lists and fill buffers in SRAM
     - All free
   * - MSHR answers waiting for the response select
     - Up to 2: the output registers of the answer fill buffer and target
       RAMs, and a skid register of one response in flops
     - Empty

A sector hits when its valid bit and the line-valid bit are set, the line's
epoch equals the current epoch, and the way is outside the carveout.

5. Requests
===========

5.1 Loads
---------

A CTA-scope load hits when every requested sector hits; it is answered from the
data array. Otherwise it merges into the open MSHR of the line if that MSHR
requested every sector the load needs, has not received all its fill data and
has fewer than 8 waiting requests. Otherwise it allocates an MSHR, which closes
every other MSHR of the line and sends one LOAD flit for the load's sectors.

A CTA-scope load that does not hit clears the valid bits of all its requested
sectors in P3, including those that hit. The load is answered from the fill,
which can be newer than the L1 copy, and a later store, atomic, allocation or
bump can close the MSHR so that the fill is never installed. Keeping the old
copy would let a later load of the SM read a value older than one already
returned.

A GPU- or SYS-scope load never hits and never merges. It clears the valid bits
of the sectors it requests in the L1, allocates an MSHR (closing older MSHRs of
the line) and sends a LOAD flit with its scope and ``hc``. Later CTA-scope loads
may merge into that MSHR.

Every waiting request of an MSHR is answered from its fill buffer, whether the
MSHR is open or not. The response holds the requested sectors and zero
elsewhere, with ``ERR_DATA`` if any requested sector arrived with an error.

5.2 Stores
----------

A store sends one STORE flit per sector that has any byte enabled, with that
sector's byte mask and data. It writes its enabled bytes into those sectors of
the line that are valid in the L1 (update-if-hit) and closes every MSHR of the
line in P3. A store never allocates a line or changes sector-valid bits. The
response is sent once every STORE flit has been acknowledged, with
``ERR_DATA`` if any ACK flit carried an error (section 9).

The data banks have no write mask, so every write is a whole sector. A store
whose written sectors are all fully covered writes them in P3. A store that
covers any sector in part is marked at P0 from its byte mask, and P0 leaves the
next slot empty. If it hits, it reads its way pair in P3 and writes the merged
sectors in P4, in the empty slot, so the write never meets another access on
its bank. An operation behind it reaches P3 after the write and sees the merged
data.

5.3 Atomics
-----------

An atomic sends one ATOMIC flit (sector one-hot, ``byte_mask`` the bytes of the
word, operand in ``data[63:0]``, compare in ``data[127:64]``). In P3 it clears
the valid bit of the touched sector and closes every MSHR of the line. The
response carries the old value from the ATOMIC response flit, zero-extended for
32-bit operations.

5.4 Malformed requests
----------------------

A request is answered with ``ERR_MALFORMED`` in the hit path, with no flit and
no state change, when any of the following holds:

* ``scope`` is 3.
* A load has an empty ``sector_mask``.
* A store has an empty ``byte_mask``.
* An atomic is not aligned to its size, has ``amo_64`` set with
  ``AMO_FADD32`` or ``AMO_FADD16X2``, or has an ``amo_op`` above
  ``AMO_FADD16X2``.

A malformed load or atomic counts as an earlier load or atomic of its warp for
the fence rules, and a malformed store or fence counts as nothing.

6. MSHR rules
=============

An MSHR is allocated in P3 and reserves its fill buffer at once. Fill flits
(``XRSP_DATA``) are written into the buffer and mark their sector arrived and,
if ``err`` is not ``ERR_NONE``, in error. When every requested sector has
arrived the MSHR is complete. It is then queued twice: to the answer engine,
which answers its waiting requests one per cycle in merge order, and to P0 as
an install.

The install passes through the pipeline and writes the line only if the MSHR is
still open when the install reaches P3. It installs the requested sectors that
arrived without error, into the way that already holds the line at the current
epoch or else into a victim chosen in P2 (the lowest-numbered invalid way
outside the carveout, or a round-robin way outside the carveout). The line is
stamped with the current epoch. An MSHR is freed when all its requests are
answered and its install has left P3.

The answer engine holds the MSHR it is answering, the next target and the
merge count in registers, and reads the fill buffer and the target list of one
waiting request per cycle. The RAM outputs form the answer offered to the
response select. A read is issued from these registers alone whenever the skid
register is empty, so neither ``i_sm_rsp_ready`` nor the response grant
reaches the RAM enables or addresses. An answer that is not granted in the
cycle of the next read is kept in the skid register, which goes to the
response select first, and no read is issued until it is granted. A burst of
answers therefore leaves one per cycle while ``i_sm_rsp_ready`` is high, and
under backpressure one in every cycle in which it is high.

The engine takes the next MSHR from the completion queue in the cycle of its
last read, so the answers of consecutive MSHRs follow without a gap. When the
queue is empty, an MSHR is taken straight from the fill flit that completes it,
which keeps the first answer at the latency given in section 3.

An MSHR is closed, so that nothing merges into it and its fill is not
installed, by any of the following:

* A store or atomic to the line reaching P3.
* A new MSHR allocated for the line.
* An epoch bump, which closes every MSHR. An MSHR allocated in the cycle of a
  bump starts closed.

Because an MSHR stays visible to lookups until its install has left P3, a store
or atomic in P2 that meets an install of its line in P3 sees the installed
sectors as valid, and updates or invalidates them in the next cycle.

7. Fences, epoch and scrub
==========================

7.1 Fence completion
--------------------

A fence is taken by the fence engine at acceptance and does not occupy the
pipeline. Each warp has two phases of counters, and a fence flips its warp to
the other phase, so the fence waits only for requests accepted before it.

.. list-table:: Per-warp and SM-wide counts
   :header-rows: 1

   * - Count
     - Incremented
     - Decremented
   * - Loads and atomics of the warp, per phase
     - Load or atomic accepted, malformed or not
     - Its response accepted by the SM
   * - Stores of the warp not past P3, per phase
     - Store accepted
     - Store leaves P3
   * - Stores of the SM per write generation
     - Store accepted, in the current generation
     - Every STORE flit of the store acknowledged

A GPU or SYS release records the generations that hold stores when it is
accepted and closes the current generation, so it waits for every store of the
SM accepted before it and for none accepted after it. The completion rules are
those of the interface specification (Memory model, Fences). The table gives
the latency of each fence response when the response port is free.

.. list-table:: Fence response latency
   :header-rows: 1

   * - Fence
     - Response valid, in cycles after the later of acceptance and the
       handshake of the last event it waits for
   * - CTA acquire, CTA release
     - 2
   * - GPU acquire, SYS acquire in D
     - 2, or 3 when a bump was made in the previous cycle
   * - SYS acquire in I
     - 3 after the handshake of the last token answer
   * - GPU and SYS release
     - 3 after the handshake of the last acknowledgement

The fence engine picks one ready fence per cycle, in the cycle its condition is
met or its bump is made, and holds it in a response register until the SM port
takes it, so the epoch has changed by the time the SM sees the response. The
register drives the SM port directly whenever the output register of the
response select is empty. While a fence waits nothing else enters the output
register, so a fence waits at most for the one response already held there.
Fences that become ready together share the register one per cycle, which adds
a cycle for each fence ahead.

Fence responses take priority over every other response, followed by atomic
results, store responses, MSHR answers and hits. Fence responses never enter
the hit response buffer, so buffered hits and a burst of MSHR answers do not
delay them. Among fences, GPU and SYS
acquires go first, ahead of releases and CTA fences. Within each of the two
groups, fences answer oldest first, by the cycle in which their condition was
met, and round-robin by warp among equals. When at most one acquire becomes ready per cycle and
``i_sm_rsp_ready`` is high, every GPU acquire is answered within 4 cycles.

In variant I a SYS-scope acquire, once its loads and atomics are answered, sends
one TOKEN flit (``token = TOKEN_SYS_ACQ``, ``scope = SYS``). The crossbar copies
it to every slice, and the acquire waits for ``NUM_SLICE`` TOKEN responses with
its transaction id before it bumps the epoch. The token is offered from a
register in the fence engine.

7.2 Epoch and scrub
-------------------

A bump adds one to the current epoch, which invalidates every line at once and
closes every open MSHR. Acquires that are ready in the same cycle share one
bump, and bumps are at least 2 cycles apart.

The scrub visits one group of 16 sets every cycle, in a fixed walk of 8 cycles
that runs from reset and never restarts, and clears line-valid for every line of
the group whose epoch differs from the current one. An epoch value may become
current again only after all 8 groups have been visited while it was not
current. A bump needs the next value to be free, and with 8 values and 2 cycles
between bumps it always is.

7.3 Ordering
------------

The L1 orders a fence only after requests accepted before it. The SM issues no
request on a warp between a fence and its response (interface specification,
Memory model, Fences), and the L1 does not check this at the port. A fence
that arrives on a warp with a fence in progress is dropped without a response,
and an assertion in the fence engine (``a_fence_warp_idle``) reports it.
Apart from fences, responses of one warp may return in any order: a hit can
overtake a miss, and store, atomic and load responses are independent.

Requests of one SM leave in P3 order, which is acceptance order, and the
crossbar keeps that order per slice, so stores, atomics and loads of one SM to
one line reach L2 in acceptance order. A load accepted after a store of the
same SM to the same bytes returns that store's value or a later one, whichever
warp made the store, because the store updates a hit line in P3 and closes any
MSHR whose fill could be older.

8. Shared memory, carveout and quiesce
======================================

The shared-memory port owns ways 0 to N-1 of the data array (N is twice the
carveout code). A read returns the 128 B row on ``o_smem_rdata`` 2 cycles after
``i_smem_en`` with ``i_smem_we`` zero, and the value is held until the next
read. A write stores the sectors selected by ``i_smem_we``. An access to a way
at or above N is ignored and reads as zero. The port never waits for the cache
because the cache never reads or writes a carveout way.

``o_sm_idle_req`` follows ``i_quiesce_req`` one cycle later. ``o_quiesced`` is
registered and is high while ``i_quiesce_req``, ``o_sm_idle_req`` and
``i_sm_idle_ack`` are high and the L1 holds nothing: no operation in the
pipeline, reservation, MSHR, unanswered or buffered response, queued or unsent
flit, store or atomic waiting for L2, fence in progress, and every crossbar
credit returned. While ``o_quiesced`` is high ``o_sm_req_ready`` is low. The
SM must raise ``i_sm_idle_ack`` only while it presents no request, because
``o_quiesced`` is decided from the state of the previous cycle.

The reconfiguration sequencer changes the carveout in this order:

1. Raise ``i_quiesce_req`` and wait for ``o_quiesced``.
2. Change ``i_carveout``.
3. Keep ``i_quiesce_req`` high for at least 2 more cycles, then drop it.

The L1 samples ``i_carveout`` only in cycles in which ``o_quiesced`` is high. A
change at any other time is ignored until the next quiesce. In the cycle after
it takes a new carveout the L1 clears line-valid for every way between the old
and the new N, so lines of ways that enter or leave the carveout are lost and
no later request hits them. ``o_quiesced`` falls one cycle after
``i_quiesce_req``.

9. Crossbar transactions
========================

The ``txn`` field of a request flit names the table that will take its
responses. The table lists the encoding.

.. list-table:: Transaction ids
   :header-rows: 1

   * - ``txn[7:6]``
     - Request
     - ``txn[5:0]``
     - Responses expected
   * - 0
     - LOAD
     - MSHR index (0 to 31)
     - One ``XRSP_DATA`` per requested sector, with ``sector`` set
   * - 1
     - STORE
     - Store table index (0 to 15)
     - One ``XRSP_ACK`` per STORE flit
   * - 2
     - ATOMIC
     - Atomic table index (0 to 7)
     - One ``XRSP_ATOMIC`` with the old value in ``data[63:0]``
   * - 3
     - TOKEN
     - Warp
     - ``NUM_SLICE`` ``XRSP_TOKEN``

Response flits may arrive in any order. An ``err`` other than ``ERR_NONE`` on
an ``XRSP_ATOMIC`` flit makes the atomic's response carry ``ERR_DATA``. A store
is answered ``ERR_DATA`` when any one of its ``XRSP_ACK`` flits carried an
error, and ``ERR_NONE`` otherwise. An ACK with an error still counts as an
acknowledgement for the store response and for releases.

10. Reset
=========

``i_rst_n`` resets all control state: the pipeline, MSHRs, tables, queues,
credits (to ``XBAR_IN_DEPTH``), fence engine, epoch (0) and line-valid bits. The
init walk then writes every tag RAM row to zero over 128 cycles, after which
``o_init_done`` rises and requests are accepted. A request presented in the
cycle after ``o_init_done`` rises is handled normally.

``o_sm_req_ready`` and ``o_xrsp_ready`` are ANDed with ``i_rst_n``, so they are
low in every cycle in which ``i_rst_n`` is low and nothing presented in such a
cycle is taken. ``o_xreq_valid`` and ``o_sm_rsp_valid`` come from registers.
They are low from the second cycle of reset to the end of the init walk. The
shared-memory contents and line data are not reset.

11. Implementation notes
========================

The data array is 16 single-port banks of 256 rows x 256 bits, one per way
pair and sector index, so each maps to one fakeram7_256x256 macro with no write
mask. A hit reads the four sector banks of its way pair. Carveout ways are
whole way pairs, so a bank belongs either to the cache or to the shared-memory
port. With ``PBL_MACROS`` defined, Yosys elaborates ``pbl_l1`` to 16
fakeram7_256x256, 2 fakeregfile_128x64 (target lists) and 84 fakeregfile_64x64
(two copies of the store slot data, the fill buffers for answers and for
installs, and the hit response buffer). The tag arrays (128 x 30 bits per way)
are small enough for the SRAM wrapper to keep in flops.

Store and atomic data is written at P0 into the slot RAM of the pipeline,
which is read in P2 for the update-if-hit write and copied in P3 into the
outbound slot RAM, where it waits until the flit is sent. The outbound copy is
written from the RAM output, so each reader holds its output independently.
The fill buffers are likewise kept twice, one copy for the answer engine and
one for installs. The hit response buffer keeps its data in a
1R1W RAM that is read one cycle ahead of its head.

The units are laid out one by one, each with 30% of the cycle as its input and
output budget, so a path that enters a unit at a port must end at a register
of that unit, and the reverse. The table lists the registers that keep the long
paths within this rule.

.. list-table:: Registers on unit boundaries
   :header-rows: 1

   * - Register
     - Unit
     - Breaks
   * - P1 operation (``p1_op_r``, ``p1_gen_r``)
     - ``pbl_l1_pipe``
     - SM request to the store and atomic tables, which allocate in P1
   * - Store data RAM output
     - ``pbl_l1_pipe``
     - SM request to the outbound slot RAM (copied in P3)
   * - Slot, store and atomic release (``slot_release_r``, ``store_release_r``,
       ``atomic_release_r``)
     - ``pbl_l1_out``
     - Flit send and response grant to the admission counts of P0
   * - Lookup result (``lu_match_r``, ``lu_open_valid_r``, ``lu_open_idx_r``,
       ``lu_subset_r``)
     - ``pbl_l1_mshr``
     - P1 line to the merge choice of P2
   * - Set read (``rd_valid_r``, ``rd_epoch_r``)
     - ``pbl_l1_lines``
     - P1 set to the tag compare of P2
   * - Outbound entry (``enq_r``)
     - ``pbl_l1_pipe``
     - P3 decision to the outbound queue
   * - Crossbar response (``xrsp_r``)
     - ``pbl_l1``
     - Response flit to the MSHRs, tables and fence engine
   * - Answer engine (``ans_idx_r``, ``ans_t_r``, ``ans_cnt_r``) and skid
       register (``skid_r``, ``skid_valid_r``)
     - ``pbl_l1_mshr``
     - SM response ready and the answer grant to the fill buffer and target
       RAM reads

The MSHRs decode the completion of a fill per entry: each entry keeps ready,
from its own registers, the sector whose fill would complete it, so a fill
flit only selects one bit per MSHR and the completion queues take the OR of
those bits.

P0 counts the store slots, store table entries and atomic table entries in
use (``slot_cnt_r``, ``store_used_r``, ``atomic_used_r``) and admits a store or
atomic only while one of each is free. The outbound unit chooses the table
entry in P1 from its own valid bits, and the count guarantees that one is
free. Two short port-to-port paths remain by design: the SM request to
``o_sm_req_ready`` and to the acceptance inputs of the fence engine, and the
MSHR state through the P3 merge decision to the MSHR allocate and merge
commands. The close mask leaves out a merge candidate that is still open, not
filled and not full, so it does not wait for the merge decision.

The pipeline offers a fence to the fence engine (``o_fence_offer``) with the
ready terms of a fence, and neither the ready nor the offer selects the fence
state of the warp. The engine writes the fence table from the decoded warp and
the state of each warp. Each warp's fence state is one-hot (``fstate_r``), and
every per-warp condition that the response arbitration reads is a registered
flag, computed from the next value of its counter:

* ``load_zero_r`` and ``store_zero_r``, set while the waiting phase of the
  warp has no load or store outstanding.
* ``tok_done_r``, set when a SYS acquire in variant I has all its token
  answers.
* ``gen_clear_r``, set while none of the generations that a waiting GPU or SYS
  release waits for holds a store. It is computed from the acknowledges alone,
  because stores enter only the current generation and a waiting release
  never waits for it.

These flags add no cycle to any fence, because each is written on the edge
that also writes its counter.

The acquire class is arbitrated twice in every cycle, once with the warps
that are eligible for a bump and once without them. The registered bump
permission (``bump_allowed_r``) then selects one grant, so it drives a final
multiplexer rather than the request of every warp. The grant is the same as
that of a single arbiter whose requests include the permission.

Concurrent assertions at the end of each module check the handshakes, queue
and counter bounds, that every response flit matches an outstanding request,
that at most one MSHR per line is open, that every MSHR answer reaches the
response select once and in order, that no carveout way is installed, that
a bump only uses a free epoch value, that every operation in P3 has the
resources it was admitted with (no replay), that P1 to P4 move every cycle, and
that the merge write of a partial store meets an empty P3.
They are disabled while ``i_rst_n`` is low. Those that look back a cycle
(``$past``, ``$stable`` or ``|=>``) are also disabled in the first cycle after
reset, because the sampled history then still holds the state from before the
reset.
