==========================================
Poblano-L2 Top-Level Verification Plan
==========================================

The top-level testbench drives ``pbl_top_d`` and ``pbl_top_i`` through their
ports alone. Bus-functional models stand at every SM port, at every memory
port, at the APB port and at the system port: an AXI4 host master in variant D
and a coherent host fabric with its own memory in variant I. A
transaction-level reference model of the scoped memory model judges every
load and atomic result, and each test adds checks of its own. Expected values
come from the reference model, from the interface specification or from the
test program, never from the design.

1. Testbench
============

The testbench is module-based SystemVerilog with tasks. Its top module is
``tb``; the build parameters and the variant are set per build with ``-G``.
The files below make up the testbench.

.. list-table:: Testbench files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/common/pbl_tb_pkg.sv``
     - Cycle count, error log, run settings, the sparse memory image shared
       by every memory port, error-injection ranges, the memory write log,
       the request table and fp32 arithmetic
   * - ``dv/common/pbl_ref_model.sv``
     - Reference model of the scoped memory model
   * - ``dv/common/pbl_sm_bfm.sv``
     - SM model: request driver, response scoreboard, watchdog and the
       shared-memory unit
   * - ``dv/common/pbl_mem_model.sv``
     - HBM pseudo-channel model, one per memory port (also the host memory
       behind the variant I system port)
   * - ``dv/common/pbl_apb_bfm.sv``
     - APB4 requester with a ``PSLVERR`` check
   * - ``dv/common/pbl_host_axi_bfm.sv``
     - Host AXI4 master of variant D: bursts of every type, size and strobe
       pattern on several IDs, ``RREADY`` and ``BREADY`` backpressure, read
       checks through the reference model
   * - ``dv/common/pbl_ace_slave_model.sv``
     - Coherent host fabric of variant I: ACE5-Lite slave with host memory,
       latency and backpressure, ReadOnce, WriteUniquePtl and WriteUniqueFull,
       and the AXI5 atomics computed in the model
   * - ``dv/top/tb.sv``, ``dv/top/pbl_top_tests.svh``
     - Top module, port checks and the test programs
   * - ``dv/top/pbl_top_host_tests.svh``
     - System-port tests of both variants and the host agent of variant I
   * - ``dv/top/pbl_top_reconf_tests.svh``
     - Commit and maintenance register layer, isolation target,
       reconfiguration corner cases and random commits
   * - ``dv/top/waivers.vlt``
     - Lint waivers for testbench files, each with its reason

Tests run in six builds. Each build is a folder under ``dv/top`` with its own
``tb.f`` and ``tests.txt``.

.. list-table:: Builds
   :header-rows: 1

   * - Folder
     - Top
     - ``NUM_SM``
     - ``NUM_SLICE``
     - ``SLICE_SETS``
   * - ``d1x1``, ``i1x1``
     - ``pbl_top_d``, ``pbl_top_i``
     - 1
     - 1
     - 64
   * - ``d4x4``, ``i4x4``
     - ``pbl_top_d``, ``pbl_top_i``
     - 4
     - 4
     - 64
   * - ``d16x16``, ``i16x16``
     - ``pbl_top_d``, ``pbl_top_i``
     - 16
     - 16
     - 256

2. Reference model
==================

2.1 Write history
-----------------

Every accepted store becomes a write record with its SM, warp, acceptance
cycle, acknowledge cycle (the cycle its response is taken), byte mask and
data. Each byte address keeps the list of records that wrote it. A byte never
written holds its initial value, a hash of its address, which the memory
model also returns, so a line read from the wrong place rarely looks right.

