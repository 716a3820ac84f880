#!/usr/bin/env python3
"""Run the SymbiYosys proofs, or show that each planted fault makes its proof fail."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

FORMAL = pathlib.Path(__file__).resolve().parent
ROOT = FORMAL.parent

# Every property of the requirements has a folder of proofs here
PROPERTIES = ("cell_ownership", "no_overlap", "min_latency", "guard_window", "frame_once")


def find_proofs(long_runs):
    """Return {name: .sby path}, named by folder, or folder/file where the file is named otherwise.

    Induction proofs that take longer than the make target allows end in _induction and run
    only when asked for.
    """
    proofs = {}
    for folder in sorted(path for path in FORMAL.iterdir() if path.is_dir()):
        for sby in sorted(folder.glob("*.sby")):
            if sby.stem.endswith("_induction") and not long_runs:
                continue
            name = folder.name if sby.stem == folder.name else f"{folder.name}/{sby.stem}"
            proofs[name] = sby
    return proofs


def describe(sby):
    """Read the mode and depth of a proof from its .sby file."""
    text = sby.read_text()
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*(\S+(?:\s+\S+)?)", text, re.M)
    if not mode or not depth:
        return None
    mode, depth = mode.group(1), int(depth.group(1))
    engine = engine.group(1) if engine else "?"
    if mode == "prove" and engine.startswith("abc"):
        return f"unbounded ({engine}, first {depth} steps also by BMC)"
    if mode == "prove":
        return f"unbounded (k-induction, k = {depth})"
    if mode == "bmc":
        return f"bounded, depth {depth} cycles from reset"
    return f"{mode}, depth {depth}"


def run_sby(name, sby, tree, out, timeout):
    """Run one proof in tree; return (status, seconds, log path)."""
    workdir = out / name.replace("/", "-")
    log = out / f"{name.replace('/', '-')}.log"
    shutil.rmtree(workdir, ignore_errors=True)
    started = time.monotonic()
    command = ["sby", "-f", str(sby.relative_to(tree)), "-d", str(workdir)]
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.monotonic() - started, log
    seconds = time.monotonic() - started
    status_file = workdir / "status"
    if not status_file.exists():
        return "ERROR", seconds, log
    words = status_file.read_text().split()
    return (words[0] if words else "ERROR"), seconds, log


def reason(log):
    """Return the first line of a log that says why a proof did not pass."""
    patterns = ("not built", "failed assertion", "error:", "ERROR", "Assert failed")
    for line in log.read_text(errors="replace").splitlines():
        if any(pattern in line for pattern in patterns):
            return line.split("] ", 1)[-1].strip()
    return f"see {log}"


def read_known(path, proofs):
    """Return {proof: reason} of the proofs listed as known to fail."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, _, why = line.partition(" ")
        if name not in proofs or not why.strip():
            sys.exit(f"{path}:{number}: expected a proof name and its reason")
        known[name] = why.strip()
    return known


