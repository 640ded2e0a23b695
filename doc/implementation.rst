==============
Implementation
==============

Each unit is synthesized at full size on its own and timed at the slow corner
by ``make synth``. Yosys reads the RTL through ``read_slang`` with
``PBL_MACROS`` defined and maps it to the ASAP7 RVT standard cells of the
OpenROAD flow platform. Arrays of more than 4,096 bits become platform macros
and smaller ones become flip-flops. OpenSTA then times the netlist at 533 MHz
(1876 ps) with the slow (SS) cell libraries and the macro libraries.

The reduced build (4 SMs, 4 slices of 128 KiB) is laid out in the OpenROAD
flow from one config (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). A unit of more than 40,000 cells at the reduced
size is laid out by its sub-units, from the same config and SDC. This applies
to the L1, the crossbar and the L2 slice. A routed build is timed at the
slow and fast corners on its extracted parasitics, and a build that was only
placed is timed after placement at the slow corner.
``make flops`` counts the flip-flops and macros of every sub-unit from
elaboration alone. ``make synth-whole`` synthesizes the L1, the slice and the
crossbar whole at the reduced size and times the paths that cross sub-unit
boundaries (section 8.3).

1. Units and build sizes
========================

The table gives the units that ``make synth`` builds and their parameters.
The parameters not listed keep their defaults, which are the full build.

.. list-table:: Synthesized units
   :header-rows: 1

   * - ``make`` target
     - Top module
     - Parameters
   * - ``synth-l1``
     - ``pbl_l1``
     - ``VARIANT`` = ``VARIANT_D``, ``NUM_SLICE`` = 16
   * - ``synth-l2_slice``
     - ``pbl_l2_slice``
     - ``SLICE_SETS`` = 256 (variant D)
   * - ``synth-l2_sys``
     - ``pbl_l2_sys``
     - none (the variant I engine of a slice)
   * - ``synth-xbar``
     - ``pbl_xbar``
     - ``NUM_SM`` = 16, ``NUM_SLICE`` = 16, ``HOST_PORT`` = 1
   * - ``synth-regs``
     - ``pbl_regs``
     - ``NUM_SM`` = 16, ``NUM_SLICE`` = 16, ``SLICE_SETS`` = 256
   * - ``synth-reconfig``
     - ``pbl_reconfig``
     - ``VARIANT`` = ``VARIANT_D``, ``NUM_SM`` = 16, ``NUM_SLICE`` = 16
   * - ``synth-sys_d``
     - ``pbl_sys_d``
     - none
   * - ``synth-sys_i``
     - ``pbl_sys_i``
     - ``NUM_SLICE`` = 16

The next table gives the layout builds. Each build is named
``<unit>-<variant>`` in ``PNR_BUILDS`` and takes the parameters that its
parent passes in the reduced build. A unit without a variant parameter is
laid out once, as variant D.

.. list-table:: Layout builds
   :header-rows: 1

   * - ``PBL_UNIT``
     - Top module
     - Parameters
   * - ``regs``
     - ``pbl_regs``
     - ``VARIANT``, ``NUM_SM`` = 4, ``NUM_SLICE`` = 4, ``SLICE_SETS`` = 64
   * - ``reconfig``
     - ``pbl_reconfig``
     - ``VARIANT``, ``NUM_SM`` = 4, ``NUM_SLICE`` = 4
   * - ``sys_d``, ``sys_i``
     - ``pbl_sys_d``, ``pbl_sys_i``
     - none, ``NUM_SLICE`` = 4
   * - ``l1_pipe``, ``l1_lines``, ``l1_data``, ``l1_mshr``, ``l1_out``,
       ``l1_rsp``
     - ``pbl_l1_pipe``, ``pbl_l1_lines``, ``pbl_l1_data``, ``pbl_l1_mshr``,
       ``pbl_l1_out``, ``pbl_l1_rsp``
     - none
   * - ``l1_fence``
     - ``pbl_l1_fence``
     - ``VARIANT``, ``NUM_SLICE`` = 4
   * - ``l2_tag_front``
     - ``pbl_l2_tag_front`` (stages T0 to T2, tag RAM, LRU, maintenance
       engine, T3 registers)
     - ``SLICE_SETS`` = 64
   * - ``l2_tag_back``
     - ``pbl_l2_tag_back`` (T3 decision, T4, tag encoders)
     - ``VARIANT``, ``SLICE_SETS`` = 64
   * - ``l2_inq_part``, ``l2_inq_store``
     - ``pbl_l2_inq_part`` (the queue of one partition),
       ``pbl_l2_inq_store`` (payload and header banks, refill arbiter,
       issue-set select)
     - ``SLICE_SETS`` = 64
   * - ``l2_mshr_table``, ``l2_mshr_lines``, ``l2_mshr_lists``
     - ``pbl_l2_mshr_table`` (entry states, queues, staging, memory reads),
       ``pbl_l2_mshr_lines`` (line and way of each MSHR, owned ways per set, lookups),
       ``pbl_l2_mshr_lists`` (target pool, lists, stream pointer)
     - none, ``SLICE_SETS`` = 64, none
   * - ``l2_data_bank``
     - ``pbl_l2_data_bank`` (with its atomic unit)
     - ``SLICE_SETS`` = 64
   * - ``l2_data_rsp``
     - ``pbl_l2_data_rsp`` (response merge of the sector banks)
     - none
   * - ``l2_wbb``, ``l2_mem_axi``, ``l2_sys``
     - ``pbl_l2_wbb``, ``pbl_l2_mem_axi``, ``pbl_l2_sys``
     - none
   * - ``l2_maint``, ``l2_atomic``
     - ``pbl_l2_maint``, ``pbl_l2_atomic``
     - ``SLICE_SETS`` = 64, none
   * - ``xbar_in``
     - ``pbl_xbar_in``
     - ``NUM_SLICE`` = 4
   * - ``xbar_out``
     - ``pbl_xbar_out``
     - ``NUM_SRC`` = 5
   * - ``xbar_voq``
     - ``pbl_xbar_voq``
     - ``NUM_DST`` = 5, ``DEPTH`` = 64
   * - ``xbar_alloc``
     - ``pbl_xbar_alloc``
     - ``NUM_IN`` = 4, ``NUM_OUT`` = 5
   * - ``xbar_dst``
     - ``pbl_xbar_dst``
     - none

The whole units ``l1``, ``l2_slice`` and ``xbar`` remain selectable in the
config. Laying out by sub-units leaves the glue logic of ``pbl_l1``,
``pbl_l2_slice``, ``pbl_l2_back``, ``pbl_l2_data`` and ``pbl_xbar`` (a few
registers and counters, and the destination select of the response network)
without a layout of its own. ``make synth-whole`` times it with the
sub-units (section 8.3). ``l2_data_bank`` and ``l2_sys`` are laid out whole,
although the flow's synthesis gives them more than 40,000 cells. The builds
``l2_maint`` and ``l2_atomic`` repeat engines that are already inside
``l2_tag_front`` and ``l2_data_bank``.

The layout steps are run by two targets. ``make pnr-place-resized
PNR_BUILDS=<build>`` runs the flow through global placement and its repair
(``3_4_place_resized``), and ``make pnr-place-timing PNR_BUILDS=<build>
PNR_PLACE_ODB=3_4_place_resized.odb`` reads its timing with
``syn/place_sta.tcl``. ``make pnr PNR_TARGET=place`` also runs detailed
placement, and ``make pnr-place-timing`` then reads ``3_place.odb``.

2. Synthesis flow
=================

The script ``syn/synth.tcl`` reads the RTL with its hierarchy kept and runs
``synth -noabc`` for the generic netlist, maps flip-flops with ``dfflibmap``
to the SS sequential library and maps the logic of each module with ABC
against the SS combinational libraries, with a delay target of 1876 ps. The
netlist is flattened after mapping. The dont-use list of the platform
(``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) applies.

The cell libraries are given to ABC in sorted order. In directory order,
with INVBUF first, Yosys merged them for ABC into a library without the
inverters and buffers, and ABC then mapped logic that differs from the RTL.
This was found by the start from X of section 9 (the mapped ``pbl_reconfig``
left reset with ``o_err`` at 1) and is fixed in ``syn/synth.tcl``. Each unit
also runs with a temporary folder of its own, because Yosys caches the merged
library under one name there.

