#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over the test suite."""

import argparse
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402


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


def read_cover_points(path):
    """Return {(module, name): hits} for the user cover points in a Verilator data file."""
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        module = fields.get("page", "").split("/", 1)[-1]
        key = (module, fields.get("o", fields.get("h", "?")))
        points[key] = points.get(key, 0) + int(count)
    return points


def listed_cover_points():
    """Return (module, name) of every cover property in the cover modules of dv/checkers.f."""
    points = []
    for line in run_tests.CHECKERS.read_text().splitlines():
        name = line.split("//", 1)[0].split("#", 1)[0].strip()
        if not name.endswith("_cover.sv"):
            continue
        module = pathlib.Path(name).stem
        text = re.sub(r"//[^\n]*", " ", pathlib.Path(name).read_text())
        points.extend((module, label) for label in
                      re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", text))
    return points


def stale_exclusions():
    """Return a line for each line exclusion whose first line no longer holds its quoted text.

    An exclusion by line numbers reads `coverage_off -file "*PATH" -lines FIRST-LAST // TEXT`,
    and TEXT must appear in line FIRST of PATH, so that an edit that moves the code is noticed.
    """
    problems = []
    pattern = re.compile(r'coverage_off\s+-file\s+"\*?([^"]+)"\s+-lines\s+(\d+)(?:-(\d+))?\s*(.*)')
    for number, line in enumerate(run_tests.COVERAGE_CONFIG.read_text().splitlines(), 1):
        match = pattern.match(line.strip())
        if not match:
            continue
        where = f"{run_tests.COVERAGE_CONFIG}:{number}"
        path, first, text = pathlib.Path(match[1]), int(match[2]), match[4]
        text = text[2:].strip() if text.startswith("//") else ""
        if not text:
            problems.append(f"{where}: a line exclusion without the text of its first line")
        elif not path.is_file():
            problems.append(f"{where}: no file {path}")
        else:
            lines = path.read_text().splitlines()
            if first > len(lines) or text not in lines[first - 1]:
                problems.append(f"{where}: line {first} of {path} no longer holds '{text}'")
    return problems


KNOWN_UNHIT = pathlib.Path("dv/known_unhit.list")


def read_known_unhit(path, names):
    """Return {cover point: reason} from the list of points that no test reaches yet."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split(None, 1)
        if not fields:
            continue
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: a cover point needs its reason")
        if fields[0] not in names:
            sys.exit(f"{path}:{number}: unknown cover point {fields[0]}")
        known[fields[0]] = fields[1].strip()
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def earlier_run(out, build, names):
    """Return the data files of a make test run in the same OUT, or None if it does not fit."""
    manifest_path = out / "test" / run_tests.MANIFEST
    if not manifest_path.exists():
        return None, "no test run with coverage in this OUT"
    manifest = json.loads(manifest_path.read_text())
    if manifest.get("build") != build:
        return None, f"the test run was of the {manifest.get('build')} build"
    if manifest.get("sources") != run_tests.source_digest():
        return None, "sources changed since the test run"
    missing = [name for name in names if name not in manifest["tests"]]
    if missing:
        return None, f"the test run left out {', '.join(missing)}"
    return manifest["tests"], ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--build", default="large")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tests", default="", help="comma-separated names, else the suite")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and branches")
    args = parser.parse_args()
    os.chdir(ROOT)
    args.out = args.out.resolve()
    report = args.out / "coverage"
    failures = []
    if not run_tests.COVERAGE_CONFIG.exists():
        sys.exit(f"coverage: no exclusion file {run_tests.COVERAGE_CONFIG}")
    failures.extend(stale_exclusions())

    # Choose the tests: the Verilator rows of the suite, without the tests known to fail
    tests = run_tests.read_tests(pathlib.Path("dv/tests.list"))
    known = run_tests.read_known(pathlib.Path("dv/known_failing.list"), tests)
    unchecked = run_tests.unchecked_properties()
    chosen = [name for name in args.tests.split(",") if name] or list(tests)
    unknown = [name for name in chosen if name not in tests]
    if unknown:
        sys.exit(f"coverage: unknown tests: {', '.join(unknown)}")
    names = [name for name in chosen if name not in known and
             "verilator" in run_tests.choose_simulators(tests[name], "", unchecked)]
    for name in chosen:
        if name in known:
            print(f"coverage: not counted {name} (known failing)", flush=True)
        elif name not in names:
            print(f"coverage: not counted {name} (runs in the simulator only)", flush=True)
    print(f"coverage: {len(names)} tests in Verilator, {args.build} build", flush=True)

    # Take the data of make test when it fits, else run the tests
    statuses, reason = earlier_run(args.out, args.build, names)
    if statuses is None:
        print(f"coverage: running the tests, because {reason}", flush=True)
        runner = subprocess.run([sys.executable, "dv/scripts/run_tests.py", "--simulator",
                                 "listed", "--build", args.build, "--jobs", str(args.jobs),
                                 "--out", str(args.out), "--tests", ",".join(chosen)])
        if runner.returncode != 0:
            failures.append("a test failed")
        statuses, reason = earlier_run(args.out, args.build, names)
        if statuses is None:
            print(f"coverage: FAILED, {reason}", flush=True)
            return 1
    else:
        print(f"coverage: merging the data of the test run in {args.out / 'test'}", flush=True)
    for name in names:
        if statuses.get(name) != "PASS":
            failures.append(f"{name} did not pass ({statuses.get(name)})")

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
    shutil.rmtree(report, ignore_errors=True)
    report.mkdir(parents=True)
    print(f"coverage: merging {len(data)} data files", flush=True)
    merged = report / "merged.dat"
    info = report / "merged.info"
    for command in (["verilator_coverage", "--write", str(merged), *data],
                    ["verilator_coverage", "--write-info", str(info), str(merged)],
                    ["verilator_coverage", "--annotate", str(report / "annotated"),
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
    print(f"coverage: uncovered lines are marked in {report / 'annotated'}")

    # Name every file below the target, the lowest first
    low = []
    for name, (lines, branches) in rtl.items():
        line_file = percent(sum(1 for count in lines.values() if count), len(lines)) \
            if lines else 100.0
        branch_file = percent(sum(1 for count in branches.values() if count), len(branches)) \
            if branches else 100.0
        if min(line_file, branch_file) < args.minimum:
            low.append((min(line_file, branch_file), line_file, branch_file,
                        pathlib.Path(name).resolve().relative_to(ROOT)))
    for _, line_file, branch_file, name in sorted(low):
        print(f"coverage: below target {str(name):44} lines {line_file:5.1f} %, "
              f"branches {branch_file:5.1f} %")

    # Report every cover point with its hits, and fail on any that no test hit
    hits = read_cover_points(merged) if merged.exists() else {}
    listed = listed_cover_points()
    if not listed:
        failures.append(f"no cover point in the cover modules of {run_tests.CHECKERS}")
    for key in hits:
        if key not in listed:
            listed.append(key)
    hit_by = {}
    for path in data:
        for key, count in read_cover_points(pathlib.Path(path)).items():
            if count:
                hit_by.setdefault(key, []).append(pathlib.Path(path).parent.name)
    hit_count = 0
    for module, name in listed:
        count = hits.get((module, name))
        if count is None:
            failures.append(f"no data for cover point {module}.{name}")
            count = 0
        hit_count += 1 if count else 0
        tests = sorted(hit_by.get((module, name), []))
        print(f"coverage: cover {module}.{name:28} {count:9} in {len(tests):2} tests "
              f"{' '.join(tests)}".rstrip(), flush=True)
    print(f"coverage: cover points hit {hit_count} of {len(listed)}", flush=True)

    # Fail on an unhit point unless it is listed with its reason, as run_tests.py does for tests
    known_unhit = read_known_unhit(KNOWN_UNHIT, [name for _, name in listed])
    for module, name in listed:
        if hits.get((module, name)) == 0 and name in known_unhit:
            print(f"coverage: KNOWN UNHIT {module}.{name}: {known_unhit[name]}", flush=True)
        elif hits.get((module, name)) == 0:
            failures.append(f"cover point {module}.{name} not hit")
        elif name in known_unhit:
            print(f"coverage: listed as unhit but hit: {module}.{name} (take it off {KNOWN_UNHIT})",
                  flush=True)

    for failure in failures:
        print(f"coverage: {failure}", flush=True)
    print("coverage: " + ("FAILED" if failures else "PASSED"), flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
