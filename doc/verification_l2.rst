=======================
L2 Slice Verification
=======================

1. Testbench
============

The slice testbench in ``dv/l2`` drives one ``pbl_l2_slice`` (variant D,
slice number 5) through its crossbar-side ports exactly as the crossbar
would, and attaches its own AXI4 memory model to the memory port. It is
written from the specification and the port lists only. Every expected value
comes from the testbench reference model described in section 3, or for
floating-point atomics from a committed vector file (section 5).

Two builds share the same sources. The table lists them.

=================== ============ ==================== ===========================
argument file       SLICE_SETS   test list            use
=================== ============ ==================== ===========================
``dv/l2/tb.f``      64           ``tests.txt``        directed and random tests
``dv/l2/tb_s256.f`` 256          ``tests_s256.txt``   random mix on the full size
=================== ============ ==================== ===========================

A test is selected with ``+test=<name>`` and seeded with ``+seed=<N>``. The
optional ``+salt=<N>`` gives a second random stream under the same seed.
Every run also uses ``+verilator+rand+reset+2``, so flops and SRAM contents
start random. Each test ends with exactly one line, ``TEST PASSED <name>`` or
``TEST FAILED <name>: <reason>``, and has two watchdogs: 400,000 cycles in
total and 20,000 cycles without a response while requests are open.

1.1 Request driver
------------------

Each source (0 to 16) has its own send queue, and each source belongs to one
partition (source ``s`` to partition ``s mod 2`` unless a test says
otherwise). Each cycle the driver offers up to SLICE_LANES = 2 flits, at most
one per source, round-robin over the sources. A flit is offered only while
its partition holds a credit. The driver keeps one credit counter per
partition, starts it at PARTQ_DEPTH = 16 at every reset and adds one for each
``o_req_credit`` pulse. Random gaps are inserted per source (30 % by
default), and a test can set a minimum distance between two flits of one
source. The header fields ``src``, ``part``, ``bucket`` (``bucket_of``) and
``txn`` are filled as the crossbar would. A ``txn`` value is reused only after
its request is complete.

1.2 Response sink
-----------------

``i_rsp_ready`` is deasserted at random (25 % of cycles by default). Every
response flit is matched to its request by ``dst`` and ``txn`` and must carry
``slice`` = 5. The sink checks that each request gets exactly one response of
its kind.

=========== ===================================================================
request     responses
=========== ===================================================================
LOAD        one ``XRSP_DATA`` per requested sector, no sector twice
STORE       one ``XRSP_ACK``
ATOMIC      one ``XRSP_ATOMIC``, old value in ``data[63:0]``
TOKEN       ``TOKEN_SYS_ACQ``: one ``XRSP_TOKEN`` with that token kind.
            ``TOKEN_DRAIN``: none, and one ``o_drain_seen`` pulse
=========== ===================================================================

Before ``o_init_done`` is asserted, a credit pulse or a response is a
failure. An ``o_drain_seen`` pulse is a failure when there have been as
many pulses as drain tokens sent.

2. Memory model
===============

``pbl_l2_axi_mem`` is a 256-bit AXI4 slave with a byte image of memory.
Bytes never written read as a fixed hash of their address. Read data is
taken when AR is accepted and returned 150 to 400 cycles later, chosen at
random per burst. Up to four reads can be open on one ID. They return in the
order of their AR handshakes, each burst whole before the next of its ID
starts, while beats of different IDs interleave. B responses follow the
last W beat after 20 to 200 cycles and keep AXI order per ID. ARREADY,
AWREADY and WREADY are asserted in 70 % of cycles, and RVALID and BVALID
start in 80 % of the cycles where data is due. A test may mark a line as
failing, so that its reads return SLVERR or DECERR on every beat, or mark
single sectors, whose beats alone return SLVERR.

The model checks the rules below and fails the test on the first violation.

* AR and AW bursts are INCR, 32-byte beats, sector aligned, and stay within
  one line.
* An AR ID is an MSHR index (below 96) with at most four reads open.
* The reads open on one ID are of one line, so a beat can never reach an
  MSHR that has been given to another line. No two of them start or end on
  the same sector. A burst also carries the unrequested sectors between its
  first and last, so only those two are known to be requested.
* A read of a line is never accepted while a write of that line has been
  accepted without its B response.
* VALID is never withdrawn and the payload never changes before READY.
* WLAST is set on the last beat of each burst and only there.
* The memory port drives no VALID while reset is held.

Every byte written with its WSTRB bit set is passed to the reference model,
which fails the test if no store ever wrote that byte or if the value was
never stored there.

3. Reference model
==================

The reference model keeps, for every byte that a store or atomic has
written, the list of its versions in the order the requests were issued.
Version 0 is the memory value. Each version records its source, the cycle
its flit was offered (issue) and the cycle of its acknowledge.

Random tests give every 8-byte chunk of a line one writer (chunk ``c`` is
written only by source ``c mod 4``), while any source may read it. The
order of a byte's versions is then the writer's own order, which the slice
keeps because flits of one source reach one slice in order. A load returned
at cycle R for a load issued at cycle I is checked byte by byte.

* For the writing source, the byte must equal the newest version issued
  before I.
