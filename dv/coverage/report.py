#!/usr/bin/env python3
# =============================================================================
# report.py
# Merge coverage data and check the coverage targets
# =============================================================================
"""Merges the coverage data that 'dv/run.py --coverage' left at
build/test/<bench>/cov/<test>.dat with verilator_coverage and reports lines
and branches per RTL file and per unit, and the cover points of the test plan.
It builds and runs nothing. The benches and tests expected are those that
dv/run.py runs without --long for the areas given (all by default), less the
benches whose list holds '// coverage: off, <reason>'.

A line is a source line of a block that Verilator instruments, hit when the
innermost block or branch arm holding it ran. A branch is one arm of an if,
case or ?: operator. Points listed in exclusions.txt, by file, line and
optionally the arm, are left out of the figures.

The report fails on: a bench with no coverage build, a test whose data is
missing or older than its build (known failing tests excepted), a total below
the target, an RTL file that no bench read, an exclusion that names no point
or whose point was hit, a cover property or covergroup bin never hit, and a
cover point of cover_points.txt whose cover items are missing or not hit."""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
OUT = ROOT / "build" / "coverage"
sys.path.insert(0, str(ROOT / "dv"))
import run as runner  # noqa: E402

TARGET = 90.0


# =============================================================================
# Data files
# =============================================================================
def collect(areas, only):
    """Data files of the benches dv/run.py runs; returns (files, benches, problems)."""
    files, benches, problems = [], [], []
    for bench, tb_file, tests_file in runner.find_benches(areas):
        if not tests_file.exists() or (only and not re.fullmatch(only, bench)):
            continue
        tests = runner.parse_tests(tests_file, False)
        if not tests:
            continue
        if runner.coverage_off(tb_file):
            print(f"{bench}: no coverage data expected (coverage: off in "
                  f"{tb_file.relative_to(ROOT)})")
            continue
        benches.append(bench)
        work = ROOT / "build" / "test" / bench
        binary = work / "obj" / "sim"
        log = work / "build.log"
        if not binary.exists() or not log.exists():
            problems.append(f"{bench}: no build under {work.relative_to(ROOT)}")
            continue
        if "--coverage-line" not in log.read_text(errors="replace"):
            problems.append(f"{bench}: not built with --coverage-line")
            continue
        for name, _, known in tests:
            data = work / "cov" / f"{name}.dat"
            if not data.exists():
                if known:
                    print(f"known failing {bench}/{name}, no data: {known}")
                else:
                    problems.append(f"{bench}/{name}: coverage data missing")
            elif data.stat().st_mtime < binary.stat().st_mtime:
                problems.append(f"{bench}/{name}: coverage data older than its build")
            else:
                files.append(data)
    return files, benches, problems


def files_read(benches):
    """RTL files that Verilator read for the benches."""
    read = set()
    for bench in benches:
        for depend in (ROOT / "build" / "test" / bench / "obj").glob("*__ver.d"):
            read |= {word for word in depend.read_text().split() if word.startswith("rtl/")}
    return read


# =============================================================================
# Points
# =============================================================================
def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute() and path.is_relative_to(ROOT):
        path = path.relative_to(ROOT)
    return str(path)


def read_points(path):
    """Code points of RTL files summed over hierarchy, and cover items:
    (code, cover), each key -> count."""
    code = collections.Counter()
    cover = collections.Counter()
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        source = relative(fields.get("f", ""))
        count = int(match.group(2))
        kind = fields.get("t", "")
        if kind == "user":
            cover[(source, int(fields["l"]), fields.get("o", ""), "")] += count
        elif kind == "covergroup":
            group = fields.get("page", "").rpartition("/")[2]
            cover[(source, int(fields["l"]), group, fields.get("h", ""))] += count
        elif source.startswith("rtl/"):
            key = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
                   fields.get("S", fields["l"]))
            code[key] += count
    return code, cover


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
    """Test plan cover points: ([(file, item pattern)], text)."""
    plan = []
    for raw in (HERE / "cover_points.txt").read_text().splitlines():
        if raw.strip() and not raw.startswith("#"):
            items, point = raw.split(None, 1)
            plan.append(([(f"dv/coverage/{item.partition(':')[0]}", item.partition(":")[2])
                          for item in items.split(",")], point))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(source):
    parts = pathlib.Path(source).parts
    return parts[1] if len(parts) > 2 else "rtl"


