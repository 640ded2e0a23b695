==========================
L2 Slice Front End
==========================

1. Design
=========

An L2 slice holds 16 ways of SLICE_SETS sets (256 in the full build, 64 in
the reduced build) of 128 B lines, each line split into four 32 B sectors.
The front end of a slice receives request flits from the crossbar into one
queue per partition, runs every request through a five-stage tag pipeline
(T0 to T4) at up to one operation per cycle, and keeps 96 MSHRs for lines
with a memory read outstanding. T4 drives the back end (data banks,
write-back buffer, pending-write table and memory port), which is specified
in the L2 slice back-end section.

The modules are listed below, with the order in which they are compiled.

======================== =====================================================
module                   contents
======================== =====================================================
``pbl_l2_tag_pkg``       types shared by the front-end modules
``pbl_l2_inq``           partition queues and payload RAM
``pbl_l2_tag_lookup``    T2 tag check, compare and victim select
``pbl_l2_tag_decide``    T3 decision
``pbl_l2_tag_park``      park state and wake conditions of the queues
``pbl_l2_tag_walk``      system acquire walk and token queue (variant I)
``pbl_l2_tag``           stage registers, T0 select, tag RAM, T4 actions
``pbl_l2_mshr``          MSHRs, target pool, replay source, memory reads
``pbl_l2_slice``         wrapper with the back end and the bucket counters
======================== =====================================================

2. Parameters and sizes
=======================

The table gives the sizes that a testbench can observe.

==================== ========== ================================================
name                 value      meaning
==================== ========== ================================================
SLICE_SETS           256 or 64  sets per slice (set index ``line[SET_W-1:0]``)
L2_WAYS              16         ways per set
NUM_PART             8          partition queues
PARTQ_DEPTH          16         entries per partition queue
SLICE_LANES          2          flits accepted per cycle
L2_MSHRS             96         MSHRs per slice
target pool          128        requests waiting on MSHRs, shared by all MSHRs
SLICE_ID             0 to 15    written into every response flit
==================== ========== ================================================

3. Ports
========

The slice ports are listed below. Memory-port signals are driven by the back
end and follow AXI4.

==================== ====== ====================================================
port                 dir    description
==================== ====== ====================================================
``i_req_valid[l]``   in     flit on lane ``l`` this cycle
``i_req_flit[l]``    in     request flit (``xreq_flit_t``)
``o_req_credit[p]``  out    one-cycle pulse per entry popped from queue ``p``
``o_rsp_valid``      out    response flit valid
``o_rsp_flit``       out    response flit (``xrsp_flit_t``)
``i_rsp_ready``      in     crossbar accepts the response flit
``o_mem_*, i_mem_*`` --     AXI4 256-bit memory master
``i_way_mask[p]``    in     ways partition ``p`` may allocate into
``i_quota[p]``       in     MSHRs partition ``p`` may hold
``i_frozen_ways``    in     ways no partition may allocate into
``o_init_done``      out    tag array initialised, pipeline running
``o_evt``            out    one-cycle event record (section 11)
``o_bucket_busy[b]`` out    the slice holds work of bucket ``b``
``o_drain_seen``     out    one-cycle pulse when a drain token reaches T4
==================== ====== ====================================================

4. Partition queues
===================

A flit is written into the queue selected by its ``hdr.part`` field in the
cycle it arrives. When both lanes carry flits for one queue in the same
cycle, the flit on lane 0 is placed ahead of the other. Headers are kept in
flops and the 32 B payloads in two 1R1W RAMs, one per lane, so two payloads
can be written in every cycle.

The crossbar holds PARTQ_DEPTH credits per queue and sends only with a
credit, so a queue never overflows. A queue entry is removed only when its
request acts in T4: it is answered, it joins an MSHR target list, or it
allocates an MSHR. Each removal pulses ``o_req_credit`` for that queue for
one cycle, and at most one queue is popped per cycle. A credit can
therefore return before the request is answered.

Requests of one queue enter T0 in queue order. Several requests of a queue
can be in T0 to T3 at once, and entries are removed only in T4, in order.

5. Tag pipeline
===============

Every operation passes the five stages in the table below, one stage per
cycle.

===== =========================================================================
stage work
===== =========================================================================
T0    select one operation: MSHR fill completions and target replays first,
      then the partition queues round-robin over queues that are not paused,
      taking turns with the system acquire walk in variant I
T1    tag RAM read of the set, MSHR line lookup, pending-write lookup (port 0)
T2    SECDED check of the 16 entries, raw tag compare, pseudo-LRU victim within
      the partition's way mask minus frozen ways and ways with a fill pending
T3    decide: hit, join, allocate, park or replay; pending-write lookup
      (port 1) and MSHR lookup repeated with the results of T4
T4    act: tag and LRU write, bank commands, write-back allocation, direct
      response, MSHR command, queue pop
===== =========================================================================

