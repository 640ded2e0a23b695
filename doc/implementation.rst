==============
Implementation
==============

Each unit is synthesized at full size on its own and timed at the slow corner
by ``make synth``. Yosys reads the RTL through ``read_slang`` with
``PBL_MACROS`` defined, flattens the unit, maps it to the ASAP7 RVT standard
cells of the OpenROAD flow platform and keeps every SRAM wrapper instance as
platform macros. OpenSTA then times the netlist at 533 MHz (1876 ps) with the
slow (SS) cell libraries and the macro libraries. The reduced layout build is
set up for the OpenROAD flow from one config and one SDC, and ``make pnr``
runs it unit by unit.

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
their loads directly. The slack figures below are pessimistic for that
reason, and layout buffering will recover part of them.

3. SRAM macros
==============

With ``PBL_MACROS`` defined, ``pbl_sram_sp`` and ``pbl_sram_2p`` instantiate
platform macros in place of the behavioural model, which is kept unchanged for
simulation, lint and elaboration. Each wrapper picks the macro shape that
needs the fewest macros and, among those, the least area. Arrays deeper than
the macro are split into row tiles selected by the upper address bits, with
the read tile registered for the output multiplexer. Arrays wider than the
macro are split into column tiles, and the unused top bits of the last column
are tied to zero.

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

The macros assume that read data holds while the port is idle, as the
behavioural model does. The platform's Verilog models of the macros do not
do this, so a gate-level simulation needs its own macro models. The branch
has been elaborated with slang and synthesized, but it has not been simulated.

The table lists the arrays of each unit and the macros they become.

.. list-table:: Arrays and macros per unit
   :header-rows: 1

   * - Unit
     - Array (instances)
     - Depth x width (granule)
     - Macro
     - Macros
   * - L1
     - Data way banks (32)
     - 128 x 256 (8)
     - ``fakeram7_128x64``
     - 1,024
   * - L1
     - Tag arrays (8)
     - 128 x 30
     - ``fakeregfile_128x64``
     - 8
   * - L1
     - MSHR targets (1)
     - 256 x 19
     - ``fakeregfile_128x64``
     - 2
   * - L1
     - Fill buffers (8)
     - 32 x 256
     - ``fakeregfile_64x64``
     - 32
   * - L1
     - Store slot data (2)
     - 8 x 1152
     - ``fakeregfile_64x64``
     - 36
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
     - Bank queue, fill and response payloads (12)
     - 16 or 8 x 256
     - ``fakeregfile_64x64``
     - 48
   * - L2 slice
     - Data response payload (1)
     - 8 x 256
     - ``fakeregfile_64x64``
     - 4
   * - L2 slice
     - Write-back buffer (4)
     - 16 x 288
     - ``fakeregfile_64x64``
     - 20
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
     - ``fakeregfile_64x64``
     - 68

The totals are 1,102 macros for the L1, 207 for the L2 slice and 264 for the
crossbar. The register block has no RAM. The L1 count is the one found in the
synthesized netlist, and the slice and crossbar counts follow from the same
selection rule applied to their wrapper parameters.

The L1 way banks dominate the macro count. Their byte granule and the missing
write mask of ``fakeram7`` give 32 macros for each 128 x 256 bank, where one
masked macro would do. This is an open point for the specification (section
7).

4. Timing constraints
=====================

The table gives the constraints that ``syn/sta.tcl`` applies. The port budgets
assume that each unit input comes from a register in the neighbouring unit,
with some logic or wire before the boundary, and that each output goes to a
register through some logic. A budget of 30% of the period on each side leaves
40% for a path that passes straight through a unit.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clk`` on ``i_clk``
     - 1876 ps, ideal
   * - Input delay, max and min
     - 563 ps and 0 ps on every input except ``i_clk`` and ``i_rst_n``
   * - Output delay, max and min
     - 563 ps and 0 ps on every output
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 3.898 fF
   * - Cell libraries
     - ASAP7 RVT, SS corner (NLDM)
   * - Macro libraries
     - ``fakeram7_*`` and ``fakeregfile_*`` (one corner only)

Paths from ``i_rst_n`` are not timed. The reset net is unbuffered before
layout and would otherwise swamp the report, and the layout flow builds and
times it. Hold is reported but not judged, because the clock is ideal and no
hold buffering has been done.

5. Results
==========

The table gives the results measured by ``make synth``. Standard-cell area is
the Liberty area of the mapped cells. Macro area is the Liberty area of the
macros. WNS is the worst setup slack at the slow corner.

.. list-table:: Synthesis and timing results
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Standard-cell area (um2)
     - Macros
     - Macro area (um2)
     - WNS (ps)
     - Failing endpoints
   * - L1
     - 112,774
     - 14,189
     - 17,393
     - 1,102
     - 370,587
     - -69,230
     - 38,831
   * - L2 slice
     - 323,439
     - 61,866
     - 56,251
     - 207
     - 349,214
     - -167,999
     - 60,176
   * - Crossbar
     - not completed
     - 
     - 
     - 264
     - 60,542
     - not completed
     - 
   * - Registers
     - 13,572
     - 2,756
     - 2,479
     - 0
     - 0
     - -3,284
     - 1,204

