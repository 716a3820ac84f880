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
start=$(date +%s)

fail() {
  echo "pnr $top: $*" >&2
  exit 1
}

# Synthesize the top by its build's file list and any other unit alone; a
# missed clock still goes on to layout, which has the last word
unit=(--unit)
[ "$top" = hfg_top ] && unit=()
status=0
SYNTH_HINTS=1 "$root/tools/synth.sh" "${unit[@]}" "$top" "$build" "$out/synth" || status=$?
case $status in
  0) ;;
  4) echo "pnr $top: synthesis misses the clock, layout goes on to measure it" ;;
  *) fail "synthesis failed" ;;
esac

# Have the virtual clock of the port delays follow the clock tree from the
# floorplan on, so ports are timed against neighbours on the same tree and
# inputs need no hold padding for the tree's latency. The stock scripts pass
# over PNR_ALIGN_VIRTUAL_CLOCKS, so a floorplan hook gives the command.
rm -rf "$out/logs" "$out/objects" "$out/reports" "$out/results"
align_hook=$out/align_virtual_clocks.tcl
echo "align_virtual_clocks -follow" >"$align_hook"

# Place, route and report in the stock flow, on laypnr
flow=(make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top" WORK_HOME="$out" FLOW_HOME="$FLOW_HOME"
  OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/$top.v"
  NUM_CORES="${NUM_CORES:-$(nproc)}" POST_FLOORPLAN_TCL="$align_hook")
echo "pnr $top: $build build, flow log in $out/flow.log"
status=0
"${flow[@]}" finish 2>&1 | tee "$out/flow.log" |
  { grep --line-buffered -E '^(Running .*, stage|\[ERROR|Error)' | sed -u "s/^/pnr $top: /" || true; } || status=$?
[ "$status" -eq 0 ] || fail "the flow exited with $status"

# LPN-0034 tells that the ports were timed against a virtual clock apart from the tree
if grep -l 'LPN-0034' "$out"/logs/asap7/"$top"/base/*.log; then
  fail "the virtual clock did not follow the clock tree"
fi
echo "pnr $top: layout took $(($(date +%s) - start)) s with synthesis"

# Sign-off figures at both corners, from the flow's final hook and its own reports
python3 "$root/syn/check_layout.py" --top "$top" --work "$out" ||
  fail "the layout misses sign-off"
echo "pnr $top: every net routed, no DRC violation, setup, hold, recovery and removal met at both corners"