* For another source, the byte must equal a version that was issued before
  R and is not older than the newest version acknowledged by I. It must also
  not be older than the version that source saw last (reads of one source
  never go back in time).
* A byte with no version must equal memory.

An atomic issued by the writing source must return the newest version as its
old value. Its new value is computed by the testbench's own integer
reference (``amo_ref``) or taken from the vector file, and becomes the next
version. Tests in which two sources write one word switch the byte model
off and check their own outcome rules (section 4.4).

At the end of a test that writes data, the slice is flushed by eviction. For
every set touched, each partition in use loads twice as many new lines as it
has ways. When all requests are answered, the memory model is idle and
``o_bucket_busy`` has been zero for 40 cycles, memory must hold the last
version of every stored byte, so no dirty byte was dropped.

4. Tests
========

4.1 Hits, misses and merges
---------------------------

The tests in the table run on the 64-set build.

===================== =========================================================
test                  what it checks
===================== =========================================================
``hits``              Sixteen lines are loaded, then 600 loads and stores from
                      four sources hit them. No memory read may occur in the
                      hit phase.
``partq_backlog``     128 single-sector hits to eight sets in turn arrive up to
                      two per cycle from two sources of partition 0, so its
                      queue stays far past its head window. With responses
                      always taken, T4 must pop one of them in every cycle
                      from the first pop to the last (``POP_BOUND``, 128
                      cycles).
``sector_miss``       A load of one sector reads only that sector. A later
                      load of other sectors reads from the lowest to the
                      highest of its missing sectors, and a load of a
                      complete line makes no read. A load of sectors 1 and 3
                      reads sectors 1 to 3.
``line_miss``         24 whole-line misses make exactly one 4-beat read each.
                      Then 24 more lines are loaded twice, and ``o_evt``
                      must count exactly 24 misses and 24 hits.
``merge_miss``        Eight whole-line loads of one missing line from four
                      sources make one memory read. Eight single-sector loads
                      of another line make at most four.
``partial_merge``     A partial store to an absent line followed by a load of
                      the whole line (merging read miss), and a store while
                      the fill of its line is in flight. The load returns the
                      stored bytes over memory, and the flush writes them.
``evict_partial``     Four lines with partial dirty sectors, some with a clean
                      sector between dirty ones, are evicted through a
                      four-way mask. Each line is written back in one burst
                      from its lowest to its highest dirty sector, and memory
                      receives every dirty byte once and no other byte.
``token_sys_acq``     Loads, stores and a ``TOKEN_SYS_ACQ`` from four sources,
                      eight rounds. Every token is answered.
``token_drain``       As above with ``TOKEN_DRAIN``. ``o_drain_seen`` must
                      pulse exactly 32 times, and no token is answered.
===================== =========================================================

4.2 Quota, parking and the review cases
---------------------------------------

These tests fix the memory latency or B latency to open the race window.

====================== ========================================================
test                   what it checks
====================== ========================================================
``quota_isolation``    Partition 0 has a quota of 4 and issues 24 misses at
                       300 to 400 cycles of latency. Meanwhile 64 loads of
                       partition 1 must hit within 1,500 cycles, before
                       partition 0 is done. At most 4 reads are in flight.
``dr03_park_order``    Quota 2, latency 400. One source sends miss P, miss Q,
                       miss A, miss B, store to A and load of A back to back,
                       four times. The first load of A returns memory, the
                       second the store, and no more than 2 reads are open.
``case1_evict_reload`` One allocatable way and B latency of 300 to 400. A
                       dirty line X is evicted by a miss to Y in its set, and
                       a load of X follows 1 to 3 cycles behind. The read of X
                       must come after the B of its write-back, and the load
                       returns the stored bytes.
``case2_one_way``      Two partial stores to one absent line, 1 to 4 cycles
                       apart, same or different sectors. The line reads back
                       both stores and is written back exactly once when
                       evicted.
``mem_read_err``       Loads of a SLVERR line and a DECERR line, merged from
                       several sources. Every data flit carries ERR_DATA, each
                       line is read once, and no read follows in the next
                       3,000 cycles. After the error is removed, a load
                       returns correct data without error. At least one
                       ``o_evt.mem_rd_err`` pulse is seen.
``mem_write_err``      Three dirty lines are evicted through one allocatable
                       way while their write-backs are answered with SLVERR.
                       Each gives exactly one ``o_evt.mem_wr_err`` pulse whose
                       ``mem_err_addr`` lies in the failing line, and
                       ``o_bucket_busy`` returns to zero.
``way_masks``          Eight lines of partition 0 fill its eight ways of one
                       set, then partition 1 loads 32 lines into that set.
                       Reloading the eight lines makes no memory read. With
                       seven of partition 0's ways in ``i_frozen_ways``, two
                       lines of one set cannot both stay, so the first is
                       read twice.
====================== ========================================================

4.3 Reset and random traffic
----------------------------

The table lists the reset and random tests. Random mixes use four sources,
45 % loads, 45 % stores (one or four sector flits) and 10 % tokens unless
stated. Tokens are ``TOKEN_SYS_ACQ`` or ``TOKEN_DRAIN`` at random, and at
the end of a mix the number of ``o_drain_seen`` pulses must equal the number
of drain tokens. In 10 % of the steps (``+pair_pct``) one source instead sends a
load, a store, a load and possibly a second store to one sector back to
back, so that same-source order is exercised at short range.