The cell counts include the macros. The macro area of the crossbar is
computed from its macro list. The crossbar run was stopped in generic
synthesis after 21 minutes, so its cell count and slack are still open. The
L1 took 11 minutes of Yosys on a shared machine and the slice 28 minutes, 15
of them in ABC with a memory peak near 6 GB. The slice is past the 40,000
cells above which the requirements lay a block out at reduced size.

Every slack figure above comes from an unbuffered netlist (section 2). In the
L1, the pipeline advance net has 5,605 loads and a slew of 57 ns, which alone
accounts for most of the -69 ns. These figures show where the logic is deep,
but they are not a measure of the achievable frequency. Hold slack is -4.8 ps
at worst, on input-to-register paths with a 0 ps minimum input delay.

6. Worst paths
==============

The table gives the worst path groups of each completed unit. A group
collects the endpoints of one register or macro pin bus, and the slack is the
worst of the group.

.. list-table:: Worst path groups
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
     - Logic on the path
   * - L1
     - ``epoch`` (fence epoch)
     - Data-bank macro ``ce_in``
     - -69,230
     - Epoch compare, hit decision, pipeline advance (5,605 loads) and bank
       enable, about 32 cells in series
   * - L1
     - ``u_pipe.p3_op_r``
     - ``u_out.slot_cnt_r``, ``slot_idx``, slot RAM write mask
     - -56,263
     - P3 operation decode to the outbound slot allocation in one cycle
   * - L1
     - ``epoch``
     - Tag RAM write mask, ``u_mshr.count_r``, ``u_fence.store_cnt_r``,
       ``u_pipe.line_valid_r``
     - -45,668
     - Same epoch compare and advance, into the tag write and the counters
   * - L1
     - ``i_xrsp`` (crossbar response input)
     - Fill buffer macro write mask
     - -15,671
     - Response decode to the fill buffer write, after the 563 ps input budget
   * - L2 slice
     - ``u_tag.init_busy_r`` (tag init walk)
     - Tag RAM macro ``wmask_in``
     - -167,999
     - One AOI21 driving all 1,440 mask bits of the tag RAM tiles. This is a
       fan-out artefact of the unbuffered netlist, not deep logic.
   * - Registers
     - ``evt_r`` (registered slice events)
     - ``hit_count_r``, ``miss_count_r``
     - -3,284
     - Per-partition hit and miss sums over 16 slices, built as 16 indexed
       additions in series (about 70 cells)

7. Failing paths and open points
================================

Every unit that completed fails setup at 533 MHz. The paths below are
listed as failing. They are reported to their designers and are not relaxed
by any change to the clock.

.. list-table:: Failing paths
   :header-rows: 1

   * - Unit
     - Path
     - Status
   * - L1
     - Fence epoch to the data-bank enables, through the hit decision and the
       pipeline advance
     - Failing. The logic depth alone is about 32 cells, so buffering will
       not close it.
   * - L1
     - P3 operation to the outbound slot allocation
     - Failing. To be judged again on a buffered netlist.
   * - Registers
     - Slice event sums into ``hit_count_r`` and ``miss_count_r``
     - Failing. The sums need an adder tree or one more pipeline stage.

The slice report is dominated by such fan-out artefacts, and its deep-logic
paths (the DR-12 check of stage T2) have not yet been separated from them.
That check needs a buffered netlist.

The following points are open for the specification:

* The ASAP7 ``fakeram7`` macros have no write mask, so a single-port array
  with a byte granule needs one macro column per byte. The L1 way banks become
  1,024 macros per SM, against the DR-13 aim of sector-wide columns. A masked
  single-port macro, or ``fakeregfile`` macros used as single-port arrays,
  would bring this to 32 or 128 macros.
* Small payload buffers (8 to 17 entries) also become macros, because every
  wrapper instance is mapped. The crossbar has 264 macros of 64 x 64 bits,
  about 1.08 Mbit of macro capacity for 0.63 Mbit of payload.
* The slack figures need a buffered netlist before they can be used for
  sign-off. The layout flow gives one.

8. Layout set-up
================

The OpenROAD flow is set up in ``syn/config.mk`` and ``syn/constraint.sdc``.
The config selects one unit through ``PBL_UNIT`` (``l1``, ``l2_slice``,
``xbar`` or ``regs``) and one variant through ``PBL_VARIANT`` (``D`` or
``I``), at the reduced build size of 4 SMs and 4 slices of 128 KiB. One SDC
serves every unit. Its port budgets are those of section 4, with separate
minimum and maximum delays, and it also constrains the reset input.

The table gives the flow settings that differ from the platform defaults.

.. list-table:: Flow settings
   :header-rows: 1

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, with ``-D PBL_MACROS``
   * - ``SYNTH_ARGS``
     - ``-noabc``
   * - ``ADDER_MAP_FILE``
     - empty
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - every ``fakeram7_*`` and ``fakeregfile_*`` macro of the platform
   * - ``CORNERS``
     - ``WC BC``, each with the macro libraries added
   * - ``MACRO_PLACE_HALO``
     - 2 2
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 30%, 0.60

``make pnr`` lays out the builds listed in ``PNR_BUILDS`` one after another,
each in ``build/syn/pnr/<unit>-<variant>``. The crossbar has no variant and is
laid out once.

``make pnr`` has not been run. The config and SDC have not been through the
flow, so the layout set-up is unproven, and no unit has a layout result.
