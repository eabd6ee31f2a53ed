"""Lint and elaborate every parameter pair, then run the sweep cases."""

import argparse
import concurrent.futures
import os
import pathlib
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
                           cwd=ROOT)
    return status or cases.returncode


if __name__ == "__main__":
    sys.exit(main())
