===================
Formal Verification
===================

The formal target proves, at small sizes, the properties whose faults random
simulation finds least easily: the order of a queue, flits lost or repeated,
credit counts that drift, and requests that wait without bound. Each proof
instantiates one RTL module in a harness under ``dv/formal``, drives its
inputs only as the surrounding logic may, and checks immediate assertions of
one expression each. SymbiYosys reads the RTL through ``read_slang`` with
``SYNTHESIS`` defined, so the modules' own concurrent assertions are left out
of the proof and the harness holds every assertion that is proved.

``make formal`` runs every task listed in section 2. A task that ends in
FAIL, UNKNOWN, ERROR or TIMEOUT (240 s per task) fails the target. Every
property proved for the L1 MSHRs, the fence engine, the line epochs and the
crossbar request input is also written as a concurrent assertion at the end of
its RTL module (section 4), so that the unit and top-level testbenches check
it in simulation. The properties of the crossbar slice output are written as
concurrent assertions in the checker ``pbl_xbar_out_check``, which the
crossbar testbench binds into every ``pbl_xbar_out``.

1. Method
=========

Every harness holds reset in the first cycle and leaves ``i_rst_n`` free
after it, so a reset can arrive in any later cycle. Assertions are checked in
every cycle after the first reset in which reset is not asserted. The reset
assumption and the ``check`` enable are written once, in
``dv/formal/pbl_formal_reset.svh``, which every harness includes.

Order, loss and duplication are checked with sequence numbers. The harness
gives each accepted entry the next number of its stream, carries it in the
header and the payload, and requires every entry that leaves to carry the
number after the last one that left. The numbers wrap at a power of two
larger than the number of entries that can be held, so a lost, repeated or
reordered entry always shows a wrong number.

Where a module's contract is set by a pipeline around it, the harness holds a
model of that pipeline built from the same rules. The L1 MSHR harness carries
operations through P1 to P3, looks up the MSHRs from P1, takes the allocation
in P3 as already made in P2, and allocates, merges, closes and installs in P3
as the L1 pipeline does, with admission against the free MSHR count at P0.
The fence harness moves every store to P3 three cycles after acceptance and
acknowledges it at any later time. The crossbar input harness plays the
sequencer: it holds one bucket, sends a drain token to the bucket's slice,
flips the bucket's table entry only after that token has left, clears the
hold and releases in the next cycle, and begins a new hold only when the hold
queue has emptied.

The slice output harness plays the route stages of three sources and the
partition queues of one slice. Each source holds at most one flit for the
slice and keeps its request and header until the grant. Its payload is defined
only in the cycle after the grant, when the input RAM reads it, and is free in
every other cycle, so a lane that takes its payload in any other cycle or from
another source shows a wrong payload. Every flit on a lane enters the queue of
its partition in that cycle, and every pop returns its credit in any later
cycle. Because each source has at most one flit granted per cycle and the
flit must leave in the next cycle, order within a source follows from the
sequence numbers, with no queue in the unit to hold flits back.

Two engines are used. ``abc pdr`` finds its own inductive invariant. Where
it does not converge, ``smtbmc`` with bitwuzla runs k-induction, and the
harness states the invariant that closes the induction as further assertions
(pointer rings, the partition of entries between free list and queues, the
numbers held in each entry). These are proved together with the properties.
Every proof below is unbounded. The depth given for k-induction is the
induction length, not a bound on the result. The L2 MSHR harness also keeps, for
each target slot, the MSHR that owns it and its place in that MSHR's list,
and asserts that every list is one chain from head to tail as long as its
count. The harnesses that check answers or replays give each request an id
that no live request holds and keep a reference list per MSHR, so a request
that is lost, repeated or taken out of order shows a wrong id.

2. Proofs
=========

The table lists each task, the module it proves and the size used.

