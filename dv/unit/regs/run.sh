#!/usr/bin/env bash
# ============================================================================
# run.sh
# Runs the register tests and the header checks
# ============================================================================
set -uo pipefail

build=${1:?build folder}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build/logs"

passed=0
failed=0

result() {
  if [ "$1" -eq 0 ]; then
    echo "PASS $2"
    passed=$((passed + 1))
  else
    echo "FAIL $2"
    failed=$((failed + 1))
  fi
}

# ----------------------------------------------------------------------------
# Simulation at both snoop-filter sizes and at a reduced size
# ----------------------------------------------------------------------------
for size in sf256 full l8; do
  sim="$build/$size/sim"
  log="$build/logs/$size-$seed.log"
  if [ ! -x "$sim" ]; then
    echo "FAIL $size simulation (no simulator built)"
    failed=$((failed + 1))
    continue
  fi
  timeout 600 "$sim" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    > "$log" 2>&1
  rc=$?
  grep -E '^(PASS|FAIL) ' "$log" | sed "s/^\(PASS\|FAIL\) /\1 $size /"
  passed=$((passed + $(grep -c '^PASS ' "$log")))
  failed=$((failed + $(grep -c '^FAIL ' "$log")))
  if [ $rc -ne 0 ] || ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    echo "FAIL $size simulation ended early (exit $rc, log $log)"
    grep -m 6 -E '^(ERROR|%Error)|Assertion' "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  elif ! grep -q '^PASS ' "$log"; then
    echo "FAIL $size simulation ran no test"
    failed=$((failed + 1))
  fi
done

# ----------------------------------------------------------------------------
# Headers
# ----------------------------------------------------------------------------
python3 "$root/sw/gen_regs.py" --check > "$build/logs/header.log" 2>&1
result $? "headers_current"

gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c "$root/sw/cvh_regs.h" \
  > "$build/logs/header_c.log" 2>&1
result $? "header_compiles"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
