#!/usr/bin/env python3
"""Run tests from dv/tests.list and report each as it ends."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

MARKER = "TEST PASSED"
COVERAGE_CONFIG = pathlib.Path("dv/coverage.vlt")
CHECKERS = pathlib.Path("dv/checkers.f")
MANIFEST = "coverage_run.json"

# Files whose change makes earlier coverage data stale
SOURCE_FOLDERS = ("rtl", "dv/checkers", "dv/models", "dv/tb", "dv/unit", "dv/tests")
SOURCE_FILES = ("dv/checkers.f", "dv/macro_models.f", "dv/coverage.vlt", "dv/tests.list",
                "tools/sim.sh")

# Property operators that Verilator accepts without checking them
UNCHECKED_OPERATORS = re.compile(r"\b(or|within)\b|\[->|\[=")


def read_list(path, min_fields):
    """Return (line number, fields) for each line that is not blank or a comment."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < min_fields:
            sys.exit(f"{path}:{number}: expected at least {min_fields} fields: {line}")
        rows.append((number, fields))
    return rows


def read_tests(path):
    tests = {}
    for number, fields in read_list(path, 5):
        name, filelist, top, plusargs, seed = fields[:5]
        if name in tests:
            sys.exit(f"{path}:{number}: test {name} listed twice")
        if not seed.isdigit() or int(seed) == 0:
            sys.exit(f"{path}:{number}: seed must be a positive integer")
        options = {}
        rest = fields[5:]
        while rest and "=" in rest[0] and rest[0].split("=", 1)[0] in ("random_init", "check",
                                                                      "build", "listed"):
            key, value = rest.pop(0).split("=", 1)
            options[key] = value
        if options.get("build", "large") not in ("large", "small", "formal"):
            sys.exit(f"{path}:{number}: unknown build {options['build']}")
        if options.get("listed", "simulator") != "simulator":
            sys.exit(f"{path}:{number}: listed= takes only simulator")
        tests[name] = {
            "filelist": filelist,
            "top": top,
            "plusargs": [] if plusargs == "-" else plusargs.split(","),
            "seed": seed,
            "random_init": options.get("random_init", ""),
            "check": options.get("check", ""),
            "build": options.get("build", ""),
            "listed": options.get("listed", ""),
            "prepare": rest,
        }
    return tests


def read_known(path, tests):
    known = {}
    if not path.exists():
        return known
    for number, fields in read_list(path, 2):
        if fields[0] not in tests:
            sys.exit(f"{path}:{number}: unknown test {fields[0]}")
        known[fields[0]] = " ".join(fields[1:])
    return known


def source_digest():
    """Return a digest of every source that a test run reads, from the project root."""
    digest = hashlib.sha256()
    paths = [pathlib.Path(name) for name in SOURCE_FILES]
    for folder in SOURCE_FOLDERS:
        paths.extend(path for path in pathlib.Path(folder).rglob("*") if path.is_file())
    for path in sorted(set(paths)):
        if path.is_file():
            digest.update(str(path).encode() + b"\0")
            digest.update(path.read_bytes())
    return digest.hexdigest()


def unchecked_properties():
    """Return the bound checkers that use a property operator Verilator does not check."""
    found = []
    for line in CHECKERS.read_text().splitlines():
        name = line.split("//", 1)[0].split("#", 1)[0].strip()
        if not name:
            continue
        text = pathlib.Path(name).read_text(errors="replace")

        # Drop comments, strings and event controls, which use `or` legitimately
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"//[^\n]*", " ", text)
        text = re.sub(r'"(\\.|[^"\\])*"', '""', text)
        text = re.sub(r"@\s*\([^)]*\)", " ", text)
        if UNCHECKED_OPERATORS.search(text):
            found.append(name)
    return found


def choose_simulators(test, forced, unchecked):
    """Return the simulators that run a test.

    A row with random_init runs in the simulator, because only the simulator starts the design
    alone from the row's own random state. A row whose testbench holds no RTL module runs there
    too, because its Verilator build adds no coverage, and so does a row marked listed=simulator.
    A top-level row also runs there while a bound checker uses an operator that Verilator does
    not check. Every other row runs in Verilator, which also collects line, branch and cover point
    coverage.
    """
    if forced:
        return [forced]
    if test["random_init"] or test["listed"] or not holds_rtl(test):
        return ["simulator"]
    if unchecked and str(CHECKERS) in test_filelist_text(test):
        return ["verilator", "simulator"]
    return ["verilator"]


def filelist_sources(path):
    """Return the source files that a file list names, through nested lists."""
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if line.startswith("-f "):
            sources.extend(filelist_sources(pathlib.Path(line[3:].strip())))
        elif line and not line.startswith(("+", "-")):
            sources.append(pathlib.Path(line))
    return sources