=================== ===========================================================
test                what it checks
=================== ===========================================================
``init_access``     A load is offered from the first cycle after reset, during
                    the init walk, and a store and load in the first cycle the
                    testbench sees ``o_init_done``. Both are answered
                    correctly.
``reset_mid``       Three times, random traffic is cut by a reset of 1 to 20
                    cycles at a random point. The reference restarts from the
                    memory image, and a final mix is checked and flushed.
``reset_one_cycle`` 24 one-cycle resets under response and memory
                    backpressure. Each channel (response, AR, AW, W) must be
                    held in the cycle before at least one reset, and the
                    traffic after the last reset is checked and flushed.
``rand_mix``        3,000 requests over 40 tags in 8 sets, flushed and checked.
``rand_mix_b``      As ``rand_mix`` with a second random stream.
``rand_hot``        2,000 requests over 24 tags in 2 sets, quota 6, memory
                    readies at 40 %, response ready at 50 %.
``rand_parts``      Four partitions of four ways, quota 12 each.
``rand_mix_amo``    As ``rand_mix`` with 10 % integer atomics.
``rand_tight``      2,000 requests over 12 tags in 3 sets with 10 % atomics,
                    two ways and a quota of 2 per partition, and B latency of
                    300 to 400 cycles, so requests park on every resource.
``rand_one_way``    As ``rand_hot`` with one allocatable way and a quota of 2
                    per partition and a fixed read latency of 150 cycles.
``rand_host``       As ``rand_mix`` with the host source (16) in partition 2
                    in place of source 3, and three partitions of 8, 4 and 4
                    ways.
``rand_s256``       3,000 requests over 40 tags in 24 of 256 sets.
=================== ===========================================================

The random tests read ``+ops``, ``+tags``, ``+nsets``, ``+load_pct``,
``+store_pct``, ``+amo_pct``, ``+gap_pct``, ``+stall_pct``, ``+ways``,
``+quota``, ``+mem_ready_pct``, ``+lat_min``, ``+lat_max``, ``+b_lat_min``
and ``+b_lat_max``, so that a failing case can be narrowed without a
rebuild.

4.4 Atomics
-----------

The table lists the atomic tests.

=================== ===========================================================
test                what it checks
=================== ===========================================================
``amo_fp_vectors``  Every line of the vector file: store the old value, FADD32
                    or FADD16X2 with the operand, then load. The atomic must
                    return the old value, and the load the vector's result.
``amo_int_ops``     All ten integer operations at 32 and 64 bits, 16 cases
                    each (corner values, CAS hit and miss, random values),
                    with the same store, atomic and load sequence.
``amo_two_source``  Two sources each send 48 adds to one word, back to back,
                    at 32 and 64 bits. The old values must form one chain from
                    the initial value in an order that keeps each source's
                    order, and the final load must equal its end.
``amo_dr08``        One source sends atomic then load, atomic then store, and
                    store then atomic to one word back to back (exact). Then
                    an atomic and a store from two sources in the same cycle:
                    either the atomic saw the initial value and the word holds
                    the stored value, or the atomic saw the stored value and
                    the word holds their sum.
=================== ===========================================================

For a 32-bit atomic only ``data[31:0]`` of the returned old value is
compared.

4.5 ECC
-------

Errors are injected from the testbench only. ``pbl_l2_ecc_inject`` is bound
into every ``pbl_sram_sp`` and acts only on 320-bit rows, which are the data
banks. It records the last row written. On request it writes that row again
for one cycle, by forcing the wrapper's write port while the slice is idle,
with one or two bits flipped in the lowest granule that was written. Any bit
of an 80-bit granule is covered by its SECDED code, so one flipped bit must
be corrected and two must be detected.

=============== ===============================================================
test            what it checks
=============== ===============================================================
``ecc_single``  A full-sector store, one flipped bit, then two loads of the
                line. Both loads return the stored data without error, and
                ``o_evt.data_corr`` pulses exactly twice.
``ecc_double``  As above with two flipped bits. The data flit of the damaged
                sector carries ERR_DATA in both loads, the other sectors are
                correct, and ``o_evt.data_uncorr`` pulses exactly twice.
=============== ===============================================================

Tag errors are injected by ``pbl_l2_tag_inject``, bound into every
``pbl_sram_2p`` and acting only on the tag RAM (720-bit rows). On request it
writes one row again for one cycle, through the wrapper's write port while
the slice is idle, with chosen bits of one way's 45-bit code flipped. The way
that holds a line is found by decoding the row in the testbench.

=================== ===========================================================
test                what it checks
=================== ===========================================================
``tag_ecc_single``  Six lines, each dirty, get one flipped bit in their tag
                    entry (tag, ``lv``, ``valid``, ``dirty`` and check bits).
                    A load from another source returns the stored data with
                    no memory read, ``o_evt.tag_corr`` pulses once with
                    ``ecc_addr`` at the line, and a second load sees no error,
                    so the entry was corrected in place.
