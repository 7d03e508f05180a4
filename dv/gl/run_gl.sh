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
# One netlist slice by default, because Verilator elaborates each instance
# of the netlist on its own and eight of them passed 11 GB while verilating.
# It is slice 0, because smoke sends every request there.
gl_slices=${GL_SLICES:-0}
verilator_opt=${GL_VERILATOR_OPT:-}
c_opt=${GL_COPT:--O0}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
pdk_lib=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

# Time limits in seconds
netlist_limit=${GL_NETLIST_LIMIT:-1800}
build_limit=${GL_BUILD_LIMIT:-3600}
run_limit=${GL_RUN_LIMIT:-3600}
icarus_limit=${GL_ICARUS_LIMIT:-1800}

# Layout configuration, the l16 build of the top-level testbench
params=(SF_SETS=256 TRACKERS=16 VICTIMS=16 MEM_READS=12)
defines="-DTB_SF_SETS=256 -DTB_TRACKERS=16 -DTB_VICTIMS=16 -DTB_MEM_READS=12"

# Top-level scenarios, as in the top-level list at build l16
tests=(
  "smoke 1"
  "random_shared 52 --ops 300 --lines 48"
)

for tool in yosys verilator iverilog vvp python3 timeout /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL missing tool: $tool"
    exit 1
  fi
