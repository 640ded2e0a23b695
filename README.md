# Poblano-L2

Poblano-L2 is the scoped-coherence cache hierarchy of a 16-SM inference GPU:
sixteen 128 KiB sectored L1 data caches with fence engines, a 16 x 16
crossbar, and an 8 MiB write-back L2 in sixteen 512 KiB slices with far
atomics. It is written in SystemVerilog for one 533 MHz clock on ASAP7.

```
  SM 0 .. SM 15                          host: D AXI4 slave (pbl_sys_d)
     |  sm_req / sm_rsp / smem / idle           |
 +---v---------------+                          |
 | pbl_l1  x NUM_SM  |  P0..P4, 32 MSHRs,       |
 | pipe, mshr, fence |  epoch flash-invalidate  |
 +---+-----------^---+                          |
     | xreq      | xrsp (32 B flits, credits)   |
 +---v-----------+------------------------------v-----------+
 | pbl_xbar: hash -> 64 buckets -> slice table, hold queues,|
 |           per-destination VOQs, separable allocator      |
 +---+-----------^------------------------------------------+
     | 2 flits/clk, credits per partition
 +---v-----------+------------------------------------------+
 | pbl_l2_slice x NUM_SLICE                                 |
 |  inq (8 partition queues) -> tag T0..T4 -> mshr (96)     |
 |  maint (set walker), back: 4 sector banks (SECDED),      |
 |  atomics, write-back, pending writes, AXI4 master,       |
 |  I: host-coherent system-port engine                     |
 +---+------------------------------+-----------------------+
     | AXI4 256-bit per slice       | I: pbl_sys_i ACE5-Lite master
     v                              v
   HBM pseudo-channels            coherent host fabric

 pbl_regs (APB4, shadow and live configuration) + pbl_reconfig, o_irq
```

## Features

- L1: 8 ways, 128 B lines of four 32 B sectors, one coalesced warp request per
  cycle, 128 B hit data per cycle; write-through, no-write-allocate,
  update-if-hit stores; 32 MSHRs merging up to 8 warp requests; 3-bit epoch
  flash invalidation with a continuous scrub; per-warp fence counters with
  cumulative releases; shared-memory carveout of 0, 2, 4 or 6 ways on a plain
  SRAM port. Admission at P0 against registered reservations, with no
  pipeline-wide stall; data in 16 single-port banks of 256 x 256 bits.
- Crossbar: 32 B flits under credits, XOR-fold hash to 64 buckets and a bucket
  table, per-source order, token broadcast, hold queues for bucket migration,
  per-destination virtual output queues with a pipelined separable allocator.
- L2 slice: 16 ways, per-sector valid and per-byte dirty state (partial writes
  need no fill), five-stage tag pipeline with park, squash and reissue, 96
  MSHRs with per-partition quotas, write-back buffer and 64-entry pending-write
  table, SECDED on tags and data, far atomics (integer, fp32 and fp16x2 add),
  back-to-back replay of an MSHR's waiting requests.
- L2 maintenance engine: clean or clean-invalidate by partition, address
  range, host-coherent attribute, bucket or way mask, walking one set per
  tag-pipeline slot beside traffic; it shares its set walker with the variant I
  system acquire.
- Variant I system port: one ACE5-Lite master shared by the slices. Host-coherent
  lines are filled with ReadOnce, written through with WriteUniquePtl or
  WriteUniqueFull (the store is answered at B), and their atomics leave as
  AXI5 atomics, with fp adds as a compare loop.
- Variant D host port: AXI4 256-bit slave with INCR, WRAP and FIXED bursts,
  narrow beats and any strobes, one sector request per beat through the
  crossbar host source, 64-beat read buffer reserved before issue, 16 write
  bursts in flight, SLVERR on uncorrectable data.
- APB4 registers with shadow and live copies of the configuration, error
  logs, counters and interrupt; C header in `sw/pbl_regs.h`.
- Reconfiguration sequencer: a commit is checked whole and rejected with an
  error code, or performed step by step (idle the moving SMs, freeze and
  clean the moving ways, hold, drain and clean the moving buckets, flip the
  table, apply carveouts and the SM map) while other partitions run.