The model knows only part of the coherence order at L2. A write W1 is known to
precede W2 when W1 was acknowledged before W2 was accepted, or when both come
from one agent and W1 was issued first (one SM's stores to one address are
performed in issue order, and the host's writes in AW acceptance order). The
initial value precedes every write. Writes
whose order is not known may be seen in either order.

2.2 Floor of a load
-------------------

When a load is accepted, the model computes for each byte it reads the set of
writes it must not read past (its floor). A write is in the floor when any of
the following holds:

* it was accepted earlier from the same warp;
* it happens before the load through a release and an acquire (2.3);
* the loading warp has already read it (coherence of reads, CoRR);
* it was acknowledged before the load was accepted, and the load is GPU or SYS
  scope, or is CTA scope from the writer's own SM.

The last rule is the visibility rule of the interface specification: a GPU- or
SYS-scope load never hits in the L1, and a store acknowledged by L2 is visible
to every such load; a CTA-scope load of the writer's SM sees any store that
has passed the L1 ordering point. A CTA-scope load of another SM may return
older data from its L1, so the rule does not apply to it.

The floor is kept per byte as the latest acceptance cycle of a floor write
overall and the latest floor write of each agent, which is all the
known-order test needs. Each byte's writes are listed per agent and per warp
in issue order, so the first candidate is found by binary search and a load
costs about the same early and late in a run.

2.3 Happens-before
------------------

Each warp carries a vector clock (per writing warp, the acceptance cycle
before which all of that warp's writes are visible to it) and the set of
writes it has read. When a release completes, the model snapshots the
releasing warp's clock, sets the warp's own entry to the release's acceptance
cycle and records how far the warp's logs of read writes and learnt
releases reach, so the release is cumulative without a copy of its read set.
Every later store of that warp carries the snapshot. When an acquire
completes, the writes the warp has read since its last acquire that carry a
snapshot are examined, and each snapshot is merged into the acquiring warp
when the scopes meet: a CTA-scope release or acquire meets only within one
SM, GPU and SYS scope meet across SMs. A release that no later acquire of a
warp can meet is not kept for that warp.

Stores and loads after a fence are issued only after its response, so a
fence's effect never depends on the order of responses within a warp.

2.4 Legal values
----------------

When the load is answered, the legal values of a byte are the values of the
writes to it that were accepted before the answer and are not known to
precede any floor write, plus the initial value when the floor is empty. A
returned byte outside this set fails the test, and the message lists the legal
set. Bytes outside the requested sectors must be zero. When exactly one write
matches the returned byte, the load is recorded as having read that byte of
that write; a value shared by several writes records nothing, which only
weakens later floors. A read orders only the byte read, because a warp store
is many thread stores and its sectors reach L2 as separate flits.

2.5 Atomics and errors
----------------------

An atomic is checked like a GPU-scope load of its word and then becomes a
write whose value is computed from the returned old value (integer operations
and fp32 add, rounded to nearest even through double precision). Until its
response the atomic's value is unknown and any value of those bytes is legal.
Exact atomic results are checked by the atomic tests instead (section 4).

``ERR_MALFORMED`` is required for exactly the malformed requests of the
interface specification. ``ERR_DATA`` is legal only for a load or atomic of a
line whose memory range injects a read error.

2.6 Memory-side checks
----------------------

Every strobed byte written to memory must carry a value that some SM wrote to
that byte, so neither an unwritten byte nor a stale mix of bytes reaches
memory. Lost dirty bytes are caught at the end of each random test, where
every touched line is read back at GPU scope: once traffic has stopped, only
the last writes are legal.

2.7 Host agent
--------------

The host is one more agent, at system scope, with its own write records and
floors. Its threads (one per AXI ID in variant D, or per host-agent thread in
variant I) never share a warp with an SM. The rules differ from those of an SM
where the system-port section of the interface specification says so.

.. list-table:: Host agent rules
   :header-rows: 1

   * - Rule
     - Variant D
     - Variant I
   * - Host write record
     - Accepted at its ``AW`` handshake, one record per beat, acknowledged at
       its B
     - Written to host memory at once, accepted and acknowledged in that cycle
   * - Known order between two host writes
     - Only through a B before the other's ``AW``, which is weaker than the
       ``AW`` order that the port keeps
     - As D
   * - Host write that a later SM load must see
     - Acknowledged before a GPU- or SYS-scope load was accepted
     - Acknowledged before a SYS-scope acquire of the loading warp was
       accepted, because L2 keeps host-coherent lines without snooping
   * - SM write that a later host read must see
     - Accepted before a GPU- or SYS-scope release of its warp that completed
       before the read was accepted
     - As D
   * - Host write that a later host read must see
     - Acknowledged before the read's ``AR`` handshake
     - Written before the read
   * - Scopes that meet the host
     - SYS on both sides
     - As D

A host fence of the test program is applied to the model at once, after the
thread's earlier accesses have completed. A write-through that the host fabric
answers with an error is removed from the history, because it wrote nothing.

2.8 Final memory image
----------------------

Once every write is acknowledged, each byte of memory must hold the value of a
write that no other write of that byte is known to follow, or its initial
value if it was never written. The reconfiguration and maintenance tests
compare the memory image with this set after a clean through the maintenance
registers, which finds any dirty byte dropped on the way.

Data values never depend on partitions, way masks, quotas, the bucket table or
carveouts, so the model has no state for them. The testbench follows the
committed configuration only to place lines (the slice and set of a line) and
to know which shared-memory ways exist.

3. Models
=========

3.1 SM model
------------

Test programs queue requests per SM; the model presents them one per cycle,
holds each until it is accepted and gives each a free tag of its warp. It
tracks every request until its one response and fails on a response with no
request outstanding, a response whose operation differs from the request, a
response that changes or drops before it is taken, and a request not answered
within the response time-out. It holds ``i_sm_rsp_ready`` low for at most
three cycles at a time. While ``o_sm_idle_req`` is high it issues nothing and
acknowledges once no request is presented.

The shared-memory unit drives the SRAM port from its own queue and keeps a
copy of every row it wrote. A read is checked two cycles after its enable
against the copy as it was when the read was issued; a row outside the
carveout must read as zero.

3.2 Memory model
----------------

One model serves each memory port, and all share one sparse image, so a write
acknowledged on one port is visible to a later read on any port. Write data is
applied to the image as its beats arrive. The B response and the first R beat
follow after the latency, random from 150 to 400 cycles or fixed at 300. Read
bursts of different IDs may pass each other, bursts of one ID stay in order,
and R gives one beat per cycle. Every burst must be INCR, of 32 B beats and
inside one line, valid must hold its payload until accepted, and every valid
must be low from the first edge in reset. Address ranges can answer SLVERR or
DECERR on reads and writes. A test can add a fixed delay to the B responses
of one port, as ``reconf_dr04`` and ``reconf_hold_full`` do for a bucket's old
slice. Every write beat is logged with its address, strobe and data.

3.3 Host models
---------------

The variant D host master keeps a queue of bursts per channel and presents
``AW`` and ``W`` independently, without waiting for ``AWREADY`` before
``WVALID``. Random bursts are INCR (1 to 16 beats, start anywhere in the first
beat, inside one 4 KiB page), WRAP (2, 4, 8 or 16 beats, aligned) or FIXED (1 to
4 beats), of 1 to 32 B beats, with strobes that are full, random, a single
byte, empty or random across all 32 lanes. Each read beat is checked byte by
byte against the reference model on the lanes of the transfer. The master
checks ``BID`` and ``RID`` against outstanding bursts, per-ID order, ``RLAST``,
that B follows the last W beat, and response hold under backpressure, and it
times out a burst after 20,000 cycles. Assertions check that its own valid
signals hold until accepted and that the block holds ``BVALID`` and
``RVALID`` with their payload until taken.

The variant I fabric model answers ReadOnce from host memory, applies
WriteUniquePtl and WriteUniqueFull beats as they arrive (a full write must have
every strobe set, and every byte written must be a value that some agent
wrote), and performs AtomicLoad (ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN),
AtomicSwap and AtomicCompare on host memory when their W beat arrives, checking
size, alignment and endianness. R beats of different IDs may pass each other,
and latency is random from 40 to 200 cycles. The host agent writes and reads
host memory directly and performs read-modify-write adds in one step, as the
host's own atomics would.

3.4 Run settings
----------------

The settings below are plusargs, so one build serves every test.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+rsp_stall=<pct>``
     - 0
     - Chance per cycle that an SM holds its response ready low
   * - ``+req_gap=<pct>``
     - 0
     - Chance per cycle that an SM leaves a gap before its next request
   * - ``+mem_stall=<pct>``
     - 0
     - Chance per cycle and channel that a memory port holds a ready or a
       valid low
   * - ``+mem_fixed``
     - off
     - Memory latency fixed at 300 cycles instead of random 150 to 400
   * - ``+rsp_timeout=<cycles>``
     - 20000
     - Time-out of one request
   * - ``+max_cycles=<cycles>``
     - 400000 (4,000,000 for ``_long`` tests)
     - Watchdog of the whole test
   * - ``+host_stall=<pct>``
     - 0
     - Chance per cycle and channel that a host model holds a ready or a
       valid low (tests that need backpressure set their own)
   * - ``+litmus_rounds=<n>``
     - 50
     - Rounds of each CI litmus test
   * - ``+trace_line=<hex>``, ``+trace_byte=<n>``
     - off, 0
     - Print every request to one line, with byte ``n`` of each load and
       store, for failure reports

4. Tests
========

Every test starts from reset with random initial flop and RAM values, runs
under the reference model and the port checks, and ends with exactly one
``TEST PASSED`` or ``TEST FAILED`` line. The first error ends the test. The
tests below are listed in each build's ``tests.txt``.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``regs``
     - ``ID``, ``BUILD``, ``STATUS``, reset values of ``WAY_MASK``,
       ``QUOTA`` and ``BUCKET``; ``PSLVERR`` and no effect for an unmapped
       address and for a write to a read-only register; ``o_irq`` low
   * - ``directed``
     - Own writes read back at each scope, full and partial; a partial-sector
       store followed by a merging read miss from another SM; release and
       acquire between two warps at all nine scope pairs; every sector subset
       from every SM
   * - ``malformed``
     - Empty sector mask, empty byte mask, misaligned 32- and 64-bit atomics,
       a 64-bit fp atomic and scope 3 answer ``ERR_MALFORMED``; a good
       request behind them works
   * - ``atomic``
     - Every integer operation at 32 and 64 bits, step by step against the
       testbench's own arithmetic; fp32 add of exact values; a stream of 64-bit
       adds from every SM to one word, whose old values must chain into one
       order covering each add exactly once, and the final sum
   * - ``rand_small``
     - Random loads, stores and fences of every scope from four warps per SM
       over four lines (heavy sharing), then read-back
   * - ``rand_large``
     - As ``rand_small`` over 48 lines with one L2 set index, so the slices
       and L1s evict and write back all the time
   * - ``rand_bp``
     - As ``rand_small`` over eight lines, with response stalls (30%),
       request gaps (20%) and memory stalls on every channel (30%)
   * - ``reset_mid``
     - Reset during random traffic; requests presented from the first cycle
       after reset must be accepted when ready rises and answered correctly;
       traffic afterwards on fresh lines
   * - ``litmus_mp`` ... ``litmus_corr``
     - Section 5
   * - ``poll_flag``
     - A GPU-scope poll accepted after another SM's flag store was
       acknowledged must see the flag; at most one such poll may miss it
   * - ``acq_storm``
     - 16 warps issue GPU acquires back to back while eight other warps of the
       SM keep a stream of L1 hits; every acquire is answered within 4 cycles
       of its acceptance
   * - ``mp_interleave``
     - MP where four other warps of the acquiring SM keep loading the data
       line at CTA and GPU scope while the flag is polled
   * - ``mem_err``
     - Loads of lines whose memory reads answer SLVERR or DECERR get
       ``ERR_DATA``; ``IRQ_STATUS``, ``MEM_INFO`` and ``MEM_ADDR_LO`` log it;
       ``o_irq`` follows the enable and the W1C clear
   * - ``smem``
     - Random carveout codes per SM through ``CARVEOUT0``, ``CARVEOUT1`` and
       a commit, random row writes and reads on every shared-memory port
       beside random cache traffic
   * - ``acq_latency``, ``rel_latency``
     - Section 6
   * - ``hit_bw``, ``miss_bw``
     - Section 6 (``_long`` in the full builds)
   * - ``host_rand``
     - Random host traffic beside random SM traffic on the same eight lines,
       with 20% backpressure on every host channel. D: random bursts from four
       IDs; I: host-agent writes and reads on host-coherent lines. Then SM
       read-back, and a host read-back (D) or a comparison of host memory with
       the model (I)
   * - ``host_mp``
     - Message passing from the host to an SM and from an SM to the host, at
       each SM scope, with background SM traffic; histogram printed; the
       outcome 1 0 fails when the SM side uses SYS scope (``_long``: 200
       rounds)
   * - ``host_partial`` (D)
     - An SM store leaves partial dirty bytes, a random host burst writes over
       part of the line (its B awaited or not, sometimes with another SM
       store), then an SM load and a host read of the line, and in every
       fourth round an eviction and a comparison of memory with the model
   * - ``host_err``
     - D: host reads of lines whose memory reads answer SLVERR or DECERR get
       SLVERR; exclusive reads and writes get OKAY. I: ReadOnce SLVERR and
       DECERR give ``ERR_DATA`` to loads and atomics, a write-through with a B
       error gives ``ERR_DATA``, ``IRQ_STATUS[3]`` and a write entry in
       ``MEM_INFO``
   * - ``host_reset``
     - Reset in mid host and SM traffic; a host read (D) and an SM load
       presented from the first cycle after reset; traffic afterwards
   * - ``sys_acq_fill`` (I)
     - A host write lands while an SM's ReadOnce of the line is in flight, and
       a SYS acquire follows at a swept offset; the load after the acquire
       must see the host write
   * - ``sys_atomic`` (I)
     - Every integer atomic at 32 and 64 bits on host-coherent words, step by
       step, while the host agent updates other words of the lines; fp32 and
       fp16x2 add against the softfloat vectors; integer and fp32 add chains
       on one word shared with host-agent adds, which force AtomicCompare
       retries
   * - ``isolation``
     - Section 6
   * - ``reconf_*``, ``maint``
     - Section 7

The D builds also offer a transfer on the host port from reset until the SM
ports open and fail if it is taken, and every build fails if ``o_apb_pready``
is high in reset.

5. Litmus tests
===============

Each round runs the nine pairs of scopes at once on separate warps and fresh
lines, once with all threads on one SM and, where there are several SMs,
once with the threads on different SMs. Each thread may first load its lines
at CTA scope, so stale L1 copies exist, and starts after a random delay of up
to 20 to 80 cycles. One warp per SM keeps random loads, stores and fences
running on 16 other lines throughout, and memory latency is 20 to 120 cycles
so that rounds are short. Every load is also judged by the reference model.
The histogram of outcomes (1 where a load saw the new value) is printed per
litmus, scope pair and placement.

Each CI list splits every litmus into seven parts of eight rounds with
seeds of their own, so every scope pair runs 112 times (56 per placement).
``make test-long`` runs 63 further parts of eight rounds, 1,008 runs per
scope pair. ``litmus_reset`` cuts MP rounds and the background
traffic with a reset, presents a load on every SM from the first cycle after
it, and runs more rounds on fresh lines.

The table gives each litmus, with scopes A and B, and the outcome that must
never appear.

.. list-table:: Litmus tests
   :header-rows: 1

   * - Test
     - Threads
     - Forbidden outcome
     - When
   * - MP
     - ``st x; rel A; st y`` / ``ld y; acq B; ld x``
     - 1 0
     - A and B both cover the two threads
   * - SB
     - ``st x; rel A; acq A; ld y`` / ``st y; rel B; acq B; ld x``
     - 0 0
     - A and B both cover the two threads
   * - WRC
     - ``st x`` / ``ld x; rel A; st y`` / ``ld y; acq B; ld x``
     - 1 1 0
     - A and B both cover threads 2 and 3
   * - IRIW
     - ``st x`` / ``st y`` / ``ld x; acq A; ld y`` / ``ld y; acq B; ld x``
     - 1 0 1 0
     - A and B both cover all four threads
   * - CoRR
     - ``st x`` / ``ld x (A); ld x (B)``
     - 1 0
     - Always

A scope covers a set of threads when it is GPU or SYS, or when it is CTA and
all the threads run on one SM. Loads and stores of a thread use the scope of
its fence. SB and IRIW are forbidden here because each release completes
only after its stores reached L2 (or the L1 ordering point for CTA scope
within one SM), and each acquire makes the following loads read from that
point.

6. Measurements
===============

Each measurement prints its figure and fails when the figure misses its
target. Measurement runs keep response ready high and inject no memory
stalls.

.. list-table:: Measurements
   :header-rows: 1

   * - Test
     - Target
     - Method
   * - ``hit_bw``
     - At least 85% of ``NUM_SM`` x 32 B/clk
     - A warm-up pass loads ``64 x NUM_SLICE`` lines into L2. Then every SM
       keeps 48 GPU-scope whole-line loads of random lines of that set in
       flight. Bytes answered at the SM ports over 4,000 cycles, from 1,000
       cycles after the start.
   * - ``miss_bw``
     - At least 80% of 32 B/clk on one memory port
     - Up to four SMs stream GPU-scope whole-line loads of distinct new lines
       that all map to slice 0, 64 in flight each, memory latency fixed at
       300. R beats on port 0 over 6,000 cycles, from 2,000 cycles after the
       start.
   * - ``acq_latency``
     - At most 4 cycles
     - GPU and SYS acquires, some behind an outstanding load. Response cycle
       minus the later of acceptance and the answer to the warp's load. A SYS
       acquire in variant I waits for every slice and is printed without a
       target.
   * - ``rel_latency``
     - At most 10 cycles
     - One to four stores from different warps of one SM, then a GPU or SYS
       release. Response cycle minus the last store response, which is the
       SM-port view of the last L2 acknowledge.
   * - ``isolation``
     - Partition 1 keeps at least 90% of its undisturbed hit bandwidth, and
       the shrink ends within 12,000 cycles
     - Partition 0 (lower half of the SMs, ways 0 to 7) writes one random
       byte of every sector of its lines until every set of its 8 ways in
       every slice is dirty (whole lines made the reference model too large
       at full size); partition 1
       (upper half, ways 8 to 15) loads 4 lines per set. Partition 1 then
       keeps 48 GPU-scope whole-line loads of random lines of its set in
       flight per SM. Its bytes per cycle over 4,000 cycles, from 1,000 cycles
       after the start, are the undisturbed figure. Partition 0's mask then
       becomes ways 0 to 3 by a commit. The shrink time runs from the
       ``COMMIT`` write to the first ``STATUS`` read with ``BUSY`` low, and
       partition 1's bytes per cycle over that time are compared with the
       undisturbed figure. The write-back beats during the shrink must be at
       least 90% of four dirty ways, or the set-up did not hold. Afterwards
       partition 0 thrashes its 4 ways and partition 1 must still hit in
       every line, so no partition allocated outside its mask. The reduced
       builds have 256 dirty lines per slice in the leaving ways;
       ``isolation_long`` in the full builds has 1,024.

7. Reconfiguration and maintenance
==================================

The tests drive the sequencer through the shadow registers, ``COMMIT`` and
``STATUS`` only. A commit is judged by its error code, by the live registers,
by the idle handshake seen at the SM models and by the traffic around it: the
reference model checks every value, every request must get exactly one
response, and the memory image is compared with the model after a final clean
through the maintenance registers. Partition 0 holds the lower half of the
SMs and ways 0 to 7, partition 1 the upper half and ways 8 to 15, unless a test
says otherwise.

The table lists the corner cases and the tests that cover them.

.. list-table:: Reconfiguration corner cases
   :header-rows: 1

   * - Case
     - Test
     - Sequence
   * - Atomic arriving at a migrating bucket
     - ``reconf_atomic_migrate``
     - 64-bit adds from every SM to one word, and random traffic on seven
       other lines of the bucket, while the bucket moves; the old values must
       chain through every add once
   * - Way leaving a partition with an MSHR outstanding
     - ``reconf_way_mshr``
     - Misses with 400-cycle memory latency on two lines per set when
       partition 0 goes from 8 to 4 ways (and back); afterwards partition 0
       thrashes and partition 1 must still hit in all its lines
   * - Commit that empties a partition
     - ``reconf_empty_part``
     - Every SM of partition 1 moves to partition 0 and partition 1's ways go
       with them in one commit, under traffic; then the reverse
   * - Migration with a full hold queue
     - ``reconf_hold_full``
     - Eight warps per SM keep 64 requests per SM on 24 lines of one bucket
       while it moves and the old slice's B responses take 1,500 extra cycles
   * - Every illegal commit code
     - ``reconf_illegal``
     - Codes 2 to 7 (and 3 for the host partition in D, and two faults at
       once, which must give the lower code), each followed by a check of
       ``IRQ_STATUS.REJECT`` and the live registers; ``COMMIT`` while a commit
       runs (code 1), a shadow write while a commit runs (``PSLVERR``),
       ``MAINT_CMD`` while a commit runs (code 8), ``MAINT_CMD`` with ``SEL``
       3 (code 9), ``COMMIT`` while a maintenance command runs (code 1)
   * - Reset in mid-commit, access in the first cycle after
     - ``reconf_reset``
     - Reset during a shrink of four dirty ways, a load from every SM
       presented from the first cycle after reset, reset values checked, a
       new commit and traffic
   * - DR-04
     - ``reconf_dr04``
     - Dirty lines of a bucket evicted just before the bucket moves, the old
       slice's B responses 2,000 to 3,000 cycles late, and the lines read from
       another SM after the flip
   * - Random commits
     - ``reconf_rand`` (12 commits), ``reconf_rand_long`` (60)
     - Way splits, bucket moves, carveout codes and SM moves mixed, beside
       random traffic from three warps per SM on conflicting lines
   * - Maintenance under traffic
     - ``maint``
     - Clean, then clean-invalidate, by partition, by address range and by
       the hc attribute, while every SM runs random traffic on other lines;
       memory compared with the model after each pass. In I, a host write
       after a clean-invalidate by hc must be seen by the next GPU-scope load

8. Cover points
===============

The cover points below are reached by the tests named. They are counted from
the test logs and the reference model's statistics until coverage collection
runs on the top level.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Test
   * - Load of own store at each scope, full and partial line
     - ``directed``, ``rand_*``
   * - Partial-sector store, then a read miss merging with it
     - ``directed``
   * - Release and acquire at each of nine scope pairs, one and two SMs
     - ``directed``, ``litmus_*``
   * - Stale L1 copy present when an acquire runs
     - ``litmus_*``, ``mp_interleave``
   * - L2 eviction with dirty bytes and write-back
     - ``rand_large``
   * - Every integer atomic at 32 and 64 bits, fp32 add
     - ``atomic``
   * - Same-word atomics from every SM
     - ``atomic``
   * - Each malformed request kind
     - ``malformed``
   * - Memory read error, SLVERR and DECERR
     - ``mem_err``
   * - Response, request and memory backpressure together
     - ``rand_bp``
   * - Reset in mid-traffic, request in the first cycle after reset
     - ``reset_mid``, ``host_reset``, ``litmus_reset``, ``reconf_reset``
       (mid-commit and mid-maintenance)
   * - Every carveout code, shared memory beside cache traffic
     - ``smem``
   * - 16 acquires in consecutive cycles under a hit stream
     - ``acq_storm``
   * - Host bursts INCR, WRAP and FIXED, sizes 1 to 32 B, every strobe kind,
       several IDs, R and B backpressure
     - ``host_rand`` (D)
   * - Host and SM writes to the same bytes; host write over partial dirty
       bytes
     - ``host_rand``, ``host_partial``
   * - Every AXI5 atomic opcode, and AtomicCompare retries
     - ``sys_atomic`` (I)
   * - SYS acquire with a ReadOnce in flight
     - ``sys_acq_fill`` (I)
   * - Every commit step, every commit and maintenance error code
     - ``reconf_*``
   * - Maintenance by partition, range and hc, clean and clean-invalidate
     - ``maint``

9. Results
==========

The table gives a ``make ci`` run at seed 1, in which every test of
``make test`` passed (446 tests), including 112 runs of every litmus per
scope pair in each build. The 1 x 1 lists last passed in ``make test-long``
(26 and 27 tests) on the RTL before the L1 boundary registers, the fence
registers and the tag pipeline split. Of the full builds only part of
``d16x16`` was run, on that older RTL; the long litmus parts were run in part
(144 of the 315 of ``d16x16``).

.. list-table:: Results at seed 1
   :header-rows: 1

   * - Figure
     - ``d4x4``
     - ``i4x4``
     - ``d16x16s``
     - ``i16x16s``
     - Target
   * - L2 hit bandwidth, fraction of NUM_SM x 32 B/clk
     - 97.2%
     - 97.4%
     - 93.6%
     - 93.7%
     - 85%
   * - Miss path, fraction of 32 B/clk on one port, four SMs
     - 80.0%
     - 80.0%
     - not run
     - not run
     - 80%
   * - GPU acquire latency, worst
     - 2 cycles
     - 2 cycles
     - not run
     - not run
     - 4 cycles
   * - Acquire storm, worst
     - 4 cycles
     - 4 cycles
     - 4 cycles
     - 4 cycles
     - 4 cycles
   * - Release after the last store response, worst
     - 1 cycle
     - 1 cycle
     - not run
     - not run
     - 10 cycles
   * - Isolation, partition 1 bandwidth kept during the shrink
     - 100.1%
     - 100.3%
     - not run
     - not run
     - 90%
   * - Isolation, shrink time (4 slices of 64 sets)
     - 2,031 cycles
     - 2,001 cycles
     - not run
     - not run
     - 12,000 cycles
   * - SYS acquire in variant I, worst
     - n/a
     - 106 cycles
     - n/a
     - not run
     - none

The isolation figures are measured at a quarter of the full slice count and
a quarter of its sets.

10. Not yet covered
===================

The following are not tested at all:

* a host write that meets an uncorrectable data error (``BRESP`` SLVERR in
  D), because no port can inject one;
* host bursts that cross a 4 KiB boundary;
* fp16x2 results outside the softfloat vectors, which the reference model
  leaves open;
* R beats of different IDs interleaved within a burst, in both memory models
  (whole bursts of different IDs may pass each other).

11. Mutants
===========

``dv/mutants/mutants.tsv`` holds 35 one-line RTL faults, drawn with ``shuf``
from every unit's RTL, each with its old and new text and the test that must
catch it. ``make mutants`` applies each row to a copy of ``rtl/`` under
``build/mutants/`` and runs its test there. A build error or a wall-clock
time-out is no kill. The table gives the state of the rows.

.. list-table:: Mutant rows
   :header-rows: 1

   * - State
     - Rows
     - Meaning
   * - ``ci``
     - 31
     - Caught by the named test in ``make mutants``
   * - ``equivalent``
     - 3 (M09, M22, M24)
     - Proved equivalent to the original module by eqy in ``make mutants``
   * - ``waived``
     - 1 (M26)
     - Differs only in a state that admission rules out, with the reason in
       the table

M09, M22 and M24 widen a loop that only assigns elements of an array, so the
extra pass assigns an element past the end, which has no effect. The eqy
proof compares the faulty module with the original at the reduced sizes
(64 sets per slice, 4 SMs and 4 slices), with every submodule as a shared
black box and memories split into words. Each register (named ``*_r``) is a
partition of its own, proved by SAT induction of depth 2, and the rest of the
module is one combinational partition proved by ABC. A non-equivalent fault
(M28, then in ``pbl_l2_tag``) fails the same proof. The proofs took 23 s
(M09, in ``pbl_l2_tag_back``), 233 s (M22) and 14 s (M24) on one core.

12. Formal proofs
=================

``make formal`` runs the SymbiYosys proofs of section 2 of the formal
verification document, 8 tasks, all unbounded. Every harness includes
``dv/formal/pbl_formal_reset.svh`` for its reset assumption and check enable.
All 8 passed in 54 s. Three proofs were also run on a copy of the RTL with a
one-line fault in the module proved: ``fifo:depth4`` with the count register
adding a pop, ``credit:max4`` with a take returned as a credit, and
``xbar_voq:order`` with the head pointer moved on an idle lane. None passed.
The credit proof ended in FAIL, and the two k-induction proofs in UNKNOWN,
which fails the target; a bounded run of depth 12 of each of those two found
a counterexample (``a_count`` and ``a_one_owner``).

13. Coverage
============

``make coverage`` builds the unit testbenches (the ``tb.f`` list of
``dv/l1``, ``dv/l2``, ``dv/l2i``, ``dv/xbar``, ``dv/reconfig``, ``dv/sysd``
and ``dv/sysi``) with Verilator's ``--coverage-line`` and
``--coverage-user``, one build at a time, runs every test of each list except
the long ones at seed 1, and merges the data of the tests that passed with
``verilator_coverage``. A line is a source line of a procedural block, and it
counts as hit when the innermost block or branch arm that holds it ran.
Continuous assignments carry no line point, but each arm of a ``?:`` in them
is a branch. A branch is one arm of an ``if``, ``case`` or ``?:``. The target
is 90% of the lines and 90% of the branches of the RTL. The target is not
part of ``make ci``.

The run fails when a total is below the target, when an RTL file is read by
no testbench, when a cover property is never hit, and when a cover point of
the test plan (section 8) has no cover properties. ``dv/coverage/cover_points.txt``
pairs each of them with the file of its cover properties. Coverage points can
be excluded in ``dv/coverage/exclusions.txt``, each with a reason; an
excluded point that is hit fails the run. The table lists the exclusions.

.. list-table:: Coverage exclusions
   :header-rows: 1

   * - Point
     - Reason
   * - ``pbl_secded_enc.sv`` lines 17 and 19
     - ``check_mask`` is a constant function, run only at elaboration
   * - ``pbl_l2_tag_back.sv`` line 422, ``if`` arm
     - The function serves only the assertion ``a_tags_unique``, and the arm
       marks its failure

The table gives the files below 100% in either figure and the totals of one
run at seed 1. It was measured before the tag pipeline was split into
``pbl_l2_tag_front`` and ``pbl_l2_tag_back``, when ``pbl_l2_tag.sv`` held
their logic (203 of 203 lines, 57 of 57 branches). The other 37 RTL files that hold coverage points are at 100%
in both.

.. list-table:: Coverage of the unit testbenches
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``pbl_l1_fence.sv``
     - 112 of 121 (92.6%)
     - 50 of 62 (80.6%)
   * - ``pbl_l1_pipe.sv``
     - 251 of 251 (100.0%)
     - 111 of 112 (99.1%)
   * - ``pbl_l2_data_bank.sv``
     - 261 of 264 (98.9%)
     - 112 of 114 (98.2%)
   * - ``pbl_l2_sys.sv``
     - 221 of 231 (95.7%)
     - 115 of 125 (92.0%)
   * - ``pbl_l2_tag_decide.sv``
     - 301 of 320 (94.1%)
     - 87 of 93 (93.5%)
   * - ``pbl_l2_tag_park.sv``
     - 21 of 27 (77.8%)
     - 8 of 14 (57.1%)
   * - ``pbl_reconfig.sv``
     - 214 of 215 (99.5%)
     - 118 of 122 (96.7%)
   * - ``pbl_reconfig_check.sv``
     - 64 of 64 (100.0%)
     - 10 of 11 (90.9%)
   * - ``pbl_regs.sv``
     - 284 of 286 (99.3%)
     - 89 of 94 (94.7%)
   * - Total, 46 files
     - 3,548 of 3,598 (98.6%)
     - 1,565 of 1,612 (97.1%)

Verilator 5.052 counts no hit on a ``case`` arm that returns from a function,
although the arm runs (checked on a small example). The six arms of
``wake_for`` in ``pbl_l2_tag_park.sv`` and the ten arms of the AXI5 opcode
function in ``pbl_l2_sys.sv`` are of this kind. They are left in the figures
as misses, not excluded.

The following are not yet measured, so ``make coverage`` fails:

* ``pbl_core.sv``, ``pbl_top_d.sv`` and ``pbl_top_i.sv``, which only the
  top-level testbenches read; no top-level build with coverage was run;
* 17 of the 19 cover points of section 8, and the several IDs of the host
  bursts, which have no cover properties.

Two cover points have cover properties, bound into the RTL in the unit
builds, and all of them were hit: the commit steps and error codes (16,
``pbl_reconfig`` in ``dv/reconfig``) and the host burst kinds, beat sizes,
write strobes and R and B backpressure (17, ``pbl_sys_d`` in ``dv/sysd``).

The figures come from several invocations of ``dv/coverage/run.py`` on the
same RTL (``dv/sysi``, then the other six, then ``dv/reconfig`` and
``dv/sysd`` again once their cover properties were added), merged by
``dv/coverage/run.py --report``. The times of the seven benches add up to
3,229 s, almost all of it in the builds (``dv/l2`` 1,320 s, ``dv/l2i`` 509 s,
``dv/xbar`` 407 s, ``dv/l1`` 363 s, ``dv/sysd`` 287 s, ``dv/reconfig``
154 s, ``dv/sysi`` 83 s). The benches were built one after another at two
compile jobs, at low priority on a machine with a load average near 20, and
the tests ran on up to four cores.
