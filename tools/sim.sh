#!/usr/bin/env bash
# Run one test in a simulator
set -uo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 poppy|simulator|verilator DIR FILELIST TOP SEED [PLUSARG...]" >&2
  exit 3
fi
simulator=$1
dir=$2
filelist=$3
top=$4
seed=$5
shift 5

# The test runner reads the exit code: 1 when the test failed, 2 when it did not build

# Every file without a time scale of its own gets this one
timescale=1ns/1ps

# The rest of the project calls Poppy the simulator
case "$simulator" in
  poppy | simulator)
    poppy sim --lint-only --timescale "$timescale" -f "$filelist" --top "$top" \
      >"$dir/build.log" 2>&1 || exit 2
    # Random start state of the design when the test asks for it
    random_init=()
    if [ -n "${RANDOM_INIT:-}" ]; then
      random_init=(--two-state="random:$RANDOM_INIT" --two-state-module hfg_top)
    fi
    poppy sim --threads 1 --timescale "$timescale" -f "$filelist" --top "$top" --seed "$seed" \
      "${random_init[@]}" "$@" \
      >"$dir/sim.log" 2>&1 || exit 1
    ;;
  verilator)
    # Line, branch and cover point coverage when COVERAGE_CONFIG names the file of exclusions
    coverage_build=()
    coverage_run=()
    if [ -n "${COVERAGE_CONFIG:-}" ]; then
      coverage_build=(--coverage-line --coverage-user "$COVERAGE_CONFIG")
      coverage_run=(+verilator+coverage+file+"$dir/coverage.dat")
      rm -f "$dir/coverage.dat"
    fi
    # With SIM_CACHE set, tests of one file list and top share one build, made by the first
    objects="$dir/obj"
    if [ -n "${SIM_CACHE:-}" ]; then
      key=$(printf '%s %s %s' "$filelist" "$top" "${COVERAGE_CONFIG:-}" | md5sum | cut -c1-12)
      objects="$SIM_CACHE/$top-$key"
      mkdir -p "$SIM_CACHE"
      exec 9>"$objects.lock"
      flock 9
    fi
    if [ -n "${SIM_CACHE:-}" ] && [ -f "$objects/built" ]; then
      echo "using the build in $objects" >"$dir/build.log"
    else
      # Start every variable at a random value, not zero. Verilator's gate pass took over
      # 13 minutes on the register testbench and gave no faster run, so it is off.
      verilator --binary --timing --assert --timescale "$timescale" -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -fno-gate -j "${SIM_BUILD_JOBS:-2}" "${coverage_build[@]}" \
        -Mdir "$objects" --top-module "$top" -f "$filelist" >"$dir/build.log" 2>&1 || exit 2
      touch "$objects/built"
    fi
    [ -z "${SIM_CACHE:-}" ] || flock -u 9
    "$objects/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "${coverage_run[@]}" "$@" \
      >"$dir/sim.log" 2>&1 || exit 1
    ;;
  *)
    echo "unknown simulator $simulator" >&2
    exit 3
    ;;
esac
exit 0
