#!/usr/bin/env bash
# Run one proof task and print its result; usage: formal/run.sh UNIT TASK
set -uo pipefail

unit=${1:?usage: formal/run.sh UNIT TASK}
task=${2:?usage: formal/run.sh UNIT TASK}
sby_file=formal/$unit/$unit.sby
build=${BUILD_DIR:-build}
case "$build" in /*) ;; *) build=$(pwd)/$build ;; esac
work=$build/formal/${unit}_$task

command -v sby >/dev/null || { echo "error: sby is not on PATH"; exit 1; }
[ -f "$sby_file" ] || { echo "error: $sby_file is missing"; exit 1; }

# Depth of a bounded task, as its sby file states it
mode=$(awk -v task="$task" '$1 == task ":" && $2 == "mode" { print $3 }' "$sby_file")
depth=$(awk -v task="$task" '$1 == task ":" && $2 == "depth" { print $3 }' "$sby_file")
[ -n "$mode" ] || { echo "error: task $task of $sby_file states no mode"; exit 1; }

# Yosys's abc hangs when TMPDIR is long
export TMPDIR=/tmp
start=$(date +%s)
rm -rf "$work"
mkdir -p "$(dirname "$work")"
# The sby file names its sources relative to its own folder
(cd "formal/$unit" && sby -f -d "$work" "$unit.sby" "$task") >"$work.sby.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
result=$(cat "$work/status" 2>/dev/null | awk '{ print $1 }')

grep -E "summary: .*(failed assertion|counterexample|returned)" "$work.sby.log" | sed 's/^SBY [0-9:]* \[[^]]*\] //'
case "$mode" in
  bmc) what="bounded, depth $depth" ;;
  prove) what="proven for every depth" ;;
  cover) what="every cover reached within depth $depth" ;;
  *) what="$mode" ;;
esac
if [ "$status" -eq 0 ] && [ "$result" = PASS ]; then
  echo "proof $unit $task: PASS, $what, $seconds s"
  exit 0
fi
echo "proof $unit $task: FAIL (${result:-no status}, sby exit $status), $seconds s, log $work.sby.log"
exit 1
