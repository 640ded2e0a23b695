#!/usr/bin/env python3
# =============================================================================
# run.py
# Build and run every testbench listed under dv/
# =============================================================================
"""Builds each dv/<area>/tb<suffix>.f with Verilator and runs the tests listed
in the matching tests<suffix>.txt. Tests named *_long or *_long<k>, and every test of a list
holding the line '# bench: long', run only with --long; a testbench with no
other test is then not built. A test passes only on its own closing line
'TEST PASSED <name>' with exit code 0. A build error, crash, time-out or a
missing closing line is a failure. Lines marked '# known: <reason>' are run
and reported, and do not fail the suite.

Builds and runs share one budget of cores (nproc) and memory (MemTotal). A
build takes the cores given by the line '// build-jobs: <n>' of its tb*.f (two
by default) and the memory given by '// build-memory: <GiB>' (1 GiB by
default); a run takes one core and '// run-memory: <GiB>' (0.5 GiB by default),
and its time-out is scaled by '// timeout-scale: <n>'. Tests of a testbench
start as soon as it is built. When PBL_TOP_LOCK names a file, top-level builds
hold an flock on it while compiling, so that several checkouts on one machine
build their top levels one at a time. Each build log ends with the verilation
and C++ compile times and the size of the generated C++."""

import argparse
import concurrent.futures
import fcntl
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
# Verilator packs the generated C++ into as many compile units as build jobs
# by default; one such unit of a top-level bench takes gcc most of an hour, so
# every file is compiled alone. -O1 compiles about a third faster than -Os.
# gcc's time grows faster than the size of a function, and at 16 slices the
# ordered logic comes out in functions of up to 10 MB, so they are split.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-groups", "256", "--output-split-cfuncs", "3000", "-MAKEFLAGS", "OPT_FAST=-O1",
]
BUILD_JOBS = 2


# =============================================================================
# Core and memory budget
# =============================================================================
def machine():
    cores = len(os.sched_getaffinity(0))
    mem_gib = 24.0
    try:
        text = pathlib.Path("/proc/meminfo").read_text()
        mem_gib = int(re.search(r"^MemTotal:\s+(\d+)", text, re.M).group(1)) / 2**20
    except (OSError, AttributeError):
        pass
    return cores, mem_gib


class Budget:
    def __init__(self, cores, mem_gib):
        self.total = (cores, mem_gib)
        self.free = [cores, mem_gib]
        self.cond = threading.Condition()

    def take(self, cores, mem_gib):
        # A request larger than the machine still runs, alone
        cores = min(cores, self.total[0])
        mem_gib = min(mem_gib, self.total[1])
        with self.cond:
            self.cond.wait_for(lambda: self.free[0] >= cores and self.free[1] >= mem_gib)
            self.free[0] -= cores
            self.free[1] -= mem_gib
        return cores, mem_gib

    def give(self, taken):
        with self.cond:
            self.free[0] += taken[0]
            self.free[1] += taken[1]
            self.cond.notify_all()


# =============================================================================
# Test lists
# =============================================================================
def find_benches(areas):
    benches = []
    for tb_file in sorted((ROOT / "dv").rglob("tb*.f")):
        area = str(tb_file.parent.relative_to(ROOT / "dv"))
        if areas and not any(area == a or area.startswith(a + "/") for a in areas):
            continue
        suffix = tb_file.stem[2:]
        tests = tb_file.parent / f"tests{suffix}.txt"
        benches.append((f"{area}{suffix}".replace("/", "_"), tb_file, tests))
    return benches


def list_option(path, key, default):
    match = re.search(rf"^//\s*{key}:\s*(\S+)\s*$", path.read_text(), re.M)
    return type(default)(match.group(1)) if match else default


def parse_tests(path, include_long):
    tests = []
    text = path.read_text()
    # A list holding the line '# bench: long' is run only with --long
    if re.search(r"^#\s*bench:\s*long\s*$", text, re.M) and not include_long:
        return tests
    for raw in text.splitlines():
        line, _, comment = raw.partition("#")
        words = shlex.split(line)
        if not words:
            continue
        known = None
        match = re.match(r"\s*known:\s*(.*)", comment)
        if match:
            known = match.group(1).strip()
        name = words[0]
        if re.search(r"_long\d*$", name) and not include_long:
            continue
        tests.append((name, words[1:], known))
    return tests


# =============================================================================
# Build and run
# =============================================================================
def build_env():
    """Compiler cache for the generated C++, when ccache is installed."""
    env = dict(os.environ)
    env.setdefault("TMPDIR", "/tmp")
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "20G")
    return env


