#!/usr/bin/env python3
# =============================================================================
# run.py
# Build and run every testbench listed under dv/
# =============================================================================
"""Builds each dv/<area>/tb<suffix>.f with Verilator and runs the tests listed in
the matching tests<suffix>.txt. Tests named *_long or *_long<k>, tests whose
line ends in the comment '# long', and every test of a list holding the line
'# bench: long', run only with --long; a testbench with no other test is then
not built. A test passes only on its own closing line 'TEST PASSED <name>'
with exit code 0. A build error, crash, time-out or a missing closing line is
a failure. Lines marked '# known: <reason>' are run and reported, and do not
fail the suite.

Builds and runs share one budget of cores (nproc) and memory (MemTotal). A
build takes the cores given by the line '// build-jobs: <n>' of its tb*.f (two
by default) for its C++ compile and one core for its verilation, and the
memory given by '// build-memory: <GiB>' (1 GiB by default); a run takes one
core and '// run-memory: <GiB>' (0.5 GiB by default), and its time-out is
scaled by '// timeout-scale: <n>'. '// cxx-opt: <flag>' sets the optimisation
of the generated C++ (-O1 by default), and '// cxx-opt-tb: -O0' compiles the
C++ of module tb, where the test sequences are, without optimisation. Cores go
out in a fixed order, never to a later job while an earlier one waits:
compiles of verilated builds, then builds, largest '// build-cost: <s>' (the
CPU seconds of one build, roughly) first, then tests, those of the costliest
builds first. Tests of a testbench start as soon as it is built. When
PBL_TOP_LOCK names a file, top-level builds hold an flock on it while
building, so that several checkouts on one machine build their top levels one
at a time. Each build log ends with the verilation and C++ compile times and
the size of the generated C++. The CPU seconds of every build and test (with
their child processes) are printed, summed per bench and in all.

With --coverage every bench is built with line and user (cover point)
coverage, and each passing test leaves its data at
build/test/<bench>/cov/<test>.dat; the data of a failing test is removed. A
bench whose list holds the line '// coverage: off, <reason>' is built and run
without coverage, and dv/coverage/report.py expects no data from it."""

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
# Verilation and the C++ compile run as two steps, so that the single-threaded
# verilation holds one core of the budget and the compile its build jobs.
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-groups", "256", "--output-split-cfuncs", "3000",
]
BUILD_JOBS = 2
CXX_OPT = "-O1"

# Every generated file is compiled with the precompiled header of all class
# headers (133 MB in a 4 x 4 top), which takes about 0.9 CPU s to load even
# for an empty file, and a top-level bench has 500 to 950 files. The files of
# each class list are therefore compiled in units of about UNIT_MB, a
# generated .cpp that includes its members. At 4 MB the header costs a few
# per cent of a unit (the RTL compiles at about 5 CPU s per MB at -O1), the
# units of a top-level bench still outnumber its build jobs, and a mutant that
# changes one file recompiles a few MB.
UNIT_MB = 4.0
UNIT_LISTS = ("VM_CLASSES_FAST", "VM_CLASSES_SLOW", "VM_SUPPORT_FAST", "VM_SUPPORT_SLOW")

# The test sequences of module tb, with every task inlined at each call, take
# gcc about twice as long at -O1 as at -O0. PBL_TB_OPT=-O0 compiles the
# files of module tb like Verilator's slow files, with their precompiled
# header; 'private' keeps the setting off the shared prerequisites.
TB_OPT_MAKEFILE = """include {makefile}
ifneq ($(PBL_TB_OPT),)
PBL_TB_OBJS := $(filter $(VM_PREFIX)_tb.o $(VM_PREFIX)_tb__%.o,$(VK_OBJS_FAST))
$(PBL_TB_OBJS): $(VK_PCH_H).slow.gch
$(PBL_TB_OBJS): private override OPT_FAST := $(PBL_TB_OPT)
$(PBL_TB_OBJS): private override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
endif
"""


class BuildError(Exception):
    pass