The hierarchy is kept because two passes do not scale on a flattened
crossbar. SHARE tried every pair of the 68 variable shifts of the input
stages with a SAT query on the whole netlist, which took several seconds per
pair, and ABC on the flattened crossbar was stopped by the system at 12 GB.
The input stages now decode their slice selects with compares, and SHARE on
the crossbar takes 6 s.

ABC uses the script ``syn/abc.script`` (structural hashing, choice computation
and delay-oriented mapping). The platform's ABC speed script could not be used
because the ABC bundled with this Yosys stops with a segmentation fault in
``&nf``, ``stime``, ``buffer`` and ``upsize`` on these units. The
netlist is therefore neither buffered nor sized, and high-fanout nets drive
their loads directly. Its slack figures say where logic is deep, and the
routed builds of section 7 are the ones that count for timing.

3. SRAM arrays
==============

Every array sits behind ``pbl_sram_sp`` (single port) or ``pbl_sram_2p`` (one
read and one write port). Both keep their behavioural model for simulation,
lint and elaboration. With ``PBL_MACROS`` defined, a wrapper whose
``DEPTH`` x ``WIDTH`` is more than ``FLOP_MAX_BITS`` (4,096 by default)
instantiates platform macros, and a smaller one keeps the behavioural model,
which synthesizes to flip-flops with a registered read port.

The table gives the macro family of each wrapper.

.. list-table:: Wrapper mapping
   :header-rows: 1

   * - Wrapper
     - Macros
     - Write granules
   * - ``pbl_sram_sp``
     - ``fakeram7_*`` (single port, no write mask)
     - One column of macros per granule. A write enables only the columns of
       the granules it writes, and the others stay idle.
   * - ``pbl_sram_2p``
     - ``fakeregfile_*`` (one read and one write port, bit write mask)
     - Each granule enable drives the mask bits of its granule.

Each wrapper picks the macro shape that needs the fewest macros and, among
those, the least area. Arrays deeper than the macro are split into row tiles
selected by the upper address bits, with the read tile registered for the
output multiplexer. Arrays wider than the macro are split into column tiles,
and the unused top bits of the last column are tied to zero. The macros
assume that read data holds while the port is idle, as the behavioural model
does. The platform's Verilog models of the macros do not do this, so a
gate-level simulation needs its own macro models.

The table lists the arrays of the full-size slice and crossbar and what they
become. The L1 arrays are given in the next paragraph.

.. list-table:: Arrays at full size
   :header-rows: 1

   * - Unit
     - Array (instances)
     - Depth x width (granule)
     - Becomes
     - Macros
   * - L2 slice
     - Data bank arrays (4)
     - 4096 x 320 (80)
     - ``fakeram7_2048x39``
     - 96
   * - L2 slice
     - Tag array (1)
     - 256 x 720
     - ``fakeregfile_128x64``
     - 24
   * - L2 slice
     - Input queue payloads (2)
     - 128 x 256
     - ``fakeregfile_128x64``
     - 8
   * - L2 slice
     - Input queue headers (2)
     - 128 x 102
     - ``fakeregfile_128x64``
     - 4
   * - L2 slice
     - MSHR targets (1)
     - 128 x 358
     - ``fakeregfile_128x64``
     - 6
   * - L2 slice
     - Memory read table (1)
     - 96 x 49
     - ``fakeregfile_128x64``
     - 1
   * - L2 slice
     - Write-back buffer (4)
     - 16 x 288
     - ``fakeregfile_64x64``
     - 20
   * - L2 slice
     - Bank payload RAMs, queue write data and fill sectors (4)
     - 24 x 256
     - ``fakeregfile_64x64``
     - 16
   * - L2 slice
     - Bank result payloads (4), data response payload (1)
     - 8 x 256
     - flip-flops
     - 0
   * - Crossbar
     - Input payloads (17)
     - 17 x 256
     - ``fakeregfile_64x64``
     - 68
   * - Crossbar
     - Response VOQ payloads (32)
     - 64 x 256
     - ``fakeregfile_64x64``
     - 128
   * - Crossbar
     - Destination payloads (17)
     - 8 x 256
     - flip-flops
     - 0

The full-size slice has 175 macros (207 before the small arrays moved to
flip-flops, 159 before the bank payload RAMs) and the full-size crossbar 196
(264 before). In the reduced build the slice has 115 macros (99 before the
bank payload RAMs) and the crossbar 52. These counts come from ``make flops``.

The L1 has 16 data banks of 256 x 256 (one ``fakeram7_256x256`` each), its
other arrays in 84 ``fakeregfile_64x64`` and 2 ``fakeregfile_128x64``, and
eight way tag arrays of 128 x 30. A tag array of 3,840 bits is under the
flip-flop limit, and the eight of them made 30,960 of the 45,847 flip-flops of the
L1 in ``make synth``. Their wrappers therefore set ``FLOP_MAX_BITS`` to 0, and
each becomes one ``fakeregfile_128x64`` in the macro builds. Simulation keeps
the behavioural model either way.

4. Flip-flops
=============

4.1 L2 slice
------------

The table gives the flip-flops of the slice by sub-unit, counted by
``make flops-l2_slice`` (elaboration with ``PBL_MACROS``, flop arrays
expanded to single bits, no logic mapping), with ``syn_params_l2_slice`` set to
``-G SLICE_SETS=64`` for the 64-set columns. The first two columns are the RTL
before the partition queue and wrapper changes of this section, and the last
two are the current RTL, whose tag pipeline also contains the maintenance
engine and whose banks keep their write data and fill sectors in the payload
RAM.

.. list-table:: Slice flip-flops by sub-unit
   :header-rows: 1

   * - Sub-unit
     - Before, 64 sets
     - Before, 256 sets
     - Now, 64 sets
     - Now, 256 sets
   * - Partition input queues (``u_inq``)
     - 13,331
     - 13,331
     - 5,317
     - 5,317
   * - Tag pipeline and maintenance engine (``u_tag``)
     - 5,228
     - 8,108
     - 5,549
     - 8,439
   * - MSHRs (``u_mshr``)
     - 11,367
     - 11,367
     - 11,576
     - 11,576
   * - Data banks (``u_back.u_data``, four banks)
     - 25,124
     - 25,124
     - 36,424
     - 36,424
   * - Data response merge (``u_back.u_data.u_rsp``)
     - 1,088
     - 1,088
     - 3,391
     - 3,391
   * - Write-back buffer (``u_back.u_wbb``)
     - 3,420
     - 3,420
     - 3,420
     - 3,420
   * - Memory port (``u_back.u_mem``)
     - 2,070
     - 2,070
     - 2,070
     - 2,070
   * - Glue (bucket counts, fill arbiter)
     - 591
     - 591
     - 760
     - 760
   * - Total
     - 62,219
     - 65,099
     - 68,507
     - 71,397

The partition input queues held 16 headers of 102 bits per partition in
flip-flops (13,056 bits). They now keep seven head entries per partition in
flip-flops (5,712 bits) and every header in two header RAMs, one per
crossbar lane, at the address of its payload. A push goes straight into the
head entries while its queue has nothing waiting in RAM. Older entries are
read back in order, one per cycle across the slice, as the head entries
drain. The refill grant is registered before the header RAM is read, so a
refill takes three cycles. Seven entries cover the four issued operations in
T1 to T4, the one issuing at T0 and the three-cycle refill, so one partition
can still issue every cycle from a backlog. Both RAMs are written from a
write stage one cycle after the push, so every macro input except the
payload read address is driven from a flip-flop. The ports and their timing
are unchanged.

Each bank keeps the write data of its command queue (16 x 256) and its fill
sectors (8 x 256) in one payload RAM of 24 x 256, described in section 3.3 of
:doc:`l2_back`. At 6,144 bits the RAM maps to four ``fakeregfile_64x64``
macros. The two flip-flop arrays that it replaces held 6,656 flip-flops per
bank with their read registers. The fill stage that resolves write-port
conflicts, its control and the RAM's read tile register add 524. The table
gives the counts of ``make flops-l2_slice`` for the RTL with the two arrays in
flip-flops and for the current RTL, at both sizes.

.. list-table:: Bank payload RAM
   :header-rows: 1

   * - Item
     - Arrays in flip-flops, 64 sets
     - Arrays in flip-flops, 256 sets
     - Payload RAM, 64 sets
     - Payload RAM, 256 sets
   * - Flip-flops per bank
     - 15,238
     - 15,238
     - 9,106
     - 9,106
   * - Macros per bank
     - 12
     - 24
     - 16
     - 28
   * - Flip-flops per slice
     - 93,035
     - 95,925
     - 68,507
     - 71,397
   * - Macros per slice
     - 99
     - 159
     - 115
     - 175

