#!/usr/bin/env bash
# Usage: dv/mutants/run.sh TABLE WAIVERS EQUIVALENT OUT_DIR
# Applies each row of TABLE to its own copy of rtl/ and dv/ under OUT_DIR and runs the row's
# test in the simulator. A row is killed when the test fails, and must never survive unless
# WAIVERS lists it with a reason. A row listed in EQUIVALENT runs its equivalence proof
# instead of the test, and only a passing proof clears it.
set -euo pipefail

table=$1
waivers=$2
equivalent=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")
out_dir=$(mkdir -p "$4" && cd "$4" && pwd)
jobs=${JOBS:-$(nproc)}
time_limit=${MUTANT_TIMEOUT:-600}
root=$(cd "$(dirname "$0")/../.." && pwd)
test_list=$root/dv/tests/tests.list
max_waivers=2

rows() {
  grep -v -e '^#' -e '^id'$'\t' -e '^[[:space:]]*$' "$1" || true
}

trim() {
  sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'
}

for file in "$table" "$waivers" "$equivalent"; do
  [[ -f $file ]] || { echo "mutants: $file is missing"; exit 1; }
done
row_count=$(rows "$table" | wc -l)
waiver_count=$(rows "$waivers" | wc -l)
if ((row_count == 0)); then
  echo "mutants: 0 rows"
  exit 0
fi
duplicates=$(rows "$table" | cut -f1 | sort | uniq -d)
if [[ -n $duplicates ]]; then
  echo "mutants: repeated row ids in $table:" $duplicates
  exit 1
fi
if ((waiver_count > max_waivers)); then
  echo "mutants: $waiver_count waivers, at most $max_waivers are allowed"
  exit 1
fi
if rows "$waivers" | awk -F'\t' 'NF < 2 || $2 == ""' | grep -q .; then
  echo "mutants: every waiver needs a reason"
  exit 1
fi
if rows "$equivalent" | awk -F'\t' 'NF < 3 || $2 == "" || $3 == ""' | grep -q .; then
  echo "mutants: every equivalent row needs a proof and a reason"
  exit 1
fi
for proof in $(rows "$equivalent" | cut -f2); do
  [[ -f $root/$proof ]] || { echo "mutants: proof $proof is missing"; exit 1; }
