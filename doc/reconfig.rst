=====================================================
Reconfiguration sequencer (``pbl_reconfig``)
=====================================================

The sequencer owns the live configuration of the block. Software writes a
shadow set in ``pbl_regs`` and then ``COMMIT``. The sequencer checks the
shadow set as a whole and, if it is legal, moves the block to it in a fixed
order of steps while unaffected partitions, buckets and SMs keep running. It
also runs software maintenance commands, and it is the only driver of the
slices' maintenance ports, the crossbar's hold and drain ports, the slices'
frozen-way input, the L1 quiesce requests and, in variant D, the host port
hold. What software sees is specified
in :doc:`interface` section 6; this document describes the design.

The table lists the modules.

.. list-table:: Modules
   :header-rows: 1

   * - File
     - Contents
   * - ``pbl_reconfig_pkg.sv``
     - Shadow set type, software maintenance request, step and error codes
   * - ``pbl_reconfig_check.sv``
     - Legality rules and the moving ways, buckets, slices and SMs, one
       register stage
   * - ``pbl_reconfig.sv``
     - Step sequence, live configuration, hold and drain, maintenance starts,
       quiesce
   * - ``pbl_regs.sv``
     - APB slave, shadow registers, maintenance arguments, status, error logs,
       counters and interrupt

1. Ports
========

``pbl_regs`` passes a ``COMMIT`` write (``i_commit_req``) or a ``MAINT_CMD``
write (``i_maint_req`` with ``i_maint``) to the sequencer in the cycle of the
APB access, so the outcome is visible to the next access. The sequencer
returns the live configuration (``o_cfg``), status and one-cycle event pulses.
The other ports are listed below.

.. list-table:: Ports towards the units
   :header-rows: 1

   * - Port
     - Direction
     - Connected to
   * - ``o_hold_mask``, ``o_drain_req``, ``o_drain_slice``, ``i_drain_sent``,
       ``o_release``, ``i_hold_empty``
     - out, out, out, in, out, in
     - ``pbl_xbar`` ports of the same names (:doc:`xbar` section 6)
   * - ``o_maint_start[s]``, ``o_maint_cmd``, ``i_maint_busy[s]``
     - out, out, in
     - ``i_maint_start``, ``i_maint_cmd``, ``o_maint_busy`` of slice s; the
       command is shared and stable while any slice is busy
   * - ``o_frozen_ways``
     - out
     - ``i_frozen_ways`` of every slice
   * - ``i_bucket_busy[s]``, ``i_drain_seen[s]``
     - in
     - ``o_bucket_busy`` and ``o_drain_seen`` of slice s
   * - ``o_quiesce_req[m]``, ``i_quiesced[m]``
     - out, in
     - ``i_quiesce_req`` and ``o_quiesced`` of the L1 of SM m
   * - ``o_host_hold``, ``i_host_idle``
     - out, in
     - ``i_hold`` and ``o_idle`` of ``pbl_sys_d`` through ``pbl_core`` and
       ``pbl_top_d``; in variant I the hold is never raised and
       ``pbl_core`` ties the idle input low

``i_drain_seen`` and the per-slice OR of ``i_bucket_busy`` over the moving
buckets are registered at the boundary, since they come from every slice.

2. Check
========