The result buffer of each bank (8 x 256 with its 256-bit read register)
stays in flip-flops. All four banks can push a result in one cycle, so the
four buffers cannot share a RAM with one write port, and each alone is
under the macro limit.

No array of the slice is over 4,096 bits and in flip-flops. The largest
flip-flop arrays that remain are the MSHR line addresses (96 x 33, searched
by every lookup), the bank command queues (16 x 115 per bank) and the LRU
state (256 x 15 at full size).

4.2 Other units
---------------

The table gives the flip-flops of the other units at full size, counted in
the same way.

.. list-table:: Flip-flops of the other units
   :header-rows: 1

   * - Unit
     - Sub-unit (instances)
     - Flip-flops
   * - Crossbar
     - Input stages (17)
     - 32,385
   * - Crossbar
     - Response VOQs (16)
     - 45,424
   * - Crossbar
     - Destination buffers (17)
     - 43,129
   * - Crossbar
     - Slice outputs (16)
     - 4,640
   * - Crossbar
     - Allocator (1)
     - 1,430
   * - Crossbar
     - Total
     - 127,010
   * - Registers
     - Total
     - 3,044

The next table gives the flip-flops of the L1 by sub-unit. They are counted
by instance name in the netlist of ``make synth-l1``, with the way tag arrays
still in flip-flops (section 3).

.. list-table:: L1 flip-flops by sub-unit, tag arrays in flip-flops
   :header-rows: 1

   * - Sub-unit
     - Flip-flops
   * - Tag pipeline (``u_pipe``)
     - 35,500
   * - of which way tag arrays (``u_pipe.g_tag``)
     - 30,960
   * - of which line valid bits and epochs
     - 4,096
   * - Fence engine (``u_fence``)
     - 3,613
   * - Outbound flits and store tracking (``u_out``)
     - 2,106
   * - MSHRs and fill buffers (``u_mshr``)
     - 2,101
   * - Response buffer (``u_rsp``)
     - 1,216
   * - Data banks (``u_data``)
     - 1,030
   * - Top level
     - 281
   * - Total
     - 45,847

The reduced crossbar has 33,338 flip-flops, against 21,619 in a flow run of
the earlier RTL, because its destination payloads are now
flip-flops. No crossbar array is over 4,096 bits and in flip-flops. The largest are the
destination payloads (8 x 256), the VOQ headers (64 x 24) and the input and
hold FIFOs (8 x 107).

5. Timing constraints
=====================

The table gives the constraints that ``syn/sta.tcl`` applies to the
synthesized netlist and ``syn/constraint.sdc`` applies in layout. The port
budgets assume that each unit input comes from a register in the
neighbouring unit, with some logic or wire before the boundary, and that each
output goes to a register through some logic. A budget of 30% of the period
on each side leaves 40% for a path that passes straight through a unit. The
sub-unit layouts keep these budgets at their own ports.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clk`` on ``i_clk``
     - 1876 ps
   * - Input delay, max and min
     - 563 ps and 0 ps on every input except ``i_clk``
   * - Output delay, max and min
     - 563 ps and 0 ps on every output
   * - Port delay reference (layout)
     - Clock pin of one flip-flop of the unit
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 3.898 fF
   * - Cell libraries
     - ASAP7 RVT, slow (WC) and fast (BC) corners, NLDM
   * - Macro libraries
     - ``fakeram7_*`` and ``fakeregfile_*`` (one corner, used at both)

In ``make synth``, paths from ``i_rst_n`` are not timed, because the reset
net is unbuffered before layout. The layout SDC constrains the reset input
like any other.

Paths from ``i_slice_id`` are not timed in either. The slice number is tied
to a constant at each slice instance and never changes while the clock runs,
and one netlist serves every slice, so a case analysis would time only one of
them. Hold is repaired in layout with 10 ps to spare (``HOLD_SLACK_MARGIN``),
because a repair to zero left ``l2_atomic-D`` 0.4 ps short at the fast
corner on an input-to-register path. With the margin the same build meets
hold by 5.7 ps at the fast corner. ``l2_mem_axi``, ``l1_mshr`` and
``l2_sys`` repair hold with 30 ps to spare (section 7.1).

In layout the port delays count from the clock pin of the first flip-flop
that ``all_registers`` returns, so after clock tree synthesis they include
the insertion delay of the tree at each corner. This models a neighbouring
unit whose registers sit on the same tree. Counted from the ideal clock edge,
an input-to-register hold check carried the whole insertion delay (up to
254 ps), and hold repair stopped at its buffer limit in ``xbar_in-D``,
``sys_d-D`` and ``reconfig-D``. The
reference flip-flop is one sink of the tree, and its skew against the other
sinks (tens of picoseconds) is not budgeted.

6. Synthesis results
====================

The table gives the results of ``make synth``, one row per target. Cells
include the macros. Standard-cell area is the Liberty area of the mapped cells
without the macros. WNS and TNS are the setup figures at the slow corner on
the unbuffered netlist. Every row is from one ``make synth`` at
``af9a36c``, whose RTL is the delivered RTL (25 minutes on 8 cores shared
with layout runs).

.. list-table:: Synthesis results at full size
   :header-rows: 1

   * - ``make`` target
     - Cells
     - Flip-flops
     - Macros
     - Standard-cell area (um2)
     - WNS (ps)
     - TNS (ns)
   * - ``synth-l1``
     - 125,167
     - 16,573
     - 110
     - 19,485
     - -197,907
     - -371,883
   * - ``synth-l2_slice``
     - 527,354
     - 80,919
     - 175
     - 83,947
     - -37,811
     - -406,933
   * - ``synth-l2_sys``
     - 42,986
     - 7,570
     - 10
     - 7,138
     - -7,125
     - -20,675
   * - ``synth-xbar``
     - 1,181,375
     - 127,198
     - 196
     - 175,187
     - -21,044
     - -1,119,968
   * - ``synth-regs``
     - 13,959
     - 3,187
     - 0
     - 2,510
     - -2,479
     - -1,545
   * - ``synth-reconfig``
     - 8,454
     - 1,199
     - 0
     - 1,314
     - -1,163
     - -340
   * - ``synth-sys_d``
     - 19,508
     - 3,539
     - 4
     - 3,117
     - -2,263
     - -1,527
   * - ``synth-sys_i``
     - 11,827
     - 978
     - 0
     - 1,656
     - -9,175
     - -6,117

The whole design was counted from the rows of earlier runs (the
``synth-xbar`` row on earlier RTL, the others at ``4263b4a``), before the
cell libraries were sorted for ABC, and was not counted again from the rows
above; it took one unit count times its
instances (16 L1s and 16 slices, and in variant I one ``pbl_l2_sys`` per
slice). Variant I reuses the variant D rows of the L1, the sequencer and the
crossbar, because ``make synth`` builds those units in variant D only.

.. list-table:: Whole design at full size
   :header-rows: 1

   * - Variant
     - Cells
     - Flip-flops
     - Macros
   * - D
     - 9,482,678
     - 1,502,239
     - 4,760
   * - I
     - 10,130,748
     - 1,619,662
     - 4,916

With its way tag arrays in flip-flops (section 3) the L1 had 251,927 cells
and 45,847 flip-flops.

Every worst path of this table is set by the fan-out of an unbuffered net,
not by the depth of its logic. In the earlier crossbar run, for example,
the worst path had eight cells from ``deq_dst_r`` of a response VOQ to its
list heads, and 93 ns of its 102 ns were one AOI21 driving 985 loads. These figures therefore
serve only to compare runs, and the routed builds of section 7 decide the
timing.

7. Layout results
=================

``make pnr`` takes every build of ``PNR_BUILDS`` (section 1) through the
whole flow, from synthesis to detailed routing, fill and the final report,
in ``build/syn/pnr/<build>``, and keeps the output of each build in
``make.log`` there. The builds run side by side, largest first, one for
every 14 GB of memory and two cores (``PNR_JOBS``, one at a time on a
machine of 24 GB), and each gets an equal share of at most four cores
(``PNR_CORES``). A failing build does not stop the others. The flow fails a
build whose detailed routing leaves a net unrouted. After the final step
``syn/route_sta.tcl`` reads the routed database with the parasitics that the
flow extracted, propagates the clocks and writes the worst slack, TNS and
failing endpoints of setup and hold at the slow (WC) and fast (BC) corners
to ``6_corners.rpt``. ``make pnr`` ends with ``make pnr-report``, which
prints one table of these reports with the router's violation count
(``5_route_drc.rpt``, checked against the stage metrics). It fails on a
missing build, a missing report or section, a line it cannot parse, and a
build that is not clean, so ``make pnr`` passes only when every build is
routed with no router violation and no negative setup or hold slack at
either corner. ``make pnr-corners`` reruns the timing step alone.

