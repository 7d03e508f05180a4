#!/usr/bin/env bash
# ============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/mutants}
jobs=${JOBS:-2}
table=$root/dv/mutants/table.tsv

# Benches whose rows are run
joined=${JOINED:-sf sf_full tracker homeop mem mem_pool2 regs iobridge top}

# Rows to run, by index (m25 m28), else every row
rows=${ROWS:-}

# Top-level rows. A change in any unit renames code throughout the generated
# slice model, so the compiler cache serves only the testbench files of a
# mutated copy, and one build of the whole top level costs one to five minutes
# of a core. Hierarchical verilation does not shorten that, because Verilator
# 5.052 still inlines the units marked as hier_block. The rows therefore share
# one build of a combined copy (dv/mutants/combine.py), in which each row's
# line is written behind a selector set from +mutant_select, and each row runs
# its test with its own index. A row whose line has a form that combine.py
# does not handle gets a build of its own. TOP_MODE=single gives every
# top-level row its own build.
top_mode=${TOP_MODE:-combined}

# Unit rows share one combined copy per bench in the same way, built once at
# the bench's own optimization level. UNIT_MODE=single gives every unit row
# its own copy and build.
unit_mode=${UNIT_MODE:-combined}

# Top-level rows build the model that their test's entry names (l16 for most)
# with the flags of make test, so that the compiler cache filled by that
# build serves the testbench files. At -O0
# the catching tests run some thirty times slower, which costs more than the
# compile saves. A wall-clock time-out is no kill, so it is set well above
# the slowest row seen, 344 s for m27 on a loaded machine.
top_copt=${TOP_COPT:--O1}

# Unit benches are mostly the other way round: the snoop-filter bench compiles
# in 12 s at -O0 against 151 s at -O1, and its tests take seconds at either
# level. The bench Makefile keeps -O1 for the benches whose tests run ten to
# twenty times longer at -O0 (sf_full, tracker, homeop), whatever is given here.
unit_copt=${UNIT_COPT:--O0}
top_timeout=${TOP_TIMEOUT:-900}

# Unit rows take the wall-clock limit of the unit suite
unit_timeout=${UNIT_TIMEOUT:-900}
top_after=${TOP_AFTER:-}
top_after_limit=${TOP_AFTER_LIMIT:-1800}

# Compiler cache shared by all copies; paths under the root are made relative
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
export CCACHE_NOHASHDIR=1

if [ ! -f "$table" ]; then
  echo "error: $table is missing" >&2
  exit 1
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/m*/nokill.txt

# ----------------------------------------------------------------------------
# CPU time
# ----------------------------------------------------------------------------
# User and system seconds of the children this shell has waited for, into
# cpu_now. The builtin must run in this shell, not in a subshell of $(...).
child_cpu() {
  local file
  file=$(mktemp)
  times > "$file"
  cpu_now=$(tail -n 1 "$file" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%.0f", total
  }')
  rm -f "$file"
}

# ----------------------------------------------------------------------------
# One mutant: copy, apply, build, run; prints one result line
# ----------------------------------------------------------------------------
bench_of() {
  local test=$1 bench
  bench=$(awk -v t="$test" '$2 == t { print $1; exit }' \
    "$root/dv/unit/tests.txt" "$root/dv/unit/iobridge/tests.txt")
  if [ -z "$bench" ]; then
    if grep -q "^ *$test\b" "$root/dv/unit/regs/tests.txt" 2> /dev/null \
      || grep -qw "\"$test\"" "$root/dv/unit/regs/tb_regs.sv"; then
      bench=regs
    else
      bench=top
    fi
  fi
  echo "$bench"
}

# Build of a top-level test's entry in the list (sf256, l16, ...)
entry_size() {
  awk -v t="$1" '{ sub(/#.*/, "") } $1 == t { print $4; exit }' "$root/dv/tests/cases/top_tests.txt"
}