``tag_ecc_double``  Six clean lines get two flipped bits. The load raises
                    ``o_evt.tag_uncorr`` once, the way is invalidated, and the
                    line is read from memory exactly once more.
=================== ===========================================================

4.6 Maintenance and bucket drain
--------------------------------

The testbench drives ``i_maint_start`` and ``i_maint_cmd`` and checks, in
every test, that ``o_maint_busy`` is high in the cycle after the start
pulse. Its reference selection is computed from the command, the partition
that allocated each line and a host-coherent attribute fixed per line
(``hc`` is tag bit 0 of the line address in these tests).

==================== ==========================================================
test                 what it checks
==================== ==========================================================
``maint_clean``,     Four partitions of four ways hold 72 lines in six sets,
``maint_clean_inv``  each loaded whole and then partly stored. Six commands
                     run on the quiet slice: partition 1, a range, ``hc``,
                     random buckets, ways ``0x0F0F`` and partition 2. Every
                     chosen line is written back exactly once and memory holds
                     its bytes, every other line is not written, and a reload
                     reads memory exactly for the chosen lines after a
                     clean-invalidate and for none after a clean. Each command
                     must choose some lines and not all.
``maint_rand``,      4,000 random requests with 5 % atomics over 40 tags in 8
``maint_rand_b``     sets, while commands of random selection and action run
                     one after another. Every load is checked by the
                     reference. A last clean of every way must leave memory
                     holding every stored byte without a flush.
``maint_pend``       A miss with 400 cycles of latency and a store behind it
                     on its target list; then partition 0's ways are frozen
                     and cleaned and invalidated. The command must last past
                     the fill, the line is written back exactly once with the
                     store, and a reload reads memory.
``maint_slow_b``     24 dirty lines cleaned with B latency of 800 to 900
                     cycles. Exactly 24 write-backs; ``o_maint_busy`` falls
                     after the last B and within 8 cycles of it, with no
                     write open at the memory model.
``maint_race``       48 trials: a dirty line is cleaned (or cleaned and
                     invalidated) by a one-line range while the same source
                     sends load, store, load and another source a load, 0 to
                     47 cycles after the start pulse. The line is written back
                     exactly once by the command, the loads are checked by the
                     reference, and the sweep must see the store both ahead
                     of the walk (its bytes in memory at the end) and behind
                     it.
``bucket_queued``    With ``i_rsp_ready`` held low, twenty loads of one
                     sector fill that bank's result buffer and part of its
                     queue, and a store to a line of another bucket, which
                     has passed T4 (every credit is back), waits in the bank
                     queue.
                     ``o_bucket_busy`` of the store's bucket must stay high
                     for 300 cycles, three times.
``maint_reset``      Three times, a clean-invalidate of every way is cut by a
                     reset of 2 to 9 cycles. ``o_maint_busy`` is low from the
                     second cycle of the reset. A start pulse in the first
                     cycle after reset is taken, and the command ends at least
                     SLICE_SETS cycles after ``o_init_done``. A later command
                     writes back new stores.
``bucket_drain``     Four rounds under random traffic: the testbench holds one
                     bucket, sends a drain token from every source, waits for
                     the ``o_drain_seen`` pulses, runs a bucket
                     clean-invalidate and waits for ``o_bucket_busy[b]`` to
                     fall. No request of the bucket may then be open, and
                     memory must hold the last version of every stored byte
                     of the bucket.
==================== ==========================================================

4.7 Target replay
-----------------

=====================  ========================================================
test                   what it checks
=====================  ========================================================
``replay_burst_dr20``  16 sources load one sector of one missing line, at 300
                       cycles of latency and with no response backpressure,
                       six times. One memory read per line, and the last
                       answer leaves within 40 cycles of the fill completion
                       (the cycle the back end reports the last sector to the
                       MSHRs, 8 cycles after the R beat).
``replay_dr17``        15 loads and then a store from source 15 wait on one
                       fill. While the targets replay (0 to 18 cycles after
                       the first answer) source 15 sends a load, a second
                       store and a load, and source 3 a load. Source 15's
                       loads must return its own stores, and memory the
                       second store after the flush.
``stream_bw``          Sixteen sources load 1,536 distinct missing lines,
                       whole lines, at a fixed memory latency of 150, 300 and
                       400 cycles, so every MSHR holds one target. From the
                       256th to the 1,280th answered line the memory port
                       must deliver at least 0.95 R beats per cycle at 150
                       and 300 cycles. At 400 cycles the 96 MSHRs bound the
                       rate, and at least 90% of them must wait for memory.
                       The two bounds are the test's own, not requirement
                       figures.
=====================  ========================================================

4.8 Bank payload RAM
--------------------

The test below watches bank 0 through hierarchical references and fails as
a testbench error when a condition it must create does not occur.

=====================  ========================================================
test                   what it checks
=====================  ========================================================
``bank_payload``       At 150 cycles of read latency, rounds of 16 loads of
                       sector 0 of missing lines and 240 partial stores to
                       sector 0 from four sources, each source on its own
                       word and a sixth of the stores to the lines being
                       filled. A source sends its stores 0, 4 or 8 cycles
                       apart, by round. After at least six rounds and at most
                       30, T4 write data must have met a landing fill sector
                       at the write port, the fill stage must have been full,
                       and a T4 push must have met a fill push. Then, with
                       ``i_rsp_ready`` held low, 8 more sector-0 misses and
                       40 stores must fill the bank queue to 16 entries, and
                       the stall lasts 400 more cycles. Every load is checked
                       by the reference, and memory holds every stored byte
                       after the flush.
