#!/usr/bin/env python3
# =============================================================================
# run.py
# Build and run every testbench listed under dv/
# =============================================================================
"""Builds each dv/<area>/tb<suffix>.f with Verilator and runs the tests listed
in the matching tests<suffix>.txt. Tests named *_long, and every test of a list
holding the line '# bench: long', run only with --long; a testbench with no
other test is then not built. A test passes only on its own closing line
'TEST PASSED <name>' with exit code 0. A build error, crash, time-out or a
missing closing line is a failure. Lines marked '# known: <reason>' are run
and reported, and do not fail the suite."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]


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
        if name.endswith("_long") and not include_long:
            continue
        tests.append((name, words[1:], known))
    return tests


def build_env():
    """Compiler cache for the generated C++, when ccache is installed."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "20G")
    return env


def build(bench, tb_file, jobs, extra):
    out = ROOT / "build" / "test" / bench
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, *extra, "-j", str(jobs), "-Mdir", str(out / "obj"),
           "-o", "sim", "-f", str(tb_file.relative_to(ROOT))]
    log = out / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=build_env())
    return result.returncode == 0, out / "obj" / "sim", log


def run_one(binary, bench, name, args, seed, timeout):
    log = binary.parent.parent / f"{name}.s{seed}.log"
    cmd = [str(binary), f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2", *args]
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nTIME-OUT after {timeout} s\n"
        code = -1
    log.write_text(text)
    passed = code == 0 and re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M) is not None
    failed_line = re.search(r"^TEST FAILED.*$", text, re.M)
    reason = failed_line.group(0) if failed_line else f"exit {code}, no closing line" if not passed else ""
    if re.search(r"%Error|Assertion failed|ASSERT", text) and passed:
        passed = False
        reason = "assertion or error message in log"
    return passed, reason, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("areas", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--coverage", action="store_true")
    opts = parser.parse_args()

    jobs = os.cpu_count() or 2
    extra = ["--coverage-line", "--coverage-user"] if opts.coverage else []
    benches = find_benches(opts.areas)
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_fail = 0
    results = []
    build_jobs = 2 if jobs >= 4 else 1
    ready = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs // build_jobs)) as pool:
        futures = {}
        for bench, tb_file, tests_file in benches:
            if not tests_file.exists():
                print(f"FAIL {bench}: {tests_file.relative_to(ROOT)} missing")
                failed += 1
                continue
            if not parse_tests(tests_file, opts.long):
                continue
            futures[pool.submit(build, bench, tb_file, build_jobs, extra)] = (bench, tests_file)
        for future in concurrent.futures.as_completed(futures):
            bench, tests_file = futures[future]
            ok, binary, log = future.result()
            if not ok:
                print(f"FAIL {bench}: build failed, see {log.relative_to(ROOT)}")
                failed += 1
                continue
            ready.append((bench, binary, parse_tests(tests_file, opts.long)))

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for bench, binary, tests in ready:
            for name, args, known in tests:
                futures[pool.submit(run_one, binary, bench, name, args, opts.seed, opts.timeout)] = \
                    (bench, name, known)
        for future in concurrent.futures.as_completed(futures):
            bench, name, known = futures[future]
            ok, reason, log = future.result()
            results.append((bench, name, ok, known, reason, log))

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

    print(f"known failing: {known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
