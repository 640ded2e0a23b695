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
core count and memory) and `mutants` (the rows of `dv/mutants/mutants.tsv` in
state `ci`). Verilator 5, slang, Yosys with `read_slang` and Python 3 must be on
the path. `make test-long` adds the long runs and the 16 SM x 16 slice lists:
`dv/top/d16x16s` and `i16x16s` (16 slices of 64 sets) and the full-size
`d16x16` and `i16x16`. `make model` runs the protocol models with rumur
(Debian package `rumur`), `make flops` counts flip-flops and macros per
sub-unit, and `make synth`, `make pnr` and `make pnr-place-timing` run the
implementation flow. None of these is part of CI.

## Measured results

The figures below were printed by the tests named, at seed 1, in a `make ci`
run on an 8-core machine. The top-level figures come from the reduced 4 SM x
4 slice builds (`dv/top/d4x4`, `dv/top/i4x4`). The 16 x 16 builds were not run.

| Target (requirement) | Measured | Test (make target) |
|---|---|---|
| L2 hit bandwidth, 85% of 16 x 32 B/clk with 16 SMs | 94.4% of 4 x 32 B/clk with 4 SMs (both variants); 16 SMs not measured | `hit_bw` (`make test`); `dv/top/d16x16s` `hit_bw` (`make test-long`, not run) |
| Crossbar response network alone, uniform traffic | 96.0% of 16 x 32 B/clk | `dv/xbar` `uniform` (`make test`) |
| Miss path, 80% of one port at 300 cycles | 80.0% with 4 SMs into one slice (both variants) | `miss_bw` (`make test`) |
| GPU acquire, 4 cycles or fewer | worst 2; 3 under an acquire storm | `acq_latency`, `acq_storm` (`make test`); every `dv/l1` test checks it |
| Release, 10 cycles or fewer after the last write ack | worst 0 at the top level; worst 4 in `dv/l1` `dr19` under a hit stream | `rel_latency`, `dv/l1` `dr19` (`make test`) |
| Isolation: partition 1 keeps 90% while partition 0 shrinks from 8 to 4 ways, shrink within 12,000 cycles | 100.0% (D) and 99.9% (I), shrink in 2,043 and 2,052 cycles, at 4 slices of 64 sets (1,024 dirty lines in all); full size not measured | `isolation` (`make test`); `isolation_long` in `dv/top/d16x16` (`make test-long`, not run) |
| 533 MHz on ASAP7 | not met: the reduced crossbar placed with WNS -2,772 ps; no other unit placed | `make pnr-place-timing` (see `doc/implementation.rst`) |

## Known issues

Each line gives the issue and its reason. The design is not ready for release.

- Variant D: `host_rand` and `host_partial` fail at seed 1. An SM's GPU-scope
  load, issued while host writes to the same line run, returns a byte outside
  the set the reference model allows. The cause (host port, slice or model) is
  not yet found, so data corruption between host and SM traffic is possible.
- Variant I: `host_err` fails. An SM load of a host-coherent line whose
  ReadOnce returns an error is answered without `ERR_DATA`.
- The litmus tests run 112 times per scope pair in CI, split into seven parts
  of eight rounds, because the reference model's check time grows faster than
  the number of rounds in one simulation (8 rounds take 6 s, 16 take 80 s).
  The 1,000-run parts of `make test-long` are therefore far too slow to finish
  within their time-out. No litmus test runs during a migration or a paused
  partition yet.
- The 16 x 16 builds are not run: in a `make ci` run the 16-slice build had
  compiled 31 of 345 C++ files after 13 minutes, so they run only in `make
  test-long`. The 16-SM hit bandwidth and the full-size isolation figure are
  not measured. Verilator's hierarchical verilation, tried to cut the build
  time, rebuilt the blocks inside the top instead of reusing them. Most of a
  top-level build is one generated C++ function of the testbench's test
  dispatch.
- `dv/l2` `replay_burst_dr20`: the last of 16 one-sector answers leaves the
  slice 43 cycles after the fill, against the 40 of DR-20.
- Timing and area: the reduced crossbar placed at 171,573 cells (over the
  40,000-cell layout limit) with WNS -2,772 ps at the slow corner, on the RTL
  before its destination select and write-mask fixes. No other unit has been
  placed, `make synth` has not been run on the current RTL, and DR-12 is
  neither confirmed nor refuted. A slice has 92,747 flip-flops at 64 sets,
  most of them in the data banks' small payload buffers, which the 4,096-bit
  rule keeps in flops.
- Variant D host port: R bursts and B responses return in AR and AW order
  across IDs, so a slow read holds up later reads of other IDs; exclusive
  accesses get OKAY; each narrow read beat fetches its whole sector.
- Variant I: every atomic to a host-coherent line goes to the host, whatever
  its scope, because an L2 atomic would leave a dirty host-coherent line. One
  slice that cannot take an R beat stalls the R channel for every slice. The
  AtomicCompare data layout is shared by the design and the fabric model, so a
  misreading of it would not be caught.
- Reconfiguration: the host cannot be idled, so software must keep the host
  port idle during a commit that changes `HOST_PART`. A maintenance command
  over sets with many fills pending took 1,200 to 3,800 cycles in `dv/l2`.
- Mutants: 30 rows in the table. Killed and run in CI: M01, M02, M03, M05,
  M06, M07, M08, M10, M11, M13, M14, M16, M17, M19, M20, M21, M27, M28, M29,
  M30, M31, M32; M24 is proved equivalent with eqy. M12, M15 and M26 (L1)
  survived and need new tests. M09 and M22 were caught only by
  `replay_burst_dr20`, which fails without them, so they count as not run, as
  do M23 and M25 (registers, top-level bench). M04 and M18 left the table with
  their lines. No row is drawn yet for `pbl_reconfig` or `pbl_sys_d`.
- The coverage and formal targets are not built.
- CI time: the last `make ci` run on 8 cores, shared with other jobs, took 48
  minutes up to the end of `make test`, against the ten-minute aim, because
  each reduced top-level build takes about 20 minutes to compile. A 2-core
  machine will take considerably longer.
