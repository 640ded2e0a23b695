==============================
Variant I System Port
==============================

1. Design
=========

In ``pbl_top_i`` lines with the host-coherent attribute (``hc``) are backed
by host memory through one ACE5-Lite 256-bit master. Every slice has its own
system-port engine (``pbl_l2_sys``, in the slice back end) that turns
host-coherent misses, stores and atomics into ACE5-Lite transactions with
local IDs. The block master (``pbl_sys_i``, in the top) merges the slices'
channels onto the external port and prefixes each ID with the slice number.
The port contract (transactions, attributes, IDs, ordering and outcomes) is
given in :doc:`interface` section 5.6. This document describes how the
design meets it.

The rules that the slice follows for host-coherent lines are these:

* a line is backed by the system port when the request that reaches it has
  ``hc`` set, and by the memory port otherwise;
* a read miss fetches the missing sectors with one ReadOnce, which returns
  through the fill path of the memory port, and a load that joins the
  pending fill sends its own ReadOnce for the sectors it adds, so up to four
  ReadOnce of disjoint sectors of one line can be outstanding;
* a store is written through, and its acknowledge leaves only after the B
  response, so a host-coherent line is never dirty in L2;
* an atomic is performed by the host after the slice has dropped its copy of
  the sector, whatever the atomic's scope;
* every one of these holds an MSHR on the line until the host answers, and
  later requests to the line wait in the MSHR's target list. A write-through
  or atomic is sent when it replays, after the fill of the line has
  completed, so it is never beside another transaction of its line.

The modules are listed below.

=====================  ==================================================
Module                 Function
=====================  ==================================================
``pbl_sys_i``          Block master: AR and AW arbitration, W order, ID
                       prefix, response routing
``pbl_l2_sys``         Slice engine: slots, issue, responses, fp add loop
``pbl_l2_back``        Routes hc reads, fill beats and completions
``pbl_l2_mshr``        Marks write-through, atomic and poisoned MSHRs
``pbl_l2_tag_decide``  Host-coherent decisions at T3
=====================  ==================================================

2. Block Master
===============

2.1 Ports
---------

The slice side of ``pbl_sys_i`` has one set of channels per slice, with the
package types ``sys_ax_t``, ``mem_w_t``, ``sys_b_t`` and ``sys_r_t``. The
external side is the ``o_sys_*`` / ``i_sys_*`` port of ``pbl_top_i``.

==========================  =====  =========================================
Port                        Dir    Description
==========================  =====  =========================================
``i_slc_arvalid[s]``,       in     Read address of slice ``s``, local ID
``i_slc_ar[s]``
``o_slc_arready[s]``        out    Read address taken
``i_slc_awvalid[s]``,       in     Write address of slice ``s``
``i_slc_aw[s]``
``o_slc_awready[s]``        out    Write address taken
``i_slc_wvalid[s]``,        in     Write data of slice ``s``
``i_slc_w[s]``
``o_slc_wready[s]``         out    Write data taken
``o_slc_bvalid[s]``,        out    Write response routed to slice ``s``
``o_slc_b[s]``
``i_slc_bready[s]``         in     Slice takes the write response
``o_slc_rvalid[s]``,        out    Read data routed to slice ``s``
``o_slc_r[s]``
``i_slc_rready[s]``         in     Slice takes the read beat
==========================  =====  =========================================

2.2 Operation
-------------

AR and AW each have a round-robin arbiter over the slices and a two-entry
output buffer, so the external valid signals come from flops. A slice whose
request is taken gets its ready in the same cycle, and the arbiter then moves
past it. The external ID is ``{slice, local ID}``.

Each AW handshake also pushes the slice number into a 16-entry AW-order queue.
W beats are taken only from the slice at the head of that queue, through a
two-entry buffer, and the queue is popped on the beat with WLAST. AW is not
taken while the queue is full. W beats of a burst can reach the port before
its AW, which AXI allows.

R and B are not buffered. ``RID[7:4]`` and ``BID[7:4]`` select the slice, and
the external ready is that slice's ready. The slice engines keep BREADY and
RREADY high outside reset, because each reserves the return space of a
transaction when it issues it (section 3.3). The assertion ``a_r_never_waits``
checks that the external RREADY is high whenever RVALID is, so a slice that
breaks the rule stops the test that meets it.

