==============
Implementation
==============

Each unit is synthesized at full size on its own and timed at the slow corner
by ``make synth``. Yosys reads the RTL through ``read_slang`` with
``PBL_MACROS`` defined, flattens the unit and maps it to the ASAP7 RVT
standard cells of the OpenROAD flow platform. Arrays of more than 4,096 bits
become platform macros and smaller ones become flip-flops. OpenSTA then times
the netlist at 533 MHz (1876 ps) with the slow (SS) cell libraries and the
macro libraries.

The reduced build (4 SMs, 4 slices of 128 KiB) is laid out by ``make pnr`` in
the OpenROAD flow from one config (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). A unit of more than 40,000 cells at the reduced
size is laid out by its sub-units, from the same config and SDC. This applies
to the crossbar and the L2 slice. ``make flops`` counts the flip-flops and
macros of every sub-unit from elaboration alone.

1. Units and build sizes
========================

The table gives the units that ``make synth`` builds and their parameters.
The parameters not listed keep their defaults, which are the full build.

.. list-table:: Synthesized units
   :header-rows: 1

   * - Unit
     - Top module
     - Parameters
   * - L1
     - ``pbl_l1``
     - ``VARIANT`` = ``VARIANT_D``, ``NUM_SLICE`` = 16
   * - L2 slice
     - ``pbl_l2_slice``
     - ``SLICE_SETS`` = 256
   * - Crossbar
     - ``pbl_xbar``
     - ``NUM_SM`` = 16, ``NUM_SLICE`` = 16, ``HOST_PORT`` = 1
   * - Registers
     - ``pbl_regs``
     - ``NUM_SM`` = 16, ``NUM_SLICE`` = 16, ``SLICE_SETS`` = 256

The next table gives the layout builds of ``make pnr``. Each build is named
``<unit>-<variant>`` in ``PNR_BUILDS`` and takes the parameters that its
parent passes in the reduced build. A sub-unit without a variant parameter is
laid out once, as variant D.

.. list-table:: Layout builds
   :header-rows: 1

   * - ``PBL_UNIT``
     - Top module
     - Parameters
   * - ``regs``
     - ``pbl_regs``
     - ``VARIANT``, ``NUM_SM`` = 4, ``NUM_SLICE`` = 4, ``SLICE_SETS`` = 64
   * - ``l1``
     - ``pbl_l1``
     - ``VARIANT``, ``NUM_SLICE`` = 4
   * - ``l2_tag``
     - ``pbl_l2_tag``
     - ``VARIANT``, ``SLICE_SETS`` = 64
   * - ``l2_inq``
     - ``pbl_l2_inq``
     - none
   * - ``l2_mshr``
     - ``pbl_l2_mshr``
     - ``SLICE_SETS`` = 64
   * - ``l2_data_bank``
     - ``pbl_l2_data_bank``
     - ``SLICE_SETS`` = 64
   * - ``l2_wbb``, ``l2_mem_axi``
     - ``pbl_l2_wbb``, ``pbl_l2_mem_axi``
     - none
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

The whole units ``l2_slice`` and ``xbar`` remain selectable in the config.
Laying out by sub-units leaves the glue logic of ``pbl_l2_slice``,
``pbl_l2_back``, ``pbl_l2_data`` and ``pbl_xbar`` (mainly the destination
select of the response network) and the data response merge
(``pbl_l2_data_rsp``) without a layout of their own.

2. Synthesis flow
=================

The script ``syn/synth.tcl`` runs ``synth -flatten -noabc`` for the generic
netlist, maps flip-flops with ``dfflibmap`` to the SS sequential library and
maps the logic with ABC against the SS combinational libraries, with a delay
target of 1876 ps. The dont-use list of the platform (``*x1p*``, ``*xp*``,
``SDF*``, ``ICG*``) applies.

ABC uses the script ``syn/abc.script`` (structural hashing, choice computation
and delay-oriented mapping). The platform's ABC speed script could not be used
because the ABC bundled with this Yosys stops with a segmentation fault in
``&nf``, ``stime``, ``buffer`` and ``upsize`` on these units. The
netlist is therefore neither buffered nor sized, and high-fanout nets drive
their loads directly. Its slack figures say where logic is deep, and the
placed netlists of section 7 are the ones that count for timing.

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
become. The L1 arrays are left out because the L1 is being reworked.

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
flip-flops (13,056 bits). They now keep six head entries per partition in
flip-flops (4,896 bits) and every header in two header RAMs, one per
crossbar lane, at the address of its payload. A push goes straight into the
head entries while its queue has nothing waiting in RAM. Older entries are
read back in order, one per cycle across the slice, as the head entries
drain. Six entries cover the four issued operations in T1 to T4, the one
issuing at T0 and the two-cycle refill, so one partition can still issue
every cycle from a backlog. The ports and their timing are unchanged.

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

The reduced crossbar has 33,338 flip-flops, against 21,619 in the flow run of
the earlier RTL (section 7), because its destination payloads are now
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

6. Synthesis results
====================

The table gives the results of the last ``make synth`` run. That run used the
RTL before the changes of sections 3 and 4 (every wrapper mapped to macros,
16 queue headers per partition in flip-flops, the earlier L1), and
``make synth`` has not been run since. Standard-cell area is the Liberty area
of the mapped cells, and WNS is the worst setup slack at the slow corner on
the unbuffered netlist.