def verilate(tb_file, obj_dir, extra, jobs, cwd, log):
    """Runs Verilator on one list; top-level lists hold PBL_TOP_LOCK."""
    cmd = ["verilator", *VERILATOR_FLAGS, *extra, "-j", str(jobs), "-Mdir", str(obj_dir),
           "-o", "sim", "-f", str(tb_file.relative_to(cwd))]
    lock_path = os.environ.get("PBL_TOP_LOCK")
    top_level = tb_file.parent.parent.name == "top"
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        lock = open(lock_path, "a") if lock_path and top_level else None
        try:
            if lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
            start = time.monotonic()
            compile_start = None
            proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    env=build_env(), text=True, errors="replace")
            for line in proc.stdout:
                # Verilator hands over to make once the C++ is written
                if compile_start is None and re.match(r"make(\[\d+\])?: Entering|make -C ", line):
                    compile_start = time.monotonic()
                handle.write(line)
            # CPU time of Verilator, make and every compiler it ran
            _, status, usage = os.wait4(proc.pid, 0)
            proc.returncode = os.waitstatus_to_exitcode(status)
            end = time.monotonic()
            if compile_start is not None:
                handle.write(f"verilation time {compile_start - start:.0f} s\n")
                handle.write(f"C++ compile time {end - compile_start:.0f} s\n")
            handle.write(f"build CPU time {usage.ru_utime + usage.ru_stime:.0f} s\n")
            sources = sorted(obj_dir.glob("*.cpp"), key=lambda path: path.stat().st_size)
            if sources:
                total = sum(path.stat().st_size for path in sources) / 1e6
                handle.write(f"generated C++ {total:.1f} MB in {len(sources)} files, largest "
                             f"{sources[-1].name} {sources[-1].stat().st_size / 1e6:.1f} MB\n")
            handle.write(f"build time {end - start:.0f} s\n")
        finally:
            if lock:
                lock.close()
    return proc.returncode == 0


def build(bench, tb_file, extra, jobs):
    out = ROOT / "build" / "test" / bench
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    ok = verilate(tb_file, out / "obj", extra, jobs, ROOT, log)
    return ok, out / "obj" / "sim", log


def run_test(binary, name, args, seed, timeout, cwd, log):
    cmd = [str(binary), f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2", *args]
    try:
        result = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as exc:
        text = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nTIME-OUT after {timeout} s\n"
        code = -1
    if log:
        log.write_text(text)
    passed = code == 0 and re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M) is not None
    failed_line = re.search(r"^TEST FAILED.*$", text, re.M)
    reason = failed_line.group(0) if failed_line else f"exit {code}, no closing line" if not passed else ""
    if re.search(r"%Error|Assertion failed|ASSERT", text) and passed:
        passed = False
        reason = "assertion or error message in log"
    return passed, reason, code == -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("areas", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--cores", type=int, default=0, help="cap on the cores used (default nproc)")
    parser.add_argument("--max-build-jobs", type=int, default=0,
                        help="cap on the compile jobs of one build (default the list's)")
    opts = parser.parse_args()

    cores, mem_gib = machine()
    if opts.cores > 0:
        cores = min(cores, opts.cores)
    budget = Budget(cores, mem_gib)
    extra = ["--coverage-line", "--coverage-user"] if opts.coverage else []
    benches = find_benches(opts.areas)
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1
    print(f"{cores} cores, {mem_gib:.0f} GiB", flush=True)
    start = time.monotonic()

    failed = 0
    results = []
    lock = threading.Lock()

    def run_one(bench, binary, name, args, known, timeout):
        taken = budget.take(1, list_option(list_of[bench], "run-memory", 0.5))
        try:
            log = binary.parent.parent / f"{name}.s{opts.seed}.log"
            ok, reason, _ = run_test(binary, name, args, opts.seed, timeout, ROOT, log)
        finally:
            budget.give(taken)
        with lock:
            results.append((bench, name, ok, known, reason, log))

    def build_and_run(bench, tb_file, tests):
        nonlocal failed
        jobs = list_option(list_of[bench], "build-jobs", BUILD_JOBS)
        if opts.max_build_jobs > 0:
            jobs = min(jobs, opts.max_build_jobs)
        taken = budget.take(jobs, list_option(list_of[bench], "build-memory", 1.0))
        try:
            ok, binary, log = build(bench, tb_file, extra, min(jobs, taken[0]))
        finally:
            budget.give(taken)
        print(f"built {bench} at {time.monotonic() - start:.0f} s{'' if ok else ' (failed)'}", flush=True)
        if not ok:
            with lock:
                print(f"FAIL {bench}: build failed, see {log.relative_to(ROOT)}")
                failed += 1
            return []
        timeout = opts.timeout * list_option(list_of[bench], "timeout-scale", 1)
        return [runs.submit(run_one, bench, binary, name, args, known, timeout)
                for name, args, known in tests]

    list_of = {}
    jobs = []
    for bench, tb_file, tests_file in benches:
        if not tests_file.exists():
            print(f"FAIL {bench}: {tests_file.relative_to(ROOT)} missing")
            failed += 1
            continue
        tests = parse_tests(tests_file, opts.long)
        if tests:
            list_of[bench] = tb_file
            jobs.append((list_option(tb_file, "build-memory", 1.0), bench, tb_file, tests))

    # Largest builds first, since they are the longest
    jobs.sort(key=lambda job: -job[0])
    with concurrent.futures.ThreadPoolExecutor(max_workers=256) as runs, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(jobs))) as builds:
        pending = [builds.submit(build_and_run, bench, tb_file, tests)
                   for _, bench, tb_file, tests in jobs]
        for future in pending:
            for run in future.result():
                run.result()

    passed = known_fail = 0
    for bench, name, ok, known, reason, log in sorted(results, key=lambda r: (r[0], r[1])):
        if ok:
            passed += 1
            tag = "PASS" if not known else "PASS (listed as known failing; remove the mark)"
            print(f"{tag} {bench}/{name}")
        elif known:
            known_fail += 1
            print(f"KNOWN {bench}/{name}: {known} [{reason}]")
        else:
            failed += 1
            print(f"FAIL {bench}/{name}: {reason} ({log.relative_to(ROOT)})")

    print(f"wall time {time.monotonic() - start:.0f} s")
    print(f"known failing: {known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