The constant attributes are listed below.

===================  ========  ==============================================
Signal               Value     Reason
===================  ========  ==============================================
``AxDOMAIN``         ``01``    Inner shareable: host caches are snooped
``AxCACHE``          ``1111``  Write-back, allocate: required for a shareable
                               ReadOnce or WriteUnique
``AxPROT``           ``010``   Unprivileged, non-secure, data
``AxLOCK``           0         No exclusive accesses
===================  ========  ==============================================

3. Slice Engine
===============

3.1 Slots and Issue
-------------------

``pbl_l2_sys`` keeps 16 slots, one per local ID, so up to 16 transactions of
a slice are in flight. A slot is taken at issue and freed when the
transaction has completed, so a local ID is never reused while it is
outstanding. A ReadOnce slot is freed when its last beat has left the return
rows for the fill path. Slot state is held in flops (about 3,600 bits), and
each slot owns four rows of the return RAM (section 3.3).

Three sources compete for the issue stage, one per cycle:

1. a compare retry of the fp add loop, which keeps its slot;
2. an operation from T4, a write-through or atomic, named by its MSHR index
   in a 96-entry queue, with the request flit in a 96-row payload RAM;
3. a host-coherent read from the MSHRs (``mem_rd_t`` with ``o_mrd_hc``).

Operations and reads take turns when both wait. The issue stage reads the
payload RAM, and the next stage builds the transaction into four-entry AR,
AW and W buffers whose room is checked at issue. T4 can push an operation in
any cycle, because an MSHR has at most one operation queued.

3.2 Transactions
----------------

The table gives the transaction built for each kind of request.

==================  ======================  ==================================
Request             Transaction             Fields
==================  ======================  ==================================
hc read miss        ReadOnce                INCR, 32 B beats, lowest to
                                            highest fetched sector
hc store            WriteUniqueFull or      one beat, ``WSTRB`` = byte mask;
                    WriteUniquePtl          Full only when all 32 are set
int atomic          AtomicLoad, AtomicSwap  one beat at the word's lanes;
                                            AND sends ``~operand`` as CLR
CAS                 AtomicCompare           twice the operand size; compare
                                            value on the word's lanes, swap
                                            value on the other half
fp32, fp16x2 add    ReadOnce of 4 bytes,    the add runs in the engine's own
                    then AtomicCompare      binary32 and two binary16 adders
==================  ======================  ==================================

3.3 Responses
-------------

The engine takes every R beat in the cycle it arrives. The return space of a
transaction is reserved with its slot at issue: a ReadOnce owns the slot's
four rows of the return RAM from its AR on, and an atomic owns the slot's
result registers from its AW on. Nothing that the fill path, the memory port
or the slice's responses do can therefore hold R, and the assertion
``a_r_never_waits`` states it. The table lists the return storage.

=====================  ===================================================
Storage                Contents
=====================  ===================================================
Return RAM             64 x 256 bits (``pbl_sram_2p``), row = {slot,
                       sector}, one ReadOnce beat per row
Return order queue     64 entries of slot, sector, error and last beat,
                       in R arrival order (flops)
Result registers       per slot: old value, compare value, error
=====================  ===================================================

A ReadOnce beat of a requested sector is written into its row and queued.
Beats of sectors between requested ones are dropped. The head of the order
queue is sent to the bank of its sector as a fill beat, with the MSHR, row and
line kept in the slot, and the data bank then pulses the MSHR's fill input as
for a memory fill. A memory-port beat has the fill path first: the head leaves
only in a cycle in which the memory port takes no beat, and only while the
bank has room, which keeps the two streams one beat per cycle into the banks.
When the slice's responses are backed up, the banks stop and ReadOnce beats
wait in the return RAM, and new host-coherent reads wait for a free slot at
issue, never on the R channel. A ReadOnce that widens an MSHR's fetch takes a
slot of its own, so one MSHR can have up to four ReadOnce transactions
outstanding, with disjoint sectors (assertion ``a_one_read_per_sector``). One
cycle after the last beat of a ReadOnce leaves the return rows, the engine
pulses ``o_rd_done_valid`` with the MSHR index, and the MSHR counts the read
done before the bank reports its last sector.