run_one_once() {
  local index=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/m$index bench result started built cost cpu_before

  if [ -n "$rows" ] && [[ " $rows " != *" m$index "* ]]; then
    return
  fi

  # The bench is the one whose list holds the catching test
  bench=$(bench_of "$test")
  if [[ " $joined " != *" $bench "* ]]; then
    echo "NOT RUN  m$index $file:$line ($bench not joined)"
    return
  fi

  # Rows of a combined copy run after its build
  if [ "$bench" = top ] && grep -q "^$index combined" "$out/top/rows.txt" 2> /dev/null; then
    return
  fi
  if [ "$bench" != top ] && grep -q "^$index combined" "$out/u-$bench/rows.txt" 2> /dev/null; then
    return
  fi

  rm -rf "$dir"
  mkdir -p "$dir/dv"
  cp -r "$root/rtl" "$dir/rtl"
  cp -r "$root/dv/unit" "$dir/dv/unit"
  cp -r "$root/dv/top" "$dir/dv/top"
  cp -r "$root/dv/tests" "$dir/dv/tests"

  # The row's text is looked for at its line, else at the nearest line that
  # holds exactly the same text, because the file may have moved since the draw
  line=$(MUTANT_OLD=$old MUTANT_NEW=$new python3 - "$dir/$file" "$line" <<'EOF'
import os
import sys
path, line = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split('\n')
old, new = os.environ['MUTANT_OLD'], os.environ['MUTANT_NEW']
found = [n for n, text in enumerate(lines, 1) if text == old]
if not found:
    print(0)
    sys.exit()
target = min(found, key=lambda n: abs(n - line))
lines[target - 1] = new
open(path, 'w').write('\n'.join(lines))
print(target)
EOF
)
  if [ "$line" = 0 ]; then
    echo "STALE    m$index $file (old text not found)"
    return
  fi

  started=$SECONDS
  child_cpu
  cpu_before=$cpu_now
  case $bench in
    top)
      # One top-level test of the list, on the build its entry names. The build
      # folder sits where make test puts its own, so that relative paths match.
      if ! make -C "$dir/dv/top" BUILD="$dir/build/top" SIZES="$(entry_size "$test")" JOBS=1 COPT="$top_copt" > "$dir/build.log" 2>&1; then
        echo "NO KILL  m$index $file:$line (build error)"
        return
      fi
      built=$SECONDS
      child_cpu
      python3 "$dir/dv/top/run_tests.py" --build "$dir/build/top" --jobs 1 --timeout "$top_timeout" --only "$test" > "$dir/run.log" 2>&1
      cost="(build $((built - started)) s, cpu $((cpu_now - cpu_before)) s, test $((SECONDS - built)) s)"
      if grep -q "TIMEOUT after" "$dir/build/top/logs/$test.log" 2> /dev/null; then
        echo "NO KILL  m$index $file:$line (wall-clock time-out) $cost"
      elif grep -qE "^PASS +$test " "$dir/run.log"; then
        echo "SURVIVED m$index $file:$line $test $cost"
      elif grep -qE "^FAIL +$test " "$dir/run.log"; then
        echo "KILLED   m$index $file:$line $test $cost"
      else
        echo "NO KILL  m$index $file:$line (no result for $test)"
      fi
      return
      ;;
    regs)
      if ! make -C "$dir/dv/unit/regs" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" "$dir/build/sf256/sim" > "$dir/build.log" 2>&1; then
        echo "NO KILL  m$index $file:$line (build error)"
        return
      fi
      sim=$dir/build/sf256/sim
      ;;
    iobridge)
      if ! make -C "$dir/dv/unit/iobridge" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" > "$dir/build.log" 2>&1; then
        echo "NO KILL  m$index $file:$line (build error)"
        return
      fi
      sim=$dir/build/iobridge/sim
      ;;
    *)
      if ! make -C "$dir/dv/unit" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" "$bench" > "$dir/build.log" 2>&1; then
        echo "NO KILL  m$index $file:$line (build error)"
        return
      fi
      sim=$dir/build/$bench/sim
      ;;
  esac

  child_cpu
  cost="(build $((SECONDS - started)) s, cpu $((cpu_now - cpu_before)) s, single copy)"
  timeout "$unit_timeout" "$sim" +test="$test" +seed=1 \
    +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1
  result=$?
  if [ $result -eq 124 ]; then
    echo "NO KILL  m$index $file:$line (wall-clock time-out)"
  elif grep -qE "^PASS( sf256)? $test seed=1" "$dir/run.log" && [ $result -eq 0 ]; then
    echo "SURVIVED m$index $file:$line $test $cost"
  elif grep -qE "^FAIL( sf256)? $test|Assertion failed|%Error" "$dir/run.log"; then
    echo "KILLED   m$index $file:$line $test $cost"
  else
    echo "NO KILL  m$index $file:$line (no result, exit $result)"
  fi
}

