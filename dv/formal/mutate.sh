#!/usr/bin/env bash
# Usage: dv/formal/mutate.sh OUT_DIR [ID...]
# Applies each deliberate bug of mutants.tsv to its own copy of rtl/ and dv/formal/ under
# OUT_DIR and runs the row's proof there. A row is caught only when its property gets a
# counterexample. A bug that is not applied, an error or a time-out fails the run.
set -uo pipefail

out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
failed=0
ran=0

while IFS=$'\t' read -r id job file old new property; do
  if (($# > 0)) && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  ran=$((ran + 1))
  copy=$out_dir/$id-$job
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/"
  cp -r "$root/dv/formal" "$copy/dv/"

  if ! OLD=$old NEW=$new python3 - "$copy/$file" << 'PY'; then
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    echo "mutant $id: the text is not found once in $file"
    failed=$((failed + 1))
    continue
  fi

  report=$("$copy/dv/formal/run.sh" "$copy/build" "$job" 2>&1)
  line=$(printf '%s\n' "$report" | awk -v property="$property" -v job="$job" \
    '$1 == property && $2 == job')
  if [[ $(awk '{print $3}' <<< "$line") == FAIL ]]; then
    echo "mutant $id ($job): caught by $property"
  else
    echo "mutant $id ($job): not caught"
    printf '%s\n' "$report"
    failed=$((failed + 1))
  fi
done < <(grep -v -e '^id'$'\t' -e '^[[:space:]]*$' "$root/dv/formal/mutants.tsv")

if ((ran == 0)); then
  echo "mutants: no row ran"
  exit 1
fi
if ((failed > 0)); then
  echo "mutants: $failed of $ran rows not caught"
  exit 1
fi
echo "mutants: $ran of $ran rows caught"
