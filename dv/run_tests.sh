#!/usr/bin/env bash
# Usage: dv/run_tests.sh TEST_LIST OUT_DIR
# Runs every test of the list in both simulators, JOBS at a time, and ends with the line
# "test: N passed, N failed, N skipped". Known failures are run and reported but fail
# nothing. Testbenches named in simulator_only.list beside the test list skip Verilator.
set -euo pipefail

test_list=$1
out_dir=$2
jobs=${JOBS:-$(nproc)}
time_limit=${TEST_TIMEOUT:-900}
here=$(cd "$(dirname "$0")" && pwd)

if [[ ! -f $test_list ]]; then
  echo "test: $test_list is missing"
  echo "test: 0 passed, 1 failed"
  exit 1
fi

mkdir -p "$out_dir"
declare -A sim_only=()
sim_only_list=$(dirname "$test_list")/simulator_only.list
if [[ -f $sim_only_list ]]; then
  while read -r top reason; do
    [[ -z ${top:-} || $top == \#* ]] && continue
    sim_only[$top]=$reason
  done < "$sim_only_list"
fi
skip_file=$out_dir/skipped.log
: > "$skip_file"
jobs_file=$out_dir/jobs.txt
: > "$jobs_file"
declare -A seen=()
bad_lines=0

# One job per test and simulator
while read -r name list top seed reason; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  if [[ -z ${seed:-} || ! $seed =~ ^[0-9]+$ || -n ${seen[$name]:-} ]]; then
    echo "FAIL  $name  (bad or repeated line in $test_list)"
    bad_lines=$((bad_lines + 1))
    continue
  fi
  seen[$name]=1
  for simulator in SIM VERILATOR; do
    if [[ $simulator == VERILATOR && -n ${sim_only[$top]:-} ]]; then
      echo "SKIP   $name  verilator  (${sim_only[$top]})" >> "$skip_file"
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$simulator" "$list" "$top" "$seed" "${reason:-}" \
      >> "$jobs_file"
  done
done < "$test_list"

run_job() {
  IFS=$'\t' read -r name simulator list top seed reason <<< "$1"
  run_dir=$out_dir/$name.${simulator,,}
  result=$(TEST_NAME=$name "$here/run_one.sh" "$simulator" "$list" "$top" "$seed" "$run_dir" "$time_limit")
  echo "$result" > "$run_dir/result"
}
export -f run_job
export out_dir here time_limit

tr '\n' '\0' < "$jobs_file" | xargs -0 -r -P "$jobs" -I{} bash -c 'run_job "$1"' _ {}

# Results in list order
while IFS=$'\t' read -r name simulator list top seed reason; do
  label=${simulator,,}
  [[ $label == sim ]] && label=simulator
  run_dir=$out_dir/$name.${simulator,,}
  result=$(cat "$run_dir/result" 2> /dev/null || echo CRASH)
  if [[ $result == PASS ]]; then
    [[ -n $reason ]] && note="  (listed as known failure: $reason)" || note=""
    echo "PASS   $name  $label$note"
  elif [[ -n $reason ]]; then
    echo "KNOWN  $name  $label  $result  ($reason)"
  else
    echo "FAIL   $name  $label  $result  (logs in $run_dir)"
  fi
done < "$jobs_file" | tee "$out_dir/summary.log"

passed=$(grep -c '^PASS' "$out_dir/summary.log" || true)
failed=$(($(grep -c '^FAIL' "$out_dir/summary.log" || true) + bad_lines))
known=$(grep -c '^KNOWN' "$out_dir/summary.log" || true)
skipped=$(grep -c '^SKIP' "$skip_file" || true)
if ((skipped > 0)); then
  cat "$skip_file"
fi
if ((known > 0)); then
  echo "test: $known known failures"
fi
echo "test: $passed passed, $failed failed, $skipped skipped"
((failed == 0))