T0 issues nothing while ``o_init_done`` is low, while any ``o_bank_afull``
bit is set or while ``o_drsp_afull`` is set. An operation whose set equals
the set of the operation issued in the previous cycle waits one cycle in T0,
and another queue may issue in its place. Tokens do not access a set and are
exempt from this rule.

Tag state reaches T3 from the newest of the operation in T4, the write
retired in the previous cycle, the write retired two cycles earlier and the
RAM. Because of the same-set rule the operation in T4 never shares the set
of the operation in T3, so the forwarding is done at the T2 input, from the
operation then in T4 and the write retired in the previous cycle. A read of
the set being written in the same cycle is replaced entirely by the
forwarded row.

6. Line state
=============

Each way of a set has one tag entry, protected by its own SECDED code. The
entry fields are given below.

=========== ====== ===========================================================
field       bits   meaning
=========== ====== ===========================================================
``tag``     27     line address above the set index, zero-extended
``hc``      1      host-coherent attribute of the allocating request
``lv``      1      the way holds a line
``pend``    1      an MSHR owns the way; it is never chosen as a victim
``valid``   4      per sector: every byte of the sector is valid
``dirty``   4      per sector: the bank holds a byte-dirty mask for it
=========== ====== ===========================================================

The tag RAM (``u_tag.u_tag_ram`` inside the slice, a ``pbl_sram_2p`` with
one row per set) holds way ``w`` of a row in bits ``[45*w+44 : 45*w]``, as
the 38-bit entry (fields in the order of the table, ``tag`` highest) in the
low bits and its 7 check bits above it. A testbench can inject tag errors by
inverting bits of this array.

A sector is valid when its ``valid`` bit is set, partial when only ``dirty``
is set (its dirty bytes are the only valid bytes), and invalid otherwise. A
load of a sector that is not valid misses. A store never needs a fill: it
sets dirty bytes in the bank and makes the sector valid only when it writes
all 32 bytes. The pseudo-LRU state is a 15-bit tree per set, kept in flops.

7. Decisions
============

T3 chooses one action per operation. For a request from a partition queue
the rows below are tried in order.

===================================== =========================================
condition                             action in T4
===================================== =========================================
tag entry error in the set            correct or invalidate entries, replay
line has a live MSHR                  join its target list (park if the target
                                      pool is full)
line hit, every needed sector valid   bank command per sector, answer
line hit, load or atomic needs a      allocate an MSHR on the hit way, fetch
sector that is not valid              the missing sectors
line absent                           allocate the victim way; a load or
                                      atomic also allocates an MSHR; a store
                                      writes its sector at once
===================================== =========================================

A store writes its sector with ``BANK_WRITE`` and is answered by the bank
with ``XRSP_ACK``. A load gets one ``BANK_READ`` per requested sector, each
answered with one ``XRSP_DATA`` flit. An atomic gets one ``BANK_ATOMIC``
once its sector is valid. In variant D a ``TOKEN_SYS_ACQ`` token is
answered with one ``XRSP_TOKEN`` flit when it reaches T4 (variant I is
described in section 12). A ``TOKEN_DRAIN`` token pulses ``o_drain_seen``
and is not answered.

When a new line is allocated, a dirty victim gets a write-back entry and one
``BANK_EVICT`` per dirty sector in the same cycle. A store whose own sector
is among the dirty sectors of its victim allocates the line in one pass and
writes it in a second pass, because the eviction uses that bank in the
first.

8. MSHRs and target lists
=========================

An MSHR holds a line address, the way it owns, the allocating partition, the
sectors being fetched, the sectors arrived, the sectors that came back with
an error, and an ordered list of the requests waiting on the line. The
request that allocates an MSHR is the first entry of its list. Every later
request to the line, whatever its kind, joins the end of the list while the
MSHR is live, and the sectors of the line are not touched until the list
has been replayed.

The MSHR sends one memory read with the sectors to fetch (requested and not
valid) and, in ``dirty_mask``, those of them that hold dirty bytes. The back
end pulses ``o_fill`` once per sector. When every fetched sector has
arrived, a fill completion passes through the pipeline and sets the valid
bits of the sectors that arrived without error. The waiting requests then
replay through T0 in list order, one at a time per MSHR, and act on the
owned way. A replayed load that needs a sector that is still not valid and
did not fail makes the same MSHR fetch again and waits at the head of its
list. The MSHR is freed when its last request has acted, and the way is
released for replacement in the same cycle.

A partition holds at most ``i_quota[p]`` MSHRs, counted from allocation to
release, whichever partitions the waiting requests belong to.

9. Parking and replay
=====================

A queue request that cannot act parks: its entry stays at the head of its
queue, the queue pauses, and the other queues go on. Younger requests of
the same queue in T0 to T3 are squashed and reissued after the parked one,
in order. The reasons and the events that resume the queue are listed
below.

============================== =================================================
reason                         the queue resumes when
============================== =================================================
partition at quota             the partition holds fewer MSHRs than its quota
no free MSHR                   an MSHR is free
target pool full               a target entry is free
write-back buffer full         ``o_wb_free_cnt`` of the back end is not zero
no allocatable way             an MSHR is freed or the way masks change
pending write to the line      the back end ends any pending write
============================== =================================================