# =============================================================================
# Report
# =============================================================================
def code_report(code, exclusions, read):
    """Prints the tables; returns (totals, problems)."""
    problems = []
    used = set()
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for (source, line, _column, kind, label, spans), count in sorted(code.items()):
        excluded = {(source, line, ""), (source, line, label)} & set(exclusions)
        if excluded:
            used |= excluded
            if count:
                problems.append(f"excluded point {source}:{line} {label} was hit {count} times")
            continue
        # A source line belongs to the smallest block or arm that holds it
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

    per_file = {}
    for source in sorted(set(lines) | set(branches)):
        per_file[source] = (sum(hit for _, hit in lines[source].values()), len(lines[source]),
                            *branches[source])
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for source, figures in per_file.items():
        units[unit_of(source)] = [a + b for a, b in zip(units[unit_of(source)], figures)]
    totals = [sum(figures[k] for figures in per_file.values()) for k in range(4)]

    def row(name, figures):
        line_hit, line_all, branch_hit, branch_all = figures
        return (f"{name:44} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):6.1f} "
                f"{branch_hit:>6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f}")

    print(f"{'File':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for source, figures in per_file.items():
        print(row(source, figures))
    print()
    print(f"{'Unit':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for unit in sorted(units):
        print(row(f"rtl/{unit}", units[unit]))
    print(row(f"Total, {len(per_file)} files", totals))
    print(f"excluded points: {len(used)}")

    # A file read but without points holds only declarations, instances and
    # plain continuous assignments, or only excluded points
    for source in sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv")):
        if source in per_file:
            continue
        if source in read and re.search(r"^\s*always", (ROOT / source).read_text(), re.M):
            print(f"{source:44} read, procedural code never elaborated")
            problems.append(f"{source} holds procedural code that no bench elaborated")
        elif source in read:
            print(f"{source:44} read, no line or branch point counted")
        else:
            print(f"{source:44} not in any bench run")
            problems.append(f"{source} is not measured")
    return totals, problems


def cover_report(cover):
    """Prints every cover item; returns the problems found."""
    problems = []
    for (source, line, name, bin_name), count in sorted(cover.items()):
        label = f"{name}.{bin_name.partition('.')[2]}" if bin_name else name
        print(f"cover {label:48} {source}:{line} hit {count} times")
        if not count:
            problems.append(f"cover {label} at {source}:{line} never hit")
    for patterns, point in read_plan():
        for source, pattern in patterns:
            items = [count for (item_source, _, item, _), count in cover.items()
                     if item_source == source and fnmatch.fnmatchcase(item, pattern)]
            if not items:
                problems.append(f"cover point '{point}': no data for {pattern} in {source}")
            elif not all(items):
                problems.append(f"cover point '{point}': {pattern} in {source} not all hit")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("areas", nargs="*", help="dv areas, as for dv/run.py (default all)")
    parser.add_argument("--only", help="regular expression of the bench names to take")
    opts = parser.parse_args()

    files, benches, problems = collect(opts.areas, opts.only)
    print(f"benches: {len(benches)}, data files: {len(files)}")
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    merged.unlink(missing_ok=True)
    if not files:
        problems.append("no coverage data")
    elif subprocess.run(["verilator_coverage", "--write", str(merged),
                         *map(str, files)]).returncode or not merged.exists():
        problems.append("verilator_coverage could not merge the data")
    else:
        subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), str(merged)],
                       stdout=subprocess.DEVNULL)
        code, cover = read_points(merged)
        totals, code_problems = code_report(code, read_exclusions(), files_read(benches))
        problems += code_problems
        problems += cover_report(cover)
        for name, value in (("line", percent(*totals[0:2])), ("branch", percent(*totals[2:4]))):
            if value < TARGET:
                problems.append(f"{name} coverage {value:.1f}% is below the {TARGET:.0f}% target")

    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage report " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