.. list-table:: Proof tasks
   :header-rows: 1

   * - Task
     - Module
     - Size
     - Engine
     - Depth
   * - ``fifo:depth4``, ``fifo:depth6``
     - ``pbl_fifo``
     - DEPTH 4 and 6, WIDTH 3
     - smtbmc bitwuzla, k-induction
     - 1, unbounded
   * - ``credit:max4``
     - ``pbl_credit``
     - MAX_CREDIT 4
     - abc pdr
     - unbounded
   * - ``rr_arb:n4``, ``rr_arb:n5``
     - ``pbl_rr_arb``
     - N 4 and 5
     - abc pdr
     - unbounded
   * - ``xbar_voq:order``
     - ``pbl_xbar_voq``
     - NUM_DST 3, DEPTH 4, LANES 2
     - smtbmc bitwuzla, k-induction
     - 1, unbounded
   * - ``xbar_alloc:safety``
     - ``pbl_xbar_alloc``
     - NUM_IN 2, NUM_OUT 3, OUT_CREDIT 3, LANES 2
     - abc pdr
     - unbounded
   * - ``xbar_alloc:progress``
     - ``pbl_xbar_alloc``
     - NUM_IN 2, NUM_OUT 3, OUT_CREDIT 8, LANES 2
     - smtbmc bitwuzla, k-induction
     - 18, unbounded
   * - ``xbar_in:order``
     - ``pbl_xbar_in``
     - NUM_SLICE 2, IN_DEPTH 2, HOLD_DEPTH 2, 2 buckets
     - smtbmc bitwuzla, k-induction
     - 4, unbounded
   * - ``xbar_out:order``, ``xbar_out:cover``
     - ``pbl_xbar_out`` with its two ``pbl_rr_arb``
     - NUM_SRC 3, NUM_PART 8, PARTQ_DEPTH 16, SLICE_LANES 2
     - smtbmc bitwuzla, k-induction; cover to depth 20
     - 4, unbounded
   * - ``l2_mshr:prove``, ``l2_mshr:cover``
     - ``pbl_l2_mshr`` with its table, lines and lists
     - NUM_MSHR 4, NUM_TGT 4, SLICE_SETS 64
     - smtbmc bitwuzla, k-induction; cover to depth 12
     - 4, unbounded
   * - ``l1_mshr:prove``
     - ``pbl_l1_mshr``
     - NUM_MSHR 2, 8 targets per MSHR, 2 lines
     - smtbmc bitwuzla, k-induction
     - 3, unbounded
   * - ``l1_fence:fence_d``, ``l1_fence:fence_i``
     - ``pbl_l1_fence`` with ``pbl_l1_lines``
     - WARP_COUNT 2, NUM_SLICE 2, 8 sets of 1 way, variant D and I
     - smtbmc bitwuzla, k-induction
     - 4, unbounded

The table gives the properties of each task. A bound holds at the size
proved and is not claimed for the full-size build.