The write-back check counts an allocation made in T4 in the same cycle, and
the pending-write check covers the line evicted by the operation in T4. The
pending-write lookup made in T3 decides alone, because a pending write can
end between T1 and T3. A
request that finds a tag error, or a store that allocates in two passes,
replays in the same way without pausing its queue. MSHR replays never park.

10. Ordering guarantees
=======================

The following properties hold at the slice ports and can be checked by a
testbench.

1. For every line there is one order of the requests that change or read
   it, and it keeps the arrival order of the flits of each source. Every
   load and atomic returns the bytes given by that order.
2. A flit on lane 0 is ahead of a flit on lane 1 that arrives in the same
   cycle from the same source.
3. Every load flit gets one ``XRSP_DATA`` flit per requested sector, every
   store flit one ``XRSP_ACK``, every atomic flit one ``XRSP_ATOMIC``, and
   every ``TOKEN_SYS_ACQ`` flit one ``XRSP_TOKEN``. Responses of different
   requests, and the data flits of one load, may leave in any order.
4. A token reaches T4 only after every earlier flit of its source at this
   slice has been popped, that is answered or placed on a target list.
5. No memory read of a line is issued while a write-back of that line is
   in the write-back buffer or waiting for its B response.
6. No two ways of a set hold the same line, and a new line is placed only in
   a way of the requesting partition's mask that is not frozen and has no
   fill pending.
7. A read of a sector is sent to memory only for a request that needs it. A
   sector that returned with an error is not fetched again for the requests
   already waiting on that MSHR.

11. Errors and events
=====================

A fill sector that returns with an error stays not valid. Each waiting load
gets ``XRSP_DATA`` with ``err = ERR_DATA`` and zero data for every failed
sector it asked for, and normal data for the others. A waiting atomic on a
failed sector gets ``XRSP_ATOMIC`` with ``ERR_DATA`` and memory is not
changed. A waiting store writes its bytes as usual. A later request that
finds the sector not valid fetches it again.

A correctable tag entry error is written back corrected and the operation
replays, so the hit path does not wait for correction. Every entry of the
set with an uncorrectable error is invalidated (its dirty data is lost) and
the operation replays. A way owned by an MSHR stays out of victim selection
even when its entry is lost, and the MSHR rewrites the entry when its fill
completes. The fields of ``o_evt`` driven by the front end are
listed below. The others come from the back end.

==================== ===========================================================
field                meaning
==================== ===========================================================
``tag_corr``         a tag entry error was corrected
``tag_uncorr``       an uncorrectable tag entry was invalidated
``ecc_addr``         byte address from the failing entry's raw tag and the set
                     (taken from the back end when it reports a data error in
                     the same cycle)
``ecc_syndrome``     syndrome of the failing entry
``hit``, ``miss``    a queue request acted in T4 as a hit or as a miss
``part``             partition of that request
==================== ===========================================================

A request counts once, when its queue entry is popped. It is a hit when its
line and every needed sector were present, and a miss when it allocated a
line or an MSHR or joined a target list. Tokens are not counted.

``o_bucket_busy[b]`` is set while the back end holds a write-back entry or
pending write of bucket ``b``, or while the front end holds a request of
bucket ``b``: from its arrival in a queue until T4 issues its last bank
command or direct response, including time on a target list. Tokens are not
counted.

12. System acquire in variant I
===============================

In variant I a ``TOKEN_SYS_ACQ`` token that reaches T4 is popped from its
queue and held in a token queue of 16 entries (a token that finds it full
replays). A walk then sends one operation per set through T0, taking turns
with the partition queues. In every set it invalidates the host-coherent
lines (``hc`` set) that have no fill pending, and a line with dirty sectors
is first written back through a write-back entry and ``BANK_EVICT``
commands, one line per pass over the set. When the walk has passed the last
set, every token that was queued before the walk began is answered with one
``XRSP_TOKEN`` flit, oldest first. Tokens queued during a walk are answered
after the next walk. The answer therefore follows every write-back of a
host-coherent line that the slice held when the token reached T4.

A host-coherent line with a fill pending is skipped by the walk, and its
data is installed when the fill returns.

13. Reset and initialisation
============================

The slice has one synchronous active-low reset, ``i_rst_n``. After reset
the tag array is cleared by a walk that writes one set per cycle, and
``o_init_done`` rises SLICE_SETS cycles after ``i_rst_n`` is released. The
LRU state, queues, MSHRs and park state are cleared by reset. Flits arriving
during the walk are queued, but no queue entry is popped and no credit is
returned until ``o_init_done`` is high. A flit may arrive in the first cycle
after reset ends.

14. Limitations
===============

The write-through handling of host-coherent lines in variant I, with stores
acknowledged only at the host's B response, is not built. Host-coherent
lines are therefore written back like other lines, and the system acquire
walk writes back the dirty ones.
