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
never issued without room for its data. The slots are read out in issue
order, which returns R beats in AR order. Writes are tracked per burst in a
table of 16 entries that counts the stores in flight. B is sent when every W
beat of the burst has been accepted and every store has been acknowledged.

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
``o_req_valid``    out    request flit to the host source, one per credit
``o_req``          out    request flit (``xreq_flit_t``)
``i_req_credit``   in     one credit returned by the crossbar input
``i_rsp_valid``    in     response flit for the host
``i_rsp``          in     response flit (``xrsp_flit_t``)
``o_rsp_ready``    out    always high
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
arbiter picks it. The slot records the ID and whether the beat is the last of
its burst. When the DATA flit returns, its payload is written into the slot
RAM and the slot is marked filled. The head slot is read as soon as it is
filled and the R output register is empty or being taken, and the RAM output
is held under back-pressure, so R beats stream at one per cycle. A read
burst longer than 64 beats streams through the buffer.

The port adds 3 cycles from the AR handshake to the LOAD flit on the host
source (queue, beat register, flit register) and 3 cycles from the DATA flit
to ``RVALID`` (response register, filled bit, RAM read).

6. Write path
=============

An AW is accepted while the AW queue has room and fewer than 16 bursts await
their B. It takes the next burst table entry at once. ``WREADY`` is high
while the write beat generator holds a burst, a credit is free and the
arbiter does not give the cycle to a read. A W beat sent ahead of its AW
therefore waits, and the first W beat of a burst can be taken two cycles
after its AW.

Each burst table entry counts the stores issued and not yet acknowledged,
notes that its last W beat was accepted, and collects the error flag. The
oldest entry retires into the B register when its last W beat is in and its
count is zero, so B responses leave in AW order.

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

8. Reset and init
=================

``i_rst_n`` clears the address queues, beat generators, slot and table
pointers, filled bits, credits and output valid bits. Slot and table
contents are not reset, since a slot is read only when filled and an entry
only when live. The ready signals are the AND of ``i_rst_n`` with a register
of ``i_init_done``, so they are low in every cycle of a reset, including the
first, and rise in the cycle after ``i_init_done`` rises.

9. Assertions
=============

Each module ends with concurrent assertions under ``ifndef SYNTHESIS``. The
table lists what they check.

=================== =========================================================
module              checks
=================== =========================================================
``pbl_sys_d``       ports closed before init, one flit per cycle, credits in
                    range, responses addressed to the host of kind DATA or
                    ACK, ``txn`` in range
``pbl_sys_d_rd``    closed AR before init, no issue without a slot, data only
                    for an issued and unfilled slot, slot count in range, R
                    held under back-pressure
``pbl_sys_d_wr``    closed AW before init, W taken only with a beat, stores
                    only for live bursts that have not seen their last beat,
                    acknowledgements only for live entries with stores in
                    flight, no counter wrap, no beat of a retired burst, B
                    held under back-pressure
``pbl_sys_d_beat``  advance only with a beat, beat size at most 32 B
=================== =========================================================

10. Verification
================

The unit testbench ``dv/sysd`` drives ``pbl_sys_d`` alone. An AXI4 master
BFM sends random INCR, WRAP and FIXED bursts of every size and strobe pattern
on up to eight IDs, with random gaps on AW, W and AR (so W beats often arrive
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
=============== ==============================================================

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

Every unit test passed on seeds 1 to 4, and every ``d1x1`` test on seeds 1
to 9. In the 4 x 4 top-level bench, ``host_rand``, ``host_partial``,
``host_mp``, ``host_err`` and ``host_reset`` passed on seed 1, and
``host_rand``, ``host_partial`` and ``host_reset`` on seeds 2 to 5. Before the write lanes were cut at an unaligned address, ``directed``,
``junk_strobe`` and ``unaligned`` failed on seed 1. Four faults were put into copies of the RTL by hand to see that the unit
tests catch them: WRAP performed as INCR, strobes taken outside the beat
lanes, the error flag dropped on R, and B sent before the stores were
acknowledged. Each was caught. The arbitration bit stuck on the write side was
not caught, since it only changes fairness.

11. Limitations
===============

R bursts are returned in AR order across all IDs, which is a legal AXI
order but lets a slow read hold up later reads of other IDs. Each narrow read
beat fetches its whole sector again, so narrow bursts use one crossbar flit
per beat. There is no exclusive monitor. The unit has not been placed. The
unbuffered netlist of ``syn/synth.tcl`` misses 1876 ps by 6.0 ns at the slow
corner, all of it on paths from ``WVALID`` through one net of fanout 745 (the
store decision, which also gates the read issue, to the flit, data and slot
registers), with six cells of logic. Placement buffers that net, so the placed
figure is the one that counts.