Placement alone is run by ``make pnr-place-resized PNR_BUILDS=<build>`` and
timed by ``make pnr-place-timing PNR_BUILDS=<build>
PNR_PLACE_ODB=3_4_place_resized.odb``, or on ``3_place.odb`` after ``make
pnr PNR_TARGET=place``.

7.1 Floorplan and hold settings
-------------------------------

The die of each build is sized by ``CORE_UTILIZATION``, which is 30% unless
the unit sets ``PBL_UTILIZATION`` in the config. The fakeram7 macros of
``l1_data`` and ``l2_data_bank`` keep the platform's macro halo of 10 um,
because with 2 um macro placement stacked them with slivers of rows between
them whose M2 rails the power grid could not reach (PDN-0179). Every input
of a fakeram7 or fakeregfile macro has a hold requirement of 50 ps, and
where the write data comes straight from a port each bit needs that delay
in buffers. The config therefore skips the flow's repair after clock tree
synthesis, whose buffer limit is 20% of the cells, and runs the same repair
from ``syn/cts_repair.tcl`` with a limit of 100%
(``PBL_HOLD_BUFFER_PERCENT``), followed by the same detailed placement. The
platform keeps its hold buffers (``HB1xp67`` to ``HB4xp67``) out of use with
its other small cells. A unit that sets ``PBL_HOLD_CELLS`` repairs hold with
them first: ``HB4xp67`` adds about 35 ps at the fast corner, against 13 ps
for ``BUFx2``. The table gives the units that change these settings.

.. list-table:: Layout settings by unit
   :header-rows: 1

   * - Build
     - Setting
     - Reason
   * - ``xbar_out``
     - utilization 16%
     - 2,528 port bits need a die perimeter of 243 um, against 199 um at 30%
   * - ``sys_i``
     - utilization 11%
     - 3,542 port bits need a die perimeter of 340 um, against 232 um at 30%
   * - ``l1_rsp``
     - utilization 14%, hold cells
     - 6,286 port bits need 603 um of perimeter (534 um at 30%), and at 20%
       global routing overflowed on M6 above the pin rows. Detailed placement
       could not place all of the 8,476 ``BUFx2`` hold buffers at the
       1,024 write data bits of the response macros.
   * - ``l1_pipe``
     - utilization 12%, placement density 0.18, macro halo 10 um
     - About 7,300 port bits need about 710 um of perimeter, and with a 2 um
       halo global routing overflowed in 4 um channels between the 26
       macros lined up along two die edges.
   * - ``l1_out``
     - utilization 15%, macro halo 10 um, hold cells
     - With a 2 um halo global routing overflowed between the 18 slot data
       macros (1,088 overflows with 22% of the layers used). Detailed
       placement could not place two of the ``BUFx2`` hold buffers at their
       1,152 write data bits, and ``HB4xp67`` cut the hold buffers to 1,376.
   * - ``l2_inq_store``
     - utilization 15%, hold cells
     - Twelve macros fill half the core at 30%, and the hold repair reached
       the flow's buffer limit at their write data.
   * - ``l2_wbb``
     - hold cells
     - Detailed placement could not place 568 cells once 8,400 ``BUFx2``
       hold buffers were in at the 1,152 write data bits of the four sector
       macros.
   * - ``l1_mshr``
     - hold cells, hold margin 30 ps
     - The fill buffer macros take their write data from the fill port, and
       with ``BUFx2`` alone hold missed by 2.3 ps after global routing. With
       the hold cells and a margin of 10 ps the routed build missed hold by
       8.1 ps at the fast corner, from ``i_fill_idx`` to a fill macro's
       write address.
   * - ``l2_tag_front``
     - hold cells
     - The tag RAM takes its write data from the port, and with ``BUFx2``
       alone hold stayed 4.1 ps short at the fast corner after global
       routing.
   * - ``l2_sys``
     - hold cells, hold margin 30 ps
     - The R data of the system port is written to the return-data macro
       straight from the port, and hold missed by 18.7 ps after global
       routing with ``BUFx2`` alone, and by 8.7 ps with the hold cells and a
       margin of 10 ps.
   * - ``l2_mem_axi``
     - hold cells, hold margin 30 ps
     - With ``BUFx2`` and a margin of 10 ps the routed build missed hold by
       8.8 ps at the fast corner, from ``i_mrd`` to the read-table macro.

7.2 Results
-----------

The table gives every layout build, one row per build, with the commit it
was run from. Step says how far the build went. A routed build is timed by
``syn/route_sta.tcl`` on its extracted parasitics with propagated clocks,
and its figures are those of ``make pnr-report``. Cells are counted without
fill and tap cells. A build that did not finish detailed routing gives the
figures of the flow's own timing after global routing (``5_1_grt.json``),
which are the worst of both corners with global-routing parasitics, and
counts every standard cell including the tap cells. A worst
slack is given with its sign, so a positive figure meets. TNS is the setup
TNS at the slow corner. The worst path is the worst setup path at the slow
corner.

