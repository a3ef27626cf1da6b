#!/usr/bin/env bash
# Usage: tools/eqcheck.sh TOP FILELIST NETLIST STAGES RUNDIR [SYNTHESIZED]
# Proves NETLIST equal to the RTL of FILELIST with eqcheck. For a routed NETLIST, SYNTHESIZED
# names the netlist that went into the layout. The proof then takes two jobs: the routed
# netlist against the synthesized one, register by register with the control rule on, and
# the synthesized netlist against the RTL. Liberty files come from EQCHECK_LIBS, standard
# cells first, the wall-clock budget from EQCHECK_WALL, the memory budget in GB from
# EQCHECK_RSS and the thread count from EQCHECK_THREADS.
set -euo pipefail

if [[ $# -ne 5 && $# -ne 6 ]]; then
  echo "usage: tools/eqcheck.sh TOP FILELIST NETLIST STAGES RUNDIR [SYNTHESIZED]" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
run_dir=$5
synthesized=${6:-}

for name in EQCHECK_LIBS EQCHECK_WALL EQCHECK_RSS EQCHECK_THREADS; do
  if [[ -z ${!name:-} ]]; then
    echo "eqcheck: $name is not set" >&2
    exit 2
  fi
done
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool is not on PATH" >&2; exit 2; }
done
[[ -f $netlist ]] || { echo "eqcheck: $netlist is missing" >&2; exit 2; }
[[ -d $stages ]] || { echo "eqcheck: $stages is missing" >&2; exit 2; }
if [[ -n $synthesized && ! -f $synthesized ]]; then
  echo "eqcheck: $synthesized is missing" >&2
  exit 2
fi

# INPUTS
# eqcheck refuses inputs in its own folder and paths through symbolic links, so the inputs
# go one folder below a real run folder.
rm -rf "$run_dir"
mkdir -p "$run_dir/rtl/in"
run_dir=$(realpath "$run_dir")

# The synthesis stages lead to the synthesized netlist. Climbing them to the routed netlist
# used up the ladder's share of a one-hour budget in 14 minutes, and the layout changes
# nothing but buffers and cell sizes, which the paired job proves.
cp "${synthesized:-$netlist}" "$run_dir/rtl/in/net.v"
cp -r "$stages" "$run_dir/rtl/in/stages"

lib_options=()
lib_list=()
for lib in $EQCHECK_LIBS; do
  lib_options+=(--lib "$lib")
  lib_list+=("'$lib'")
done
libraries=$(IFS=,; echo "${lib_list[*]}")

# Runs the job file of folder $1 and passes on exit 0 alone.
prove() {
  local job_dir=$1 what=$2 start seconds status=0
  start=$(date +%s)
  (cd "$job_dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  seconds=$(($(date +%s) - start))
  tail -n 3 "$job_dir/run.log"
  if [[ $status -ne 0 ]]; then
    echo "eqcheck: $what is not proved (exit $status after $seconds s), see $job_dir/report.json"
    return 1
  fi
  echo "eqcheck: $what proved in $seconds s"
}

# REFERENCE
gatesyn ref --top "$top" "${lib_options[@]}" -o "$run_dir/rtl/in/ref.v" \
  --findings "$run_dir/rtl/in/findings.txt" -F "$file_list" > "$run_dir/rtl/ref.log" 2>&1 \
  || { cat "$run_dir/rtl/ref.log"; echo "eqcheck: the reference of $top was not written"; exit 1; }

# AGAINST THE RTL
# The control rule is off. The kit's only flip-flop with an asynchronous reset
# (DFFASRHQNx1) stores the complement of its data, so each register pairs with the
# reference only as a complement, and the rule wants a partner of the same polarity for the
# reset synchronizer that drives the clears. It stops with "control-hazard ... has no
# partner of its own" on every netlist of the kit, even on a two-flop synchronizer alone.
# For a routed netlist the paired job below keeps the rule. The reset is named, because
# without it the search found no relation between the registers of a 64-set netlist.
cat > "$run_dir/rtl/job.yaml" <<JOB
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
threads: $EQCHECK_THREADS
budget_wall_s: $EQCHECK_WALL
budget_rss_gb: $EQCHECK_RSS
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# ROUTED AGAINST SYNTHESIZED
# The layout adds and sizes buffers but keeps every register and its name, so the two
# netlists pair one to one. With the same cells on both sides, polarity: either and plain
# controls are allowed, and the control rule then holds: clocks pass buffers alone and every
# clear comes from the reset input or the end of the synchronizer.
if [[ -n $synthesized ]]; then
  mkdir -p "$run_dir/controls/in"
  cp "$synthesized" "$run_dir/controls/in/golden.v"
  cp "$netlist" "$run_dir/controls/in/net.v"
  cat > "$run_dir/controls/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: strict
registers: paired
polarity: either
controls: plain
clock: ['clk_i']
threads: $EQCHECK_THREADS
budget_wall_s: $EQCHECK_WALL
budget_rss_gb: $EQCHECK_RSS
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
fi

# PROOFS
failed=0
if [[ -n $synthesized ]]; then
  prove "$run_dir/controls" "routed $top against its synthesized netlist, controls plain" \
    || failed=1
  prove "$run_dir/rtl" "synthesized $top against its RTL" || failed=1
else
  prove "$run_dir/rtl" "$top against its RTL" || failed=1
fi
exit $failed
