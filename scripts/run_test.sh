#!/usr/bin/env bash
# Run one test binary and record its result
#
# Usage: run_test.sh <test> <timeout-seconds> <command> [args...]
# The result line goes to build/test/<test>/result, or under SP_TEST_ROOT when it is set.
# With SP_TEST_CPU_LIMIT set, the limit is on the test's processor time.
set -uo pipefail

test_name=$1
time_limit=$2
shift 2

dir=${SP_TEST_ROOT:-build/test}/$test_name
mkdir -p "$dir"
rm -f "$dir/result"

# Coverage builds write their data beside the result
if [ -n "${SP_COVERAGE:-}" ]; then
  rm -f "$dir/coverage.dat"
  set -- "$@" "+verilator+coverage+file+$dir/coverage.dat"
fi

# Under make test the limit is on processor time, with a wall-clock backstop at ten times that.
# There a test shares the cores with builds and other tests at a lower priority and may get a
# small fraction of one, so a wall-clock limit alone failed tests that did not hang.
wall_limit=$time_limit
cpu_limit=unlimited
if [ -n "${SP_TEST_CPU_LIMIT:-}" ]; then
  wall_limit=$((time_limit * 10))
  cpu_limit=$time_limit
fi

# Keep the simulator's own output on screen and in the log
started=$(date +%s)
(
  [ "$cpu_limit" = unlimited ] || ulimit -c 0
  ulimit -S -t "$cpu_limit"
  exec timeout --kill-after=10 "$wall_limit" "$@"
) 2>&1 | tee "$dir/run.log"
status=${PIPESTATUS[0]}
echo "time $test_name: $(($(date +%s) - started)) s"

# A target that runs another test through +test may report that test's line, which counts
# under the target's own name
own=$(grep -E "^(PASS|FAIL) $test_name(:|$)" "$dir/run.log" | tail -n 1 || true)
if [ -z "$own" ]; then
  for arg in "$@"; do
    case $arg in
      +test=*) reported=${arg#+test=} ;;
    esac
  done
  if [ -n "${reported:-}" ]; then
    own=$(grep -E "^(PASS|FAIL) $reported(:|$)" "$dir/run.log" | tail -n 1 |
      sed -E "s/^(PASS|FAIL) $reported/\1 $test_name/" || true)
  fi
fi

# A timeout or a non-zero exit overrides whatever the test printed
if [ "$status" -eq 152 ]; then
  result="FAIL $test_name: processor time limit of ${cpu_limit}s reached"
elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  result="FAIL $test_name: wall-clock timeout after ${wall_limit}s"
elif [ "$status" -ne 0 ]; then
  first_error=$(grep -m 1 -E "%Error|%Fatal|Assertion failed" "$dir/run.log" | cut -c 1-160 || true)
  result="FAIL $test_name: exit status $status${first_error:+, $first_error}"
elif [ -n "$own" ]; then
  result=$own
else
  result="FAIL $test_name: no result line"
fi

echo "$result" > "$dir/result"
if [ "$result" != "$own" ]; then
  echo "$result"
fi

case $result in
  PASS*) exit 0 ;;
  *) exit 1 ;;
esac
