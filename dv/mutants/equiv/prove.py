#!/usr/bin/env python3
"""Prove a mutant equivalent to the RTL with eqy: gold is the tree, gate a copy with the mutant."""

import argparse
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE.parent / "mutants.tsv"
PASS_LINE = "Successfully proved designs equivalent"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--config", help="eqy file, <mutant>.eqy here by default")
    parser.add_argument("mutant")
    args = parser.parse_args()

    config = pathlib.Path(args.config).resolve() if args.config else HERE / f"{args.mutant}.eqy"
    if not config.exists():
        print(f"{args.mutant}: no {config.name}")
        return 1
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == args.mutant]
    if len(rows) != 1:
        print(f"{args.mutant}: not exactly one row in {TABLE.name}")
        return 1
    row = rows[0]

    # gold is the tree itself, gate a copy of rtl/ with the one line changed
    work = pathlib.Path(args.build).resolve() / args.mutant
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(ROOT / "rtl")
    shutil.copytree(ROOT / "rtl", work / "gate")
    path = work / "gate" / pathlib.Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        print(f"{args.mutant}: line {row['line']} of {row['file']} no longer holds the mutated text")
        return 1
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    log = work / "eqy.log"
    command = ["eqy", "-f", "-j", "2", "-d", str(work / "eqy"), str(config)]
    # eqy runs its partitions through make, so a time-out ends the whole group
    with log.open("w") as out:
        proc = subprocess.Popen(command, cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        try:
            proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            print(f"{args.mutant}: undecided after {args.timeout} s, see {log}")
            return 1
    text = log.read_text()
    if proc.returncode != 0 or PASS_LINE not in text:
        print(f"{args.mutant}: not proved (eqy exit {proc.returncode}), see {log}")
        return 1
    print(f"{args.mutant}: equivalent to the RTL, see {log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