def holds_rtl(test):
    """Return whether a test's file list names an RTL module, not only packages."""
    filelist = pathlib.Path(test["filelist"].replace("{build}", test["build"] or "large"))
    if not filelist.exists():
        return True
    return any(source.parts[0] == "rtl" and not source.stem.endswith("_pkg")
               for source in filelist_sources(filelist))


def test_filelist_text(test):
    text = ""
    for build in ("large", "small", "formal"):
        path = pathlib.Path(test["filelist"].replace("{build}", build))
        if path.exists():
            text += path.read_text()
    return text


def run_command(command, log, timeout, environment=None):
    """Run a command in its own process group; return its exit code, or None on time-out."""
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def timed_test(name, test, simulator, directory, args, failed_build=None):
    """Return (status, detail, minutes) for one run."""
    if failed_build:
        directory.mkdir(parents=True, exist_ok=True)
        return "NOBUILD", f"its build failed, see {failed_build}/build.log", 0.0
    started = time.monotonic()
    status, detail = run_test(name, test, simulator, directory, args)
    return status, detail, (time.monotonic() - started) / 60


def run_test(name, test, simulator, directory, args):
    """Return (status, detail) with status PASS, FAIL, NOBUILD or TIMEOUT."""
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    started = time.monotonic()

    def left():
        return max(1.0, args.timeout - (time.monotonic() - started))

    # Prepare inputs with the test's own script
    if test["prepare"]:
        command = [sys.executable, test["prepare"][0], *test["prepare"][1:],
                   "--seed", test["seed"], "--dir", str(directory)]
        code = run_command(command, directory / "prepare.log", left())
        if code is None:
            return "TIMEOUT", "while preparing inputs"
        if code != 0:
            return "NOBUILD", f"input script failed, see {directory}/prepare.log"

    # Build and run, in the row's own build where it names one
    build = test["build"] or args.build
    filelist = test["filelist"].replace("{build}", build)
    plusargs = [arg.replace("{dir}", str(directory)) for arg in test["plusargs"]]
    command = ["tools/sim.sh", simulator, str(directory), filelist, test["top"],
               test["seed"], *plusargs]
    environment = dict(os.environ, RANDOM_INIT=test["random_init"])
    if simulator == "verilator" and args.coverage:
        environment["COVERAGE_CONFIG"] = str(COVERAGE_CONFIG.resolve())
    if simulator == "verilator":
        environment["SIM_CACHE"] = str(args.cache.resolve())
        environment.setdefault("SIM_BUILD_JOBS", str(max(2, args.jobs // 2)))
    code = run_command(command, directory / "run.log", left(), environment)
    sim_log = directory / "sim.log"
    if code is None:
        return "TIMEOUT", f"after {args.timeout} s, see {sim_log}"
    if code == 2:
        return "NOBUILD", f"see {directory}/build.log"
    if code == 3:
        return "NOBUILD", f"see {directory}/run.log"
    passed_marker = sim_log.exists() and MARKER in sim_log.read_text(errors="replace")
    if code == 0 and passed_marker and test["check"]:
        # Check the captured output with the test's own script
        check_code = run_command([sys.executable, test["check"], str(directory)],
                                 directory / "check.log", left())
        if check_code is None:
            return "TIMEOUT", f"while checking, see {directory}/check.log"
        if check_code != 0:
            return "FAIL", f"output check failed, see {directory}/check.log"
        return "PASS", ""
    if code == 0 and passed_marker:
        return "PASS", ""
    if code == 0:
        return "FAIL", f"no '{MARKER}' line, see {sim_log}"
    return "FAIL", f"see {sim_log}"


def build_key(job, tests, args):
    """Return the shared Verilator build that a run uses, or None for a simulator run."""
    name, simulator, _ = job
    test = tests[name]
    if simulator != "verilator":
        return None
    return test["filelist"].replace("{build}", test["build"] or args.build), test["top"]


def build_size(key):
    """Return the number of sources of a build, which orders the builds by their length."""
    if key is None or not pathlib.Path(key[0]).exists():
        return 0
    return len(filelist_sources(pathlib.Path(key[0])))


def next_job(pending, running_keys, built):
    """Return the next job to start, or None while every pending job waits for a build.

    The first run of each build builds it, the largest build first. Other runs wait until that
    build is done, so they never hold a worker while blocked on its lock.
    """
    for job, key in pending:
        if key is not None and key not in built and key not in running_keys:
            return job, key
    for job, key in pending:
        if key is None or key in built:
            return job, key
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", default="listed",
                        help="listed (each row's own choice), simulator or verilator")
    parser.add_argument("--build", default="large")
    parser.add_argument("--tests", default="", help="comma-separated names, all when empty")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="seconds per test, a shared build included")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--coverage", action="store_true",
                        help="collect coverage in every Verilator run (always with listed)")
    parser.add_argument("--list", type=pathlib.Path, default=pathlib.Path("dv/tests.list"))
    parser.add_argument("--known", type=pathlib.Path,
                        default=pathlib.Path("dv/known_failing.list"))
    args = parser.parse_args()

    # The current folder is the project root, which the mutant runs replace by a copy
    tests = read_tests(args.list)
    known = read_known(args.known, tests)
    names = [name for name in args.tests.split(",") if name] or list(tests)
    unknown = [name for name in names if name not in tests]
    if unknown:
        sys.exit(f"unknown tests: {', '.join(unknown)}")
    if not names:
        sys.exit(f"no tests in {args.list}")
    forced = "" if args.simulator == "listed" else args.simulator
    args.coverage = args.coverage or not forced
    args.cache = args.out / "sim_cache"

    # Keep top-level tests in the simulator too while a checker needs it
    unchecked = unchecked_properties()
    for name in unchecked:
        print(f"{name} uses a property operator that Verilator does not check, so top-level "
              f"tests run in the simulator as well", flush=True)

    # Start from no earlier build or coverage data
    shutil.rmtree(args.cache, ignore_errors=True)
    (args.out / "test").mkdir(parents=True, exist_ok=True)
    (args.out / "test" / MANIFEST).unlink(missing_ok=True)
    digest = source_digest() if args.coverage else ""

    jobs = []
    for name in names:
        simulators = choose_simulators(tests[name], forced, unchecked)
        for simulator in simulators:
            label = name if simulator == simulators[0] else f"{name}.{simulator}"
            jobs.append((name, simulator, label))
    keyed = [(job, build_key(job, tests, args)) for job in jobs]
    keyed.sort(key=lambda item: -build_size(item[1]))
    in_verilator = sum(1 for job in jobs if job[1] == "verilator")
    builds = len({key for _, key in keyed if key is not None})
    print(f"running {len(names)} tests, {in_verilator} runs in Verilator"
          f"{' with coverage' if args.coverage and in_verilator else ''} from {builds} builds and "
          f"{len(jobs) - in_verilator} in the simulator, {args.jobs} at a time", flush=True)

    results = {}
    run_status = {}
    started = time.monotonic()
    workers = max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {}
        built = set()
        failed_builds = {}
        while keyed or futures:
            # Start builds first, then the runs of finished builds
            while len(futures) < workers:
                running_keys = {futures[future][4] for future in futures}
                chosen = next_job(keyed, running_keys, built)
                if chosen is None:
                    break
                keyed.remove(chosen)
                (name, simulator, label), key = chosen
                directory = args.out / "test" / label
                builder = key is not None and key not in built
                futures[pool.submit(timed_test, name, tests[name], simulator, directory, args,
                                    failed_builds.get(key))] = \
                    (name, simulator, label, directory, key, builder)
            done, _ = concurrent.futures.wait(futures,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, simulator, label, directory, key, builder = futures.pop(future)
                status, detail, minutes = future.result()
                if key is not None:
                    built.add(key)
                if builder and status == "NOBUILD" and detail.endswith("build.log"):
                    failed_builds[key] = directory
                run_status[label] = (name, simulator, status)
                if results.get(name, "PASS") == "PASS":
                    results[name] = status
                (directory / "result").write_text(status + "\n")
                if name in known:
                    shown = "KNOWN PASS" if status == "PASS" else f"KNOWN {status}"
                else:
                    shown = status
                with_build = ", build included" if builder else ""
                print(f"{shown:14} {label} ({simulator}, {minutes:.1f} min{with_build}) {detail}"
                      .rstrip(), flush=True)

    # Record which runs left coverage data, for make coverage to merge
    if args.coverage:
        covered = {name: status for name, simulator, status in run_status.values()
                   if simulator == "verilator"}
        manifest = {"sources": digest, "build": args.build, "tests": covered}
        (args.out / "test" / MANIFEST).write_text(json.dumps(manifest, indent=1) + "\n")

    passed = [name for name in names if results[name] == "PASS"]
    failed = [name for name in names if results[name] != "PASS" and name not in known]
    known_failed = [name for name in names if results[name] != "PASS" and name in known]
    known_passed = [name for name in names if results[name] == "PASS" and name in known]
    for name in known_failed:
        print(f"known issue: {name} ({known[name]})")
    for name in known_passed:
        print(f"listed as known failing but passed: {name} (take it off {args.known})")
    for name in failed:
        print(f"failed: {name}")
    print(f"{len(known_failed)} known failing tests failed as listed")
    print(f"tests: {len(passed)} passed, {len(failed)} failed in "
          f"{(time.monotonic() - started) / 60:.1f} min")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
