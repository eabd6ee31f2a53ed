"""Run every run.sh below dv/unit or dv/formal and report a pass count."""

import argparse
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time

from known import summarize
from slots import Slots, child_env

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Longest first, by the CPU time of each script under make ci. A script missing from the list
# starts before these, because its time is not known yet.
LONGEST_FIRST = {
    "unit": ["cfg", "sched", "input", "evb_ring", "encoder", "evb_readout", "evb_cfg", "evb_pack",
             "select", "evb_trigger", "secded", "health", "timer", "tmr"],
    "formal": ["sched_guarantee", "sched_words", "sched_region", "sched_scan", "sched_slots",
               "evb_queue", "bank_swap", "evb_ring_row", "evb_stream", "tmr_voter"],
}


def run_one(script, build, timeout):
    name = script.parent.name
    out_dir = build / name
    out_dir.mkdir(parents=True, exist_ok=True)
    env = dict(child_env(os.environ), BUILD=str(out_dir), BUILD_DIR=str(out_dir), TMPDIR="/tmp")
    log = out_dir / "run.log"
    start = time.monotonic()

    # wait4 gives the CPU time of the script and everything it waited for
    with log.open("wb") as handle:
        proc = subprocess.Popen(["bash", str(script)], cwd=script.parent, env=env,
                                stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                proc.returncode = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.returncode = os.waitstatus_to_exitcode(os.wait4(proc.pid, 0)[1])
                return name, False, f"time-out after {timeout} s (log {log})"
            time.sleep(0.5)

    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    detail = f"({seconds:.0f} s, {cpu:.0f} s CPU, log {log})"
    if proc.returncode != 0:
        tail = log.read_text(errors="replace").strip().splitlines()[-5:]
        detail += "\n    " + "\n    ".join(tail)
    return name, proc.returncode == 0, detail


def start_order(kind, scripts):
    known = LONGEST_FIRST.get(kind, [])

    def rank(script):
        name = script.parent.name
        return (known.index(name) + 1 if name in known else 0, name)

    return sorted(scripts, key=rank)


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
    start = time.monotonic()
    slots = Slots(args.jobs)

    def held(script):
        try:
            return run_one(script, build, args.timeout)
        finally:
            slots.give()

    # Each script waits for its slot here, so the scripts start in the order of the list.
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        for script in start_order(args.kind, scripts):
            slots.take()
            jobs.append(pool.submit(held, script))
        for job in concurrent.futures.as_completed(jobs):
            name, ok, detail = job.result()
            results[f"{args.kind}:{name}"] = (ok, detail)
    print(f"{args.kind}: {len(scripts)} scripts in {time.monotonic() - start:.0f} s")
    return summarize(results)


if __name__ == "__main__":
    sys.exit(main())
