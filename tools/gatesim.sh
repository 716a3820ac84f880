#!/usr/bin/env bash
# Gate-level simulation of the synthesized top
set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 BUILD TEST_ROW OUT [NETLIST]" >&2
  exit 3
fi
build=$1
test=$2
out=$3
netlist=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
python=${PYTHON:-python3}
sim_out=$out/gatesim/$build
timescale=1ns/1ps

fail() {
  echo "gatesim: $*" >&2
  exit 1
}

cd "$root"
[ -f "rtl/hfg_$build.f" ] || fail "no file list rtl/hfg_$build.f"
rm -rf "$sim_out"
mkdir -p "$sim_out"

# The row of the test gives its plusargs, seed and check script
row=$(sed 's/\s*#.*//' dv/tests.list | awk -v name="$test" '$1 == name')
[ -n "$row" ] || fail "no row $test in dv/tests.list"
read -r _ list top plusarg_field seed options <<<"$row"
if [ "$list" != 'dv/tb/tb_{build}.f' ] || [ "$top" != tb_top ]; then
  fail "$test is not a test of the top-level testbench"
fi
check=""
for option in $options; do
  case $option in
    check=*) check=${option#check=} ;;
    build=*) [ "${option#build=}" = "$build" ] || fail "$test runs in the ${option#build=} build only" ;;
    *) fail "$test has $option, which the gate-level run does not take" ;;
  esac
done
test_dir=$sim_out/$test
plusargs=()
if [ "$plusarg_field" != - ]; then
  IFS=, read -r -a plusargs <<<"${plusarg_field//\{dir\}/$test_dir}"
fi

# Synthesize unless a netlist is given
if [ -z "$netlist" ]; then
  netlist=$out/synth/$build/hfg_top/hfg_top.v
  echo "gatesim: synthesizing the $build build into $(dirname "$netlist")"
  SYNTH_THREADS=${SYNTH_THREADS:-3} tools/synth.sh hfg_top "$build" "$(dirname "$netlist")"
  status=$?
  # A missed clock (4) leaves a complete netlist, and its logic can still be simulated
  case $status in
    0) ;;
    4) echo "gatesim: synthesis missed the clock, the netlist is simulated all the same" ;;
    *) fail "synthesis failed with $status" ;;
  esac
fi
[ -s "$netlist" ] || fail "no netlist $netlist"
cell_count=$(awk '$1 ~ /_ASAP7_75t_R$|^fakeram7_|^fakeregfile_/ { n++ } END { print n + 0 }' "$netlist")
[ "$cell_count" -gt 0 ] || fail "no cells in $netlist"
echo "gatesim: netlist $netlist, $cell_count cells"

# Packages for the testbench, the cell models and the netlist
models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${models[@]}"; do
  [ -f "$model" ] || fail "missing cell model $model"
done
{
  sed 's@\s*\(#\|//\).*@@' "rtl/hfg_$build.f" | grep '_pkg\.sv$'
  printf '%s\n' "${models[@]}"
  echo "$netlist"
} >"$sim_out/netlist.f"

# Run one bench and report its time; the exit code is that of the run
run_bench() {
  local name=$1 design=$2 bench=$3 top=$4
  local dir=$sim_out/$name
  shift 4
  mkdir -p "$dir"
  printf -- '-f %s\n-f %s\n' "$design" "$bench" >"$dir/sources.f"
  if ! poppy sim --lint-only -nospecify --timescale "$timescale" -f "$dir/sources.f" --top "$top" \
    >"$dir/build.log" 2>&1; then
    echo "gatesim: $name does not build, see $dir/build.log" >&2
    return 2
  fi
  local start=$SECONDS status=0
  timeout "${GATESIM_TIMEOUT:-3600}" poppy sim --threads 1 -nospecify --timescale "$timescale" \
    -f "$dir/sources.f" --top "$top" "$@" >"$dir/sim.log" 2>&1 || status=$?
  echo "$((SECONDS - start))" >"$dir/seconds"
  return $status
}

failures=0

# Top-level test on the netlist
echo "gatesim: $test on the netlist (${plusargs[*]}, seed $seed)"
status=0
run_bench "$test" "$sim_out/netlist.f" dv/tb/tb_gate_top.f tb_top --seed "$seed" \
  "${plusargs[@]}" || status=$?
