#!/usr/bin/env bash
# Count test results and close with one summary line
#
# Usage: summary.sh <known-issues-file> <test>...
set -uo pipefail

known_file=$1
shift

passed=0
failed=0
known=0

reason_of() {
  [ -f "$known_file" ] || return 1
  awk -v name="$1" '!/^#/ && $1 == name { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' \
    "$known_file"
}

for test_name in "$@"; do
  result_file=${SP_TEST_ROOT:-build/test}/$test_name/result
  if [ -f "$result_file" ]; then
    result=$(head -n 1 "$result_file")
  else
    result="FAIL $test_name: no result file, the build or run did not finish"
  fi

  if reason=$(reason_of "$test_name"); then
    case $result in
      PASS*)
        echo "known issue now passes: $test_name ($reason)"
        passed=$((passed + 1))
        ;;
      *)
        echo "known issue: $result ($reason)"
        known=$((known + 1))
        ;;
    esac
    continue
  fi

  case $result in
    PASS*) passed=$((passed + 1)) ;;
    *)
      echo "$result"
      failed=$((failed + 1))
      ;;
  esac
done

echo "$known known issues failed as expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
