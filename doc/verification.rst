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
   * - ``dv/top/pbl_top_order_tests.svh``
     - Litmus tests during bucket migration and with a paused partition,
       host port idle on commit, per-ID completion at the host port and the
       system-port R channel of variant I, SYS acquires looping beside
       host-coherent loads
   * - ``dv/top/pbl_top_edge_tests.svh``
     - Configuration right after a commit, memory R beat orders, system-port
       attributes and fp atomic streams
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
memory. The reads of one AXI ID belong to one L2 MSHR, so the memory model
fails a read whose ID already has four reads in flight, a read of another line
than the ones in flight on its ID, and a read whose first or last sector is
the first or last sector of a read in flight on its ID. A burst runs from its
lowest to its highest requested sector, so only those two are known to be
requested, and a sector that a burst only spans may be requested by a later
read. It returns the reads of one ID in ``AR`` order. Lost dirty bytes are
caught at the end of each random test, where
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

A test can change the order of R beats. The orders are listed below.

.. list-table:: R beat orders of the memory model
   :header-rows: 1

   * - Order
     - Beats
   * - ``MEM_R_BURSTS`` (default)
     - One burst at a time, each due burst whole before the next
   * - ``MEM_R_INTERLEAVE``
     - Each beat from another ID than the last beat wherever one is due, so
       bursts of different IDs alternate beat by beat
   * - ``MEM_R_GATHER``
     - Every read of an ID that has not started waits until the last of them
       is due, and the model then prefers the ID of the last beat, so up to
       four reads of one ID return back to back
   * - ``MEM_R_AFTER_LOW``
     - A beat is raised only in a cycle after one in which ``RREADY`` was
       low, or after six cycles of waiting
   * - ``MEM_R_FLOOD``
     - Due reads are held until 32 are due or the oldest has waited 100
       cycles, and then stream at one beat per cycle until none is due

A watch in ``tb`` follows every port on its own. Each R beat must belong to
the oldest open read of its ID and ``RLAST`` must mark exactly beat
``ARLEN + 1``, so a lost or repeated beat fails. It counts the cycles in
which ``RVALID`` waits for ``RREADY`` and fails a test that sets a limit when
one wait lasts that long. It also serves the MSHR quota check of
``reconf_edge`` (section 7).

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
times out a burst after 20,000 cycles. It records the cycle of each burst's
address handshake, first response and last response, and a test can hold
``RREADY`` or ``BREADY`` low for as long as it needs. Assertions check that its own valid
signals hold until accepted and that the block holds ``BVALID`` and
``RVALID`` with their payload until taken.