# A mutant whose build fails is built once more, because a build that ran out
# of memory or disk beside the other copies says nothing of the mutant. Its
# build folder is removed after the run, keeping the logs, so that the copies
# do not fill the disk (about 160 MB each).
run_one() {
  local dir=$out/m$1 result
  result=$(run_one_once "$@")
  if [[ $result == "NO KILL"*"(build error)" ]]; then
    result=$(run_one_once "$@")
    result="$result (built twice)"
  fi
  if [[ $result == "NO KILL"* ]]; then
    {
      echo "== $result"
      tail -n 15 "$dir/build.log" 2> /dev/null
      tail -n 15 "$dir/run.log" 2> /dev/null
    } > "$dir/nokill.txt"
  fi
  cp "$dir/build/top/logs/$6.log" "$dir/test.log" 2> /dev/null
  rm -rf "$dir/build" "$dir/rtl" "$dir/dv" 2> /dev/null
  [ -n "$result" ] && echo "$result"
}
# ----------------------------------------------------------------------------
# Combined copy of the top-level rows
# ----------------------------------------------------------------------------
# Copies the tree to $out/top and writes every top-level row into it; fails
# when there is no row to combine
combined_prepare() {
  local top=$out/top indices
  indices=$(grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\n", NR, $5 }' \
    | while IFS=$'\t' read -r index test; do
      if [ -n "$rows" ] && [[ " $rows " != *" m$index "* ]]; then
        continue
      fi
      [ "$(bench_of "$test")" = top ] && echo "$index"
    done)
  [ -n "$indices" ] || return 1

  mkdir -p "$top/dv"
  cp -r "$root/rtl" "$top/rtl"
  cp -r "$root/dv/top" "$top/dv/top"
  cp -r "$root/dv/tests" "$top/dv/tests"
  if ! python3 "$root/dv/mutants/combine.py" --table "$table" --copy "$top" \
    --rows "$(echo $indices)" > "$top/rows.txt"; then
    echo "error: combine.py failed, every top-level row gets its own build" >&2
    rm -rf "$top"
    return 1
  fi
  cp "$root/dv/mutants/cvh_mutant_select.v" "$top/rtl/common/"
  echo rtl/common/cvh_mutant_select.v >> "$top/rtl/cvh_top.f"
  grep -q ' combined ' "$top/rows.txt"
}

# A failed build is tried once more, as for a single-row copy. The build
# waits for the first of the files named in TOP_AFTER (at most TOP_AFTER_LIMIT
# seconds, half an hour unless given),
# so that a build of make test at the same size running beside it has put the
# testbench objects in the compiler cache before they are compiled here. Every
# size that the rows' tests name is built.
combined_build() {
  local top=$out/top rc=0 started=$SECONDS waited=0 file sizes cpu_before
  sizes=$(awk '$2 == "combined" { print $1 }' "$top/rows.txt" | while read -r index; do
    entry_size "$(grep -v '^#' "$table" | awk -F'\t' -v n="$index" 'NR == n { print $5 }')"
  done | sort -u | tr '\n' ' ')
  while [ -n "$top_after" ] && [ $waited -lt "$top_after_limit" ]; do
    for file in $top_after; do
      [ -e "$file" ] && break 2
    done
    sleep 10
    waited=$((waited + 10))
  done
  echo "$waited" > "$top/build.waited"
  started=$SECONDS
  child_cpu
  cpu_before=$cpu_now
  make -C "$top/dv/top" BUILD="$top/build/top" SIZES="$sizes" JOBS="$jobs" COPT="$top_copt" \
    > "$top/build.log" 2>&1 || rc=$?
  if [ $rc -ne 0 ]; then
    rc=0
    make -C "$top/dv/top" BUILD="$top/build/top" SIZES="$sizes" JOBS="$jobs" COPT="$top_copt" \
      >> "$top/build.log" 2>&1 || rc=$?
  fi
  child_cpu
  echo "$rc $((SECONDS - started)) $((cpu_now - cpu_before))" > "$top/build.status"
}

