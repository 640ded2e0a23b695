# Mutants

`mutants.tsv` lists deliberate test bugs: one-line faults planted in copies of
the RTL, never in the product. `draw.py` drew the lines once with `shuf` from
every unit's RTL (15 in control logic, 15 in datapath logic) and picked each
fault from its fixed operator list; later draws only add rows. A unit whose RTL
lands after the first draw is drawn alone (`draw.py --units <unit>`) for its
share of rows, and the table is committed before those rows are run. A row
leaves the table only if it does not build or its line is gone. `run.py`
applies each row to a copy under `build/mutants/` and runs the test named in
the row; `make mutants` runs the rows in state `ci` and reruns the proofs of
the rows in state `equivalent`, in parallel within the cores and memory of the
machine, or within `--cores`. `run.py --find` runs every test of the row's
testbench except those marked known to fail, and reports the first that fails.
A build error or a wall-clock time-out is no kill; the testbench's cycle
watchdog is, and so is a failed assertion of the design.

A copy is built with the flags and the compile units of its bench's last test
build, so that ccache serves every unit whose generated files the mutant
leaves unchanged. The units that the mutant does change are compiled at
`-O0`, which builds faster than `-O1` and kills the same way, and the report
line gives their count. Every generated file includes one precompiled header
of all the class headers, so a mutant that changes a header leaves ccache
nothing to serve. Such a copy is compiled at `-O0` whole, and its report line
says which header changed. M12, M23 and M39 change `Vtb___024root.h` because
Verilator removes the signals that the fault leaves unused or constant and
renumbers its temporaries, so the same fault cannot be planted with the header
unchanged.

No more rows are in progress than `--cores` (or the machine's cores). Once a
row is decided, its copy of `rtl/` and `dv/`, its build and its eqy work folder
are deleted, and only its logs stay under `build/mutants/<id>/` (`build.log`,
`<test>.log`, `eqy.log`). `run.py --keep` keeps the whole copy.

| Column | Meaning |
|---|---|
| `id` | Row name |
| `unit` | Unit whose RTL holds the line |
| `file`, `old`, `new` | The line as it stands and its faulty form |
| `test` | Catching test as `<dv area>[@<tb suffix>]:<test name>`, or the eqy proof as `eqy:<module> <parameters>` |
| `state` | `drawn` (not yet run), `ci` (run by `make mutants`), `equivalent` (eqy proves the faulty module equivalent to the original, with its submodules as shared black boxes), `survived: <reason>` (needs a new test), `waived: <reason>` |

An `equivalent` row is proved by eqy with the module's submodules as shared
black boxes, its memories split into words, every register (named `*_r`) as a
partition of its own proved by SAT induction of depth 2, and the rest of the
module as one combinational partition proved by ABC. eqy's default bit-level
partitions (2,830 in the tag pipeline before its split into front and back
halves) do not finish in CI time, and its default partition step crashes on
the memories of `pbl_l2_data_bank`. The sizes in the test column are those of
the reduced builds (64 sets per slice, 4 SMs and 4 slices). M09, M22 and M24
widen a loop that only assigns elements of an array, so the extra pass
assigns an element past its end, which has no effect at any size. The reduced
sizes keep the proofs short.

The units drawn after the first draw are the L2 maintenance engine (`maint`),
the variant I system port (`sys_i`), the reconfiguration sequencer
(`reconfig`), the variant D host port (`sys_d`) and the slice's system-port
path (`l2_sys`, `pbl_l2_sys`).

Rows removed because their line is gone: M04 and M18 (the L1 request-ready and
outbound-queue push lines were rewritten in the L1 rework), M25 (the
register block's memory-log clear now uses the write that passed the refusal
checks) and M35 (the host port's read buffer is now read out per AXI ID, so
its in-order read line is gone) and M16 (the memory port's per-MSHR read
busy flag became a queue of up to four reads per ID when the MSHRs began to
widen their fetches).

Rows that follow their line: M09 and M28 moved with the tag pipeline split
(to `pbl_l2_tag_back.sv` and `pbl_l2_tag_front.sv`), and M28's line now
takes the way mask and the freeze from their T2 registers (`t2_mask_r`,
`t2_frozen_r`), and its fault (the freeze not inverted) is unchanged. M10's line in
`pbl_l2_mshr.sv` now indexes the error flags by `fill_idx`, the sized copy of
the fill's MSHR number, so its old and new text name `fill_idx`; the fault
(the flag cleared instead of set) is unchanged. M40's line gained an alignment space before its `=` when
the partition queue was reworked, and its old and new text follow it. M27's line lost the
alignment spaces before its `=` when the RTL was formatted with Verible, and
its old and new text follow it. M26's loop now counts to `NUM_MSHR`, the size parameter
of `pbl_l1_mshr` that replaced the package constant `L1_MSHRS` there. M10's
line moved, unchanged, to `pbl_l2_mshr_table.sv` when the slice MSHRs were
split into an entry table, a line lookup and target lists.

M32 (the maintenance drain ends while a posted write is still pending) is
run against `maint_slow_b`, because `maint_rand`, its test before, passed on
it in `make ci` on the current RTL; which change of the RTL caused that was
not isolated, and `maint_rand` itself is unchanged. `maint_slow_b` fails
on it with the maintenance busy flag falling 824 cycles after the last write
response, and the watchdogs of `maint_race` and `maint_reset` stop it too.

M39 was not drawn. It was placed by hand to remove the same-cycle allocation
match of the L1 MSHR lookup (`lu_alloc_hit` tied to 0), because no test
landed a last fill in the P1 cycle of a merging load; its fault, a constant,
is not one of `draw.py`'s operators. The test `fill_p1` kills it.