The documents are in `doc/` (reStructuredText, start at `doc/index.rst`):
`spec.rst` and `interface.rst` specify the block, the unit sections follow, and
`design_review.rst` keeps the review cases with their covering tests.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit; `pbl_d.f`, `pbl_i.f` (full size), `pbl_d_small.f`, `pbl_i_small.f` (4 SMs, 4 slices of 128 KiB) |
| `dv/` | Testbenches, BFMs, reference models, test lists, mutant table; `dv/tests/cases/` holds generated atomic vectors with their generator |
| `model/` | Murphi protocol models (`make model`) |
| `doc/` | Specification, interface, unit sections, verification plans |
| `syn/` | Elaboration checks, unit synthesis and timing (`make synth`), OpenROAD flow set-up (`make pnr`) |
| `sw/` | Register header |

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the four builds, waivers in
`rtl/lint.vlt` and in the files, each with its reason), `elab` (Yosys reads the
reduced build of each variant and must find no latch, combinational loop,
undriven or multiply driven net), `test` (every testbench under `dv/` listed by
its `tests*.txt`, on fixed seeds; `dv/run.py` sizes its parallelism from the
core count and memory), `mutants` (the rows of `dv/mutants/mutants.tsv` in
state `ci`) and `formal` (SymbiYosys proofs at small sizes of the common FIFO,
credit counter and round-robin arbiter, of the crossbar response buffer and
allocator, and of the L2 MSHR table at 4 MSHRs: order, nothing lost or
repeated, one MSHR per line, credit limits and an accept bound, all unbounded;
see `doc/formal.rst`). `make ci` prints the wall time of each stage. Verilator 5, slang, Yosys with
`read_slang`, SymbiYosys with bitwuzla, eqy and Python 3 must be on the path.

`make test` runs the 4 SM x 4 slice builds of both variants (`dv/top/d4x4`,
`dv/top/i4x4`) and one 16 SM x 16 slice build of each variant
(`dv/top/d16x16s`, `dv/top/i16x16s`), whose slices have 64 sets (128 KiB)
in place of 256. `make test-long` adds the long runs, the full-size
`d16x16` and `i16x16`, and the 1 SM x 1 slice bring-up builds
(`dv/top/d1x1`, `i1x1`). `make coverage` measures line and branch coverage
of the unit testbenches (`dv/coverage/run.py`, outside CI). `make model` runs the
protocol models with rumur (Debian package `rumur`), `make flops` counts
flip-flops and macros per sub-unit, and `make synth`, `make pnr`,
`make pnr-place-resized` and `make pnr-place-timing` run the implementation
flow. `make pnr` lays out the reduced build; the L1, the crossbar and the L2
slice are past 40,000 cells there, so they are laid out by their sub-units
from the one configuration and SDC in `syn/` (the tag pipeline as its front
and back halves; every build is listed in `doc/implementation.rst`). None of
these is part of CI.

## Measured results

The figures below were printed by the tests named, at seed 1, in the
`make test` step of the last `.ci/run` on an 8-core machine, unless the row
says otherwise.

