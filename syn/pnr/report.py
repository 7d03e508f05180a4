#!/usr/bin/env python3
# ============================================================================
# report.py
# Layout figures and verdict of each unit
# ============================================================================
# usage: report.py [--whole] <pnr-dir> <unit> ...
#        report.py --stamp <inputs.sha1>
# CVH_PNR_INPUTS names the input files of a layout (make pnr sets it).
# A unit passes when every net is routed to all its pins, the router leaves
# no DRC violation, every endpoint is constrained at the one clock of 2604 ps,
# and no setup or hold slack is negative at WC or at BC with the current
# budget table. A missing report, section or value fails the run like a miss
# does, and so does a step log of the last run that shows a stop or is newer
# than the routed unit. A unit whose inputs changed since make pnr fails, as
# does a corner without a timed setup or hold path. With --whole every block
# of cvh_top is judged too, and a block without a layout unit fails.

import hashlib
import json
import math
import os
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
PERIOD_PS = 2604.0
PNR_SCRIPTS = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(PNR_SCRIPTS))

# Slice units laid out as several runs, each passing only when all its runs do
SPLIT_UNITS = {
    "cvh_mem": ("cvh_mem_rd", "cvh_mem_wr", "cvh_mem_flt"),
}

# Blocks of cvh_top and the layout runs that cover them. The glue logic of
# cvh_slice and cvh_top outside these blocks is not laid out.
BLOCKS = {
    "cvh_slice": (
        "cvh_tracker", "cvh_sf_store", "cvh_ingress", "cvh_sf", "cvh_victim",
        "cvh_mem_rd", "cvh_homeop", "cvh_databuf", "cvh_mem_wr", "cvh_dsend",
        "cvh_io_in", "cvh_hop_snpbuf", "cvh_snoop", "cvh_mem_flt", "cvh_hop_payload",
        "cvh_recover", "cvh_egress",
    ),
    "cvh_err": ("cvh_err",),
    "cvh_regs": ("cvh_regs",),
    "cvh_iobridge": (),
}


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as err:
        raise ReportError(f"unparsed JSON {path}: {err}") from err


