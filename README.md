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
  AXI5 atomics, with fp adds as a compare loop. Each slice reserves the
  return space of its ReadOnce and atomic data at issue, so every R beat is
  taken in the cycle it arrives.
- Variant D host port: AXI4 256-bit slave with INCR, WRAP and FIXED bursts,
  narrow beats and any strobes, one sector request per beat through the
  crossbar host source, 64-beat read buffer reserved before issue, R and B
  completed per AXI ID, 16 write bursts in flight, held idle by a commit that
  changes `HOST_PART`, SLVERR on uncorrectable data.
- APB4 registers with shadow and live copies of the configuration, error
  logs, counters and interrupt; C header in `sw/pbl_regs.h`.
- Reconfiguration sequencer: a commit is checked whole and rejected with an
  error code, or performed step by step (idle the moving SMs and, when
  `HOST_PART` changes, the host port, freeze and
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

It runs five stages, and prints the wall time and the CPU seconds of each
stage with every process under it (GNU `time`, Debian package `time`), and
their total. Every stage runs, and `make ci` fails at the end if any failed.

| Stage | Make target | Contents |
|---|---|---|
| `lint` | `lint elab` | Verilator `-Wall` and slang on the four builds (waivers in `rtl/lint.vlt` and in the files, each with its reason); Yosys reads the reduced build of each variant and must find no latch, combinational loop, undriven or multiply driven net |
| `test` | `test COVERAGE=1` | The CI lines of every `tests*.txt` under `dv/`, on fixed seeds, built with line and cover-point coverage |
| `coverage` | `coverage-report` | Merges the coverage data of the `test` stage and reports; it builds nothing |
| `mutants` | `mutants` | The rows of `dv/mutants/mutants.tsv` in state `ci`, each against its one test, and the eqy proofs of the equivalent rows |
| `formal` | `formal` | SymbiYosys proofs at small sizes of the common FIFO, credit counter and round-robin arbiter, of the crossbar request input, slice output, response buffer and allocator, of the L1 MSHRs, of the fence engine with the line epochs, and of the L2 MSHR table at 4 MSHRs, all unbounded (see `doc/formal.rst`) |

Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, eqy,
ccache, GNU `time` and Python 3 must be on the path; `.ci/run` installs the
Debian packages among them. CI has 120 minutes on as few as 2 cores, so
`make ci` must stay within 9,000 CPU seconds. The last `.ci/run` (clean
clone at `af9a36c`, empty HOME, `CI=true`, 8 cores shared with three layout
runs) passed in 1,542 s of wall time and 6,373 CPU seconds, as the table
gives by stage. The CPU seconds grow with the load of the machine, and the
run was not repeated on an idle machine or on 2 cores. The commits after
`af9a36c` change documents and the layout settings in `syn/`, not the RTL or
the benches.

| Stage | Wall (s) | CPU (s) | Result |
|---|---|---|---|
| `lint` | 148 | 518 | passed |
| `test` | 872 | 4,375 | 352 tests passed, 2 known failing (`mem_err_same_cycle` in `dv/top/d4x4` and `i4x4`); builds of `dv/top/d16x16s` 831, `dv/top/d4x4` 477 and `dv/top/i4x4` 486 CPU s |
| `coverage` | 9 | 9 | passed: 99.4% of lines (4,282 of 4,309), 98.5% of branches (1,875 of 1,904), every cover point hit |
| `mutants` | 309 | 1,259 | 40 rows killed, 3 proved equivalent, 1 waived |
| `formal` | 204 | 212 | 18 tasks passed |

`dv/run.py` builds each `dv/<area>/tb*.f` and runs the tests of the matching
`tests*.txt`, sharing the cores (`nproc`, or the CPU affinity) and the memory
between builds and runs. It prints the CPU seconds of every build and test and
their sums per bench. With `--coverage` every bench is built with
`--coverage-line --coverage-user`, and each passing test leaves its data at
`build/test/<bench>/cov/<test>.dat`. A test runs only in `make test-long` when
its name ends in `_long`, when its line ends in the comment `# long`, or when
its list holds the line `# bench: long`. The mutant copies are
built with the flags and compile units of their bench's test build, so ccache
serves them every unit that the mutant leaves unchanged, and the changed
units are compiled at `-O0`. A copy whose generated headers differ from the
test build's is compiled at `-O0` whole, because every generated file
includes them through one precompiled header and ccache can then serve none.
Each copy is deleted once its row is decided, and only its logs stay under
`build/mutants/`. The unit benches `dv/l1`, `dv/l2` and `dv/l2i` compile
module `tb`, which holds the test sequences, at `-O0` (`// cxx-opt-tb: -O0`
in their `tb.f`) and the RTL and the models at `-O1`, which they keep out of
module `tb` for this (`no_inline` in their `.vlt`). The 4 x 4 top benches
keep `-O1` for module `tb`, because there the slower testbench costs about
as much run time as the compile saves. The 16 x 16 CI build `dv/top/d16x16s` is compiled
at `-O0` whole, because its three tests gain less from `-O1` than the `-O1`
compile of sixteen L1 and slice instances costs (build 1,169 and tests 703
CPU seconds at `-O0` against about 1,875 and 238 at `-O1`, one run each on a
loaded machine, `dv/run.py top/d16x16s`). `dv/top/d16x16s` is built
without coverage (`// coverage: off` in its `tb.f`), because the other CI
benches reach every line, branch and cover item that it reaches (the
coverage report over them alone is the same). `dv/run.py` compiles the
generated C++ in units of about 4 MB, each a generated file that includes
its members, because every file loads the precompiled header of all class
headers (133 MB in a 4 x 4 top), and a top-level bench has 500 to 950
files; this took the C++ compile of `dv/top/d4x4` from 1,953 to 1,421 CPU
seconds (the same verilated sources compiled side by side).

`make test` runs every unit testbench, the 4 SM x 4 slice builds of both
variants (`dv/top/d4x4`, `dv/top/i4x4`, without litmus parts 2 to 7) and, of
the 16 SM x 16 slice build with 64 sets (128 KiB) per slice of variant D
(`dv/top/d16x16s`), the tests `hit_bw` and `litmus_mp_part1`.
Hierarchical verilation is not used; see the known issues. `make test-long`
runs the following, in addition.

| Bench | Tests in `make test-long` only | Last run |
|---|---|---|
| `dv/top/d4x4`, `dv/top/i4x4` | litmus parts 2 to 7 (30 each), and the `*_long` tests (317 in `d4x4`, 319 in `i4x4`: 63 further parts of each litmus, `host_mp_long`, `reconf_rand_long` and, in `i4x4`, `sys_acq_maint_long` and `sys_acq_commit_long`) | `host_mp_long` and `reconf_rand_long` in both builds and `sys_acq_maint_long` passed at seed 1 at `5376574`, each run alone on the `.ci/run` build there (`host_mp_long` and `reconf_rand_long` also at seeds 2 and 3 at `86f4b38`), on earlier RTL; litmus parts 2 to 7 passed in `make test` of an earlier 8-core `.ci/run`, on earlier RTL; the long litmus parts were not run on this RTL |
| `dv/top/d16x16s` | `rand_small` (moved out of CI for time, 326 CPU s at `9a8a1fd`), `regs`, `directed`, `acq_storm`, `isolation`, `miss_bw`, `miss_bw_sector` (known: 35.9% against 80%), `host_read_rate` (not run) and litmus parts other than `litmus_mp_part1` (40) | `miss_bw`, `isolation` and 15 litmus parts (MP 2, 3, 5; SB, WRC, IRIW, CoRR 1 to 3) passed at `4263b4a`; the rest passed in `make test` of an earlier 8-core `.ci/run`, on earlier RTL |
| `dv/top/i16x16s` | all 40 | passed in `make test` of an earlier 8-core `.ci/run`, on earlier RTL |
| `dv/top/d16x16`, `dv/top/i16x16` | full size, 324 and 325 (`sys_atomic` in `i16x16`) | 16 tests of `d16x16` and 19 of `i16x16` run alone at `ff72ed8`, all passed, see the known issues |
| `dv/top/d1x1`, `dv/top/i1x1` | bring-up builds, 26 and 27 | all passed at `22c2b8e` (`dv/run.py top/d1x1 top/i1x1 --long`) |
| `dv/l2` `tb_s256`, `dv/l1` `tb_i16`, `dv/reconfig` `tb_16`, `dv/xbar` `tb`, `dv/sysd/top/d1x1` | unit benches that repeat a unit at its full size or in the other variant (256-set slice, L1 with 16 slices in variant I, sequencer and crossbar at 16 x 16, host port through a 1 x 1 top), all their tests | passed in `make test` of an earlier 8-core `.ci/run`, on earlier RTL |

`make coverage` builds the CI benches with coverage and reports
(`dv/coverage/`). `make model` runs the protocol models with rumur (Debian
package `rumur`), `make flops` counts flip-flops and macros per sub-unit,
and `make synth`, `make synth-whole`, `make pnr`, `make pnr-place-resized`
and `make pnr-place-timing` run the implementation flow (`make synth-whole`
times the whole L1, slice and crossbar with 30% of the cycle left for
wires, to find paths that cross more than one sub-unit boundary). `make pnr` lays out the
reduced build; the L1, the crossbar and the L2 slice are past 40,000 cells
there, so they are laid out by their sub-units from the one configuration and
SDC in `syn/` (the tag pipeline as its front and back halves, the data bank
and the system engine whole; the registers, sequencer and system ports are
laid out whole; every build is listed in `doc/implementation.rst`). It runs
every build, one for every 14 GB of memory (one at a time on 24 GB) on up to
four cores, keeps each build's output in `build/syn/pnr/<build>/make.log`,
and ends with `make pnr-report`, which fails unless every build is routed
with no router violation and no negative setup or hold slack at both
corners. `make gate-synth` maps the units of the
reduced build to unit netlists, `make gate-xstart` starts each of them from X
in Icarus Verilog and checks its control outputs after reset, and
`make gate-test` runs `rand_small` on the netlists in Verilator
(`doc/implementation.rst` section 9). None of these is part of CI.

## Measured results

The figures below were printed by the tests named, at seed 1, in the
`make test` stage of the `.ci/run` at `af9a36c`, unless the row
says otherwise.

| Target (requirement) | Measured | Test (make target) |
|---|---|---|
| L2 hit bandwidth, 85% of 16 x 32 B/clk with 16 SMs | 92.3% (D) of 16 x 32 B/clk with 16 SMs and 64 sets per slice; 97.5% (D and I) of 4 x 32 B/clk with 4 SMs; at full size 93.7% (D) and 93.5% (I) at `ff72ed8`, on earlier RTL | `hit_bw` in `dv/top/d16x16s`, `d4x4`, `i4x4` (`make test`); `hit_bw_long` in `dv/top/d16x16` and `i16x16` (`make test-long` lists, run alone at `ff72ed8`) |
| Crossbar response network alone, uniform traffic | 98.8% of 4 x 32 B/clk; 96.0% of 16 x 32 B/clk in an earlier run | `dv/xbar` `tb_4x4` `uniform` (`make test`); `dv/xbar` `uniform` at 16 x 16 (`make test-long`, not run on this RTL) |
| Miss path, 80% of one port at 300 cycles | into one slice at 150, 300 and 400 cycles from 4 SMs: 100.0%, 100.0% and 89.5% in `dv/top/d4x4` and in `dv/top/i4x4` (the 96 MSHRs bound it at 400 cycles); the slice alone delivers 1.000, 1.000 and 0.881 R beats per cycle; from 8 SMs in `dv/top/d16x16s` 100.0%, 100.0% and 90.2% at `4263b4a`, and at full size before the widened fetch at `ff72ed8`, both on earlier RTL | `miss_bw` in `dv/top/d4x4`, `i4x4`, `dv/l2` `stream_bw` (`make test`); `miss_bw` in `dv/top/d16x16s` and `miss_bw_long` in `dv/top/d16x16`, `i16x16` (`make test-long`, run on earlier RTL) |
| GPU acquire, 4 cycles or fewer | worst 2; 4 under an acquire storm; SYS acquire in variant I worst 106 cycles | `acq_latency`, `acq_storm` in `dv/top/d4x4`, `i4x4` (`make test`); every `dv/l1` test checks it |
| Release, 10 cycles or fewer after the last write ack | worst 1 at the top level; worst 5 in `dv/l1` `dr19` under a hit stream | `rel_latency`, `dv/l1` `dr19` (`make test`) |
| Isolation: partition 1 keeps 90% while partition 0 shrinks from 8 to 4 ways, shrink within 12,000 cycles | 100.1% (D) and 99.9% (I) kept, shrink in 2,055 (D) and 2,028 (I) cycles at 4 slices of 64 sets; at full size 100.1% (D) and 100.0% (I) kept and shrink in 7,125 and 7,083 cycles at `ff72ed8`, and 99.8% kept, shrink in 2,223 cycles at 16 slices of 64 sets at `4263b4a`, both on earlier RTL | `isolation` in `dv/top/d4x4`, `i4x4` (`make test`); `isolation_long` in `dv/top/d16x16`, `i16x16` and `isolation` in `dv/top/d16x16s` (`make test-long`, run on earlier RTL) |
| Replay of 16 waiting loads after a fill, last answer within 40 cycles | 29 cycles | `dv/l2` `replay_burst_dr20` (`make test`) |
| Requests for different sectors of one missing line in one memory round trip (widened fetch) | four loads of the four sectors a cycle apart at 400 cycles of latency answered within latency + 40 cycles (bound latency + 64), 26 cycles after the last R beat (bound 32); a 4-beat host read of a missing line in 457 cycles at 400 cycles of latency; `HOST_PART` holds of 553 and 178 cycles | `dv/l2` `widen_four`, `dv/top/d4x4` `host_id_order`, `host_dr21` (`make test`) |
| Sector stream, the four sectors of each line loaded by four SMs, 80% of one port at 300 cycles | not met: 37.5%, 35.0% and 27.5% at 150, 300 and 400 cycles from 4 SMs (D and I), where 128 one-sector L1 MSHRs allow at most 42.7% at 300 cycles, which the test takes as its bound there; 38.3%, 35.9% and 28.3% from 16 SMs at `ed33b8f`, on earlier RTL; the slice's 128-entry target pool bounds it at about 39% at 300 cycles and each one-sector load's two T0 slots at 50% (known issues, miss path) | `miss_bw_sector` in `dv/top/d4x4` and `i4x4` (`make test`), `dv/top/d16x16s` (`make test-long`, listed as known) |
| Hc loads beside a warp looping on SYS acquires (variant I, DR-26) | worst 527 cycles against the bound of 1,000, every value checked | `sys_acq_loop` in `dv/top/i4x4`, `acq_loop_dr26` in `dv/l2i` (`make test`) |
| Maintenance command beside SYS acquires on a pending host-coherent line (variant I) | every request answered and the command ended in each of 12 rounds, worst round 565 cycles against the test's bound of 5,648; 64 rounds of `sys_acq_maint_long` passed at `5376574`, on earlier RTL | `sys_acq_maint` in `dv/top/i4x4` (`make test`), `sys_acq_maint_long` (`make test-long`) |
| Commit beside SYS acquires on pending host-coherent lines, and a walk held by a lost tag entry (variant I) | every request answered and every commit ended without error, worst round 749 cycles against the test's bound of 9,944; at seeds 1 to 12, run alone on the bench at `0dfac7a` on earlier RTL, worst 805, and 64 rounds of `sys_acq_commit_long` passed at seed 1 there; in the slice, worst round 912 cycles against 11,244 | `sys_acq_commit` in `dv/top/i4x4`, `tag_err_wait_acq` in `dv/l2i` (`make test`), `sys_acq_commit_long` (`make test-long`) |
| Host read of 256 L2-hit beats within 268 cycles, first beat to last | 258 cycles in each of 4 reads; 258 in each of 32 reads (seeds 1 to 8, four starts each), run alone at `0dfac7a` on earlier RTL | `host_read_rate` in `dv/top/d4x4` (`make test`) |
| 533 MHz on ASAP7 | not met: 20 of the 34 layout builds are routed with no router DRC violation and no negative setup or hold slack at the slow and fast corners, `l2_inq_store-D` (setup +93.6 ps slow, hold +8.4 ps fast), `l1_lines-D` (+240.5, +42.6) and `l2_inq_part-D` (+281.6, +17.6) among them on the delivered RTL; `l1_mshr-D` routed with hold 8.1 ps short at the fast corner before its hold margin was raised, and was not routed again; the other 13 meet after global routing and have no routed result | `make pnr`, `make pnr-report` (see `doc/implementation.rst` section 7) |

Lists of `make test-long` were run in part, most of them on earlier RTL;
the table of `make test-long` above gives what was run where.

## Release status

Release 1.0 is held back by the following.

- `make pnr` fails: 20 of the 34 layout builds are routed clean,
  `l1_mshr-D` was routed with a hold miss of 8.1 ps before its hold margin
  was raised, and the other 13 meet after global routing but have no
  routed result, because their detailed routing takes 6 to 14 GB and an
  hour or more each (`doc/implementation.rst` section 7).
- `make synth-whole`: on the delivered RTL (`af9a36c`) the whole L1 meets
  in variant D (+0.1 ps) and fails by 18.1 ps in variant I, at 40
  endpoints in the token arbiter of the fence engine. The slice and the
  crossbar were not run on it; the variant D slice met by +1.7 ps on
  earlier RTL, and the variant I slice failed by 148.2 ps at `ff2cda0`
  (`doc/implementation.rst` section 8.3).
- The `make test-long` lists have not been run in full on one commit, and
  the full-size lists only in part.
- No gate-level `rand_small` with the crossbar, L1 or slice netlist has run
  to its end.
- The sector stream (`miss_bw_sector`) reaches 35.9% of a memory port at
  300 cycles from 16 SMs, against 80%; the plan's pipeline bounds it at
  about 39% (known issues, miss path), so 80% needs a change of the plan.

## Known issues

Each line gives the issue and its reason. The design is not ready for release.

- Timing and layout: `make pnr` fails. Of the 34 layout builds, 20 are
  routed clean at both corners (`make pnr-report` on each build folder):
  the five crossbar parts, `l2_data_rsp-D`, `l2_mem_axi-D`,
  `l2_tag_back-D`, `l2_tag_back-I`, `l2_inq_part-D` (at `40765e2`),
  `l2_inq_store-D` and `l1_lines-D` (at `af9a36c`), `l2_atomic-D`, `l2_maint-D`, `regs-D`,
  `regs-I`, `reconfig-D`, `reconfig-I`, `sys_d-D` and `sys_i-D`; at each
  build's commit its unit's RTL file is that of the delivered RTL. Those
  routed before the last change of the layout settings were not run again
  after it; the config gives their units the same flow. `l1_mshr-D` was
  routed at `af9a36c` with no router violation and +62.4 ps of setup, but
  missed hold by 8.1 ps at the fast corner at a fill macro's write address;
  its hold margin is now 30 ps, with which global routing gives +27.9 ps,
  and it was not routed again. The other 13 builds have figures after
  global routing only, where every one meets at both corners
  (`doc/implementation.rst` sections 7.2 and 8.2), with thin margins in
  `l2_mshr_table-D` (+0.9 ps setup), `l2_mshr_lists-D` (+1.4 ps),
  `l1_data-D` (+3.8 ps), `l1_pipe-D` (+9.7 ps) and `l2_tag_front-D`
  (+11.1 ps setup, +10.5 ps hold): `l2_mshr_lines-D`,
  `l2_tag_front-D`, `l2_sys-D`, `l1_pipe-D`, `l1_data-D`, `l1_out-D`,
  `l1_fence-D`, `l1_fence-I`, `l1_rsp-D`, `l2_wbb-D`, `l2_mshr_table-D`,
  `l2_mshr_lists-D` and `l2_data_bank-D`. Their detailed routing was not
  run to its end for memory and time: the router holds every worker of a
  batch, a quarter of the die in its first pass, until the batch ends
  (`FlexDR::getBatchInfo` in the OpenROAD source), so its memory grows
  through the first quarter of that pass and then levels off, at 6.5 GB
  for `l2_inq_store-D` (8,667 cells), 10.3 GB for `l1_lines-D`, 10.9 GB
  for `l2_mshr_lines-D` and 13.9 GB for `l1_mshr-D`; with the 60,000-cell
  builds this leaves one router at a time on 24 GB, and a 30,000-cell
  build took 60 to 90 minutes of routing on three cores. A full `make pnr`
  (one build at a time on 24 GB) was not run on one commit. The glue
  logic of the L1, slice, data array and crossbar tops has no layout of
  its own.
  Paths that cross several sub-unit boundaries in one cycle are timed by
  `make synth-whole` (whole L1, slice at 64 sets and 4 x 4 crossbar through
  the flow's synthesis, every delay raised by 1/0.7 for wires, gates sized,
  `doc/implementation.rst` section 8.3). At `157b4f4` it failed every build:
  the L1 by 84.5 ps (D) and 80.8 ps (I), the crossbar by 215.7 ps from
  `i_sm_part`, the slice by 191.4 ps (D, 4,808 endpoints) and 446.7 ps (I,
  7,691), on the MSHR read request through the memory port and back, the R
  channel into RREADY, the fp adders, the quota and way-mask compares, the
  input-queue windows and the T4 command into the target lists. After the
  fixes of those paths, at `b20866a`, the crossbar meets (+128.5 ps) and the
  failures left are the L1 ready path (-68.7 ps D, -10.4 ps I, worse than
  before the fence offer although its logic is the same), the variant I
  fence arbitration (-26.9 ps), and in the variant D slice a target-RAM
  replay and a crossbar lane into a queue's head clear (-73.6 ps, -36.4 ps),
  the normalize-and-round stage of the fp adders (-33.2 ps) and one integer
  ALU bit (-12.4 ps). The variant I slice was not timed whole at `b20866a`.
  At `0dfac7a` the whole L1 met (+20.1 ps in D, +0.3 ps in I). At
  `af9a36c`, whose RTL is the delivered RTL, it meets by 0.1 ps in D and
  fails by 18.1 ps in I, from a `F_TOKEN` state bit of the fence engine
  through its 64-warp round-robin token pick into the token mask and the
  token warp register; the fence engine's RTL is the same at both commits,
  and no change for this path is made. The slice and the crossbar were not
  run on the delivered RTL. The
  port budgets count from the clock pin of one flip-flop of each unit, and
  the skew of that flip-flop against the others is not budgeted. The macro
  libraries have one corner, used at both. Stage T2 of the tag pipeline
  meets with +250.6 ps at 64 sets (DR-12); 256 sets were not laid out.
- Area: a full-size slice has 80,919 flip-flops and 175 macros (`make
  synth` at `af9a36c`), most of the flip-flops in queue headers, result
  buffers and pipeline registers. Counted from earlier synthesis runs (at
  `4263b4a`, the crossbar on earlier RTL), the whole design at full size had
  1,502,239 flip-flops and 4,760 macros in variant D and 1,619,662 and 4,916
  in variant I, and about 9.5 and 10.1 million cells; the count was not
  repeated from the run at `af9a36c` (`doc/implementation.rst` section 6).
- Gate level: `make gate-xstart-d` and `make gate-xstart-i` pass for every
  unit netlist of both variants (registers, sequencer, system port,
  crossbar, L1 and slice) on the RTL of `ff72ed8`, each started from X on
  its own with idle inputs and one cycle of reset. `make gate-test`
  (`rand_small`) passes in both variants with the register, sequencer and
  system port netlists and the other units in RTL. No build with the
  crossbar, L1 or slice netlist has finished: with the crossbar and L1
  netlists, Verilator was stopped still verilating after 1,607 CPU s, and
  with the crossbar netlist alone (`GATE_UNITS_d=xbar`) after about 1,600
  CPU s at 6 GB, to free memory for layout runs. The
  whole top does not fit Icarus on a 24 GiB machine (about 18 kB per cell
  to compile), so the units are started alone, which misses a control
  output that depends on an X payload under a low valid. Unit synthesis gave
  ABC the cell libraries in directory order until this was found, which
  mapped logic that differs from the RTL (`pbl_reconfig` left reset with
  `o_err` at 1); `syn/synth.tcl` now sorts them. Whether the layout flow's
  own synthesis, which merges the libraries itself, was ever affected has
  not been checked.
- Fence latency: the GPU acquire under an acquire storm now takes 4 cycles,
  the limit, because fence responses leave from a register (the fence engine
  missed timing by 867.7 ps without it); a waiting fence could pass an
  output-register entry the SM has not yet refused, which is not built.
  Random `dv/l1` tests reach a release latency of 8 against the limit of 10.
- The full-size 16 x 16 lists were run only in part, at `ff72ed8`, each
  test alone with `dv/run.py`'s command line at seed 1 and without
  coverage. In both `d16x16` and `i16x16`, `isolation_long`, `hit_bw_long`,
  `miss_bw_long`, `rand_small`, `rand_large`, `regs`, `directed`,
  `acq_storm`, `poll_flag` and the first long part of each litmus passed,
  and so did `reset_mid` and `litmus_mp_part1`, which are not lines of
  these lists; in `i16x16` also the second long part of MP, SB and WRC. The
  other long litmus parts were not run on this RTL. `isolation_long`
  measures the shrink with one dirty byte in every sector of partition 0
  (every sector of every leaving line is still written back), because the
  reference model does not fit in memory with whole-line writes at this
  size; it took about 1,010 CPU seconds in each variant, so the two lists
  now have eight times the default wall-clock budget. `sys_atomic` now sets its
  response time-out from the length of its host atomic chains, the SM count
  and the system-port latency (its fp32 add chain from 16 SMs outgrew the
  fixed 20,000 cycles), and is a line of the `i16x16` list. Run there once,
  before the AtomicCompare burst fix and with the fabric model's WRAP check
  only printing, it passed in 719 CPU s with both 192-add chains checked.
  It was not run at full size on the current RTL.
- Litmus: CI runs part 1 of each litmus test (16 runs per scope pair) in
  both 4 x 4 builds and `litmus_mp_part1` in `dv/top/d16x16s`; parts 2 to 7
  (112 runs per scope pair in all) and the 63 long parts (1,008) run in
  `make test-long`. 144 of the 315 long parts of `d16x16` were run on older
  RTL (no forbidden outcome, relaxed outcomes only where a CTA scope does not
  cover threads on different SMs), the rest were not. MP and CoRR also run
  at every scope pair during bucket migration and beside a paused partition
  (`migrate_litmus_*`, `pause_litmus_*`, 16 runs per scope pair each, in
  both 4 x 4 lists). One-SM outcome counts barely vary between parts.
- Mutants: 44 rows in the table (M04, M16, M18, M25 and M35 left it with
  their lines; M39 was placed by hand). M40 to M49 are the second draw,
  over the files written or rewritten after the first draw (`draw.py
  --second`), each killed by its test; M40 (the partition queue asks for
  a refill of its head window only in a cycle that pops) survived every
  earlier `dv/l2` test and is killed by `partq_backlog`, which holds one
  partition's queue past its head window and bounds its pops. M09, M22
  and M24 are proved equivalent with
  eqy in `make mutants`, and M26 is waived (it differs only while all 32 L1
  MSHRs are valid, when P0 admission lets no load allocate); every other row
  is run in CI against its test. The top-level wiring was in neither draw.
- Coverage: `make coverage-report` at `f346749` on the data of the last
  `.ci/run` counted 99.4% of lines (4,217 of 4,244) and 98.5% of branches
  (1,848 of 1,876) over the 53 files of `rtl/` that have points, with every
  test-plan cover item hit.
  `pbl_l2_tag_park` has 77.8% of lines and 57.1% of branches, and
  `pbl_l2_sys` about 96% and 92%, because Verilator 5.052 counts no hit on
  `case` arms that return from a function. `pbl_core`, both tops,
  `pbl_l2_tag`, `pbl_l2_inq` and the packages hold only instances, continuous assignments
  or declarations, so Verilator gives them no points. The per-unit table is
  in `doc/verification.rst` section 13.
- Formal: the destination buffers and multiplexers of the crossbar, SM
  tokens through the crossbar input and progress bounds other than the grant
  wait of the slice output are not proved, and every proof is at a small
  size. The L1 MSHR proof models, and does not prove,
  the rule that only an open MSHR installs, and checks no fill data; the
  crossbar input proof holds one bucket at a time. The L2 MSHR pop order
  has its concurrent form in a testbench checker with reference lists
  (`dv/l2`), bound in the slice benches only.
- Variant I: every atomic to a host-coherent line goes to the host, whatever
  its scope, because an L2 atomic would leave a dirty host-coherent line. The
  fabric model's AXI5 atomics (`dv/common/pbl_ace_slave_model.sv`) were
  written again from the AXI specification (atomic transactions) without
  reading the slice's system-port path; they found that an AtomicCompare
  addressed to the upper half of its data left as an INCR burst where AXI
  requires WRAP, which is fixed (`sys_atomic_ops` drives every atomic
  operation and size at every word and doubleword offset). The model's
  big-endian, AtomicStore, 1-, 2- and 32-byte paths are never exercised,
  because the design sends none of them; the model fails on an AtomicStore
  or a big-endian atomic, and checks `AxLOCK`, `AxCACHE`, `AxDOMAIN` and
  `AxPROT` of every transaction kind against `doc/interface.rst`
  (`sys_attrs`). A SYS_ACQ answer is held while any
  marked read is out (one flag for all marks), so under a steady acquire
  loop the 16-entry token queue can fill and send tokens back to their
  partition queue; no test reached that. The ReadOnce return RAM of each slice
  (64 x 256 bits) has not been through synthesis or layout, and with the
  memory port streaming at full rate, returned ReadOnce beats can wait long in
  it for the fill path. Its order queue is first-in first-out.
- Variant D host port: completion is per ID in the port only; a host miss
  waiting for `HOST_PART`'s MSHR quota can stall the host source and delay
  other IDs (DR-24). Exclusive accesses get OKAY. Each narrow read beat
  fetches its whole sector.
- Reconfiguration: a maintenance command over sets with many fills pending
  took 1,200 to 3,800 cycles in `dv/l2`.
- Miss path: one L2 MSHR with several waiting requests still holds the
  replay stream until its earlier requests have replayed; only an MSHR with
  one request left releases it. The stream start is registered between the
  MSHR table and the target lists, so a stream's first replay comes one
  cycle later and MSHRs with one target each replay one every two T0 slots,
  not one per slot. In `miss_bw_sector` (one sector per SM per line) about
  0.36 one-sector loads per cycle reach the slice, with 4 SMs and with 16.
  A count of T0 slots by kind in a slice bench run (16 sources in four
  groups, 6,000 cycles, not a committed test) found the 128-entry target
  pool holding 126 targets on average at 150, 300 and 400 cycles: the
  queue head parks on the full pool, the requests behind it are squashed
  and the queue pauses, and the four loads of a line then often take
  separate MSHRs and round trips. The plan bounds this traffic at about
  min(50%, 128/(L+30)) of a port at latency L: 50%, because each one-sector
  load takes one T0 slot to join or allocate and one to replay, and the
  pool by Little's law (about 39% at 300 cycles). 80% needs a replay that
  answers several targets in one slot and more than one T0 operation per
  cycle, which is a change of the plan. The widened fetch is refused
  for a request whose line entry was lost to a tag error, for stores and for
  host-coherent stores and atomics, which fetch at replay as before.
- Reset: every ready of the block and the valids of the AXI and ACE5-Lite
  ports are low in every reset cycle. The SM response valids, `o_sm_idle_req`
  and `o_irq` can still show the state from before the edge in the first
  cycle of a reset (`doc/interface.rst` section 1). The look-back
  assertions (`$past`, `$stable`, `|=>`) skip the first cycle after a reset,
  so an attempt that starts in that cycle is not checked. In Verilator 5.052
  only a `$past` in a same-cycle implication was seen to fire after a
  one-cycle reset (`a_shadow_frozen_in_commit`, `a_flip_held`,
  `a_host_part_while_idle`); the `|=>` properties were changed the same way
  without a failing case.
- System acquire walk (variant I): a SYS acquire walk clears a pending
  host-coherent line once, at its first visit of the set, so it no longer
  livelocks against a maintenance walk that waits for that line
  (`sys_acq_maint` in `dv/top/i4x4`, `maint_wait_acq` in `dv/l2i`). On every
  retry of a held set the walk still drops the set's valid host-coherent
  lines that are not pending, which costs refetches, not progress.
  `sys_acq_commit` runs the way moves of a commit (step `WAYS`) and its
  bucket moves beside SYS acquires on pending lines; under the
  specification a bucket's clean (`BUCKET_CLEAN`) never meets a pending
  line of its bucket, because `DRAIN` ends only when the old slice holds no
  request or MSHR of it, so the bucket rounds test `DRAIN` waiting on
  pending lines. A walk held by a lost tag entry is tested in the slice
  bench only (`tag_err_wait_acq`), because the top bench has no tag
  injection. `sys_acq_commit` proves that a way round reached a waiting
  walk by a probe of stage T4 in each slice, the one hierarchical reference
  into the design from the top bench. `reconf_rand` meets no host or
  system-port traffic, and the bounds of `sys_acq_maint` and
  `sys_acq_commit` (fabric round trips per request plus 32 cycles a set)
  are the testbench's own, because the specification gives no walk rate.
- Error log: `mem_err_same_cycle` (`dv/top/d4x4` and `i4x4`, listed as
  known) fails. When a memory read error (R) and a write error (B) are taken
  at the memory ports at the same edge, `MEM_INFO` and `MEM_ADDR` log the
  write, in one slice and over a lower slice's read, where
  `doc/interface.rst` section 6.2 says the read is logged (4 of its 7
  cases, every seed, both variants). A slice reports a write error in the
  cycle after its B and a read error when the beat leaves the memory port's
  two-entry R buffer, so the two reports do not meet in one cycle. Either
  the read error must be reported from the R handshake, or the
  specification must state the report timing; neither is done.
  `mem_err_apart` shows that the test's own watch fails a run in which the
  two responses are not taken at one edge.
- Host read rate: `host_read_rate` runs in `dv/top/d4x4` only; its line in
  `dv/top/d16x16s` (`make test-long`) has not been run.
- The reference model lets an acquiring warp synchronise with releases it
  learnt of only through another warp's release, which may be stricter than
  the memory model requires. Its memory grows with every written byte (about
  4 KB each), which limits long tests that write much.
- Hierarchical verilation is not used. Verilator 5.052 verilates a
  hierarchical block that declares a parameter into its own library and also
  elaborates it in full into the top model, without a warning, so `pbl_l1`
  and `pbl_l2_slice`, which take their variant, slice count and set count as
  parameters, would be compiled twice. Blocks of the units without
  parameters under the L1 and the slice take out less C++ than they add,
  because every block library is verilated with every file of the list,
  testbench classes included (about 2.8 MB each, 4 x 4 trial). A trial
  `dv/top/d16x16s` build with those parameters fixed as local parameters
  (not usable for the other builds) built with the L1 and the slice as
  blocks in 686 CPU seconds against 1,875, and passed its three tests. Making
  it real needs the L1 and slice parameters taken from a per-build
  configuration package, which is not done. In its place the slice takes its number
  from the port `i_slice_id` in place of a parameter, and `pbl_l1` is kept
  out of inlining (`dv/top/waivers.vlt`), so each top build has one slice
  model and one L1 model. Verilator still emits most of the slice's and
  the L1's sequential code once per instance (per-scope functions that it
  does not merge), so in `dv/top/d16x16s` with coverage the slice model is
  190 MB of C++ and the L1 model 80 MB. Rewrites that keep the logic (the
  SECDED decoder applies its parity term once, tag syndromes per way, the
  MSHR free trees and the fence age filters as generate blocks, each proved
  equivalent to its earlier form with Yosys) halved the slice model from
  373 MB. Verilator inlines every task of module `tb` at each call, so the
  test steps called from many places (blocking loads, stores and fences,
  waits, APB transfers, the reference-model hooks of the SM models, the
  variant I host agent) are class methods, which it compiles once; module
  `tb` is 17.4 MB of the 4 x 4 build's C++ (54.5 MB before), with the
  register map, configuration state and sequencer steps of the top tests
  in package `pbl_top_cfg_pkg`.