The variant I fabric model answers ReadOnce from host memory, applies
WriteUniquePtl and WriteUniqueFull beats as they arrive (a full write must have
every strobe set, and every byte written must be a value that some agent
wrote), and performs AtomicLoad (ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN),
AtomicSwap and AtomicCompare on host memory when their W beat arrives, checking
size, alignment and endianness. R beats of different IDs may pass each other,
and latency is random from 40 to 200 cycles. Every transaction is also
checked against the system-port section of the interface specification:
``AxLOCK`` 0, ``AxCACHE`` 1111, ``AxPROT`` 010 and ``AxDOMAIN`` 01 on both
channels; ReadOnce of 32 B beats, INCR and inside one line, or of the
4-byte word of an fp add in one beat; WriteUniquePtl
and WriteUniqueFull of one INCR beat of 32 B, with WriteUniqueFull exactly
when every strobe is set; atomics of one beat, of 4 or 8 bytes, or 8 or 16
for AtomicCompare. AtomicStore and a big-endian AtomicLoad fail, because the
slice sends neither. The count of each kind that passed is kept for the
tests. A monitor in the bench counts
the cycles in which ``RVALID`` is high on the system port and fails a test that
asks for it when ``RREADY`` is low in such a cycle. The host agent writes and reads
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
   * - ``+reconf_litmus_rounds=<n>``
     - 16
     - Rounds of each litmus test during reconfiguration (section 5)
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
   * - ``mem_err_same_cycle``
     - Memory errors reported in one cycle: a write error in the lower of
       two slices and a read error in the higher, the reverse, read errors
       in two slices, write errors in two slices, a read and a write error in
       one slice (in each of the two), and both kinds in each of two slices,
       with the slices drawn from the seed. A read error is the SLVERR beat of a
       one-sector load above sector 0, and a write error the SLVERR B of a
       write-back of sectors 1 to 3 by an address-range clean. The memory
       models hold every error beat and B until one release cycle, and a
       watch at the memory ports fails the test unless all are taken at the
       same edge. ``MEM_INFO``, ``MEM_ADDR_LO`` and ``MEM_ADDR_HI`` must
       name the lowest slice and, in that slice, the read (its sector
       address) before the write (its line address). ``IRQ_STATUS`` bits 2
       and 3 must show exactly the kinds that failed. Every case runs and
       prints its outcome, and the test fails at the end if any broke the
       rule.
   * - ``mem_err_apart``
     - The write-low, read-high case of ``mem_err_same_cycle`` with the
       higher port released one cycle late. It passes only if the port watch
       reports the handshakes apart (``+expect_error=handshakes``).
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
       outcome 1 0 fails at SYS scope, and at GPU scope except from the host
       to an SM in variant I, where a GPU acquire leaves the host-coherent
       copy in L2 (``_long``: 200 rounds)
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
       fp16x2 add against the softfloat vectors, one stream per SM on a line
       of its own, each wrong result failing the test; integer and fp32 add chains
       on one word shared with host-agent adds, which force AtomicCompare
       retries; the response time-out is set from the chain lengths, the SM
       count and the system-port latency
   * - ``sys_atomic_ops`` (I)
     - Every integer atomic, exchange and CAS (matching and not) at 32 and 64
       bits, and fp32 and fp16x2 add against the softfloat vectors, at every
       word and doubleword offset of a host-coherent line, each result and
       the host memory checked; the fabric model, written from the AXI
       specification, checks AWATOP, size, alignment, burst (WRAP for an
       AtomicCompare addressed to its upper half), strobes and the returned
       lanes
   * - ``sys_atomic_hang`` (I)
     - The fabric model never returns the R beat of the tenth atomic that
       carries read data (``+sys_hold_atomic=10``); the test passes only if
       the response time-out fires (``+expect_error=timeout``)
   * - ``sys_r_never_waits`` (I)
     - Slice 0 answers a stream of L2 hits from every SM and takes a stream
       of memory fills, and the SMs hold their response ready low 30% of the
       time, while 64-bit adds from every SM to one host-coherent word of
       slice 0 (AtomicLoad, old values chained), every integer atomic step by
       step on another word (AtomicLoad, AtomicSwap, AtomicCompare) and
       ReadOnce loads of new host-coherent lines of every slice return. The
       system port's ``RREADY`` must be high in every cycle in which
       ``RVALID`` is high (DR-23); the count of R cycles is printed
   * - ``sys_acq_loop`` (I)
     - One warp of SM 0 issues SYS acquires back to back for the whole test
       (DR-26). Four warps of every other SM each issue 24 GPU- or SYS-scope
       loads of random sectors, half of new host-coherent lines and half of
       eight host-coherent lines that the host agent and a warp of the last
       SM keep writing. The host answers in 100 to 200 cycles. Every load
       must be answered within 1,000 cycles of its acceptance, and at least
       20 acquires must complete. A load is answered from the ReadOnce in
       flight when it joined or from the next one, and the one write-through
       that can be ahead of it adds a B response and a read, so the bound is
       three round trips of 200 cycles and 400 cycles of queueing. The worst
       and mean load latency are printed
   * - ``host_id_order`` (D)
     - Four rounds at 400 cycles of memory latency: an ID 0 read of a line
       that misses in L2, then an ID 1 read of a line that hits, whose last
       R beat must come before the first R beat of ID 0; an ID 2 write to a
       line with an SM's fill outstanding, which must take over 200 cycles,
       then an ID 3 write to another line, whose B must come first
   * - ``host_id_rand`` (D)
     - 16 IDs, 24 random bursts each, half on 32 L2-resident lines and half
       on new lines at 300 cycles of memory latency, with writes also to
       lines whose read miss may still be filling; ``RREADY`` is held low for
       300 to 500 cycles at a time, so the read buffer fills and ``ARREADY``
       must be seen low. Per-ID order, one response per burst and every value
       are checked, and at least one read burst and one B response must
       finish before an older burst of another ID begins to answer
   * - ``mem_r_stress``
     - Three quarters of the traffic on slice 0: single-sector loads of
       sector 0 of new lines, so every fill lands in one bank, beside
       sector 0 hits and stores on 32 resident lines; the four sectors of a
       new line loaded by four SMs at once, some after a partial store; and
       whole-line loads. It runs once per R order of section 3.2 after the
       default, at 150 and at 400 cycles of memory latency. The reference
       model checks every load, the watch checks every beat with a limit of
       1,000 cycles on one ``RREADY`` wait, every port must end with as many
       R beats as its reads asked for, and memory is compared with the model
       after a clean. The ``RREADY`` waits and the most reads open on one ID
       are printed per port
   * - ``amo_fp_b2b``
     - 48 fp32 adds, then 48 fp16x2 adds, pushed from every SM at once to
       one word, to two neighbouring words, to four words across a sector
       boundary and to the last word of a line and the first of the next;
       then fp32 and fp16x2 adds at once on two neighbouring words. The
       operands lie in [1, 2), so every add changes the word. The old
       values of each word must chain from its start value through the
       testbench's fp32 and fp16 adds, which are first checked against every
       softfloat vector, and the word must end at the chain's sum
   * - ``sys_attrs`` (I)
     - Loads that miss (one sector and a whole line), whole and partial
       sector stores, every integer atomic at 32 and 64 bits at a lower and
       an upper word, and an fp32 and an fp16x2 add, all on host-coherent
       lines. Every kind of section 3.3 must have passed the attribute and
       shape checks of the fabric model at least once
   * - ``commit_outcome``
     - Each rejection cause of a commit is written to ``COMMIT`` and read
       back by four ``STATUS`` reads at the pins, the first set up in the
       cycle after the write's access phase: a carveout code above 3, a
       ``QUOTA`` above 96, an empty way mask and a zero quota for the
       partition of every SM and for a partition that owns one SM, a bucket
       on a slice at or above ``NUM_SLICE``, and in D a host partition
       without ways or with a zero quota. The first read must give the code
       with ``INIT_DONE`` alone and no read may show ``BUSY``; then
       ``IRQ_STATUS.REJECT``, the live and the shadow registers are
       checked. A legal commit of dirty ways must show ``BUSY`` in its first
       read, and a ``COMMIT`` and a ``MAINT_CMD`` written while it runs must
       show codes 1 and 8 in theirs. ``MAINT_CMD`` with ``SEL`` 3 must show
       code 9 at once, and a clean by partition ``BUSY`` with ``STEP`` 7
   * - ``reset_commit_edge``
     - Six rounds under traffic from every SM, alternating two cases. In the
       first, ``i_rst_n`` is low for one cycle 2 to 4 cycles after the
       ``COMMIT`` write of a commit that moves an SM, ways 4 to 7, four
       buckets, a carveout and ``HOST_PART``. In the second, the same commit
       runs to its end, seen on ``o_irq``, and the one-cycle reset comes 5 to
       25 cycles later. No assertion may fire. Loads presented from the first
       cycle after reset must be answered, every register must read its
       reset value, and random traffic on fresh lines is checked. A commit
       runs after the last round
   * - ``ready_in_reset``
     - Four rounds with random traffic on all SMs but one. An APB write of 7
       to ``QUOTA[1]`` has its setup phase in cycle t, and ``i_rst_n`` is low
       from t+1 for 1 to 4 cycles (one in the first round) while the idle SM
       presents a GPU load in t+1. ``PREADY``, every ``o_sm_req_ready`` and
       the other ready outputs must be low in each cycle with ``i_rst_n``
       low (the port check below the table). An APB read of ``QUOTA[1]`` set up in the first cycle
       after reset must complete in its access phase and return 0, loads
       presented from that cycle must be answered, the load presented in
       reset must get no response, and traffic afterwards is checked
   * - ``sys_acq_maint`` (I)
     - 12 rounds (``_long``: 64) with the fabric answering in 10 to 50
       cycles. In cycles 0 to 3 every SM issues three requests, one per warp,
       to one new host-coherent line: loads of sector mask 0x5, 0xA, 0x9 or
       0xF at CTA, GPU or SYS scope, one-byte stores at any scope and SYS
       acquires, with one of each kind from SM 0. ``MAINT_CMD`` is written 0
       to 13 cycles after cycle 0 with a clean or a clean-invalidate, by
       partition 0 or by a range around the line. Each load needs at most
       two system-port round trips and each store one, taken one at a time
       on the line, and the walks visit every set, so every request must be
       answered and ``BUSY`` must fall within 6 x ``NUM_SM`` round trips of
       the maximum fabric latency plus 100 cycles, plus 32 cycles per set.
       The reference model checks every load
   * - ``sys_acq_commit`` (I)
     - 12 rounds (``_long``: 64) with the fabric answering in 10 to 50
       cycles, after a commit that gives partition 0 ways 0 to 7. In cycles 0
       to 3 every SM issues three requests of the kinds of ``sys_acq_maint``,
       one per warp, to one to three new host-coherent lines, and the
       ``COMMIT`` transfer starts 0 to 15 cycles after cycle 0. The rounds
       alternate between two commits. One gives partition 0 a mask of 2 to 8
       ways disjoint from its old one, so every way in which a round line can
       be pending moves. The other moves the bucket of the round lines to
       another slice, and in half of these rounds a line of another bucket on
       the old slice is loaded and stored as well. Every request must be
       answered and ``BUSY`` must fall within 6 x ``NUM_SM`` round trips of
       the maximum fabric latency plus 100 cycles, plus three passes over
       the sets at 32 cycles a set, plus 200 cycles. ``STATUS.ERROR`` must
       read 0, ``IRQ_STATUS`` must hold ``COMMIT_DONE`` alone, and every live
       register must equal its shadow and the values written. The reference
       model checks every load. ``STATUS`` is polled through the commit, and
       a system-port transaction of a round line while ``STEP`` reads 2 shows
       a pending line in a moving way (3, a pending line of the moving bucket
       in ``DRAIN``). The test fails unless some way round has such a line
       and a walk pass held at one of its sets, counted by a probe of stage
       T4 of the slices, and some bucket round has a pending line in
       ``DRAIN``
   * - ``reconf_edge``
     - Section 7
   * - ``host_commit_rand``, ``host_dr21``, ``host_reject``,
       ``host_idle_reset`` (D)
     - Section 7
   * - ``migrate_litmus_*``, ``pause_litmus_*``
     - Section 5
   * - ``isolation``
     - Section 6
   * - ``reconf_*``, ``maint``
     - Section 7

