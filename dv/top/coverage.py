#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Line and branch coverage of the top-level suite
# ============================================================================
import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "top"))
from run_tests import CASES, read_list  # noqa: E402

TARGET = 90.0
SIZE = "sf256"
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")

# Points that cannot be reached at 256 sets and the release sizes, found by the
# text of their first line
CONSTANT = "constant function, called only for parameters during elaboration"
EXCLUDED = (
    ("rtl/common/cvh_secded_enc.v", "function integer data_pos", CONSTANT),
    ("rtl/common/cvh_secded_enc.v", "function [DATA_W-1:0] check_mask", CONSTANT),
    ("rtl/common/cvh_secded_dec.v", "function integer code_pos", CONSTANT),
    ("rtl/include/cvh_secded_w.vh", "function integer cvh_secded_check_w", CONSTANT),
    ("rtl/slice/cvh_ingress.v", "function integer depth_of", CONSTANT),
    ("rtl/slice/cvh_err.v", "function automatic [SOURCES-1:0] class_slots", CONSTANT),
    ("rtl/slice/cvh_snoop.v", "if (slot_take && slot_to_trk && !slot_trk_known)",
     "htid past the last tracker, which needs fewer than 64 trackers"),
)


# ----------------------------------------------------------------------------
# Merged data
# ----------------------------------------------------------------------------
def read_points(path):
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01")[1:])
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_numbers(point):
    numbers = set()
    for span in (point.get("S") or point["l"]).split(","):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def excluded_lines():
    spans = collections.defaultdict(set)
    for name, text, _ in EXCLUDED:
        source = (ROOT / name).read_text().splitlines()
        first = next(number for number, line in enumerate(source, 1) if text in line)
        last = first
        if text.startswith("function"):
            last = next(number for number, line in enumerate(source, 1) if number > first and "endfunction" in line)
        spans[name].update(range(first, last + 1))
    return spans


def tally(points, rtl_files):
    spans = excluded_lines()
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    arms = collections.defaultdict(lambda: collections.defaultdict(int))
    for point in points:
        name = point["f"]
        if name not in rtl_files or not point["page"].startswith(("v_line/", "v_branch/")):
            continue
        if int(point["l"]) in spans[name]:
            continue
        # Instances of one module are merged, so a point counts as hit if any instance hit it
        for number in line_numbers(point):
            lines[name][number] = max(lines[name][number], point["count"])
        if point["o"] in ARMS:
            arms[name][(point["l"], point["n"], point["o"])] += point["count"]
    return lines, arms


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f} %" if total else "     -  "


def report(lines, arms, rtl_files):
    rows = []
    for name in rtl_files:
        line_hit = sum(1 for count in lines[name].values() if count)
        arm_hit = sum(1 for count in arms[name].values() if count)
        rows.append((name, line_hit, len(lines[name]), arm_hit, len(arms[name])))
    print(f"{'RTL file':<34} {'lines':>13} {'':>8}  {'branches':>13} {'':>8}")
    for name, line_hit, line_total, arm_hit, arm_total in sorted(rows, key=lambda row: row[0]):
        print(f"{name:<34} {line_hit:>6} / {line_total:<5} {percent(line_hit, line_total)}  "
              f"{arm_hit:>6} / {arm_total:<5} {percent(arm_hit, arm_total)}")
    totals = [sum(row[column] for row in rows) for column in range(1, 5)]
    print(f"{'total':<34} {totals[0]:>6} / {totals[1]:<5} {percent(totals[0], totals[1])}  "
          f"{totals[2]:>6} / {totals[3]:<5} {percent(totals[2], totals[3])}")
    for label, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        met = total and 100.0 * hit / total >= TARGET
        print(f"FIGURE {label} coverage {percent(hit, total).strip()}  target >= {TARGET:.0f} %  "
              f"{'met' if met else 'MISS'} (make coverage)")
    for name, text, reason in EXCLUDED:
        print(f"excluded: {name} \"{text}\" ({reason})")
    silent = [row[0] for row in rows if row[2] == 0]
    if silent:
        print("no points after exclusions: " + " ".join(silent))
    ranked = sorted((row for row in rows if row[2]), key=lambda row: min(row[1] / row[2], row[3] / row[4] if row[4] else 1))
    for name, line_hit, line_total, arm_hit, arm_total in ranked[:5]:
        print(f"least covered: {name} lines {percent(line_hit, line_total).strip()}, "
              f"branches {percent(arm_hit, arm_total).strip()}")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    arguments = parser.parse_args()
    build = pathlib.Path(arguments.build)
    data = build / "data"

    # Tests of the 256-set build not marked long
    entries = [entry for entry in read_list(CASES / "top_tests.txt")
               if entry[3] == SIZE and "long" not in entry[4:]]
    data.mkdir(parents=True, exist_ok=True)
    for stale in data.glob("*.dat"):
        stale.unlink()
    environment = dict(os.environ, TB_COVERAGE_DIR=str(data))
    suite = subprocess.run([sys.executable, str(ROOT / "dv" / "top" / "run_tests.py"), "--build", str(build / "top"),
                            "--jobs", str(arguments.jobs), "--only", *[entry[0] for entry in entries]],
                           env=environment, cwd=ROOT).returncode

    # One data file per test
    missing = [entry[0] for entry in entries if not (data / f"{entry[1]}_{entry[2]}.dat").is_file()]
    for name in missing:
        print(f"FAIL  {name} wrote no coverage data")
    found = sorted(str(path) for path in data.glob("*.dat"))
    if not found:
        return 1

    # Merge, annotate and tally
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *found], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), "--annotate-min", "1", str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    rtl_files = [line.strip() for line in (ROOT / "rtl" / "cvh_top.f").read_text().splitlines()
                 if line.strip().startswith("rtl/")]
    rtl_files += sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "include").glob("*.vh"))
    points = read_points(merged)
    rtl_files += sorted({point["f"] for point in points if point["f"].startswith("rtl/")
                         and not point["f"].startswith("rtl/chk/")} - set(rtl_files))
    lines, arms = tally(points, set(rtl_files))
    print(f"{len(found)} data files of {len(entries)} tests merged; rtl/chk and dv/ left out of the figures")
    report(lines, arms, rtl_files)
    for point in points:
        if point["page"].startswith("v_user/"):
            print(f"cover property {point['f']}:{point['l']} {point['o']} reached {point['count']} times")
    return 1 if suite or missing else 0


if __name__ == "__main__":
    sys.exit(main())