# =============================================================================
# Compile units
# =============================================================================
def class_lists(text):
    """The file lists of a generated V*_classes.mk: name -> (span, files)."""
    lists = {}
    for name in UNIT_LISTS:
        match = re.search(rf"^{name} \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.M)
        if not match:
            raise BuildError(f"no list {name} in the generated class makefile")
        lists[name] = (match.span(1), [line.strip(" \t\\") for line in match.group(1).splitlines()])
    return lists


UNIT_HEADER = "// Compile unit of dv/run.py\n"


def is_unit(path):
    with open(path, "rb") as handle:
        return handle.read(len(UNIT_HEADER)) == UNIT_HEADER.encode()


def unit_members(obj_dir, name):
    """Members of a compile unit written by compile_units, or [name] for a file."""
    path = obj_dir / f"{name}.cpp"
    if not path.is_file() or not is_unit(path):
        return [name]
    return re.findall(r'^#include "(\S+)\.cpp"$', path.read_text(), re.M)


def group_files(obj_dir, members, of_tb):
    """Splits a list into groups of about UNIT_MB in list order, the files of
    module tb apart. A file past the unit size is compiled alone."""
    groups = []
    for tb_part in (True, False):
        group, size = [], 0
        for member in (member for member in members if of_tb(member) == tb_part):
            member_size = (obj_dir / f"{member}.cpp").stat().st_size
            if member_size >= UNIT_MB * 1e6:
                groups.append([member])
                continue
            if group and size + member_size > UNIT_MB * 1e6:
                groups.append(group)
                group, size = [], 0
            group.append(member)
            size += member_size
        if group:
            groups.append(group)
    return groups


def compile_units(obj_dir, units_from=None):
    """Replaces the file lists of the generated V*_classes.mk by compile units
    of about UNIT_MB. The files of module tb get units of their own, named
    <prefix>_tb__unit*, so that the PBL_TB_OPT filter still finds them. With
    units_from, a list whose files are those of the same list in that build
    keeps its units, so that ccache serves every unit whose members are
    unchanged. Returns (files, units, reused lists); raises BuildError when a
    listed file is missing."""
    makefile = next(obj_dir.glob("V*_classes.mk"), None)
    if not makefile:
        raise BuildError(f"no V*_classes.mk in {obj_dir}")
    prefix = makefile.name[:-len("_classes.mk")]

    def of_tb(member):
        return member == f"{prefix}_tb" or member.startswith(f"{prefix}_tb__")

    text = makefile.read_text()
    lists = class_lists(text)
    reference = {}
    if units_from and (units_from / makefile.name).is_file():
        for name, (_, units) in class_lists((units_from / makefile.name).read_text()).items():
            reference[name] = [unit_members(units_from, unit) for unit in units]

    files = units_total = 0
    reused = []
    # Last list first, so that the spans of the others stay valid
    for name in sorted(lists, key=lambda name: -lists[name][0][0]):
        span, listed = lists[name]
        # Verilator leaves the makefile as it is when it skips an identical run
        members = [member for unit in listed for member in unit_members(obj_dir, unit)]
        for member in members:
            if not (obj_dir / f"{member}.cpp").is_file():
                raise BuildError(f"{member}.cpp, listed in {makefile.name}, is missing")
        files += len(members)

        if name in reference and sorted(sum(reference[name], [])) == sorted(members):
            groups = reference[name]
            reused.append(name)
        else:
            groups = group_files(obj_dir, members, of_tb)

        # Unit files
        tag = name[len("VM_"):].lower()
        units = []
        for group in groups:
            if len(group) == 1:
                units.append(group[0])
                continue
            unit = f"{prefix}{'_tb' if of_tb(group[0]) else ''}__unit_{tag}{len(units)}"
            if unit in members:
                raise BuildError(f"compile unit {unit} has the name of a generated file")
            body = UNIT_HEADER + "".join(f'#include "{member}.cpp"\n' for member in group)
            path = obj_dir / f"{unit}.cpp"
            if not path.is_file() or path.read_text() != body:
                path.write_text(body)
            units.append(unit)
        units_total += len(units)
        text = text[:span[0]] + "".join(f"  {unit} \\\n" for unit in units) + text[span[1]:]
    makefile.write_text(text)
    return files, units_total, reused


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
    """Grants cores and memory in the order of (rank, arrival). A waiting job
    blocks every job behind it, so that single-core test runs cannot starve a
    build that needs several cores."""

    def __init__(self, cores, mem_gib):
        self.total = (cores, mem_gib)
        self.free = [cores, mem_gib]
        self.cond = threading.Condition()
        self.waiting = []
        self.arrivals = 0

    def take(self, cores, mem_gib, rank=(0, 0)):
        # A request larger than the machine still runs, alone
        cores = min(cores, self.total[0])
        mem_gib = min(mem_gib, self.total[1])
        with self.cond:
            self.arrivals += 1
            ticket = (rank, self.arrivals)
            self.waiting.append(ticket)
            self.cond.wait_for(lambda: min(self.waiting) == ticket and self.free[0] >= cores
                               and self.free[1] >= mem_gib)
            self.waiting.remove(ticket)
            self.free[0] -= cores
            self.free[1] -= mem_gib
            self.cond.notify_all()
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
        # '# long' moves a line to --long; it may be followed by ', known: <reason>'
        long_line = re.match(r"\s*long\b\s*,?", comment)
        if long_line:
            comment = comment[long_line.end():]
        known = None
        match = re.match(r"\s*known:\s*(.*)", comment)
        if match:
            known = match.group(1).strip()
        name = words[0]
        if (long_line or re.search(r"_long\d*$", name)) and not include_long:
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


def split_make_flags(flags):
    """Separates the -MAKEFLAGS values, which go to the C++ compile step after
    the default optimisation, so that they override it."""
    verilator_flags, make_flags = [], [f"OPT_FAST={CXX_OPT}"]
    words = iter(flags)
    for word in words:
        if word == "-MAKEFLAGS":
            make_flags += shlex.split(next(words))
        else:
            verilator_flags.append(word)
    return verilator_flags, make_flags


def verilate(tb_file, obj_dir, extra, jobs, cwd, log, compile_jobs=None, compile_flags=None,
             units_from=None):
    """Runs Verilator on one list, then make on the generated C++ in compile
    units (units_from as for compile_units). When given, compile_jobs() is
    called between the two steps and returns the compile's job count, and
    compile_flags() returns make flags that override the others. Top-level
    lists hold PBL_TOP_LOCK for both steps."""
    flags, make_flags = split_make_flags([*VERILATOR_FLAGS, *extra])
    cmd = ["verilator", *flags, "--verilate-jobs", "1", "-Mdir", str(obj_dir),
           "-o", "sim", "-f", str(tb_file.relative_to(cwd))]
    lock_path = os.environ.get("PBL_TOP_LOCK")
    top_level = tb_file.parent.parent.name == "top"
    cpu = 0.0
    with open(log, "w") as handle:
        def step(command):
            nonlocal cpu
            handle.write(" ".join(command) + "\n")
            handle.flush()
            proc = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    env=build_env())
            # CPU time of the step and of every compiler it ran
            _, status, usage = os.wait4(proc.pid, 0)
            cpu += usage.ru_utime + usage.ru_stime
            handle.flush()
            return os.waitstatus_to_exitcode(status) == 0

        lock = open(lock_path, "a") if lock_path and top_level else None
        try:
            if lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
            start = time.monotonic()
            ok = step(cmd)
            compile_start = end = time.monotonic()
            if ok:
                try:
                    files, units, reused = compile_units(obj_dir, units_from)
                    handle.write(f"compile units: {files} files in {units} units of up to "
                                 f"{UNIT_MB:.0f} MB\n")
                    if units_from:
                        handle.write(f"units of {len(reused)} of {len(UNIT_LISTS)} lists as in "
                                     f"{units_from}\n")
                except BuildError as error:
                    handle.write(f"%Error: compile units: {error}\n")
                    ok = False
            if ok:
                if compile_jobs:
                    jobs = compile_jobs()
                if compile_flags:
                    make_flags += compile_flags()
                compile_start = time.monotonic()
                makefile = next(path.name for path in obj_dir.glob("V*.mk")
                                if not path.name.endswith("_classes.mk"))
                (obj_dir / "pbl_build.mk").write_text(TB_OPT_MAKEFILE.format(makefile=makefile))
                ok = step(["make", "-C", str(obj_dir), "-f", "pbl_build.mk", "-j", str(jobs),
                           *make_flags])
                end = time.monotonic()
            handle.write(f"verilation time {compile_start - start:.0f} s\n")
            handle.write(f"C++ compile time {end - compile_start:.0f} s\n")
            handle.write(f"build CPU time {cpu:.0f} s\n")
            sources = sorted((path for path in obj_dir.glob("*.cpp") if not is_unit(path)),
                             key=lambda path: path.stat().st_size)
            if sources:
                total = sum(path.stat().st_size for path in sources) / 1e6
                handle.write(f"generated C++ {total:.1f} MB in {len(sources)} files, largest "
                             f"{sources[-1].name} {sources[-1].stat().st_size / 1e6:.1f} MB\n")
            handle.write(f"build time {end - start:.0f} s\n")
        finally:
            if lock:
                lock.close()
    return ok, cpu