The D builds also offer a transfer on the host port from reset until the SM
ports open and fail if it is taken. Every test fails if a ready output, or a
valid output of an AXI or ACE5-Lite port, is high in a cycle with ``i_rst_n``
low. The check samples at the falling clock edge, so it covers the first cycle
of every reset.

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
all the threads run on one SM.

MP and CoRR also run during reconfiguration (DR-05), in both 4 x 4 builds,
16 rounds per test, each round once per placement with a commit that starts
up to 120 cycles after the threads, so every scope pair runs 32 times per
test. ``migrate_litmus_mp`` and
``migrate_litmus_corr`` move six random buckets per commit and place the
lines of each instance so that the flag line, the data line or both sit in
moving buckets, so a load can wait in a hold queue while a later load of the
warp passes. ``pause_litmus_mp`` and ``pause_litmus_corr`` give partition 0
(the lower half of the SMs) a quota of 2 MSHRs, so its partition queues
pause on misses, and change the carveout of partition 1's SMs in every
commit, so those SMs are idled in the middle of their threads. The forbidden
outcomes and the histogram are those of the table above, printed per scope
pair, placement and kind of commit. Each test also counts the test requests
that met a commit (loads of moving lines accepted while it ran, or requests
of idled SMs presented before its end and accepted after its start) and fails
when there are none, and prints the cycles it simulated. Loads and stores of a thread use the scope of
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
   * - ``miss_bw_sector``
     - At least 80% of 32 B/clk on one memory port, or 80% of what the
       SMs' L1 MSHRs allow where that is less
     - As ``miss_bw``, but in groups of four SMs that walk the same lines
       of slice 0 in step, SM k of a group loading only sector k of each
       line, so the four sectors of a line come from four SMs. Four SMs
       (one group) in the 4 x 4 builds, 16 (four groups) in ``d16x16s``.
       Each SM holds at most 32 one-sector misses, so four SMs reach at
       most 128 / 300, or 43%, of the port at 300 cycles. The figure is
       printed at 150, 300 and 400 cycles with the mean load latency, and
       the target applies at 300.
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
   * - ``host_read_rate`` (D)
     - At most 268 cycles from the first to the last beat of a 256-beat
       host read of L2 hits
     - Four rounds at random line-aligned starts, each range of 64 lines
       spread over the slices. A host INCR write of 256 beats of 32 B with
       every strobe set, a host read of the range so that every sector is
       present, 500 idle cycles, then the timed INCR read of 256 beats of
       32 B with ``RREADY`` high throughout. Every beat must be OKAY with the
       written bytes, and ``HIT_COUNT`` and ``MISS_COUNT`` of ``HOST_PART``
       must grow by 256 and 0. Cycles from the handshake of the first beat
       to that of the last, printed per round and checked for the worst.
       ``d16x16s`` runs it in ``make test-long``.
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
     - Codes 2 to 7, code 10 in D for an empty mask and for a zero quota of
       the host partition, and two faults at once, which must give the lower
       code, each followed by a check of
       ``IRQ_STATUS.REJECT`` and the live registers; ``COMMIT`` while a commit
       runs (code 1), a shadow write while a commit runs (``PSLVERR``),
       ``MAINT_CMD`` while a commit runs (code 8), ``MAINT_CMD`` with ``SEL``
       3 (code 9), ``COMMIT`` while a maintenance command runs (code 1)
   * - Reset in mid-commit, access in the first cycle after
     - ``reconf_reset``
     - Reset during a shrink of four dirty ways, a load from every SM
       presented from the first cycle after reset, reset values checked, a
       new commit and traffic
   * - One-cycle reset just after a ``COMMIT`` write or the end of a commit
     - ``reset_commit_edge``
     - Section 4
   * - DR-04
     - ``reconf_dr04``
     - Dirty lines of a bucket evicted just before the bucket moves, the old
       slice's B responses 2,000 to 3,000 cycles late, and the lines read from
       another SM after the flip
   * - Random commits
     - ``reconf_rand`` (12 commits), ``reconf_rand_long`` (60)
     - Way splits, bucket moves, carveout codes and SM moves mixed, beside
       random traffic from three warps per SM on conflicting lines
   * - Configuration in force right after a commit
     - ``reconf_edge``
     - Two rounds at 150 cycles of memory latency. In the first, partition
       0 goes from ways 0 to 7 to ways 0 to 3, with a quota of 4, and SM 1
       moves to partition 1, which takes ways 4 to 7; the second moves them
       back, so partition 1 shrinks to ways 8 to 15 with a quota of 4. An SM
       of the shrinking partition keeps 32 whole-line loads of new lines in
       sets 0 to 3 of every slice but the last in flight from before the
       ``COMMIT`` write until 300 cycles after ``BUSY`` reads 0, with stores
       to new lines among them. Eight loads of new lines of the last slice
       are queued at SM 1 while its idle request is high, so they are
       presented in the first cycle after it falls. Afterwards the live
       registers must equal the shadow set. The shrinking partition then
       loads three times as many new lines as it has ways in those sets of
       every slice, and a second load of each streamed line must miss,
       because a line that still hits sat outside the partition's mask. SM
       1's eight lines must all hit, because the thrash reached only the
       ways of its old partition. From 16 cycles after ``BUSY`` reads 0, a
       read that opens a line on a port of the streamed slices must find
       fewer than 4 reads open there. The cycles of the commit, of the idle
       request's fall and of SM 1's first acceptance, and the most reads
       found open, are printed. Memory is compared with the model at the end
   * - Host traffic across commits (D)
     - ``host_commit_rand``
     - Partitions 2 and 3 own no SM and share ways 12 to 15 for the host.
       Eight commits, each at random moving ``HOST_PART`` between 2 and 3,
       emptying the other host partition, shrinking or growing partition 0
       and moving buckets, while four host IDs run random bursts with 20%
       backpressure and two warps per SM run random traffic on the same 16
       lines. Every value, every burst answered exactly once, and memory
       compared with the model after a final clean
   * - Host port held by a commit (D)
     - every test that commits through the watched commit task
     - When ``HOST_PART`` changes: no ``AR`` or ``AW`` handshake from the
       second cycle after the ``COMMIT`` access phase to the setup phase of
       the last ``STATUS`` read with ``BUSY``, ``STATUS.HOST_HOLD`` 1 in every
       such read, ``STATUS.HOST_IDLE`` 1 only once every accepted burst that
       no reset abandoned has completed and
       in every read past step 1. Otherwise both bits stay 0
   * - DR-21
     - ``host_dr21``
     - Eight host IDs stream whole-line reads of new lines at 400 cycles of
       memory latency, and a commit moves ``HOST_PART`` from 2 to 3 while
       partition 2's ways and quota go to 0, then back. The commit must end,
       every read must be answered, and afterwards only the new host
       partition's ``MISS_COUNT`` may grow
   * - Commit rejected for the host partition (D)
     - ``host_reject``
     - Under host and SM traffic: ``HOST_PART`` to a partition with an empty
       mask or a zero quota, and the current host partition's mask or quota
       set to 0, must answer code 10; ``HOST_PART`` to a partition that owns
       an SM and has an empty mask must answer code 3. ``BUSY``,
       ``HOST_HOLD`` and ``HOST_IDLE`` stay 0, ``REJECT`` is set, the live
       registers are unchanged and a host read of a new line, offered after
       each rejection, is accepted within 200 cycles; then a
       legal move of the host partition holds the port
   * - Reset in a commit that holds the host port (D)
     - ``host_idle_reset``
     - A commit moves ``HOST_PART`` and shrinks four dirty ways of
       partition 0 under host and SM traffic; once ``STATUS.HOST_HOLD`` reads
       1, reset. A host read, a host write and an SM load presented from the
       first cycle after reset must be accepted and answered, ``STATUS``,
       ``LIVE_HOST_PART`` and ``LIVE_WAY_MASK`` read their reset values, and a
       new commit that moves the host holds the port again
   * - Litmus across a held bucket or a paused partition (DR-05)
     - ``migrate_litmus_*``, ``pause_litmus_*``
     - Section 5
   * - Maintenance under traffic
     - ``maint``
     - Clean, then clean-invalidate, by partition, by address range and by
       the hc attribute, while every SM runs random traffic on other lines;
       memory compared with the model after each pass. In I, a host write
       after a clean-invalidate by hc must be seen by the next GPU-scope load

