#!/usr/bin/env python3
# ============================================================================
# coverage.py
# RTL coverage and test plan of the top-level suite
# ============================================================================
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
PLAN = ROOT / "doc" / "testplan.rst"

TARGET     = 90.0
ARMS       = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RECORD     = re.compile(r"^C '(.*)' (\d+)$")
COVER_LINE = re.compile(r"^COVER (.*?)\s+(\d+)$")
FIRST_MISSES = 20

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

# Plan points that the suite cannot reach today, left out of the plan gate
PLAN_EXCLUDED = {}


# ----------------------------------------------------------------------------
# Test plan
# ----------------------------------------------------------------------------
def read_plan(path=PLAN):
    """Rows of every plan table, a table whose header starts with Point and
    Cover name: point, cover name, expected tests and the hits it needs."""
    lines = path.read_text().splitlines()
    plan = []
    for header, text in enumerate(lines):
        if not (re.match(r"Point\s+Cover name\s", text) and header and set(lines[header - 1]) <= {"=", " "}):
            continue
        border = lines[header - 1]
        starts = [match.start() for match in re.finditer(r"=+", border)] + [None]
        rows = []
        for row in lines[header + 2:]:
            if row == border:
                break
            if not row.strip():
                continue
            cells = [row[start:end].strip() for start, end in zip(starts, starts[1:])]
            if cells[0]:
                rows.append(cells)
            elif rows:
                rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
            else:
                raise ValueError(f"{path}: plan row continues nothing: {row!r}")
        else:
            raise ValueError(f"{path}:{header + 1}: plan table without its closing border")
        for cells in rows:
            tests = [name.strip() for name in cells[2].split(",") if name.strip()]
            if len(cells) < 4 or not cells[3].isdigit() or int(cells[3]) < 1:
                raise ValueError(f"{path}: point {cells[0]} has no count of one or more")
            plan.append({"point": cells[0], "cover": cells[1], "tests": tests, "count": int(cells[3])})
    if not plan:
        raise ValueError(f"{path}: no plan table with a Point and a Cover name column")
    points = [row["point"] for row in plan]
    if len(set(points)) != len(points):
        raise ValueError(f"{path}: a point is listed twice")
    return plan


def read_covers(log):
    covers = {}
    for text in log.read_text(errors="replace").splitlines():
        match = COVER_LINE.match(text)
        if match:
            covers[match.group(1)] = int(match.group(2))
    return covers


def plan_check(runs, plan=None):
    """runs: (name, log path) of every passed test. Prints the plan with its
    counts and returns the points below their count that are not excluded."""
    plan = plan or read_plan()
    totals = collections.Counter()
    reached_by = collections.defaultdict(list)
    for name, log in runs:
        for cover, count in read_covers(log).items():
            if count:
                totals[cover] += count
                reached_by[cover].append(name)
    print(f"TEST PLAN {len(plan)} points, COVER lines of {len(runs)} passed tests merged")
    print(f"{'point':<6} {'hits':>9} {'needed':>6} {'tests':>5}  cover name")
    missed = []
    for row in plan:
        cover = row["cover"]
        hits = totals[cover]
        named = [test for test in row["tests"] if test in reached_by[cover]]
        print(f"{row['point']:<6} {hits:>9} {row['count']:>6} {len(reached_by[cover]):>5}  {cover}")
        if cover in PLAN_EXCLUDED:
            print(f"       excluded from the gate: {PLAN_EXCLUDED[cover]}")
        elif hits < row["count"]:
            missed.append(row)
        elif row["tests"] and not named:
            print(f"       not reached by its planned tests ({', '.join(row['tests'])})")
    unplanned = sorted(set(totals) - {row["cover"] for row in plan})
    if unplanned:
        print("covers outside the plan: " + "; ".join(unplanned))
    for row in missed:
        print(f"MISS   {row['point']} {row['cover']}: {totals[row['cover']]} of {row['count']} hits "
              f"(planned in {', '.join(row['tests']) or 'no test'})")
    return missed