A write-through completes on its B response. An atomic completes when both
its R and B have arrived, in either order. A completion pulses the MSHR's
fill input for the operation's sector (with the error bit), and an atomic
also sends its ``XRSP_ATOMIC`` flit, with the old value from R, into the
slice's direct-response buffer. That buffer keeps four entries for T4, so the
engine pushes only while at most two are used and T4 is not pushing.

3.4 Floating-point Add Loop
---------------------------

AXI5 has no floating-point atomic. An fp add first reads the 32-bit word with
a ReadOnce, adds the operand in the engine (round to nearest even, canonical
NaN, as in the banks), and sends an AtomicCompare with the value read as the
compare value and the sum as the swap value. When the R data of the compare
differs from the compare value, the host changed the word in between: the
engine adds again to the value returned and sends another compare. The loop
ends when a compare succeeds, and the old value returned to the SM is the
compare value of that successful compare. An error on any R or B ends the
loop with ``ERR_DATA``.

4. Host-coherent Decisions in the Slice
=======================================

The slice decides at T3 as in :doc:`l2_slice` section 7, with the changes
below for a store or atomic with ``hc`` set (a "direct" request) in variant
I. Loads are unchanged: a host-coherent load that misses allocates an MSHR,
and the MSHR's read goes to the system port because its ``hc`` bit is set.

===========================  ================================================
Case                         Action
===========================  ================================================
line has a live MSHR         join its target list, as every request does
line present, no MSHR        allocate an MSHR on the hit way with the
                             request's sector; an atomic clears the sector's
                             valid bit
line absent                  allocate the victim way and an MSHR
replay, not yet sent         rearm the MSHR: the request is sent to the host
                             and waits for its completion
replay, store completed      ``BANK_WRITE`` with the line's valid bits and no
                             dirty bit, so only valid sectors are updated;
                             ``XRSP_ACK`` from the bank
replay, store failed         direct ``XRSP_ACK`` with ``ERR_DATA``
replay, atomic completed     pop with no response
===========================  ================================================

A direct MSHR pushes no memory read and installs nothing when it completes.
Its completion is reported to its first replay through ``mdone``, and its arrived
sectors and error bits are cleared when it pops, so the next request on the
MSHR starts clean. Because the MSHR keeps the line until the host answers,
every later request waits behind the write-through, and the store's
acknowledge reaches the SM after the host has the data, which is what makes
a GPU-scope release also a system release. The request stays counted in the
slice's per-bucket counters until it pops, and the engine also marks the
buckets of its busy write and atomic slots in ``o_bucket_busy``.

5. System Acquire
=================

A ``TOKEN_SYS_ACQ`` token is popped at T4 and queued for the walk of
:doc:`l2_slice` section 12, which drops the clean host-coherent lines and
clears the valid bits of host-coherent lines owned by an MSHR. A ReadOnce
that was in flight when the token popped may carry data older than the
acquire (the NO_FILL_WAIT counterexample in :doc:`protocol_models`), so the
token marks it. The mark stops the install and nothing else.

In the cycle the token pops, every busy MSHR of a host-coherent line that is
not sending a write-through or atomic, and is not already marked, is marked,
and the number of targets then in its list is recorded. The marked MSHR
behaves as listed below.

==================================  ============================================
Event                               Action
==================================  ============================================
fill of a marked MSHR completes     nothing is installed, the valid bits stay
                                    clear, the data stays in the bank
replay of a recorded target (one    a load is answered from the marked data,
that joined before the token)       because it was issued before the acquire
                                    completed; its failed sectors are answered
                                    ``ERR_DATA``
replay of a later target that       re-arm: one ReadOnce fetches every sector
needs a sector not valid            of the line that is neither valid nor
                                    failed, and the mark is cleared
join while marked                   never widens, because the request came
                                    after the token
another token while marked          no change, the first token's count stands
write-through or atomic sent        the mark and count stay
==================================  ============================================

