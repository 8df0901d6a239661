#!/usr/bin/env bash
# =============================================================================
# pnr.sh
# Synthesizes one unit with gatesyn and lays it out with laypnr
# =============================================================================
#
# usage: pnr.sh NAME TOP OUTDIR [NAME=VALUE..]
#
# Runs the stock flow of $FLOW_HOME on laypnr with the settings of syn/pnr,
# checks the figures with syn/pnr/check_layout.py, and then proves the routed
# netlist equal to the RTL with tools/pnr_equiv.sh.

set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 NAME TOP OUTDIR [NAME=VALUE..]" >&2
  exit 2
fi

name=$1
top=$2
out=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd -P)
settings=$root/syn/pnr
cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME is not set}"

mkdir -p "$out"
out=$(cd "$out" && pwd -P)
begin=$(date +%s)

# Synthesis under the layout's constraints, with the inputs of the proof
rm -rf "$out/synth"
if ! SYNTH_CONSTRAINTS=$settings/constraints.sdc SYNTH_EQUIV_DIR=$out/synth/equiv \
  "$root/tools/synth.sh" "$top" rtl/jk_cabac.f "$out/synth" "$@" > "$out/synth.txt" 2>&1; then
  tail -n 20 "$out/synth.txt" >&2
  echo "pnr.sh: $name: synthesis failed" >&2
  exit 1
fi
synthesized=$(date +%s)

# Layout by the stock flow. OPENROAD_EXE runs every step in laypnr; the
# flow's own synthesis only copies the netlist.
rm -rf "$out/flow"
status=0
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$settings/config.mk" \
  WORK_HOME="$out/flow" \
  LAYOUT_TOP="$top" \
  LAYOUT_NAME="$name" \
  LAYOUT_NETLIST="$out/synth/netlist.v" \
  LAYOUT_SETTINGS="$settings" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="$cores" \
  finish > "$out/flow.txt" 2>&1 || status=$?
laid_out=$(date +%s)
if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/flow.txt" >&2
  echo "pnr.sh: $name: layout flow failed (exit $status, log in $out/flow.txt)" >&2
  exit 1
fi

reports=$out/flow/reports/asap7/$name/base
results=$out/flow/results/asap7/$name/base
echo "unit $name: synthesis $((synthesized - begin)) s, layout $((laid_out - synthesized)) s"
grep -E '^(cells|area|macros) ' "$out/synth/results.txt" "$out/synth/macros.txt" 2>/dev/null |
  sed -e 's/^[^:]*://' -e 's/^/synthesis /'

verdict=0
python3 "$settings/check_layout.py" "$reports/layout_summary.txt" "$results/6_final.sdc" ||
  verdict=1
"$root/tools/pnr_equiv.sh" "$name" "$top" "$out" || verdict=1
exit $verdict