.. list-table:: Properties
   :header-rows: 1

   * - Task
     - Property
   * - ``fifo``
     - Entries leave in the order they were pushed, none lost or repeated.
       ``o_count`` equals pushes less pops and never exceeds DEPTH.
   * - ``credit``
     - The count never exceeds MAX_CREDIT. With a receiver queue of
       MAX_CREDIT entries and a one-cycle return path, the count plus the
       queue occupancy plus the return in flight always equals MAX_CREDIT,
       so the receiver never overflows.
   * - ``rr_arb``
     - The grant is one-hot or zero, goes only to a requester and is never
       zero while any request is present. A request that stays asserted
       loses at most N - 1 grants to others before it wins.
   * - ``xbar_voq``
     - Flits to one destination leave in the order they arrived, with the
       header and payload of the same flit, none lost or repeated.
       ``o_pending`` and ``o_multi`` match the flits not yet accepted, the
       two output lanes never carry one destination, and ``o_ready`` is low
       when, and only when, all DEPTH entries hold flits that have not yet
       left on the output lanes, or in the first cycle after reset.
   * - ``xbar_alloc:safety``
     - A destination credit counter never exceeds OUT_CREDIT, and credits
       held in the accept stage, in the dequeue and output stages and in the
       destination buffer always add up to OUT_CREDIT, so a destination
       buffer never overflows. At most one slice lane is accepted per
       destination per cycle, an accept names a queue that holds a flit, and
       the two lanes of a slice name different destinations.
   * - ``xbar_alloc:progress``
     - With every destination draining each cycle, a slice queue that holds
       a flit for a destination waits at most 9 cycles without an accept.
       The bound is tight: 8 fails.
   * - ``xbar_in``
     - Flits of one bucket leave in the order they arrived, with their own
       payload, none lost or repeated, and every flit not yet granted sits in
       the hold queue, the route stage or the input FIFO, in arrival order. No
       flit that arrived while its bucket was held leaves before the release,
       and every flit goes to the slice of its bucket's table entry, so
       released flits go to the new slice. Credits held by the source, the
       FIFO, the route stage and the return register add up to IN_DEPTH, and
       every payload slot is free or named by exactly one flit.
   * - ``xbar_out``
     - A grant goes only to a requesting source, to at most two sources per
       cycle, and every granted flit is on a lane in the next cycle with the
       header it had at the grant and the payload its source read in that
       cycle. No flit is on a lane without a grant, none is lost or repeated,
       flits of one source leave in the order they were granted, lane 1
       carries a flit only with lane 0, and the two lanes carry different
       sources. A grant takes a credit of its partition that is not yet spent,
       the count of every partition stays at or below PARTQ_DEPTH, and the
       count plus the flits on the lanes, in the partition queue and with
       credits owed always equals PARTQ_DEPTH, so no partition queue
       overflows. A source that requests with a credit for its partition
       waits fewer than NUM_SRC cycles for its grant. The cover task reaches
       two lanes in one cycle, both lanes on one partition, both arbiters on
       one source with lane 1 idle, two requesters of one partition with a
       single credit, requests that wait with no credit, a full partition
       queue, and a wait of NUM_SRC - 1 cycles.
   * - ``l1_mshr``
     - At most one open, incomplete MSHR holds a line. No MSHR takes more
       than 8 loads. An MSHR passed by an epoch bump after its allocation is
       never open again, so its install writes no valid sector. Every load
       taken by an MSHR is answered exactly once, after the last sector of its
       MSHR arrived, and an answer names no other load. An allocation takes a
       free MSHR, the free count matches the table, and both completion queues
       hold each complete MSHR once until it is answered or installed.
   * - ``l1_fence``
     - A GPU or SYS release is answered only after every store accepted before
       it, of any warp, has its acknowledge, and a CTA release only after the
       warp's earlier stores have passed P3. A fence is answered only after
       the warp's earlier loads. A GPU acquire (and a SYS acquire in variant
       D) is answered after an epoch bump that followed its acceptance, and a
       SYS acquire in variant I after a bump that followed its last token
       answer. A line that is valid at the current epoch was opened after the
       last bump, so no epoch value is current again before the scrub has
       cleared every set of it. The phase and busy outputs match the fences
       accepted. A warp's release condition flag equals its generation wait
       against the busy generations (``a_gen_clear``), and a waiting release
       never waits for the current generation (``a_gen_wait_cur``).
   * - ``l2_mshr``
     - No two live MSHRs hold the same line, and a lookup matches at most
       one. Nothing is lost or duplicated: the free MSHR count plus the live
       MSHRs equals NUM_MSHR, the partition counts add up to the live MSHRs,
       the free target count equals the free slots, and the free targets plus
       the list lengths of the live MSHRs equal NUM_TGT. Every MSHR that waits
       to replay sits in exactly one of the two index queues, and every MSHR
       with granted sectors not yet sent sits once in one of the two read
       queues (or is about to enter the widening queue). No two reads of an
       MSHR in flight share a sector (``a_one_read_per_sector``), a read
       names only fetched sectors, no fill beat arrives for a free MSHR
       (``a_no_beat_free``), a widening is granted only in the fetch state
       (``a_grant_in_fetch``), and no MSHR completes or is freed with a read
       in flight (``a_complete_no_read``, ``a_free_no_read``). The sectors in
       flight are the fetched ones neither pending nor arrived, and the read
       count never exceeds them (``a_reads``). An allocation takes a free
       MSHR and a free target slot, no index queue overflows, and a staged
       target belongs to the streaming MSHR. Targets are staged for T0 in
       arrival order with their own payload, and a pop removes the oldest
       target of its MSHR, by a reference list per MSHR in the harness and
       in simulation by the checker of section 4. An
       MSHR is in the streaming state exactly when it is the stream's own or
       released from it, a released MSHR has exactly its head target in
       flight, and every target in flight is the next of its MSHR in list
       order. The cover task reaches a full table, a join to a streaming
       MSHR, a retry, a release, a poisoned MSHR and a poisoned replay that
       installs nothing, the second target of a list replayed with its
       payload, a pop from a list of two, a stream started behind a released
       MSHR, a released MSHR queued again for a target that joined it, a stop
       of a released target while the next stream runs, and the fill of a
       fetch re-armed by a released target.

