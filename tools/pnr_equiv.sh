#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh
# Proves a routed netlist equal to its RTL with eqcheck
# =============================================================================
#
# usage: pnr_equiv.sh TOP OUTDIR
#
# OUTDIR is the folder of the layout build: the reference and stages that
# synthesis wrote in equiv, the libraries in lib and macros, and the routed
# netlist without fill and tap cells in routed_logic.v. The job runs in
# OUTDIR/proof.

set -uo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 TOP OUTDIR" >&2
  exit 2
fi

top=$1
out=$(cd "$2" && pwd -P)
budget=${EQUIV_BUDGET_S:-1800}
threads=${EQUIV_THREADS:-4}
root=$(cd "$(dirname "$0")/.." && pwd -P)
# shellcheck source=tools/equiv_common.sh
source "$root/tools/equiv_common.sh"

run=$out/proof
input=$run/in

rm -rf "$run"
mkdir -p "$input"
for file in "$out/equiv/reference.v" "$out/equiv/reference.v.boxes" \
  "$out/equiv/stages/hints.lec" "$out/routed_logic.v"; do
  if [ ! -s "$file" ]; then
    echo "equivalence $top FAILED: missing $file"
    exit 1
  fi
done
cp -r "$out/equiv" "$input/equiv"
cp -r "$out/lib" "$input/lib"
cp -r "$out/macros" "$input/macros"
cp "$out/routed_logic.v" "$input/routed.v"

prove "$run" routed.v "$top" "$budget" "$threads"
echo "equivalence $top $verdict, proof ${proof_seconds} s, planted difference ${control_seconds} s"
[ "$verdict" = proved ]
