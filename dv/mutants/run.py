#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run the test that should catch it."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
MAX_WAIVERS = 2
ROOT = pathlib.Path(__file__).resolve().parents[2]
RUNNER = ROOT / "dv" / "scripts" / "run_tests.py"


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != HEADER:
        sys.exit(f"{path}: first line must be the header")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(HEADER):
            sys.exit(f"{path}:{number}: expected {len(HEADER)} tab-separated fields")
        rows.append(dict(zip(HEADER, fields)))
    return rows


def read_waivers(path, ids):
    waivers = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2 or fields[0] not in ids:
            sys.exit(f"{path}:{number}: expected a mutant id of the table and a reason")
        waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def run_test(workdir, test, args):
    """Run one test with workdir as the project root; return its status."""
    command = [sys.executable, str(RUNNER), "--simulator", args.simulator, "--tests", test,
               "--jobs", "1", "--timeout", str(args.timeout), "--out", "build",
               "--list", str(ROOT / "dv" / "tests.list"), "--known", os.devnull]
    with open(workdir / "run.log", "w") as log:
        subprocess.run(command, cwd=workdir, stdout=log, stderr=subprocess.STDOUT, check=False)
    result = workdir / "build" / "test" / test / "result"
    return result.read_text().strip() if result.exists() else "NOBUILD"


def prepare(workdir):
    """Make workdir a project root with its own rtl/ and the rest linked."""
    shutil.rmtree(workdir, ignore_errors=True)
    workdir.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", workdir / "rtl")
    for name in ("dv", "tools"):
        (workdir / name).symlink_to(ROOT / name)


def run_mutant(row, args):
    workdir = args.out / "mutants" / row["id"]
    prepare(workdir)
    path = workdir / row["file"]
    if not row["file"].startswith("rtl/") or not path.is_file():
        return "GONE", f"{row['file']} is not in rtl/"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "GONE", f"line {row['line']} no longer reads as the table says"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    status = run_test(workdir, row["test"], args)
    outcome = {"FAIL": "KILLED", "PASS": "SURVIVED", "NOBUILD": "NOBUILD", "TIMEOUT": "TIMEOUT"}
    return outcome.get(status, "NOBUILD"), f"see {workdir}/build/test/{row['test']}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds per test")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--table", type=pathlib.Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", type=pathlib.Path, default=ROOT / "dv/mutants/waivers.list")
    parser.add_argument("--ids", default="", help="comma-separated ids, all when empty")
    args = parser.parse_args()
    args.out = args.out.resolve()

    rows = read_table(args.table)
    waivers = read_waivers(args.waivers, {row["id"] for row in rows})
    if args.ids:
        wanted = args.ids.split(",")
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print(f"mutants: {args.table} has no rows to run")
        return 0

    # Each catching test must pass on the design as it is
    tests = sorted({row["test"] for row in rows})
    print(f"mutants: checking {len(tests)} tests on the unchanged design", flush=True)
    baseline = args.out / "mutants" / "baseline"
    prepare(baseline)
    for test in tests:
        status = run_test(baseline, test, args)
        print(f"{status:9} baseline {test}", flush=True)
        if status != "PASS":
            print(f"mutants: {test} does not pass without a mutant, see {baseline}/build/test/{test}")
            return 1

    print(f"mutants: running {len(rows)} mutants, {args.jobs} at a time", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_mutant, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, detail = future.result()
            results[row["id"]] = status
            waived = " (waived)" if row["id"] in waivers and status in ("SURVIVED", "TIMEOUT") else ""
            print(f"{status:9} {row['id']} {row['file']}:{row['line']} {row['kind']} "
                  f"by {row['test']}{waived}" + ("" if status == "KILLED" else f", {detail}"),
                  flush=True)

    killed = [name for name, status in results.items() if status == "KILLED"]
    waived = [name for name, status in results.items()
              if status in ("SURVIVED", "TIMEOUT") and name in waivers]
    bad = sorted(name for name, status in results.items()
                 if status != "KILLED" and name not in waived)
    for name in bad:
        print(f"not killed: {name} {results[name]}")
    print(f"mutants: {len(killed)} killed, {len(bad)} not killed, {len(waived)} waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
