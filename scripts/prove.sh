#!/usr/bin/env bash
# Run one SymbiYosys task and print its verdict
#
# Usage: prove.sh <name> <sby-file> <task> <work-prefix>
set -uo pipefail

name=$1
sby_file=$2
task=$3
prefix=$4
start=$(date +%s)

# Refuse to start beside another run of this target, because sby -f would delete that run's work
# folder and each run could then report the other's verdict
exec 9> "$prefix.lock"
if ! flock -n 9; then
  echo "FAIL $name: another run of $name is in progress"
  exit 1
fi

echo "$name: task $task of $sby_file"

# Show the engine verdicts and keep the full log in the work folder
sby -f --prefix "$prefix" "$sby_file" "$task" 2>&1 |
  grep --line-buffered -E "summary:|DONE|Assert failed|Unreached cover|ERROR"
status_line=$(grep -h "DONE (" "${prefix}_${task}/logfile.txt" 2>/dev/null | tail -n 1)

echo "$name: $(($(date +%s) - start)) s"
# A task passes when sby returns 0, which a reach task does only when it finds its trace
case $status_line in
  *"rc=0)"*) echo "PASS $name" ;;
  "") echo "FAIL $name: sby did not finish" ;;
  *) echo "FAIL $name: ${status_line##*DONE }" ;;
esac
