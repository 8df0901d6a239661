#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh
# Proves a routed netlist equal to its RTL with eqcheck, in two steps
# =============================================================================
#
# usage: pnr_equiv.sh TOP OUTDIR [synthesis] [layout]
#
# OUTDIR is the folder of the layout build: the synthesized netlist
# (netlist.v) with the reference and stages that synthesis wrote in equiv,
# the libraries in lib and macros, and the routed netlist without fill and
# tap cells in routed_logic.v.
#
# synthesis: the synthesized netlist against the RTL, guided by the stages,
#   in OUTDIR/proof/synthesis.
# layout: the routed netlist against the synthesized one, register by
#   register, in OUTDIR/proof/layout. The layout keeps every register and its
#   name, and only buffers, sizes, clones and rebuilds the logic between them.
#
# Each step runs its job again on a copy with a planted difference, which
# must fail, and writes verdict.txt with the checksums of the netlists it
# read. With no step named both run. The two verdicts together prove the
# routed netlist only when both name the netlists in OUTDIR, which is checked
# after the layout step, also when the synthesis step ran earlier.

set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 TOP OUTDIR [synthesis] [layout]" >&2
  exit 2
fi

top=$1
out=$(cd "$2" && pwd -P)
shift 2
steps=${*:-synthesis layout}
# The planted difference of the synthesis step took 2,198 s on two threads,
# more than three times its proof, so the whole build gets a larger budget
# than a unit
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-4}
root=$(cd "$(dirname "$0")/.." && pwd -P)
# shellcheck source=tools/equiv_common.sh
source "$root/tools/equiv_common.sh"

status=0

checksum() {
  sha256sum "$1" | cut -c1-16
}

require() {
  local file
  for file in "$@"; do
    if [ ! -s "$file" ]; then
      echo "equivalence $top FAILED: missing $file"
      return 1
    fi
  done
}

# -----------------------------------------------------------------------------
# Synthesized netlist against the RTL
# -----------------------------------------------------------------------------
prove_synthesis() {
  local run=$out/proof/synthesis
  local input=$run/in

  rm -rf "$run"
  mkdir -p "$input"
  require "$out/equiv/reference.v" "$out/equiv/reference.v.boxes" \
    "$out/equiv/stages/hints.lec" "$out/netlist.v" || return 1
  if grep -q '^stop' "$out/equiv/findings.txt" 2>/dev/null; then
    echo "equivalence $top FAILED: synthesis wrote no reference"
    return 1
  fi
  cp -r "$out/equiv" "$input/equiv"
  cp -r "$out/lib" "$input/lib"
  cp -r "$out/macros" "$input/macros"
  cp "$out/netlist.v" "$input/netlist.v"

  prove "$run" netlist.v "$top" "$budget" "$threads"
  echo "$verdict netlist $(checksum "$input/netlist.v")" > "$run/verdict.txt"
  echo "equivalence $top synthesis: $verdict, proof ${proof_seconds} s," \
    "planted difference ${control_seconds} s ($(cat "$run/control/planted.txt" 2>/dev/null))"
  [ "$verdict" = proved ]
}

# -----------------------------------------------------------------------------
# Routed netlist against the synthesized one
# -----------------------------------------------------------------------------
prove_layout() {
  local run=$out/proof/layout
  local input=$run/in

  rm -rf "$run"
  mkdir -p "$input"
  require "$out/netlist.v" "$out/routed_logic.v" || return 1
  cp -r "$out/lib" "$input/lib"
  cp -r "$out/macros" "$input/macros"
  cp "$out/netlist.v" "$input/netlist.v"
  cp "$out/routed_logic.v" "$input/routed.v"

  prove "$run" routed.v "$top" "$budget" "$threads" netlist.v
  echo "$verdict netlist $(checksum "$input/netlist.v") routed $(checksum "$input/routed.v")" \
    > "$run/verdict.txt"
  echo "equivalence $top layout: $verdict, proof ${proof_seconds} s," \
    "planted difference ${control_seconds} s ($(cat "$run/control/planted.txt" 2>/dev/null))"
  [ "$verdict" = proved ]
}

for step in $steps; do
  case $step in
    synthesis) prove_synthesis || status=1 ;;
    layout) prove_layout || status=1 ;;
    *)
      echo "pnr_equiv.sh: unknown step $step" >&2
      exit 2
      ;;
  esac
done

# The chain holds only when both verdicts name the netlists now in OUTDIR,
# so a synthesis proof run beside the layout counts only for its netlist
if [[ " $steps " == *" layout "* ]]; then
  synthesis_verdict=$(cat "$out/proof/synthesis/verdict.txt" 2>/dev/null || true)
  layout_verdict=$(cat "$out/proof/layout/verdict.txt" 2>/dev/null || true)
  netlist_sum=$(checksum "$out/netlist.v")
  routed_sum=$(checksum "$out/routed_logic.v" 2>/dev/null || echo none)
  if [ "$synthesis_verdict" = "proved netlist $netlist_sum" ] &&
    [ "$layout_verdict" = "proved netlist $netlist_sum routed $routed_sum" ]; then
    echo "equivalence $top: routed netlist proved equal to the RTL"
  else
    echo "equivalence $top: routed netlist not proved (synthesis: ${synthesis_verdict:-none};" \
      "layout: ${layout_verdict:-none})"
    status=1
  fi
fi
exit $status