.. list-table:: Reduced layout builds
   :header-rows: 1

   * - Build
     - Step
     - Cells
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - TNS (ps)
     - DRC
     - Worst path
     - Commit
   * - ``xbar_in-D``
     - routed
     - 12,159
     - +475.0
     - +906.4
     - +47.5
     - +9.0
     - 0
     - 0
     - ``i_grant[0]`` to ``route_hdr_r[49]``
     - ``9973272``
   * - ``xbar_voq-D``
     - routed
     - 19,028
     - +402.5
     - +685.2
     - +57.9
     - +21.8
     - 0
     - 0
     - ``i_rst_n`` to ``hdr_mem_r[50][0]``
     - ``114eff4``
   * - ``xbar_alloc-D``
     - routed
     - 1,415
     - +392.0
     - +888.1
     - +28.8
     - +16.3
     - 0
     - 0
     - ``grant_phase_r`` to ``o_accept_valid[1]``
     - ``9973272``
   * - ``xbar_dst-D``
     - routed
     - 12,198
     - +532.2
     - +648.6
     - +54.1
     - +19.9
     - 0
     - 0
     - ``i_ready`` to ``o_credit``
     - ``836b88c``
   * - ``xbar_out-D``
     - routed
     - 8,392
     - +144.7
     - +472.3
     - +26.4
     - +11.3
     - 0
     - 0
     - ``i_req_hdr[92]`` to ``o_grant[4]``
     - ``9973272``
   * - ``l1_pipe-D``
     - global routing; detailed routing not run
     - 40,371
     - +9.7
     - not run
     - not run
     - +15.3 (both corners)
     - 0
     - not run
     - ``i_sm_req[1206]`` to ``o_acc_store``
     - ``7b15c73``
   * - ``l1_lines-D``
     - routed
     - 27,584
     - +240.5
     - +728.0
     - +90.8
     - +42.6
     - 0
     - 0
     - ``i_open_way[0]`` to ``o_rd_epoch[0]``
     - ``af9a36c``
   * - ``l1_data-D``
     - global routing; detailed routing not run
     - 60,225
     - +3.8
     - not run
     - not run
     - +10.0 (both corners)
     - 0
     - not run
     - ``i_carve_ways[2]`` to ``g_pair[2].g_sec[3].u_bank.g_macro.g_row[0].g_gr[0].g_col[0].g_shape.u_macro``
     - ``08806ea``
   * - ``l1_mshr-D``
     - global routing; detailed routing not run with these settings (routed at ``af9a36c`` with a hold margin of 10 ps: no router violation, setup +62.4 ps slow, hold -8.1 ps fast)
     - 26,921
     - +33.1
     - not run
     - not run
     - +27.9 (both corners)
     - 0
     - not run
     - ``i_fill_idx[1]`` to ``u_inst_q.mem_r[6][2]``
     - ``13f1c10``
   * - ``l1_out-D``
     - global routing; detailed routing ended by the system at 10 GB in its first pass
     - 24,097
     - +57.7
     - not run
     - not run
     - +17.5 (both corners)
     - 0
     - not run
     - ``i_xrsp[261]`` to ``o_store_acked``
     - ``550743f``
   * - ``l1_fence-D``
     - global routing; detailed routing not run
     - 33,460
     - +141.0
     - not run
     - not run
     - +42.3 (both corners)
     - 0
     - not run
     - ``i_rsp_fire`` to ``load_zero_r[33]``
     - ``836b88c``
   * - ``l1_fence-I``
     - global routing; detailed routing not run
     - 35,392
     - +26.9
     - not run
     - not run
     - +43.8 (both corners)
     - 0
     - not run
     - ``fstate_r[373]`` to ``fstate_r[117]``
     - ``114eff4``
   * - ``l1_rsp-D``
     - global routing with no overflow; detailed routing not run
     - 26,896
     - +47.8
     - not run
     - not run
     - +15.4 (both corners)
     - 0
     - not run
     - ``out_valid_r`` to ``o_sm_rsp[369]``
     - ``e99d1e4``
   * - ``l2_tag_front-D``
     - global routing; detailed routing not run
     - 38,984
     - +11.1
     - not run
     - not run
     - +10.5 (both corners)
     - 0
     - not run
     - ``i_squash_part[1]`` to ``o_look_line[15]``
     - ``f157459``
   * - ``l2_tag_back-D``
     - routed
     - 15,635
     - +68.7
     - +690.4
     - +28.4
     - +8.7
     - 0
     - 0
     - ``i_t3_op[0]`` to ``o_t4_code[100]``
     - ``c6d584d``
   * - ``l2_tag_back-I``
     - routed
     - 15,937
     - +110.9
     - +660.7
     - +18.9
     - +7.7
     - 0
     - 0
     - ``i_t3_hit[5]`` to ``o_t4_code[151]``
     - ``836b88c``
   * - ``l2_inq_part-D``
     - routed
     - 7,321
     - +281.6
     - +600.1
     - +36.9
     - +17.6
     - 0
     - 0
     - ``i_push_hdr[94]`` to ``win_hdr_r[2][82]``
     - ``40765e2``
   * - ``l2_inq_store-D``
     - routed
     - 8,667
     - +93.6
     - +568.1
     - +37.6
     - +8.4
     - 0
     - 0
     - ``i_issue_part[0]`` to ``g_pay[1].u_pay.g_macro.g_row[0].g_col[1].g_shape.u_macro``
     - ``af9a36c``
   * - ``l2_mshr_table-D``
     - global routing; detailed routing ended by the system at 10 GB in its first pass
     - 46,321
     - +0.9
     - not run
     - not run
     - +40.3 (both corners)
     - 0
     - not run
     - ``i_fill[5]`` to ``u_readyq.mem_r[75][1]``
     - ``114eff4``
   * - ``l2_mshr_lines-D``
     - global routing; detailed routing stopped unfinished in its first pass
     - 34,876
     - +34.0
     - not run
     - not run
     - +32.7 (both corners)
     - 0
     - not run
     - ``i_stage_idx[1]`` to ``o_stage_way[3]``
     - ``7419bfa``
   * - ``l2_mshr_lists-D``
     - global routing; detailed routing not run
     - 35,397
     - +1.4
     - not run
     - not run
     - +14.0 (both corners)
     - 0
     - not run
     - ``i_cur_idx[1]`` to ``cur_ptr_r[4]``
     - ``114eff4``
   * - ``l2_data_bank-D``
     - global routing; detailed routing ended by the system at 8 GB in its first pass
     - 74,138
     - +10.0
     - not run
     - not run
     - +18.3 (both corners)
     - 0
     - not run
     - ``st_r[3][74]`` to ``u_array.g_macro.g_row[0].g_gr[1].g_col[2].g_shape.u_macro``
     - ``bbda39b``
   * - ``l2_data_rsp-D``
     - routed
     - 20,805
     - +343.7
     - +564.2
     - +28.6
     - +11.9
     - 0
     - 0
     - ``i_rb_valid[1]`` to ``o_rb_pop[1]``
     - ``114eff4``
   * - ``l2_wbb-D``
     - global routing; detailed routing stopped unfinished in its first pass
     - 34,803
     - +221.0
     - not run
     - not run
     - +15.3 (both corners)
     - 0
     - not run
     - ``i_alloc_valid`` to ``t2_match_r[29]``
     - ``42154f9``
   * - ``l2_mem_axi-D``
     - routed
     - 27,411
     - +71.9
     - +551.6
     - +55.5
     - +7.1
     - 0
     - 0
     - ``_43745_`` to ``r1_data_r[81]``
     - ``bbda39b``
   * - ``l2_sys-D``
     - global routing; detailed routing not run
     - 58,297
     - +53.1
     - not run
     - not run
     - +27.0 (both corners)
     - 0
     - not run
     - ``finish_r[14]`` to ``o_rsp[46]``
     - ``13f1c10``
   * - ``l2_maint-D``
     - routed
     - 3,204
     - +506.7
     - +632.4
     - +30.4
     - +12.9
     - 0
     - 0
     - ``i_again`` to ``o_set_want``
     - ``076176f``
   * - ``l2_atomic-D``
     - routed
     - 6,842
     - +250.9
     - +832.3
     - +13.2
     - +5.8
     - 0
     - 0
     - ``i_fp_old[27]`` to ``u_fadd32.s1_small_r[0]``
     - ``9973272``
   * - ``regs-D``
     - routed
     - 11,897
     - +98.3
     - +432.6
     - +20.4
     - +8.3
     - 0
     - 0
     - ``i_apb_paddr[3]`` to ``rdata_r[15]``
     - ``076176f``
   * - ``regs-I``
     - routed
     - 12,239
     - +93.9
     - +433.3
     - +23.1
     - +9.9
     - 0
     - 0
     - ``i_apb_paddr[4]`` to ``o_maint_req``
     - ``076176f``
   * - ``reconfig-D``
     - routed
     - 6,926
     - +428.3
     - +604.2
     - +27.8
     - +12.0
     - 0
     - 0
     - ``i_commit_req`` to ``o_reject``
     - ``076176f``
   * - ``reconfig-I``
     - routed
     - 6,924
     - +414.6
     - +595.4
     - +23.7
     - +7.6
     - 0
     - 0
     - ``i_maint[71]`` to ``o_reject``
     - ``076176f``
   * - ``sys_d-D``
     - routed
     - 22,493
     - +96.7
     - +595.2
     - +26.0
     - +2.8
     - 0
     - 0
     - ``i_wstrb[27]`` to ``u_rd.full_r``
     - ``c6d584d``
   * - ``sys_i-D``
     - routed
     - 10,318
     - +247.6
     - +521.1
     - +41.8
     - +20.1
     - 0
     - 0
     - ``i_rst_n`` to ``o_slc_wready[3]``
     - ``076176f``

Of the 34 builds, 20 are routed clean. Twelve of them were run from earlier
commits and not run again after the changes to the layout settings
(``xbar_in-D``, ``xbar_alloc-D``, ``xbar_out-D`` and ``l2_atomic-D`` at
``9973272``, ``regs-D``, ``regs-I``, ``reconfig-D``, ``reconfig-I``,
``sys_i-D`` and ``l2_maint-D`` at ``076176f``, ``sys_d-D`` and
``l2_tag_back-D`` at ``c6d584d``). The RTL file of each of their units is the
same at its commit and at the head of main, and none of their units sets a
setting of section 7.1 that changed since, so the config gives them the same
flow. They were run one at a time with 2 cores each, where ``make pnr`` now
gives a build up to 4. Eight were run from the commits in their rows
(``xbar_dst-D``, ``xbar_voq-D``, ``l2_data_rsp-D``, ``l2_mem_axi-D``,
``l2_tag_back-I``, ``l2_inq_part-D``, ``l2_inq_store-D`` and ``l1_lines-D``),
and the config
of their units is the same at the head of main. With the hold cells and the
margin of 30 ps ``l2_mem_axi-D`` meets hold at the fast corner by 7.1 ps, so
23 ps of the margin is lost between the repair after global routing and the
routed parasitics. In ``l1_mshr-D``, routed with a margin of 10 ps, the
routed hold at the fast corner was 17.8 ps below the figure after global
routing (-8.1 ps against +9.7 ps); it now repairs with 30 ps, as does
``l2_sys-D``, and neither was routed with it.

