#!/usr/bin/env bash
# Equivalence of a unit's netlists to its RTL by eqcheck
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 TOP PNR_OUT" >&2
  exit 3
fi
top=$1
root=$(cd "$(dirname "$0")/.." && pwd)
pnr=$(cd "$2" && pwd -P)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
budget=${EQ_BUDGET_S:-3600}
proofs=${EQ_PROOFS:-routed synthesized}

fail() {
  echo "eq $top: $*" >&2
  exit 1
}

sources=$pnr/synth/sources.f
routed=$pnr/results/asap7/$top/base/6_final.v
synthesized=$pnr/synth/$top.v
for file in "$sources" "$routed" "$synthesized"; do
  [ -s "$file" ] || fail "missing $file; run make pnr first"
done

# The cells at the slow corner, as in synthesis, and the macros, which have no
# function in their Liberty files and are compared at their pins
cells=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cells+=("$platform/asap7sc7p5t_$group")
done
macros=()
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64; do
  macros+=("$platform/$macro.lib")
done
library_options=()
for library in "${cells[@]}" "${macros[@]}"; do
  [ -f "$library" ] || fail "missing library $library"
  library_options+=(--lib "$library")
done

# Write the reference from the RTL that synthesis read
work=$pnr/eq
rm -rf "$work"
mkdir -p "$work/reference"
echo "eq $top: reference from $sources"
(cd "$root" && gatesyn ref --top "$top" "${library_options[@]}" \
  -o "$work/reference/ref.v" --findings "$work/reference/findings.txt" -f "$sources") \
  >"$work/reference/ref.log" 2>&1 || fail "no reference, see $work/reference/ref.log"
[ -s "$work/reference/ref.v" ] || fail "no reference, see $work/reference/ref.log"

# Show what the reference found. The proof keeps golden_x free, so the netlist
# must agree whatever an x of the RTL holds, and an x that shows fails it.
grep -qE '^stop ' "$work/reference/findings.txt" && fail "the reference was stopped, see $work/reference/findings.txt"
grep -E '^(x|z|undriven|full_case|parallel_case|latch|init|async) ' "$work/reference/findings.txt" |
  sed "s/^/eq $top: reference finding: /" || true

# Write the job common to both proofs
write_job() {
  local golden=$1
  echo "input_paths:"
  echo "  - ['in/$golden', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${cells[@]}" "${macros[@]}" | sed 's/, $//')"
  echo "clock: ['clk']"
  echo "budget_wall_s: $budget"
  echo "threads: ${EQ_THREADS:-$(nproc)}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
}

# Run one job in a folder of its own, with the inputs one folder below
run_job() {
  local name=$1 folder=$2
  echo "eq $top: $name, log in $folder/eqcheck.log"
  local start status=0
  start=$(date +%s)
  (cd "$folder" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
  local verdict
  verdict=$(grep -o 'Verdict: .*' "$folder/eqcheck.log" | tail -n 1 | cut -c1-160)
  echo "eq $top: $name exit $status after $(($(date +%s) - start)) s: ${verdict:-no verdict}"
  return "$status"
}

# The synthesized netlist against the RTL. Registers may be merged, copied or
# recoded, so they are free, and the netlist must act as the RTL does after the
# reset whatever it powers up in and whatever an x of the RTL holds.
folder=$work/synthesized
mkdir -p "$folder/in"
cp "$work/reference/ref.v" "$work/reference/ref.v.boxes" "$folder/in/"
cp "$synthesized" "$folder/in/net.v"
{
  write_job ref.v
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 2"
  if [ -d "$pnr/synth/hints" ]; then
    cp -r "$pnr/synth/hints" "$folder/in/hints"
    echo "hints: ['in/hints']"
  fi
} >"$folder/job.yaml"
[ -d "$pnr/synth/hints" ] || echo "eq $top: synthesis left no hints, so the search goes without them"

# The routed netlist against the synthesized one, register by register from
# the first clock, as layout only buffers, sizes and fills
routed_folder=$work/routed
mkdir -p "$routed_folder/in"
cp "$work/reference/ref.v.boxes" "$routed_folder/in/"
cp "$synthesized" "$routed_folder/in/synthesized.v"
cp "$routed" "$routed_folder/in/net.v"
write_job synthesized.v >"$routed_folder/job.yaml"

# Run the proofs that EQ_PROOFS names. Only exit 0 is a proof; 2 is no answer
# and fails like a difference.
[ -n "${proofs// /}" ] || fail "EQ_PROOFS names no proof"
failed=
for proof in $proofs; do
  case $proof in
    routed) run_job "routed netlist against the synthesized one" "$routed_folder" || failed="$failed routed" ;;
    synthesized) run_job "synthesized netlist against the RTL" "$folder" || failed="$failed synthesized" ;;
    *) fail "unknown proof $proof in EQ_PROOFS" ;;
  esac
done
[ -z "$failed" ] || fail "not proved:$failed"
if [[ " $proofs " == *" routed "* && " $proofs " == *" synthesized "* ]]; then
  echo "eq $top: routed and synthesized netlists proved equal to the RTL"
else
  echo "eq $top: proved $proofs, and no other proof was run"
fi
