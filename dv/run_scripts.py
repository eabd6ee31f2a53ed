"""Run every run.sh below dv/unit or dv/formal and report a pass count."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

from known import summarize

ROOT = pathlib.Path(__file__).resolve().parent.parent


def run_one(script, build, timeout):
    name = script.parent.name
    out_dir = build / name
    out_dir.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, BUILD=str(out_dir), BUILD_DIR=str(out_dir), TMPDIR="/tmp")
    start = time.monotonic()
    try:
        proc = subprocess.run(["bash", str(script)], cwd=script.parent, env=env,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return name, False, f"time-out after {timeout} s"
    (out_dir / "run.log").write_bytes(proc.stdout)
    seconds = time.monotonic() - start
    detail = f"({seconds:.0f} s, log {out_dir / 'run.log'})"
    if proc.returncode != 0:
        tail = proc.stdout.decode(errors="replace").strip().splitlines()[-5:]
        detail += "\n    " + "\n    ".join(tail)
    return name, proc.returncode == 0, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["unit", "formal"])
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    scripts = sorted((ROOT / "dv" / args.kind).glob("*/run.sh"))
    if not scripts:
        print(f"no {args.kind} scripts found")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, script, build, args.timeout) for script in scripts]
        for job in concurrent.futures.as_completed(jobs):
            name, ok, detail = job.result()
            results[f"{args.kind}:{name}"] = (ok, detail)
    return summarize(results)


if __name__ == "__main__":
    sys.exit(main())
