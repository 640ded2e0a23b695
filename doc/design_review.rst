=======================
Poblano-L2 Design Review
=======================

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported the faults
they could show. A second review of the plan found six more cases. Every case
below names the fix now in the specification and the test or run that covers
it. A covering entry marked "not yet run" names a test that is planned but has
not passed on the design as it stands; the README's known issues list it.

1. First review
===============

The table lists the cases of the first review.

.. list-table:: First review
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A load misses at epoch e, seven acquires wrap the epoch back to e while
       the fill is outstanding, and a load after the eighth merges into the old
       MSHR and returns data older than the acquire. The fill is then
       installed as valid.
     - data corruption
     - Every epoch bump closes every open L1 MSHR: no later merge and no
       install.
     - ``dv/l1`` tests ``dr01`` and ``dr01_sys``; ``make model`` switch ``NO_BUMP_CLOSE``
   * - DR-02
     - The scrub used idle tag-port cycles only, so under a hit stream the
       eighth acquire waits without bound.
     - hang, target miss
     - Epoch and line-valid bits in flops, scrub of 16 sets per cycle off the
       tag port, at most one bump per 2 cycles shared by waiting acquires.
     - ``dv/l1`` test ``dr02``; ``dv/top`` test ``acq_storm``
   * - DR-03
     - A request parked at T3 for a full quota is overtaken by a younger
       request of the same partition queue already in T1 or T2.
     - hang, data corruption
     - Queue entries pop only at T4. A park or replay squashes the younger
       operations of the same queue in T0 to T3 and reissues them behind it.
       A set with no allocatable way is a park reason.
     - ``dv/l2`` test ``dr03_park_order``; ``make model`` pipeline model
   * - DR-04
     - Bucket migration flips the table while the old slice still holds an
       acknowledged write in its write-back buffer or pending-write table, and
       the new slice reads stale memory.
     - data corruption
     - The old slice reports a bucket drained only when it holds no request,
       write-back, pending write, write-through or system-port atomic of it.
     - ``make model`` switch ``FLIP_EARLY``; ``dv/xbar`` tests ``migrate`` and ``drain_hold_full`` (crossbar part). The sequencer and the top-level migration test are not built yet.
   * - DR-05
     - ``ld flag`` waits in a hold queue, the acquire completes, ``ld data``
       passes and returns the old value, then ``ld flag`` returns the new one.
     - data corruption
     - An acquire completes only after the warp's earlier loads and atomics are
       answered. The 4-cycle figure counts from the later of acceptance and
       that answer.
     - ``dv/top`` tests ``litmus_mp`` and ``mp_interleave``. The run during a migration is not built yet.
   * - DR-06
     - A load stalled in P2 on a full MSHR file blocks the install that would
       free an MSHR.
     - hang
     - P0 admits a request that may allocate only against a free MSHR,
       installs have P0 priority, and a full merge list allocates another
       MSHR.
     - ``dv/l1`` test ``dr06``
   * - DR-07
     - Releases were not cumulative and not ordered after loads (WRC through
       update-if-hit on one SM).
     - data corruption
     - Releases wait for the warp's earlier loads and atomics and for every
       SM-wide store older than the release (write generations).
     - ``dv/l1`` test ``dr07``; ``dv/top`` test ``litmus_wrc``; ``make model`` switch ``REL_OWN_ONLY``
   * - DR-08
     - A load or store queued behind an atomic's bank read sees or overwrites
       the value before the atomic writes it.
     - data corruption
     - An atomic's read and write are one bank-queue entry. Later commands to
       that 64-bit word wait, and integer atomics chain through forwarding.
     - ``dv/l2`` tests ``amo_dr08`` and ``amo_two_source``
   * - DR-09
     - A store compares tags before an install writes and sees a miss. The
       install then marks stale data valid.
     - data corruption
     - P2 takes set state from P3, an MSHR stays visible until its install
       leaves P3, and a store meeting an install updates or invalidates the
       installed sectors.
     - ``dv/l1`` test ``dr09`` (store arrival swept from -3 to +3 cycles)
   * - DR-10
     - Input-queued slice outputs saturate near 88% for single flits and lower
       for 4-flit trains, leaving no margin over the 85% target.
     - target miss
     - Per-destination virtual output queues at each slice and a separable
       round-robin allocator.
     - ``dv/xbar`` test ``uniform`` (96.0% at 16 x 16); ``dv/top`` test ``hit_bw`` at 4 x 4. The 16 x 16 run ``hit_bw_long`` is in ``make test-long``.
   * - DR-11
     - A SYS release in variant I with a token round trip to every slice takes
       about 20 cycles after the last acknowledgement.
     - target miss
     - Host-coherent writes are acknowledged only at the host's B response,
       so a SYS release is a GPU release and needs no token.
     - ``dv/top`` test ``rel_latency`` for GPU release. Host-coherent write-through in variant I is not built yet.
   * - DR-12
     - T2 held the syndrome, the 16-way compare, the victim select, the MSHR
       lookup and the decision, about 2.0 ns against 1.876 ns.
     - cannot close timing
     - Five stages (lookups in T1, syndrome, compare and victim in T2, decide
       in T3, act in T4) and a one-cycle hold for a same-set operation.
     - ``make synth`` timing of the slice (see the implementation document).
   * - DR-13
     - Queues, staged store data and matchers in flops came to about 270,000
       cells in the reduced build, and narrow L1 columns needed 256 macros per
       SM.
     - cannot be laid out
     - Payloads in RAM with headers in flops, L1 store data in RAM, sector-wide
       L1 columns, and layout unit by unit.
     - ``make synth`` cell counts per unit. ``make pnr`` is not run yet.

