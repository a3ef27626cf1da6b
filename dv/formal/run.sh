#!/usr/bin/env bash
# Usage: dv/formal/run.sh OUT_DIR [JOB...]
# Runs the proofs of jobs.tsv (all, or the named jobs) with SymbiYosys, FORMAL_JOBS at a
# time, one folder each under OUT_DIR, and prints every property with its result, engine,
# depth and run time as its job ends. Any result other than a pass fails the run.
set -uo pipefail

out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
shift
here=$(cd "$(dirname "$0")" && pwd)
time_limit=${FORMAL_TIMEOUT:-1200}
slots=${FORMAL_JOBS:-$(nproc)}

for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool is not on PATH"; exit 1; }
done
[[ $(yosys -p 'help read_slang' 2>&1) == *'read_slang [options]'* ]] ||
  { echo "formal: yosys has no read_slang front end"; exit 1; }
[[ $slots =~ ^[1-9][0-9]*$ ]] || { echo "formal: FORMAL_JOBS must be a positive count"; exit 1; }
[[ $time_limit =~ ^[1-9][0-9]*$ ]] || { echo "formal: FORMAL_TIMEOUT must be seconds"; exit 1; }

rows() {
  grep -v -e '^#' -e '^job'$'\t' -e '^[[:space:]]*$' "$here/jobs.tsv"
}

for job in "$@"; do
  rows | cut -f 1 | grep -qx "$job" || { echo "formal: no job $job in jobs.tsv"; exit 1; }
done

# ONE JOB
# Writes the job's report lines to its folder and prints them in one piece, so that lines
# of jobs ending together do not interleave.
run_job() {
  local job=$1 sby_file=$2 task=$3 properties=$4 depth=$5
  local work=$out_dir/$job
  local log=$work/logfile.txt
  local start status seconds engine result property shown shown_depth step report=
  local failed=0

  start=$(date +%s)
  [[ $task == - ]] && task=
  (cd "$here" && timeout -k 30 "$time_limit" sby -f "$sby_file" -d "$work" $task > /dev/null 2>&1)
  status=$?
  seconds=$(($(date +%s) - start))

  engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) \(returned\|did not\).*/\1/p' "$log" 2> /dev/null |
    head -n 1)
  result=ERROR
  if ((status == 124 || status == 137)); then
    result=TIMEOUT
  elif grep -q 'DONE (PASS, rc=0)' "$log" 2> /dev/null; then
    result=PASS
  elif grep -q 'DONE (FAIL' "$log" 2> /dev/null; then
    result=FAIL
  elif grep -q 'DONE (UNKNOWN' "$log" 2> /dev/null; then
    result=UNDECIDED
  fi

  for property in ${properties//,/ }; do
    shown=$result
    shown_depth=$depth
    case $result in
      TIMEOUT) shown_depth="stopped at the time-out" ;;
      UNDECIDED) shown_depth="not decided" ;;
      ERROR) shown_depth="no result, see logfile.txt" ;;
    esac
    if [[ $result == FAIL ]]; then
      step=$(sed -n "s/.*failed assertion [^ ]*\.$property at .* step \([0-9]*\).*/\1/p" "$log" |
        head -n 1)
      if [[ -n $step ]]; then
        shown_depth="counterexample at step $step"
      else
        shown=UNDECIDED
        shown_depth="checked only below the failing step"
      fi
    fi
    [[ $shown == PASS ]] || failed=$((failed + 1))
    report+=$(printf '%-28s %-22s %-9s %-16s %-48s %s' "$property" "$job" "$shown" \
      "${engine:-none}" "$shown_depth" "$seconds")$'\n'
  done

  echo "$failed" > "$work.failed"
  printf '%s' "$report"
}

# ALL JOBS
start=$(date +%s)
ran=0
declare -a names=()
printf '%-28s %-22s %-9s %-16s %-48s %s\n' property job result engine depth seconds
while IFS=$'\t' read -r job sby_file task properties depth; do
  if (($# > 0)) && ! printf '%s\n' "$@" | grep -qx "$job"; then
    continue
  fi
  ran=$((ran + 1))
  names+=("$job")
  rm -rf "$out_dir/$job" "$out_dir/$job.failed"
  while (($(jobs -rp | wc -l) >= slots)); do
    wait -n
  done
  run_job "$job" "$sby_file" "$task" "$properties" "$depth" < /dev/null &
done < <(rows)
wait

if ((ran == 0)); then
  echo "formal: no job ran"
  exit 1
fi

# A job that left no count did not finish its report, which counts as a failure.
failed=0
for job in "${names[@]}"; do
  if [[ -s $out_dir/$job.failed ]]; then
    failed=$((failed + $(cat "$out_dir/$job.failed")))
  else
    echo "formal: job $job left no result"
    failed=$((failed + 1))
  fi
done

seconds=$(($(date +%s) - start))
if ((failed > 0)); then
  echo "formal: $failed properties not proved in $seconds s ($slots jobs at a time), logs in $out_dir"
  exit 1
fi
echo "formal: every property proved in $seconds s ($slots jobs at a time)"
