#!/usr/bin/env bash
# Run one test in a simulator
set -uo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 poppy|verilator DIR FILELIST TOP SEED [PLUSARG...]" >&2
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

case "$simulator" in
  poppy)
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
    # Start every variable at a random value, not zero
    verilator --binary --timing --assert --timescale "$timescale" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "${SIM_BUILD_JOBS:-2}" \
      -Mdir "$dir/obj" --top-module "$top" -f "$filelist" >"$dir/build.log" 2>&1 || exit 2
    "$dir/obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" \
      >"$dir/sim.log" 2>&1 || exit 1
    ;;
  *)
    echo "unknown simulator $simulator" >&2
    exit 3
    ;;
esac
exit 0
