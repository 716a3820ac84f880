#!/usr/bin/env bash
# Layout of one unit by laypnr under the stock OpenROAD flow
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 TOP BUILD OUT" >&2
  exit 3
fi
top=$1
build=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$3"
out=$(cd "$3" && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"

fail() {
  echo "pnr $top: $*" >&2
  exit 1
}

# Synthesize; a missed clock still goes on to layout, which has the last word
status=0
"$root/tools/synth.sh" --unit "$top" "$build" "$out/synth" || status=$?
case $status in
  0) ;;
  4) echo "pnr $top: synthesis misses the clock, layout goes on to measure it" ;;
  *) fail "synthesis failed" ;;
esac

# Place, route and report in the stock flow, on laypnr. The virtual clock of the
# port delays follows the clock tree, so ports are timed against neighbours on
# the same tree and inputs need no hold padding for the tree's latency.
flow=(make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top" WORK_HOME="$out" FLOW_HOME="$FLOW_HOME"
  OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/$top.v"
  NUM_CORES="$(nproc)" PNR_ALIGN_VIRTUAL_CLOCKS=1)
echo "pnr $top: $build build, flow log in $out/flow.log"
status=0
"${flow[@]}" finish 2>&1 | tee "$out/flow.log" |
  { grep --line-buffered -E '^(Running .*, stage|\[ERROR|Error)' | sed -u "s/^/pnr $top: /" || true; } || status=$?
[ "$status" -eq 0 ] || fail "the flow exited with $status"

# Sign-off figures at both corners, from the flow's final hook
signoff=$out/reports/asap7/$top/base/signoff.txt
[ -s "$signoff" ] || fail "no sign-off figures in $signoff"
cat "$signoff"
if grep -qE 'VIOLATED|unrouted [1-9]|drc [1-9]|missing' "$signoff"; then
  fail "the layout misses sign-off"
fi
echo "pnr $top: every net routed, no DRC violation, setup and hold met at both corners"
