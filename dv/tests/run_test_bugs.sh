#!/usr/bin/env bash
# Usage: dv/tests/run_test_bugs.sh TABLE OUT_DIR [NAME...]
# Plants each row of TABLE (all rows, or the named ones) in its own copy of rtl/, dv/ and
# include/ under OUT_DIR and runs the row's test there through dv/run_one.sh, in SIMULATOR
# (SIM by default). A row is caught when the test fails and its log holds the message of the
# row's check. Exits non-zero when a row is not caught.
set -uo pipefail

table=$1
out_dir=$(mkdir -p "$2" && cd "$2" && pwd)
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
test_list=$root/dv/tests/tests.list
simulator=${SIMULATOR:-SIM}
time_limit=${TEST_BUG_TIMEOUT:-1800}

rows() {
  grep -v -e '^#' -e '^name'$'\t' -e '^[[:space:]]*$' "$table" || true
}

[[ -f $table ]] || { echo "test bugs: $table is missing"; exit 1; }

run_row() {
  local name=$1 file=$2 old=$3 new=$4 test=$5 check=$6
  local dir=$out_dir/$name
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp -r "$root/rtl" "$root/dv" "$dir/src/"
  [[ -d $root/include ]] && cp -r "$root/include" "$dir/src/"

  # PLANT
  local target=$dir/src/$file
  if [[ ! -f $target ]] || (($(grep -cF -- "$old" "$target") != 1)); then
    echo stale
    return
  fi
  local text
  text=$(< "$target")
  printf '%s\n' "${text/"$old"/"$new"}" > "$target"
  if cmp -s "$target" "$root/$file"; then
    echo unchanged
    return
  fi

  # RUN
  local line list top seed verdict message
  line=$(awk -v name="$test" '$1 == name && $0 !~ /^#/' "$test_list")
  if [[ -z $line ]]; then
    echo "no such test"
    return
  fi
  read -r _ list top seed _ <<< "$line"
  verdict=$(TREE=$dir/src TEST_NAME=$test "$root/dv/run_one.sh" "$simulator" "$dir/src/$list" \
    "$top" "$seed" "$dir/run" "$time_limit")
  if [[ $verdict == PASS ]]; then
    echo "missed, test passes"
  elif grep -Eq -- "$check" "$dir/run/run.log" 2> /dev/null; then
    message=$(grep -Em1 -- "$check" "$dir/run/run.log" | sed -E 's/^.*\[[0-9]+\] //')
    echo "caught, $verdict: $message"
  else
    echo "missed, $verdict without the check's message"
  fi
}

missed=0
while IFS=$'\t' read -r name file old new test check; do
  if (($# != 0)) && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  result=$(run_row "$name" "$file" "$old" "$new" "$test" "$check")
  printf 'test bug %-14s %s  (%s)\n' "$name" "$result" "$test"
  [[ $result == caught* ]] || missed=$((missed + 1))
done < <(rows)
((missed == 0))