8. Cover points
===============

Every cover point of the plan is written as cover properties or covergroup
bins in a module under ``dv/coverage/``, bound into the RTL module named in
the table. The same items are therefore counted in every unit and top-level
bench that holds the module, and a point is reached when each of its
properties and bins was hit in at least one test. The modules watch the ports
of the module they are bound to, with two exceptions: ``pbl_core_cover`` reads
the sequencer's ``o_step``, and ``pbl_l2_sys_cover`` reads the retry source of
the fp add loop. ``dv/coverage/cover_points.txt`` lists the items of each
point, and coverage is read from the merged coverage data (section 13), never
from the testbench. The table lists the points, their items and a smallest
set of tests that together hit every item in the run of section 13.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Items (bound into)
     - Tests that together hit every item
   * - Load of own store at each scope, full and partial line
     - ``cg_own_load`` (``pbl_l1``)
     - ``smem`` (i4x4)
   * - Partial-sector store, then a read miss merging with it
     - ``c_read_merges_dirty`` (``pbl_l2_back``)
     - ``smem`` (i4x4)
   * - Release and acquire at each of nine scope pairs, one and two SMs
     - ``cg_release_acquire`` (``pbl_core``)
     - ``litmus_reset`` (i4x4)
   * - Stale L1 copy present when an acquire runs
     - ``cg_stale_acquire`` (``pbl_l1``)
     - ``reset_mid`` (i4x4)
   * - L2 eviction with dirty bytes and write-back
     - ``c_evict_\*``, ``c_writeback_\*`` (``pbl_l2_back``)
     - ``reconf_way_mshr`` (i4x4)
   * - Every integer atomic at 32 and 64 bits, fp32 add
     - ``cg_operation`` (``pbl_l2_data_bank``)
     - ``atomic`` (i4x4), ``amo_fp_vectors`` (l2)
   * - Same-word atomics from every SM
     - ``c_atomic_every_sm`` (``pbl_core``)
     - ``sys_atomic`` (i4x4)
   * - Each malformed request kind
     - ``c_malformed_\*`` (``pbl_l1``)
     - ``rand_malformed`` (l1)
   * - Memory read error, SLVERR and DECERR
     - ``cg_read_error`` (``pbl_l2_slice``)
     - ``mem_err`` (i4x4), ``host_err`` (i4x4)
   * - Response, request and memory backpressure together
     - ``c_backpressure_together`` (``pbl_core``)
     - ``cover_backpressure`` (d4x4)
   * - Reset in mid-traffic, request in the first cycle after reset
     - ``c_re\*`` (``pbl_l1``); ``c_request_after_reset`` (``pbl_sys_d``); ``c_reset_\*`` (``pbl_reconfig``)
     - ``reconf_reset`` (i4x4); ``host_reset`` (d4x4) for
       ``c_request_after_reset``, which watches the first cycle in which AXI
       lets a master drive a valid signal after reset (the cycle after the
       first rising edge with ``ARESETn`` high)
   * - Every carveout code, shared memory beside cache traffic
     - ``cg_carveout`` (``pbl_l1``)
     - ``carveout`` (l1), ``smem`` (i4x4)
   * - 16 acquires in consecutive cycles under a hit stream
     - ``c_acquire_storm`` (``pbl_l1``)
     - ``acq_storm`` (i4x4)
   * - Host bursts INCR, WRAP and FIXED, sizes 1 to 32 B, every strobe kind, R and B backpressure
     - ``c_a?_fixed``, ``c_a?_incr``, ``c_a?_wrap``, ``c_size_\*``, ``c_strobe_\*``, ``c_?_stall`` (``pbl_sys_d``)
     - ``host_rand`` (d4x4)
   * - Host bursts with several IDs
     - ``c_a?_several_ids`` (``pbl_sys_d``)
     - ``host_reset`` (d4x4)
   * - Host and SM writes to the same bytes, host write over partial dirty bytes
     - ``c_host_over_sm``, ``c_sm_over_host`` (``pbl_core``); ``c_host_write_partial`` (``pbl_core``, ``pbl_core_host_cover``)
     - ``host_reset`` (d4x4); ``c_host_write_partial`` not hit (see section 13)
   * - Every AXI5 atomic opcode, and AtomicCompare retries
     - ``cg_atop``, ``c_compare_retry`` (``pbl_l2_sys``)
     - ``sys_atomic`` (i4x4)
   * - SYS acquire with a ReadOnce in flight
     - ``c_sys_acquire_read_once`` (``pbl_l2_slice``)
     - ``sys_acq_fill`` (i4x4)
   * - Every commit step, every commit and maintenance error code
     - ``c_step_\*``, ``c_err_\*`` (``pbl_reconfig``); ``cg_step_traffic`` (``pbl_core``)
     - ``cover_step_traffic`` (i4x4), ``reconf_illegal`` (i4x4)
   * - Maintenance by partition, range and hc, clean and clean-invalidate
     - ``cg_maint`` (``pbl_l2_slice``)
     - ``maint`` (i4x4)

