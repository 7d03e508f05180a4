#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Runs the top-level test list and tallies results
# ============================================================================
import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"

# Slowest tests first, from the last measured run, so that no long test starts
# late and runs alone at the end. Tests not named keep the order of the list.
SLOW_FIRST = (
    "err_timeout_default", "random_recall_hot", "err_inject_repeat", "hot_set",
    "atomic_mix", "exhaustion_full_set", "err_inject", "recover_random", "random_recall",
    "recover_random_bp", "random_recall_bp", "retry_saturated", "recall_request",
    "race_evict_recall", "recall_writeback", "reset_recall",
)


def read_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line.split())
    return entries


# A build with coverage points runs a test several times slower than a plain
# one, so its tests get this many times the wall-clock time-out
COVERAGE_SLOWDOWN = 5


def covered_build(build, size):
    """True if the size was built with coverage points (dv/top/Makefile COVERAGE)."""
    options = pathlib.Path(build) / size / "options"
    return options.is_file() and "--coverage" in options.read_text()


def data_file(build, name):
    return pathlib.Path(build) / "coverage" / "data" / f"{name}.dat"


def run_one(build, entry, timeout, logs):
    name, scenario, seed, size, *options = entry
    binary = pathlib.Path(build) / size / "Vcvh_top"
    command = [str(binary), "--test", scenario, "--seed", seed, *[o for o in options if o != "long"],
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    log = logs / f"{name}.log"
    environment = dict(os.environ)
    if covered_build(build, size):
        environment["TB_COVERAGE_FILE"] = str(data_file(build, name))
        timeout *= COVERAGE_SLOWDOWN
    started = time.time()
    cpu = 0.0
    status = None
    try:
        output, status, cpu = run_timed(command, timeout, environment)
        passed = status == 0 and "RESULT PASS" in output
        if status is None:
            output += f"\nTIMEOUT after {timeout} s\n"
        elif status < 0:
            output += f"\ncrashed with signal {-status}\n"
    except OSError as error:
        output = f"cannot run {binary}: {error}\n"
        passed = False
    log.write_text(" ".join(command) + "\n" + output + f"CPU {cpu:.2f} s\n")
    return name, seed, passed, status, time.time() - started, cpu, output


def run_timed(command, timeout, environment):
    """Output, exit status (None after a time-out) and CPU seconds of one run.
    The child is reaped with wait4 for its own user and system time, which
    subprocess.run does not report."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=ROOT, env=environment)
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(process.stdout.read()))
    reader.start()
    timer = threading.Timer(timeout, process.kill)
    timer.start()
    _, wait_status, usage = os.wait4(process.pid, 0)
    expired = not timer.is_alive()
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(wait_status)
    reader.join()
    process.stdout.close()
    output = b"".join(chunks).decode(errors="replace")
    return output, None if expired else process.returncode, usage.ru_utime + usage.ru_stime


# ----------------------------------------------------------------------------
# Known failures
# ----------------------------------------------------------------------------
def known_failing():
    """Name: (quoted error text, reason) of each entry of known_failing.txt.
    An entry without a quoted text gets None, so that its test fails."""
    known = {}
    for fields in read_list(CASES / "known_failing.txt"):
        match = re.fullmatch(r'"([^"]+)"\s*(.*)', " ".join(fields[1:]))
        known[fields[0]] = (match.group(1), match.group(2)) if match else (None, " ".join(fields[1:]))
    return known


def first_error(output, status):
    """The line that says why the run failed. A time-out, crash or assertion
    comes ahead of the ERROR lines, because it stopped the run."""
    lines = output.splitlines()
    stopped = [line for line in lines if line.startswith(("TIMEOUT after", "crashed with signal")) or "%Error" in line]
    errors = [line for line in lines if line.startswith(("ERROR", "cannot"))]
    return (stopped + errors + [f"exit status {status} and no error line"])[0]


def fails_as_listed(output, status, text):
    """True if the run ended in its own RESULT FAIL line, with no time-out,
    crash or assertion, and its first ERROR line holds the listed text."""
    if text is None or status != 1 or "%Error" in output:
        return False
    if not re.search(r"^RESULT FAIL ", output, re.MULTILINE):
        return False
    first = next((line for line in output.splitlines() if line.startswith("ERROR")), "")
    return text in " ".join(first.split())


# ----------------------------------------------------------------------------
# Coverage checks of a whole run
# ----------------------------------------------------------------------------
def coverage_checks(build, runs, sizes=()):
    """runs: (entry, passed) of every test of the run. The test plan is checked
    against the COVER lines of the passed tests, and the RTL coverage of each
    size in sizes against its data files. Each check counts as one test."""
    import coverage

    passed = failed = 0
    known = known_failing()
    logs = build / "logs"
    started = time.time()

    # The seeded testbench fault of a self-check run is no design behaviour
    counted = [(entry[0], logs / f"{entry[0]}.log") for entry, ok in runs
               if ok and entry[0] not in known and not any(option.startswith("--tb-fault") for option in entry[4:])]
    try:
        missed = coverage.plan_check(counted)
    except (OSError, ValueError) as error:
        missed = [str(error)]
    if missed:
        print(f"FAIL  coverage_plan {len(missed)} points below their count ({time.time() - started:.0f} s)")
        failed += 1
    else:
        print(f"PASS  coverage_plan ({time.time() - started:.0f} s)")
        passed += 1

    for size in sizes:
        started = time.time()
        entries = [entry for entry, ok in runs if entry[3] == size and ok and entry[0] not in known]
        problems = []
        if not covered_build(build, size):
            problems.append(f"build {size} has no coverage points")
        files = []
        for entry in entries:
            path = data_file(build, entry[0])
            if path.is_file():
                files.append(path)
            else:
                problems.append(f"{entry[0]} wrote no coverage data")
        if files and not problems:
            try:
                problems += coverage.rtl_check(build / "coverage", files)
            except (OSError, ValueError, subprocess.CalledProcessError) as error:
                problems.append(f"merge failed: {error}")
        if not entries:
            problems.append(f"no test of build {size} passed")
        if problems:
            print(f"FAIL  coverage_rtl_{size} {'; '.join(problems[:5])} ({time.time() - started:.0f} s)")
            failed += 1
        else:
            print(f"PASS  coverage_rtl_{size} {len(files)} data files ({time.time() - started:.0f} s)")
            passed += 1
    return passed, failed


def last_run(build):
    """(entry, passed) of the tests of the list whose log the last run left."""
    runs = []
    for entry in read_list(CASES / "top_tests.txt"):
        log = build / "logs" / f"{entry[0]}.log"
        if log.is_file():
            runs.append((entry, "RESULT PASS" in log.read_text(errors="replace")))
    return runs


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "top"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--coverage", nargs="*", default=[], metavar="SIZE",
                        help="sizes whose RTL coverage is merged and checked after a run of the whole list")
    arguments = parser.parse_args()

    long_runs = os.environ.get("LONG", "0") == "1"
    entries = read_list(CASES / "top_tests.txt")
    known = known_failing()
    if arguments.only:
        entries = [entry for entry in entries if entry[0] in arguments.only]
    selected = [entry for entry in entries if long_runs or "long" not in entry[4:]]
    for entry in entries:
        if entry not in selected:
            print(f"SKIP  {entry[0]} seed={entry[2]} (long run, LONG=1 runs it)")

    rank = {name: position for position, name in enumerate(SLOW_FIRST)}
    order = sorted(selected, key=lambda entry: rank.get(entry[0], len(rank)))

    build = pathlib.Path(arguments.build)
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    data = build / "coverage" / "data"
    data.mkdir(parents=True, exist_ok=True)
    if not arguments.only:
        for stale in list(data.glob("*.dat")) + list(logs.glob("*.log")):
            stale.unlink()
    for entry in order:
        data_file(build, entry[0]).unlink(missing_ok=True)
    passed = failed = expected = 0
    total_cpu = 0.0
    runs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, arguments.build, entry, arguments.timeout, logs) for entry in order]
        for entry, future in zip(order, futures):
            name, seed, ok, status, seconds, cpu, output = future.result()
            total_cpu += cpu
            runs.append((entry, ok))
            timing = f"({seconds:.0f} s, cpu {cpu:.1f} s)"
            if ok and name in known:
                print(f"XPASS {name} seed={seed} {timing} listed as failing: {known[name][1]}")
                failed += 1
            elif ok:
                print(f"PASS  {name} seed={seed} {timing}")
                passed += 1
            elif name in known and fails_as_listed(output, status, known[name][0]):
                print(f"XFAIL {name} seed={seed} {timing} {known[name][1]}")
                expected += 1
            elif name in known:
                listed = f'"{known[name][0]}"' if known[name][0] else "no quoted error text"
                print(f"FAIL  {name} seed={seed} {timing} {first_error(output, status)} (listed as failing with {listed})")
                failed += 1
            else:
                print(f"FAIL  {name} seed={seed} {timing} {first_error(output, status)}")
                failed += 1

    print(f"cpu of the tests: {total_cpu:.0f} s")

    # The plan and the RTL figures stand only for a run of the whole list
    if arguments.only:
        print("coverage: not checked for a run of part of the list")
    else:
        more_passed, more_failed = coverage_checks(build, runs, arguments.coverage)
        passed += more_passed
        failed += more_failed
    print(f"{expected} known failures reported as XFAIL, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
