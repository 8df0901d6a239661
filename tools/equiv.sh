#!/usr/bin/env bash
# =============================================================================
# equiv.sh
# Proves synthesized units equal to their RTL with eqcheck
# =============================================================================
#
# usage: equiv.sh SOURCE_LIST UNIT_LIST OUTDIR UNIT..

set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 SOURCE_LIST UNIT_LIST OUTDIR UNIT.." >&2
  exit 2
fi

sources=$1
unit_list=$2
out=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd -P)
budget=${EQUIV_BUDGET_S:-1800}
threads=${EQUIV_THREADS:-4}
# shellcheck source=tools/equiv_common.sh
source "$root/tools/equiv_common.sh"

mkdir -p "$out"
out=$(cd "$out" && pwd -P)

proved=0
failed=0
undecided=0

# Parameters of a unit from its line in the unit list
unit_parameters() {
  sed -e 's/#.*//' "$root/$unit_list" | awk -v unit="$1" '$1 == unit { $1 = ""; print; found = 1 }
    END { exit found ? 0 : 1 }'
}

# Synthesis with the reference and the stages, its inputs below the job's
# folder
prepare_unit() {
  local unit=$1
  local run=$2
  local input=$run/in
  local parameters

  if ! parameters=$(unit_parameters "$unit"); then
    echo "equiv.sh: $unit is not in $unit_list" >&2
    return 1
  fi

  rm -rf "$run"
  mkdir -p "$input"

  # shellcheck disable=SC2086
  if ! SYNTH_EQUIV_DIR=$input/equiv "$root/tools/synth.sh" "$unit" "$sources" "$input" \
    $parameters > "$run/synth.txt" 2>&1; then
    tail -n 20 "$run/synth.txt" >&2
    echo "equiv.sh: $unit: synthesis failed" >&2
    return 1
  fi
  if [ ! -s "$input/equiv/reference.v" ] || [ ! -s "$input/netlist.v" ] ||
    [ ! -s "$input/equiv/stages/hints.lec" ]; then
    echo "equiv.sh: $unit: reference, netlist or stages missing" >&2
    return 1
  fi
  if grep -q '^stop' "$input/equiv/findings.txt"; then
    grep '^stop' "$input/equiv/findings.txt" >&2
    echo "equiv.sh: $unit: no reference was written" >&2
    return 1
  fi
}

for unit in "$@"; do
  run=$out/$unit
  begin=$(date +%s)
  proof_seconds=0
  control_seconds=0

  if prepare_unit "$unit" "$run"; then
    prove "$run" netlist.v "$unit" "$budget" "$threads"
  else
    verdict="failed (set-up)"
  fi
  seconds=$(($(date +%s) - begin))

  case $verdict in
    proved) proved=$((proved + 1)) ;;
    undecided*) undecided=$((undecided + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "unit $unit $verdict, ${seconds} s in all, proof ${proof_seconds} s," \
    "planted difference ${control_seconds} s"
done

echo "equivalence: $proved proved, $failed failed, $undecided undecided of $# units"
[ $((failed + undecided)) -eq 0 ]
