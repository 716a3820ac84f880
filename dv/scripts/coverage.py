#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the test suite."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def read_names(path):
    return [row[0] for row in read_rows(path)]


def interleave(names, rows):
    """Order tests so that each testbench's first test starts early, as each one builds it."""
    bench = {row[0]: tuple(row[1:3]) for row in rows}
    groups = {}
    for name in names:
        groups.setdefault(bench.get(name), []).append(name)
    ordered = []
    while any(groups.values()):
        for group in groups.values():
            if group:
                ordered.append(group.pop(0))
    return ordered


def read_info(path):
    """Return {file: (line counts, branch counts)} from an lcov trace."""
    files = {}
    lines = branches = None
    for record in path.read_text().splitlines():
        if record.startswith("SF:"):
            lines, branches = {}, {}
            files[record[3:]] = (lines, branches)
        elif record.startswith("DA:"):
            number, count = record[3:].split(",")[:2]
            lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif record.startswith("BRDA:"):
            number, block, branch, count = record[5:].split(",")[:4]
            key = (int(number), block, branch)
            branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/coverage"))
    parser.add_argument("--build", default="large")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tests", default="", help="comma-separated names, else the suite")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="seconds per test, a shared build included")
    parser.add_argument("--waivers", type=pathlib.Path, default=pathlib.Path("dv/coverage.vlt"))
    args = parser.parse_args()
    os.chdir(ROOT)
    failures = []

    # Choose the tests: the suite without the tests known to fail
    rows = read_rows(pathlib.Path("dv/tests.list"))
    suite = [row[0] for row in rows]
    known = set(read_names(pathlib.Path("dv/known_failing.list")))
    names = [name for name in args.tests.split(",") if name] or \
        [name for name in suite if name not in known]
    names = interleave(names, rows)
    skipped = [name for name in suite if name not in names]
    print(f"coverage: {len(names)} tests in Verilator, {args.build} build, "
          f"{len(skipped)} of the suite not run", flush=True)
    for name in skipped:
        if name in known:
            print(f"coverage: not run {name} (known failing)", flush=True)
    if not args.waivers.exists():
        sys.exit(f"coverage: no exclusion file {args.waivers}")

    # Run them, one build per testbench
    shutil.rmtree(args.out, ignore_errors=True)
    args.out.mkdir(parents=True)
    environment = dict(os.environ, COVERAGE_CONFIG=str(args.waivers.resolve()),
                       SIM_CACHE=str((args.out / "builds").resolve()))
    runner = subprocess.run([sys.executable, "dv/scripts/run_tests.py", "--simulator", "verilator",
                             "--build", args.build, "--jobs", str(args.jobs), "--timeout",
                             str(args.timeout), "--out",
                             str(args.out), "--tests", ",".join(names)], env=environment)
    if runner.returncode != 0:
        failures.append("a test failed")

    # Require data from every run
    data = []
    for name in names:
        path = args.out / "test" / name / "coverage.dat"
        if path.is_file() and path.stat().st_size > 0:
            data.append(str(path))
        else:
            failures.append(f"no coverage data from {name}")
    if not data:
        print("coverage: FAILED, no coverage data at all", flush=True)
        return 1

    # Merge, and keep the RTL only
    print(f"coverage: merging {len(data)} data files", flush=True)
    merged = args.out / "merged.dat"
    info = args.out / "merged.info"
    for command in (["verilator_coverage", "--write", str(merged), *data],
                    ["verilator_coverage", "--write-info", str(info), str(merged)],
                    ["verilator_coverage", "--annotate", str(args.out / "annotated"),
                     "--annotate-min", "1", str(merged)]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            failures.append(f"{command[0]} {command[1]} failed")
    rtl = {}
    if info.exists():
        rtl = {name: counts for name, counts in read_info(info).items()
               if pathlib.Path(name).resolve().is_relative_to(ROOT / "rtl")}
    if not rtl:
        failures.append("no RTL file in the coverage data")

    # Count every design file of the build, so a file that no test reached fails the target
    measured = {pathlib.Path(name).resolve() for name in rtl}
    for line in pathlib.Path(f"rtl/hfg_{args.build}.f").read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if line.endswith(".sv") and "_pkg" not in pathlib.Path(line).stem and \
                pathlib.Path(line).resolve() not in measured:
            failures.append(f"no coverage data for {line}")

    # Report each folder of the RTL, then the whole
    units = {}
    for name, (lines, branches) in sorted(rtl.items()):
        unit = pathlib.Path(name).resolve().relative_to(ROOT / "rtl").parts[0]
        totals = units.setdefault(unit, [0, 0, 0, 0])
        totals[0] += sum(1 for count in lines.values() if count)
        totals[1] += len(lines)
        totals[2] += sum(1 for count in branches.values() if count)
        totals[3] += len(branches)
    print(f"coverage: {'unit':12} {'lines':>16} {'branches':>16}")
    for unit, (line_hit, line_all, branch_hit, branch_all) in units.items():
        print(f"coverage: {unit:12} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all):5.1f}%")
    line_hit, line_all, branch_hit, branch_all = (sum(column) for column in zip(*units.values())) \
        if units else (0, 0, 0, 0)
    line_percent = percent(line_hit, line_all)
    branch_percent = percent(branch_hit, branch_all)
    print(f"coverage: RTL lines {line_hit}/{line_all} ({line_percent:.1f} %), branches "
          f"{branch_hit}/{branch_all} ({branch_percent:.1f} %), target {args.minimum:.0f} %",
          flush=True)
    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f} % is below {args.minimum:.0f} %")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f} % is below {args.minimum:.0f} %")
    print(f"coverage: uncovered lines are marked in {args.out / 'annotated'}")

    for failure in failures:
        print(f"coverage: {failure}", flush=True)
    print("coverage: " + ("FAILED" if failures else "PASSED"), flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