# One row's test on the combined build; index 0 selects no row. Each run has
# its own list of one entry and its own log folder, and shares the model.
run_selected() {
  local index=$1 file=$2 line=$3 test=$4 top=$out/top dir name entry size started cost
  name=m$index
  [ "$index" = 0 ] && name=none-$test
  dir=$top/run/$name
  mkdir -p "$dir/dv/top" "$dir/dv/tests/cases" "$dir/build"
  cp "$top/dv/top/run_tests.py" "$dir/dv/top/"
  cp "$top/dv/tests/cases/known_failing.txt" "$dir/dv/tests/cases/"
  entry=$(awk -v t="$test" '{ sub(/#.*/, "") } $1 == t' "$top/dv/tests/cases/top_tests.txt")
  size=$(echo "$entry" | awk '{ print $4 }')
  if [ -z "$entry" ] || [ ! -x "$top/build/top/$size/Vcvh_top" ]; then
    echo "NO KILL  m$index $file:$line ($test has no entry in the list or no build)"
    return
  fi
  ln -s "$top/build/top/$size" "$dir/build/$size"
  echo "$entry +mutant_select=$index" > "$dir/dv/tests/cases/top_tests.txt"

  started=$SECONDS
  LONG=1 python3 "$dir/dv/top/run_tests.py" --build "$dir/build" --jobs 1 --timeout "$top_timeout" \
    --only "$test" > "$dir/run.log" 2>&1
  cost="(test $((SECONDS - started)) s, combined copy)"
  cp "$dir/build/logs/$test.log" "$dir/test.log" 2> /dev/null
  if [ "$index" = 0 ]; then
    if grep -qE "^PASS +$test " "$dir/run.log"; then
      echo "NONE     $test passes with no row selected $cost"
    else
      echo "NONE     $test FAILS with no row selected $cost"
    fi
  elif grep -q "TIMEOUT after" "$dir/test.log" 2> /dev/null; then
    echo "NO KILL  m$index $file:$line (wall-clock time-out) $cost"
  elif grep -qE "^PASS +$test " "$dir/run.log"; then
    echo "SURVIVED m$index $file:$line $test $cost"
  elif grep -qE "^FAIL +$test " "$dir/run.log"; then
    echo "KILLED   m$index $file:$line $test $cost"
  else
    echo "NO KILL  m$index $file:$line (no result for $test) $cost"
  fi
}

# ----------------------------------------------------------------------------
# Combined copies of the unit rows
# ----------------------------------------------------------------------------
# The register and I/O bridge benches take fixed file lists, so each changed
# module reads the plusarg itself (combine.py --inline) rather than through
# cvh_mutant_select.v. A row that combine.py cannot rewrite keeps a copy of
# its own.
unit_prepare() {
  local bench=$1 dir=$out/u-$bench indices
  indices=$(grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\n", NR, $5 }' \
    | while IFS=$'\t' read -r index test; do
      if [ -n "$rows" ] && [[ " $rows " != *" m$index "* ]]; then
        continue
      fi
      [ "$(bench_of "$test")" = "$bench" ] && echo "$index"
    done)
  [ -n "$indices" ] || return 1

  rm -rf "$dir"
  mkdir -p "$dir/dv"
  cp -r "$root/rtl" "$dir/rtl"
  cp -r "$root/dv/unit" "$dir/dv/unit"
  if ! python3 "$root/dv/mutants/combine.py" --inline --table "$table" --copy "$dir" \
    --rows "$(echo $indices)" > "$dir/rows.txt"; then
    echo "error: combine.py failed for $bench, its rows get copies of their own" >&2
    rm -rf "$dir"
    return 1
  fi
  grep -q ' combined ' "$dir/rows.txt"
}

