#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh
# Proves a routed netlist equal to its RTL with eqcheck
# =============================================================================
#
# usage: pnr_equiv.sh NAME TOP OUTDIR
#
# OUTDIR is the folder of tools/pnr.sh: the reference and stages that
# synthesis wrote in synth/equiv, the libraries in synth/lib and synth/macros,
# and the routed netlist of the flow. The job runs in OUTDIR/equiv, with its
# inputs one folder below, because eqcheck refuses inputs in its working
# folder. A copy of the job with an inverter planted on an output must then
# fail, or the proof counts for nothing.

set -uo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 NAME TOP OUTDIR" >&2
  exit 2
fi

name=$1
top=$2
out=$(cd "$3" && pwd -P)
budget=${EQUIV_BUDGET_S:-1800}
threads=${EQUIV_THREADS:-3}

run=$out/equiv
input=$run/in
routed=$out/flow/results/asap7/$name/base/6_final.v

rm -rf "$run"
mkdir -p "$input"
for file in "$out/synth/equiv/reference.v" "$out/synth/equiv/reference.v.boxes" \
  "$out/synth/equiv/stages/hints.lec" "$routed"; do
  if [ ! -s "$file" ]; then
    echo "equivalence $name FAILED: missing $file"
    exit 1
  fi
done
cp -r "$out/synth/equiv" "$input/equiv"
cp -r "$out/synth/lib" "$input/lib"
cp -r "$out/synth/macros" "$input/macros"
cp "$routed" "$input/routed.v"

libraries=""
for library in "$input"/lib/*.lib "$input"/macros/*.lib; do
  [ -f "$library" ] || continue
  libraries="$libraries${libraries:+, }'in/${library#"$input"/}'"
done

cat > "$run/job.yaml" <<JOB
input_paths:
  - ['in/equiv/reference.v', 'in/equiv/reference.v.boxes']
  - ['in/routed.v', 'in/equiv/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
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

# One job in its folder; prints the exit code, 124 on a time-out
run_job() {
  local status=0
  (cd "$1" && timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.txt 2>&1) ||
    status=$?
  echo "$status"
}

start=$(date +%s)
proof=$(run_job "$run")
proof_seconds=$(($(date +%s) - start))

control=none
control_seconds=0
if [ "$proof" = 0 ]; then
  mkdir -p "$run/control"
  cp -r "$input" "$run/control/in"
  cp "$run/job.yaml" "$run/control/job.yaml"
  if python3 - "$run/control/in/routed.v" > "$run/control/planted.txt" <<'PYTHON'
import re
import sys

path = sys.argv[1]
text = open(path).read()
header = text[:text.index(";")]
outputs = []
for width, names in re.findall(r"^\s*output\s+(\[\d+:\d+\]\s+)?([^;]+);", text, re.M):
    for port in names.split(","):
        port = port.strip()
        if width:
            high, low = (int(v) for v in re.findall(r"\d+", width))
            outputs.extend(f"{port}[{i}]" for i in range(min(high, low), max(high, low) + 1))
        else:
            outputs.append(port)
for port in outputs:
    escaped = re.escape(port)
    pin = re.compile(r"\.(Y|QN|CON|SN)\((\s*\\?" + escaped + r"\s*)\)")
    match = pin.search(text)
    if match:
        break
else:
    print(f"no output of {path} is driven by a cell", file=sys.stderr)
    sys.exit(1)
text = text[:match.start()] + f".{match.group(1)}(planted_net)" + text[match.end():]
first_wire = re.search(r"^\s*wire\s", text, re.M).start()
body_end = text.rindex("endmodule")
# The output keeps the spelling of its connection, a bit of a bus or a name
target = match.group(2).strip()
if target.startswith("\\"):
    target += " "
text = (text[:first_wire] + " wire planted_net;\n" + text[first_wire:body_end]
        + f" INVx1_ASAP7_75t_R planted_inverter (.A(planted_net), .Y({target}));\n"
        + text[body_end:])
open(path, "w").write(text)
print(f"planted an inverter on {port}")
PYTHON
  then
    start=$(date +%s)
    control=$(run_job "$run/control")
    control_seconds=$(($(date +%s) - start))
  fi
fi

case $proof in
  0)
    if [ "$control" = 1 ]; then
      verdict=proved
    else
      verdict="FAILED (planted difference not found, eqcheck exit $control)"
    fi
    ;;
  1) verdict="FAILED (not equivalent)" ;;
  2) verdict="undecided (no answer)" ;;
  124) verdict="undecided (time-out)" ;;
  *) verdict="FAILED (eqcheck exit $proof)" ;;
esac
if [ "$proof" != 0 ]; then
  grep -h 'Verdict' "$run/eqcheck.log" "$run/eqcheck.txt" 2>/dev/null | tail -n 1
fi
echo "equivalence $name $verdict, proof ${proof_seconds} s, planted difference ${control_seconds} s"
[ "$verdict" = proved ]
