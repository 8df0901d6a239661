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
# tools/pnr_equiv.sh proves the routed netlist equal to the RTL: the
# synthesized netlist against the RTL, and the routed netlist against the
# synthesized one. PNR_STEPS picks among layout, proof (both proofs),
# synthesis-proof and layout-proof; the synthesis proof needs no layout and
# can run beside it.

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

# The layout may run in parts, so that a part can hold only the cores it
# uses: PNR_FLOW_STOP names the flow's target to stop after (finish unless
# set), and PNR_FLOW_RESUME=1 goes on from the stages already in
# OUTDIR/flow. make would redo every stage after the copy of the netlist,
# whose time is kept, so the copy is marked old.
stop=${PNR_FLOW_STOP:-finish}
resume=()
if [ "${PNR_FLOW_RESUME:-0}" = 1 ]; then
  if [ ! -s "$results/1_2_yosys.v" ]; then
    echo "pnr.sh: $name: nothing to resume in $out/flow" >&2
    exit 1
  fi
  if ! cmp -s "$results/1_2_yosys.v" "$out/netlist.v"; then
    echo "pnr.sh: $name: the layout in $out/flow is of another netlist" >&2
    exit 1
  fi
  resume=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
fi

if [[ " $steps " == *" layout "* ]]; then
  # OPENROAD_EXE runs every step in laypnr, and the flow's own synthesis only
  # copies the netlist
  if [ ${#resume[@]} -eq 0 ]; then
    rm -rf "$out/flow" "$out/flow.txt"
  fi
  rm -f "$out/routed.v" "$out/routed_logic.v"
  begin=$(date +%s)
  status=0
  make -f "$FLOW_HOME/Makefile" "${resume[@]}" \
    DESIGN_CONFIG="$settings/config.mk" \
    WORK_HOME="$out/flow" \
    LAYOUT_TOP="$top" \
    LAYOUT_NAME="$name" \
    LAYOUT_NETLIST="$out/netlist.v" \
    LAYOUT_SETTINGS="$settings" \
    OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$cores" \
    "$stop" >> "$out/flow.txt" 2>&1 || status=$?
  echo "layout $name: $stop, $(($(date +%s) - begin)) s"
  if [ "$status" -ne 0 ]; then
    tail -n 30 "$out/flow.txt" >&2
    echo "pnr.sh: $name: layout flow failed (exit $status, log in $out/flow.txt)" >&2
    exit 1
  fi
  if [ "$stop" != finish ]; then
    echo "pnr.sh: $name: layout stopped after $stop"
    exit 0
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

proofs=""
for step in $steps; do
  case $step in
    layout) ;;
    proof) proofs="$proofs synthesis layout" ;;
    synthesis-proof) proofs="$proofs synthesis" ;;
    layout-proof) proofs="$proofs layout" ;;
    *)
      echo "pnr.sh: unknown step $step" >&2
      exit 2
      ;;
  esac
done
if [ -n "$proofs" ]; then
  # shellcheck disable=SC2086
  "$root/tools/pnr_equiv.sh" "$top" "$out" $proofs || verdict=1
fi
exit $verdict