# Build and simulator of a unit bench in a copy at $1
unit_make() {
  local dir=$1 bench=$2
  case $bench in
    regs) make -C "$dir/dv/unit/regs" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" "$dir/build/sf256/sim" ;;
    iobridge) make -C "$dir/dv/unit/iobridge" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" ;;
    *) make -C "$dir/dv/unit" BUILD="$dir/build" JOBS=1 COPT="$unit_copt" "$bench" ;;
  esac
}

unit_sim() {
  case $2 in
    regs) echo "$1/build/sf256/sim" ;;
    *) echo "$1/build/$2/sim" ;;
  esac
}

# A failed build is tried once more, as for a single-row copy
unit_build() {
  local bench=$1 dir=$out/u-$1 rc=0 started=$SECONDS cpu_before
  child_cpu
  cpu_before=$cpu_now
  unit_make "$dir" "$bench" > "$dir/build.log" 2>&1 || rc=$?
  if [ $rc -ne 0 ]; then
    rc=0
    unit_make "$dir" "$bench" >> "$dir/build.log" 2>&1 || rc=$?
  fi
  child_cpu
  echo "$rc $((SECONDS - started)) $((cpu_now - cpu_before))" > "$dir/build.status"
}

# One row's test on its bench's combined copy; index 0 selects no row
run_unit_selected() {
  local bench=$1 index=$2 file=$3 line=$4 test=$5 dir=$out/u-$1 name log result started cost sim
  name=m$index
  [ "$index" = 0 ] && name=none-$test
  log=$dir/run/$name.log
  mkdir -p "$dir/run"
  sim=$(unit_sim "$dir" "$bench")
  started=$SECONDS
  timeout "$unit_timeout" "$sim" +test="$test" +seed=1 +mutant_select="$index" \
    +verilator+rand+reset+2 +verilator+seed+1 > "$log" 2>&1
  result=$?
  cost="(test $((SECONDS - started)) s, $bench combined copy)"
  if [ "$index" = 0 ]; then
    if grep -qE "^PASS( sf256)? $test seed=1" "$log" && [ $result -eq 0 ]; then
      echo "NONE     $bench $test passes with no row selected $cost"
    else
      echo "NONE     $bench $test FAILS with no row selected $cost"
    fi
  elif [ $result -eq 124 ]; then
    echo "NO KILL  m$index $file:$line (wall-clock time-out) $cost"
  elif grep -qE "^PASS( sf256)? $test seed=1" "$log" && [ $result -eq 0 ]; then
    echo "SURVIVED m$index $file:$line $test $cost"
  elif grep -qE "^FAIL( sf256)? $test|Assertion failed|%Error" "$log"; then
    echo "KILLED   m$index $file:$line $test $cost"
  else
    echo "NO KILL  m$index $file:$line (no result, exit $result) $cost"
  fi
}

export -f child_cpu bench_of entry_size run_one run_one_once run_selected unit_make unit_sim unit_build run_unit_selected
export out joined root rows table top_copt unit_copt top_timeout unit_timeout top_after top_after_limit jobs

# ----------------------------------------------------------------------------
# All rows, in parallel
# ----------------------------------------------------------------------------
# The combined build starts first, beside the single-row copies
rm -rf "$out/top" "$out"/u-* "$out/results.txt"
build_pid=
if [[ " $joined " == *" top "* ]] && [ "$top_mode" = combined ] && combined_prepare; then
  combined_build &
  build_pid=$!
fi

