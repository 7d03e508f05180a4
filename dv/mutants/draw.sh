#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draws the mutant lines and writes the table once
# ============================================================================
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
seed=corcovado-mutants

if [ -e "$table" ]; then
  echo "error: $table exists; the table is drawn once and never redrawn" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ----------------------------------------------------------------------------
# Candidate lines of the units with their own testbench
# ----------------------------------------------------------------------------
files=$(ls rtl/slice/cvh_sf*.v rtl/slice/cvh_tracker*.v)

# Lines that assign or decide, without declarations, comments or loops
grep -nE '(<=|[^=!<>]=[^=]|if \(|\?)' $files \
  | grep -vE ':[0-9]+:\s*(//|parameter|localparam|input|output|inout|integer|genvar|for \(|function|`)' \
  | grep -vE ':[0-9]+:\s*(reg|wire)\s[^=]*;\s*$' \
  > "$work/all"

# Control logic: conditions, handshakes and state
grep -E 'if \(|\?|valid|ready|state|_req|free|pend|hold|wait|busy|grant|init|full|empty|stall|_sel|match' \
  "$work/all" > "$work/control" || true
grep -vxF -f "$work/control" "$work/all" > "$work/data" || true

# Both lists are shuffled once; the first 15 lines of each that take a fault are used
shuf --random-source=<(yes "$seed") "$work/control" > "$work/control.drawn"
shuf --random-source=<(yes "$seed") "$work/data" > "$work/data.drawn"

# ----------------------------------------------------------------------------
# One fault per line from a fixed operator list
# ----------------------------------------------------------------------------
python3 - "$work/control.drawn" "$work/data.drawn" "$table" <<'EOF'
import re
import sys

control, data, table = sys.argv[1], sys.argv[2], sys.argv[3]

def invert_condition(text):
    match = re.search(r'\bif \((.*)\)(\s*begin)?\s*$', text)
    if not match:
        return None
    start, end = match.span(1)
    return text[:start] + '!(' + text[start:end] + ')' + text[end:]

def swap_equality(text):
    if '==' in text:
        return text.replace('==', '!=', 1)
    if '!=' in text:
        return text.replace('!=', '==', 1)
    return None

def constant_plus_one(text):
    match = re.search(r"(\d+)'([bdh])([0-9a-fA-F]+)\b", text)
    if match:
        width, base, value = int(match.group(1)), match.group(2), match.group(3)
        number = (int(value, {'b': 2, 'd': 10, 'h': 16}[base]) + 1) % (1 << width)
        digits = {'b': format(number, 'b'), 'd': str(number), 'h': format(number, 'x')}[base]
        return text[:match.start()] + f"{width}'{base}{digits}" + text[match.end():]
    match = re.search(r'(?<![\w\'\[])(\d+)(?![\w\'])', text.split('=', 1)[-1])
    if match:
        offset = len(text) - len(text.split('=', 1)[-1])
        start, end = match.start(1) + offset, match.end(1) + offset
        return text[:start] + str(int(match.group(1)) + 1) + text[end:]
    return None

def swap_and_or(text):
    for old, new in (('&&', '||'), ('||', '&&')):
        if old in text:
            return text.replace(old, new, 1)
    match = re.search(r'(?<![&|])([&|])(?![&|=])', text.split('=', 1)[-1])
    if match:
        offset = len(text) - len(text.split('=', 1)[-1])
        position = match.start(1) + offset
        return text[:position] + ('|' if match.group(1) == '&' else '&') + text[position + 1:]
    return None

def stuck_low_bit(text):
    match = re.search(r'(<=|(?<![=!<>])=(?!=))\s*(.*);\s*$', text)
    if not match:
        return None
    value = match.group(2).strip()
    if re.fullmatch(r"'0|\d*'[bdh]0+|\{[^{}]*\{\d*'[bdh]0+\}\}", value):
        return None
    start, end = match.span(2)
    return text[:start] + '((' + text[start:end] + ') >> 1) << 1' + text[end:]

operators = [invert_condition, swap_equality, constant_plus_one, swap_and_or, stuck_low_bit]

def catching_test(path):
    name = path.split('/')[-1]
    if name.startswith('cvh_sf_init'):
        return 'sf_init'
    if name.startswith(('cvh_sf_dec', 'cvh_sf_enc')):
        return 'sf_ecc'
    if name.startswith('cvh_sf'):
        return 'sf_random'
    if name.startswith('cvh_tracker_timer'):
        return 'trk_timeout'
    return 'trk_random'

rows = []
for drawn in (control, data):
    taken = 0
    for entry in open(drawn).read().splitlines():
        if taken == 15:
            break
        path, number, text = entry.split(':', 2)
        mutated = None
        for step in range(len(operators)):
            candidate = operators[(len(rows) + step) % len(operators)](text)
            if candidate and candidate != text:
                mutated = candidate
                break
        if mutated is None:
            continue
        rows.append((path, number, text, mutated, catching_test(path)))
        taken += 1

with open(table, 'w') as out:
    out.write('# Deliberate test bugs: each row is one fault applied to a copy of the tree.\n')
    out.write('# A row is killed only when its test fails on the mutated copy.\n')
    out.write('# file\tline\told text\tnew text\tcatching test\n')
    for row in rows:
        out.write('\t'.join(row) + '\n')
print(f'{len(rows)} mutants written to {table}')
EOF