The other 13 builds meet at both corners after global routing and have no
routed result, so ``make pnr`` fails. The detailed router holds every worker
of a batch until the batch ends, and a batch is a quarter of the die
(``FlexDR::getBatchInfo`` gives a 2 x 2 checkerboard in the OpenROAD source
that was read; the installed binary was not inspected). Its memory therefore
grew through the first quarter of its first pass and then levelled off: peaks
of 6.5 GB in ``l2_inq_store-D`` (8,667 cells), 10.3 GB in ``l1_lines-D``
(29,308 cells), 10.9 GB in ``l2_mshr_lines-D`` (34,876 cells, first pass) and
13.9 GB in ``l1_mshr-D`` (23,529 cells), each run beside at most one other
router. The macros and the low utilization of several builds widen the die,
and so the batches. ``make pnr`` therefore runs one build for every 14 GB of
memory, which is one at a time on a machine of 24 GB, and detailed routing
of a build of about 30,000 cells took 60 to 90 minutes on three cores. A run
of every build one after another was not made or timed.

8. Failing paths and open points
================================

8.1 DR-12
---------

DR-12 expects stage T2 of the tag pipeline (SECDED check, 16-way compare and
victim select) to take about 2.0 ns. The ``l2_tag-D`` layout refutes it at 64
sets. The table gives the worst setup slack into each group of T3 registers,
which hold the results of T2, read by ``report_checks`` on ``3_place.odb``
with placement parasitics.

.. list-table:: Stage T2 of the tag pipeline, l2_tag-D
   :header-rows: 1

   * - T3 register
     - T2 function
     - Endpoints
     - Worst slack (ps)
   * - ``t3_victim_r``
     - Victim select (LRU and allowed ways)
     - 4
     - 250.6
   * - ``t3_msel_r``
     - Maintenance select
     - 16
     - 273.3
   * - ``t3_bad_tag_r``
     - Corrected tag of the failing way
     - 27
     - 467.3
   * - ``t3_lru_r``
     - LRU state with forwarding
     - 15
     - 537.0
   * - ``t3_hit_r``
     - 16-way compare
     - 16
     - 551.6
   * - ``t3_synd_r``
     - SECDED syndrome
     - 7
     - 555.9
   * - ``t3_victim_valid_r``
     - Any allowed way
     - 1
     - 668.8
   * - ``t3_row_r``
     - Corrected row
     - 608
     - 784.1

The worst T2 path starts at bit 68 of ``t2_op_r``, which fans out through five
buffers to about 230 loads, and ends at the victim after 15 logic cells.
At 256 sets the tag RAM becomes ``fakeregfile_128x64`` tiles and the LRU
select grows by two levels, which has not been laid out.

The table is that of the ``l2_tag-D`` layout and has not been measured again
since. T2 now registers a failing-way flag per way (``t3_bad_r``) in place of
the corrected tag, and the back end picks the tag of the lowest failing way
at T3 into ``t4_bad_tag_r``. The way mask, the frozen ways and the T4 set
compare are taken at T1 into T2 registers, and the victim select is a tree
of node decisions.

8.2 Failing paths
-----------------

No build of section 7.2 fails its timing after global routing at its
commit there; at each of those commits the unit's RTL files and
``rtl/common`` are those of the delivered RTL.
The margins of 15 ps or less after global routing, which routing can take
away, are those of ``l1_data-D`` (setup +3.8 ps), ``l1_pipe-D`` (+9.7 ps),
``l2_tag_front-D`` (+11.1 ps setup, +10.5 ps hold), ``l2_mshr_table-D``
(+0.9 ps) and ``l2_mshr_lists-D`` (+1.4 ps). The one routed build that
misses is ``l1_mshr-D`` at ``af9a36c``, with a hold margin of 10 ps: hold
fails by 8.1 ps at the fast corner from ``i_fill_idx`` to the write address
of a fill buffer macro, where global routing had given +9.7 ps. Its hold
margin is now 30 ps (section 7.1), and it was not routed again with it.

8.3 Paths across sub-unit boundaries
------------------------------------

Each sub-unit build gives every port 30% of the cycle, so a path is budgeted
for one boundary. A path that crosses two or more boundaries in one cycle is
timed by ``make synth-whole``, which takes the whole L1 (4 slices, variants D
and I), the whole slice (64 sets, variants D and I) and the crossbar (4 x 4
with the host port) through the flow's own synthesis with the layout config.
The L1 differs by variant in the fence tokens, and the slice in
``pbl_l2_sys`` and the T3 decision. ``syn/whole_sta.tcl`` then times each
netlist at the slow corner with the layout SDC, so the clock (1876 ps) and
the port budgets (563 ps) are those of the sub-unit builds. As in global
placement, the buffers of synthesis are removed and the ports are buffered.
``repair_design -pre_placement`` builds the fan-out trees.

The netlist has no wires, so every cell delay and setup check is raised by
1/0.7 (``set_timing_derate``), and the clock period is not changed. A path
then meets only if its logic fits in 70% of the time it has, and 30% is
left for wires. The gates are sized against these delays with the move
sequence of the flow's floorplan step (``repair_timing -setup``).
``syn/whole_report.py`` prints the table below and every failing endpoint
with its startpoint and slack. The target fails on a failing endpoint, a
missing report or a line that it cannot parse.

The table gives each whole unit at ``157b4f4``, the first commit at which
every build ran through the sizing step, and at ``b20866a``, after the
changes listed in the next table. The L1 was run again at ``0dfac7a``,
where it met in both variants, and at ``af9a36c``, whose RTL is the
delivered RTL: there variant D meets by 0.1 ps and variant I fails by
18.1 ps at 40 endpoints, all in the token arbiter of the fence engine, from
a ``F_TOKEN`` state bit through the 64-warp round-robin pick into the token
mask (``mask_r``) and the token warp register (``o_tok_warp``). The fence
engine's RTL is the same at both commits; the L1 around it changed in its
pipeline, data array and MSHRs, and the synthesis and sizing of the whole L1
gave this path 18.4 ps less. The slice and the crossbar were not run on the
delivered RTL. Cells and flip-flops are those of
synthesis, before the fan-out trees. In the slice the sizing step ends with
RSZ-0062 (not every violation repaired) after about 1,300 moves, and moved
the worst slack of ``l2_slice-D`` at ``157b4f4`` from -275.7 ps to
-191.4 ps (51 ps and 87 ps in ``l1-D`` and ``l1-I``). At ``b20866a`` it moved
``l2_slice-D`` from -159.3 ps and 126 failing endpoints to -73.6 ps and 29.

.. list-table:: Whole units at the reduced size
   :header-rows: 1

   * - Build
     - Commit
     - Cells
     - Flip-flops
     - Macros
     - Worst slack (ps)
     - Failing endpoints
   * - ``l1-D``
     - ``157b4f4``
     - 128,501
     - 16,122
     - 110
     - -84.5
     - 36
   * - ``l1-D``
     - ``b20866a``
     - 129,286
     - 16,122
     - 110
     - -68.7
     - 1
   * - ``l1-D``
     - ``0dfac7a``
     - 129,922
     - 16,250
     - 110
     - +20.1
     - 0
   * - ``l1-D``
     - ``af9a36c``
     - 124,360
     - 16,291
     - 110
     - +0.1
     - 0
   * - ``l1-I``
     - ``157b4f4``
     - 129,391
     - 16,193
     - 110
     - -80.8
     - 68
   * - ``l1-I``
     - ``b20866a``
     - 130,048
     - 16,257
     - 110
     - -26.9
     - 10
   * - ``l1-I``
     - ``0dfac7a``
     - 131,152
     - 16,513
     - 110
     - +0.3
     - 0
   * - ``l1-I``
     - ``af9a36c``
     - 125,896
     - 16,554
     - 110
     - -18.1
     - 40
   * - ``xbar-D``
     - ``157b4f4``
     - 227,993
     - 33,143
     - 52
     - -215.7
     - 859
   * - ``xbar-D``
     - ``b20866a``
     - 228,720
     - 33,163
     - 52
     - +128.5
     - 0
   * - ``l2_slice-D``
     - ``157b4f4``
     - 432,515
     - 67,682
     - 115
     - -191.4
     - 4,808
   * - ``l2_slice-D``
     - ``b20866a``
     - 438,519
     - 68,435
     - 115
     - -73.6
     - 29
   * - ``l2_slice-I``
     - ``157b4f4``
     - 497,995
     - 75,888
     - 125
     - -446.7
     - 7,691
   * - ``l2_slice-I``
     - ``b20866a``
     - not finished
     - not finished
     - not finished
     - not finished
     - not finished
   * - ``l2_slice-I``
     - ``ff2cda0``
     - 498,125
     - 76,642
     - 125
     - -148.2
     - 3,457