2. Second review
================

The table lists the cases of the second review. Each held for the plan.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A load of line X enters T0 two cycles behind a miss that evicts dirty X.
       Its T1 pending-write lookup finds nothing, and at T3 it sees X gone, so
       it reads memory before the write-back's B response and installs old
       data. A request that matched an MSHR in T1 can also join it after it
       was freed.
     - data corruption, hang
     - The MSHR and pending-write lookups are repeated in T3, which also
       compares against the eviction of the operation in T4. An MSHR is not
       freed while a matching request is in T3 or T4.
     - ``dv/l2`` test ``case1_evict_reload``; ``make model`` switch ``T1_LOOKUP_ONLY``
   * - SR-2
     - A tag write in T4 coincides with the T1 read of a younger operation to
       the same set, and T3 forwards only from T4. The younger operation
       misses and allocates a second way for the line. The L1 has the same gap
       for a store two cycles behind an install.
     - data corruption
     - T3 also forwards the tag writes retired one and two cycles earlier. P2
       in the L1 forwards the write retired last cycle.
     - ``dv/l2`` test ``case2_one_way``; ``dv/l1`` test ``rv2_store_behind_install``; ``make model`` switches ``ONE_CYCLE_FWD`` and ``L1_P3_FWD_ONLY``
   * - SR-3
     - In variant I the epoch bumped before the SYS_ACQ answers, so another
       warp of the SM could install stale host data under the new epoch.
     - data corruption
     - SYS_ACQ goes to every slice first. The epoch bumps only after every
       slice has answered, then the acquire completes.
     - ``make model`` switch ``OLD_SYS_ACQ``; ``dv/l1`` build ``tb_i4`` (SYS acquire order at the crossbar side)
   * - SR-4
     - A legal commit that moves an SM out of partition 0 and gives all of
       partition 0's ways away installs the empty mask while the SM still
       runs. Its next miss parks forever.
     - hang
     - SMs that change partition are idled and drained before any way moves,
       and released after the masks are installed.
     - Not yet run: the reconfiguration sequencer is not built. The rule is in the specification and the case is in the test plan.
   * - SR-5
     - A warp polling a flag with GPU-scope loads hits its own stale L1 copy
       forever.
     - hang
     - GPU- and SYS-scope loads never hit in the L1 and fetch from L2 through
       a new MSHR.
     - ``dv/l1`` test ``rv5_gpu_poll``; ``dv/top`` test ``poll_flag``; ``make model`` switch ``OLD_LOAD_SCOPE``
   * - SR-6
     - Acquires every two cycles restart the scrub each time, so no walk
       finishes and the eighth bump waits well past 4 cycles.
     - target miss, data corruption
     - The scrub walks continuously without restarting. A value is free once
       every set group has been visited since it was last current.
     - ``dv/l1`` test ``rv6_acquire16``; ``dv/top`` test ``acq_storm``