=====================  ========================================================

4.9 MSHR table assertions
-------------------------

The parts of ``pbl_l2_mshr`` hold the concurrent assertions below
(``a_lines_distinct``, ``a_ways_distinct``, ``a_owned_ways`` and
``a_free_busy`` in ``pbl_l2_mshr_lines``, the target counts and
``a_busy_has_target`` in ``pbl_l2_mshr_lists``, the others in
``pbl_l2_mshr_table``), and every test of
``dv/l2`` and ``dv/l2i`` runs them. The formal task ``l2_mshr:prove`` proves
the others at 4 MSHRs and 4 targets, taking ``a_fetch_not_empty`` as an
assumption about the commands from T4. The tasks ``l2_mshr:fetch_d`` and
``l2_mshr:fetch_i`` prove that assumption on the T3 decision
(``pbl_l2_tag_decide``) of each variant, for every request that names at
least one sector.

======================== =====================================================
assertion                what it checks
======================== =====================================================
``a_fetch_not_empty``    every allocate and re-arm command names a sector to
                         fetch
``a_lines_distinct``     no two live MSHRs hold the same line
``a_ways_distinct``      no two live MSHRs own the same way of a set
``a_owned_ways``         the owned ways read for the looked-up set are the
                         ways of the live MSHRs of that set
``a_free_busy``          a release names a live MSHR and never comes with an
                         allocation
``a_mshr_count``         free count plus live MSHRs equals the table size
``a_part_count``         the partition counts add up to the live MSHRs
``a_tgt_free_count``     the free target count equals the free slots
``a_tgt_held``           free targets plus the list lengths of live MSHRs
                         equal the pool size
``a_wait_queued``        the MSHRs waiting to replay equal the entries of the
                         two index queues
``a_busy_has_target``    an MSHR is live exactly when its list is not empty
``a_release_streams``    an MSHR streams exactly when it is the current
                         stream's MSHR or one released with its last target
                         staged
``a_requeue_released``   a pop that is not an MSHR's last names the current
                         stream's MSHR or a released one
``a_cur_one``            the registered one-target flag of the streaming MSHR
                         matches its list length
======================== =====================================================

The order of the targets is checked by ``pbl_l2_mshr_order_check``
(``dv/l2``), which both slice testbenches and the variant I bench bind into
``pbl_l2_mshr``. It keeps a reference list per MSHR of the flits that
allocate and join commands bring, each with a sequence number of its own,
since two live targets can carry equal flits. It also keeps the targets that
T0 has taken and T4 has not yet resolved, oldest first. A pop, retry or
re-arm resolves the oldest of them, and a retry or re-arm drops the later
ones of its MSHR, as the T4 squash does. The lists' count
(``u_lists.tcount_r``) is read through the bind. The assertions restate
``a_stage_next``, ``a_stage_payload``, ``a_pop_oldest`` and the order of the
targets in flight from ``a_stream`` of ``l2_mshr:prove``. The table lists
them.

======================== =====================================================
assertion                what it checks
======================== =====================================================
``a_stage_next``         a target taken by T0 carries the header and payload
                         of the first target of its MSHR's list that is not
                         already in flight
``a_stage_listed``       that target is held in the list
``a_stream_oldest``      every pop, retry and re-arm names the MSHR of the
                         oldest target in flight
``a_pop_oldest``         a pop removes the head of its MSHR's list, and that
                         head is the oldest target in flight
``a_pop_payload``        the flit of a pop at T4 equals the head of the list
``a_list_length``        the list of a live MSHR is as long as its count, and
                         the list of a free MSHR is empty
``a_list_room``,         the checker's own bounds, NUM_TGT targets per list
``a_flight_room``        and 8 targets in flight, are never exceeded
======================== =====================================================

4.10 Host-coherent tag errors
-----------------------------

The variant I bench (``dv/l2i``) binds ``pbl_l2_tag_inject`` as the slice
bench does.

=================== ===========================================================
test                what it checks
=================== ===========================================================
``tag_err_hc``      Three host-coherent lines, each with one sector load
                    waiting 300 cycles for its ReadOnce, get two flipped tag
                    bits in their pending entry. ``o_evt.tag_uncorr`` must
                    pulse once, and the rebuilt entry must keep ``hc``. The
                    host then writes the sector, a system acquire is answered,
                    and a second load must return the host's data.
=================== ===========================================================

4.11 Widened fetch
------------------

These tests fix the memory or host latency and keep every handshake of the
memory port, the system port and the response port ready, so that the
replay bounds of the slice specification apply. The testbench measures L,
the latency from the AR handshake to the first R beat, on the first read of
each line. The table gives the bounds that the tests apply.

=============== ======================= =======================================
name            bound                   counted from
=============== ======================= =======================================
``FILL_BOUND``  32 cycles               the last R beat of the MSHR's reads,
                                        for an MSHR with at most four
                                        one-sector loads