3. Environment
==============

Each harness constrains its inputs to the contract of the logic around the
module. The table lists the constraints.

.. list-table:: Input constraints
   :header-rows: 1

   * - Task
     - Constraints
   * - ``fifo``
     - No push into a full queue unless it pops in the same cycle, no pop
       from an empty queue.
   * - ``credit``
     - A flit is sent only with ``o_avail`` high. The receiver pops at any
       rate and returns one credit a cycle after each pop.
   * - ``rr_arb``
     - None. Requests and ``i_advance`` are free.
   * - ``xbar_voq``
     - ``i_dst`` below NUM_DST. An accepted lane names a destination with
       ``o_pending`` high, and two accepted lanes name different
       destinations.
   * - ``xbar_alloc``
     - Each slice queue holds at most 3 flits, and flits arrive at any rate.
       The allocator sees only ``i_pending`` and ``i_multi``, so it cannot
       tell such a queue from a longer one.
       An accepted flit reaches its destination buffer two cycles later, and
       the buffer returns a credit in the cycle it pops. The buffers pop at
       any rate in the safety task and every cycle in the progress task.
   * - ``xbar_in``
     - The source sends only with a credit, loads to line 0 or 1 (buckets 0
       and 1). The sequencer follows the order of section 1. Grants name a
       slice that the input requests. Table entries are below NUM_SLICE.
   * - ``xbar_out``
     - Sources follow the route stage model of section 1, with any header
       and any partition (the harness sets ``src`` and ``txn``). Headers and
       payloads are free while a source does not request. The slice pops a
       partition queue only when it holds a flit and returns a credit only
       for a pop that has not yet returned one, at most one per partition
       per cycle.
   * - ``l1_mshr``
     - Loads, stores and installs flow through the pipeline model of section
       1, with a nonzero sector mask. A load carries an id that no load in the
       pipeline or in an MSHR holds. A fill names a sector that its MSHR
       requested and that has not yet arrived. Bumps, closes by stores,
       fill errors and answer grants come at any time.
   * - ``l1_fence``
     - One request is offered per cycle. A fence is offered in any cycle
       (a GPU or SYS release only while ``o_release_ok`` is high), also to a
       warp that has a fence, and the engine must take it only into a warp
       with none. At most 3 loads per warp and phase and 2 stores are outstanding.
       A store is acknowledged after P3, a load answer names an outstanding
       load, and each token is answered once by each of NUM_SLICE slices.
       Lines are opened at the current epoch in any set, and carveout clears
       come at any time.
   * - ``l2_mshr``
     - Command, fill and query indices below NUM_MSHR and only the five
       command kinds. An allocation comes only when the counts of the cycle
       before, less what T4 took in it, leave a free MSHR and a free target,
       and only for a line that no live MSHR holds; a join only to a live
       MSHR with a free target. Pops, retries and re-arms act on the oldest
       target taken by T0 and not yet resolved, of whichever MSHR, and a
       retry or re-arm squashes the later targets of its own MSHR only. T0
       takes no target of an MSHR that T4 stops in the same cycle. Every allocate and
       re-arm names at least one sector to fetch. A fill returns each fetched
       sector once, and only after its read has left the read queues (or,
       for a write-through or host atomic, after the command). A read is
       counted done, on either of the two done ports, only while it is
       counted, and before the fill of its last sector, so a fill comes only
       while the MSHR has more sectors in flight than reads counted. A join
       may name any sectors to add. Every target
       carries an id, in its header and its payload, that no live target
       holds, and its host-coherent bit is free. Other payload fields are
       constant.

