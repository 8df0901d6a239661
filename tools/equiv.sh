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

# One eqcheck job in its folder; prints the exit code, 124 on a time-out
run_job() {
  local folder=$1
  local status=0
  (cd "$folder" && timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.txt 2>&1) ||
    status=$?
  echo "$status"
}

# Synthesis with the reference and the stages, then the job file. eqcheck
# refuses inputs in its working folder, so they go one folder below it.
prepare_unit() {
  local unit=$1
  local run=$2
  local input=$run/in
  local parameters
  local libraries=""
  local library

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

  for library in "$input"/lib/*.lib "$input"/macros/*.lib; do
    [ -f "$library" ] || continue
    libraries="$libraries${libraries:+, }'in/${library#"$input"/}'"
  done

  # Registers are free, and an x of the text is no licence for the netlist
  cat > "$run/job.yaml" <<JOB
input_paths:
  - ['in/equiv/reference.v', 'in/equiv/reference.v.boxes']
  - ['in/netlist.v', 'in/equiv/reference.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/equiv/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
}

# A copy of the job in which the first output bit driven by a cell passes
# through an added inverter. The check must find this difference, or its
# proof says nothing.
prepare_control() {
  local run=$1
  local control=$run/control

  rm -rf "$control"
  mkdir -p "$control"
  cp -r "$run/in" "$control/in"
  cp "$run/job.yaml" "$control/job.yaml"
  python3 - "$control/in/netlist.v" > "$control/planted.txt" <<'PYTHON'
import re
import sys

path = sys.argv[1]
text = open(path).read()
outputs = []
for width, names in re.findall(r"^\s*output\s+(\[\d+:\d+\]\s+)?([^;]+);", text, re.M):
    for name in names.split(","):
        name = name.strip()
        if width:
            high, low = (int(v) for v in re.findall(r"\d+", width))
            for index in range(min(high, low), max(high, low) + 1):
                outputs.append(f"{name}[{index}]")
        else:
            outputs.append(name)
for port in outputs:
    pin = re.compile(r"\.(Y|QN|CON|SN)\(" + re.escape(port) + r"\)")
    match = pin.search(text)
    if match:
        break
else:
    print(f"equiv.sh: no output of {path} is driven by a cell", file=sys.stderr)
    sys.exit(1)
text = text[:match.start()] + f".{match.group(1)}(planted_net)" + text[match.end():]
first_wire = text.index("\n  wire ") + 1
body_end = text.rindex("endmodule")
text = (text[:first_wire] + "  wire planted_net;\n" + text[first_wire:body_end]
        + f"  INVx1_ASAP7_75t_R planted_inverter (\n    .A(planted_net),\n    .Y({port})\n  );\n"
        + text[body_end:])
open(path, "w").write(text)
print(f"planted an inverter on {port}")
PYTHON
}

for unit in "$@"; do
  run=$out/$unit
  begin=$(date +%s)
  proof=none
  proof_seconds=0
  control=none
  control_seconds=0

  if prepare_unit "$unit" "$run"; then
    start=$(date +%s)
    proof=$(run_job "$run")
    proof_seconds=$(($(date +%s) - start))
    if [ "$proof" = 0 ]; then
      if prepare_control "$run"; then
        start=$(date +%s)
        control=$(run_job "$run/control")
        control_seconds=$(($(date +%s) - start))
      fi
    fi
  fi
  seconds=$(($(date +%s) - begin))

  case $proof in
    0)
      if [ "$control" = 1 ]; then
        verdict=proved
        proved=$((proved + 1))
      else
        verdict="failed (planted difference not found, eqcheck exit $control)"
        failed=$((failed + 1))
      fi
      ;;
    1)
      verdict="failed (not equivalent)"
      failed=$((failed + 1))
      ;;
    2)
      verdict="undecided (no answer)"
      undecided=$((undecided + 1))
      ;;
    124)
      verdict="undecided (time-out)"
      undecided=$((undecided + 1))
      ;;
    none)
      verdict="failed (set-up)"
      failed=$((failed + 1))
      ;;
    *)
      verdict="failed (eqcheck exit $proof)"
      failed=$((failed + 1))
      ;;
  esac
  if [ "$proof" != none ] && [ "$proof" != 0 ]; then
    grep -h 'Verdict' "$run/eqcheck.log" "$run/eqcheck.txt" 2>/dev/null | tail -n 1 >&2
  fi
  echo "unit $unit $verdict, ${seconds} s in all, proof ${proof_seconds} s," \
    "planted difference ${control_seconds} s"
done

echo "equivalence: $proved proved, $failed failed, $undecided undecided of $# units"
[ $((failed + undecided)) -eq 0 ]
