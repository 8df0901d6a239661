#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh
# Runs a gate-level testbench on a netlist in poppy
# =============================================================================
#
# usage: gate_sim.sh TOP NETLIST OUTDIR SOURCE..
#
# SOURCE is a source or a file list of defines, include folders and sources,
# with paths from the repository root. OUTDIR may already hold the vectors of
# a test, which the testbench reads there.
# The netlist runs four-state from unknown values with the ASAP7 platform's
# cell models, without their timing, and with the project's model of the
# register-file macro. The run passes on exit 0, the line TEST PASSED and no
# error line in sim.log.

set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 TOP NETLIST OUTDIR SOURCE.." >&2
  exit 2
fi

top=$1
netlist=$(realpath "$2")
out=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd -P)
models=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
threads=${JK_SIM_THREADS:-1}

mkdir -p "$out"
out=$(cd "$out" && pwd -P)
rm -f "$out/sim.log" "$out/status.txt"

{
  echo "+incdir+$root/rtl/include"
  for model in "$models"/*_RVT_*.v "$models/empty.v"; do
    echo "-v $model"
  done
  echo "$root/rtl/jk_rf_128x64.v"
  echo "$netlist"
  # A file list names paths from the repository root, like the test lists
  for source in "$@"; do
    case $source in
      *.f)
        sed -e 's#//.*##' -e '/^[[:space:]]*$/d' "$root/$source" |
          while read -r word; do
            case $word in
              +incdir+*) echo "+incdir+$root/${word#+incdir+}" ;;
              +define+*) echo "$word" ;;
              *) echo "$root/$word" ;;
            esac
          done
        ;;
      *) echo "$root/$source" ;;
    esac
  done
} > "$out/files.f"

cd "$out"
rm -f status.txt
status=0
begin=$(date +%s)
rm -f time.txt
/usr/bin/time -f '%U %S' -o time.txt \
  poppy sim -f files.f --top "$top" --seed 1 -nospecify --timescale 1ns/10ps \
  --threads "$threads" --build-threads "$threads" \
  --status status.txt --status-ended > sim.log 2>&1 || status=$?
seconds="$(($(date +%s) - begin)) s, $(awk 'END { printf "%.0f", $1 + $2 }' time.txt 2>/dev/null) s of processor time"

read -r outcome errors < status.txt 2>/dev/null || outcome=missing
if [ "$status" -eq 0 ] && [ "$outcome" = ran ] && [ "${errors:-x}" = 0 ] &&
  grep -q '^TEST PASSED' sim.log && ! grep -qE '^(ERROR|FATAL)' sim.log; then
  echo "gate-level $top passed in $seconds: $(grep -v '^TEST PASSED' sim.log | grep -m1 -E 'control outputs|frames checked' || true)"
  exit 0
fi
grep -E '^(ERROR|FATAL)' sim.log | head -n 10
echo "gate-level $top FAILED in $seconds (poppy exit $status, status '$outcome ${errors:-}', log in $out/sim.log)"
exit 1
