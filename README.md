# Poblano-L2

Poblano-L2 is the scoped-coherence cache hierarchy of a 16-SM inference GPU:
sixteen 128 KiB sectored L1 data caches with fence engines, a 16 x 16
crossbar, and an 8 MiB write-back L2 in sixteen 512 KiB slices with far
atomics. It is written in SystemVerilog for one 533 MHz clock on ASAP7.

```
  SM 0 .. SM 15                                     host (D: AXI4 slave)
     |  sm_req / sm_rsp / smem / idle                   |   (not built)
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
- APB4 registers for the live configuration, error logs, counters and
  interrupt; C header in `sw/pbl_regs.h`.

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
| `syn/` | Elaboration checks |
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

MEASURED_RESULTS

## Known issues

KNOWN_ISSUES
