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
FAIL, UNKNOWN, ERROR or TIMEOUT (240 s per task) fails the target.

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

Two engines are used. ``abc pdr`` finds its own inductive invariant. Where
it does not converge, ``smtbmc`` with bitwuzla runs k-induction, and the
harness states the invariant that closes the induction as further assertions
(pointer rings, the partition of entries between free list and queues, the
numbers held in each entry). These are proved together with the properties.
Every proof below is unbounded. The depth given for k-induction is the
induction length, not a bound on the result.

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

4. Limits
=========

The following are not proved by ``make formal``.

* The L2 MSHR table (``pbl_l2_mshr``). Its size comes from the package (96
  entries and 128 targets) and cannot be reduced for a proof. At that size
  one k-induction step of the line uniqueness proof, with the replay queue
  invariants, did not finish within 400 s.
* The L1 MSHRs and the fence engine.
* The request network of the crossbar (``pbl_xbar_in``, ``pbl_xbar_out``)
  and the destination buffers and multiplexers of ``pbl_xbar``.
* Any size other than those in section 2.

5. Run time
===========

``make formal`` runs its tasks one after another, each in its own work
folder, and took 38 s on a clean clone.
