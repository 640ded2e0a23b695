# Poblano-L2

Poblano-L2 is the scoped-coherence cache hierarchy of a 16-SM inference GPU:
sixteen 128 KiB sectored L1 data caches with fence engines, a 16 x 16
crossbar, and an 8 MiB write-back L2 in sixteen 512 KiB slices with far
atomics. It is written in SystemVerilog for one 533 MHz clock on ASAP7.

```
  SM 0 .. SM 15                                     host (D: AXI4 slave)
     |  sm_req / sm_rsp / smem / idle                   |   pbl_sys_d
 +---v---------------+                                  |
 | pbl_l1  x NUM_SM  |  P0..P4 pipeline, 32 MSHRs,      |
 | pipe, mshr, fence |  epoch flash-invalidate          |
 +---+-----------^---+                                  |
     | xreq      | xrsp (32 B flits, credits)           |
 +---v-----------+--------------------------------------v--+
 | pbl_xbar: hash -> 64 buckets -> slice table, hold queues,|
 |           per-destination VOQs, separable allocator      |
 +---+-----------^------------------------------------------+
     | 2 flits/clk, credits per partition
 +---v-----------+------------------------------------------+
 | pbl_l2_slice x NUM_SLICE                                 |
 |  inq (8 partition queues) -> tag T0..T4 -> mshr (96)     |
 |  back: 4 sector banks (SECDED), atomics, write-back,     |
 |        pending writes, AXI4 master                       |
 +---+------------------------------------------------------+
     | AXI4 256-bit per slice                 pbl_regs (APB4), o_irq
     v
   HBM pseudo-channel controllers
```

## Features

- L1: 8 ways, 128 B lines of four 32 B sectors, one coalesced warp request per
  cycle, 128 B hit data per cycle; write-through, no-write-allocate,
  update-if-hit stores; 32 MSHRs merging up to 8 warp requests; 3-bit epoch
  flash invalidation with a continuous scrub; per-warp fence counters with
  cumulative releases; shared-memory carveout of 0, 2, 4 or 6 ways on a plain
  SRAM port.
- Crossbar: 32 B flits under credits, XOR-fold hash to 64 buckets and a bucket
  table, per-source order, token broadcast, hold queues for bucket migration,
  per-destination virtual output queues with a pipelined separable allocator.
- L2 slice: 16 ways, per-sector valid and per-byte dirty state (partial writes
  need no fill), five-stage tag pipeline with park, squash and reissue, 96
  MSHRs with per-partition quotas, write-back buffer and 64-entry pending-write
  table, SECDED on tags and data, far atomics (integer, fp32 and fp16x2 add).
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
undriven or multiply driven net) and `test` (every testbench under `dv/`
listed by its `tests*.txt`, on fixed seeds). Verilator 5, slang, Yosys with
`read_slang` and Python 3 must be on the path. `make model` runs the protocol
models with rumur (Debian package `rumur`); it is not part of CI.

## Measured results

The figures below were printed by the tests named, on fixed seed 1. The
top-level figures come from the reduced 4 SM x 4 slice builds; the full 16 x 16
runs are in `make test-long` and were not run on this design.

| Target (requirement) | Measured | Test (make target) |
|---|---|---|
| L2 hit bandwidth, 85% of 16 x 32 B/clk with 16 SMs | 93.6% of 4 x 32 B/clk with 4 SMs; 16 SMs not measured | `dv/top/d4x4` `hit_bw` (`make test`); `hit_bw_long` (`make test-long`, not run) |
| Crossbar response network alone, uniform traffic | 96.0% of 16 x 32 B/clk | `dv/xbar` `uniform` (`make test`) |
| Miss path, 80% of one port at 300 cycles | 100.0% with 4 SMs into one slice | `dv/top/d4x4` `miss_bw` (`make test`) |
| GPU acquire, 4 cycles or fewer | worst 2 (top), 3 under an acquire storm, 4 over all seed-1 L1 tests | `acq_latency`, `acq_storm` (`dv/top/d4x4`); every `dv/l1` test checks it (`make test`) |
| Release, 10 cycles or fewer after the last write ack | worst 7 over all seed-1 L1 tests | every `dv/l1` test checks it (`make test`) |
| Isolation during a shrink, 90% and 12,000 cycles | not measured: the L2 maintenance engine is not built | none |
| 533 MHz on ASAP7 | not met in the unplaced, unbuffered netlists; see `doc/implementation.rst` | `make synth` |

## Known issues

Each line gives the issue and its reason. The design is not ready for release.

- The variant D host port returns R bursts in AR order across IDs, so a slow
  read holds up later reads of other IDs, and it has no exclusive monitor
  (exclusive accesses get OKAY).
- The variant I system-port bridge is not built: in `pbl_top_i` the ACE5-Lite
  master never issues. ReadOnce, write-through of
  host-coherent lines and AXI5 atomics are therefore missing, and host-coherent
  lines are backed by the memory port. A SYS acquire in variant I makes every
  slice drop its clean host-coherent lines and write back dirty ones, but the
  slice answers without waiting for host-coherent reads that were in flight
  when the token arrived (the protocol model's `NO_FILL_WAIT` counterexample),
  so second-review case 3 is closed in the L1 only.
- The L2 maintenance engine is not built: each slice holds `o_maint_busy`
  low, so software maintenance commands and the clean steps of a commit end
  at once and write nothing back. Until it is, a commit that moves a bucket
  leaves the bucket's dirty lines in the old slice, and a later read through
  the new slice can return stale memory data (DR-04). The reconfiguration
  sequencer, the shadow registers and the commit checks are built and pass
  their unit testbench (`dv/reconfig`) against behavioural slice, crossbar and
  L1 models. The isolation target is not measured.
- Bucket migration: the crossbar's hold, drain and release are built and tested
  at the crossbar. A slice's `o_bucket_busy` does not count commands still
  waiting in its bank queues.
- Timing: `make synth` shows negative slack at 1876 ps in every unit. The
  netlists are unbuffered because ABC's buffering commands crash on this
  machine, so most failures are fan-out artefacts, but the L1 path from the
  fence epoch to the data-bank enable is real and not yet fixed. The register
  block's event sums were rebuilt as a registered tree after that run and were
  not re-timed. The crossbar synthesis did not finish. `make pnr` has not been
  run and DR-12 is not confirmed.
- The L1 data banks use byte write enables. The ASAP7 fakeram macros have no
  write mask, so the macro mapping needs 1,024 macros per SM.
- The 16 x 16 and 1 x 1 top-level lists run only in `make test-long`, because
  their builds take longer than the CI budget; the 16-SM hit-bandwidth target
  has not been measured.
- Mutants: 30 rows are drawn in `dv/mutants/mutants.tsv`. Eight have been
  run: seven were killed and run in CI, and M27 (tag ECC decision) survived
  because no test injects tag-RAM errors yet. The other 22 have not been run.
- The coverage and formal targets are not built.
- Requests waiting on one L2 MSHR replay one at a time, about 6 cycles each, so
  many loads to one missing line are slow.
- Not tested: tag-RAM ECC errors, host-coherent behaviour, errors on store
  acknowledgements at the L1, and variant I with 16 slices at the L1.
- CI time: `make ci` took 20 minutes on an 8-core machine, over the
  ten-minute aim, because each top-level 4 x 4 build takes about 11 minutes to
  compile. A 2-core machine will take considerably longer.