The next table groups the failing endpoints of the sized runs at
``157b4f4`` by startpoint and endpoint registers, with the worst slack in
variant D and I (a dash where the group does not fail), and gives the change
made after that run. The synthesized netlist keeps no names inside a path,
so the route between the ends is read from the RTL. A register that
synthesis renamed is given by the RTL register it holds. A figure given for
a sub-unit alone comes from ``syn/whole_sta.tcl`` run on that sub-unit with
the port budgets of the layout SDC, which is not a project target.

.. list-table:: Failing paths of the whole units at 157b4f4
   :header-rows: 1

   * - Build
     - Path
     - Worst slack D, I (ps)
     - Change after 157b4f4
   * - ``l1``
     - ``i_sm_req`` (warp) through the fence-busy select of ``pbl_l1_pipe``
       into the fence state of ``pbl_l1_fence`` (``fstate_r``)
     - -84.5, -80.8
     - The pipeline offers a fence without the busy select and the fence
       engine takes it only into a warp with no fence (``fence_take``)
   * - ``l1``
     - ``i_sm_req`` (warp) through the fence-busy select to
       ``o_sm_req_ready``
     - -6.8, -36.1
     - None. The ready still selects the busy bit of the warp
   * - ``l1``
     - ``wait_phase_r`` and ``gen_busy_r`` through the release condition
       into ``fstate_r``, ``rsp_warp_r`` and ``mask_r`` of ``pbl_l1_fence``
     - -1.2, -51.6
     - A registered release condition per warp (``gen_clear_r``), and the
       acquire bump takes the load flag directly
   * - ``xbar``
     - ``i_sm_part`` through the drain token of ``pbl_xbar_in``, the
       arbiters of ``pbl_xbar_out`` and the grant back into every input
       stage
     - -215.7, (one build)
     - The drain token takes its partition from a register
       (``drain_part_r``), the grant skips the lane overlap check, and the
       hold stall is registered (``held_stall_r``)
   * - ``l2_slice``
     - Read request at the head of the MSHR table's read queue through
       ``pbl_l2_mem_axi`` (AR queue, read table, ``rd_dirty_r``,
       ``rq_cnt_r``) and, in variant I, ``pbl_l2_sys``, back into the read
       counts and queues of ``pbl_l2_mshr_table``
     - -188.3, -446.7
     - The read request leaves the table and the line store from registers
       (``mrd_valid_r``, ``read_line_r``). ``l2_mem_axi-D`` alone meets
       with +123.5 ps
   * - ``l2_slice``
     - ``i_mem_r`` through the fill-space check to ``o_mem_rready`` and
       the beat registers of ``pbl_l2_mem_axi``
     - -191.0, -293.1
     - Beats enter a two-entry R buffer and RREADY follows its count
   * - ``l2_slice``
     - ``u_fadd32.s2_lz_r`` to ``o_sum`` (normalize and round) in the
       atomic unit of each bank, and in ``pbl_l2_sys`` in variant I
     - -185.9, -256.9
     - None
   * - ``l2_slice``
     - Bank result ``st_r`` into stage 1 of the fp adders
       (``s1_small_r``)
     - -191.4, -172.0
     - The adders take staged operands (``i_fp_old``), clamp both shifts
       in parallel and take the sticky bit from a mask.
       ``l2_data_bank-D`` alone meets with +67.9 ps
   * - ``l2_slice``
     - Bank result ``st_r`` into stage 1 of the integer ALU
       (``s1_sum_hi1_r``, ``s1_sum_lo_r``)
     - -188.0, -75.1
     - None
   * - ``l2_slice``
     - ``finish_r`` of ``pbl_l2_sys`` into the entry state, error and
       ready queue of ``pbl_l2_mshr_table``
     - \-, -305.2
     - None
   * - ``l2_slice``
     - Bank queue head ``q_rd_r`` into the bank's own state (``st_r``,
       ``q_count_r``, ``fb_count_r``) and into ``closing_r`` and
       ``queued_r`` of ``pbl_l2_slice``
     - -180.0, -117.2
     - The issue count leaves the bank from a register. The paths inside
       the bank are unchanged
   * - ``l2_slice``
     - ``i_quota`` through the quota compare into the T4 decision
     - -159.5, -295.4
     - The quota is sampled at T2 (``t3_quota_r``). ``l2_tag`` alone
       meets with +137.2 ps
   * - ``l2_slice``
     - ``i_way_mask`` into the victim select
     - -125.6, \-
     - The way mask and the frozen ways are sampled at T1
   * - ``l2_slice``
     - ``i_req_flit`` into the head windows and ``o_head_clear`` of
       ``pbl_l2_inq_part``
     - -119.0, -111.1
     - Window slots and space are worked out from flip-flops, and each
       queue compares its next heads with every head set before the grant.
       ``l2_inq`` alone meets with +71.6 ps
   * - ``l2_slice``
     - T4 command into the list heads and counts of ``pbl_l2_mshr_lists``
     - -94.9, -175.3
     - List pops are applied a cycle later from registers
       (``pop_valid_r``)

The next table gives every failing endpoint group at ``b20866a``. The run
of ``l2_slice-I`` at that commit had not finished, and its groups at
``ff2cda0`` are given in the table after it.

.. list-table:: Failing paths of the whole units at b20866a
   :header-rows: 1

   * - Build
     - Path
     - Endpoints
     - Worst slack (ps)
   * - ``l1-D``, ``l1-I``
     - ``i_sm_req`` (warp) through the fence-busy select to
       ``o_sm_req_ready``
     - 1, 1
     - -68.7, -10.4
   * - ``l1-I``
     - ``u_fence.fstate_r`` to ``u_fence.fstate_r`` (fence arbitration)
     - 5
     - -26.9
   * - ``l1-I``
     - ``u_fence.token_cnt_r`` to ``u_fence.fstate_r`` and
       ``u_fence.rsp_warp_r``
     - 4
     - -19.0
   * - ``l2_slice-D``
     - Read data of the target RAM of ``pbl_l2_mshr_lists`` through the
       replay offered to T0 and the T0 grant into ``o_head_clear`` of
       ``pbl_l2_inq_part``
     - 6
     - -73.6
   * - ``l2_slice-D``
     - ``i_req_flit`` to ``o_head_clear`` of ``pbl_l2_inq_part``
     - 1
     - -36.4
   * - ``l2_slice-D``
     - ``u_fadd32.s2_lz_r`` to ``u_fadd32.o_sum`` in the atomic unit of a
       bank
     - 21
     - -33.2
   * - ``l2_slice-D``
     - Bank result ``st_r`` to ``s1_sum_lo_r`` of the integer ALU
     - 1
     - -12.4

.. list-table:: Failing paths of the variant I slice at ff2cda0
   :header-rows: 1

   * - Path
     - Endpoints
     - Worst slack (ps)
   * - ``finish_r`` of ``pbl_l2_sys`` through the completion select into
       the ready queue, entry state, fetch, dirty, error and pending masks
       of ``pbl_l2_mshr_table``
     - 2,526
     - -148.2
   * - ``u_fadd32.s2_lz_r`` to ``u_fadd32.o_sum`` in the atomic unit of a
       bank
     - 107
     - -147.3
   * - A flip-flop that synthesis renamed into ``rq_mask_r``,
       ``rq_cnt_r`` and ``rd_sector_r`` of ``pbl_l2_mem_axi``
     - 796
     - -104.9
   * - ``u_fadd32.s2_lz_r`` to ``u_fadd32.o_sum`` in ``pbl_l2_sys``
     - 23
     - -76.2
   * - Bank queue head ``q_rd_r`` to ``fb_count_r`` and ``q_count_r`` of
       the bank
     - 4
     - -27.5
   * - ``i_req_flit`` to ``o_head_clear`` of ``pbl_l2_inq_part``
     - 1
     - -21.8

The input queue's ``o_head_clear`` was replaced after ``ff2cda0`` by same-set
results that the queues register, so the last group no longer exists in
that form. The sub-unit ``l2_sys-D`` alone meets at ``ff2cda0`` with +106.2 ps
(54,346 cells, 7,445 flip-flops), so every failing path of the variant I
slice crosses more than one sub-unit boundary or lies outside
``pbl_l2_sys``.

