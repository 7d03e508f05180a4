#!/usr/bin/env bash
# ============================================================================
# run_synth.sh
# Slice and top-level synthesis and timing
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 <build-dir> [config ...]" >&2
  echo "  config: SF_SETS, or SF_SETS:NAME=VALUE,... for other slice parameters" >&2
  echo "  UNITS=config runs the report by unit at that configuration (default 256)" >&2
  echo "  GLUE=0 leaves out the top level, which needs the 8192 configuration" >&2
  echo "  BY_UNIT=0 leaves out the report by unit" >&2
  echo "  BUDGETS=0 leaves out the port budgets of the report by unit" >&2
  echo "  SLICES=0 with no config runs the report by unit alone" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
if [ $# -gt 0 ]; then
  sizes=("$@")
elif [ "${SLICES:-1}" = 0 ]; then
  sizes=()
else
  sizes=(8192 256)
fi
units_config=${UNITS:-256}
glue=${GLUE:-1}
by_unit=${BY_UNIT:-1}
budgets=${BUDGETS:-1}
period=2604
placement_margin=260

export TMPDIR=${TMPDIR:-/tmp}
export CVH_ROOT=$root
export CVH_PERIOD=$period

for tool in yosys sta /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ]; then
  echo "error: FLOW_HOME does not hold the ASAP7 platform" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# ABC reads liberty files itself and cannot open the gzipped ones.
pdk_lib=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_dir=$build/lib
mkdir -p "$lib_dir"

std_libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
  OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib=$lib_dir/asap7sc7p5t_$group.lib
  if [ ! -s "$lib" ]; then
    gzip -dc "$pdk_lib/asap7sc7p5t_$group.lib.gz" > "$lib.tmp"
    mv "$lib.tmp" "$lib"
  fi
  std_libs+=("$lib")
done
seq_lib=$pdk_lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
std_libs+=("$seq_lib")

ram_libs=()
for lib in "$pdk_lib"/fakeram7_*.lib "$pdk_lib"/fakeregfile_*.lib; do
  ram_libs+=("$lib")
done

export CVH_STD_LIBS="${std_libs[*]}"
export CVH_SEQ_LIB=$seq_lib
export CVH_RAM_LIBS="${ram_libs[*]}"

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
times=$build/run_times.txt
printf '%-34s %10s %10s\n' "step" "wall s" "peak MB" > "$times"

# Runs a step under /usr/bin/time and records its wall time and peak memory
timed() {
  local step=$1 record=$2
  shift 2
  local rc=0
  /usr/bin/time -v -o "$record" "$@" || rc=$?
  local wall peak
  wall=$(awk -F': ' '/Elapsed \(wall clock\)/ {
    n = split($2, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%.0f", s }' "$record")
  peak=$(awk -F': ' '/Maximum resident set size/ { printf "%.0f", $2 / 1024 }' "$record")
  printf '%-34s %10s %10s\n' "$step" "${wall:-?}" "${peak:-?}" >> "$times"
  return $rc
}

# The large steps wait until the machine has the memory they need, because a
# layout may be running beside them
wait_for_memory() {
  local need_gb=$1 step=$2 tries=0 free_gb
  while :; do
    free_gb=$(awk '/^MemAvailable:/ { printf "%d", $2 / 1048576 }' /proc/meminfo)
    if [ "$free_gb" -ge "$need_gb" ]; then
      echo "$step: $free_gb GB available"
      return 0
    fi
    tries=$((tries + 1))
    if [ $tries -gt 60 ]; then
      echo "FAIL $step: $free_gb GB available after an hour, $need_gb GB needed"
      return 1
    fi
    echo "$step: waiting, $free_gb GB available, $need_gb GB needed"
    sleep 60
  done
}

# A missing report gives an empty figure, which the judging below fails
stat_cells() {
  awk '/ cells$/ { print $1; exit }' "$1" 2> /dev/null || true
}

stat_area() {
  awk '/Chip area/ { printf "%.0f", $NF; exit }' "$1" 2> /dev/null || true
}

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

# Judges one run against the placement margin, prints a miss, and writes the
# result beside the netlist, where the gate-level run reads it
status=0
results=()
judge() {
  local run=$1 wns=$2 out=$3 problem=${4:-} line
  if [ -n "$problem" ]; then
    line="FAIL $run: $problem"
  elif [ -z "$wns" ]; then
    line="FAIL $run: no worst slack in $out/sta.log"
  elif ! is_number "$wns"; then
    line="FAIL $run: worst slack \"$wns\" in $out/sta.log is not a number"
  elif awk -v w="$wns" -v m=$placement_margin 'BEGIN { exit !(w < m) }'; then
    line="MISSED $run: worst slack $wns ps, below the $placement_margin ps kept for placement"
  else
    line="PASS $run: worst slack $wns ps, keeps the $placement_margin ps for placement"
  fi
  case $line in
    PASS*) ;;
    *) echo "$line"; status=1 ;;
  esac
  echo "$line" > "$out/timing_result.txt"
  results+=("$line")
}

