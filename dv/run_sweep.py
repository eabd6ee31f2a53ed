"""Lint and elaborate every parameter pair, then run the sweep cases."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

from known import summarize

ROOT = pathlib.Path(__file__).resolve().parent.parent
PAIRS = [(modules, lanes) for modules in range(1, 4) for lanes in range(4, 9)]


def check(target, modules, lanes, build):
    out = build / f"{target}_m{modules}_l{lanes}"
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    proc = subprocess.run(["make", "-s", target, f"N_MODULES={modules}", f"N_LANES={lanes}",
                           f"BUILD={out}"], cwd=ROOT, env=env, capture_output=True, text=True)
    (out / "log").write_text(proc.stdout + proc.stderr)
    return f"{target}:m{modules}_l{lanes}", proc.returncode == 0, f"(log {out / 'log'})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(check, target, modules, lanes, build)
                for target in ("lint", "elab") for modules, lanes in PAIRS]
        for job in concurrent.futures.as_completed(jobs):
            name, ok, detail = job.result()
            results[name] = (ok, detail)
    status = summarize(results)
    cases = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build",
                            str(build / "tb"), "--jobs", str(args.jobs), "--filter", "^sweep_"],
                           cwd=ROOT, capture_output=True, text=True)
    print(cases.stdout + cases.stderr, end="")

    # TABLE
    verdicts = {}
    for line in cases.stdout.splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN-FAIL) top:sweep_(m\d+_l\d+)\b", line)
        if match:
            verdicts[match.group(2)] = match.group(1).lower()
    print("\n| build | lint | elab | case | result |")
    print("|---|---|---|---|---|")
    missing = 0
    for modules, lanes in PAIRS:
        pair = f"m{modules}_l{lanes}"
        row = ["pass" if results[f"{target}:{pair}"][0] else "fail" for target in ("lint", "elab")]
        row.append(verdicts.get(pair, "no result"))
        missing += pair not in verdicts
        overall = "pass" if row == ["pass", "pass", "pass"] else "fail"
        print(f"| N_MODULES={modules} N_LANES={lanes} | " + " | ".join(row) + f" | {overall} |")
    if missing:
        print(f"{missing} sweep builds have no case result")
    return 1 if status or cases.returncode or missing else 0


if __name__ == "__main__":
    sys.exit(main())
