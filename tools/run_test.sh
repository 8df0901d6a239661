#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Compile and run one testbench in poppy
# =============================================================================
#
# usage: run_test.sh [--random-init MODULE] TOP FILELIST WORKDIR [SEED]
#        run_test.sh --check
#
# Runs in WORKDIR and leaves sim.log and status.txt there. With --random-init
# every instance of MODULE starts from a random two-state value drawn from
# SEED. With JK_SIM_CACHE set, compiled designs are kept in that folder and
# reused by every later run of the same sources and options. Exit codes:
# 0 the run ended with no error, 1 the run failed, 3 the sources were refused,
# 4 the status file is missing or unreadable.

set -euo pipefail

# --check only tells whether the simulator is installed
if [ "${1:-}" = --check ]; then
  command -v poppy > /dev/null || { echo "run_test.sh: poppy is not on PATH" >&2; exit 1; }
  exit 0
fi

random_init=()
if [ "${1:-}" = --random-init ]; then
  [ $# -ge 2 ] || { echo "run_test.sh: --random-init needs a module" >&2; exit 2; }
  random_init=(--two-state-module "$2")
  shift 2
fi

if [ $# -lt 3 ]; then
  echo "usage: $0 [--random-init MODULE] TOP FILELIST WORKDIR [SEED]" >&2
  exit 2
fi

top=$1
filelist=$(realpath "$2")
workdir=$3
seed=${4:-1}
threads=${JK_SIM_THREADS:-1}
cache=()
if [ -n "${JK_SIM_CACHE:-}" ]; then
  mkdir -p "$JK_SIM_CACHE"
  cache=(--cache "$(realpath "$JK_SIM_CACHE")")
fi
if [ ${#random_init[@]} -gt 0 ]; then
  random_init=("--two-state=random:$seed" "${random_init[@]}")
fi

cd "$workdir"
rm -f status.txt

status=0
poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  --threads "$threads" --build-threads "$threads" "${random_init[@]}" "${cache[@]}" \
  --status status.txt --status-ended > sim.log 2>&1 || status=$?

# First status line: "refused" or "ran ERRORS"; second line: how the run ended
if [ ! -s status.txt ]; then
  echo "run_test.sh: poppy left no status file (exit $status)" >> sim.log
  exit 4
fi
read -r outcome errors < status.txt || true
case "$outcome" in
  refused)
    exit 3
    ;;
  ran)
    if [ "${errors:-x}" != 0 ]; then
      echo "ERROR: poppy counted ${errors:-no} errors (exit $status)" >> sim.log
      exit 1
    fi
    [ "$status" -eq 0 ] || exit 1
    exit 0
    ;;
  *)
    echo "run_test.sh: unreadable poppy status '$outcome'" >> sim.log
    exit 4
    ;;
esac