# ----------------------------------------------------------------------------
# Slices
# ----------------------------------------------------------------------------
for config in "${sizes[@]}"; do
  sets=${config%%:*}
  params=""
  name=sets_$sets
  if [ "$config" != "$sets" ]; then
    params=${config#*:}
    name=${name}_$(echo "$params" | tr ',=' '_-')
  fi
  out=$build/$name
  mkdir -p "$out"
  rm -f "$out/cvh_slice.v" "$out/sta.log" "$out/timing_result.txt" "$out"/stat_*.txt \
    "$out/paths_by_unit.txt"
  export CVH_OUT=$out
  export CVH_SF_SETS=$sets
  export CVH_PARAMS="${params//,/ }"

  if [ "$sets" -gt 256 ] && ! wait_for_memory 6 "$name synthesis"; then
    status=1
    continue
  fi
  if ! timed "$name.synthesis" "$out/time_synth.txt" \
    yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1; then
    grep -m 5 ERROR "$out/yosys.log" || true
    echo "FAIL synthesis at $config, see $out/yosys.log"
    results+=("FAIL $config: synthesis")
    status=1
    continue
  fi
  if ! timed "$name.timing" "$out/time_sta.txt" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
    echo "FAIL timing at $config, see $out/sta.log"
    results+=("FAIL $config: timing")
    status=1
    continue
  fi

  std_cells=$(stat_cells "$out/stat_std.txt")
  std_area=$(stat_area "$out/stat_std.txt")
  macros=$(stat_cells "$out/stat_macro.txt")
  macro_area=$(stat_area "$out/stat_macro.txt")
  wns=$(awk '/^worst slack/ { print $NF; exit }' "$out/sta.log")
  failing=$(awk '/^failing endpoints/ { print $NF; exit }' "$out/sta.log")
  {
    printf '%s\n' "$config"
    printf '%-14s %-9s %-9s\n' "" "cells" "um2"
    printf '%-14s %-9s %-9s\n' "standard" "$std_cells" "$std_area"
    printf '%-14s %-9s %-9s\n' "macros" "$macros" "$macro_area"
    printf '%-14s %s ps, %s failing endpoints\n' "worst slack" "$wns" "$failing"
    awk -v n="$name." 'index($1, n) == 1 { printf "%-14s %s %s s, %s MB\n", "run", $1, $2, $3 }' "$times"
    echo "worst paths by start and end unit:"
    sed -n '2,12p' "$out/paths_by_unit.txt" 2> /dev/null || echo "none written"
  } > "$out/summary.txt"

  cat "$out/summary.txt"
  problem=""
  if [ -z "$std_cells" ] || [ -z "$std_area" ] || [ -z "$macros" ] || [ -z "$macro_area" ] \
    || ! [[ $failing =~ ^[0-9]+$ ]] || [ ! -s "$out/paths_by_unit.txt" ]; then
    problem="cell, area, endpoint or path figures missing"
  fi
  judge "$config" "$wns" "$out" "$problem"
done

# ----------------------------------------------------------------------------
# Top level at the release sizes
# ----------------------------------------------------------------------------
# The top level is mapped with its slices as one black box, timed alone, and
# then timed whole with the 8,192-set slice under each of the eight slice
# instances.
if [ "$glue" != 0 ]; then
  out=$build/top_glue
  mkdir -p "$out"
  rm -f "$out/cvh_top.v" "$out/sta.log" "$out/timing_result.txt" "$out"/stat_*.txt \
    "$out/paths_by_unit.txt"
  export CVH_OUT=$out CVH_SF_SETS=8192 CVH_PARAMS="" CVH_TOP_GLUE=1
  if timed "top_glue.synthesis" "$out/time_synth.txt" \
    yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1 \
    && timed "top_glue.timing" "$out/time_sta.txt" \
      sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
    glue_cells=$(stat_cells "$out/stat_std.txt")
    glue_area=$(stat_area "$out/stat_std.txt")
    glue_macros=$(stat_cells "$out/stat_macro.txt")
    glue_macro_area=$(stat_area "$out/stat_macro.txt")
    glue_wns=$(awk '/^worst slack/ { print $NF; exit }' "$out/sta.log")
    echo "top level without slices: ${glue_cells:-?} cells, worst slack ${glue_wns:-?} ps"
    echo "  judged: paths that start and end at its own flops, macros and ports"
    echo "  not judged: paths into and out of the slices, which are untimed at the black box and judged in the whole top level"
    problem=""
    if [ -z "$glue_cells" ] || [ -z "$glue_area" ] || [ -z "$glue_macros" ] \
      || [ -z "$glue_macro_area" ]; then
      problem="cell or area figures missing"
      glue_cells=""
    fi
    judge "top level without slices" "$glue_wns" "$out" "$problem"
  else
    echo "FAIL synthesis or timing of the top level, see $out"
    results+=("FAIL top level without slices: synthesis or timing")
    status=1
  fi
  unset CVH_TOP_GLUE

  # Each slice instance takes the interface logic of the 8,192-set slice, or
  # the whole slice netlist with FULL_SLICES=1, which needs several times the
  # memory
  slice_out=$build/sets_8192
  out=$build/top
  mkdir -p "$out"
  rm -f "$out/sta.log" "$out/cvh_slice_interface.v" "$out/timing_result.txt" \
    "$out/paths_by_unit.txt" "$out/slice_boundary.txt"
  slice_netlist=$slice_out/cvh_slice.v
  if [ ! -s "$slice_netlist" ] || [ -z "${glue_cells:-}" ] || [ -z "${glue_macros:-}" ]; then
    echo "FAIL whole top level: the 8192 slice or the top level result is missing"
    results+=("FAIL whole top level: no slice or top level netlist")
    status=1
    slice_netlist=""
  elif [ "${FULL_SLICES:-0}" != 1 ]; then
    stops=$(grep -o '^ *\(fake[a-z0-9_]*\|DFF[A-Za-z0-9_]*\) ' "$slice_netlist" | sort -u | tr -d ' ' | tr '\n' ' ')
    if CVH_OUT=$out CVH_SLICE_NETLIST=$slice_netlist CVH_STOP_CELLS=$stops \
      timed "top.interface" "$out/time_interface.txt" \
      yosys -q -l "$out/interface.log" -c "$root/syn/interface.tcl" > /dev/null 2>&1; then
      slice_netlist=$out/cvh_slice_interface.v
    else
      echo "FAIL interface logic of the slice, see $out/interface.log"
      results+=("FAIL whole top level: interface logic")
      status=1
      slice_netlist=""
    fi
  fi
  export CVH_OUT=$out CVH_WHOLE_TOP=1 CVH_SLICE_NETLIST=$slice_netlist
  export CVH_TOP_NETLIST=$build/top_glue/cvh_top.v
  if [ -z "$slice_netlist" ] || [ ! -s "$slice_netlist" ]; then
    status=1
  elif ! wait_for_memory 5 "whole top level timing"; then
    results+=("FAIL whole top level: not enough memory")
    status=1
  elif timed "top.timing" "$out/time_sta.txt" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
    slice_cells=$(stat_cells "$slice_out/stat_std.txt")
    slice_area=$(stat_area "$slice_out/stat_std.txt")
    slice_macros=$(stat_cells "$slice_out/stat_macro.txt")
    slice_macro_area=$(stat_area "$slice_out/stat_macro.txt")
    wns=$(awk '/^worst slack/ { print $NF; exit }' "$out/sta.log")
    failing=$(awk '/^failing endpoints/ { print $NF; exit }' "$out/sta.log")
    instances=$(awk '/^instances/ { print $NF; exit }' "$out/sta.log")
    problem=""
    if [ -z "$slice_cells" ] || [ -z "$slice_area" ] || [ -z "$slice_macros" ] \
      || [ -z "$slice_macro_area" ] || ! [[ $failing =~ ^[0-9]+$ ]] \
      || [ ! -s "$out/paths_by_unit.txt" ] || [ ! -s "$out/slice_boundary.txt" ]; then
      problem="cell, area, endpoint or path figures missing"
      slice_cells="?" slice_area="?" slice_macros="?" slice_macro_area="?"
    fi
    total() {
      if is_number "$1"; then
        echo $((8 * $1 + $2))
      else
        echo "?"
      fi
    }
    {
      echo "whole top level, eight 8192-set slices"
      printf '%-14s %-9s %-9s\n' "" "cells" "um2"
      printf '%-14s %-9s %-9s\n' "standard" "$(total "$slice_cells" "$glue_cells")" \
        "$(total "$slice_area" "$glue_area")"
      printf '%-14s %-9s %-9s\n' "macros" "$(total "$slice_macros" "$glue_macros")" \
        "$(total "$slice_macro_area" "$glue_macro_area")"
      printf '%-14s %s ps, %s failing endpoints, %s instances timed\n' "worst slack" \
        "$wns" "$failing" "$instances"
      awk '$1 ~ /^top\./ { printf "%-14s %s %s s, %s MB\n", "run", $1, $2, $3 }' "$times"
      echo "worst paths by start and end unit:"
      sed -n '2,16p' "$out/paths_by_unit.txt" 2> /dev/null || echo "none written"
      echo "worst path through the ports of each slice, by direction:"
      awk 'NR == 1 || !seen[$1 " " $2]++' "$out/slice_boundary.txt" 2> /dev/null | cut -c1-72 \
        || echo "none written"
    } > "$out/summary.txt"
    cat "$out/summary.txt"
    judge "whole top level" "$wns" "$out" "$problem"
  else
    echo "FAIL timing of the whole top level, see $out/sta.log"
    results+=("FAIL whole top level: timing")
    status=1
  fi
  unset CVH_WHOLE_TOP CVH_SLICE_NETLIST CVH_TOP_NETLIST
fi

# ----------------------------------------------------------------------------
# Timing results
# ----------------------------------------------------------------------------
echo "timing against the $placement_margin ps placement margin"
printf '  %s\n' "${results[@]}"

# ----------------------------------------------------------------------------
# Cells and flops by unit
# ----------------------------------------------------------------------------
if [ "$by_unit" = 0 ]; then
  echo "run time and peak memory by step"
  cat "$times"
  exit $status
fi

config=$units_config
sets=${config%%:*}
params=""
if [ "$config" != "$sets" ]; then
  params=${config#*:}
fi
out=$build/by_unit
mkdir -p "$out"
rm -f "$out/stat_units.txt"
export CVH_OUT=$out CVH_SF_SETS=$sets CVH_PARAMS="${params//,/ }" CVH_BY_UNIT=1
if ! timed "by_unit.synthesis" "$out/time_synth.txt" \
  yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1 \
  || [ ! -s "$out/stat_units.txt" ]; then
  echo "FAIL synthesis by unit, see $out/yosys.log"
  cat "$times"
  exit 1
fi
awk '
  /^=== / { name = $2; sub(/\$cvh_slice\.u_.*/, "", name); next }
  / cells$/ && !(name in cells) { cells[name] = $1 + 0; order[++n] = name; next }
  /DFF[A-Za-z0-9_]*_ASAP7/ { flops[name] += $1 }
  END {
    printf "%-22s %9s %8s\n", "unit", "cells", "flops"
    for (i = 1; i <= n; i++) printf "%-22s %9d %8d\n", order[i], cells[order[i]], flops[order[i]]
  }' "$out/stat_units.txt" > "$out/units.txt"
echo "by unit, $config (no optimization across units, so the sum exceeds the slice above)"
cat "$out/units.txt"

# Port budgets of the layout units from the same netlist. The layout runs use
# the committed syn/pnr/budgets.sdc, so a difference is reported, not failed.
rm -f "$out/budgets.sdc"
if [ "$budgets" = 0 ]; then
  echo "port budgets: not derived (BUDGETS=0)"
elif ! (cd "$root" && CVH_BUDGETS=$out/budgets.sdc timed "by_unit.budgets" "$out/time_budgets.txt" \
  sta -no_init -no_splash -exit syn/pnr/budgets.tcl > "$out/budgets.log" 2>&1) \
  || [ ! -s "$out/budgets.sdc" ]; then
  echo "FAIL port budgets, see $out/budgets.log"
  status=1
elif cmp -s <(grep -v '^#' "$out/budgets.sdc") <(grep -v '^#' "$root/syn/pnr/budgets.sdc"); then
  echo "port budgets: the same as syn/pnr/budgets.sdc"
else
  echo "port budgets: differ from syn/pnr/budgets.sdc, see $out/budgets.sdc"
fi

echo "run time and peak memory by step"
cat "$times"

exit $status
