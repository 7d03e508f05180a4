#!/usr/bin/env python3
# ============================================================================
# run_slice_faults.py
# Slice proof against its deliberately broken copies
# ============================================================================
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
TREE = ["rtl/include", "rtl/common", "rtl/slice", "rtl/chk/cvh_owner_chk.sv",
        "dv/formal/cvh_slice_prop.sv", "dv/formal/cvh_slice.sby"]


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, file, old, new, asserts, depth, fault = line.split("\t")
        rows.append(dict(name=name, file=file, old=old.replace("\\n", "\n"),
                         new=new.replace("\\n", "\n"), asserts=asserts.split(),
                         depth=int(depth), fault=fault))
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
    if text.count(row["old"]) != 1:
        raise RuntimeError(f"old text found {text.count(row['old'])} times in {row['file']}")
    target.write_text(text.replace(row["old"], row["new"]))

    # Bounded run of the listed assertions only
    sby = (work / "dv/formal/cvh_slice.sby").read_text()
    sby, found = re.subn(r"^bmc: depth \d+$", f"bmc: depth {row['depth']}", sby, flags=re.M)
    if found != 1:
        raise RuntimeError(f"bmc depth found {found} times in cvh_slice.sby")
    if "memory_map\n" not in sby:
        raise RuntimeError("no memory_map line in cvh_slice.sby")
    keep = " ".join(f"cvh_slice_prop/*{name}" for name in row["asserts"])
    sby = sby.replace("memory_map\n", "memory_map\nflatten\n"
                      f"select -set keep {keep}\n"
                      "chformal -assert -remove cvh_slice_prop/t:$check @keep %d\n", 1)
    (work / "dv/formal/cvh_slice.sby").write_text(sby)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal" / "faults"))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--timeout", type=int, default=3600)
    arguments = parser.parse_args()
    rows = read_rows(FORMAL / "slice_faults.tsv")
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
        started = time.time()
        try:
            make_copy(row, work)
        except (OSError, RuntimeError) as error:
            print(f"ERROR {row['name']}: {error}")
            continue
        log = build / f"{row['name']}.log"
        try:
            with log.open("w") as output:
                subprocess.run(["sby", "-f", "--prefix", str(work / "run"), "cvh_slice.sby", "bmc"],
                               cwd=work / "dv/formal", stdout=output, stderr=subprocess.STDOUT,
                               timeout=arguments.timeout)
        except subprocess.TimeoutExpired:
            print(f"MISSED {row['name']}: time-out after {arguments.timeout} s, see {log}")
            continue
        text = log.read_text()
        failed = re.findall(r"Assert failed in \S+: (\S+)", text)
        status = re.search(r"DONE \((\w+), rc=\d+\)", text)
        seconds = time.time() - started
        if status and status.group(1) == "FAIL" and any(
                any(name in failure for name in row["asserts"]) for failure in failed):
            caught += 1
            print(f"CAUGHT {row['name']} ({seconds:.0f} s): {', '.join(sorted(set(failed)))}")
        else:
            print(f"MISSED {row['name']} ({seconds:.0f} s): status "
                  f"{status.group(1) if status else 'none'}, see {log}")
    print(f"{caught} of {len(rows)} broken copies caught")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
