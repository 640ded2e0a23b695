#!/usr/bin/env python3
# =============================================================================
# run.py
# Gate-level top build and one top-level test
# =============================================================================
"""Builds dv/gate/top_<variant>.f with the flags of dv/run.py and runs one
test on it. The test passes on the closing line and exit code that dv/run.py
requires. With --units, only the netlists of those units go into the build and
the other units stay in RTL."""

import argparse
import pathlib
import re
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run as bench  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("variant", choices=["d", "i"])
    parser.add_argument("--test", default="rand_small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--units", nargs="+", help="netlists to use, by unit folder name")
    opts = parser.parse_args()

    # Netlist selection
    top_file = ROOT / "dv" / "gate" / f"top_{opts.variant}.f"
    netlist = re.compile(rf"^build/gate/{opts.variant}/(\w+)/\S+\.v$")
    lines = top_file.read_text().splitlines()
    listed = [match.group(1) for match in map(netlist.match, lines) if match]
    units = opts.units or listed
    unknown = sorted(set(units) - set(listed))
    if unknown:
        parser.error(f"no netlist of {' '.join(unknown)} in {top_file.relative_to(ROOT)}")
    name = "all" if set(units) == set(listed) else "-".join(unit for unit in listed if unit in units)
    out = ROOT / "build" / "gate" / "test" / opts.variant / name
    out.mkdir(parents=True, exist_ok=True)
    kept = [line for line in lines
            if not (netlist.match(line) and netlist.match(line).group(1) not in units)]
    tb_file = out / "top.f"
    tb_file.write_text("\n".join(kept) + "\n")
    print(f"netlists: {' '.join(unit for unit in listed if unit in units)}", flush=True)

    # Build
    start = time.monotonic()
    opt = bench.list_option(tb_file, "cxx-opt", bench.CXX_OPT)
    ok, build_cpu = bench.verilate(tb_file, out / "obj", ["-MAKEFLAGS", f"OPT_FAST={opt}"],
                                   opts.jobs, ROOT, out / "build.log")
    print(f"built {tb_file.relative_to(ROOT)} in {time.monotonic() - start:.0f} s, "
          f"{build_cpu:.0f} CPU s", flush=True)
    if not ok:
        print(f"FAIL gate_{opts.variant}/{name}: build failed, see {(out / 'build.log').relative_to(ROOT)}")
        return 1

    # Run
    timeout = opts.timeout * bench.list_option(tb_file, "timeout-scale", 1)
    log = out / f"{opts.test}.s{opts.seed}.log"
    start = time.monotonic()
    passed, reason, _, cpu = bench.run_test(out / "obj" / "sim", opts.test, [], opts.seed, timeout,
                                            ROOT, log)
    elapsed = time.monotonic() - start
    if passed:
        print(f"PASS gate_{opts.variant}/{name}/{opts.test} ({elapsed:.0f} s, {cpu:.0f} CPU s)")
        return 0
    print(f"FAIL gate_{opts.variant}/{name}/{opts.test}: {reason} ({log.relative_to(ROOT)}, "
          f"{cpu:.0f} CPU s)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
