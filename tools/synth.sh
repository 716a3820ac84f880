#!/usr/bin/env bash
# Synthesis for ASAP7 at the slow corner
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 [--unit] TOP BUILD OUT" >&2
  exit 3
fi
unit=no
if [ "$1" = --unit ]; then
  unit=yes
  shift
fi
top=$1
build=$2
out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

fail() {
  echo "synth $top: $*" >&2
  exit 1
}

mkdir -p "$out"
rm -f "$out"/*.txt "$out/$top.v"
cd "$root"

# Collect the sources
if [ "$unit" = yes ]; then
  # A unit takes every package and finds its modules by file name
  top_file=$(find rtl -name "$top.sv" -not -path 'rtl/build/*' | head -n 1)
  [ -n "$top_file" ] || fail "no file rtl/*/$top.sv"
  {
    echo "rtl/build/$build/hfg_build_pkg.sv"
    echo "rtl/pkg/hfg_pkg.sv"
    find rtl -name '*_pkg.sv' -not -path 'rtl/build/*' -not -path 'rtl/pkg/*' | sort
    echo "$top_file"
    find rtl -mindepth 1 -maxdepth 1 -type d -not -name build -not -name pkg | sort | sed 's/^/-y /'
  } >"$out/sources.f"
else
  [ -f "rtl/hfg_$build.f" ] || fail "no file list rtl/hfg_$build.f"
  cp "rtl/hfg_$build.f" "$out/sources.f"
fi

# Standard cells at the slow corner, then the RAM macros
libraries=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries+=("$platform/asap7sc7p5t_$group")
done
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64; do
  libraries+=("$platform/$macro.lib")
done
for library in "${libraries[@]}"; do
  [ -f "$library" ] || fail "missing library $library"
done

# Synthesize
echo "synth $top: $build build, $(grep -c . "$out/sources.f") source lines, log in $out/synth.log"
status=0
gatesyn tools/synth.tcl "$top" "$out/sources.f" "$out" syn/constraints.sdc "${SYNTH_THREADS:-$(nproc)}" \
  "${libraries[@]}" 2>&1 | tee "$out/synth.log" |
  { grep --line-buffered -E '^(ERROR|Warning|Note)' | grep --line-buffered -v 'BASE-00[89]' || true; } || status=$?
[ "$status" -eq 0 ] || fail "synthesis exited with $status"
[ -s "$out/$top.v" ] || fail "no netlist"

# Read the figures
figure() {
  sed -n "s/^$1 \([-0-9.e+]*\).*/\1/p" "$out/results.txt" | head -n 1
}
cells=$(figure cells)
registers=$(figure registers)
area=$(figure area)
ideal_slack=$(sed -n 's/^worst slack \([-0-9.e+]*\).*/\1/p' "$out/worst_slack.txt" | head -n 1)
[ -n "$ideal_slack" ] || ideal_slack=$(figure 'worst slack')
# FLOW-040 is the lower of the layout estimate and a timing of the whole
slack=$(sed -n 's/.*\[FLOW-040\].*clock of [0-9.]* ps is \(missed by\|met with\) \([0-9.]*\) ps.*/\1 \2/p' \
  "$out/synth.log" | awk '{ print ($1 == "missed" ? -$3 : $3) }' | head -n 1)
for name in cells registers area slack ideal_slack; do
  [ -n "${!name}" ] || fail "no $name figure in the reports"
done
grep -q '^Endpoint' "$out/endpoints.txt" || fail "no paths in endpoints.txt"
grep -q '^Endpoint' "$out/paths.txt" || fail "no paths in paths.txt"

# The worst slack first, as the target stands or falls by it
echo "synth $top: worst setup slack $slack ps (layout estimate)"
echo "synth $top: worst setup slack $ideal_slack ps (ideal clock, no repair)"
echo "synth $top: $cells cells, $registers registers, area $area um2"

# Worst paths, with the cells on each
list_paths() {
  awk -v limit="$1" '
    /^Endpoint/ { count++; end[count] = $2; sub(/,$/, "", end[count]); slack[count] = $4 }
    /^Startpoint/ { start[count] = $2; sub(/,$/, "", start[count]) }
    / -> / { depth[count]++ }
    END {
      for (path = 1; path <= count && path <= limit; path++)
        printf "  %10s %4d  %s -> %s\n", slack[path], depth[path], start[path], end[path]
    }
  ' "$2"
}
echo "synth $top: 20 worst endpoints at an ideal clock (slack ps, cells, start -> end)"
list_paths 20 "$out/paths.txt"
if grep -q '^Endpoint' "$out/register_paths.txt"; then
  echo "synth $top: 5 worst register-to-register endpoints at an ideal clock"
  list_paths 5 "$out/register_paths.txt"
fi

# A missed clock has a code of its own, so that layout can still measure the netlist
if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth $top: worst setup slack $slack ps is negative" >&2
  exit 4
fi
echo "synth $top: clock met, netlist $out/$top.v"
