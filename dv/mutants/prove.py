#!/usr/bin/env python3
"""Apply a mutant to a copy of rtl/ and prove it equivalent to the design with its miter."""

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

HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.list"
FAULTS = ROOT / "formal" / "mutants" / "faults.tsv"
MUTANT_DIR = "mutant"
SUFFIX = "_mutant"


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


def read_equivalents(path, ids):
    """Return {id: (proof path, argument)} of the mutants with a committed proof."""
    proofs = {}
    if not path.exists():
        return proofs
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[0] not in ids or not fields[1].endswith(".sby"):
            sys.exit(f"{path}:{number}: expected a mutant id of the table, a .sby file and "
                     "an argument")
        if not (ROOT / fields[1]).is_file():
            sys.exit(f"{path}:{number}: {fields[1]} does not exist")
        proofs[fields[0]] = (fields[1], fields[2])
    return proofs


def read_faults(path, proofs):
    """Return {id: fault row} of the faults that each proof must reject."""
    faults = {}
    if not path.exists():
        return faults
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6 or fields[0] not in proofs or not fields[5].isdigit():
            sys.exit(f"{path}:{number}: expected a proved mutant id, file, line, old text, "
                     "new text and a depth")
        faults[fields[0]] = dict(zip(["id", "file", "line", "old", "new", "depth"], fields))
    return faults