| Target (requirement) | Measured | Test (make target) |
|---|---|---|
| L2 hit bandwidth, 85% of 16 x 32 B/clk with 16 SMs | 93.6% (D) and 93.7% (I) of 16 x 32 B/clk with 16 SMs and 64 sets per slice; 97.2% (D) and 97.4% (I) of 4 x 32 B/clk with 4 SMs | `hit_bw` in `dv/top/d16x16s`, `i16x16s`, `d4x4`, `i4x4` (`make test`) |
| Crossbar response network alone, uniform traffic | 96.0% of 16 x 32 B/clk | `dv/xbar` `uniform` (`make test`) |
| Miss path, 80% of one port at 300 cycles | 80.0% (both variants) with 4 SMs into one slice | `miss_bw` (`make test`) |
| GPU acquire, 4 cycles or fewer | worst 2; 4 under an acquire storm, also with 16 SMs; SYS acquire in variant I worst 106 cycles | `acq_latency`, `acq_storm` (`make test`); every `dv/l1` test checks it |
| Release, 10 cycles or fewer after the last write ack | worst 1 at the top level; worst 5 in `dv/l1` `dr19` under a hit stream | `rel_latency`, `dv/l1` `dr19` (`make test`) |
| Isolation: partition 1 keeps 90% while partition 0 shrinks from 8 to 4 ways, shrink within 12,000 cycles | 100.1% (D) and 100.3% (I) kept, shrink in 2,031 (D) and 2,001 (I) cycles, at 4 slices of 64 sets (1,024 dirty lines in all); full size not measured | `isolation` (`make test`); `isolation_long` in `dv/top/d16x16` (`make test-long`, not run on this RTL) |
| Replay of 16 waiting loads after a fill, last answer within 40 cycles | 28 cycles | `dv/l2` `replay_burst_dr20` (`make test`) |
| 533 MHz on ASAP7 | not met: `l2_wbb-D` misses by 113.2 ps; of the other reduced layout builds timed after global placement, every crossbar sub-unit, both system ports, the registers and the reconfiguration sequencer in both variants, the split tag pipeline, the L2 maintenance, atomic and memory-port units, `l1_rsp-D` and the registered fence engine meet (closest `l2_mem_axi-D`, +3.1 ps); the L1 pipeline and MSHRs missed by 711.6 and 451.0 ps before their boundary registers and were not placed since; several units were not placed | `make pnr-place-resized`, `make pnr-place-timing` (see `doc/implementation.rst` section 7) |

Lists of `make test-long` were run in part, on the RTL before this run's L1,
fence and tag pipeline changes; see the known issues.

## Known issues

Each line gives the issue and its reason. The design is not ready for release.

- Timing: `l2_wbb-D` misses setup by 113.2 ps on the posted-write lookup
  (`i_pw_line` to `o_pw_hit`, port to port). The L1 pipeline, MSHRs,
  outbound unit and line state have not been placed since their boundary
  registers (the pipeline and MSHRs missed by 711.6 and 451.0 ps before; the
  split pipeline has 14,877 instances and meets before global placement, but
  did not converge in global placement at 20% utilization). `l1_data-D` stops
  in the power grid step (PDN-0179). `l2_mshr-D` has 80,252 cells, twice the
  40,000-cell layout limit, and must be split. `l2_inq-D`, `l2_data_bank-D`
  and `l2_sys-D` were not placed. No build has been taken through clock tree
  synthesis and routing, so routed setup, hold, the fast corner, the router
  DRC count and the gate-level test from X were not run. `make synth`
  finishes for every unit at full size; its unbuffered slack figures are set
  by fan-out, and the variant D host port misses there by 6.0 ns on one net
  of 745 loads from `i_wvalid` (the placed `sys_d-D` meets). Stage T2 of the
  tag pipeline meets with +250.6 ps at 64 sets (DR-12); 256 sets were not
  laid out.
- Area: a full-size slice has 71,397 flip-flops (`make flops-l2_slice`),
  most of them in queue headers, result buffers and pipeline registers.
- Fence latency: the GPU acquire under an acquire storm now takes 4 cycles,
  the limit, because fence responses leave from a register (the fence engine
  missed timing by 867.7 ps without it); a waiting fence could pass an
  output-register entry the SM has not yet refused, which is not built.
  Random `dv/l1` tests reach a release latency of 8 against the limit of 10.
- The full-size 16 x 16 lists were run only in part, on the RTL before the L1
  boundary registers, the fence registers and the tag pipeline split: in
  `d16x16` (variant D) `hit_bw_long` (93.6%), `miss_bw_long` (80.0%),
  `acq_storm` (worst 3), `poll_flag`, `rand_small`, `rand_large`, `directed`
  and 144 of 315 long litmus parts passed; `regs` and `isolation_long`
  failed on test bugs (a `STATUS` read before the 256-set slice walks end,
  and a reference model of 18.5 GB for whole-line dirty fills), which are
  fixed and not run again. So the full-size isolation figure is not measured.
  `i16x16` was not run. A 16 x 16 build with 64 sets takes about 2,900 CPU
  seconds, because Verilator gives every L1 and slice instance its own code,
  and the 40 tests of `dv/top/i16x16s` took about 5,100 CPU seconds in their
  last run, five to seven times those of variant D; a profile of one litmus
  part put half of its time in the testbench's associative-array lookups.