test_seconds=$(cat "$test_dir/seconds" 2>/dev/null || echo 0)
if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$test_dir/sim.log"; then
  if [ -z "$check" ]; then
    test_result=PASS
  elif "$python" "$check" "$test_dir" >"$test_dir/check.log" 2>&1; then
    test_result=PASS
    sed 's/^/gatesim:   /' "$test_dir/check.log" | tail -n 1
  else
    test_result="FAIL ($check, see $test_dir/check.log)"
  fi
elif [ "$status" -eq 2 ]; then
  test_result="FAIL (does not build, see $test_dir/build.log)"
elif [ "$status" -eq 124 ]; then
  test_result="FAIL (timed out, see $test_dir/sim.log)"
else
  test_result="FAIL (exit $status, see $test_dir/sim.log)"
fi
grep -E 'sent, .* captured, .* errors' "$test_dir/sim.log" | tail -n 1 | sed 's/^/gatesim:   /'
echo "gatesim: $test on the netlist: $test_result, $test_seconds s"
[ "$test_result" = PASS ] || failures=$((failures + 1))

# Reset from X, on the netlist and on the RTL
reset_check() {
  local name=$1 design=$2 status=0
  run_bench "$name" "$design" dv/tb/tb_gate_reset.f tb_reset_x --seed 1 || status=$?
  if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$sim_out/$name/sim.log"; then
    echo PASS
  elif [ "$status" -eq 2 ]; then
    echo "NOT BUILT"
  else
    echo FAIL
  fi
}
printf -- '-f dv/macro_models.f\n-f rtl/hfg_%s.f\n' "$build" >"$sim_out/rtl.f"
results=()
for design in netlist rtl; do
  echo "gatesim: reset from X on the $design"
  result=$(reset_check "reset_x_$design" "$sim_out/$design.f")
  seconds=$(cat "$sim_out/reset_x_$design/seconds" 2>/dev/null || echo 0)
  grep '^reset_x:' "$sim_out/reset_x_$design/sim.log" | tail -n 3 | sed 's/^/gatesim:   /'
  echo "gatesim: reset from X on the $design: $result, $seconds s"
  [ "$result" = PASS ] || failures=$((failures + 1))
  results+=("reset_x $design $result, $seconds s")
done

# The check must fail on a copy of the RTL whose LT upper bits have no reset
echo "gatesim: reset from X on a copy of the RTL with a register left without reset"
fault=$sim_out/fault
mkdir -p "$fault"
cp -r rtl "$fault/rtl"
target=$fault/rtl/time/hfg_time_base.sv
line='lt_high_q        <= LEAD_RESET[FINE_LT_W-1:LOW_W];'
if [ "$(grep -cF "$line" "$target")" -ne 1 ]; then
  fault_result="NOT RUN (the reset of lt_high_q is not found once in rtl/time/hfg_time_base.sv)"
else
  grep -vF "$line" "$target" >"$target.new" && mv "$target.new" "$target"
  sed "s@^\(\s*\)rtl/@\1$fault/rtl/@" "rtl/hfg_$build.f" >"$fault/rtl.f"
  printf -- '-f dv/macro_models.f\n-f %s\n' "$fault/rtl.f" >"$fault/design.f"
  result=$(reset_check reset_x_fault "$fault/design.f")
  if [ "$result" = FAIL ] && grep -q 'mac_lt' "$sim_out/reset_x_fault/sim.log"; then
    fault_result="caught"
  else
    fault_result="NOT CAUGHT ($result)"
  fi
  grep '^reset_x: cycle' "$sim_out/reset_x_fault/sim.log" | head -n 2 | sed 's/^/gatesim:   /'
fi
echo "gatesim: planted fault: $fault_result"
[ "$fault_result" = caught ] || failures=$((failures + 1))

# Figures
{
  echo "build $build"
  echo "netlist $netlist"
  echo "cells $cell_count"
  echo "test $test $test_result, $test_seconds s"
  printf '%s\n' "${results[@]}"
  echo "planted_fault $fault_result"
} >"$sim_out/results.txt"
echo "gatesim: figures in $sim_out/results.txt"
if [ "$failures" -ne 0 ]; then
  fail "$failures of 4 checks failed"
fi
echo "gatesim: every check passed"
