#!/usr/bin/env python3
# ============================================================================
# run_test_faults.py
# Top-level tests against deliberately broken unit copies
# ============================================================================
import argparse
import os
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "top" / "test_faults.tsv"
TEST_LIST = ROOT / "dv" / "tests" / "cases" / "top_tests.txt"
TREE = ["rtl", "dv/top"]
COLUMNS = ["name", "file", "old", "new", "build", "test", "expected"]

FAILED = re.compile(r"Assertion failed in (\S+?):")

# A top-level build takes a few GB, so a row waits while less is free
MIN_AVAILABLE_GB = 7


def read_rows(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise RuntimeError(f"{path.name}:{number}: {len(fields)} columns, {len(COLUMNS)} expected")
        row = dict(zip(COLUMNS, fields))
        row["old"] = row["old"].replace("\\n", "\n").replace("\\t", "\t")
        row["new"] = row["new"].replace("\\n", "\n").replace("\\t", "\t")
        rows.append(row)
    return rows


def read_tests():
    tests = {}
    for line in TEST_LIST.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, scenario, seed, size, *options = line.split()
            tests[name] = (scenario, seed, size, [o for o in options if o != "long"])
    return tests


def make_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    for part in TREE:
        shutil.copytree(ROOT / part, work / part, ignore=shutil.ignore_patterns("__pycache__"))
    target = work / row["file"]
    text = target.read_text()
    found = text.count(row["old"])
    if found != 1:
        raise RuntimeError(f"old text found {found} times in {row['file']}")
    target.write_text(text.replace(row["old"], row["new"]))


def wait_for_memory():
    while True:
        for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                available = int(line.split()[1]) / 1024 / 1024
        if available >= MIN_AVAILABLE_GB:
            return
        print(f"waiting: {available:.1f} GB available", flush=True)
        time.sleep(60)


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run(command, log, timeout, environment=None, cwd=None):
    with log.open("w") as output:
        try:
            result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, timeout=timeout,
                                    env=environment, cwd=cwd)
            return result.returncode
        except subprocess.TimeoutExpired:
            output.write(f"\nTIMEOUT after {timeout} s\n")
            return None


def run_test(command, log, timeout, expected):
    """Exit status of the test, or "stopped" once the expected assertion has
    failed. A failed assertion makes the result FAIL in an env-only run, so
    the rest of the run cannot change the verdict."""
    with log.open("w") as output:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=ROOT,
                                   text=True, errors="replace")
        timed_out = threading.Event()

        def expire():
            timed_out.set()
            process.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        status = None
        for line in process.stdout:
            output.write(line)
            found = FAILED.search(line)
            if found and found.group(1).split(".")[-1] == expected:
                process.kill()
                status = "stopped"
                output.write(f"STOPPED by the runner after {expected} failed\n")
                break
        process.stdout.close()
        code = process.wait()
        timer.cancel()
        if status is None and not timed_out.is_set():
            status = code
        elif status is None:
            output.write(f"\nTIMEOUT after {timeout} s\n")
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "test_faults"))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--jobs", default=os.environ.get("JOBS", "2"))
    parser.add_argument("--copt", default="-O1")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--keep", action="store_true", help="keep each copy and its model")
    arguments = parser.parse_args()

    rows = read_rows(TABLE)
    if arguments.only:
        rows = [row for row in rows if row["name"] in arguments.only]
    if not rows:
        print("no rows to run")
        return 1
    tests = read_tests()
    build = pathlib.Path(arguments.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Compiler cache shared with the plain builds, so that the testbench
    # objects of every copy are taken from it
    environment = dict(os.environ)
    environment.setdefault("OBJCACHE", "ccache")
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    environment.setdefault("CCACHE_BASEDIR", str(ROOT))
    environment["CCACHE_NOHASHDIR"] = "1"

    caught = 0
    cpu_total = 0.0
    started_all = time.time()
    for row in rows:
        work = build / row["name"]
        started = time.time()
        cpu_start = child_cpu()
        if row["test"] not in tests:
            print(f"MISSED {row['name']}: test {row['test']} is not in {TEST_LIST.name}")
            continue
        scenario, seed, size, options = tests[row["test"]]
        if size != row["build"]:
            print(f"MISSED {row['name']}: test {row['test']} runs on {size}, the row names {row['build']}")
            continue
        try:
            make_copy(row, work)
        except (OSError, RuntimeError) as error:
            print(f"MISSED {row['name']}: {error}")
            continue

        wait_for_memory()
        build_log = build / f"{row['name']}.build.log"
        status = run(["make", "-C", str(work / "dv" / "top"), f"BUILD={work / 'build' / 'top'}", f"SIZES={size}",
                      f"JOBS={arguments.jobs}", f"COPT={arguments.copt}"], build_log, 3600, environment)
        binary = work / "build" / "top" / size / "Vcvh_top"
        if status != 0 or not binary.exists():
            print(f"MISSED {row['name']}: build failed, see {build_log}")
            continue

        test_log = build / f"{row['name']}.log"
        command = [str(binary), "--test", scenario, "--seed", seed, *options, "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}"]
        status = run_test(command, test_log, arguments.timeout, row["expected"])
        text = test_log.read_text(errors="replace")
        names = [path.split(".")[-1] for path in FAILED.findall(text)]
        failed = status == "stopped" or (status is not None and (status != 0 or "RESULT PASS" not in text))
        seconds = time.time() - started
        cpu = child_cpu() - cpu_start
        cpu_total += cpu
        where = "first" if names and names[0] == row["expected"] else f"after {names[0]}" if names else ""
        if failed and row["expected"] in names:
            caught += 1
            print(f"CAUGHT {row['name']} ({seconds:.0f} s, cpu {cpu:.0f} s): {row['expected']} fired, {where}, "
                  f"{len(set(names))} assertions in all")
        else:
            print(f"MISSED {row['name']} ({seconds:.0f} s, cpu {cpu:.0f} s): test {'failed' if failed else 'passed'}, "
                  f"assertions {sorted(set(names)) or 'none'}, see {test_log}")
        if not arguments.keep:
            shutil.rmtree(work, ignore_errors=True)

    print(f"{caught} of {len(rows)} broken copies caught by their rule in {time.time() - started_all:.0f} s, "
          f"cpu {cpu_total:.0f} s")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