- The litmus tests run 112 times per scope pair in CI, in seven parts of eight
  rounds, in the 4 x 4 builds and both 16 x 16 builds with 64 sets.
  `make test-long` runs 1,008 per scope pair as 63 further parts; 144 of the
  315 parts of `d16x16` were run (no forbidden outcome, relaxed outcomes only
  where a CTA scope does not cover threads on different SMs), the rest were
  not. One-SM outcome counts barely vary between parts. No litmus test runs
  during a migration or a paused partition yet.
- Mutants: 35 rows in the table (M04, M18 and M25 left it with their lines).
  31 rows are killed by their tests and run in CI, M09, M22 and M24 are
  proved equivalent with eqy in `make mutants`, and M26 is waived (it differs
  only while all 32 L1 MSHRs are valid, when P0 admission lets no load
  allocate). `rtl/common` and the top-level wiring were not in the draw pool.
- Coverage: `make coverage` (unit testbenches only, outside CI) measured
  lines 98.6% (3,548 of 3,598) and branches 97.1% (1,565 of 1,612) before the
  tag pipeline split; `pbl_l1_fence` has 80.6% of its branches and
  `pbl_l2_tag_park` 77.8% of lines and 57.1% of branches (function case arms
  that return, which Verilator 5.052 does not count). The target fails as it
  stands: `pbl_core`, `pbl_top_d` and `pbl_top_i` are not measured, and 17 of
  the 19 test-plan cover points have no cover properties yet.
- Formal: the L1 MSHRs, the fence engine and the crossbar request network are
  not proved. The L2 MSHR proof counts pops but does not check which target is
  popped, and leaves out the hc poison state and the target payloads.
- Run time: `reconf_way_mshr` takes 257 CPU seconds in `dv/top/d4x4`
  against 131 before the tag pipeline split and the new MSHR assertions (372
  while line uniqueness was checked by one property per pair); the cause of
  the rest was not isolated. The 4 x 4 lists have twice the default
  wall-clock budget.
- L1: the MSHR lookup is compared in P1 and registered; the test `lu_spacing`
  places a load or store 0 to 3 operations behind an allocating load, but no
  directed test lands a last fill in the P1 cycle of a merging load, and
  `lu_spacing` was not shown to fail without the same-cycle allocation match.
- Variant I: every atomic to a host-coherent line goes to the host, whatever
  its scope, because an L2 atomic would leave a dirty host-coherent line. One
  slice that cannot take an R beat stalls the R channel for every slice. The
  AtomicCompare data layout is shared by the design and the fabric model, so a
  misreading of it would not be caught. A tag entry wiped by an uncorrectable
  error is rebuilt with the hc bit of the replayed request, which assumes that
  every request to a line carries the same attribute.
- Variant D host port: R bursts and B responses return in AR and AW order
  across IDs, so a slow read holds up later reads of other IDs; exclusive
  accesses get OKAY; each narrow read beat fetches its whole sector.
- Reconfiguration: the host cannot be idled, so software must keep the host
  port idle during a commit that changes `HOST_PART`. A maintenance command
  over sets with many fills pending took 1,200 to 3,800 cycles in `dv/l2`.
- The reference model lets an acquiring warp synchronise with releases it
  learnt of only through another warp's release, which may be stricter than
  the memory model requires. Its memory grows with every written byte (about
  4 KB each), which limits long tests that write much.
- CI time: the last `.ci/run` took 49 minutes on 8 otherwise idle cores
  (lint and elab 185 s, test 2,137 s, mutants about 8 minutes), against the
  ten-minute aim, and stopped at the mutant step on M10, whose line had been
  rewritten; the row now follows the line, and `make mutants` (34 passed,
  689 s) and `make formal` (12 tasks, 66 s) were then run alone on clean
  clones; the whole `.ci/run` was not repeated.
  `make test` is bound by its total CPU time, about 18,000 CPU seconds with
  both 16 x 16 builds, so a 4-core machine takes about twice as long and a
  2-core machine does not finish within 120 minutes.