def coverage_off(tb_file):
    """True when the list opts out of coverage with '// coverage: off, <reason>'."""
    match = re.search(r"^//\s*coverage:\s*(.*?)\s*$", tb_file.read_text(), re.M)
    if not match:
        return False
    value, _, reason = match.group(1).partition(",")
    if value.strip() != "off" or not reason.strip():
        raise ValueError(f"{tb_file}: the coverage option takes 'off, <reason>'")
    return True


def bench_flags(tb_file, coverage):
    """The flags of a bench's build beyond VERILATOR_FLAGS. dv/mutants/run.py
    builds its copies with the same flags, so that ccache serves every
    generated file that a mutant leaves unchanged."""
    opt = list_option(tb_file, "cxx-opt", CXX_OPT)
    coverage = coverage and not coverage_off(tb_file)
    extra = ["--coverage-line", "--coverage-user"] if coverage else []
    tb_opt = list_option(tb_file, "cxx-opt-tb", "")
    if tb_opt not in ("", "-O0"):
        raise ValueError(f"{tb_file}: cxx-opt-tb takes -O0 only, the level of the slow files")
    if tb_opt:
        extra += ["-MAKEFLAGS", f"PBL_TB_OPT={tb_opt}"]
    return [*extra, "-MAKEFLAGS", f"OPT_FAST={opt}"]