``JOIN_BOUND``  L + 64 cycles           the arrival of the first of four loads
                                        a cycle apart, and in the other tests
                                        the arrival of the last load that
                                        joins the fetch
``ISSUE_BOUND`` 16 cycles               the first read of the line, for every
                                        read of the four-load case
=============== ======================= =======================================

The specification states the L + 64 bound for four loads a cycle apart
only. The tests count it from the last joining load elsewhere, because a
load that widens the fetch adds one read and no round trip.

The tests in the table run on the 64-set build (``dv/l2``) and on the
variant I build (``dv/l2i``).

========================== ====================================================
test                       what it checks
========================== ====================================================
``widen_four``             Four sources of partition 0 load the four sectors
                           of one missing line a cycle apart at 400 cycles,
                           six times, with the sector order rotated and
                           reversed. Each sector is read exactly once, the
                           reads are issued within 16 cycles of the first,
                           and every answer meets ``FILL_BOUND`` and
                           ``JOIN_BOUND``.
``widen_same_sector_dr25`` Misses of partition 1 arrive every 3 to 6 cycles
                           throughout. A load of one sector misses at 300
                           cycles, and 20 to 119 cycles later two loads of
                           another sector arrive in one cycle on two lanes, a
                           cycle apart, or back to back from one source, 12
                           times. The new sector is read once and all three
                           loads meet both bounds. Then 160 loads of other
                           lines and reloads of the 12 lines are checked by
                           the reference model.
``widen_last_beat_dr25``   At 200 cycles, a load of sectors 0 and 1, or of
                           sector 0, misses, and a load of sector 2 or 3
                           follows it at one of 24 offsets, from 14 cycles
                           before to 9 cycles after the time at which a lone
                           miss gets its last R beat (48 trials). Whether the
                           widening is granted or refused, no sector is read
                           twice, the second load is answered within two
                           fetches (2 x ``JOIN_BOUND``), the one-sector loads
                           meet ``FILL_BOUND``, and the memory model is idle
                           before the next trial.
``widen_read_err_dr27``    Sector 2 or 3 of a line returns SLVERR. A load of
                           clean sectors misses, and a load that includes the
                           failed sector joins 30 cycles later, four times
                           with one- and two-sector loads. The first load gets
                           its data without error, and the second gets
                           ``ERR_DATA`` and zero data on the failed sector
                           alone. ``o_evt.mem_rd_err`` pulses and both loads
                           meet the bounds. With the fault removed, the clean
                           sectors hit and the failed sector is read again.
``widen_dr22``             As ``dr22_victim`` (500 cycles, two ways) on a
                           widened fetch: a load of line A, a widening load of
                           another sector of A and a partial store to A, then
                           two flipped bits in A's pending tag entry, a
                           partial store to line B of the set, a load of a
                           third sector of A and a load of line C. B avoids
                           A's way and is written back once, A is rebuilt in
                           its own way, and no sector of A is read twice. The
                           two loads before the loss meet ``JOIN_BOUND``. The
                           load after it cannot widen and is answered within
                           two fetches. Memory holds every stored byte after
                           the flush.
``widen_acq``              Variant I at 300 cycles of host latency. A
                           host-coherent load of one sector misses and a load
                           of a second sector widens its fetch with a second
                           ReadOnce. The host then rewrites the line, a
                           ``TOKEN_SYS_ACQ`` follows, and loads of the first
                           sector and of a third sector come after the token,
                           four times. The loads before the token return the
                           data of their ReadOnces within both bounds. The
                           loads after it return the host's new data within
                           two fetches, a ReadOnce of the line is issued after
                           the token, and the token is answered.
``acq_loop_dr26``          Variant I at 300 cycles of host latency. Source 0
                           sends a ``TOKEN_SYS_ACQ`` every 20 to 44 cycles
                           while sources 1 to 3 send eight one-sector loads of
                           one missing host-coherent line, 30 to 89 cycles
                           apart, three times (DR-26). Every load returns the
                           host's data within two fetches of its arrival, and
                           every token is answered.
``maint_wait_acq``         Variant I. A host-coherent line with its ReadOnce
                           outstanding has load targets of different sector
                           masks and write-through stores, and a clean or
                           clean-invalidate by partition or by range selects
                           it, with ``TOKEN_SYS_ACQ`` before and during the
                           walk's wait, eight rounds. Every request and token
                           is answered and the command ends within 5,000
                           cycles, and every loaded byte is legal.
``tag_err_wait_acq``       Variant I. A host-coherent line has its first
                           ReadOnce out for 300 cycles, with load targets of
                           different sector masks and write-through stores of
                           every source, and two bits of its pending tag entry
                           flip. A clean or clean-invalidate then starts, 12
                           rounds, by partition, by a range around the line,
                           by a range that leaves it out, by ``hc``, by a way
                           mask and by a bucket, the last two with the line's
                           way or bucket chosen or left out at random. The
                           walk must be held at the set in every round,
                           because a way whose entry was lost holds it
                           whatever the selection. ``TOKEN_SYS_ACQ`` arrive
                           before the command in half of the rounds and while
                           the walk is held in all of them, and the host
                           rewrites its words of the line during the hold.
                           Every request and token is answered without error,
                           the command ends and ``o_evt.tag_uncorr`` pulses
                           once, within the first ReadOnce plus two round
                           trips of 150 cycles per request plus three passes
                           over the sets at 32 cycles a set. Every loaded byte
                           is legal, and the load after the held token returns
                           the host's words.
