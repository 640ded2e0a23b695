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
``pbl_l2_inq_part``      queue and head window of one partition
``pbl_l2_inq_store``     payload and header banks of the input queues
``pbl_l2_inq``           connections of the partition queues and banks only
``pbl_l2_tag_lookup``    T2 tag check, compare and victim select
``pbl_l2_tag_decide``    T3 decision
``pbl_l2_tag_park``      park state and wake conditions of the queues
``pbl_l2_maint_sel``     ways of a set chosen by a maintenance command
``pbl_l2_maint``         set walker for maintenance and system acquire, token
                         queue
``pbl_l2_tag_front``     T0 select, tag RAM, T1 and T2 stages, LRU flops,
                         T3 registers
``pbl_l2_tag_back``      T3 decision, T4 registers, row coding, T4 actions
``pbl_l2_tag``           connections of the two halves only
``pbl_l2_mshr_table``    MSHR states, free slots and counts, replay queues
                         and staging, widening, memory read queues and read
                         counts
``pbl_l2_mshr_lines``    line and way of each MSHR, owned ways of each set, lookups
``pbl_l2_mshr_lists``    target pool, target lists, stream pointer and the
                         targets recorded by a system acquire mark
``pbl_l2_mshr``          connections of the three MSHR parts only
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
==================== ========== ================================================

3. Ports
========

The slice ports are listed below. Memory-port signals are driven by the back
end and follow AXI4.

==================== ====== ====================================================
port                 dir    description
==================== ====== ====================================================
``i_slice_id``       in     slice number, written into every response flit;
                            tied to a constant, so one slice netlist serves
                            every instance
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
``i_maint_start``    in     one-cycle pulse that starts a maintenance command,
                            only while ``o_maint_busy`` is low
``i_maint_cmd``      in     ``maint_cmd_t``, sampled with ``i_maint_start``
``o_maint_busy``     out    a maintenance command runs (section 12)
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
can be written in every cycle. The payload and header RAMs are written one
cycle after the flit arrives, from a write stage, and a request that issues in
the cycle after it arrives takes its payload from the write stage.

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
      taking turns with the set walker (section 12)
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
exempt from this rule. A target replay is also exempt when the operation
ahead of it is a load replayed from the same MSHR (section 8). For the
partition queues the rule is checked one cycle early. A queue can present
two heads in the next cycle: its present head (its oldest entry after a
rewind), if it does not issue now, or the entry after it, if it does. Each
queue compares the first with the head set of every other queue, with the
set of the replay offered by the MSHRs and with the walk set, and the second
with its own head set. The replay set is taken from the MSHR stage whether or
not the replay issues. T0 registers which source it issued (one queue, the
replay or the walk), and in the next cycle this register selects one of the
registered results of each queue through an AND-OR. The compares therefore
wait neither for the replay decision nor for the T0 grant, and the T0
arbitration starts from flip-flops. The head valid bit is registered with the
grant already applied.

The way mask and the frozen ways of an operation are sampled in T1 and its
quota in T2, one cycle before the stage that uses them, so a change reaches
allocation one cycle late. An install changes the masks, the quotas and the
freeze in the same cycle, and a freeze lasts 4 cycles (:doc:`reconfig`).
An operation that samples the old mask at an install also samples the
freeze, which removes the moving ways, so it allocates only in ways that the
old and the new mask both give its partition. A quota that an install lowers
can be passed by the allocation of one operation.

Tag state reaches T3 from the newest of the operation in T4, the write
retired in the previous cycle, the write retired two cycles earlier and the
RAM. Because of the same-set rule the operation in T4 never shares the set
of the operation in T3, so the forwarding is done at the T2 input, from the
operation then in T4 and the write retired in the previous cycle. The set
compares of this forwarding are made in T1, against the operations then in
T3 and T4. A read of
the set being written in the same cycle is replaced entirely by the
forwarded row. The one exception, a replay directly behind a load replay of
its own MSHR, needs no forwarding because that load writes nothing that the
replay behind it does not write again (section 8).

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

