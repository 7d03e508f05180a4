#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draws mutant lines per unit group and adds them to the table
# ============================================================================
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ----------------------------------------------------------------------------
# Groups: name, files, catching test, control lines, data lines
# ----------------------------------------------------------------------------
# The first group was the original draw over the units with their own
# testbench. A group is drawn once; later draws only add groups, so rows are
# never redrawn. The redraw groups replace rows whose line has gone, with the
# counts of control and data rows that were lost in each unit.
groups=(
  "sf-tracker|rtl/slice/cvh_sf*.v rtl/slice/cvh_tracker*.v|unit|15|15"
  "ingress|rtl/slice/cvh_ingress*.v|exhaustion|2|1"
  "snoop|rtl/slice/cvh_snoop.v|random_shared|2|1"
  "egress|rtl/slice/cvh_egress.v|random_shared|1|1"
  "mem|rtl/slice/cvh_mem.v|random_backpressure|2|1"
  "victim|rtl/slice/cvh_victim*.v|random_recall|2|1"
  "databuf|rtl/slice/cvh_databuf.v|random_shared|1|1"
  "dsend|rtl/slice/cvh_dsend.v|random_shared|1|1"
  "err-regs|rtl/slice/cvh_err.v rtl/top/cvh_regs.v|random|2|1"
  "common|rtl/common/cvh_fifo.v rtl/common/cvh_rr_arb.v rtl/common/cvh_secded_*.v|random_shared|1|1"
  "tracker-ack|rtl/slice/cvh_tracker_ack.v|trk_random|1|1"
  "sf-scrub|rtl/slice/cvh_sf_scrub.v|sf_scrub|1|1"
  "sf-wqueue|rtl/slice/cvh_sf_wqueue.v|sf_wqueue|1|1"
  "sf-tally|rtl/slice/cvh_sf_err_tally.v|sf_ecc|1|1"
  "inject|rtl/common/cvh_inject.v|sf_inject|1|1"
  "mem-flt|rtl/slice/cvh_mem_flt.v|mem_errors|1|1"
  "homeop|rtl/slice/cvh_homeop.v rtl/slice/cvh_hop_*.v rtl/slice/cvh_io_in.v|hop_mix|2|1"
  "atomic|rtl/slice/cvh_atomic.v|hop_atomic|1|1"
  "recover|rtl/slice/cvh_recover.v|recover_random|2|1"
  "bridge|rtl/top/cvh_iobridge*.v|io_random|2|2"
  "mem-rd|rtl/slice/cvh_mem_rd.v|mem_errors|2|1"
  "mem-wr|rtl/slice/cvh_mem_wr.v|mem_errors|1|1"
  "snoop-redraw|rtl/slice/cvh_snoop.v|random_shared|0|1"
  "egress-redraw|rtl/slice/cvh_egress.v|random_shared|0|1"
  "mem-redraw|rtl/slice/cvh_mem.v|random_backpressure|2|1"
  "dsend-redraw|rtl/slice/cvh_dsend.v|random_shared|0|1"
  "atomic-redraw|rtl/slice/cvh_atomic.v|hop_atomic|1|0"
  "tracker-flow-redraw|rtl/slice/cvh_tracker_flow.v|trk_random|1|0"
)

touch "$table"
if [ ! -s "$table" ]; then
  {
    printf '# Deliberate test bugs: each row is one fault applied to a copy of the tree.\n'
    printf '# A row is killed only when its test fails on the mutated copy.\n'
    printf '# file\tline\told text\tnew text\tcatching test\n'
  } > "$table"
fi

for group in "${groups[@]}"; do
  IFS='|' read -r name patterns test control_count data_count <<< "$group"
  # The original draw predates the group markers; its rows are the sf and tracker rows
  if grep -q "^# draw: $name$" "$table" \
    || { [ "$name" = sf-tracker ] && grep -qE '^rtl/slice/cvh_(sf|tracker)' "$table"; }; then
    continue
  fi

  # shellcheck disable=SC2086
  files=$(ls $patterns 2> /dev/null || true)
  if [ -z "$files" ]; then
    echo "error: group $name has no files" >&2
    exit 1
  fi

  # Lines that assign or decide, without declarations, comments or loops
  # shellcheck disable=SC2086
  grep -nE '(<=|[^=!<>]=[^=]|if \(|\?)' $files /dev/null \
    | grep -vE ':[0-9]+:\s*(//|parameter|localparam|input|output|inout|integer|genvar|for \(|function|`)' \
    | grep -vE ':[0-9]+:\s*(reg|wire)\s[^=]*;\s*$' \
    > "$work/all" || true

  # Lines that already carry a row are not drawn again
  awk -F'\t' '!/^#/ { print $1 ":" $3 }' "$table" > "$work/taken"
  awk -F: 'NR == FNR { taken[$0] = 1; next }
    { text = $0; sub(/^[^:]*:[^:]*:/, "", text); if (!(($1 ":" text) in taken)) print }' \
    "$work/taken" "$work/all" > "$work/free"
  mv "$work/free" "$work/all"

  # Control logic: conditions, handshakes and state
  grep -E 'if \(|\?|valid|ready|state|_req|free|pend|hold|wait|busy|grant|init|full|empty|stall|_sel|match' \
    "$work/all" > "$work/control" || true
  grep -vxF -f "$work/control" "$work/all" > "$work/data" || true

  seed=corcovado-mutants
  if [ "$name" != sf-tracker ]; then
    seed=corcovado-mutants-$name
  fi
  shuf --random-source=<(yes "$seed") "$work/control" > "$work/control.drawn"
  shuf --random-source=<(yes "$seed") "$work/data" > "$work/data.drawn"

  python3 dv/mutants/faults.py "$work/control.drawn" "$work/data.drawn" "$control_count" \
    "$data_count" "$test" "$name" >> "$table"
done

echo "$(grep -vc '^#' "$table") rows in $table"
