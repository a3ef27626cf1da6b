#!/usr/bin/env bash
# Usage: dv/run_one.sh SIMULATOR LIST TOP SEED RUN_DIR TIME_LIMIT
# Builds and runs one test through the make targets run-build and run-sim and prints one
# word: PASS, FAIL, BUILD (no build), TIMEOUT or CRASH. SIMULATOR is SIM or VERILATOR.
# TREE names the source tree that the file lists take as CF_ROOT (the project by default).
# TEST_NAME reaches the testbench as +test=NAME, for benches that hold several tests.
set -uo pipefail

simulator=$1
list=$2
top=$3
seed=$4
run_dir=$5
time_limit=$6
root=$(cd "$(dirname "$0")/.." && pwd)
tree=${TREE:-$root}

rm -rf "$run_dir"
mkdir -p "$run_dir"
run_dir=$(cd "$run_dir" && pwd)
[[ $list == /* ]] || list=$PWD/$list

step() {
  timeout --kill-after=10 "$time_limit" \
    env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${MAKE:-make}" -s --no-print-directory -C "$root" \
    "$1" CF_ROOT="$tree" SIMULATOR="$simulator" LIST="$list" TOP="$top" SEED="$seed" \
    RUN_DIR="$run_dir" TEST="${TEST_NAME:-}"
}

if [[ ! -f $list ]]; then
  echo "file list $list is missing" > "$run_dir/build.log"
  echo BUILD
  exit 0
fi

step run-build > "$run_dir/build.log" 2>&1
status=$?
if ((status == 124 || status == 137)); then
  echo TIMEOUT
  exit 0
elif ((status != 0)); then
  echo BUILD
  exit 0
fi

step run-sim > "$run_dir/run.log" 2>&1
status=$?
if ((status == 124 || status == 137)); then
  echo TIMEOUT
elif grep -Eq 'Error (1[2-9][0-9]|2[0-5][0-9])$' "$run_dir/run.log"; then
  echo CRASH
elif ((status == 0)) && grep -q '^TEST PASSED' "$run_dir/run.log"; then
  echo PASS
else
  echo FAIL
fi
