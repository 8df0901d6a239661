#!/usr/bin/env bash
# =============================================================================
# synth.sh
# Synthesizes a unit or the top with gatesyn at the ASAP7 slow corner
# =============================================================================
#
# usage: synth.sh UNIT SOURCE_LIST OUTDIR [NAME=VALUE..]

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 UNIT SOURCE_LIST OUTDIR [NAME=VALUE..]" >&2
  exit 2
fi

unit=$1
sources=$2
out=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
library_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
# SYNTH_CONSTRAINTS names another SDC, such as that of the layout build
constraints=${SYNTH_CONSTRAINTS:-$root/syn/constraints.sdc}

# Slow corner, regular threshold voltage
libraries=(
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
)

# Register-file macros that jk_ram_1r1w instantiates. The platform ships one
# model of each (nanoseconds and picofarads, typical conditions only); it is
# read after the cells, whose picoseconds then stay the units of the run.
macros=(
  fakeregfile_128x64.lib
)

mkdir -p "$out/lib" "$out/macros"
for library in "${libraries[@]}"; do
  source_file=$library_dir/$library
  plain=$out/lib/${library%.gz}
  if [ ! -f "$source_file" ]; then
    echo "synth.sh: missing library $source_file" >&2
    exit 1
  fi
  if [ ! -s "$plain" ]; then
    case $library in
      *.gz) gunzip -c "$source_file" > "$plain" ;;
      *) cp "$source_file" "$plain" ;;
    esac
  fi
done

for macro in "${macros[@]}"; do
  source_file=$library_dir/$macro
  if [ ! -f "$source_file" ]; then
    echo "synth.sh: missing macro library $source_file" >&2
    exit 1
  fi
  cp "$source_file" "$out/macros/$macro"
done

rm -f "$out/run.json" "$out/worst_slack.txt" "$out/estimate.txt" "$out/macros.txt" \
  "$out/macro_paths.txt"
status=0
gatesyn --run-record "$out/run.json" "$root/tools/synth.tcl" \
  "$unit" "$root/$sources" "$constraints" "$out" "$@" > "$out/synth.log" 2>&1 || status=$?

verdict=$(python3 - "$out/run.json" "$status" <<'PYTHON'
import json, sys
try:
    record = json.load(open(sys.argv[1]))
except (OSError, ValueError) as error:
    print(f"unreadable run record: {error}")
    sys.exit(0)
if record.get("exit_code") != int(sys.argv[2]) or record.get("end") != "pass":
    reasons = "; ".join(f"{r.get('code')} {r.get('detail')}" for r in record.get("reasons", []))
    print(f"end {record.get('end')}, exit {record.get('exit_code')}: {reasons}")
elif any(code.startswith("SDC-") for code in record.get("counts", {}).get("warnings_by_code", {})):
    print("a constraint was not applied (SDC warnings in the log)")
else:
    print("pass")
PYTHON
)
if [ "$verdict" != pass ]; then
  tail -n 30 "$out/synth.log" >&2
  echo "synth.sh: $unit failed: $verdict (log in $out/synth.log)" >&2
  exit 1
fi

# The report holds one line: "worst slack <ps>"
worst=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$out/worst_slack.txt" 2>/dev/null || true)
if ! [[ $worst =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
  echo "synth.sh: no worst slack in $out/worst_slack.txt" >&2
  exit 1
fi

# Every macro instance must have timed arcs on both sides
if [ ! -s "$out/macros.txt" ]; then
  echo "synth.sh: no macro report in $out/macros.txt" >&2
  exit 1
fi
untimed=$(awk '$1 == "untimed" { print $2 }' "$out/macros.txt")
if [ -n "$untimed" ]; then
  echo "synth.sh: macro pins without a timed path: $untimed" >&2
  exit 1
fi

# Worst slack by the estimate of the layout that the tool builds for, from
# its note on the result (FLOW-040), which times the whole design. The paths
# of estimate.txt are listed by module, and those of a module built apart
# start at the times budgeted for its ports, so their lowest slack is not
# that of the design.
estimate=$(sed -n \
  -e 's/.*\[FLOW-040\].* the clock of [0-9.]* ps is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.*\[FLOW-040\].* the clock of [0-9.]* ps is missed by \([0-9.]*\) ps.*/-\1/p' \
  "$out/synth.log" | tail -n 1)
if ! [[ $estimate =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
  echo "synth.sh: no estimate of the layout (FLOW-040) in $out/synth.log" >&2
  exit 1
fi
if ! grep -q '^Path from' "$out/estimate.txt" 2>/dev/null; then
  echo "synth.sh: no path in $out/estimate.txt" >&2
  exit 1
fi

# Worst paths, one line for each pair of start and end registers, with bit
# indices and pin names dropped
paths=$(awk '
  function register(name) {
    sub(/,$/, "", name)
    sub(/\/[A-Za-z0-9_]+$/, "", name)
    sub(/\$_.*$/, "", name)
    gsub(/\[[0-9]+\]$/, "", name)
    return name
  }
  $1 == "Endpoint" { finish = register($2); slack = $4; next }
  $1 == "Startpoint" && finish != "" {
    key = register($2) " -> " finish
    if (!(key in seen) && shown < 12) { seen[key] = 1; shown++; print "path", slack, key }
    finish = ""
  }' "$out/paths.txt" 2>/dev/null || true)
if [ -z "$paths" ]; then
  echo "synth.sh: no paths in $out/paths.txt" >&2
  exit 1
fi

grep -E '^(cells|registers|area) ' "$out/results.txt" || true
# Peak resident memory of the run, which must fit the machine that runs it
memory=$(awk '$1 == "peak" && $2 == "memory" { print $3 }' "$out/results.txt")
if ! [[ $memory =~ ^[0-9]+$ ]]; then
  echo "synth.sh: no peak memory in $out/results.txt" >&2
  exit 1
fi
echo "memory $memory MB"
awk '$1 == "macro" { print "macros", $2, $3 }' "$out/macros.txt"
echo "$paths"
echo "estimate $estimate"
echo "WNS $worst"