The items follow the definitions below where the point leaves a choice.

* A load of an own store is a load of a line to which the same L1 accepted a
  store since reset. A full line is all four sectors.
* A release and acquire pair is an acquire of a warp that loaded a line whose
  last store came from a warp whose last fence was a release. The pair is on
  one SM when both warps are on the same SM.
* A stale copy is present when a load fill reached the L1 after its previous
  GPU or SYS acquire.
* An acquire storm is 16 GPU or SYS acquires accepted within 32 cycles, with
  at least 4 loads accepted in the same 32 cycles. The port admits one request
  per cycle, so the acquires and the hit stream cannot both fill 16
  consecutive cycles.
* Backpressure together means that within 16 cycles an SM response was held
  (valid with ready low), an SM request was held at the port and a memory
  ``AR``, ``AW`` or ``W`` transfer was held.
* A commit step meets a traffic kind when a load, store or atomic is accepted
  at any SM port while the sequencer is in that step.
* A read error is an ``R`` beat with SLVERR or DECERR at the memory port or
  at the system port of a slice.

Two points need traffic that no other test makes, so
``dv/top/pbl_top_cover_tests.svh`` adds two top-level tests. ``cover_step_traffic`` (``d4x4``, ``i4x4``) runs
four rounds of a way move, a bucket move, an SM move with new carveouts and a
partition clean while four warps per SM issue loads, stores and 64-bit atomic
adds, then reads every line back and compares memory with the model.
``cover_backpressure`` (``d4x4``, with 30% response and memory stalls) has 48
warps per SM keep one load miss each in flight, so the 32 MSHRs run out and
loads wait at the port.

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