def apply_mutant(row, tree):
    """Write the mutant's line into tree/<file>; return None or why it cannot be applied."""
    path = tree / row["file"]
    if not row["file"].startswith("rtl/") or not path.is_file():
        return f"{row['file']} is not in rtl/"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow the text when edits above it moved it, as long as it is still unique
        matches = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {row['line']} no longer reads as the table says"
        index = matches[0]
        print(f"{row['id']}: the line moved from {row['line']} to {index + 1}", flush=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def mutant_sources(sby):
    """Return the sources that the .sby file reads from the mutated copy."""
    text = sby.read_text()
    section = re.search(r"^\[files\]\s*\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    sources = []
    for line in (section.group(1).splitlines() if section else []):
        fields = line.split()
        if fields and fields[-1].startswith(MUTANT_DIR + "/"):
            sources.append(fields[-1])
    return sources


def rename_modules(tree, sources):
    """Give every module declared in the mutated sources the suffix, where declared and used."""
    names = set()
    for source in sources:
        names |= set(re.findall(r"^\s*module\s+(\w+)", (tree / source).read_text(), re.M))
    if not names:
        return []
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    for source in sources:
        path = tree / source
        path.write_text(pattern.sub(lambda match: match.group(1) + SUFFIX, path.read_text()))
    return sorted(names)


def prepare(row, sby, workdir, fault=None):
    """Build workdir/tree with rtl/, formal/ and the renamed mutated copy; return why not."""
    shutil.rmtree(workdir, ignore_errors=True)
    tree = workdir / "tree"
    tree.mkdir(parents=True)
    for name in ("rtl", "formal"):
        (tree / name).symlink_to(ROOT / name)
    shutil.copytree(ROOT / "rtl", tree / MUTANT_DIR / "rtl")

    # Apply the mutant the way the simulation run does, then check the miter reads that file
    problem = apply_mutant(row, tree / MUTANT_DIR)
    if problem:
        return problem
    if fault:
        problem = apply_mutant(fault, tree / MUTANT_DIR)
        if problem:
            return f"fault: {problem}"
    sources = mutant_sources(sby)
    if f"{MUTANT_DIR}/{row['file']}" not in sources:
        return f"{sby.relative_to(ROOT)} does not read {MUTANT_DIR}/{row['file']}"
    names = rename_modules(tree, sources)
    print(f"prove: {row['id']}: {', '.join(names)} renamed with {SUFFIX} in the mutated copy",
          flush=True)
    return None


def prove(row, proof, out, timeout, fault=None):
    """Run one equivalence proof, with a fault planted beside the mutant if given."""
    if not shutil.which("sby"):
        return "ERROR", "sby not found"
    sby = ROOT / proof
    text = sby.read_text()
    if not re.search(r"^mode\s+prove\b", text, re.M):
        return "ERROR", f"{proof} is not an unbounded proof (mode prove)"
    workdir = out / (row["id"] + ("-fault" if fault else ""))
    problem = prepare(row, sby, workdir, fault)
    if problem:
        return "ERROR", problem

    # A planted fault is searched for from reset on the outputs alone, without the lemmas
    if fault:
        text = re.sub(r"^mode\s+prove\b", "mode bmc", text, flags=re.M)
        text = re.sub(r"^depth\s+\d+", f"depth {fault['depth']}", text, flags=re.M)
        text = re.sub(r"^read_slang\b", "read_slang -D OUTPUTS_ONLY", text, flags=re.M)
        sby = workdir / "fault.sby"
        sby.write_text(text)

    log = workdir / "sby.log"
    started = time.monotonic()
    command = ["sby", "-f", str(sby), "-d", str(workdir / "sby")]
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=workdir / "tree", stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"after {timeout:.0f} s, see {log}"
    seconds = time.monotonic() - started
    status_file = workdir / "sby" / "status"
    words = status_file.read_text().split() if status_file.exists() else []
    status = words[0] if words else "ERROR"
    return status, f"{seconds:.1f} s, see {log}"


def run_all(rows, proofs, ids, out, jobs, timeout, with_faults):
    """Run the proofs of ids, and with_faults each one's planted fault; return {id: status}."""
    faults = read_faults(FAULTS, proofs) if with_faults else {}
    work = [(name, None) for name in ids] + [(name, faults[name]) for name in ids if name in faults]
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = {pool.submit(prove, rows[name], proofs[name][0], out, timeout, fault):
                   (name, fault) for name, fault in work}
        for future in concurrent.futures.as_completed(futures):
            name, fault = futures[future]
            status, detail = future.result()
            if fault is None:
                results[name] = status
                print(f"{'PROVED' if status == 'PASS' else status:9} {name} {proofs[name][0]}, "
                      f"{detail}", flush=True)
            else:
                # A planted fault must give a counterexample
                results[name + "-fault"] = "PASS" if status == "FAIL" else "MISSED"
                label = "CAUGHT" if status == "FAIL" else "MISSED"
                print(f"{label:9} {name} fault {fault['file']}:{fault['line']} "
                      f"{fault['new'].strip()} ({status}), {detail}", flush=True)
    for name in ids:
        if with_faults and name not in faults:
            print(f"MISSED    {name} has no planted fault in {FAULTS.relative_to(ROOT)}")
            results[name + "-fault"] = "MISSED"
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, every one with a proof when none")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds per proof")
    parser.add_argument("--faults", action="store_true",
                        help="also plant each proof's fault and expect a counterexample")
    args = parser.parse_args()

    if not shutil.which("sby"):
        print("prove: sby not found", file=sys.stderr)
        return 1
    rows = {row["id"]: row for row in read_table(TABLE)}
    proofs = read_equivalents(EQUIVALENT, set(rows))
    ids = args.ids or sorted(proofs)
    missing = [name for name in ids if name not in proofs]
    if missing or not ids:
        print(f"prove: no proof for {', '.join(missing) or 'any mutant'} in {EQUIVALENT}",
              file=sys.stderr)
        return 1

    print(f"prove: {len(ids)} equivalence proofs, {args.jobs} at a time", flush=True)
    results = run_all(rows, proofs, ids, args.out.resolve() / "proofs", args.jobs, args.timeout,
                      args.faults)
    bad = sorted(name for name, status in results.items() if status != "PASS")
    print(f"prove: {len(results) - len(bad)} passed, {len(bad)} failed"
          + (f" ({', '.join(bad)})" if bad else ""))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