With the constraint that every allocate and re-arm names a sector removed,
the base case of ``l2_mshr:prove`` fails at step 3: an MSHR in the fetch
state with no sector to wait for is never queued. The RTL assertion
``a_fetch_not_empty`` in ``pbl_l2_mshr`` rules this out in simulation.

4. Concurrent forms
===================

SymbiYosys reads the RTL with ``SYNTHESIS`` defined, so the concurrent
assertions below are not part of the proofs. They state the proved
properties in terms the module itself can see and run in every unit and
top-level test, from the assertions section at the end of each module. The
table lists them.

.. list-table:: Concurrent forms of the proved properties
   :header-rows: 1

   * - Module
     - Assertion
     - Property
   * - ``pbl_l1_mshr``
     - ``a_open_lines``, ``a_merge_limit``
     - No two open, incomplete MSHRs hold one line, and no MSHR holds more
       than 8 loads.
   * - ``pbl_l1_mshr``
     - ``a_stale_closed``, ``a_stale_install``
     - An MSHR that a bump passed after its allocation is not open, so an
       install of it finds it closed.
   * - ``pbl_l1_mshr``
     - ``a_answer_once``, ``a_answer_all``
     - The answer engine issues no more answers for an MSHR than it took
       loads, and an MSHR is freed only once every load it took was issued.
   * - ``pbl_l1_fence``
     - ``a_fence_answers``
     - A fence is answered only after the warp's earlier loads. A GPU or SYS
       release is answered only after as many acknowledges of each generation
       as that generation held stores at its acceptance. An acquire of GPU or
       SYS scope is answered only after a bump that followed its acceptance
       and its last token answer.
   * - ``pbl_l1_fence``, ``pbl_l1_lines``
     - ``a_epoch_free``, ``a_epoch_fresh``
     - A bump moves only to an epoch value that every set group has scrubbed,
       and a line read as valid at the current epoch was opened after the
       last epoch change.
   * - ``pbl_xbar_in``
     - ``a_bucket_order``, ``a_release_after_flip``
     - Flits of one bucket leave in arrival order, held flits included, and a
       held flit is released only once its bucket is no longer held.
   * - ``pbl_xbar_out`` (checker ``pbl_xbar_out_check``)
     - ``a_grant_requested``, ``a_grant_count``, ``a_lane_order``
     - Grants go only to requesters, at most two per cycle, and lane 1
       carries a flit only with lane 0.
   * - ``pbl_xbar_out`` (checker ``pbl_xbar_out_check``)
     - ``a_lane_granted``, ``a_delivered``, ``a_lane_count``
     - Every lane carries the header of a source granted in the cycle before
       and the payload that source reads, every such grant appears on a
       lane, and the lanes carry exactly as many flits as there were grants,
       so none is lost or repeated and two lanes never carry one source.
   * - ``pbl_xbar_out`` (checker ``pbl_xbar_out_check``)
     - ``a_credit_held``, ``a_credit_bound``, ``a_progress``
     - The checker counts credits per partition from the grants and the
       returns. Grants never take more than the count, the count stays at or
       below PARTQ_DEPTH, and a request whose partition has a credit waits
       fewer than NUM_SRC cycles.
   * - ``pbl_l2_mshr_table``
     - ``a_grant_in_fetch``, ``a_grant_new_sectors``, ``a_fill_expected``,
       ``a_complete_no_read``, ``a_free_no_read``, ``a_reads_in_fetch``
     - A widening is granted only in the fetch state and only for sectors
       outside the fetch mask, a fill beat arrives only for a fetching MSHR
       and a sector already sent, and no MSHR completes, leaves the fetch
       state or is freed with a read queued or in flight.
   * - ``pbl_l2_mem_axi``, ``pbl_l2_sys``
     - ``a_one_read_per_sector``
     - A new read of an MSHR shares no sector with a read of that MSHR still
       in flight on the memory port or the system port.
   * - ``pbl_l2_mshr``
     - ``a_stage_next``, ``a_stream_oldest``, ``a_pop_oldest``,
       ``a_list_length``
     - Targets are staged for T0 in arrival order with their own header and
       payload, every pop, retry and re-arm acts on the oldest target in
       flight, a pop removes the oldest target of its MSHR, and every list is
       as long as the unit's own count.

