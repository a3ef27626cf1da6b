#!/usr/bin/env bash
# Usage: dv/run_tests.sh TEST_LIST OUT_DIR
# Runs every test of the list in the simulator and in Verilator, JOBS at a time, and ends
# with the line "test: N passed, N failed, N skipped". Each testbench top is built once per
# simulator and all its tests run from that build. Known failures are run and reported but
# fail nothing. Beside the test list (or in dv/tests), simulator_only.list names tops and file
# lists whose tests skip Verilator and two_state.list names tops that also run with one module
# from a random two-state start.
set -euo pipefail

test_list=$1
out_dir=$2
jobs=${JOBS:-$(nproc)}
time_limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-3600}
here=$(cd "$(dirname "$0")" && pwd)

if [[ ! -f $test_list ]]; then
  echo "test: $test_list is missing"
  echo "test: 0 passed, 1 failed"
  exit 1
fi

mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
# the settings beside the test list, or the project's own for a list kept elsewhere
settings_dir=$(dirname "$test_list")
[[ -f $settings_dir/simulator_only.list || -f $settings_dir/two_state.list ]] \
  || settings_dir=$here/tests

# TOP SETTINGS
declare -A sim_only=()
if [[ -f $settings_dir/simulator_only.list ]]; then
  while read -r top reason; do
    [[ -z ${top:-} || $top == \#* ]] && continue
    sim_only[$top]=$reason
  done < "$settings_dir/simulator_only.list"
fi
declare -A two_state=()
if [[ -f $settings_dir/two_state.list ]]; then
  while read -r top module; do
    [[ -z ${top:-} || $top == \#* ]] && continue
    two_state[$top]=$module
  done < "$settings_dir/two_state.list"
fi

skip_file=$out_dir/skipped.log
: > "$skip_file"
jobs_file=$out_dir/jobs.txt
: > "$jobs_file"
declare -A seen=()
declare -A build_tests=()
declare -A build_name=()  # a top built from a second list gets a number
declare -A top_lists=()
bad_lines=0

# JOBS
# One line per test and simulator. SIM2 runs from the SIM build.
while read -r name list top seed reason; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  if [[ -z ${seed:-} || ! $seed =~ ^[0-9]+$ || -n ${seen[$name]:-} ]]; then
    echo "FAIL   $name  (bad or repeated line in $test_list)"
    bad_lines=$((bad_lines + 1))
    continue
  fi
  seen[$name]=1
  only=${sim_only[$top]:-${sim_only[$list]:-}}
  [[ $list == /* ]] || list=$PWD/$list
  if [[ -z ${build_name[$list $top]:-} ]]; then
    build_name[$list $top]=$top
    [[ -n ${top_lists[$top]:-} ]] && build_name[$list $top]=$top.$((${top_lists[$top]} + 1))
    top_lists[$top]=$((${top_lists[$top]:-0} + 1))
  fi
  simulators=(SIM)
  [[ -n ${two_state[$top]:-} ]] && simulators+=(SIM2)
  if [[ -n $only ]]; then
    echo "SKIP   $name  verilator  ($only)" >> "$skip_file"
  else
    simulators+=(VERILATOR)
  fi
  for simulator in "${simulators[@]}"; do
    # SIMULATORS="VERILATOR" limits a run to the listed simulators
    [[ -n ${SIMULATORS:-} && " $SIMULATORS " != *" $simulator "* ]] && continue
    family=${simulator/SIM2/SIM}
    build=build.${family,,}.${build_name[$list $top]}
    build_tests[$family $list $top $build]=$((${build_tests[$family $list $top $build]:-0} + 1))
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$simulator" "$list" "$top" "$seed" "$build" \
      "${reason:-}" >> "$jobs_file"
  done
done < "$test_list"

# SCHEDULE
# Builds come first, the one with most tests leading, and each run waits only for its own
# build, so that short tests run while Verilator compiles the large testbench. Runs take a
# lower priority than builds, because the simulator's runs otherwise starve the Verilator
# build of the top-level testbench, which every Verilator run waits for. A second Verilator
# build of one top waits for the first, because two builds of the top-level testbench side
# by side need more memory than the machine has.
schedule=$out_dir/schedule.mk
{
  echo "all:"
  for key in "${!build_tests[@]}"; do
    echo "${build_tests[$key]} $key"
  done | sort -rn | {
    declare -A built_before=()
    while read -r count family list top build; do
      echo "all: $build/result"
      if [[ $family == VERILATOR && -n ${built_before[$top]:-} ]]; then
        echo "$build/result: | ${built_before[$top]}/result"
      else
        echo "$build/result:"
      fi
      [[ $family == VERILATOR ]] && built_before[$top]=$build
      printf '\t@"%s/run_one.sh" --build %s "%s" %s "%s" %s > /dev/null\n' \
        "$here" "$family" "$list" "$top" "$out_dir/$build" "$build_limit"
    done
  }
  while IFS=$'\t' read -r name simulator list top seed build reason; do
    run=$name.${simulator,,}
    dut=${two_state[$top]:-}
    echo "all: $run/result"
    echo "$run/result: $build/result"
    printf '\t@result=$$(BUILT_DIR="%s" TEST_NAME=%s DUT=%s nice -n 10 "%s/run_one.sh" %s "%s" %s %s "%s" %s); echo $$result > $@\n' \
      "$out_dir/$build" "$name" "$dut" "$here" "$simulator" "$list" "$top" "$seed" \
      "$out_dir/$run" "$time_limit"
  done < "$jobs_file"
} > "$schedule"

# results of an earlier call would count as made
rm -f "$out_dir"/*/result
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${MAKE:-make}" -s -k -j "$jobs" -C "$out_dir" \
  -f "$schedule" all > "$out_dir/schedule.log" 2>&1 || true

# RESULTS
# In list order, with a word for each run that left none.
while IFS=$'\t' read -r name simulator list top seed build reason; do
  case $simulator in
    SIM) label=simulator ;;
    SIM2) label=two-state ;;
    *) label=${simulator,,} ;;
  esac
  run_dir=$out_dir/$name.${simulator,,}
  result=$(cat "$run_dir/result" 2> /dev/null || true)
  [[ -z $result ]] && result=CRASH
  if [[ $result == PASS ]]; then
    [[ -n $reason ]] && note="  (listed as known failure: $reason)" || note=""
    echo "PASS   $name  $label$note"
  elif [[ -n $reason ]]; then
    echo "KNOWN  $name  $label  $result  ($reason)"
  else
    echo "FAIL   $name  $label  $result  (logs in $run_dir)"
  fi
done < "$jobs_file" | tee "$out_dir/summary.log"

# BUILD TIMES
for build in $(cut -f6 "$jobs_file" | sort -u); do
  build_dir=$out_dir/$build
  echo "$build: $(cat "$build_dir/result" 2> /dev/null || echo CRASH)," \
    "$(cat "$build_dir/time.log" 2> /dev/null || echo 'no time')"
done > "$out_dir/builds.log"

passed=$(grep -c '^PASS' "$out_dir/summary.log" || true)
failed=$(($(grep -c '^FAIL' "$out_dir/summary.log" || true) + bad_lines))
known=$(grep -c '^KNOWN' "$out_dir/summary.log" || true)
skipped=$(grep -c '^SKIP' "$skip_file" || true)
cat "$out_dir/builds.log"
if ((skipped > 0)); then
  cat "$skip_file"
fi
if ((known > 0)); then
  echo "test: $known known failures"
fi
echo "test: $passed passed, $failed failed, $skipped skipped"
((failed == 0))
