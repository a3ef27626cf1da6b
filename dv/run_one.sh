#!/usr/bin/env bash
# Usage: dv/run_one.sh SIMULATOR LIST TOP SEED RUN_DIR TIME_LIMIT
#        dv/run_one.sh --build SIMULATOR LIST TOP BUILT_DIR TIME_LIMIT
# The first form builds and runs one test through the make targets run-build and run-sim and
# prints one word: PASS, FAIL, BUILD (no build), TIMEOUT or CRASH. When BUILT_DIR is set, the
# test runs from the build already made there by the second form, which prints OK or the
# word of its failure and leaves that word in BUILT_DIR/result.
# SIMULATOR is SIM (four states), SIM2 (the slice from a random two-state start, which builds
# as SIM) or VERILATOR. DUT names the module that SIM2 starts from random state.
# TREE names the source tree that the file lists take as CF_ROOT (the project by default).
# TEST_NAME reaches the testbench as +test=NAME, for benches that hold several tests.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
tree=${TREE:-$root}

step() {
  local target=$1
  timeout --kill-after=10 "$time_limit" \
    env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${MAKE:-make}" -s --no-print-directory -C "$root" \
    "$target" CF_ROOT="$tree" SIMULATOR="$simulator" LIST="$list" TOP="$top" SEED="$seed" \
    RUN_DIR="$run_dir" BUILT_DIR="$built_dir" TEST="${TEST_NAME:-}" DUT="${DUT:-}"
}

verdict() {
  local status=$1
  if ((status == 124 || status == 137)); then
    echo TIMEOUT
  elif ((status != 0)); then
    echo BUILD
  else
    echo OK
  fi
}

# BUILD ONLY
if [[ ${1:-} == --build ]]; then
  simulator=$2
  list=$3
  top=$4
  built_dir=$5
  time_limit=$6
  seed=1
  rm -rf "$built_dir"
  mkdir -p "$built_dir"
  built_dir=$(cd "$built_dir" && pwd)
  run_dir=$built_dir
  [[ $list == /* ]] || list=$PWD/$list
  if [[ ! -f $list ]]; then
    echo "file list $list is missing" > "$built_dir/build.log"
    result=BUILD
  else
    TIMEFORMAT='build took %0R s (%0U s user, %0S s system)'
    { time step run-build > "$built_dir/build.log" 2>&1; } 2> "$built_dir/time.log"
    result=$(verdict $?)
  fi
  echo "$result" > "$built_dir/result"
  echo "$result"
  exit 0
fi

simulator=$1
list=$2
top=$3
seed=$4
run_dir=$5
time_limit=$6
built_dir=${BUILT_DIR:-}

rm -rf "$run_dir"
mkdir -p "$run_dir"
run_dir=$(cd "$run_dir" && pwd)
[[ $list == /* ]] || list=$PWD/$list

# SHARED OR OWN BUILD
if [[ -n $built_dir ]]; then
  built_dir=$(cd "$built_dir" 2> /dev/null && pwd) || built_dir=$BUILT_DIR
  result=$(cat "$built_dir/result" 2> /dev/null || echo BUILD)
  echo "build in $built_dir: $result" > "$run_dir/build.log"
  if [[ $result != OK ]]; then
    echo "$result"
    exit 0
  fi
else
  built_dir=$run_dir
  if [[ ! -f $list ]]; then
    echo "file list $list is missing" > "$run_dir/build.log"
    echo BUILD
    exit 0
  fi
  step run-build > "$run_dir/build.log" 2>&1
  result=$(verdict $?)
  if [[ $result != OK ]]; then
    echo "$result"
    exit 0
  fi
fi

# RUN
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