done
rm -rf "${out_dir:?}"/*

# TEST OF EACH ROW
# Each row gets its own copy, and CF_ROOT points the file lists at it.
copy_tree() {
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$1/"
  [[ -d $root/include ]] && cp -r "$root/include" "$1/"
  return 0
}

run_test() {
  local name=$1 copy=$2 run_dir=$3
  local line
  line=$(awk -v name="$name" '$1 == name && $0 !~ /^#/' "$test_list")
  if [[ -z $line ]]; then
    echo NOTEST
    return
  fi
  read -r _ list top seed _ <<< "$line"
  TREE=$copy TEST_NAME=$name "$root/dv/run_one.sh" SIM "$copy/$list" "$top" "$seed" "$run_dir" "$time_limit"
}

run_row() {
  local id file line old new test
  IFS=$'\t' read -r id file line old new test <<< "$1"
  local dir=$out_dir/$id
  copy_tree "$dir/src"

  local target=$dir/src/$file
  local current
  current=$(sed -n "${line}p" "$target" 2> /dev/null | trim)
  if [[ ! -f $target || $current != "$(trim <<< "$old")" ]]; then
    echo stale > "$dir/result"
    return
  fi
  number=$line text=$new awk '
    NR == ENVIRON["number"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["text"]; next }
    { print }' "$target" > "$target.new"
  mv "$target.new" "$target"
  if cmp -s "$target" "$root/$file"; then
    echo unchanged > "$dir/result"
    return
  fi

  local proof
  proof=$(rows "$equivalent" | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
  if [[ -n $proof ]]; then
    run_proof "$file" "$proof" "$dir" > "$dir/result"
    return
  fi

  case $(run_test "$test" "$dir/src" "$dir/run") in
    PASS) echo survived ;;
    FAIL) echo killed ;;
    BUILD) echo "build error" ;;
    TIMEOUT) echo "time-out" ;;
    NOTEST) echo "no such test" ;;
    *) echo crashed ;;
  esac > "$dir/result"
}

# EQUIVALENCE PROOF OF A ROW
# The proof reads the original file and the mutated one, renamed with a _mutant suffix and
# placed beside the proof in the row's copy as mutant.sv. The copy gets the original file
# back, so every other path of the proof reads unchanged RTL. sby resolves the proof's
# paths from the folder it runs in, so it runs in the proof's folder.
run_proof() {
  local file=$1 proof=$2 dir=$3
  local module start status seconds
  local target=$dir/src/$file
  local mutant=$dir/src/$(dirname "$proof")/mutant.sv
  local log=$dir/proof/logfile.txt

  module=$(basename "$file" .sv)
  sed "s/^module $module\b/module ${module}_mutant/" "$target" > "$mutant"
  if ! grep -q "^module ${module}_mutant\b" "$mutant"; then
    echo "survived, proof error (no module $module)"
    return
  fi
  cp "$root/$file" "$target"

  # A proof is a SymbiYosys miter (.sby) or an equivalence job of eqy (.eqy) whose gate is
  # the mutant. eqy has no file section, so its jobs name the RTL from the proof's folder.
  # Both write DONE lines of the same form to logfile.txt.
  local prover=sby
  [[ $proof == *.eqy ]] && prover=eqy
  start=$(date +%s)
  (cd "$(dirname "$mutant")" &&
    timeout -k 30 "$time_limit" $prover -f "$(basename "$proof")" -d "$dir/proof" > /dev/null 2>&1)
  status=$?
  seconds=$(($(date +%s) - start))
  if ((status == 124 || status == 137)); then
    echo "survived, proof time-out after $seconds s"
  elif grep -q 'DONE (PASS, rc=0)' "$log" 2> /dev/null; then
    echo "proved equivalent in $seconds s"
  elif grep -q 'DONE (FAIL' "$log" 2> /dev/null; then
    echo "survived, proof fails in $seconds s"
  elif grep -q 'DONE (UNKNOWN' "$log" 2> /dev/null; then
    echo "survived, proof undecided in $seconds s"
  else
    echo "survived, proof error"
  fi
}

# Every named test must pass on the unchanged RTL first.
baseline_failed=0
copy_tree "$out_dir/baseline/src"
for test in $(rows "$table" | cut -f6 | sort -u); do
  result=$(run_test "$test" "$out_dir/baseline/src" "$out_dir/baseline/$test")
  if [[ $result != PASS ]]; then
    echo "mutants: test $test gives $result without a fault (logs in $out_dir/baseline/$test)"
    baseline_failed=1
  fi
done
((baseline_failed == 0)) || exit 1

export -f run_row run_test run_proof copy_tree rows trim
export out_dir root test_list time_limit equivalent
rows "$table" | tr '\n' '\0' | xargs -0 -r -P "$jobs" -I{} bash -c 'run_row "$1"' _ {}

# REPORT
killed=0
proved=0
survived=0
waived=0
broken=0
while IFS=$'\t' read -r id file line old new test; do
  result=$(cat "$out_dir/$id/result" 2> /dev/null || echo crashed)
  reason=$(rows "$waivers" | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
  case $result in
    killed) killed=$((killed + 1)) ;;
    "proved equivalent"*) proved=$((proved + 1)) ;;
    survived*)
      if [[ -n $reason ]]; then
        waived=$((waived + 1))
        result="$result, waived: $reason"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  printf 'mutant %-4s %s:%s  %s  (%s)\n' "$id" "$file" "$line" "$result" "$test"
done < <(rows "$table")

echo "mutants: $row_count rows, $killed killed, $proved proved equivalent, $survived survived," \
  "$waived waived, $broken not decided"
((survived == 0 && broken == 0))
