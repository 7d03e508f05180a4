#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Runs the top-level test list and tallies results
# ============================================================================
import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"

# Slowest tests first, from the last measured run, so that no long test starts
# late and runs alone at the end. Tests not named keep the order of the list.
SLOW_FIRST = (
    "err_timeout_default", "random_recall_hot", "race_evict_recall", "err_inject_repeat",
    "recall_writeback", "hot_set", "atomic_mix", "exhaustion_full_set", "err_inject",
    "recover_random", "random_recall", "recover_random_bp", "random_recall_bp",
    "retry_saturated", "recall_request", "reset_recall",
)


def read_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line.split())
    return entries


def run_one(build, entry, timeout, logs):
    name, scenario, seed, size, *options = entry
    binary = pathlib.Path(build) / size / "Vcvh_top"
    command = [str(binary), "--test", scenario, "--seed", seed, *[o for o in options if o != "long"],
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    log = logs / f"{name}.log"
    started = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=timeout, cwd=ROOT)
        output = result.stdout.decode(errors="replace")
        passed = result.returncode == 0 and "RESULT PASS" in output
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") + f"\nTIMEOUT after {timeout} s\n"
        passed = False
    except OSError as error:
        output = f"cannot run {binary}: {error}\n"
        passed = False
    log.write_text(" ".join(command) + "\n" + output)
    return name, seed, passed, time.time() - started, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "top"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*")
    arguments = parser.parse_args()

    long_runs = os.environ.get("LONG", "0") == "1"
    entries = read_list(CASES / "top_tests.txt")
    known = {}
    for fields in read_list(CASES / "known_failing.txt"):
        known[fields[0]] = " ".join(fields[1:])
    if arguments.only:
        entries = [entry for entry in entries if entry[0] in arguments.only]
    selected = [entry for entry in entries if long_runs or "long" not in entry[4:]]
    for entry in entries:
        if entry not in selected:
            print(f"SKIP  {entry[0]} seed={entry[2]} (long run, LONG=1 runs it)")

    rank = {name: position for position, name in enumerate(SLOW_FIRST)}
    order = sorted(selected, key=lambda entry: rank.get(entry[0], len(rank)))

    logs = pathlib.Path(arguments.build) / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, arguments.build, entry, arguments.timeout, logs) for entry in order]
        for future in futures:
            name, seed, ok, seconds, output = future.result()
            if name in known:
                if ok:
                    print(f"XPASS {name} seed={seed} ({seconds:.0f} s) listed as failing: {known[name]}")
                    failed += 1
                else:
                    print(f"XFAIL {name} seed={seed} ({seconds:.0f} s) {known[name]}")
                continue
            if ok:
                print(f"PASS  {name} seed={seed} ({seconds:.0f} s)")
                passed += 1
            else:
                first_error = next((line for line in output.splitlines() if line.startswith(("ERROR", "TIMEOUT", "cannot"))), "")
                print(f"FAIL  {name} seed={seed} ({seconds:.0f} s) {first_error}")
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