The sector stream, the SYS acquire loop and the host read of a missing line
were measured at seed 1 in the 4 x 4 builds on the RTL that widens MSHR
fetches, in runs of their own rather than in the ``make ci`` run above. The
table gives the figures.

.. list-table:: Figures of the widened fetches at seed 1
   :header-rows: 1

   * - Figure
     - ``d4x4``
     - ``i4x4``
     - Target
   * - Sector stream at 150, 300 and 400 cycles, fraction of 32 B/clk
     - 37.0%, 35.1%, 27.7%
     - 37.0%, 35.1%, 27.7%
     - 34.1% at 300 cycles
   * - Sector stream, mean load latency at 150, 300 and 400 cycles
     - 343, 361, 459 cycles
     - 343, 361, 459 cycles
     - none
   * - Host-coherent load beside the SYS acquire loop, worst and mean
     - n/a
     - 430 and 218 cycles
     - 1,000 cycles
   * - Host 4-beat read of a missing line at 400 cycles (``host_id_order``)
     - 455 cycles
     - n/a
     - none
   * - ``HOST_PART`` hold of the two ``host_dr21`` commits
     - 553 and 174 cycles
     - n/a
     - none

At 150 cycles the L1 MSHRs of four SMs would allow 85% of the port, but the
sector stream stays at 37% and its loads take 2.3 memory latencies, so the
path from the SMs through one slice carries only about 0.37 one-sector loads
per cycle in this pattern. The full 80% target of the sector stream applies
in ``d16x16s`` only, where this limit would miss it.