.. list-table:: Synthesis results, earlier RTL
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Standard-cell area (um2)
     - Macros
     - WNS (ps)
   * - L1
     - 112,774
     - 14,189
     - 17,393
     - 1,102
     - -69,230
   * - L2 slice
     - 323,439
     - 61,866
     - 56,251
     - 207
     - -167,999
   * - Crossbar
     - not completed
     - not completed
     - not completed
     - 264
     - not completed
   * - Registers
     - 13,572
     - 2,756
     - 2,479
     - 0
     - -3,284

The cell counts include the macros. The crossbar run was stopped in generic
synthesis after 21 minutes. The slice took 28 minutes, 15 of them in ABC with
a memory peak near 6 GB.

7. Layout results
=================

The crossbar is the only unit that has been through the flow. Its reduced
build was laid out whole, with ``make place`` from the main branch as of
15:50 UTC, before the changes of sections 3 and 4 and before the destination
select was rewritten as a flat AND-OR. Every wrapper of that RTL was mapped to
macros. The registers, the slice sub-units and the L1 have not been laid out,
because the flow runs one job at a time on the shared machine and the
crossbar run held it until after 18:00 UTC.

The table gives the reduced crossbar after synthesis in the flow.

.. list-table:: Reduced crossbar, flow synthesis
   :header-rows: 1

   * - Item
     - Value
   * - Cells (with macros)
     - 171,573
   * - Flip-flops
     - 21,619
   * - Macros
     - 72 ``fakeregfile_64x64``
   * - Standard-cell area
     - 37,836 um2
   * - Instances after global placement and its repair
     - 180,400

At 171,573 cells the crossbar is more than four times the 40,000-cell limit,
so ``make pnr`` now lays it out by sub-units (section 1). The whole run took
81 minutes in global placement alone (``3_3_place_gp``), with 24 routability
passes at a weighted congestion of 1.17.

The next table gives the run time of each step of the crossbar layout.

.. list-table:: Reduced crossbar, step times
   :header-rows: 1

   * - Step
     - Elapsed
   * - ``1_2_yosys``
     - 7 min 45 s
   * - ``2_1_floorplan``
     - 11 min 34 s
   * - ``2_2_floorplan_macro``
     - 15 min 56 s
   * - ``3_1_place_gp_skip_io``
     - 8 min 24 s
   * - ``3_3_place_gp``
     - 81 min (global placement)

The table gives the setup timing at the slow corner with placement
parasitics (``estimate_parasitics -placement``). The rows after global
placement and after resizing are the flow's own reports
(``3_global_place.rpt`` and ``3_resizer.rpt``). The diagnosis row was read by
the commands of ``syn/place_sta.tcl`` on the netlist after global placement,
with paths from ``i_rst_n`` left out of that analysis only. Resizing
inserted 340 buffers in 169 nets. Detailed placement had not finished when
this document was written.

.. list-table:: Reduced crossbar, setup timing
   :header-rows: 1

   * - Netlist
     - WNS (ps)
     - TNS (ps)
   * - After ``3_3_place_gp``
     - -2,847.5
     - -1,641,982.1
   * - After ``3_3_place_gp``, paths from ``i_rst_n`` left out
     - -2,654.2
     - -1,377,159.1
   * - After ``3_4_place_resized``
     - -2,772.5
     - -1,585,767.9

The worst path runs from ``i_rsp_valid[1]`` through the VOQ push enable
(``valid && ready``) to the write mask of the VOQ payload macros. The enable
drives every mask bit of both lanes' macros, 512 loads, and global placement
buffered it as a chain of 37 buffers (about 3.8 ns). The reset input meets
the same enable through ``o_ready``, and that path is the worst one after
resizing (-2,772.5 ps).


8. Failing paths and open points
================================

8.1 Crossbar
------------

The crossbar fails setup at 1876 ps after global placement and resizing
(section 7), with a best WNS of -2,772.5 ps. This is the first attempt at its
timing. The worst path and the changes made or
proposed are given in the table.

.. list-table:: Crossbar failing paths
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Status
   * - ``i_rsp_valid`` to the write mask of the VOQ payload macros, through
       the push enable (512 loads)
     - -2,654.2
     - The wrapper now ties the write mask of a single-granule
       ``pbl_sram_2p`` high and gates the write with the macro write enable
       alone, which removes the fan-out. Not yet rerun.
   * - ``i_rst_n`` to the same pins, through ``o_ready``
     - -2,772.5
     - Open. A registered ready, low in the cycle after reset, would take
       the reset input off this path.

8.2 Other units and DR-12
-------------------------

The registers, the L2 slice sub-units and the L1 have no placed netlist, so
they have no WNS or TNS. DR-12 (stage T2 of the tag pipeline with the SECDED
check, the 16-way compare and the victim select, about 2.0 ns) is therefore
neither confirmed nor refuted. It needs the ``l2_tag`` layout build.

The earlier ``make synth`` run (section 6) found failing paths in the L1 (the
fence epoch to the data-bank enables through the pipeline advance, and P3 to
the outbound slot allocation) and in the registers (the slice event sums).
The L1 is being reworked without a pipeline-wide advance, and the register
block now sums the events in a registered tree. Neither has been timed since.

8.3 Not run
-----------

The following were not run in this state of the RTL:

* ``make synth`` for any unit, including the crossbar, whose earlier run
  stopped in generic synthesis. The structure that slows it has not been
  isolated.
* ``make pnr`` for any build of ``PNR_BUILDS``, and ``make pnr-place-timing``.
* Routing, the fast-corner hold check and the gate-level test from X.
