#!/usr/bin/env python3
# =============================================================================
# run.py
# Line, branch and cover-point coverage of the RTL
# =============================================================================
"""Builds each named testbench with Verilator's line and user coverage, one
build at a time, runs its tests (long ones left out), merges the data of the
tests that passed with verilator_coverage and reports lines and branches hit
in every RTL file. A line is a source line of a block that Verilator
instruments, and a branch is one arm of an if, case or ?: operator. Coverage
points listed in exclusions.txt, by file, line and optionally the arm, are
left out of the figures; an exclusion that names no point, or whose point was
hit, fails the run. The run also fails on a build error, a failed test, a
total below the target, an RTL file that no testbench read, a cover property
never hit, or a cover point of the test plan (cover_points.txt) that has no
cover properties or no data."""

import argparse
import collections
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
OUT = ROOT / "build" / "coverage"
sys.path.insert(0, str(ROOT / "dv"))
import run as runner  # noqa: E402

UNIT_BENCHES = ["l1", "l2", "l2i", "xbar", "reconfig", "sysd", "sysi"]
# Cover properties bound into the RTL, by testbench
COVER_FILES = {"reconfig": ["dv/coverage/pbl_reconfig_cover.sv"],
               "sysd": ["dv/coverage/pbl_sys_d_cover.sv"]}
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
TARGET = 90.0


# =============================================================================
# Build and run one testbench
# =============================================================================
def run_bench(bench, timeout, budget):
    """Returns (data files of passing tests, failures) for dv/<area>/tb<suffix>.f."""
    area, _, suffix = bench.partition("@")
    tb_file = ROOT / "dv" / area / f"tb{suffix}.f"
    work = OUT / f"{area.replace('/', '_')}{suffix}"
    work.mkdir(parents=True, exist_ok=True)
    for stale in work.glob("*.dat"):
        stale.unlink()
    started = time.monotonic()
    # The cover files follow the list, which holds the packages they import
    build_list = tb_file
    if bench in COVER_FILES:
        build_list = work / "cover.f"
        build_list.write_text("\n".join([f"-f {tb_file.relative_to(ROOT)}", *COVER_FILES[bench], ""]))
    if not runner.verilate(build_list, work / "obj", COVERAGE_FLAGS, runner.BUILD_JOBS, ROOT,
                           work / "build.log"):
        return [], [f"{bench}: build failed, see {work.relative_to(ROOT)}/build.log"]
    print(f"built {bench} in {time.monotonic() - started:.0f} s", flush=True)

    tests = runner.parse_tests(tb_file.with_name(f"tests{suffix}.txt"), False)
    timeout *= runner.list_option(tb_file, "timeout-scale", 1)

    def one(test):
        name, args, known = test
        data = work / f"{name}.dat"
        data.unlink(missing_ok=True)
        taken = budget.take(1, runner.list_option(tb_file, "run-memory", 0.5))
        try:
            passed, reason, _ = runner.run_test(work / "obj" / "sim", name,
                                                [*args, f"+verilator+coverage+file+{data}"],
                                                1, timeout, ROOT, work / f"{name}.log")
        finally:
            budget.give(taken)
        if not passed:
            data.unlink(missing_ok=True)
        return name, passed and data.exists(), reason or "no coverage data written", known

    data_files, failures = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests) or 1) as pool:
        for name, passed, reason, known in pool.map(one, tests):
            if passed:
                data_files.append(work / f"{name}.dat")
            elif known:
                print(f"known failing {bench}/{name}, its data left out: {known}")
            else:
                failures.append(f"{bench}/{name}: {reason}")
    print(f"ran {bench}: {len(data_files)} of {len(tests)} tests passed, "
          f"{time.monotonic() - started:.0f} s in all", flush=True)
    return data_files, failures


# =============================================================================
# Report
# =============================================================================
def read_points(path):
    """Coverage points of RTL files, summed over hierarchy: key -> count."""
    points = collections.Counter()
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        source = pathlib.Path(fields.get("f", ""))
        if source.is_absolute():
            source = source.relative_to(ROOT) if source.is_relative_to(ROOT) else source
        if not str(source).startswith("rtl/") and fields["t"] != "user":
            continue
        key = (str(source), int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("S", fields["l"]))
        points[key] += int(match.group(2))
    return points


def read_exclusions():
    exclusions = {}
    for raw in (HERE / "exclusions.txt").read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        source, place, reason = raw.split(None, 2)
        line, _, arm = place.partition(":")
        exclusions[(source, int(line), arm)] = reason
    return exclusions