The token's answer is not issued from the token queue while a marked MSHR
still waits for read data (``o_hc_wait``), and an answer already past T0
when a new mark lands waits in the direct-response buffer. Held answers
therefore never fill that buffer to its almost-full mark, which would stop
every new operation of the slice at T0 until the marked reads return. A replay already past T0 when the
token pops installs its sectors, and the walk, which reaches every set
later, clears them again. A re-armed MSHR installs only the sectors of its
new read, so sectors cleared by a walk are never revived.

A target is answered from the read in flight when it joined or, at the
latest, from the next read of its MSHR, however often other warps acquire.
The next read starts after the target joined, so a token that marks it finds
the target already recorded. Each host-coherent write-through or atomic
ahead of the target in its list clears the arrived sectors when it is sent
and can add one more read. A warp that loops on system acquires therefore
never holds back an hc load of another SM, nor a maintenance walk waiting on
the pending way (DR-26).

6. Errors
=========

The table gives the action taken for each system-port error.

==============================  ============================================
Error                           Action
==============================  ============================================
ReadOnce beat SLVERR or DECERR  sector not installed, waiting loads get
                                ``ERR_DATA``, ``mem_rd_err`` event
B error on a write-through      store answered ``ERR_DATA``, L2 copy not
                                updated, ``mem_wr_err`` event with the line
                                address
R or B error on an atomic       ``XRSP_ATOMIC`` with ``ERR_DATA``
error in the fp add loop        ``XRSP_ATOMIC`` with ``ERR_DATA``
==============================  ============================================

7. Reset
========

The block master and the engines drive every ready and every valid low in
every cycle in which ``i_rst_n`` is low, and slot, queue and buffer state is
cleared. Transactions in
flight are abandoned, so the host fabric model must be reset with the block.

8. Verification Status
======================

Two testbenches cover this unit. ``dv/sysi`` tests the block master alone with
four slice models and a fabric model that answers in random order: round-robin
fairness (no requester waits behind more than three grants), W order against
AW order, ID prefix and routing with up to 112 transactions outstanding,
backpressure on every channel except R, which the slice models take at once,
random mixes and a reset in mid-traffic (7 tests), each checking that R never
waits. The same folder holds the ``tb_slices`` bench: two variant I slices of
64 sets with their memory models behind ``pbl_sys_i`` and a host model per
slice. Its test ``shared_r`` fills one slice's fill path with memory fills and
holds its responses while its ReadOnce loads and AtomicLoad, AtomicSwap and
AtomicCompare data return, and requires the other slice's ReadOnce loads to
be answered meanwhile, R never to wait, and every value to be right. ``dv/l2i`` tests one slice in variant I against an ACE5-Lite host
model with its own memory, latency and backpressure, which executes ReadOnce,
WriteUnique and the AXI5 atomics with its own arithmetic, and a host agent
that writes host memory directly (18 tests): host-coherent reads with up to
12 ReadOnce overlapped, write-through ordering (a load behind a store waits
for its B; a second store is sent after the first B), every integer atomic at
32 and 64 bits with its ``AWATOP``, every vector of
``dv/tests/cases/amo_fp_vectors.txt`` through the fp loop, a quarter of them
with the host changing the word up to three times between read and compare,
each error response, the SYS acquire racing a ReadOnce in flight, and random
traffic from four sources with the host agent and acquires, checked against
per-source ownership of words and host-write history. Its test
``dr23_r_ready`` holds the slice's responses while memory fills, ReadOnce
loads and host atomics return, and fails on any cycle with R valid and not
ready. Both DR-23 tests fail on the engine that lowered RREADY for a full
fill path. Further tests cover tag errors on host-coherent lines, a load
that allocates on a present line after a ReadOnce (DR-22), the widened
fetch beside SYS acquires, a warp looping on SYS acquires beside
host-coherent loads, a maintenance walk and a walk held by a lost tag entry
beside SYS acquires, and a one-cycle reset. The top-level tests of
``pbl_top_i`` are written separately. The layout of ``pbl_sys_i`` at the
reduced size is given in :doc:`implementation` (section 7).