The checker sees only the ports of ``pbl_xbar_out``, so it counts credits
itself instead of reading the module's counters. Both crossbar testbench
builds (4 x 4 and 16 x 16 with the host port) list it.

The target order of the L2 MSHRs needs a reference list per MSHR, which the
RTL does not hold. Its concurrent form is therefore the testbench module
``pbl_l2_mshr_order_check`` in ``dv/l2``, which the slice testbenches of both
variants bind into every ``pbl_l2_mshr``. It is described in L2 Slice
Verification, section 4.9.

5. Planted faults
=================

Each new proof was run on a scratch copy of the RTL with a one-line fault in
the module proved. These are not mutant rows. The proof fails on a planted
fault in every case. A k-induction proof that fails only its induction step
ends in UNKNOWN, which fails the target, so a bounded run of greater depth was
used to show a counterexample from reset. The table gives the results.

.. list-table:: Proofs on planted faults
   :header-rows: 1

   * - Task
     - Fault
     - Result
   * - ``l1_mshr:prove``
     - ``lu_alloc_hit`` tied to 0, so a lookup in P1 misses the allocation
       made in the same cycle
     - UNKNOWN at depth 3 (``a_one_open_per_line``). Depth 8: FAIL at step 7,
       two open MSHRs for one line.
   * - ``l1_mshr:prove``
     - An allocation opens its MSHR even in the cycle of a bump
     - Depth 8: FAIL at step 5 (``a_bump_closes``).
   * - ``l1_mshr:prove``
     - The answer skid register drops the answer it holds
     - FAIL in induction (``a_held_count``).
   * - ``xbar_in:order``
     - ``load_held`` tied to 0, so no flit is held
     - FAIL at step 3 (``a_before_held``), a flit that arrived during the
       hold is routed without being held.
   * - ``l1_fence:fence_d``
     - The generation wait removed from the release condition
     - UNKNOWN at depth 4. Depth 8: FAIL at step 4 (``a_release_acked``).
   * - ``l1_fence:fence_d``, ``l1_fence:fence_i``
     - An acquire requests its answer without waiting for the bump permission
     - UNKNOWN at depth 4. Depth 8: FAIL at step 4 (``a_acquire_bumped``) in
       both variants.
   * - ``l1_fence:fence_d``
     - The scrub in ``pbl_l1_lines`` clears lines of the current epoch in
       place of the others
     - UNKNOWN at depth 4. Depth 16: FAIL at step 4 (``a_epoch_scrubbed``), a
       line of an old epoch survives the walk of its group.
   * - ``l2_mshr:prove``
     - A pop leaves the head pointer of its list in place
     - UNKNOWN at depth 4 (``a_lists``). Depth 10: FAIL at step 6
       (``a_lists``).
   * - ``l2_mshr:prove``
     - The stream pointer reloads the target just staged
     - Depth 10: FAIL at step 5 (``a_stream``).
   * - ``l2_mshr:prove``
     - A widening grants every sector the join names, including those
       already in the fetch mask
     - UNKNOWN at depth 4 (``a_reads``). Depth 8: FAIL at step 4
       (``a_reads``).
   * - ``xbar_out:order``
     - Lane 1 never marked valid, so its flit is lost
     - FAIL at step 3 (``a_delivered``, ``a_credit_sum``).
   * - ``xbar_out:order``
     - Lane 1 sent even when both arbiters pick one source
     - FAIL at step 3 (``a_lanes_distinct``, ``a_delivered``).
   * - ``xbar_out:order``
     - Lane 1 takes the header of the lane 0 source
     - FAIL at step 3 (``a_lanes_distinct``, ``a_lane_payload``,
       ``a_delivered``).
   * - ``xbar_out:order``
     - Lane 1 takes its payload from the lane 0 source
     - FAIL at step 3 (``a_lane_payload``).
   * - ``xbar_out:order``
     - Lane 0 stays valid after its flit has left, so the flit is repeated
     - UNKNOWN at depth 4. Depth 8: FAIL at step 4 (``a_lane_source``,
       ``a_credit_sum``).
   * - ``xbar_out:order``
     - Lane 1 serves partitions with a single credit
     - UNKNOWN at depth 4. Depth 14: FAIL at step 10 (``a_credit_held``).
   * - ``xbar_out:order``
     - Credit counters reset to PARTQ_DEPTH + 1
     - FAIL at step 1 (``a_credit_bound``, ``a_credit_sum``).
   * - ``xbar_out:order``
     - Lane 0 eligibility ignores ``i_req``
     - FAIL at step 1 (``a_grant_requested``).
   * - ``xbar_out:order``
     - The lane 0 arbiter never advances its pointer
     - UNKNOWN at depth 4. Depth 8: FAIL at step 6 (``a_progress``).