# Unit copies, built side by side, then each named test with no row selected
# and each row with its own index
unit_benches=
if [ "$unit_mode" = combined ]; then
  for bench in $joined; do
    [ "$bench" = top ] && continue
    unit_prepare "$bench" && unit_benches="$unit_benches $bench"
  done
fi
: > "$out/results.unit"
if [ -n "$unit_benches" ]; then
  printf '%s\0' $unit_benches | xargs -0 -P "$jobs" -I{} bash -c 'unit_build "$1"' _ {}
  for bench in $unit_benches; do
    grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\t%s\n", NR, $1, $5 }' \
      | awk -F'\t' 'NR == FNR { if ($2 == "combined") line[$1] = $3; next }
        ($1 in line) { printf "%s\t%s\t%s\t%s\n", $1, $2, line[$1], $3 }' \
        FS=' ' "$out/u-$bench/rows.txt" FS='\t' - > "$out/u-$bench/queue.txt"
    read -r rc seconds cpu < "$out/u-$bench/build.status"
    echo "$bench combined copy: $(wc -l < "$out/u-$bench/queue.txt") rows, build $seconds s, cpu $cpu s, status $rc"
  done
  for bench in $unit_benches; do
    read -r rc _ < "$out/u-$bench/build.status"
    [ "$rc" = 0 ] || continue
    cut -f4 "$out/u-$bench/queue.txt" | sort -u | awk -v b="$bench" '{ printf "%s\t0\t-\t-\t%s\n", b, $1 }'
    awk -v b="$bench" '{ printf "%s\t%s\n", b, $0 }' "$out/u-$bench/queue.txt"
  done | tr '\n' '\0' \
    | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r b i f l t <<< "$1"; run_unit_selected "$b" "$i" "$f" "$l" "$t"' _ {} \
    > "$out/results.unit.runs"
  grep '^NONE' "$out/results.unit.runs"
  for bench in $unit_benches; do
    read -r rc _ < "$out/u-$bench/build.status"
    while IFS=$'\t' read -r index file line test; do
      if [ "$rc" != 0 ]; then
        echo "NO KILL  m$index $file:$line ($bench combined copy build error, built twice)"
      elif ! grep -q "^NONE     $bench $test passes" "$out/results.unit.runs"; then
        echo "NO KILL  m$index $file:$line ($test fails on the $bench combined copy with no row selected)"
      else
        grep -E "^[A-Z ]{9}m$index " "$out/results.unit.runs"
      fi
    done < "$out/u-$bench/queue.txt"
    if [ "$rc" != 0 ]; then
      tail -n 30 "$out/u-$bench/build.log" > "$out/u-$bench/nokill.txt"
    fi
    rm -rf "$out/u-$bench/build" "$out/u-$bench/rtl" "$out/u-$bench/dv"
  done > "$out/results.unit"
  while read -r _ _ index _; do
    for log in "$out"/u-*/run/"$index".log; do
      [ -f "$log" ] && tail -n 15 "$log" > "${log%.log}.nokill.txt"
    done
  done < <(grep '^NO KILL' "$out/results.unit")
  for log in $(grep '^NONE .* FAILS ' "$out/results.unit.runs" | awk '{ printf "%s/u-%s/run/none-%s.log\n", o, $2, $3 }' o="$out"); do
    [ -f "$log" ] && tail -n 15 "$log" > "${log%.log}.nokill.txt"
  done
fi

grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\n", NR, $0 }' \
  | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r i f l o n t <<< "$1"; run_one "$i" "$f" "$l" "$o" "$n" "$t"' _ {} \
  > "$out/results.single"
cat "$out/results.unit" >> "$out/results.single"

