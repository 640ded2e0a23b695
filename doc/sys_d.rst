====================================
Host Port, Variant D (``pbl_sys_d``)
====================================

1. Design
=========

``pbl_sys_d`` is the inbound AXI4 256-bit slave of ``pbl_top_d``. It turns
host bursts into sector requests on the crossbar's host source (source
``HOST_SRC``), so a host access takes the same address hash, partition queue
and tag pipeline as an SM access, and L2 is the point of coherence for both.
The behaviour seen at the AXI port is specified in :doc:`interface` section 5.
This section describes how it is built.

Accepted AR and AW requests wait in two address queues. A beat generator at
the head of each queue steps through the beat addresses of its burst, one beat
per cycle, and loads the next burst in the cycle of the last beat, so bursts
follow each other without a gap. Every read beat becomes one LOAD flit for the
sector that holds the beat address, and every W beat one STORE flit with the
beat's strobes as byte mask. Read and write beats share the host source, one
flit per cycle.

Read data returns into a buffer of 64 sector slots. A slot is taken when the
load is issued and its index travels in the flit's ``txn`` field, so a load is
never issued without room for its data. The slots of one AXI ID are linked in
issue order, and a slot leaves when its data is in and it heads its ID's
list, so a read that misses holds up only later reads of its own ID. Writes
are tracked per burst in a table of 16 entries that counts the stores in
flight, with the entries of one ID linked the same way. B is sent when every
W beat of the burst has been accepted, every store has been acknowledged and
every earlier burst of the ID has had its B.

During a commit that changes ``HOST_PART`` the sequencer holds the port
(``i_hold``). The port then accepts no AR or AW, completes every burst it has,
and reports ``o_idle``.

The modules are listed below in compile order.

==================== ========================================================
module               contents
==================== ========================================================
``pbl_sys_d_pkg``    sizes, burst type, size clamp
``pbl_sys_d_beat``   beat address generator (INCR, WRAP, FIXED)
``pbl_sys_d_rd``     AR queue, read beats, data buffer, R channel
``pbl_sys_d_wr``     AW queue, write beats and lanes, burst table, B channel
``pbl_sys_d``        port open, source arbitration, credits, flit and response
                     registers
==================== ========================================================

2. Sizes
========

The table gives the sizes, all set in ``pbl_sys_d_pkg``.

=============== ======= =====================================================
name            value   meaning
=============== ======= =====================================================
AX_DEPTH        8       bursts per address queue (AR and AW)
RD_SLOTS        64      read data slots of 32 B, in ``pbl_sram_2p``
WR_BURSTS       16      write bursts from AW acceptance to the B handshake
BEATS_W         9       stores in flight per write burst, up to 256
XBAR_IN_DEPTH   8       credits of the host source at reset
=============== ======= =====================================================

3. Ports
========

The AXI ports carry the signals of :doc:`interface` section 5.1 without the
``i_`` prefix of the top (for example ``i_awaddr``). ``WLAST``, ``AxLOCK``,
``AxCACHE`` and ``AxPROT`` are not connected, because the port does not use
them. The other ports are listed below.

================== ====== ===================================================
port               dir    description
================== ====== ===================================================
``i_init_done``    in     every tag init walk has ended (``pbl_core``)
``i_hold``         in     accept no new AR or AW (``pbl_reconfig``)
``o_idle``         out    held, and every accepted burst has completed
``o_req_valid``    out    request flit to the host source, one per credit
``o_req``          out    request flit (``xreq_flit_t``)
``i_req_credit``   in     one credit returned by the crossbar input
``i_rsp_valid``    in     response flit for the host
``i_rsp``          in     response flit (``xrsp_flit_t``)
``o_rsp_ready``    out    equal to ``i_rst_n``
================== ====== ===================================================

4. Request flits
================

Every flit has ``src`` = HOST_SRC, ``scope`` = SYS, ``hc`` = 0 and one bit
set in ``sector_mask``. The crossbar input overwrites ``part`` with
``HOST_PART`` and fills in ``bucket``. The other fields are set as follows.

================ =================================== ===========================
field            LOAD                                STORE
================ =================================== ===========================
``line``         beat address bits 39:7              beat address bits 39:7
``sector_mask``  bit of beat address bits 6:5        bit of beat address bits 6:5
``txn``          read slot (0 to 63)                 burst table entry (0 to 15)
``byte_mask``    zero                                ``WSTRB`` and beat lanes
``data``         not used                            ``WDATA``
================ =================================== ===========================

