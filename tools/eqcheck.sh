#!/usr/bin/env bash
# Usage: tools/eqcheck.sh TOP SYNTHDIR RUNDIR [ROUTED]
# Proves the netlist that tools/synth.tcl wrote in SYNTHDIR equal to its RTL, one unit of
# EQCHECK_UNITS at a time, and the top as the wiring of the units. SYNTHDIR holds TOP.v (flat),
# TOP.units.v (units kept), TOP.units_rtl.v (the linked RTL with the same units) and stages/.
# A routed netlist ROUTED is proved against TOP.v register by register. Liberty files come
# from EQCHECK_LIBS, standard cells first. Each job gets EQCHECK_THREADS threads, a wall-clock
# budget of EQCHECK_WALL seconds and a memory budget of EQCHECK_RSS GB, and EQCHECK_PARALLEL
# jobs run at a time. Only exit 0 of every job passes.
set -euo pipefail

if [[ $# -ne 3 && $# -ne 4 ]]; then
  echo "usage: tools/eqcheck.sh TOP SYNTHDIR RUNDIR [ROUTED]" >&2
  exit 2
fi
top=$1
synth_dir=$2
run_dir=$3
routed=${4:-}
tools_dir=$(dirname "$(realpath "$0")")

for name in EQCHECK_UNITS EQCHECK_LIBS EQCHECK_WALL EQCHECK_RSS EQCHECK_THREADS EQCHECK_PARALLEL; do
  if [[ -z ${!name:-} ]]; then
    echo "eqcheck: $name is not set" >&2
    exit 2
  fi
done
for tool in gatesyn eqcheck python3; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool is not on PATH" >&2; exit 2; }
done
flat=$synth_dir/$top.v
hierarchical=$synth_dir/$top.units.v
units_rtl=$synth_dir/$top.units_rtl.v
stages=$synth_dir/stages
for file in "$flat" "$hierarchical" "$units_rtl" ${routed:+"$routed"}; do
  [[ -f $file ]] || { echo "eqcheck: $file is missing" >&2; exit 2; }
done
[[ -d $stages ]] || { echo "eqcheck: $stages is missing" >&2; exit 2; }

# RUN FOLDER
# eqcheck refuses inputs in its own folder and paths through symbolic links, so each job runs
# in a real folder with its inputs one folder below.
rm -rf "$run_dir"
mkdir -p "$run_dir"
run_dir=$(realpath "$run_dir")

lib_options=()
lib_list=()
for lib in $EQCHECK_LIBS; do
  lib_options+=(--lib "$lib")
  lib_list+=("'$lib'")
done
libraries=$(IFS=,; echo "${lib_list[*]}")

budgets="threads: $EQCHECK_THREADS
budget_wall_s: $EQCHECK_WALL
budget_rss_gb: $EQCHECK_RSS
report_json: 'report.json'
log_file: 'eqcheck.log'"

# UNIT JOBS
# One job for the top and one for each unit. A job keeps its unit and the units above it, and
# every other unit is a black box on both sides, compared at its pins. The reference comes
# from the linked RTL, in which the units have lost their type parameters.
# The control rule is off. The kit's only flip-flop with an asynchronous reset (DFFASRHQNx1)
# stores the complement of its data, so each register pairs with the reference only as a
# complement, and the rule wants a partner of the same polarity for the reset synchronizer
# that drives the clears. It stops with "control-hazard ... has no partner of its own" on
# every netlist of the kit. For a routed netlist the paired job below keeps the rule.
plan=$(python3 "$tools_dir/eqcheck_units.py" plan "$hierarchical" "$top" $EQCHECK_UNITS) \
  || { echo "eqcheck: the units of $hierarchical cannot be read"; exit 1; }

jobs=()
while read -r unit ancestors boxes; do
  job_dir=$run_dir/$unit
  mkdir -p "$job_dir/in"
  box_options=()
  [[ -n $boxes ]] && box_options=(--blackbox "$boxes")
  gatesyn ref --top "$top" "${lib_options[@]}" "${box_options[@]}" -o "$job_dir/in/ref.v" \
    --findings "$job_dir/in/findings.txt" "$units_rtl" > "$job_dir/ref.log" 2>&1 \
    || { cat "$job_dir/ref.log"; echo "eqcheck: the reference of $unit was not written"; exit 1; }
  # shellcheck disable=SC2086
  python3 "$tools_dir/eqcheck_units.py" write "$hierarchical" "$job_dir/in/net.v" $boxes
  cp -rl "$(realpath "$stages")" "$job_dir/in/stages" 2> /dev/null || cp -r "$stages" "$job_dir/in/stages"
  cat > "$job_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 4
control_rule: off
hints: ['in/stages']
$budgets
JOB
  [[ $ancestors == - ]] && ancestors=none
  echo "$unit: units above it ${ancestors//,/ }, black boxes ${boxes:-none}" > "$job_dir/scope.txt"
  jobs+=("$unit")
done <<< "$plan"

# FLAT AGAINST HIERARCHICAL
# The flat netlist, which the layout reads, is the same run written without its hierarchy,
# so the two pair register by register.
mkdir -p "$run_dir/flat/in"
cp "$hierarchical" "$run_dir/flat/in/golden.v"
cp "$flat" "$run_dir/flat/in/net.v"
cat > "$run_dir/flat/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: strict
registers: paired
clock: ['clk_i']
$budgets
JOB
jobs+=(flat)

# ROUTED AGAINST SYNTHESIZED
# The layout adds and sizes buffers but keeps every register and its name, so the two
# netlists pair one to one. With the same cells on both sides, polarity: either and plain
# controls are allowed, and the control rule then holds: clocks pass buffers alone and every
# clear comes from the reset input or the end of the synchronizer.
if [[ -n $routed ]]; then
  mkdir -p "$run_dir/routed/in"
  cp "$flat" "$run_dir/routed/in/golden.v"
  cp "$routed" "$run_dir/routed/in/net.v"
  cat > "$run_dir/routed/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: strict
registers: paired
polarity: either
controls: plain
clock: ['clk_i']
$budgets
JOB
  jobs+=(routed)
fi

# PROOFS
# Runs one job and writes its line of the summary. The verdict, time and peak memory come
# from the job's report, and a job without a report fails.
prove() {
  local job=$1 job_dir=$run_dir/$1 status=0 start seconds
  start=$(date +%s)
  (cd "$job_dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  seconds=$(($(date +%s) - start))
  python3 "$tools_dir/eqcheck_units.py" summary "$job" "$status" "$seconds" \
    "$job_dir/report.json" > "$job_dir/summary.txt"
}
export -f prove
export run_dir tools_dir

echo "eqcheck: ${#jobs[@]} jobs of $top, $EQCHECK_PARALLEL at a time, log in $run_dir"
printf '%s\n' "${jobs[@]}" | xargs -P "$EQCHECK_PARALLEL" -I{} bash -c 'prove {}' || true

# SUMMARY
failed=0
{
  printf '%-20s %-14s %6s %10s %8s  %s\n' job verdict exit wall_s peak_mb note
  for job in "${jobs[@]}"; do
    if [[ -s $run_dir/$job/summary.txt ]]; then
      cat "$run_dir/$job/summary.txt"
    else
      printf '%-20s %-14s %6s %10s %8s  %s\n' "$job" none - - - "the job left no summary"
    fi
  done
} > "$run_dir/summary.txt"
cat "$run_dir/summary.txt"
for job in "${jobs[@]}"; do
  if ! grep -q "^$job  *EQUIVALENT  *0 " "$run_dir/$job/summary.txt" 2> /dev/null; then
    echo "eqcheck: job $job of $top is not proved, see $run_dir/$job/run.log"
    failed=1
  fi
done
if [[ $failed -eq 0 ]]; then
  echo "eqcheck: every job of $top proved"
fi
exit $failed