The ready path of the L1 became worse after the fence offer (-6.8 ps to
-68.7 ps in variant D), although its logic is the same. Synthesis now builds
the busy select as a two-level decoder shared with the fence engine's
per-warp take, with six gates after the select in place of two.

8.4 Not run
-----------

The following were not run in this state of the RTL:

* Detailed routing of every build that section 7.2 does not list as
  routed. For those builds there is no routed timing, no fast-corner setup
  figure and no router DRC count.
* ``make pnr`` as one run of every build on one commit. The builds of
  section 7.2 were run one by one, from the commits in their rows.
* The gate-level ``rand_small`` (``make gate-test``) with the crossbar, L1
  or slice netlist, in both variants (section 9.3).
* Layouts at full size. Only ``make synth`` (section 6) covers them.

9. Gate-level netlist
=====================

``make gate-synth`` maps each unit once at the reduced size with the commands
of ``syn/synth.tcl``: ``pbl_l1``, ``pbl_l2_slice``, ``pbl_xbar``,
``pbl_regs``, ``pbl_reconfig`` and ``pbl_sys_d`` or ``pbl_sys_i``. The slice
takes its number from ``i_slice_id`` and the L1 has no per-instance
parameter, so one netlist serves every instance. ``pbl_top_d``, ``pbl_top_i``
and ``pbl_core`` hold no flip-flop and stay in RTL around the netlists. Each
netlist declares the parameters of its RTL module with the values it was
built for and stops the simulation if an instance asks for others.

The standard-cell models are written from the Liberty functions at build
time. The fakeram7 and fakeregfile macros have models of their own in
``dv/gate``, which follow the behavioural branch of the SRAM wrappers and
make the array unknown on an unknown enable or address.

``make gate-test`` builds ``dv/top/tb.sv`` on the netlists of a variant in
Verilator with the flags of ``dv/run.py`` and runs ``rand_small``. The units
named in ``GATE_UNITS_d`` or ``GATE_UNITS_i`` are taken as netlists and the
others stay in RTL, so that one unit can be run at a time (for example
``make gate-test-d GATE_UNITS_d=l1``). ``make gate-xstart`` starts each unit
netlist from X in Icarus Verilog, holds reset for one cycle with every input
idle (readies high, everything else low) and then checks for 400 cycles that
every valid, ready, credit, busy, done, request, acknowledge, interrupt and
error output of the unit is 0 or 1.

9.1 Unit netlists
-----------------

The table gives the unit netlists of ``make gate-synth-d`` and
``make gate-synth-i`` on the RTL of ``ff72ed8``. Cells include the macros.
CPU time is that of one Yosys run.

.. list-table:: Unit netlists at the reduced size
   :header-rows: 1

   * - Unit
     - Cells D
     - Flip-flops D
     - Macros D
     - CPU s D
     - Cells I
     - Flip-flops I
     - Macros I
     - CPU s I
   * - ``regs``
     - 8,448
     - 1,725
     - 0
     - 28
     - 8,210
     - 1,725
     - 0
     - 29
   * - ``reconfig``
     - 5,245
     - 937
     - 0
     - 16
     - 5,000
     - 935
     - 0
     - 16
   * - ``sys_d``, ``sys_i``
     - 19,616
     - 3,539
     - 4
     - 51
     - 5,858
     - 922
     - 0
     - 9
   * - ``xbar``
     - 202,136
     - 33,374
     - 52
     - 278
     - 179,458
     - 28,788
     - 48
     - 274
   * - ``l1``
     - 127,091
     - 15,291
     - 110
     - 307
     - 127,739
     - 15,362
     - 110
     - 336
   * - ``l2_slice``
     - 429,499
     - 67,256
     - 115
     - 966
     - 473,484
     - 74,825
     - 125
     - 1,077

With four L1 and four slice instances, the reduced top is about 2.5 million
cells in variant D and 2.6 million in variant I. The slice took 3.2 GB
(D) and 3.5 GB (I) in Yosys.

9.2 Start from X
----------------

The table gives the results of ``make gate-xstart-d`` and
``make gate-xstart-i`` on the netlists of section 9.1, run a few units at a
time through ``GATE_UNITS_d`` and ``GATE_UNITS_i`` so that one Icarus
compile ran at once. The memory column is the peak of the Icarus compile,
which is the largest step.

.. list-table:: Gate-level start from X
   :header-rows: 1

   * - Unit
     - Outputs checked
     - Result D
     - Result I
     - Compile GB (D, I)
   * - ``regs``
     - ``o_apb_pready``, ``o_apb_pslverr``, ``o_commit_req``, ``o_maint_req``,
       ``o_irq``
     - pass
     - pass
     - 0.17, 0.16
   * - ``reconfig``
     - ``o_busy``, ``o_commit_busy``, ``o_err``, ``o_commit_done``,
       ``o_maint_done``, ``o_drain_req``, ``o_quiesce_req``
     - pass
     - pass
     - 0.11, 0.10
   * - ``sys_d``
     - ``o_awready``, ``o_wready``, ``o_bvalid``, ``o_arready``, ``o_rvalid``,
       ``o_req_valid``, ``o_rsp_ready``
     - pass
     - not in variant
     - 0.35
   * - ``sys_i``
     - ``o_slc_arready``, ``o_slc_awready``, ``o_slc_wready``,
       ``o_slc_bvalid``, ``o_slc_rvalid``, ``o_sys_awvalid``,
       ``o_sys_wvalid``, ``o_sys_bready``, ``o_sys_arvalid``,
       ``o_sys_rready``
     - not in variant
     - pass
     - 0.11
   * - ``xbar``
     - ``o_src_credit``, ``o_slice_valid``, ``o_rsp_ready``, ``o_dst_valid``
     - pass
     - pass
     - 3.6, 3.2
   * - ``l1``
     - ``o_sm_req_ready``, ``o_sm_rsp_valid``, ``o_xreq_valid``,
       ``o_xrsp_ready``, ``o_sm_idle_req``, ``o_init_done``
     - pass
     - pass
     - 2.3, 2.3
   * - ``l2_slice``
     - ``o_req_credit``, ``o_rsp_valid``, ``o_mem_awvalid``,
       ``o_mem_wvalid``, ``o_mem_bready``, ``o_mem_arvalid``,
       ``o_mem_rready``, ``o_sys_arvalid``, ``o_sys_awvalid``,
       ``o_sys_wvalid``, ``o_sys_bready``, ``o_sys_rready``,
       ``o_maint_busy``, ``o_init_done``, ``o_bucket_busy``
     - pass
     - pass
     - 7.6, 8.4

Every unit passes in both variants. With no reset cycle
(``+reset_cycles=0``), ``pbl_reconfig`` leaves its seven checked outputs
unknown and the bench fails, so the check can fail. The top is not started
from X as one netlist, because Icarus needs about 18 kB of memory per cell
to compile a netlist, which is about 45 GB for the reduced top. A unit alone
with idle inputs differs from the unit in the top, where a payload can be X
while its valid is low, so an output that depends on such a payload is not
covered.

9.3 Top-level test
------------------

The table gives the runs of ``make gate-test-d`` and ``make gate-test-i``
on the netlists of section 9.1, each with the units listed as netlists and
every other unit in RTL. Times are wall clock and CPU for the Verilator
build and for ``rand_small`` at seed 1.

.. list-table:: Gate-level top-level test
   :header-rows: 1

   * - Variant
     - Netlists
     - Build s (CPU s)
     - Run s (CPU s)
     - Result
   * - D
     - ``regs``, ``reconfig``, ``sys_d``
     - 846 (1,219)
     - 39 (38)
     - pass, 1,250 loads checked
   * - D
     - ``regs``, ``reconfig``, ``sys_d``, ``xbar``, ``l1``
     - stopped after 2,809 (1,607)
     - not run
     - not run
   * - I
     - ``regs``, ``reconfig``, ``sys_i``
     - 765 (1,123)
     - 37 (37)
     - pass, 1,250 loads checked

Each row was run with ``GATE_UNITS_d`` or ``GATE_UNITS_i`` set to its
netlists. The build with the crossbar and L1 netlists was still in the
Verilator step when it was stopped, at 5.3 GB and with no C++ written,
against 222 s for that step with the three small netlists of variant D. No
build that holds the crossbar, L1 or slice netlist has run to its end, so
those units have no gate-level top-level test. The whole set of netlists
was not built in either variant.
