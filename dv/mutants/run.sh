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

# Benches whose rows are run. Rows caught by a top-level test are run only
# when JOINED names top (make mutants-top). Each needs its own Verilator build
# of the whole top level, of which the compiler cache serves only the
# testbench files, because a change in any unit renames code throughout the
# generated slice model. That is one to five minutes a row on one core, which
# does not fit the time of CI. Hierarchical verilation does not shorten it,
# because Verilator 5.052 builds the units marked as hier_block as blocks of
# their own but still inlines them into the slice model, so a fault rebuilds
# the whole model all the same.
joined=${JOINED:-sf sf_full tracker homeop mem regs iobridge}

# Rows to run, by index (m25 m28), else every row
rows=${ROWS:-}

# Top-level rows build the 256-set model with the flags of make test, so that
# the compiler cache filled by that build serves the testbench files. At -O0
# the catching tests run some thirty times slower, which costs more than the
# compile saves. The time-out is about four times the slowest catching test
# (random_recall) on the unmutated tree.
top_copt=${TOP_COPT:--O1}

# Unit benches are mostly the other way round: the snoop-filter bench compiles
# in 12 s at -O0 against 151 s at -O1, and its tests take seconds at either
# level. The bench Makefile keeps -O1 for the benches whose tests run ten to
# twenty times longer at -O0 (sf_full, tracker, homeop), whatever is given here.
unit_copt=${UNIT_COPT:--O0}
top_timeout=${TOP_TIMEOUT:-300}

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
# One mutant: copy, apply, build, run; prints one result line
# ----------------------------------------------------------------------------
run_one_once() {
  local index=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/m$index bench result started built cost

  if [ -n "$rows" ] && [[ " $rows " != *" m$index "* ]]; then
    return
  fi

  # The bench is the one whose list holds the catching test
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
  if [[ " $joined " != *" $bench "* ]]; then
    echo "NOT RUN  m$index $file:$line ($bench not joined)"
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

  case $bench in
    top)
      # One top-level test of the list, on the 256-set build. The build folder
      # sits where make test puts its own, so that relative paths match.
      started=$SECONDS
      if ! make -C "$dir/dv/top" BUILD="$dir/build/top" SIZES=sf256 JOBS=1 COPT="$top_copt" > "$dir/build.log" 2>&1; then
        echo "NO KILL  m$index $file:$line (build error)"
        return
      fi
      built=$SECONDS
      python3 "$dir/dv/top/run_tests.py" --build "$dir/build/top" --jobs 1 --timeout "$top_timeout" --only "$test" > "$dir/run.log" 2>&1
      cost="(build $((built - started)) s, test $((SECONDS - built)) s)"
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

  timeout 600 "$sim" +test="$test" +seed=1 \
    +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1
  result=$?
  if [ $result -eq 124 ]; then
    echo "NO KILL  m$index $file:$line (wall-clock time-out)"
  elif grep -qE "^PASS( sf256)? $test seed=1" "$dir/run.log" && [ $result -eq 0 ]; then
    echo "SURVIVED m$index $file:$line $test"
  elif grep -qE "^FAIL( sf256)? $test|Assertion failed|%Error" "$dir/run.log"; then
    echo "KILLED   m$index $file:$line $test"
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
export -f run_one run_one_once
export out joined root rows top_copt unit_copt top_timeout

# ----------------------------------------------------------------------------
# All rows, in parallel
# ----------------------------------------------------------------------------
grep -v '^#' "$table" | awk -F'\t' '{ printf "%d\t%s\n", NR, $0 }' \
  | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r i f l o n t <<< "$1"; run_one "$i" "$f" "$l" "$o" "$n" "$t"' _ {} \
  | sort -k2,2V | tee "$out/results.txt"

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
for file in "$out"/m*/nokill.txt; do
  [ -f "$file" ] && cat "$file"
done

killed=$(grep -c '^KILLED' "$out/results.txt")
survived=$(grep -c '^SURVIVED' "$out/results.txt")
nokill=$(grep -c '^NO KILL' "$out/results.txt")
# A row whose line has gone from the RTL leaves the table's count
gone=$(grep -c '^STALE' "$out/results.txt")
notrun=$(grep -c '^NOT RUN' "$out/results.txt")
echo "mutants: $killed killed, $survived survived ($unlisted not listed), $nokill no kill, $gone line gone, $notrun not run (joined: $joined)"
[ "$unlisted" -eq 0 ] && [ "$nokill" -eq 0 ]