def build(bench, tb_file, coverage, jobs, compile_jobs=None):
    out = ROOT / "build" / "test" / bench
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    flags = bench_flags(tb_file, coverage)
    ok, cpu = verilate(tb_file, out / "obj", flags, jobs, ROOT, log, compile_jobs)
    return ok, out / "obj" / "sim", log, cpu


def run_test(binary, name, args, seed, timeout, cwd, log, coverage=None):
    """Runs one test and returns (passed, reason, timed out, CPU seconds). With
    coverage, the data file is kept only when the test passes."""
    cmd = [str(binary), f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2", *args]
    if coverage:
        coverage.parent.mkdir(parents=True, exist_ok=True)
        coverage.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{coverage}")
    timed_out = threading.Event()
    with open(log, "w+") as handle:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)

        def expire():
            timed_out.set()
            proc.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        finally:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        code = -1 if timed_out.is_set() else proc.returncode
        if timed_out.is_set():
            handle.write(f"\nTIME-OUT after {timeout} s\n")
        handle.seek(0)
        text = handle.read()
    passed = code == 0 and re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M) is not None
    failed_line = re.search(r"^TEST FAILED.*$", text, re.M)
    reason = failed_line.group(0) if failed_line else f"exit {code}, no closing line" if not passed else ""
    if re.search(r"%Error|Assertion failed|ASSERT", text) and passed:
        passed = False
        reason = "assertion or error message in log"
    if coverage and not passed:
        coverage.unlink(missing_ok=True)
    elif coverage and not coverage.exists():
        passed = False
        reason = f"no coverage data at {coverage}"
    return passed, reason, code == -1, cpu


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
    benches = find_benches(opts.areas)
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1
    # Data of an earlier run must not pass for this one's
    if opts.coverage:
        for bench, _, _ in benches:
            shutil.rmtree(ROOT / "build" / "test" / bench / "cov", ignore_errors=True)
    print(f"{cores} cores, {mem_gib:.0f} GiB", flush=True)
    start = time.monotonic()

    failed = 0
    results = []
    lock = threading.Lock()

    def run_one(bench, binary, name, args, known, timeout):
        cost = list_option(list_of[bench], "build-cost", 0)
        taken = budget.take(1, list_option(list_of[bench], "run-memory", 0.5), (1, -cost))
        try:
            log = binary.parent.parent / f"{name}.s{opts.seed}.log"
            coverage = None
            if opts.coverage and not coverage_off(list_of[bench]):
                coverage = binary.parent.parent / "cov" / f"{name}.dat"
            ok, reason, _, cpu = run_test(binary, name, args, opts.seed, timeout, ROOT, log,
                                          coverage)
        finally:
            budget.give(taken)
        with lock:
            results.append((bench, name, ok, known, reason, log, cpu))

    def build_and_run(bench, tb_file, tests):
        nonlocal failed
        jobs = list_option(list_of[bench], "build-jobs", BUILD_JOBS)
        if opts.max_build_jobs > 0:
            jobs = min(jobs, opts.max_build_jobs)
        cost = list_option(list_of[bench], "build-cost", 0)
        taken = [budget.take(1, list_option(list_of[bench], "build-memory", 1.0), (0, -cost))]

        # The verilation core goes back before the compile's cores are asked
        # for, and compiles come first, so that no waiting build holds a core
        def compile_jobs():
            budget.give((taken[0][0], 0))
            taken[0] = (0, taken[0][1])
            taken.append(budget.take(jobs, 0, (-1, -cost)))
            return taken[-1][0]

        try:
            ok, binary, log, cpu = build(bench, tb_file, opts.coverage, jobs, compile_jobs)
        finally:
            for part in taken:
                budget.give(part)
        with lock:
            build_cpu[bench] = cpu
        print(f"built {bench} at {time.monotonic() - start:.0f} s, {cpu:.0f} CPU s"
              f"{'' if ok else ' (failed)'}", flush=True)
        if not ok:
            with lock:
                print(f"FAIL {bench}: build failed, see {log.relative_to(ROOT)}")
                failed += 1
            return []
        timeout = opts.timeout * list_option(list_of[bench], "timeout-scale", 1)
        return [runs.submit(run_one, bench, binary, name, args, known, timeout)
                for name, args, known in tests]

    list_of = {}
    build_cpu = {}
    jobs = []
    for bench, tb_file, tests_file in benches:
        if not tests_file.exists():
            print(f"FAIL {bench}: {tests_file.relative_to(ROOT)} missing")
            failed += 1
            continue
        tests = parse_tests(tests_file, opts.long)
        if tests:
            list_of[bench] = tb_file
            jobs.append((list_option(tb_file, "build-cost", 0), bench, tb_file, tests))

    # Costliest builds first, since they are the longest
    jobs.sort(key=lambda job: -job[0])
    with concurrent.futures.ThreadPoolExecutor(max_workers=1024) as runs, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(jobs))) as builds:
        pending = [builds.submit(build_and_run, bench, tb_file, tests)
                   for _, bench, tb_file, tests in jobs]
        for future in pending:
            for run in future.result():
                run.result()

    passed = known_fail = 0
    test_cpu = {}
    for bench, name, ok, known, reason, log, cpu in sorted(results, key=lambda r: (r[0], r[1])):
        test_cpu[bench] = test_cpu.get(bench, 0.0) + cpu
        if ok:
            passed += 1
            tag = "PASS" if not known else "PASS (listed as known failing; remove the mark)"
            print(f"{tag} {bench}/{name} ({cpu:.1f} CPU s)")
        elif known:
            known_fail += 1
            print(f"KNOWN {bench}/{name}: {known} [{reason}] ({cpu:.0f} CPU s)")
        else:
            failed += 1
            print(f"FAIL {bench}/{name}: {reason} ({log.relative_to(ROOT)}, {cpu:.0f} CPU s)")

    # CPU seconds per bench, build and tests with their child processes
    print(f"{'bench':<20} {'build CPU s':>12} {'tests CPU s':>12} {'tests':>6}")
    for bench in sorted(build_cpu):
        count = sum(1 for result in results if result[0] == bench)
        print(f"{bench:<20} {build_cpu[bench]:>12.0f} {test_cpu.get(bench, 0.0):>12.0f} {count:>6}")
    builds_total = sum(build_cpu.values())
    tests_total = sum(test_cpu.values())
    print(f"CPU time {builds_total + tests_total:.0f} s "
          f"(builds {builds_total:.0f} s, tests {tests_total:.0f} s)")
    print(f"wall time {time.monotonic() - start:.0f} s")
    print(f"known failing: {known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
