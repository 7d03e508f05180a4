#!/usr/bin/env python3
# ============================================================================
# run_unit_faults.py
# Unit proofs against their deliberately broken copies
# ============================================================================
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "unit_faults.tsv"
TREE = ["rtl/include", "rtl/common", "rtl/slice", "rtl/chk", "dv/formal"]
COLUMNS = ["unit", "name", "file", "old", "new", "job", "asserts"]

# Failure lines of smtbmc and of the abc engines
FAILED = [re.compile(r"Assert failed in \S+: (\S+)"),
          re.compile(r"failed assertion (\S+)"),
          re.compile(r"Assert (\S+) failed")]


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
        row["asserts"] = row["asserts"].split()
        job = row["job"].split()
        if len(job) != 2 or not job[0].endswith(".sby"):
            raise RuntimeError(f"{path.name}:{number}: job '{row['job']}' is not an sby file and a task")
        row["sby"], row["task"] = job
        rows.append(row)
    return rows


def make_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    for part in TREE:
        source = ROOT / part
        target = work / part
        target.parent.mkdir(parents=True, exist_ok=True)
        if source.is_dir():
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    target = work / row["file"]
    text = target.read_text()
    found = text.count(row["old"])
    if found != 1:
        raise RuntimeError(f"old text found {found} times in {row['file']}")
    target.write_text(text.replace(row["old"], row["new"]))

    # Keep only the listed assertions, so that the copy is caught by them
    sby = work / row["sby"]
    text = sby.read_text()
    keep = " ".join(f"*/*{name}" for name in row["asserts"])
    lines = f"select -set keep {keep}\nchformal -assert -remove */t:$check @keep %d\n"
    if "\n[files]" not in text:
        raise RuntimeError(f"{row['sby']} has no [files] section")
    sby.write_text(text.replace("\n[files]", "\n" + lines + "\n[files]", 1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal" / "unit_faults"))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--timeout", type=int, default=1800)
    arguments = parser.parse_args()
    rows = read_rows(TABLE)
    if arguments.only:
        rows = [row for row in rows if row["name"] in arguments.only]
    if not rows:
        print("no rows to run")
        return 1
    build = pathlib.Path(arguments.build)
    build.mkdir(parents=True, exist_ok=True)
    caught = 0
    for row in rows:
        work = build / row["name"]
        log = build / f"{row['name']}.log"
        started = time.time()
        try:
            make_copy(row, work)
        except (OSError, RuntimeError) as error:
            print(f"MISSED {row['unit']} {row['name']}: {error}")
            continue
        sby = work / row["sby"]
        command = ["sby", "-f", "--prefix", str(work / "run"), sby.name, row["task"]]
        try:
            with log.open("w") as output:
                subprocess.run(command, cwd=sby.parent, stdout=output,
                               stderr=subprocess.STDOUT, timeout=arguments.timeout)
        except subprocess.TimeoutExpired:
            print(f"MISSED {row['unit']} {row['name']}: time-out after {arguments.timeout} s")
            continue
        text = log.read_text()
        failed = set()
        for pattern in FAILED:
            failed.update(name.split(".")[-1] for name in pattern.findall(text))
        status = re.findall(r"DONE \((\w+), rc=\d+\)", text)
        seconds = time.time() - started
        listed = [name for name in failed if name in row["asserts"]]
        if status and status[-1] == "FAIL" and listed:
            caught += 1
            print(f"CAUGHT {row['unit']} {row['name']} ({seconds:.0f} s): {', '.join(sorted(listed))}")
        else:
            print(f"MISSED {row['unit']} {row['name']} ({seconds:.0f} s): status "
                  f"{status[-1] if status else 'none'}, failed {sorted(failed) or 'none'}, see {log}")
    print(f"{caught} of {len(rows)} broken copies caught")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
