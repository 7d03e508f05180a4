#!/usr/bin/env bash
# ============================================================================
# run.sh
# Runs the unit tests of a list
# ============================================================================
set -uo pipefail

build=${1:?build folder}
list=${2:?test list}
only=${3:-}
mkdir -p "$build/logs"

# User and system seconds of the children this shell has waited for, into
# cpu_now. The builtin must run in this shell, not in a subshell of $(...).
child_cpu() {
  times > "$build/logs/times.txt"
  cpu_now=$(tail -n 1 "$build/logs/times.txt" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%.2f", total
  }')
}

passed=0
failed=0
while read -r bench test seed options; do
  case "$bench" in ''|'#'*) continue ;; esac
  if [ -n "$only" ] && [ "$test" != "$only" ]; then continue; fi
  log="$build/logs/$bench-$test-$seed.log"
  sim="$build/$bench/sim"
  if [ ! -x "$sim" ]; then
    echo "FAIL $bench $test seed=$seed (no simulator built)"
    failed=$((failed + 1))
    continue
  fi
  child_cpu
  before=$cpu_now
  # shellcheck disable=SC2086
  timeout 900 "$sim" +test="$test" +seed="$seed" $options \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  rc=$?
  child_cpu
  cpu=$(awk -v a="$before" -v b="$cpu_now" 'BEGIN { printf "%.1f", b - a }')
  if [ $rc -eq 0 ] && grep -qE "^PASS $test seed=$seed( |$)" "$log"; then
    echo "PASS $bench $test seed=$seed (cpu $cpu s)"
    passed=$((passed + 1))
  else
    echo "FAIL $bench $test seed=$seed (exit $rc, cpu $cpu s, log $log)"
    grep -m 6 -E '^(ERROR|FAIL|%Error)|Assertion' "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done < "$list"

[ $((passed + failed)) -gt 0 ] || { echo "FAIL no test in $list${only:+ named $only}"; failed=1; }
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