The beat lanes run from the beat address to the end of its size-aligned
container of ``2^AxSIZE`` bytes. They are formed as the container mask ANDed
with all ones shifted up by the address bits 4:0, which removes the lanes
below an unaligned address and leaves aligned beats unchanged. A W beat whose masked strobes are all zero is accepted
without a flit and counts as done. Responses are told apart by ``kind``: a
DATA flit fills the read slot named by ``txn`` and an ACK flit counts down
the burst entry named by ``txn``. An ``err`` other than ERR_NONE marks the
slot (SLVERR on that R beat) or the burst (SLVERR on its B).

5. Read path
============

The beat generator keeps the beat address, the beats left, the size, the
burst type and a wrap mask of ``(AxLEN + 1) << AxSIZE`` bytes, formed when
the burst is loaded. The next address is the size-aligned address plus the
beat size, merged under the wrap mask for WRAP and held for FIXED. The
address step is a 40-bit increment at bit ``AxSIZE``, so a burst carries
across a 4 KiB boundary, which the specification allows.

A read beat is offered while a slot is free and issued when the source
arbiter picks it. The lowest free slot is taken. It records the ID and
whether the beat is the last of its burst, and it is linked behind the tail
of its ID's list, found by comparing the ID with every live tail slot, or
heads a new list. When the DATA flit returns, its payload is written into the
slot RAM and the slot is marked filled.

A slot may be read when it heads its list and is filled. Two registers choose
it. The current list is the one being read: after each beat its next slot
becomes the current slot, so one ID streams at one beat per cycle. A
candidate register holds a filled head of another ID, picked by a round-robin
arbiter over the 64 slots. The arbiter sits between flops, and its pick is
used in the following cycle, to keep the 64-wide choice off the RAM address
path. The current slot is read when it is filled, unless the previous beat
ended a burst and a candidate is waiting. Otherwise the candidate is read and
its list becomes current. R bursts therefore leave whole where they can, and
a burst whose next beat has not arrived gives way to other IDs, whose beats
then interleave with it. The read slot's next slot becomes the head of its
list. The RAM output is held under back-pressure, so beats already in the
buffer leave at one per cycle. A read burst longer than 64 beats streams through the buffer.

The per-ID lists cost 9 flops per slot (list head, list tail and a 6-bit
next index beside the live bit) and 80 flops of choice and status
(candidate, current slot, burst-end flag, full flag and the arbiter's 64-bit
pointer). The free slot's ID and last-beat fields and the tail's next index
are written in every cycle whether or not a load issues, and the full flag
is registered, so the issue decision drives few enables and no wide AND
precedes it. ``make flops-sys_d``
counts 1,944 flops in ``pbl_sys_d_rd``, against 1,307 with the buffer read
out in issue order.

The port adds 3 cycles from the AR handshake to the LOAD flit on the host
source (queue, beat register, flit register) and 3 cycles from the DATA flit
to ``RVALID`` (response register, filled bit, RAM read).

6. Write path
=============

An AW is accepted while the AW queue has room and fewer than 16 bursts await
their B, counted from the AW handshake to the B handshake. It takes the lowest
free burst table entry at once and is linked behind the tail of its ID's
list in the table. ``WREADY`` is high
while the write beat generator holds a burst, a credit is free and the
arbiter does not give the cycle to a read. A W beat sent ahead of its AW
therefore waits, and the first W beat of a burst can be taken two cycles
after its AW.

Each burst table entry counts the stores issued and not yet acknowledged,
notes that its last W beat was accepted, and collects the error flag. An
entry is done when it heads its ID's list, its last W beat is in and its
count is zero. A 16-input round-robin arbiter retires one done entry into
the B register, and the entry's next entry becomes the head of its list, so
B responses of one ID leave in AW order and those of different IDs leave as
they are done. The lists cost 6 flops per entry, and the arbiter 16. ``make
flops-sys_d`` counts 983 flops in ``pbl_sys_d_wr``, against 879 with
retirement in AW order, and 3,574 in the whole port against 2,832.

7. Arbitration and credits
==========================

The host source starts with 8 credits after reset and gets one back on every
``i_req_credit`` pulse. A read is wanted when a read beat is offered and a
credit is free. ``WREADY`` is computed from flops only, so no path runs from
``WVALID`` to ``WREADY``. A round-robin bit gives the cycle to the read side
after a store and to the write side after a read. When the write side has the
turn and no W beat arrives, the read beat goes instead. A W beat with no
strobe in its lanes uses no credit, and a read can be issued in the same
cycle.

