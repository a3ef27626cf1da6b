#!/usr/bin/env bash
# Usage: dv/formal/run.sh OUT_DIR [JOB...]
# Runs the proofs of jobs.tsv (all, or the named jobs) with SymbiYosys, one folder each under
# OUT_DIR, and prints every property with its result, engine, depth and run time. Any result
# other than a pass fails the run.
set -uo pipefail

out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
shift
here=$(cd "$(dirname "$0")" && pwd)
time_limit=${FORMAL_TIMEOUT:-3600}

command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
command -v yosys > /dev/null || { echo "formal: yosys is not on PATH"; exit 1; }

rows() {
  grep -v -e '^#' -e '^job'$'\t' -e '^[[:space:]]*$' "$here/jobs.tsv"
}

failed=0
ran=0
printf '%-28s %-12s %-8s %-16s %-40s %s\n' property job result engine depth seconds
while IFS=$'\t' read -r job sby_file task properties depth; do
  if (($# > 0)) && ! printf '%s\n' "$@" | grep -qx "$job"; then
    continue
  fi
  ran=$((ran + 1))
  work=$out_dir/$job
  rm -rf "$work"
  start=$(date +%s)
  [[ $task == - ]] && task=
  (cd "$here" && timeout "$time_limit" sby -f "$sby_file" -d "$work" $task > /dev/null 2>&1)
  status=$?
  seconds=$(($(date +%s) - start))
  log=$work/logfile.txt
  engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) \(returned\|did not\).*/\1/p' "$log" 2> /dev/null | head -n 1)
  result=ERROR
  if ((status == 124)); then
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
    if [[ $result == FAIL ]]; then
      step=$(sed -n "s/.*failed assertion [^ ]*\.$property at .* step \([0-9]*\).*/\1/p" "$log" | head -n 1)
      if [[ -n $step ]]; then
        shown_depth="counterexample at step $step"
      else
        shown=UNDECIDED
        shown_depth="checked only below the failing step"
      fi
    fi
    [[ $shown == PASS ]] || failed=$((failed + 1))
    printf '%-28s %-12s %-8s %-16s %-40s %s\n' "$property" "$job" "$shown" "${engine:-none}" \
      "$shown_depth" "$seconds"
  done
done < <(rows)

if ((ran == 0)); then
  echo "formal: no job ran"
  exit 1
fi
if ((failed > 0)); then
  echo "formal: $failed properties not proved, logs in $out_dir"
  exit 1
fi
echo "formal: every property proved"
