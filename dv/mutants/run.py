#!/usr/bin/env python3
# =============================================================================
# run.py
# Apply each mutant to a copy and run its catching test
# =============================================================================
"""Rows of mutants.tsv are deliberate test bugs. Each selected row is applied to
a copy of rtl/ and dv/ under build/mutants/<id>/, the testbench named in its
test column is built there and that test is run. A failing test (including its
cycle watchdog) kills the mutant. A build error or a wall-clock time-out is no
kill. Rows in state 'ci' must be killed; rows marked 'waived: <reason>' are
reported and not counted. With --find, every test of the row's testbench is
run and the killers are listed, to fill in the test column."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
sys.path.insert(0, str(ROOT / "dv"))
import run as runner  # noqa: E402


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv", work / "dv", ignore=shutil.ignore_patterns("mutants"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return f"line gone ({len(hits)} matches)"
    line = lines[hits[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


DEFAULT_BENCH = {"l1": "l1", "xbar": "xbar@_4x4", "l2": "l2", "regs": "top/d1x1"}


def bench_of(spec, unit):
    if spec == "-":
        spec = DEFAULT_BENCH[unit] + ":"
    bench, _, test = spec.partition(":")
    area, _, suffix = bench.partition("@")
    return area, suffix, test


def run_row(row, find, jobs, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    problem = apply(row, work)
    if problem:
        return row["id"], "gone", problem
    area, suffix, test = bench_of(row["test"], row["unit"])
    tb_file = work / "dv" / area / f"tb{suffix}.f"
    out = work / "obj"
    # Unoptimised C++ builds several times faster, and the tests are short
    cmd = ["verilator", *runner.VERILATOR_FLAGS, "-j", str(jobs), "-Mdir", str(out), "-o", "sim",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
           "-f", str(tb_file.relative_to(work))]
    built = subprocess.run(cmd, cwd=work, capture_output=True, text=True, env=runner.build_env())
    if built.returncode != 0:
        (work / "build.log").write_text(built.stdout + built.stderr)
        return row["id"], "no-build", "see build.log"
    tests = runner.parse_tests(tb_file.with_name(f"tests{suffix}.txt"), False)
    if not find:
        tests = [t for t in tests if t[0] == test]
        if not tests:
            return row["id"], "error", f"test {test} not listed"
    killers = []
    for name, args, _known in tests:
        cmd = [str(out / "sim"), f"+test={name}", "+seed=1", "+verilator+seed+1",
               "+verilator+rand+reset+2", *args]
        try:
            result = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=timeout)
            text = result.stdout + result.stderr
            if result.returncode != 0 or not re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M):
                killers.append(name)
                break
        except subprocess.TimeoutExpired:
            pass
    if killers:
        spec = row["test"] if row["test"] != "-" else DEFAULT_BENCH[row["unit"]] + ":" + killers[0]
        return row["id"], "killed", spec
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--find", action="store_true")
    parser.add_argument("--all", action="store_true", help="run every row, not only state ci")
    parser.add_argument("--timeout", type=int, default=300)
    opts = parser.parse_args()

    rows = load_rows()
    if opts.ids:
        rows = [r for r in rows if r["id"] in opts.ids]
    elif not opts.all:
        rows = [r for r in rows if r["state"] == "ci" or r["state"].startswith("waived")]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    workers = max(1, (os.cpu_count() or 2) // 2)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_row, r, opts.find, 2, opts.timeout): r for r in rows}
        for future in concurrent.futures.as_completed(futures):
            ident, state, detail = future.result()
            results[ident] = (state, detail)

    killed = bad = 0
    for row in rows:
        state, detail = results[row["id"]]
        waived = row["state"].startswith("waived")
        print(f"{row['id']} {row['unit']:5} {state:9} {detail} {'(' + row['state'] + ')' if waived else ''}")
        if state == "killed":
            killed += 1
        elif not waived:
            bad += 1
    print(f"{killed} passed, {bad} failed")
    return 0 if bad == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
