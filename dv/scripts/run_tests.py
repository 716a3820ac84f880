#!/usr/bin/env python3
"""Run tests from dv/tests.list in the simulator and report each as it ends."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

MARKER = "TEST PASSED"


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
                                                                      "build"):
            key, value = rest.pop(0).split("=", 1)
            options[key] = value
        if options.get("build", "large") not in ("large", "small", "formal"):
            sys.exit(f"{path}:{number}: unknown build {options['build']}")
        tests[name] = {
            "filelist": filelist,
            "top": top,
            "plusargs": [] if plusargs == "-" else plusargs.split(","),
            "seed": seed,
            "random_init": options.get("random_init", ""),
            "check": options.get("check", ""),
            "build": options.get("build", ""),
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


def run_test(name, test, args):
    """Return (status, detail) with status PASS, FAIL, NOBUILD or TIMEOUT."""
    directory = args.out / "test" / name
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
    command = ["tools/sim.sh", args.simulator, str(directory), filelist, test["top"],
               test["seed"], *plusargs]
    environment = dict(os.environ, RANDOM_INIT=test["random_init"])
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", required=True)
    parser.add_argument("--build", default="large")
    parser.add_argument("--tests", default="", help="comma-separated names, all when empty")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=1200.0, help="seconds per test")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--list", type=pathlib.Path, default=pathlib.Path("dv/tests.list"))
    parser.add_argument("--known", type=pathlib.Path,
                        default=pathlib.Path("dv/known_failing.list"))
    args = parser.parse_args()

    tests = read_tests(args.list)
    known = read_known(args.known, tests)
    names = [name for name in args.tests.split(",") if name] or list(tests)
    unknown = [name for name in names if name not in tests]
    if unknown:
        sys.exit(f"unknown tests: {', '.join(unknown)}")
    if not names:
        sys.exit(f"no tests in {args.list}")

    print(f"running {len(names)} tests in the {args.simulator} simulator, "
          f"{args.jobs} at a time", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_test, name, tests[name], args): name for name in names}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            status, detail = future.result()
            results[name] = status
            (args.out / "test" / name / "result").write_text(status + "\n")
            if name in known:
                label = "KNOWN PASS" if status == "PASS" else f"KNOWN {status}"
            else:
                label = status
            print(f"{label:14} {name} {detail}".rstrip(), flush=True)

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
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
