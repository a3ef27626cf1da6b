#!/usr/bin/env bash
# Usage: tools/eqcheck.sh TOP FILELIST NETLIST STAGES RUNDIR
# Proves NETLIST equal to the RTL of FILELIST with eqcheck. Liberty files come from
# EQCHECK_LIBS, standard cells first, the wall-clock budget from EQCHECK_WALL, the memory
# budget in GB from EQCHECK_RSS and the thread count from EQCHECK_THREADS.
set -euo pipefail

if [[ $# -ne 5 ]]; then
  echo "usage: tools/eqcheck.sh TOP FILELIST NETLIST STAGES RUNDIR" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
run_dir=$5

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

# INPUTS
# eqcheck refuses inputs in its own folder and paths through symbolic links, so the inputs
# go one folder below a real run folder.
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$netlist" "$run_dir/in/net.v"
cp -r "$stages" "$run_dir/in/stages"

lib_options=()
lib_list=()
for lib in $EQCHECK_LIBS; do
  lib_options+=(--lib "$lib")
  lib_list+=("'$lib'")
done

# REFERENCE
gatesyn ref --top "$top" "${lib_options[@]}" -o "$run_dir/in/ref.v" \
  --findings "$run_dir/in/findings.txt" -F "$file_list" > "$run_dir/ref.log" 2>&1 \
  || { cat "$run_dir/ref.log"; echo "eqcheck: the reference of $top was not written"; exit 1; }

# JOB
cat > "$run_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${lib_list[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $EQCHECK_THREADS
budget_wall_s: $EQCHECK_WALL
budget_rss_gb: $EQCHECK_RSS
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# PROOF
cd "$run_dir"
start=$(date +%s)
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
seconds=$(($(date +%s) - start))
tail -n 5 run.log
if [[ $status -ne 0 ]]; then
  echo "eqcheck: $top is not proved equal (exit $status after $seconds s), see $run_dir/report.json"
  exit 1
fi
echo "eqcheck: $top proved equal to its RTL in $seconds s"