The concurrent forms were run on five of these faults in simulation. With
the generation wait removed from the release condition, ``a_fence_answers``
fails in the L1 tests ``dr07`` and ``rand_ext``, and with ``lu_alloc_hit``
tied to 0 (mutant M39), ``a_open_lines`` fails in ``fill_p1``. In the 4 x 4
crossbar testbench, with lane 1 never marked valid, ``a_lane_count`` of
``pbl_xbar_out_check`` fails in 13 of the 14 tests. With lane 1 serving
partitions that hold a single credit, and the module's own credit assertions
removed from the copy, ``a_credit_held`` fails in ``rand_slow`` and
``tokens``. With the stream pointer reloading the target just staged,
``a_stage_next`` of the L2 MSHR checker fails in each slice test run on it
(``merge_miss``, ``partial_merge``, ``replay_dr17``, ``replay_mix``,
``rand_mix`` and ``rand_hot``, seed 1). The fault that leaves the head
pointer in place was not run in simulation.

6. Limits
=========

The following are not proved by ``make formal``.

* The L2 MSHR table at its full size (96 MSHRs, 128 targets) and the L1 MSHRs
  at their full size (32 MSHRs). The proofs run through the modules' size
  parameters. The memory read contents and the fill data are not part of
  either proof.
* The L1 pipeline itself. The L1 MSHR proof checks that an MSHR closed by a
  bump is closed when its install reaches P3, and the install rule of P3
  (only an open MSHR installs) is part of the harness model, not of the
  proof.
* Tokens sent by the SM through the crossbar input, the destination buffers
  (``pbl_xbar_dst``) and the destination multiplexers of ``pbl_xbar``.
* The slice output at its full size (17 sources). Its proof runs through
  ``NUM_SRC``, with the package sizes of the partitions and their queues.
  The partition queues of the slice and the credit return path are a model
  in the harness, not part of the proof.
* Progress: that every load is answered, every fence completes and every
  held flit is released. The proofs show that nothing is lost or repeated
  and that order holds, not that it happens within a bound.
* Any size other than those in section 2.

7. Run time
===========

``make formal`` runs its 18 tasks one after another, each in its own work
folder. On a machine whose other jobs kept a load of about 19 on 8 cores, the
16 tasks other than the slice output took 227 s of wall time and 191 CPU
seconds. The longest tasks
were ``l1_mshr:prove`` (86 s, about 107 CPU s since the answer skid
register was added, with 600 s of wall clock allowed), ``l2_mshr:prove`` (38 s), ``l2_mshr:cover``
(21 s), ``xbar_alloc:progress`` (19 s), ``xbar_voq:order`` (18 s) and
``xbar_in:order`` (10 s). The two fence tasks took 5 s and 4 s.
The slice output tasks were timed alone under a similar load, with
``make formal-xbar_out.order`` (12 s of wall time, 11 CPU seconds) and
``make formal-xbar_out.cover`` (17 s, 14 CPU seconds).