# ----------------------------------------------------------------------------
# Merged RTL data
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
    terms = collections.defaultdict(lambda: collections.defaultdict(int))
    for point in points:
        name = point["f"]
        if name not in rtl_files or not point["page"].startswith(("v_line/", "v_branch/", "v_expr/")):
            continue
        if int(point["l"]) in spans[name]:
            continue
        # Instances of one module are merged, so a point counts as hit if any instance hit it
        if point["page"].startswith("v_expr/"):
            terms[name][(int(point["l"]), int(point["n"]), point["o"])] += point["count"]
            continue
        for number in line_numbers(point):
            lines[name][number] = max(lines[name][number], point["count"])
        if point["o"] in ARMS:
            arms[name][(point["l"], point["n"], point["o"])] += point["count"]
    return lines, arms, terms


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f} %" if total else "     -  "


def rtl_report(lines, arms, terms, rtl_files, expressions):
    """Prints the table by file and returns the failed gates."""
    rows = []
    for name in rtl_files:
        counts = [sum(1 for count in table[name].values() if count) for table in (lines, arms, terms)]
        sizes = [len(table[name]) for table in (lines, arms, terms)]
        rows.append((name, counts, sizes))
    print(f"{'RTL file':<34} {'lines':>13} {'':>8}  {'branches':>13} {'':>8}  {'expressions':>13} {'':>8}")
    for name, counts, sizes in sorted(rows, key=lambda row: row[0]):
        print(f"{name:<34} " + "  ".join(f"{hit:>6} / {size:<5} {percent(hit, size)}" for hit, size in zip(counts, sizes)))
    totals = [sum(row[1][kind] for row in rows) for kind in range(3)]
    sizes = [sum(row[2][kind] for row in rows) for kind in range(3)]
    print(f"{'total':<34} " + "  ".join(f"{hit:>6} / {size:<5} {percent(hit, size)}" for hit, size in zip(totals, sizes)))
    failed = []
    for kind, label in enumerate(("line", "branch", "expression")):
        hit, size = totals[kind], sizes[kind]
        if kind == 2 and not expressions:
            print("FIGURE expression coverage not measured: this build has no expression points (make coverage)")
            continue
        met = size and 100.0 * hit / size >= TARGET
        print(f"FIGURE {label} coverage {percent(hit, size).strip()} ({hit} of {size})  target >= {TARGET:.0f} %  "
              f"{'met' if met else 'MISS'}")
        if not met:
            failed.append(f"{label} coverage below {TARGET:.0f} %")
    for name, text, reason in EXCLUDED:
        print(f"excluded: {name} \"{text}\" ({reason})")
    silent = [row[0] for row in rows if row[2][0] == 0 and row[2][2] == 0]
    if silent:
        print("no points after exclusions: " + " ".join(silent))

    # Unreached expression terms in the order of the design list, then line and column
    order = {name: position for position, name in enumerate(rtl_files)}
    if not expressions:
        return failed
    misses = sorted(((order[name], key) for name in terms for key, count in terms[name].items() if not count))
    print(f"first {min(FIRST_MISSES, len(misses))} of {len(misses)} unreached expression terms, in design-list and line order:")
    for position, (line, column, text) in misses[:FIRST_MISSES]:
        print(f"  {rtl_files[position]}:{line} {text}")
    return failed


def rtl_check(build, data_files):
    """Merges the data files of the coverage build and reports; returns the failed gates."""
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), "--annotate-min", "1", str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    rtl_files = [line.strip() for line in (ROOT / "rtl" / "cvh_top.f").read_text().splitlines()
                 if line.strip().startswith("rtl/")]
    rtl_files += sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "include").glob("*.vh"))
    points = read_points(merged)
    rtl_files += sorted({point["f"] for point in points if point["f"].startswith("rtl/")
                         and not point["f"].startswith("rtl/chk/")} - set(rtl_files))
    print(f"RTL COVERAGE of {len(data_files)} data files merged; rtl/chk and dv/ left out of the figures")
    expressions = any(point["page"].startswith("v_expr/") for point in points)
    failed = rtl_report(*tally(points, set(rtl_files)), rtl_files, expressions)
    for point in points:
        if point["page"].startswith("v_user/"):
            print(f"cover property {point['f']}:{point['l']} {point['o']} reached {point['count']} times")
    return failed


# ----------------------------------------------------------------------------
# Report of the last run without running it again
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "top"))
    parser.add_argument("--coverage", nargs="*", default=["sf256"], metavar="SIZE")
    arguments = parser.parse_args()
    sys.path.insert(0, str(ROOT / "dv" / "top"))
    import run_tests
    build = pathlib.Path(arguments.build)
    passed, failed = run_tests.coverage_checks(build, run_tests.last_run(build), arguments.coverage)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