Requests reach the crossbar in the order they are issued, and the crossbar
and the slice keep the order of one source on one line. Host writes to one
byte are therefore performed in AW order, and a host read issued after the B
of a write sees it.

8. Hold and idle
================

``i_hold`` comes from a register of the sequencer. It removes the AR and AW
accept condition at once, so no burst is accepted in a cycle in which it is
high. W beats of accepted bursts, issue to the crossbar, responses, R and B
continue. ``o_idle`` is a register set while ``i_hold`` is high and the AR
and AW queues, both beat generators, the read slots, the burst table, the R
and B registers and the flit and response registers are all empty, ANDed
with ``i_hold`` so that it falls with the hold. It rises two cycles after the
last R or B handshake.

9. Reset and init
=================

``i_rst_n`` clears the address queues, beat generators, slot and table
pointers, filled bits, credits and output valid bits. RVALID and BVALID are
also ANDed with ``i_rst_n``, so they are low in the first cycle of a reset
too. Slot and table
contents are not reset, since a slot is read only when filled and an entry
only when live. The AXI ready signals are the AND of ``i_rst_n`` with a
register of ``i_init_done``, so they are low in every cycle of a reset,
including the first, and rise in the cycle after ``i_init_done`` rises.
``o_rsp_ready`` faces the crossbar and is high in every cycle outside reset.

10. Assertions
==============

Each module ends with concurrent assertions under ``ifndef SYNTHESIS``.
They are disabled while ``i_rst_n`` is low. Those that look back a cycle
(``$past``, ``$stable`` or ``|=>``) are also disabled in the first cycle after
reset, because the sampled history then still holds the state from before the
reset. The table lists what they check.

=================== =========================================================
module              checks
=================== =========================================================
``pbl_sys_d``       ports closed before init and no AR or AW while held, idle
                    only with nothing left and no burst open at the AXI
                    handshakes, idle within 4 cycles of the last completion
                    while held, one flit per cycle, credits in range,
                    responses addressed to the host of kind DATA or ACK,
                    ``txn`` in range
``pbl_sys_d_rd``    closed AR, no issue without a free slot, data only for an
                    issued and unfilled slot, reads only of filled list heads,
                    one head and one tail per ID, current and candidate slots
                    are heads of different IDs, R held under back-pressure
``pbl_sys_d_wr``    closed AW, W taken only with a beat, stores only for live
                    bursts that have not seen their last beat,
                    acknowledgements only for live entries with stores in
                    flight, no counter wrap, no beat of a retired burst,
                    retirement only of list heads, one head and one tail per
                    ID, burst count in range, B held under back-pressure
``pbl_sys_d_beat``  advance only with a beat, beat size at most 32 B
=================== =========================================================

11. Verification
================

The unit testbench ``dv/sysd`` drives ``pbl_sys_d`` alone. An AXI4 master
BFM sends random INCR, WRAP and FIXED bursts of every size and strobe pattern
on up to 16 IDs, with random gaps on AW, W and AR (so W beats often arrive
before their AW) and random back-pressure on R and B. A model of the crossbar
and L2 behind the host source holds a memory image, checks that the port
never exceeds its credits, and performs flits after a random latency, in
order per line and in random order across lines. The reference model follows
the address and lane rules of the AXI4 specification, computes the expected
R data and responses, and compares the whole memory image at the end. A B
is checked against the stores still unacknowledged in the model. The tests
are listed below.

=============== ==============================================================
test            content
=============== ==============================================================
``directed``    one burst of each type, every narrow size, unaligned starts,
                WRAP of 2 to 16 beats, FIXED, no strobes, exclusive read and
                write, 4 KiB crossings, 256-beat bursts
``rand``        3,000 random bursts, 4 IDs, 16 KiB window
``rand_hot``    3,000 random bursts, 8 IDs, 1 KiB window
``rand_bp``     heavy R, B and W back-pressure, latency up to 200 cycles
``junk_strobe`` strobes set outside the beat lanes, which must be ignored
``errors``      24 poisoned sectors: SLVERR on the R beats and B expected
``reset_mid``   three resets in the middle of traffic, random init delay,
                a write and a read taken in the first open cycle
``stream``      256 full-width read beats on 8 IDs at a fixed latency of 20
                cycles must return at one beat per cycle
