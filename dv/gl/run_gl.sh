#!/usr/bin/env bash
# ============================================================================
# run_gl.sh
# Gate-level runs of the layout-configuration slice netlist
# ============================================================================
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 <build-dir> <slice-netlist>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
netlist=$(realpath -m "$2")
jobs=${JOBS:-2}
gl_slices=${GL_SLICES:-0,1,2,3,4,5,6,7}
verilator_opt=${GL_VERILATOR_OPT:--O0}
c_opt=${GL_COPT:--O0}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

# Layout configuration, the l16 build of the top-level testbench
params=(SF_SETS=256 TRACKERS=16 VICTIMS=16 MEM_READS=12)
defines="-DTB_SF_SETS=256 -DTB_TRACKERS=16 -DTB_VICTIMS=16 -DTB_MEM_READS=12"

# Top-level scenarios, as in the top-level list at build l16
tests=(
  "smoke 1"
  "random_shared 52 --ops 300 --lines 48"
)

for tool in verilator iverilog vvp python3 /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL missing tool: $tool"
    exit 1
  fi
done
for file in "$netlist" "$cells/empty.v"; do
  if [ ! -s "$file" ]; then
    echo "FAIL missing file: $file"
    exit 1
  fi
done
rvt_cells=("$cells"/*RVT*.v)
if [ ${#rvt_cells[@]} -ne 5 ]; then
  echo "FAIL expected five ASAP7 RVT model files in $cells"
  exit 1
fi

passed=0
failed=0
times=$build/run_times.txt
printf '%-28s %10s %10s\n' "step" "wall s" "peak MB" > "$times"

timed() {
  local step=$1 record=$2
  shift 2
  local rc=0
  /usr/bin/time -v -o "$record" "$@" || rc=$?
  local wall peak
  wall=$(awk -F': ' '/Elapsed \(wall clock\)/ {
    n = split($2, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%.0f", s }' "$record")
  peak=$(awk -F': ' '/Maximum resident set size/ { printf "%.0f", $2 / 1024 }' "$record")
  printf '%-28s %10s %10s\n' "$step" "${wall:-?}" "${peak:-?}" >> "$times"
  return $rc
}

# ----------------------------------------------------------------------------
# Netlist, macro models and top level
# ----------------------------------------------------------------------------
src=$build/src
param_args=()
for item in "${params[@]}"; do
  param_args+=(--param "$item")
done
python3 "$root/dv/gl/prep_netlist.py" "$netlist" "$src" "${param_args[@]}" \
  --top "$root/rtl/top/cvh_top.v" --slices "$gl_slices"

gl_sources=("$src/cvh_slice_gl.v" "$src/cvh_gl_macros.v" "$root/dv/gl/cvh_gl_fakeram.v"
  "$root/dv/gl/cvh_gl_fakeregfile.v")

# ----------------------------------------------------------------------------
# Top-level testbench with netlist slices
# ----------------------------------------------------------------------------
# The slices named in GL_SLICES are the netlist and the others stay RTL. The
# checkers, probes and hooks bound into RTL units apply to the RTL slices.
cd "$root"
rtl_list=$build/rtl.f
grep -v 'rtl/top/cvh_top\.v' rtl/cvh_top.f > "$rtl_list"
echo "$src/cvh_top.v" >> "$rtl_list"

tb_dir=dv/top
tb_sources=()
for name in tb_main tb_core tb_xbar tb_mem tb_ref tb_tests tb_tests_perf tb_tests_recover \
  tb_apb tb_dma tb_tests_err tb_tests_io tb_tests_dpath tb_tests_corner tb_tests_plan \
  tb_tests_beat tb_tests_surv tb_tests_review tb_tests_order tb_tests_finding; do
  tb_sources+=("$tb_dir/$name.cpp")
done

model=$build/top
mkdir -p "$model"
verilator_params=()
for item in "${params[@]}"; do
  verilator_params+=("-G$item")
done
echo "gl: building the top-level model, netlist in slices $gl_slices"
if timed "top model build" "$build/time_build.txt" \
  verilator --cc --exe --build -j "$jobs" --output-groups 0 --top-module cvh_top -Irtl/include \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --unroll-count 4 $verilator_opt \
  -CFLAGS "-std=c++17 -I$root/$tb_dir" -MAKEFLAGS "OPT_FAST=$c_opt OPT_SLOW=-O0" \
  "${verilator_params[@]}" -CFLAGS "$defines" --Mdir "$model" -o Vcvh_top \
  -f "$rtl_list" -f rtl/cvh_chk.f "${gl_sources[@]}" "${rvt_cells[@]}" "$cells/empty.v" \
  dv/top/cvh_trk_probe.sv dv/top/tb_hooks.sv dv/gl/tb_gl_hooks.sv "${tb_sources[@]}" \
  > "$model/build.log" 2>&1; then
  for entry in "${tests[@]}"; do
    read -r scenario seed options <<< "$entry"
    log=$build/$scenario.log
    rc=0
    # shellcheck disable=SC2086
    timed "$scenario" "$build/time_$scenario.txt" \
      "$model/Vcvh_top" --test "$scenario" --seed "$seed" $options \
      +verilator+rand+reset+2 "+verilator+seed+$seed" > "$log" 2>&1 || rc=$?
    # The traffic through the netlist slices shows that the test reached them
    requests=$(awk '/^GL SLICE/ { n += $5 } END { print n + 0 }' "$log")
    if [ $rc -eq 0 ] && grep -q "RESULT PASS" "$log" && [ "$requests" -gt 0 ]; then
      grep "^GL SLICE" "$log"
      echo "PASS  $scenario seed=$seed, netlist in slices $gl_slices"
      passed=$((passed + 1))
    else
      echo "FAIL  $scenario seed=$seed, status $rc, see $log"
      tail -5 "$log"
      failed=$((failed + 1))
    fi
  done
else
  tail -20 "$model/build.log"
  echo "FAIL top-level model build, see $model/build.log"
  failed=$((failed + ${#tests[@]}))
fi

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
xrun=$build/reset_x
mkdir -p "$xrun"
echo "gl: reset from X in Icarus"
rc=0
timed "reset_x compile" "$xrun/time_compile.txt" \
  iverilog -g2012 -Irtl/include -s tb_reset_x -o "$xrun/tb.vvp" dv/gl/tb_reset_x.v \
  "${gl_sources[@]}" "${rvt_cells[@]}" "$cells/empty.v" > "$xrun/compile.log" 2>&1 || rc=$?
if [ $rc -eq 0 ]; then
  timed "reset_x run" "$xrun/time_run.txt" vvp -n "$xrun/tb.vvp" > "$xrun/run.log" 2>&1 || rc=$?
fi
if [ $rc -eq 0 ] && grep -q "^RESULT PASS" "$xrun/run.log"; then
  grep -E "^(end of reset|after|RESULT)" "$xrun/run.log"
  echo "PASS  reset_x"
  passed=$((passed + 1))
else
  tail -25 "$xrun/compile.log" "$xrun/run.log" 2> /dev/null || true
  echo "FAIL  reset_x, status $rc, see $xrun"
  failed=$((failed + 1))
fi

echo "run time and peak memory by step"
cat "$times"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