``reset_one_cycle_hc``     Variant I. One-cycle resets under backpressure,
                           each meeting a held handshake, then traffic checked.
========================== ====================================================

5. Atomic vectors
=================

``dv/tests/cases/amo_fp_vectors.txt`` holds 489 vectors, one per line as
operation, old value, operand and result in hexadecimal. It is written by
``dv/tests/cases/gen_amo_vectors.py`` with the softfloatpy package, round to
nearest even, and the file header names the command. A NaN result is
replaced by the canonical quiet NaN (``0x7FC00000`` for fp32, ``0x7E00`` per
fp16 lane). The vectors cover signed zeros, denormals, the smallest normals,
the largest finite values, infinities, quiet and signalling NaNs, ties,
overflow, exact cancellation and 80 random pairs of each format.

6. Results
==========

The last run before the target order checker was ``python3 dv/run.py l2
l2i --cores 2`` (seed 1) on the RTL with the split tag pipeline, the MSHR
assertions and the rebuilt ``hc`` bit:
59 of 59 pass (47 of ``tests.txt``, 1 of ``tests_s256.txt`` and 11 of
``dv/l2i/tests.txt``). ``replay_burst_dr20`` measured 28 cycles from the fill
completion to the last answer. ``tag_err_hc`` fails on the RTL before the
``hc`` fix ("rebuilt without its hc bit"). Seeds other than 1 were not run on
this RTL.

With ``pbl_l2_mshr_order_check`` bound in, ``python3 dv/run.py l2 l2i
--cores 2`` (seed 1) passes 63 of 63 (50 of ``tests.txt`` and 13 of
``dv/l2i/tests.txt``), with 423 CPU seconds of builds and 1,265 of tests.
``tests_s256.txt`` is a long list. Its one test, ``rand_s256``, was run
alone with the checker (``python3 dv/run.py l2 --long`` in a copy of the
repository whose ``tests.txt`` was emptied) and passes, with 194 CPU seconds
of build and 37 of test.

The checker was run against one-line faults in a copy of
``pbl_l2_mshr_lists``, on ``merge_miss``, ``partial_merge``,
``replay_dr17``, ``replay_mix``, ``rand_mix`` and ``rand_hot`` (seed 1).
Every test fails on every fault. The table gives the first assertion that
fails.

============================================= ================================
fault                                         first failing assertion
============================================= ================================
the stream pointer reloads the target just    ``a_stage_next`` in all six
staged (``cur_ptr_r <= load_ptr``)
a pop frees the tail slot of its list in      ``a_tgt_free_count`` of
place of the head slot                        ``pbl_l2_mshr_lists`` in all six
a pop moves the head pointer two targets on   ``a_stage_next`` in
                                              ``replay_mix``,
                                              ``a_tgt_free_count`` in the
                                              other five
============================================= ================================

Where ``a_tgt_free_count`` fails first, it fails again in every later cycle,
so it was not determined whether the checker alone would catch those faults.

An earlier run by hand, with Verilator 5.052, the flags of ``dv/run.py``, the
generated C++ compiled at ``-O0``, four simulations at a time and
``+verilator+rand+reset+2``, gave the outcome in the table.

=========================== ========= ============ ===============================
run                         seeds     tests        outcome
=========================== ========= ============ ===============================
``tests.txt``, 64 sets      1 to 3    44 per seed  43 of 44 pass per seed;
                                                   ``replay_burst_dr20`` failed
                                                   (43 cycles against 40;
                                                   28 in the last run);
                                                   ``maint_reset``,
                                                   added last, ran on seeds 1
                                                   to 3 and the full list again
                                                   on seed 1 (44 of 45)
``tests_s256.txt``          1 and 2   1 per seed   2 of 2 pass
Widened mixes and races     3 to 13   76 runs      76 passed on the RTL before
                                                   the maintenance engine and
                                                   target streaming; not rerun
=========================== ========= ============ ===============================

Mutant M27 of the mutant table (``ecc_bad`` computed with ``&&`` in
``pbl_l2_tag_decide``) was applied by hand to a copy of the RTL and run once:
``tag_ecc_single`` fails on it (assertion ``a_tags_unique``, because the
uncorrected entry misses and the line is placed twice) and
``tag_ecc_double`` fails on the missing ``o_evt.tag_uncorr`` pulse.
In the same way, ``bucket_queued`` fails on a copy of the slice whose
``o_bucket_busy`` leaves out the bank-queue epochs (seeds 1 and 2).

An earlier build of the front end stopped with one allocatable way per
partition: a request waiting for that way was never answered after the fill
in the way completed. ``rand_one_way`` and ``case1_evict_reload`` with seed
12 found it, and both pass since the fix.