The tag RAM (``u_tag.u_front.u_tag_ram`` inside the slice, a ``pbl_sram_2p`` with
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
line hit with a pending write-back,   park until a pending write ends
and a store, an atomic or a sector
that is not valid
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

8.1 Entries
-----------

An MSHR holds a line address, the way it owns, the allocating partition, the
line's host-coherent attribute, the sectors being fetched, the sectors
arrived, the sectors that came back with an error, the number of its reads in
flight and an ordered list of the requests waiting on the line. The attribute
is that of the allocating request for a new line and that of the tag entry
for an allocation on a present line. It does not change while the MSHR
lives, whatever the attribute of a target that fetches again, and it decides
whether the MSHR's reads go to memory or to the system port (variant I). The
request that allocates an MSHR is the first entry of its list. Every later
request to the line, whatever its kind, joins the end of the list while the
MSHR is live, and the sectors of the line are not touched until the list
has been replayed.

Each MSHR is in one of the states below.

============ ==================================================================
state        meaning
============ ==================================================================
``IDLE``     free
``FETCH``    reads outstanding or queued; widening is possible only here
``WAIT``     fetch complete, queued for replay
``STREAM``   the list is being replayed
============ ==================================================================

8.2 Fetches and widening
------------------------

An allocation fetches the sectors that its request needs and that are not
valid in the line. Each read carries, in ``dirty_mask``, the fetched sectors
that hold dirty bytes, so that the fill merges under them. Every allocate and
re-arm command from T4 names at least one sector to fetch, because an MSHR
that waits for no sector would never be queued for replay (assertion
``a_fetch_not_empty``).

A load or an atomic that joins an MSHR whose fetch is outstanding widens the
fetch when it needs sectors that are neither valid in the line nor in the
fetch mask. T3 knows the valid bits from the tag row but not the fetch mask,
so T4 sends the needed sectors that are not valid with the join command
(``mcmd.fetch``), and the MSHR table grants those that are not already in
its fetch mask. The outcome of a join is given below.

===================================== =========================================
case                                  outcome
===================================== =========================================
MSHR in ``FETCH``, some needed        granted: those sectors join the fetch
sectors outside the fetch mask        mask, and a read of them alone is
                                      queued a cycle later (or they join a
                                      read of the MSHR not yet sent)
every needed sector valid or in the   nothing to grant, the request waits for
fetch mask                            the fill
a fill beat of the MSHR in the same   refused, because the beat completes the
cycle completes the fetch mask        fetch first
a fill beat in the same cycle that    granted
leaves sectors outstanding
MSHR in ``WAIT`` or ``STREAM``        refused
MSHR marked by a system acquire       refused (variant I, section 12.4)
store                                 never widens, because a partial write
                                      needs no fill
host-coherent store or atomic of      never widens, because it is sent to the
variant I                             host and reads nothing
line entry lost to a tag error        never widens
===================================== =========================================

A refused request stays an ordinary target. If it still finds a sector not
valid when it replays, it re-arms the MSHR as in section 8.4. A widening read
takes no MSHR, quota or target entry beyond its join, its data merges under
the dirty bytes like that of the first read, and in variant I it is a
ReadOnce with its own return space, reserved at issue. Because only sectors
outside the fetch mask are granted, at most one read per sector of an MSHR
is ever in flight (assertion ``a_one_read_per_sector``).

Sectors granted and not yet sent are kept per MSHR. An MSHR with such
sectors stands exactly once in one of two read queues. The first read of an
allocation or a re-arm is queued in the cycle of the command, and a widening
that finds no read of its MSHR waiting is queued in the next cycle. Sectors
granted while a read of the MSHR is still queued leave with that read. The
two queues take turns at the memory port. The read chosen from them moves
into a request register together with its line and way, and is presented
to the memory port from there, so a read leaves one cycle after its queue
holds it at the earliest. The read counts as issued when it enters the
register, and sectors granted after that need a read of their own.

An MSHR counts its reads from issue until the last beat of each has been
accepted, so up to four reads (one per sector) can be in flight at once. The
fetch is complete only when every sector of the widened mask has arrived and
no read is left. Only then does the MSHR queue for replay, and it is freed
only when its last target has acted, so no beat ever arrives for a free or
completed MSHR (assertions ``a_complete_no_read``, ``a_free_no_read`` and
``a_fill_expected``). Requests for different sectors of one line that meet
an outstanding fetch therefore cost one memory round trip in all, not one
each. Read errors stay per sector through every read of the MSHR (section
11).

8.3 Replay stream
-----------------

When the fetch is complete, the waiting requests replay through T0 in list
order and act on the owned way. The first replay also sets the valid bits of
the sectors that arrived without error.

The targets of one MSHR replay back to back. The MSHR streams its list into
T0 one target per slot, without waiting for the previous target to act. A
target follows a load target in the next cycle, and follows a store or an
atomic two cycles later under the same-set rule. A load replay that pops
changes only the valid bits (from the sectors arrived without error), the
``pend`` bit and the LRU touch of the owned way, and the target behind it
computes the same valid bits and LRU touch from the row it read, so nothing
is lost when it writes the row a cycle later. A load that stops the stream
squashes the target behind it. The target in T3 counts a pop of its own
MSHR in T4 when it asks whether it is the last. MSHRs whose fills are
complete wait in arrival order, and one MSHR at a time streams its list. A
request that matches the MSHR while the list replays joins the end of the
list and is streamed in turn, so the MSHR stays visible to lookups until its
last target has acted and no request overtakes a waiting target (DR-17).

The table registers the start of a stream before the lists read the head
target, so the first target of a stream is staged two cycles after the
table picks the MSHR, and later targets follow one per slot. No
combinational path runs from the table through the lists and back, or from
the lists through the table and back.

Once the stream has staged the one target left in its list, the MSHR is
released and the next MSHR can start, so MSHRs that hold one target replay
one every two T0 slots rather than one per pass of the tag pipeline. The
released MSHR stays in ``STREAM`` until T4 acts on that target. A request
that joins it in the meantime makes the pop not the last, and the MSHR then
waits again for replay, with the new target at the head of its list. A stop
of the released target squashes nothing of the next stream, because the
squash names the MSHR.

The replay bounds below hold with no other traffic at the slice and the
response port ready. They are measured at the slice ports.

====================================== ========================================
case                                   bound
====================================== ========================================
16 one-sector loads waiting on one     last answer within 40 cycles of the
MSHR (DR-20)                           fill completion
an MSHR whose targets are at most      every answer within 32 cycles of the R
four one-sector loads, widened or not  handshake of the last beat of its reads
four loads of the four sectors of one  every answer within L + 64 cycles of
missing line entering the slice one    the first load's arrival, where L is
cycle apart                            the memory latency from AR handshake to
                                       first R beat
====================================== ========================================

In the last case the three later loads widen the fetch, and their reads are
issued within 16 cycles of the first read. The slice testbench measures 29
cycles from the fill completion to the last of 16 answers
(``replay_burst_dr20``).

8.4 Stops, re-arms and release
------------------------------

A replayed target that cannot act stops the stream: a load that needs a
sector that is still not valid and did not fail makes the same MSHR fetch
again (a re-arm), and a load that answers one failed sector per pass or
finds a tag error replays again. The later targets of that MSHR already in
T0 to T3 are squashed, and the stream starts again from the stopped target,
which stays at the head of the list. A released MSHR whose target stops
waits or fetches again in the same way. A re-armed MSHR returns to
``FETCH`` and can be widened again. The MSHR is freed when its last target
has acted, and the way is released for replacement in the same cycle.

A partition holds at most ``i_quota[p]`` MSHRs, counted from allocation to
release, whichever partitions the waiting requests belong to.

A pop lowers the target count of its MSHR at once. Its target entry
returns to the pool one cycle later, when the lists move the head of the
list, so a request parked on a full pool resumes one cycle after the pop.

``pbl_l2_mshr`` takes the table sizes as parameters ``NUM_MSHR`` (96) and
``NUM_TGT`` (128, the target pool). The slice uses the defaults; smaller
values serve the formal proof, and the ports keep their full-size widths.
The MSHRs are built in three parts (section 1), so that each stays below
the cell limit of one layout build.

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

A pending write to a line that is present exists only after a maintenance
clean (section 12.3).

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

A fill sector that returns with an error stays not valid. Errors are kept
per sector of the MSHR, whichever of its reads brought the sector, so an
error on a widening read flags only the sectors of that read. Each waiting
load gets ``XRSP_DATA`` with ``err = ERR_DATA`` and zero data for every
failed sector it asked for, and normal data for the others, which are
installed as usual. A widening grant clears the error bits of the sectors it
fetches again. A waiting atomic on a
failed sector gets ``XRSP_ATOMIC`` with ``ERR_DATA`` and memory is not
changed. A waiting store writes its bytes as usual. A later request that
finds the sector not valid fetches it again.

In variant I a ReadOnce that returns SLVERR or DECERR is handled in the same
way, and every target waiting on it is answered as above. A host-coherent
store or atomic waiting on the MSHR is sent to the host when it replays,
and its answer depends only on the host's own response: the read error of
its sector is dropped when the write-through or atomic is sent. A B error
on a write-through answers the store ``XRSP_ACK`` with ``ERR_DATA``, leaves
the L2 copy unchanged and is logged as ``mem_wr_err``.

A correctable tag entry error is written back corrected and the operation
replays, so the hit path does not wait for correction. Every entry of the
set with an uncorrectable error is invalidated (its dirty data is lost) and
the operation replays. The reservation of a way owned by an MSHR is held
outside the tag entry, in a table of owned ways with one row per set beside
the MSHR lines. An allocation sets the bit of its set and way, and the
release of the MSHR clears it. T1 reads the row of its set for every
operation. A way whose entry is lost therefore stays out of victim
selection until its MSHR is freed, and it holds the set walker (section
12.2). Every target replay writes the whole owned entry: ``tag`` from the
MSHR's line, ``lv`` set, ``pend`` set until the last target, ``valid`` from
the row it read with the sectors arrived without error added (a
host-coherent atomic clears its own sector), ``dirty`` from the row it read
with its own store or atomic added, and ``hc`` from the row it read, or from
the attribute kept in the MSHR when the row has lost the entry. A lost entry
is therefore rebuilt by the first replay, and a replay that read the lost
entry before the one ahead of it wrote rebuilds it again with its own dirty
bit. A rebuilt host-coherent line keeps ``hc`` even when the replaying
request does not carry the attribute, so a later system acquire still drops
it. The dirty bytes of the lost entry itself are lost, and the event is
logged as such. The fields of ``o_evt`` driven by the front end are
listed below. The others come from the back end.

==================== ===========================================================
field                meaning
==================== ===========================================================
``tag_corr``         a tag entry error was corrected
``tag_uncorr``       an uncorrectable tag entry was invalidated
``ecc_addr``         byte address from the failing entry's tag and the set,
                     corrected when the error is correctable
                     (taken from the back end when it reports a data error in
                     the same cycle)
``ecc_syndrome``     syndrome of the failing entry
``hit``, ``miss``    a queue request acted in T4 as a hit or as a miss
``part``             partition of that request
==================== ===========================================================

A request counts once, when its queue entry is popped. It is a hit when its
line and every needed sector were present, and a miss when it allocated a
line or an MSHR or joined a target list. Tokens are not counted.

``o_bucket_busy[b]`` is set while the slice holds any work of bucket ``b``.
The table lists what is counted. Tokens are not counted.

=============================== ==============================================
work                            counted
=============================== ==============================================
request in a partition queue,   from its arrival until T4 issues its last bank
the tag pipeline or an MSHR     command or direct response
target list
bank commands of that request   until every T4 command that was in a bank
                                queue when the next drain epoch closed has
                                left its queue; an epoch closes as soon as the
                                previous one has drained, so this adds at most
                                two bank-queue drain times
write-back entry, pending write from allocation until the B response
write-through, system-port      from issue until the response (variant I,
atomic                          input ``sys_bucket_busy`` inside the slice)
=============================== ==============================================

MSHRs are covered by their targets, because an MSHR lives only while its
list is not empty. A line held in the tag array is not counted; the
migration sequence removes those lines with a maintenance command (section
12.5).

12. Set walker
==============

12.1 Walk
---------

One set walker per slice serves the maintenance command and, in variant I,
the system acquire. It sends one operation per set through T0, taking turns
with the partition queues when both are ready, and it gives way to MSHR
replays. A walk joins the walker's set pointer where it stands and ends when
SLICE_SETS consecutive sets have passed T4 for it. Each walk operation names
the walks it serves, so one visit of a set serves a maintenance command and a
system acquire together, and a ``TOKEN_SYS_ACQ`` that arrives during a
maintenance command is answered after one pass over the sets.

An operation writes back at most one line, because the eviction occupies the
banks of every dirty sector of that line. A set with k lines to write back
therefore takes k + 1 operations. When an operation must run again, the later
walk operations in T1 to T3 are squashed and the walk restarts at its set.

12.2 Maintenance command
------------------------

``i_maint_cmd`` is sampled with ``i_maint_start``. The selections are listed
below. A partition selection is turned into the way mask of that partition
at the start pulse.

=============== ===============================================================
``sel``         lines chosen
=============== ===============================================================
``MSEL_PART``   lines in the ways set in ``i_way_mask[part]`` at the start
``MSEL_RANGE``  lines with a line address from ``line_lo`` to ``line_hi``
                inclusive
``MSEL_HC``     lines with ``hc`` set
``MSEL_BUCKET`` lines whose bucket (``bucket_of``) has its bit set in
                ``buckets``
``MSEL_WAYS``   lines in the ways set in ``ways``
=============== ===============================================================

The actions are listed below. A write-back takes a write-back entry and a
pending-write entry like an eviction, and its WSTRB marks the dirty bytes, so
no dirty byte is dropped and no other byte reaches memory.

================== ============================================================
``act``            effect on a chosen line
================== ============================================================
``MACT_CLEAN``     dirty sectors written back; the line stays valid with its
                   dirty bits cleared; a sector that held only dirty bytes
                   becomes invalid, and a line left with no valid sector is
                   invalidated
``MACT_CLEAN_INV`` dirty sectors written back, the line invalidated; a clean
                   line is invalidated without a write
================== ============================================================

A chosen way whose fill is pending holds the walk at its set. A way owned by
an MSHR whose entry was lost to an uncorrectable tag error holds it too,
whatever the selection, because the line it will hold is not known from the
row. The walk tries the set again every 16 cycles until the ways that were
pending at its first visit have been released by their MSHRs (after the fill
and the last target replay), and then cleans them. A way that becomes pending while the walk
waits is not waited for, and its line is outside the command. This is how a
way that leaves a partition with an MSHR outstanding is handled: the way is
frozen, so no new line enters it, and the walk waits for the one in flight.

``o_maint_busy`` rises in the cycle after ``i_maint_start``. It falls when
the walk has passed every set and every pending write that existed when the
last set passed has had its B response. That covers every write-back the
command issued, and may include evictions of other lines, but never a
write-back allocated after the walk ended.

12.3 Requests that meet the walk
--------------------------------

Traffic continues while the walk runs, and the walk operation of a set is
ordered with the requests to that set like any other operation. The outcome
for a request that meets the walk on one line is given below.

* A request that reaches T3 before the walk operation of its set acts on the
  line first, and a store's bytes are part of the write-back.
* A request that reaches T3 after it sees the cleaned line. After a
  clean-invalidate the line is absent and its write-back pending, so the
  request parks until the B response and then allocates the line again: a
  load reads memory, which then holds the written-back bytes, and a store
  writes without a fill.
* After a clean the line is present and clean. A load of valid sectors hits.
  A store, an atomic or a load of a sector that is not valid parks until the
  B response and then proceeds. A line is therefore never dirty while its
  write-back is pending, and never has two write-backs at once.
* A line filled into the selection after the walk has passed its set is
  outside the command, and so is a write made to a chosen line after that
  pass. Such a line may be dirty when ``o_maint_busy`` falls.

Every byte that the slice acknowledged before the start pulse and that the
command selects is in memory when ``o_maint_busy`` falls.

12.4 System acquire in variant I
--------------------------------

In variant I a ``TOKEN_SYS_ACQ`` token that reaches T4 is popped from its
queue and held in a token queue of 16 entries (a token that finds it full
replays). A walk then visits every set and treats the host-coherent lines
(``hc`` set) that have no fill pending as a clean-invalidate would. When the
walk has passed the last set, every token that was queued before the walk
began is answered with one ``XRSP_TOKEN`` flit, oldest first. Tokens queued
during a walk are answered after the next walk. The answer therefore follows
every write-back of a host-coherent line that the slice held when the token
reached T4. A host-coherent line with a fill pending keeps its way but
loses its valid bits at the first visit of its set in each walk. A visit that
only scrubs a tag error does not count. Later visits of the same walk, made
when the walk restarts at that set (section 12.1), leave the line as it is,
so the fill and the target replays that a held set waits for can complete.
The walk that answers a token arriving during such a hold clears the line
again at its own first visit. In the cycle the token pops, every MSHR of a
host-coherent line that holds a read, arrived data not yet installed, or
targets waiting for either is marked. A marked MSHR installs nothing, refuses
widening and answers only its targets that joined before the token from the
marked data. The rules are given in the variant I system-port section
(System Acquire). A token's answer is not sent to T0 while any marked MSHR
still waits for read data (``o_hc_wait``), so held answers stay in the token
queue and never fill the direct-response buffer, whose almost-full mark
stops every new operation at T0.

12.5 Bucket drain for migration
-------------------------------

The reconfiguration sequencer empties a slice of one bucket in three steps,
while the crossbar holds the bucket's new flits.

1. A ``TOKEN_DRAIN`` from every crossbar input reaches T4 after every earlier
   flit of its source at this slice has been popped, and pulses
   ``o_drain_seen``.
2. When every drain token has been seen, a ``MSEL_BUCKET`` clean-invalidate
   with the bucket's bit is started.
3. When ``o_maint_busy`` has fallen, the sequencer waits for
   ``o_bucket_busy[b]`` to fall.

The slice then holds no line of the bucket, because every line present or
pending at the walk's visit was invalidated and no flit of the bucket has
arrived since. It also holds no request, target, bank command, write-back or
pending write of the bucket (section 11), so memory has every byte of the
bucket and the table can flip. ``bucket_drain`` in the slice testbench runs
this sequence under traffic to other buckets.

13. Reset and initialisation
============================

The slice has one synchronous active-low reset, ``i_rst_n``. After reset
the tag array is cleared by a walk that writes one set per cycle, and
``o_init_done`` rises SLICE_SETS cycles after ``i_rst_n`` is released. The
LRU state, queues, MSHRs and park state are cleared by reset. Flits arriving
during the walk are queued, but no queue entry is popped and no credit is
returned until ``o_init_done`` is high. A flit may arrive in the first cycle
after reset ends.

A maintenance command that runs at reset is abandoned with the rest of the
slice state, and ``o_maint_busy`` is low while ``i_rst_n`` is low. A start
pulse during the init walk is taken, and the walk begins when
``o_init_done`` rises.

14. Limitations
===============

In variant I, host-coherent stores and atomics are handled by the back end's
system-port engine (:doc:`sys_i`), which drives the ``sys_bucket_busy`` input
of the bucket counters.

A maintenance command that selects lines with fills pending waits at each
such set for those fills. Under heavy miss traffic into the selection, a
command over a few hot sets took 1,200 to 3,800 cycles in the slice
testbench (``maint_rand``).