10. Not yet covered
===================

The following are not tested at all:

* a host write that meets an uncorrectable data error (``BRESP`` SLVERR in
  D), because no port can inject one;
* host bursts that cross a 4 KiB boundary;
* fp16x2 results outside the softfloat vectors and the chains of
  ``amo_fp_b2b``, which the reference model leaves open;
* R beats of different IDs interleaved within a burst at the system port of
  variant I (the memory ports interleave them in ``mem_r_stress``);
* a bound on how long the slice may hold ``RREADY`` low at a memory port,
  which the interface specification does not give (``mem_r_stress`` uses a
  limit of 1,000 cycles);
* the cycle in which a commit installs a quota: the quota check of
  ``reconf_edge`` starts 16 cycles after ``BUSY`` reads 0, because no port
  shows when a line's MSHR was allocated, so an MSHR taken under the old
  quota in the cycles after the install goes unseen;
* the sector stream at the full 80% of the port, which needs 16 SMs and runs
  only in ``d16x16s`` (``make test-long``).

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

``make formal`` runs the SymbiYosys proofs listed in section 2 of the formal
verification document, 16 tasks, all unbounded. Every harness includes
``dv/formal/pbl_formal_reset.svh`` for its reset assumption and check enable.
Each proof was also run on a copy of the RTL with a one-line fault in the
module proved, and none passed; section 5 of the formal verification document
lists the faults and how each proof ended. No fault was planted in the
release of the L2 MSHR replay stream, which the ``l2_mshr`` tasks cover since
they were last run on faults.

