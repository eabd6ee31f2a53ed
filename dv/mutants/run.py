"""Apply each mutant of a joined unit to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from known import known_failures  # noqa: E402
from run_scripts import LONGEST_FIRST  # noqa: E402
from slots import Slots, child_env  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
JOINED = HERE / "joined.txt"
MAX_WAIVED = 2


def joined_units():
    if not JOINED.exists():
        raise SystemExit(f"missing {JOINED}")
    units = {}
    for line in JOINED.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, _, reason = line.partition(" ")
            units[unit] = reason.strip()
    return units


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = dest / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return "line-gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "line-gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def test_command(test, tree, build):
    kind, _, name = test.partition(":")
    if kind == "unit":
        return ["bash", str(tree / "dv" / "unit" / name / "run.sh")], tree / "dv" / "unit" / name
    if kind in ("top", "evb"):
        block = ["--block", "evb"] if kind == "evb" else []
        return [sys.executable, str(tree / "dv" / "run_tests.py"), "--build", str(build / "tb"),
                "--filter", f"^{name}$", "--jobs", "1"] + block, tree
    raise SystemExit(f"unknown test kind in {test}")


def run_one(row, build_root, timeout):
    build = build_root / row["id"]
    tree = build / "tree"
    copy_tree(tree)
    status = apply(row, tree)
    if status:
        return row["id"], status, ""
    top, file_list = (("vae_evb_top", "evb.f") if row["unit"].startswith("evb")
                      else ("vae_top", "vae.f"))
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--top-module", top,
                           "-F", str(tree / "rtl" / file_list)], capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "no-build", lint.stderr.strip().splitlines()[-1:]
    command, cwd = test_command(row["test"], tree, build)
    env = dict(child_env(os.environ), BUILD=str(build / "work"), BUILD_DIR=str(build / "work"),
               TMPDIR="/tmp")
    try:
        proc = subprocess.run(command, cwd=cwd, env=env, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "time-out", f"after {timeout} s (wall clock, not a kill)"
    (build / "test.log").write_text(proc.stdout + proc.stderr)
    return row["id"], "killed" if proc.returncode != 0 else "survived", str(build / "test.log")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", help="run one mutant id")
    args = parser.parse_args()
    if not TABLE.exists():
        print(f"missing {TABLE}")
        return 1
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    units = joined_units()
    waived = [row for row in rows if row["waiver"] and not row["waiver"].startswith("equivalent, proved by")]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} mutants waived without a proof, at most {MAX_WAIVED} allowed")
        return 1
    selected = [row for row in rows if row["unit"] in units and not row["waiver"]]
    if args.only:
        selected = [row for row in rows if row["id"] == args.only]
    skipped = [row for row in rows if row["unit"] not in units]

    # Mutants start in the order of their unit scripts' run times, longest first.
    order = LONGEST_FIRST["unit"]

    def rank(row):
        kind, _, name = row["test"].partition(":")
        return order.index(name) + 1 if kind == "unit" and name in order else 0

    selected.sort(key=rank)
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    results = {}
    began = time.monotonic()
    slots = Slots(args.jobs)

    def held(row):
        try:
            return run_one(row, build_root, args.timeout)
        finally:
            slots.give()

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        for row in selected:
            slots.take()
            jobs.append(pool.submit(held, row))
        for job in concurrent.futures.as_completed(jobs):
            mutant, status, detail = job.result()
            results[mutant] = (status, detail)
    known = known_failures()
    killed = 0
    bad = 0
    for row in rows:
        if row["id"] in results:
            status, detail = results[row["id"]]
            listed = status != "killed" and f"mutant:{row['id']}" in known
            killed += status == "killed"
            bad += status != "killed" and not listed
            note = " (listed in doc/known_issues.rst)" if listed else ""
            print(f"{row['id']} {row['unit']} {status}{note} {row['file']}:{row['line']} {detail}")
        elif row["waiver"]:
            print(f"{row['id']} {row['unit']} waived: {row['waiver']}")
    for row in skipped:
        print(f"{row['id']} {row['unit']} not run: unit has not joined CI")
    print(f"mutants: {len(selected)} run in {time.monotonic() - began:.0f} s")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
