#!/usr/bin/env python3
# ============================================================================
# combine.py
# Writes several mutant rows into one copy, each behind a selector
# ============================================================================
import argparse
import re
import sys

SELECT = 'mutant_select'
SELECT_W = 16


def locate(lines, old, line):
    # Same rule as the single-row copy: the nearest line holding exactly the text
    found = [n for n, text in enumerate(lines, 1) if text == old]
    if not found:
        return 0
    return min(found, key=lambda n: abs(n - line))


def split_statement(text):
    # Conditions: "if (c) begin" and "end else if (c) begin"
    match = re.fullmatch(r'(\s*(?:end else )?if )\((.*)\)(\s*begin\s*)', text)
    if match:
        return 'if', match.group(1), match.group(2), match.group(3)

    # Assignments: assign, wire with a value, blocking and nonblocking
    match = re.fullmatch(r'(\s*(?:assign\s+|wire\s+)?[^=!<>()?;]*?(?:<=|(?<![=!<>])=(?!=))\s*)(.*?)(;\s*)', text)
    if match:
        return 'assign', match.group(1), match.group(2), match.group(3)
    return None


def combine(old, changes):
    # changes: list of (index, new text); None when the line cannot be split
    base = split_statement(old)
    if base is None:
        return None
    kind, head, body, tail = base
    arms = []
    for index, new in changes:
        parts = split_statement(new)
        if parts is None or parts[0] != kind or parts[1] != head or parts[3] != tail:
            return None
        arms.append((index, parts[2]))
    if kind == 'if':
        chosen = ' || '.join(f'(({SELECT} == {SELECT_W}\'d{index}) && ({cond}))' for index, cond in arms)
        others = ' && '.join(f'({SELECT} != {SELECT_W}\'d{index})' for index, _ in arms)
        return f'{head}({chosen} || ({others} && ({body}))){tail}'
    expression = f'({body})'
    for index, value in reversed(arms):
        expression = f'({SELECT} == {SELECT_W}\'d{index}) ? ({value}) : {expression}'
    return f'{head}{expression}{tail}'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', required=True)
    parser.add_argument('--copy', required=True)
    parser.add_argument('--rows', required=True, help='row indices, space separated')
    parser.add_argument('--inline', action='store_true',
                        help='read the plusarg in each changed module, for benches with fixed file lists')
    arguments = parser.parse_args()

    wanted = {int(word) for word in arguments.rows.split()}
    rows = []
    for line in open(arguments.table):
        if line.startswith('#') or not line.strip():
            continue
        rows.append(line.rstrip('\n').split('\t'))

    # Rows grouped by file and line
    texts = {}
    changes = {}
    results = {}
    for index, (path, number, old, new, _test) in enumerate(rows, 1):
        if index not in wanted:
            continue
        if path not in texts:
            texts[path] = open(f'{arguments.copy}/{path}').read().split('\n')
        target = locate(texts[path], old, int(number))
        if target == 0:
            results[index] = 'stale'
            continue
        changes.setdefault(path, {}).setdefault(target, []).append((index, new))

    for path, lines in texts.items():
        touched = False
        for target, entries in sorted(changes.get(path, {}).items()):
            text = combine(lines[target - 1], entries)
            if text is None:
                for index, _ in entries:
                    results[index] = f'alone {target}'
                continue
            lines[target - 1] = text
            touched = True
            for index, _ in entries:
                results[index] = f'combined {target}'
        if not touched:
            continue

        # Selector instance after the port list of the file's one module
        modules = [n for n, text in enumerate(lines) if text.startswith('module ')]
        ends = [n for n, text in enumerate(lines) if text.startswith(');') and modules and n > modules[0]]
        if len(modules) != 1 or not ends:
            for target, entries in changes[path].items():
                for index, _ in entries:
                    results[index] = f'alone {target}'
            continue
        if arguments.inline:
            lines[ends[0] + 1:ends[0] + 1] = [
                '',
                f'  reg [{SELECT_W - 1}:0] {SELECT};',
                '  initial begin',
                f'    if (!$value$plusargs("{SELECT}=%d", {SELECT})) {SELECT} = {SELECT_W}\'d0;',
                '  end',
            ]
        else:
            lines[ends[0] + 1:ends[0] + 1] = [
                '',
                f'  wire [{SELECT_W - 1}:0] {SELECT};',
                f'  cvh_mutant_select #(.WIDTH({SELECT_W})) {SELECT}_unit (.value({SELECT}));',
            ]
        open(f'{arguments.copy}/{path}', 'w').write('\n'.join(lines))

    for index in sorted(results):
        print(f'{index} {results[index]}')


if __name__ == '__main__':
    sys.exit(main())