``id_miss_hit`` reads and writes of one ID to a line with a latency of 400
                cycles, then of another ID to a line with a latency of 4: the
                second must complete first, and two bursts of one ID in order
``id_rand``     2,500 bursts on 16 IDs, 90% reads, 25% of flits at a latency
                of 150 to 400 cycles; some reads must overtake older reads
                of other IDs, and the read buffer must fill
``id_rand_b``   the same with 90% writes; some B must overtake, and 16
                bursts must await B
``idle``        ten holds in random traffic on 16 IDs: no AR or AW accepted
                while held, idle only with every accepted burst complete and
                within 4 cycles of the last one, held for up to 200 cycles
``idle_bp``     ``idle`` with heavy R, B and W back-pressure
``idle_reset``  reset while held, before or after idle, then a write and a
                read taken in the first open cycle
=============== ==============================================================

The testbench counts at the ports the loads in flight and the write bursts
awaiting B, bursts accepted and not completed, and the completion order. The
tests ``id_*`` and ``idle*`` were run on the RTL from before these changes,
with the hold and idle ports added as stubs: every one failed, by completion
order, by no overtaking, by AR or AW ready while held, and, in ``id_rand_b``,
by a 17th write burst awaiting B (the B register held one retired burst
beyond the 16 of the table).

The bench ``dv/sysd/top/d1x1`` runs the port through ``pbl_top_d`` with one SM
and one slice of 64 sets and the shared memory model. The port is driven by
either the unit BFM, which checks against its own byte image, or the host BFM
of the top-level bench, which reports every host write and read to the scoped
memory model. The SM port is driven by the top-level SM BFM, whose loads are
checked against the same model. The tests are listed below.

=============== ==============================================================
test            content
=============== ==============================================================
``smoke``       a write and a read presented from reset release and taken in
                the first open cycle, one burst of each type, window read back
``rand``        400 random bursts on 4 IDs, every line read back
``unaligned``   partial SM store, then an unaligned INCR or FIXED (or aligned
                narrow and WRAP) host write with every strobe high, its B, a
                GPU-scope SM load and a host read of the line
``partial``     64 rounds of a partial SM store, one or two random host
                writes inside the line with random strobes inside and outside
                the beat lanes, sometimes a racing SM store, then a GPU-scope
                SM load and a host read of the line
``mixed``       600 SM loads and stores of every scope and integer atomics,
                and 300 host writes and full-line reads on 8 IDs, all at once
                on 8 shared lines, then every line read back by both sides
``reset``       the ``mixed`` traffic cut by a reset, an SM load and a host
                read waiting from the first cycle after it (the host read must
                be taken in the cycle the port opens), then traffic on fresh
                lines and every line read back
=============== ==============================================================

Every unit test passed on seeds 1 to 3 with per-ID completion and the hold.
Before them, every unit test passed on seeds 1 to 4, and every ``d1x1`` test
on seeds 1 to 9. In the 4 x 4 top-level bench, ``host_rand``, ``host_partial``,
``host_mp``, ``host_err`` and ``host_reset`` passed on seed 1, and
``host_rand``, ``host_partial`` and ``host_reset`` on seeds 2 to 5. Before the write lanes were cut at an unaligned address, ``directed``,
``junk_strobe`` and ``unaligned`` failed on seed 1. Four faults were put into copies of the RTL by hand to see that the unit
tests catch them: WRAP performed as INCR, strobes taken outside the beat
lanes, the error flag dropped on R, and B sent before the stores were
acknowledged. Each was caught. The arbitration bit stuck on the write side was
not caught, since it only changes fairness.

12. Limitations
===============

Completion is per ID in the port only. Every request leaves through the one
host source in issue order, so a host request that waits at a slice, for
example for an MSHR of ``HOST_PART``'s quota, can stall the source and delay
the issue of later requests of every ID (DR-24). Each narrow read
beat fetches its whole sector again, so narrow bursts use one crossbar flit
per beat. There is no exclusive monitor. The unit has not been placed.
``make synth-sys_d`` gives 17,677 cells, against 12,068 with the buffer read
out in issue order. Its unbuffered netlist misses 1876 ps by 3.6 ns at the
slow corner (5.0 ns before per-ID completion, measured the same way). The
worst paths run from ``WVALID`` through eight cells to the read beat
generator, and nearly all of their delay is in five unbuffered nets of
fanout 44 to 182 (the store decision and the read issue). Placement buffers
those nets, so the placed figure is the one that counts.
