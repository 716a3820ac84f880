#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run the test that should catch it."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

from prove import EQUIVALENT, ROOT, apply_mutant, read_equivalents, read_table, run_all

MAX_WAIVERS = 2
RUNNER = ROOT / "dv" / "scripts" / "run_tests.py"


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
    problem = apply_mutant(row, workdir)
    if problem:
        return "GONE", problem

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
    parser.add_argument("--equivalent", type=pathlib.Path, default=EQUIVALENT)
    parser.add_argument("--proof-timeout", type=float, default=300.0, help="seconds per proof")
    parser.add_argument("--ids", default="", help="comma-separated ids, all when empty")
    args = parser.parse_args()
    args.out = args.out.resolve()

    rows = read_table(args.table)
    waivers = read_waivers(args.waivers, {row["id"] for row in rows})
    proofs = read_equivalents(args.equivalent, {row["id"] for row in rows})
    overlap = sorted(set(waivers) & set(proofs))
    if overlap:
        print(f"mutants: {', '.join(overlap)} both waived and proved equivalent")
        return 1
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

    # Equivalence proofs and their planted faults run beside the tests
    proved = [row["id"] for row in rows if row["id"] in proofs]
    print(f"mutants: running {len(rows)} mutants and {len(proved)} equivalence proofs, "
          f"{args.jobs} at a time", flush=True)
    results = {}
    proof_results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        proof_future = None
        if proved:
            proof_future = pool.submit(run_all, {row["id"]: row for row in rows}, proofs, proved,
                                       args.out / "mutants" / "proofs", max(1, args.jobs // 2),
                                       args.proof_timeout, True)
        futures = {pool.submit(run_mutant, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, detail = future.result()
            results[row["id"]] = status
            note = ""
            if row["id"] in waivers and status in ("SURVIVED", "TIMEOUT"):
                note = " (waived)"
            elif row["id"] in proofs:
                note = " (has an equivalence proof)"
            print(f"{status:9} {row['id']} {row['file']}:{row['line']} {row['kind']} "
                  f"by {row['test']}{note}" + ("" if status == "KILLED" else f", {detail}"),
                  flush=True)
        if proof_future:
            proof_results = proof_future.result()

    # A survivor with a proof counts only when the proof passes and its fault is caught
    final = {}
    for name, status in results.items():
        if name in proofs:
            proof_ok = (proof_results.get(name) == "PASS" and
                        proof_results.get(name + "-fault") == "PASS")
            if status == "SURVIVED" and proof_ok:
                status = "EQUIVALENT"
            elif status == "KILLED" and proof_results.get(name) == "PASS":
                status = "KILLED BUT PROVED EQUIVALENT"
            elif status == "SURVIVED":
                status = "SURVIVED, PROOF " + proof_results.get(name, "NOT RUN")
                if proof_results.get(name + "-fault") != "PASS":
                    status += ", FAULT MISSED"
        final[name] = status

    killed = [name for name, status in final.items() if status == "KILLED"]
    equivalent = [name for name, status in final.items() if status == "EQUIVALENT"]
    waived = [name for name, status in final.items()
              if status in ("SURVIVED", "TIMEOUT") and name in waivers]
    bad = sorted(name for name, status in final.items()
                 if status not in ("KILLED", "EQUIVALENT") and name not in waived)
    print("mutants: result of every row")
    for row in rows:
        name = row["id"]
        label = final[name] + (" (waived)" if name in waived else "")
        print(f"  {name} {row['file']}:{row['line']} by {row['test']}: {label}")
    for name in bad:
        print(f"not killed: {name} {final[name]}")
    print(f"mutants: {len(killed)} killed, {len(equivalent)} proved equivalent, "
          f"{len(bad)} not killed, {len(waived)} waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
