#!/usr/bin/env bash
# ============================================================================
# run_synth.sh
# Slice synthesis and timing at each snoop-filter size
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 <build-dir> [config ...]" >&2
  echo "  config: SF_SETS, or SF_SETS:NAME=VALUE,... for other slice parameters" >&2
  echo "  UNITS=config runs the report by unit at that configuration (default the first)" >&2
  echo "  GLUE=0 leaves out the top level without its slices" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
if [ $# -gt 0 ]; then
  sizes=("$@")
else
  sizes=(256 8192 256:TRACKERS=32,VICTIMS=32,MEM_READS=24 256:TRACKERS=16,VICTIMS=16,MEM_READS=12
    256:TRACKERS=8,VICTIMS=16,MEM_READS=8)
fi
units_config=${UNITS:-${sizes[0]}}
glue=${GLUE:-1}

export TMPDIR=${TMPDIR:-/tmp}
export CVH_ROOT=$root
export CVH_PERIOD=2604

for tool in yosys sta; do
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
# Runs
# ----------------------------------------------------------------------------
status=0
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
  export CVH_OUT=$out
  export CVH_SF_SETS=$sets
  export CVH_PARAMS="${params//,/ }"

  start=$(date +%s)
  if ! yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1; then
    grep -m 5 ERROR "$out/yosys.log" || true
    echo "FAIL synthesis at SF_SETS=$sets, see $out/yosys.log"
    status=1
    continue
  fi
  middle=$(date +%s)
  if ! sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
    echo "FAIL timing at SF_SETS=$sets, see $out/sta.log"
    status=1
    continue
  fi
  end=$(date +%s)

  std_cells=$(awk '/ cells$/ { print $1; exit }' "$out/stat_std.txt")
  std_area=$(awk '/Chip area/ { printf "%.0f", $NF; exit }' "$out/stat_std.txt")
  macros=$(awk '/ cells$/ { print $1; exit }' "$out/stat_macro.txt")
  macro_area=$(awk '/Chip area/ { printf "%.0f", $NF; exit }' "$out/stat_macro.txt")
  wns=$(awk '/^worst slack/ { print $NF; exit }' "$out/sta.log")
  failing=$(awk '/^failing endpoints/ { print $NF; exit }' "$out/sta.log")
  printf '%s\n' "$config" > "$out/summary.txt"
  printf '%-14s %-9s %-9s\n' "" "cells" "um2" >> "$out/summary.txt"
  printf '%-14s %-9s %-9s\n' "standard" "$std_cells" "$std_area" >> "$out/summary.txt"
  printf '%-14s %-9s %-9s\n' "macros" "$macros" "$macro_area" >> "$out/summary.txt"
  printf '%-14s %s ps, %s failing endpoints\n' "worst slack" "$wns" "$failing" >> "$out/summary.txt"
  printf '%-14s synthesis %s s, timing %s s\n' "run time" $((middle - start)) $((end - middle)) >> "$out/summary.txt"

  cat "$out/summary.txt"
  if [ -z "$wns" ] || [ -z "$std_cells" ]; then
    echo "FAIL no result at SF_SETS=$sets"
    status=1
  fi
done

# ----------------------------------------------------------------------------
# Top level without the slices, at the release sizes
# ----------------------------------------------------------------------------
if [ "$glue" != 0 ]; then
  out=$build/top_glue
  mkdir -p "$out"
  export CVH_OUT=$out CVH_SF_SETS=8192 CVH_PARAMS="" CVH_TOP_GLUE=1
  if yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1 \
    && sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1; then
    glue_cells=$(awk '/ cells$/ { print $1; exit }' "$out/stat_std.txt")
    glue_wns=$(awk '/^worst slack/ { print $NF; exit }' "$out/sta.log")
    echo "top level without slices: $glue_cells cells, worst slack $glue_wns ps (paths into the slices untimed)"
    if [ -z "$glue_cells" ] || [ -z "$glue_wns" ]; then
      echo "FAIL no result for the top level"
      status=1
    fi
  else
    echo "FAIL synthesis or timing of the top level, see $out"
    status=1
  fi
  unset CVH_TOP_GLUE
fi

# ----------------------------------------------------------------------------
# Cells and flops by unit, first configuration unless UNITS names one
# ----------------------------------------------------------------------------
config=$units_config
sets=${config%%:*}
params=""
if [ "$config" != "$sets" ]; then
  params=${config#*:}
fi
out=$build/by_unit
mkdir -p "$out"
export CVH_OUT=$out CVH_SF_SETS=$sets CVH_PARAMS="${params//,/ }" CVH_BY_UNIT=1
start=$(date +%s)
if ! yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null 2>&1 || [ ! -s "$out/stat_units.txt" ]; then
  echo "FAIL synthesis by unit, see $out/yosys.log"
  exit 1
fi
end=$(date +%s)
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
echo "run time by unit: synthesis $((end - start)) s"

exit $status
