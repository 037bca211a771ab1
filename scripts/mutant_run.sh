#!/usr/bin/env bash
# Apply one mutant to a copy of the repository and run its catching test there.
# Exit 0: killed. Exit 1: survived. Exit 3: invalid (no build, line gone, time-out or a failing baseline).
set -euo pipefail

id=${1:?usage: mutant_run.sh ID}
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants.tsv}
build=${BUILD_DIR:-build}
[ -n "${SIM_CMD:-}" ] || { echo "invalid: no simulator command (run through make mutants)"; exit 3; }

row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "$row" ] || { echo "invalid: no row $id in $table"; exit 3; }
IFS=$'\t' read -r _ unit file line kind old new test <<<"$row"

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude="./${build#./}" --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Runs the test in a tree and prints its result category, or "passed".
run_test() {
  local tree=$1 mode=$2 results
  results="$tree/build/results.json"
  (cd "$tree" && python3 scripts/run_tests.py --list dv/tests.list --tests "$test" --build build \
    --known /dev/null -j 1 --results build/results.json $mode >/dev/null) || true
  python3 -c 'import json, sys
rows = json.load(open(sys.argv[1]))
print(rows[0]["category"] or "passed" if len(rows) == 1 else "setup")' "$results" 2>/dev/null || echo setup
}

# Baseline
# Without the mutant the test must pass, or a failure would count as a kill.
base="$build/mutants/base/$test"
mkdir -p "$base"
exec 9>"$base.lock"
flock 9
if [ ! -f "$base/result" ]; then
  copy_tree "$base/tree"
  run_test "$base/tree" "" >"$base/result.part"
  mv "$base/result.part" "$base/result"
fi
flock -u 9
verdict=$(cat "$base/result")
[ "$verdict" = passed ] || { echo "invalid: $test fails without the mutant ($verdict)"; exit 3; }

# Mutant copy
tree="$build/mutants/$id"
copy_tree "$tree"
[ -f "$tree/$file" ] || { echo "invalid: $file is gone"; exit 3; }
export MUTANT_LINE=$line MUTANT_OLD=$old MUTANT_NEW=$new
awk '
  function stripped(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
  NR == FNR { if (stripped($0) == ENVIRON["MUTANT_OLD"]) { hits++; last = FNR; if (FNR == ENVIRON["MUTANT_LINE"]) exact = 1 } next }
  FNR == 1 { target = exact ? ENVIRON["MUTANT_LINE"] : (hits == 1 ? last : 0); if (!target) exit 3 }
  FNR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] }
  { print }
' "$tree/$file" "$tree/$file" >"$tree/$file.mutant" || { echo "invalid: line $line of $file is gone"; exit 3; }
mv "$tree/$file.mutant" "$tree/$file"

# Build, then run
result=$(run_test "$tree" --build-only)
[ "$result" = passed ] || { echo "invalid: the mutant does not build ($result)"; exit 3; }
result=$(run_test "$tree" "")
case "$result" in
  passed) echo "survived: $test passes with $file:$line changed to '$new'"; exit 1 ;;
  timeout|log_limit|crash|setup) echo "invalid: $test ended by $result"; exit 3 ;;
  *) echo "killed by $test ($result)"; exit 0 ;;
esac