def number(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"missing value {key} in {path}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError) as err:
        raise ReportError(f"unparsed value {key}={metrics[key]!r} in {path}") from err


def file_sha1(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing file {path}")
    with open(path, "rb") as handle:
        return hashlib.sha1(handle.read()).hexdigest()


# The flow settings and scripts are hashed without their comment and blank
# lines, so that a comment edit does not call for a new layout, and the
# settings without those of other units (UNIT_<NAME>_<unit>). RTL files are
# hashed whole.
def input_sha1(path, unit):
    if not path.endswith((".mk", ".tcl", ".sdc")):
        return file_sha1(path)
    if not os.path.isfile(path):
        raise ReportError(f"missing file {path}")
    other = re.compile(rb"\s*UNIT_[A-Z]+(?:_[A-Z]+)*_(cvh_\w+)\s*[:?+]?=")
    kept = []
    with open(path, "rb") as handle:
        for line in handle.read().splitlines():
            if not line.strip() or line.lstrip().startswith(b"#"):
                continue
            match = other.match(line)
            if match and match.group(1).decode() != unit:
                continue
            kept.append(line)
    return hashlib.sha1(b"\n".join(kept)).hexdigest()


def layout_inputs():
    names = os.environ.get("CVH_PNR_INPUTS", "").split()
    if not names:
        raise ReportError("CVH_PNR_INPUTS names no input files, run make pnr")
    return names


def write_stamp(path, inputs):
    unit = os.path.basename(os.path.dirname(os.path.abspath(path)))
    with open(path, "w", encoding="utf-8") as handle:
        for name in inputs:
            handle.write(f"{input_sha1(os.path.join(ROOT, name), unit)}  {name}\n")


# Open nets of the retime report, read from the extracted parasitics: driven
# nets with a load that the routing leaves off (partly routed) and driven nets
# with a load and no wire (unrouted)
def open_nets(text, path):
    match = re.search(r"^open\b.*$", text, re.M)
    if not match:
        raise ReportError(f"missing section open in {path}")
    counts = re.fullmatch(r"open partly_routed (\d+) unrouted (\d+)", match.group(0))
    if not counts:
        raise ReportError(f"unparsed section open in {path}")
    return int(counts.group(1)), int(counts.group(2))


def unit_figures(pnr_dir, unit):
    base = os.path.join(pnr_dir, unit)
    logs = os.path.join(base, "logs", PLATFORM, unit, VARIANT)
    reports = os.path.join(base, "reports", PLATFORM, unit, VARIANT)
    fig = {}

    # Inputs unchanged since make pnr started the unit
    path = os.path.join(base, "inputs.sha1")
    if not os.path.isfile(path):
        raise ReportError(f"missing input hashes {path}, run make pnr")
    lines = read_text(path).splitlines()
    stamp = [re.fullmatch(r"([0-9a-f]{40}) [ *](.+)", line) for line in lines]
    if not lines or not all(stamp):
        raise ReportError(f"unparsed input hashes {path}")
    if [match.group(2) for match in stamp] != layout_inputs():
        raise ReportError(f"{path} names other input files than make pnr, run make pnr")
    for match in stamp:
        if input_sha1(os.path.join(ROOT, match.group(2)), unit) != match.group(1):
            raise ReportError(f"{match.group(2)} changed since the layout, run make pnr")

    # The hashes were written before the flow's first step
    first = os.path.join(logs, "1_1_yosys_canonicalize.log")
    if not os.path.isfile(first) or os.path.getmtime(path) > os.path.getmtime(first):
        raise ReportError(f"{path} was not written before the flow started")

    # Cells, area and utilization after the final stage
    path = os.path.join(logs, "6_report.json")
    final = read_json(path)
    fig["cells"] = int(number(final, "finish__design__instance__count__stdcell", path))
    fig["macros"] = int(number(final, "finish__design__instance__count__macros", path))
    fig["area"] = number(final, "finish__design__instance__area", path)
    fig["util"] = 100.0 * number(final, "finish__design__instance__utilization", path)

    # Slack by corner with the current budget table and constraints, timed
    # again on the routed unit after its flow (retime.tcl)
    path = os.path.join(reports, "6_retime.rpt")
    text = read_text(path)
    odb = os.path.join(base, "results", PLATFORM, unit, VARIANT, "6_final.odb")
    if not os.path.isfile(odb) or os.path.getmtime(path) < os.path.getmtime(odb):
        raise ReportError(f"{path} is older than the routed unit")
    match = re.search(r"^budgets ([0-9a-f]{40})$", text, re.M)
    if not match:
        raise ReportError(f"missing section budgets in {path}")
    if match.group(1) != file_sha1(os.path.join(PNR_SCRIPTS, "budgets.sdc")):
        raise ReportError(f"{path} was timed with another budget table")
    match = re.search(r"^sdc ([0-9a-f]{40})$", text, re.M)
    if not match:
        raise ReportError(f"missing section sdc in {path}")
    if match.group(1) != file_sha1(os.path.join(PNR_SCRIPTS, "cvh_unit.sdc")):
        raise ReportError(f"{path} was timed with another cvh_unit.sdc")
    clocks = re.findall(r"^clock (\S+) (\S+)$", text, re.M)
    if not clocks:
        raise ReportError(f"missing section clock in {path}")
    try:
        periods = [(name, float(period)) for name, period in clocks]
    except ValueError as err:
        raise ReportError(f"unparsed clock period in {path}") from err
    if periods != [("clk", PERIOD_PS)]:
        raise ReportError(f"clocks {periods} in {path}, not clk at {PERIOD_PS:g} ps")
    match = re.search(r"^unconstrained (\d+)$", text, re.M)
    if not match:
        raise ReportError(f"missing section unconstrained in {path}")
    fig["unconstrained"] = int(match.group(1))
    for corner in ("WC", "BC"):
        match = re.search(rf"^corner {corner} (\S+) (\S+) \S+ \S+$", text, re.M)
        if not match:
            raise ReportError(f"missing section corner {corner} in {path}")
        try:
            fig[f"{corner}_setup"] = float(match.group(1))
            fig[f"{corner}_hold"] = float(match.group(2))
        except ValueError as err:
            raise ReportError(f"unparsed slack at {corner} in {path}") from err

        # OpenSTA gives a corner without a constrained path a slack of INF
        # (1e30 s), which the report prints as a number of over 40 digits
        for kind in ("setup", "hold"):
            value = fig[f"{corner}_{kind}"]
            if not math.isfinite(value) or abs(value) >= 1e6:
                raise ReportError(f"no {kind} path timed at {corner} in {path}")

    # Open nets in the same report
    fig["partly"], unrouted = open_nets(text, path)

    # Signal nets without a wire in the routed design. Each count can find a
    # net that the other does not (an undriven net, a wire that extraction
    # left out), so the larger one is kept.
    path = os.path.join(reports, "6_unit_checks.rpt")
    text = read_text(path)
    match = re.search(r"^nets signal (\d+) unrouted (\d+)$", text, re.M)
    if not match:
        raise ReportError(f"missing section nets in {path}")
    fig["nets"] = int(match.group(1))
    fig["unrouted"] = max(int(match.group(2)), unrouted)

    # Every step of the last run finished before the routed unit was written.
    # The final report and make pnr-retime write their logs (6_*) after it.
    odb_time = os.path.getmtime(odb)
    for name in sorted(os.listdir(logs)):
        path = os.path.join(logs, name)
        if name.endswith(".tmp.log"):
            raise ReportError(f"unfinished step in {path}")
        if not name.endswith(".log"):
            continue
        if re.search(r"^Command (exited with non-zero status|terminated by signal)",
                     read_text(path), re.M):
            raise ReportError(f"stopped step in {path}")
        if not name.startswith("6_") and os.path.getmtime(path) > odb_time:
            raise ReportError(f"{path} is newer than the routed unit")

    # Detailed-route DRC: the metric, the router's last count and the report
    path = os.path.join(logs, "5_2_route.json")
    route = read_json(path)
    drc_metric = int(number(route, "detailedroute__route__drc_errors", path))
    path = os.path.join(logs, "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", read_text(path))
    if not counts:
        raise ReportError(f"missing section violation count in {path}")
    drc_log = int(counts[-1])
    path = os.path.join(reports, "5_route_drc.rpt")
    drc_rpt = len(re.findall(r"^\s*violation type:", read_text(path), re.M))
    if not drc_metric == drc_log == drc_rpt:
        raise ReportError(
            f"router DRC counts disagree for {unit}: metric {drc_metric}, "
            f"log {drc_log}, report {drc_rpt}"
        )
    fig["drc"] = drc_metric
    return fig


# Flow steps with a metrics file, in order, and their metrics prefix
STEPS = [
    ("2_1_floorplan", "floorplan"),
    ("3_3_place_gp", "globalplace"),
    ("3_4_place_resized", "placeopt"),
    ("3_5_place_dp", "detailedplace"),
    ("4_1_cts", "cts"),
    ("5_1_grt", "globalroute"),
    ("5_2_route", "detailedroute"),
]


def last_figures(pnr_dir, unit):
    # Figures of an unfinished unit for the log only, never for a verdict.
    # The flow's own slack metrics are the worst over both corners.
    logs = os.path.join(pnr_dir, unit, "logs", PLATFORM, unit, VARIANT)
    if not os.path.isdir(logs):
        return "no flow logs"
    parts = []

    # Last step that wrote timing
    for step, prefix in reversed(STEPS):
        path = os.path.join(logs, f"{step}.json")
        if not os.path.isfile(path):
            continue
        try:
            metrics = read_json(path)
        except ReportError:
            continue
        if f"{prefix}__timing__setup__ws" not in metrics:
            continue
        value = {name: metrics.get(f"{prefix}__{name}") for name in (
            "design__instance__count__stdcell", "design__instance__area",
            "design__instance__utilization", "timing__setup__ws", "timing__hold__ws")}
        if any(not isinstance(item, (int, float)) for item in value.values()):
            parts.append(f"last timed step {step}, figures incomplete")
            break
        parts.append(
            f"last timed step {step}: "
            f"{value['design__instance__count__stdcell']:.0f} cells, "
            f"{value['design__instance__area']:.1f} um2, "
            f"util {100.0 * value['design__instance__utilization']:.1f} %, "
            f"setup {value['timing__setup__ws']:+.1f}, "
            f"hold {value['timing__hold__ws']:+.1f} (worst over WC and BC)"
        )
        break

    # Steps still running or stopped by an error or a signal
    for name in sorted(os.listdir(logs)):
        if name.startswith(("1_1_", "1_2_")) or not name.endswith(".log"):
            continue
        log = read_text(os.path.join(logs, name))
        if name.endswith(".tmp.log"):
            step, text = name[: -len(".tmp.log")], "unfinished step"
        elif re.search(r"^Command (exited with non-zero status|terminated by signal)", log, re.M):
            step, text = name[: -len(".log")], "stopped in step"
        else:
            continue
        text += f" {step}"
        if step == "5_2_route":
            passes = re.findall(r"Start (\d+)\S* optimization iteration", log)
            counts = re.findall(
                r"(?:Completing \d+% with|Number of violations =) (\d+)", log)
            if passes:
                text += f", detailed route pass {passes[-1]}"
            if counts:
                text += f", {counts[-1]} violations at its last count"
        signal = re.search(r"terminated by signal (\d+)", log)
        error = re.search(r"^\[ERROR (\S+)\]", log, re.M)
        if signal:
            text += f", killed by signal {signal.group(1)}"
        elif error:
            text += f", error {error.group(1)}"
        parts.append(text)
    return "; ".join(parts) if parts else "no timed step finished"


def misses(fig):
    out = []
    if fig["unrouted"]:
        out.append(f"{fig['unrouted']} unrouted")
    if fig["partly"]:
        out.append(f"{fig['partly']} partly routed")
    if fig["drc"]:
        out.append(f"{fig['drc']} DRC")
    if fig["unconstrained"]:
        out.append(f"{fig['unconstrained']} unconstrained endpoints")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            if math.copysign(1.0, fig[f"{corner}_{kind}"]) < 0:
                out.append(f"{kind} at {corner}")
    return out


def main(argv):
    if len(argv) >= 2 and argv[1] == "--stamp":
        if len(argv) != 3:
            print("usage: report.py --stamp <inputs.sha1>", file=sys.stderr)
            return 2
        try:
            write_stamp(argv[2], layout_inputs())
        except ReportError as err:
            print(f"ERROR {err}", file=sys.stderr)
            return 1
        return 0
    whole = len(argv) >= 2 and argv[1] == "--whole"
    if whole:
        argv = argv[:1] + argv[2:]
    if len(argv) < 3:
        print("usage: report.py [--whole] <pnr-dir> <unit> ...", file=sys.stderr)
        return 2
    pnr_dir, units = argv[1], argv[2:]
    head = (
        f"{'unit':<16} {'cells':>7} {'macros':>6} {'area um2':>9} {'util%':>6} "
        f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
        f"{'DRC':>5} {'unrouted':>8} {'partly':>6}  verdict"
    )
    lines = [head]
    status = 0
    passed = 0
    verdicts = {}
    for unit in units:
        try:
            fig = unit_figures(pnr_dir, unit)
        except ReportError as err:
            lines.append(f"{unit:<16} ERROR {err}")
            lines.append(f"{'':<16} {last_figures(pnr_dir, unit)}")
            verdicts[unit] = "error"
            status = 1
            continue
        miss = misses(fig)
        verdict = "pass" if not miss else "MISS " + ", ".join(miss)
        verdicts[unit] = "pass" if not miss else "miss"
        if miss:
            status = 1
        else:
            passed += 1
        lines.append(
            f"{unit:<16} {fig['cells']:>7} {fig['macros']:>6} {fig['area']:>9.1f} "
            f"{fig['util']:>6.1f} {fig['WC_setup']:>9.1f} {fig['WC_hold']:>8.1f} "
            f"{fig['BC_setup']:>9.1f} {fig['BC_hold']:>8.1f} {fig['drc']:>5} "
            f"{fig['unrouted']:>8} {fig['partly']:>6}  {verdict}"
        )

    # A split unit is judged only when every one of its runs was named
    for split, parts in SPLIT_UNITS.items():
        if not all(part in verdicts for part in parts):
            continue
        failed = [part for part in parts if verdicts[part] != "pass"]
        verdict = "pass" if not failed else "MISS in " + ", ".join(failed)
        lines.append(f"{split:<16} runs {', '.join(parts)}  {verdict}")

    # Every block of cvh_top, when the whole design was asked for
    if whole:
        for block, runs in BLOCKS.items():
            if not runs:
                lines.append(f"{block:<16} not laid out, no layout unit  MISS")
                status = 1
                continue
            failed = [run for run in runs if verdicts.get(run) != "pass"]
            verdict = "pass" if not failed else "MISS in " + ", ".join(failed)
            lines.append(f"{block:<16} {len(runs)} run{'s' if len(runs) > 1 else ''}  {verdict}")
    lines.append(f"slack in ps at {PERIOD_PS:g} ps; {passed} of {len(units)} units pass")
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    with open(os.path.join(pnr_dir, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