# The combined rows, each named test first with no row selected
: > "$out/results.combined"
if [ -n "$build_pid" ]; then
  wait "$build_pid"
  read -r build_rc build_time build_cpu < "$out/top/build.status"
  grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\t%s\n", NR, $1, $5 }' \
    | awk -F'\t' 'NR == FNR { if ($2 == "combined") line[$1] = $3; next }
      ($1 in line) { printf "%s\t%s\t%s\t%s\n", $1, $2, line[$1], $3 }' \
      FS=' ' "$out/top/rows.txt" FS='\t' - > "$out/top/queue.txt"
  echo "combined copy: $(wc -l < "$out/top/queue.txt") rows, build $build_time s, cpu $build_cpu s, after waiting $(cat "$out/top/build.waited") s, status $build_rc"
  if [ "$build_rc" = 0 ]; then
    {
      cut -f4 "$out/top/queue.txt" | sort -u | awk '{ printf "0\t-\t-\t%s\n", $1 }'
      cat "$out/top/queue.txt"
    } | tr '\n' '\0' \
      | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r i f l t <<< "$1"; run_selected "$i" "$f" "$l" "$t"' _ {} \
      > "$out/results.combined"
  fi
  while IFS=$'\t' read -r index file line test; do
    if [ "$build_rc" != 0 ]; then
      echo "NO KILL  m$index $file:$line (combined copy build error, built twice)"
    elif ! grep -q "^NONE     $test passes" "$out/results.combined"; then
      echo "NO KILL  m$index $file:$line ($test fails on the combined copy with no row selected)"
    else
      grep -E "^[A-Z ]{9}m$index " "$out/results.combined"
    fi
  done < "$out/top/queue.txt" > "$out/results.rows"
  grep '^NONE' "$out/results.combined"
  if [ "$build_rc" != 0 ]; then
    tail -n 30 "$out/top/build.log" > "$out/top/nokill.txt"
  fi
  while read -r _ _ index _; do
    tail -n 15 "$out/top/run/$index/test.log" > "$out/top/run/$index/nokill.txt" 2> /dev/null
  done < <(grep '^NO KILL' "$out/results.rows")
  while read -r _ test _; do
    tail -n 15 "$out/top/run/none-$test/test.log" > "$out/top/run/none-$test/nokill.txt" 2> /dev/null
  done < <(grep '^NONE .* FAILS ' "$out/results.combined")
  rm -rf "$out/top/build"
  cat "$out/results.rows" >> "$out/results.single"
fi
sort -k2,2V "$out/results.single" | tee "$out/results.txt"

# Survivors listed in survivors.txt are known issues and do not fail the run;
# any other survivor, and any mutant that neither builds nor runs, does
listed=$root/dv/mutants/survivors.txt
unlisted=0
while read -r _ index _; do
  if ! grep -q "^$index	" "$listed" 2> /dev/null; then
    echo "unlisted survivor: $index"
    unlisted=$((unlisted + 1))
  fi
done < <(grep '^SURVIVED' "$out/results.txt")

# The end of each unkilled mutant's logs, so that CI output shows why
for file in "$out"/m*/nokill.txt "$out"/top/nokill.txt "$out"/top/run/*/nokill.txt "$out"/u-*/nokill.txt "$out"/u-*/run/*.nokill.txt; do
  [ -f "$file" ] && cat "$file"
done

# A row left with no result line, as when its runner was killed, fails
missing=0
for index in $(seq "$(grep -vc '^#' "$table")"); do
  if [ -n "$rows" ] && [[ " $rows " != *" m$index "* ]]; then
    continue
  fi
  if ! grep -qE "^[A-Z ]{9}m$index " "$out/results.txt"; then
    echo "no result: m$index"
    missing=$((missing + 1))
  fi
done

killed=$(grep -c '^KILLED' "$out/results.txt")
survived=$(grep -c '^SURVIVED' "$out/results.txt")
nokill=$(grep -c '^NO KILL' "$out/results.txt")
# A row whose line has gone from the RTL leaves the table's count
gone=$(grep -c '^STALE' "$out/results.txt")
notrun=$(grep -c '^NOT RUN' "$out/results.txt")
echo "mutants: $killed killed, $survived survived ($unlisted not listed), $nokill no kill, $gone line gone, $notrun not run, $missing no result (joined: $joined, top-level rows $top_mode, unit rows $unit_mode)"
[ "$unlisted" -eq 0 ] && [ "$nokill" -eq 0 ] && [ "$missing" -eq 0 ]
