#!/usr/bin/env python3
# ============================================================================
# faults.py
# Picks one fault per drawn line from a fixed operator list
# ============================================================================
import re
import sys

control, data = sys.argv[1], sys.argv[2]
control_count, data_count = int(sys.argv[3]), int(sys.argv[4])
test, group = sys.argv[5], sys.argv[6]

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
    if test != 'unit':
        return test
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
for drawn, count in ((control, control_count), (data, data_count)):
    taken = 0
    for entry in open(drawn).read().splitlines():
        if taken == count:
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

print(f'# draw: {group}')
for row in rows:
    print('\t'.join(row))