def read_plan():
    """Test plan cover points, each with the file of its cover properties or '-'."""
    plan = []
    for raw in (HERE / "cover_points.txt").read_text().splitlines():
        if raw.strip() and not raw.startswith("#"):
            source, point = raw.split(None, 1)
            plan.append((source, point))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def files_read(benches):
    """RTL files that Verilator read for the named testbenches."""
    read = set()
    for bench in benches:
        for depend in (OUT / bench.replace("/", "_").replace("@", "")).glob("obj/*__ver.d"):
            read |= {word for word in depend.read_text().split() if word.startswith("rtl/")}
    return read


def report(points, exclusions, read):
    """Prints the per-file table; returns the problems found."""
    problems = []
    used = set()
    # A source line counts as hit when the smallest block or arm holding it was
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    user = []
    for (source, line, _column, kind, label, spans), count in sorted(points.items()):
        if kind == "user":
            user.append((source, line, label, count))
            continue
        excluded = {(source, line, ""), (source, line, label)} & set(exclusions)
        if excluded:
            used |= excluded
            if count:
                problems.append(f"excluded point {source}:{line} {label} was hit {count} times")
            continue
        held = []
        for span in spans.split(","):
            first, _, last = span.partition("-")
            held += range(int(first), int(last or first) + 1)
        for number in held:
            size, hit = lines[source].get(number, (1 << 30, False))
            if len(held) < size:
                lines[source][number] = (len(held), count > 0)
            elif len(held) == size:
                lines[source][number] = (size, hit or count > 0)
        if kind == "branch" or label != "block":
            branches[source][0] += count > 0
            branches[source][1] += 1
    for key in sorted(set(exclusions) - used):
        problems.append(f"exclusion {key[0]}:{key[1]} {key[2]} names no coverage point")

    print(f"{'File':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(hit for _, hit in lines[source].values())
        line_all = len(lines[source])
        branch_hit, branch_all = branches[source]
        totals = [a + b for a, b in zip(totals, (line_hit, line_all, branch_hit, branch_all))]
        print(f"{source:44} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):6.1f} "
              f"{branch_hit:>6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f}")
    line_pct, branch_pct = percent(*totals[0:2]), percent(*totals[2:4])
    print(f"{'Total':44} {totals[0]:>6}/{totals[1]:<6} {line_pct:6.1f} "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_pct:6.1f}")
    print(f"excluded points: {len(used)}")
    # A file never read is not measured; one read holds no procedural code or is left
    # out by a generate branch of the builds run
    for source in sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv")):
        if source in {key[0] for key in points}:
            continue
        if source in read:
            print(f"{source:44} read, no coverage point")
        else:
            print(f"{source:44} not in any testbench run")
            problems.append(f"{source} is not measured")
    for source, line, label, count in user:
        print(f"cover {label:24} {source}:{line} hit {count} times")
        if not count:
            problems.append(f"cover {label} at {source}:{line} never hit")
    for source, point in read_plan():
        if source == "-":
            problems.append(f"test plan cover point not written as cover properties: {point}")
        elif source not in {entry[0] for entry in user}:
            problems.append(f"test plan cover point with no data from {source}: {point}")
    for name, value in (("line", line_pct), ("branch", branch_pct)):
        if value < TARGET:
            problems.append(f"{name} coverage {value:.1f}% is below the {TARGET:.0f}% target")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", default=UNIT_BENCHES,
                        help="dv areas, <area>@<suffix> for tb<suffix>.f")
    parser.add_argument("--report", action="store_true",
                        help="merge and report the data already under build/coverage")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--cores", type=int, help="cores to use instead of the whole machine")
    opts = parser.parse_args()

    started = time.monotonic()
    failures = []
    if not opts.report:
        cores, mem_gib = runner.machine()
        budget = runner.Budget(opts.cores or cores, mem_gib)
        for bench in opts.benches:
            _, bench_failures = run_bench(bench, opts.timeout, budget)
            failures += bench_failures

    data_files = sorted(str(path) for bench in opts.benches
                        for path in (OUT / bench.replace("/", "_").replace("@", "")).glob("*.dat"))
    merged = OUT / "merged.dat"
    if not data_files:
        failures.append("no coverage data")
    elif subprocess.run(["verilator_coverage", "--write", str(merged), *data_files]).returncode:
        failures.append("verilator_coverage could not merge the data")
    else:
        subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), str(merged)],
                       stdout=subprocess.DEVNULL)
        failures += report(read_points(merged), read_exclusions(), files_read(opts.benches))

    print(f"data files merged: {len(data_files)}")
    print(f"wall time {time.monotonic() - started:.0f} s")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