def read_faults(path):
    """Return rows (proof, file, old text, new text, depth) of the fault table."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5 or not fields[4].isdigit():
            sys.exit(f"{path}:{number}: expected five tab-separated fields, the last a depth")
        rows.append(tuple(fields))
    return rows


def plant(row, sby, out):
    """Copy the sources, change one line and return the tree, or None if the text is gone.

    The copy of the proof runs as a bounded proof to the fault's depth, so that a fault shows
    as a counterexample from reset rather than as an induction that does not close.
    """
    name, file, old, new, depth = row
    tree = out / "faults" / name.replace("/", "-") / "tree"
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    shutil.copytree(ROOT / "dv" / "models", tree / "dv" / "models")
    shutil.copytree(FORMAL, tree / "formal", ignore=shutil.ignore_patterns("__pycache__"))
    target = tree / file
    text = target.read_text()
    if text.count(old) != 1:
        return None
    target.write_text(text.replace(old, new))
    proof = tree / sby.relative_to(ROOT)
    settings = proof.read_text()
    settings = re.sub(r"^mode \w+", "mode bmc", settings, flags=re.M)
    settings = re.sub(r"^depth \d+", f"depth {depth}", settings, flags=re.M)
    proof.write_text(settings)
    return tree


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=540.0, help="seconds per proof")
    parser.add_argument("--only", default="", help="comma-separated proof names")
    parser.add_argument("--long", action="store_true",
                        help="also run the induction proofs that take longer than 5 minutes")
    parser.add_argument("--faults", action="store_true",
                        help="plant each fault of formal/faults.tsv and expect its proof to fail")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    if not shutil.which("sby"):
        print("formal: sby not found", file=sys.stderr)
        return 1
    proofs = find_proofs(args.long)
    names = [name for name in args.only.split(",") if name] or list(proofs)
    unknown = [name for name in names if name not in proofs]
    if unknown:
        print(f"formal: unknown proofs: {', '.join(unknown)}", file=sys.stderr)
        return 1

    # Proofs that fail as listed are reported but do not fail the target
    known = {} if args.faults else read_known(FORMAL / "known_failing.list", proofs)

    # Count a property without a proof, or a proof without a fault, as a failure
    bad = 0
    if not args.only:
        for folder in PROPERTIES:
            if not any(name.split("/")[0] == folder for name in proofs):
                print(f"formal: FAIL {folder}: no proof in formal/{folder}", flush=True)
                bad += 1

    # Build the job list
    jobs = []
    if args.faults:
        rows = read_faults(FORMAL / "faults.tsv")
        for name in names:
            planted = [row for row in rows if row[0] == name]
            if not planted:
                print(f"formal: MISSED {name}: no row in formal/faults.tsv", flush=True)
                bad += 1
            jobs.extend((name, row) for row in planted)
    else:
        jobs = [(name, None) for name in names]
    if not jobs:
        print("formal: nothing to run", file=sys.stderr)
        return 1

    def work(job):
        name, row = job
        if row is None:
            return run_sby(name, proofs[name], ROOT, args.out, args.timeout)
        tree = plant(row, proofs[name], args.out)
        if tree is None:
            return "NOFAULT", 0.0, None
        sby = tree / proofs[name].relative_to(ROOT)
        return run_sby(name, sby, tree, args.out / "faults" / name.replace("/", "-"),
                       args.timeout)

    kind = "planted faults" if args.faults else "proofs"
    print(f"formal: running {len(jobs)} {kind}, {args.jobs} at a time, "
          f"{args.timeout:.0f} s each at most", flush=True)
    failed = 0
    known_failed = 0
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(work, job): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, row = futures[future]
            status, seconds, log = future.result()
            depth = describe(proofs[name]) or "no mode or depth in the .sby file"
            if row is None:
                passed = status == "PASS" and describe(proofs[name]) is not None
                label = "PASS" if passed else "FAIL"
                if passed:
                    detail = ""
                elif status == "TIMEOUT":
                    detail = f" (undecided after {args.timeout:.0f} s, see {log})"
                else:
                    detail = f" ({status}: {reason(log) if log else ''})"
                if name in known:
                    label = "KNOWN PASS" if passed else "KNOWN FAIL"
                    detail += "" if passed else f", listed: {known[name]}"
                print(f"formal: {label} {name}: {depth}, {seconds:.0f} s{detail}", flush=True)
                if name in known and not passed:
                    known_failed += 1
                    continue
            else:
                passed = status == "FAIL"
                label = "CAUGHT" if passed else "MISSED"
                if status == "NOFAULT":
                    detail = f" (text not found once in {row[1]})"
                elif passed:
                    detail = f" ({reason(log)})"
                else:
                    detail = f" (proof returned {status}, see {log})"
                print(f"formal: {label} {name}: {row[1]}: {row[3].strip()}, "
                      f"{seconds:.0f} s{detail}", flush=True)
            failed += 0 if passed else 1
            bad += 0 if passed else 1
    print(f"formal: {len(jobs) - failed - known_failed} of {len(jobs)} passed, "
          f"{known_failed} failed as listed in formal/known_failing.list, {bad} failures in all, "
          f"{time.monotonic() - started:.0f} s")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