``pbl_reconfig_check`` evaluates the rules of the error-code table of
:doc:`interface` section 6.3 on the shadow set every cycle and registers the
lowest code broken. In the same stage it compares the shadow set with the live
one and registers the moving ways (any way whose bit differs in some
partition's mask), the moving buckets, the old slices of those buckets, the
SMs that change partition and the SMs that change carveout. In variant D the
partition named by ``HOST_PART`` must have a way and an MSHR (code 10), and a
change of ``HOST_PART`` is registered as a host move. Variant I has no host
port and checks neither.

The last shadow write ends no later than the cycle before the setup phase of
the ``COMMIT`` write, so the code registered at the end of the setup phase
covers the set being committed. The sequencer therefore decides in the cycle
of the ``COMMIT`` access. A rejected set leaves the state idle, records the
code and pulses ``o_reject``, so ``BUSY`` never rises and the next access
shows the code. A legal set moves to ``S_START``, which takes the registered
moving sets. Shadow writes complete with ``PSLVERR`` from that cycle on, so
the sets stay those of the accepted shadow set until the commit ends.

3. Step sequence
================

The sequencer is one state machine. Each step waits for a condition reported
by the units. Work inside a step runs in every slice or SM at once, so no
step handles one bucket, slice or SM at a time, except the drain requests,
which the crossbar accepts one at a time.

.. list-table:: States
   :header-rows: 1
   :widths: 18 44 38

   * - State
     - Action
     - Leaves when
   * - ``S_IDLE``
     - On a ``COMMIT`` write, record the registered code, and on an error
       pulse ``o_reject`` and stay
     - a legal ``COMMIT`` or a ``MAINT_CMD`` with a known selector
   * - ``S_START``
     - Take the moving sets, raise ``o_quiesce_req`` for the SMs that change
       partition and, on a host move, ``o_host_hold``. ``STATUS.STEP`` reads
       1 (``QUIESCE``).
     - next cycle
   * - ``S_QUIESCE``
     - Wait; in the last cycle apply the host partition
     - every raised SM reports ``i_quiesced`` and a held host port reports
       ``i_host_idle``
   * - ``S_WAY_FREEZE``
     - ``o_frozen_ways`` holds the moving ways for 4 cycles, so an operation
       that chose its victim before the freeze has acted before the walk
       starts
     - no way moves, or the 4 cycles have passed and no slice is busy (then
       ``o_maint_start`` pulses in every slice with ``MSEL_WAYS``,
       ``MACT_CLEAN_INV``)
   * - ``S_WAY_MAINT``
     - Wait
     - every slice's ``i_maint_busy`` is low after the pulse
   * - ``S_WAY_INSTALL``
     - Install the shadow way masks and quotas and clear ``o_frozen_ways`` in
       the same cycle; set ``o_hold_mask`` to the moving buckets
     - next cycle
   * - ``S_BKT_DRAIN``
     - Pulse ``o_drain_req`` for each old slice in turn, lowest first, each
       after the ``i_drain_sent`` of the one before; count ``i_drain_seen``
       per slice
     - every old slice has seen one drain token per crossbar source and
       reports none of the moving buckets busy (then ``o_maint_start`` pulses
       at the old slices with ``MSEL_BUCKET``, ``MACT_CLEAN_INV`` and every
       moving bucket)
   * - ``S_BKT_MAINT``
     - Wait
     - every old slice's ``i_maint_busy`` is low after the pulse
   * - ``S_BKT_IDLE``
     - Wait; then write the shadow bucket table, clear ``o_hold_mask`` and
       pulse ``o_release``, all in one cycle
     - no old slice reports a moving bucket busy
   * - ``S_BKT_EMPTY``
     - Wait
     - ``i_hold_empty`` is high after the release pulse
   * - ``S_SM_QUIESCE``
     - Raise ``o_quiesce_req`` for the SMs that change carveout as well; when
       every raised SM is quiesced, apply the shadow SM map and carveouts
     - the settings are applied
   * - ``S_SM_HOLD``
     - Keep the quiesce requests high
     - 2 cycles with the new settings have passed
   * - ``S_SM_RELEASE``
     - Drop every quiesce request
     - every released SM's ``i_quiesced`` is low; then ``o_commit_done``,
       and ``o_host_hold`` falls with the state change
   * - ``S_MAINT_START``, ``S_MAINT_RUN``
     - Pulse ``o_maint_start`` in every slice with the software command once
       no slice is busy, then wait
     - every slice's ``i_maint_busy`` is low after the pulse; then
       ``o_maint_done``

The host partition changes only while the host port is idle, so no host
request is in flight in the old partition when the ways step empties it
(DR-21 in :doc:`design_review`). The hold covers every step, because host
requests take the host partition's way mask and quota, which change in the
ways step. ``STATUS.HOST_HOLD`` shows ``o_host_hold`` and
``STATUS.HOST_IDLE`` its AND with ``i_host_idle``. The register block takes
read data in the APB setup phase, so a ``STATUS`` read returns the values of
the cycle before its access phase. A read whose access phase is the first
cycle after the commit ends still shows ``BUSY`` and ``HOST_HOLD``, while
the host port may already accept a burst at the end of that cycle.

A step with nothing to do passes in one or two cycles, so a commit that changes
nothing ends within about 15 cycles. The sequencer waits for ``i_quiesced`` to
fall before it ends a commit, so a following commit never sees a stale
quiesce acknowledge.

The bucket step relies on three properties of the units. A slice receives no
request of a held bucket after the drain token of the request's source
(:doc:`xbar` section 6). ``o_drain_seen`` pulses once per drain token, when the
token reaches T4, after every earlier request of its partition queue. A
slice's ``o_bucket_busy`` covers a request from its arrival in a queue to its
last bank command, and every write-back and pending write of the bucket. So
once every token is seen and the moving buckets are idle, nothing of them can
arrive at the old slice, and their lines can be cleaned. The second idle check
after the clean waits for the B responses of the clean's write-backs, which is
what makes the flip safe against DR-04 in :doc:`design_review`.

Any ``COMMIT`` or ``MAINT_CMD`` write while the state is not idle is refused
with its busy code, and the running command is unaffected.

4. Reset
========

Every register of the sequencer and of ``pbl_regs`` is reset, the shadow and
live configuration included. A reset during a commit therefore drops the
holds, the freeze, the quiesce requests and the host port hold at once and
leaves the block in the reset configuration. The crossbar, the slices and the
L1s are reset by the same signal, so no held flit, frozen way or drain is left
behind.

``o_apb_pready`` is the AND of a ready register with ``i_rst_n``. It is low in
every reset cycle, so no access phase completes and no request reaches the
sequencer while ``i_rst_n`` is low. The register is cleared by the reset, so
ready is also low in the first cycle after it, and an access whose setup
phase is in that cycle completes in the next one.

5. Assertions
=============

The table lists the assertions at the end of each module. A property that
looks one edge back (``$past``, ``$stable`` or ``|=>``) is also disabled in the
first cycle after a reset, because ``$past`` then still returns the state from
before the reset while the registers hold their reset values. A simulation-only
register in each module keeps ``i_rst_n`` of the previous edge for this.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Checks
   * - ``pbl_reconfig``
     - No request in the start cycle and never two at once; a maintenance
       start only at an idle slice; the command stable while a slice is busy;
       one drain at a time, with the hold in place and the slice in range; no
       release while a drain is pending; a table entry changes only for a held
       bucket, together with the release; masks installed only with the moving
       SMs quiesced, a held host port idle and no slice busy; the freeze in
       place during the way clean; SM settings changed only while quiesced,
       with the request kept high for two more cycles; drain counts bounded
       by the sources; the host held only during a commit and never in
       variant I; the host partition changed only while the host is idle
   * - ``pbl_reconfig_check``
     - Moving buckets have an old slice; a legal set gives every owning
       partition a way, and in variant D the host partition a way and an
       MSHR
   * - ``pbl_regs``
     - APB setup before access and stable address; ``PREADY`` low in every
       reset cycle and high from the second cycle after reset; shadow
       unchanged while a commit runs; requests only from accepted writes

6. Verification
===============

``dv/reconfig`` tests the register block and the sequencer together against
behavioural models of the crossbar hold queues and drain tokens, of each
slice (partition queues, lines with their way and bucket, maintenance walks,
write-backs with B latency, ``o_bucket_busy`` and ``o_drain_seen``) and of the
L1 quiesce handshake and of the host port, with SM and host traffic. The host
model stops issuing while held and reports idle 0 to 20 cycles after its
last request is answered. The testbench computes the
expected error codes and moving sets from the register values it wrote, and
checks the order of the events of each commit as they are seen at the ports.
Every commit and maintenance command reads ``STATUS`` with its setup phase in
the cycle after the access phase of the write, and checks that this first read
shows the outcome.
The checks that guard SR-4 and DR-04 in :doc:`design_review` are: no SM
or host request is outstanding in a partition without ways, the host
partition changes only with no host request in flight, the masks change only
with every moving SM quiesced and no line left in a moving way, and a bucket
entry flips only when its old slice holds no request, queued or arriving
flit, line or write-back of it. The tests are listed below; the three builds
are variant D with 4 SMs and 4 slices (``tb.f``), variant D with 16 SMs and 16
slices (``tb_16.f``) and variant I with 4 SMs and 4 slices (``tb_i.f``).

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it does
   * - ``regs_reset``
     - Reset values of every register, holes and read-only registers answer
       ``PSLVERR``, byte strobes, fields of absent SMs, maintenance
       arguments, interrupt output
   * - ``errors``
     - Every commit error code alone, several together (lowest shown), random
       breaks of random legal sets, a legal set at the limits, software
       selectors 3 to 7
   * - ``busy``
     - ``COMMIT`` and ``MAINT_CMD`` during a commit and during a maintenance
       command, shadow writes refused only during a commit
   * - ``nothing``
     - A commit that changes nothing ends within 40 cycles
   * - ``ways``
     - Partition 0 shrinks from 16 to 8 ways with dirty lines while half the
       SMs move to partition 1; untouched SMs must complete requests during
       the way clean; then a move that leaves a partition with no SM
   * - ``buckets``
     - 4 to 16 buckets move at once from several slices, with traffic from
       every source, and move back
   * - ``sms``
     - SMs change partition, carveout or both
   * - ``mixed``
     - Ways, buckets and SMs in one commit, with ``STATUS.STEP`` polled
   * - ``maint``
     - Each software selector with clean and clean-invalidate, an empty range,
       commands beside traffic
   * - ``reset_mid``
     - Reset in each of the seven steps, checks in reset, an APB read and a
       write whose setup phase is in the first cycle after reset, then a full
       commit
   * - ``random``, ``random_2``
     - Random legal and illegal commits and maintenance commands under random
       traffic, host traffic included across commits that move the host
   * - ``host_idle``
     - Eight commits that move ``HOST_PART``, some with buckets and SMs, under
       host traffic with misses of up to 300 cycles; ``STATUS.HOST_HOLD`` and
       ``HOST_IDLE`` polled; three commits that keep ``HOST_PART`` must
       neither hold the host nor stop its traffic
   * - ``host_dr21``
     - The review case four times: ``HOST_PART`` moves between partitions 2
       and 3 while the old partition's ways and quota are emptied, with host
       misses of 200 to 400 cycles in flight and dirty lines in the moving
       ways
   * - ``host_reject``
     - Empty mask or zero quota for the host partition (code 10), shared with
       an SM (codes 3 and 5); no hold, host traffic keeps running
   * - ``host_reset_mid``
     - Reset while the host is held, before and after it is idle; the host
       model must issue in the first cycle after reset, then a full commit
   * - ``reject_first``
     - One set for each rejection rule (codes 2 to 7 and, in variant D, 10);
       the first and second reads of ``STATUS`` show the code, ``BUSY``
       never rises and the shadow and live registers are unchanged; legal
       commits show ``BUSY`` and ``STEP`` 1 at once; codes 1, 8 and 9 show at
       once
   * - ``apb_reset``
     - The access phase of a write to ``QUOTA[1]``, of a ``COMMIT`` and of a
       ``MAINT_CMD`` held in reset for one to three cycles; ``PREADY``,
       ``PSLVERR`` and the requests to the sequencer stay low and nothing is
       performed
   * - ``reset_in_commit``
     - A one-cycle reset 0 to 5 cycles after the ``COMMIT`` write of a commit
       that moves SMs, ways, buckets, a carveout and ``HOST_PART``
   * - ``reset_after_commit``
     - The same commit runs to its end, and a one-cycle reset follows 5 to 25
       cycles later

The four ``host_*`` tests were also run on the sequencer and registers from
before the host hold, with the hold port added as a stub that stays low.
Each failed: the host partition changed with host requests in flight, a host
request was left in partition 2 with no ways (``host_dr21``), and an empty
host partition was answered with code 3 instead of 10 (``host_reject``).