13. Coverage
============

Coverage is measured on the tests that ``make ci`` runs. Its test stage
(``make test COVERAGE=1``, that is ``python3 dv/run.py --coverage``) builds
every bench with Verilator's ``--coverage-line`` and ``--coverage-user`` and
keeps the data of each passing test at ``build/test/<bench>/cov/<test>.dat``.
The coverage stage, ``make coverage-report`` (``dv/coverage/report.py``),
builds nothing. It merges those files with ``verilator_coverage`` and reports
lines and branches per RTL file and per unit, and the cover points of
section 8. ``make coverage`` runs both steps.

A line is a source line of a procedural block, and it counts as hit when the
innermost block or branch arm that holds it ran. Continuous assignments carry
no line point, but each arm of a ``?:`` in them is a branch. A branch is one
arm of an ``if``, ``case`` or ``?:``. Points are summed over every instance
and every bench. The target is 90% of the lines and 90% of the branches of
all of ``rtl/``, as totals.

The stage fails on any of the following:

* a bench that ``dv/run.py`` runs without ``--long`` with no coverage build,
  or a test of it whose data is missing or older than the build (tests marked
  known failing excepted);
* a total below 90% of lines or of branches;
* an RTL file under ``rtl/`` that no bench read;
* an exclusion that names no coverage point, or whose point was hit;
* a cover property or covergroup bin never hit, or a cover point of
  ``dv/coverage/cover_points.txt`` whose items have no data.

Coverage points can be excluded in ``dv/coverage/exclusions.txt``, by file,
line and optionally the arm, each with its reason. Only code that cannot run
by design, serves an assertion alone, or runs only at elaboration is
excluded. The table lists the exclusions.

.. list-table:: Coverage exclusions
   :header-rows: 1

   * - Point
     - Reason
   * - ``pbl_secded_enc.sv`` lines 17 and 19
     - ``check_mask`` is a constant function, run only at elaboration
   * - ``pbl_l2_tag_back.sv`` line 437, ``if`` arm
     - The function serves only the assertion ``a_tags_unique``, and the arm
       marks its failure

Verilator 5.052 counts no hit on a ``case`` arm that returns from a function,
although the arm runs (checked on a small example). The six arms of
``wake_for`` in ``pbl_l2_tag_park.sv`` and the ten arms of the AXI5 opcode
function in ``pbl_l2_sys.sv`` are of this kind. They are left in the figures
as misses, not excluded.

The figures below were printed by ``make coverage-report`` at ``f346749`` on
the coverage data of the last ``.ci/run`` (``5376574``, seed 1, 8 cores).
Every cover item of section 8 was hit.

The table gives lines and branches per unit (folder of ``rtl/``), hit and
total.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/common``
     - 74 of 74 (100.0%)
     - 52 of 52 (100.0%)
   * - ``rtl/l1``
     - 897 of 898 (99.9%)
     - 407 of 408 (99.8%)
   * - ``rtl/l2``
     - 2,055 of 2,078 (98.9%)
     - 928 of 947 (98.0%)
   * - ``rtl/sys``
     - 267 of 267 (100.0%)
     - 110 of 110 (100.0%)
   * - ``rtl/top``
     - 573 of 576 (99.5%)
     - 221 of 229 (96.5%)
   * - ``rtl/xbar``
     - 351 of 351 (100.0%)
     - 130 of 130 (100.0%)
   * - Total
     - 4,217 of 4,244 (99.4%)
     - 1,848 of 1,876 (98.5%)

``pbl_core.sv``, ``pbl_top_d.sv``, ``pbl_top_i.sv``, ``pbl_l2_tag.sv`` and
``pbl_l2_inq.sv`` are
read by the top-level benches but hold only instances and continuous
assignments without ``?:``, so Verilator gives them no line or branch point.
The report lists them, and fails on a file that holds ``always`` blocks but no
point, which marks a module that no bench elaborated.