The widened mixes were ``rand_mix``, ``rand_mix_amo``, ``rand_hot``,
``rand_parts`` and ``rand_tight``, together with ``reset_mid`` and the
directed race tests, with plusargs that force one or two sets, one or two
ways per partition, quotas of 1 to 3, up to 6,000 requests, atomics up to
45 %, stores up to 80 %, B latency up to 400 cycles, and no random gaps or up
to 70 % response backpressure.

The checkers were tested against faults placed in a copy of the testbench
(not committed), each of which must make a test fail. The table lists them.

==================================================== ===========================
fault                                                first failing check
==================================================== ===========================
one bit of every memory read flipped                 ``line_miss`` and
                                                     ``rand_mix``, load data
write data never reaches the memory image            ``evict_partial`` memory
                                                     check, ``rand_mix`` load
one flit in 30 reaches the slice 3 cycles after      ``rand_mix``,
the flits of its source that follow it               ``rand_mix_amo``,
                                                     ``rand_tight``,
                                                     ``partial_merge``, load
                                                     data
==================================================== ===========================

The widened-fetch tests of section 4.11 and the changed memory and host
models were run with ``python3 dv/run.py l2 l2i --cores 2`` (seed 1). On the
RTL before the widened fetch, every earlier test of both lists passes with
the new models. ``widen_last_beat_dr25`` passes there too, because that RTL
never widens, and the six other new tests fail as the table shows.

=========================== ===================================================
test                        failure on the RTL before the widened fetch
=========================== ===================================================
``widen_four``              the four reads are issued over 1,251 cycles, and
                            the last answer comes 1,679 cycles after the
                            first arrival (one round trip per sector)
``widen_same_sector_dr25``  the first load of the new sector is answered 260
                            cycles after its bound
``widen_read_err_dr27``     the load of the failed sector is answered 246
                            cycles after its bound
``widen_dr22``              the widening load of line A is answered 462
                            cycles after its bound
``widen_acq``               no second ReadOnce follows the load that joins
                            the fetch
``acq_loop_dr26``           the first load of the first round is not answered
                            within two fetches
=========================== ===================================================

On the RTL with the widened fetch, with coverage (``--coverage``), 68 of 70
tests pass. The two failures are ``acq_loop_dr26``, listed as known, and
``dr22_hc``, whose setup relied on a second ReadOnce after the first fill.
That test now sends its load without ``hc`` after the first load is
answered, so that it allocates on the present line as before, and
``python3 dv/run.py l2i --cores 2`` then passes 14 tests with
``acq_loop_dr26`` failing as known. The system-port benches of ``dv/sysi``,
which use the same memory and host models, pass 8 of 8 on that RTL
(``python3 dv/run.py sysi --cores 2``). The table
gives the measured times of the new tests against their bounds. L comes
out one cycle longer than the latency set in the memory or host model, as
``widen_four`` and ``widen_acq`` print it.

=========================== ===================================================
test                        worst measured time
=========================== ===================================================
``widen_four``              L + 38 after the first arrival (bound L + 64), 25
                            after the last R beat (bound 32), reads over 7
                            cycles (bound 16)
``widen_same_sector_dr25``  L + 32 after the last arrival, 24 after the last R
                            beat
``widen_last_beat_dr25``    23 after the last R beat for one-sector loads, and
                            236 from arrival to answer for the second load
``widen_read_err_dr27``     L + 32 after the last arrival, 19 after the last R
                            beat
``widen_dr22``              L + 34 after the widening load, and 1,053 for the
                            load after the loss (bound 2 (L + 64) = 1,130)
``widen_acq``               all four rounds within both bounds, token answered
                            312 cycles after it was sent
=========================== ===================================================

``replay_burst_dr20`` measured 29 cycles against 40. In
``widen_last_beat_dr25`` the second load arrived from 12 cycles before to 11
cycles after the first R beat of its line. The cover points of the widened
fetch were all hit in these lists: ``c_widen_granted``, ``c_widen_twice`` and
``c_four_reads`` by ``widen_four``, ``c_widen_refused_fill`` (twice) and
``c_widen_beside_beat`` (once) by ``widen_last_beat_dr25``, and
``c_mark_early_answer`` and ``c_mark_late_rearm`` by ``widen_acq``, besides
the random tests.

``acq_loop_dr26`` fails on seeds 1 to 4 and passes on seed 5. On seed 1, in
the third round, a load of sector 1 joins while the first ReadOnce of the
line is marked. The MSHR re-arms with a ReadOnce of the whole line, and the
next token marks that read while the load is in the list. The load is not
answered from that read, and a third ReadOnce is sent instead, so the load
is not answered within two fetches. In a copy of the testbench with the
bound lifted (not committed), that load was answered from the third
ReadOnce 772 cycles after its arrival, against a bound of 730, and on seed
3 a load of the first round took 773 cycles. The six other new tests pass on seeds
2 to 5 as well, run one at a time on the same build.

7. Known issues
===============

``acq_loop_dr26`` fails on the RTL with the widened fetch (section 6). A
load that joined before the token that marks a re-armed ReadOnce is not
answered from that read.

Not covered: the ``part`` field of hit and miss events. The variant I
behaviour of host-coherent lines is tested by ``dv/l2i`` and described in
Variant I System Port, except ``tag_err_hc`` (section 4.10).