done
# Same libraries as the mapping in syn/run_synth.sh
std_libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  std_libs+=("$pdk_lib/asap7sc7p5t_$group.lib.gz")
done
std_libs+=("$pdk_lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
ram_libs=("$pdk_lib"/fakeram7_*.lib "$pdk_lib"/fakeregfile_*.lib)

for file in "$netlist" "$cells/empty.v" "${std_libs[@]}" "${ram_libs[@]}"; do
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

# A netlist that missed the placement margin, or whose timing result is
# missing or older than the netlist, is not simulated
timing_result=$(dirname "$netlist")/timing_result.txt
if [ ! -s "$timing_result" ]; then
  echo "FAIL netlist not usable: no timing result of syn/run_synth.sh in $(dirname "$netlist")"
  exit 1
fi
if [ "$netlist" -nt "$timing_result" ]; then
  echo "FAIL netlist not usable: $timing_result is older than the netlist"
  exit 1
fi
if ! grep -q '^PASS ' "$timing_result"; then
  echo "FAIL netlist not usable, its timing: $(head -1 "$timing_result")"
  exit 1
fi
echo "netlist timing: $(head -1 "$timing_result")"

passed=0
failed=0
times=$build/run_times.txt
printf '%-28s %10s %10s\n' "step" "wall s" "peak MB" > "$times"

# Runs a step under its time limit and records its wall time and peak memory
timed() {
  local step=$1 record=$2 limit=$3
  shift 3
  local rc=0
  /usr/bin/time -v -o "$record" timeout -k 30 "$limit" "$@" || rc=$?
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "FAIL $step: stopped at its time limit of $limit s"
  fi
  local wall peak
  wall=$(awk -F': ' '/Elapsed \(wall clock\)/ {
    n = split($2, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%.0f", s }' "$record")
  peak=$(awk -F': ' '/Maximum resident set size/ { printf "%.0f", $2 / 1024 }' "$record")
  printf '%-28s %10s %10s\n' "$step" "${wall:-?}" "${peak:-?}" >> "$times"
  return $rc
}

# ----------------------------------------------------------------------------
# Gate netlist
# ----------------------------------------------------------------------------
# Verilator takes the mapped netlist with every cell replaced by the gates
# and flops of its Liberty function. Icarus takes the mapped netlist itself
# with the platform cell models.
gates=$build/gates
mkdir -p "$gates"
rm -f "$gates/cvh_slice.v"
echo "gl: flattening the netlist onto the Liberty cell functions"
if ! CVH_GL_NETLIST=$netlist CVH_GL_OUT=$gates CVH_GL_STD_LIBS="${std_libs[*]}" \
  CVH_GL_RAM_LIBS="${ram_libs[*]}" timed "gate netlist" "$gates/time.txt" "$netlist_limit" \
  yosys -q -l "$gates/yosys.log" -c "$root/dv/gl/gate_netlist.tcl" > /dev/null 2>&1 \
  || [ ! -s "$gates/cvh_slice.v" ]; then
  grep -m 5 ERROR "$gates/yosys.log" || true
  echo "FAIL gate netlist, see $gates/yosys.log"
  exit 1
fi
mapped_cells=$(awk '/ cells$/ || / submodules$/ { n += $1; found = 1 } END { if (found) print n }' \
  "$gates/stat_mapped.txt")
mapped_flops=$(awk '/DFF[A-Za-z0-9_]*_ASAP7/ { n += $1 } END { print n + 0 }' "$gates/stat_mapped.txt")
gate_flops=$(awk '/\$_DFF_/ { n += $1 } END { print n + 0 }' "$gates/stat_gates.txt")
echo "mapped netlist: ${mapped_cells:-?} cells, $mapped_flops flops; gate netlist: $gate_flops flops"
if [ -z "$mapped_cells" ] || [ "$mapped_flops" -eq 0 ] || [ "$mapped_flops" -ne "$gate_flops" ]; then
  echo "FAIL gate netlist: the flop counts of $gates/stat_mapped.txt and stat_gates.txt differ"
  exit 1
fi

# ----------------------------------------------------------------------------
# Cell functions against the platform models
# ----------------------------------------------------------------------------
cell_run=$build/cells
mkdir -p "$cell_run"
echo "gl: cell functions against the platform models"
rc=0
python3 "$root/dv/gl/cell_check.py" "$netlist" "$gates/cells_liberty.v" "$cell_run/tb_cells.v" || rc=$?
if [ $rc -eq 0 ]; then
  timed "cells compile" "$cell_run/time_compile.txt" "$icarus_limit" \
    iverilog -g2012 -s tb_cells -o "$cell_run/tb.vvp" "$cell_run/tb_cells.v" "${rvt_cells[@]}" \
    > "$cell_run/compile.log" 2>&1 || rc=$?
fi
if [ $rc -eq 0 ]; then
  timed "cells run" "$cell_run/time_run.txt" "$icarus_limit" \
    vvp -n "$cell_run/tb.vvp" > "$cell_run/run.log" 2>&1 || rc=$?
fi
if [ $rc -eq 0 ] && grep -q "^RESULT PASS" "$cell_run/run.log"; then
  grep "^cells:" "$cell_run/run.log"
  echo "PASS  cells"
  passed=$((passed + 1))
else
  tail -20 "$cell_run/compile.log" "$cell_run/run.log" 2> /dev/null || true
  echo "FAIL  cells, status $rc, see $cell_run"
  failed=$((failed + 1))
fi

# ----------------------------------------------------------------------------
# Netlist, macro models and top level
# ----------------------------------------------------------------------------
param_args=()
for item in "${params[@]}"; do
  param_args+=(--param "$item")
done
src=$build/src
python3 "$root/dv/gl/prep_netlist.py" "$netlist" "$src" "${param_args[@]}"
src_gates=$build/src_gates
python3 "$root/dv/gl/prep_netlist.py" "$gates/cvh_slice.v" "$src_gates" "${param_args[@]}" \
  --top "$root/rtl/top/cvh_top.v" --slices "$gl_slices"

macro_models=("$root/dv/gl/cvh_gl_fakeram.v" "$root/dv/gl/cvh_gl_fakeregfile.v")
gl_sources=("$src/cvh_slice_gl.v" "$src/cvh_gl_macros.v" "${macro_models[@]}")
gate_sources=("$src_gates/cvh_slice_gl.v" "$src_gates/cvh_gl_macros.v" "${macro_models[@]}")

# ----------------------------------------------------------------------------
# Top-level testbench with netlist slices
# ----------------------------------------------------------------------------
# The slices named in GL_SLICES are the netlist and the others stay RTL. The
# checkers, probes and hooks bound into RTL units apply to the RTL slices.
cd "$root"
rtl_list=$build/rtl.f
grep -v 'rtl/top/cvh_top\.v' rtl/cvh_top.f > "$rtl_list"
echo "$src_gates/cvh_top.v" >> "$rtl_list"

tb_dir=dv/top
tb_sources=("$tb_dir"/tb_*.cpp)

model=$build/top
mkdir -p "$model"
verilator_params=()
for item in "${params[@]}"; do
  verilator_params+=("-G$item")
done
echo "gl: building the top-level model, netlist in slices $gl_slices"
if timed "top model build" "$build/time_build.txt" "$build_limit" \
  verilator --cc --exe --build -j "$jobs" --output-groups 0 --top-module cvh_top -Irtl/include \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --unroll-count 4 $verilator_opt \
  -CFLAGS "-std=c++17 -I$root/$tb_dir" -MAKEFLAGS "OPT_FAST=$c_opt OPT_SLOW=-O0" \
  "${verilator_params[@]}" -CFLAGS "$defines" --Mdir "$model" -o Vcvh_top \
  -f "$rtl_list" -f rtl/cvh_chk.f "${gate_sources[@]}" \
  dv/top/cvh_trk_probe.sv dv/top/tb_hooks.sv dv/gl/tb_gl_hooks.sv "${tb_sources[@]}" \
  > "$model/build.log" 2>&1; then
  for entry in "${tests[@]}"; do
    read -r scenario seed options <<< "$entry"
    log=$build/$scenario.log
    rc=0
    # shellcheck disable=SC2086
    timed "$scenario" "$build/time_$scenario.txt" "$run_limit" \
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
timed "reset_x compile" "$xrun/time_compile.txt" "$icarus_limit" \
  iverilog -g2012 -Irtl/include -s tb_reset_x -o "$xrun/tb.vvp" dv/gl/tb_reset_x.v \
  "${gl_sources[@]}" "${rvt_cells[@]}" "$cells/empty.v" > "$xrun/compile.log" 2>&1 || rc=$?
if [ $rc -eq 0 ]; then
  timed "reset_x run" "$xrun/time_run.txt" "$icarus_limit" vvp -n "$xrun/tb.vvp" > "$xrun/run.log" 2>&1 || rc=$?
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
