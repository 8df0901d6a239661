#!/usr/bin/env bash
# =============================================================================
# pnr.sh
# Lays out a synthesized build with laypnr, checks and proves it
# =============================================================================
#
# usage: pnr.sh NAME TOP OUTDIR
#
# OUTDIR holds the netlist of the layout synthesis (netlist.v) with the
# inputs of the proof (equiv, lib, macros). The stock flow of $FLOW_HOME runs
# on laypnr in OUTDIR/flow with the settings of syn/pnr. The routed netlist
# goes to OUTDIR/routed.v, and without fill and tap cells to
# OUTDIR/routed_logic.v. syn/pnr/check_layout.py then judges the figures and
# tools/pnr_equiv.sh proves the routed netlist equal to the RTL.
# PNR_STEPS=layout or PNR_STEPS=proof runs one half alone.

set -uo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 NAME TOP OUTDIR" >&2
  exit 2
fi

name=$1
top=$2
root=$(cd "$(dirname "$0")/.." && pwd -P)
settings=$root/syn/pnr
cores=${NUM_CORES:-4}
steps=${PNR_STEPS:-layout proof}
: "${FLOW_HOME:?FLOW_HOME is not set}"

if [ ! -s "$3/netlist.v" ]; then
  echo "pnr.sh: $name: no netlist in $3" >&2
  exit 1
fi
out=$(cd "$3" && pwd -P)
reports=$out/flow/reports/asap7/$name/base
results=$out/flow/results/asap7/$name/base
verdict=0

if [[ " $steps " == *" layout "* ]]; then
  # OPENROAD_EXE runs every step in laypnr, and the flow's own synthesis only
  # copies the netlist
  rm -rf "$out/flow" "$out/routed.v" "$out/routed_logic.v"
  begin=$(date +%s)
  status=0
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$settings/config.mk" \
    WORK_HOME="$out/flow" \
    LAYOUT_TOP="$top" \
    LAYOUT_NAME="$name" \
    LAYOUT_NETLIST="$out/netlist.v" \
    LAYOUT_SETTINGS="$settings" \
    OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$cores" \
    finish > "$out/flow.txt" 2>&1 || status=$?
  echo "layout $name: $(($(date +%s) - begin)) s"
  if [ "$status" -ne 0 ]; then
    tail -n 30 "$out/flow.txt" >&2
    echo "pnr.sh: $name: layout flow failed (exit $status, log in $out/flow.txt)" >&2
    exit 1
  fi

  for file in 6_final_all.v 6_final.v; do
    if [ ! -s "$results/$file" ]; then
      echo "pnr.sh: $name: the flow wrote no $results/$file" >&2
      exit 1
    fi
  done
  cp "$results/6_final_all.v" "$out/routed.v"
  cp "$results/6_final.v" "$out/routed_logic.v"

  python3 "$settings/check_layout.py" "$reports/layout_summary.txt" "$results/6_final.sdc" ||
    verdict=1
fi

if [[ " $steps " == *" proof "* ]]; then
  "$root/tools/pnr_equiv.sh" "$top" "$out" || verdict=1
fi
exit $verdict
