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

# The concentrator's lint and elab targets check the event buffer too, at its default size.
BLOCKS = {
    "vae": {"parameter": "N_LANES", "letter": "l", "sizes": range(4, 9), "prefix": "top",
            "targets": {"lint": "lint", "elab": "elab"}},
    "evb": {"parameter": "EVENTS", "letter": "e", "sizes": (4, 8, 16, 32), "prefix": "evb",
            "targets": {"lint": "lint-evb", "elab": "elab-evb"}},
}


def check(block, step, modules, size, build):
    label = f"m{modules}_{block['letter']}{size}"
    out = build / f"{step}_{label}"
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    proc = subprocess.run(["make", "-s", block["targets"][step], f"N_MODULES={modules}",
                           f"{block['parameter']}={size}", f"BUILD={out}"],
                          cwd=ROOT, env=env, capture_output=True, text=True)
    (out / "log").write_text(proc.stdout + proc.stderr)
    return f"{step}:{label}", proc.returncode == 0, f"(log {out / 'log'})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="vae")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    block = BLOCKS[args.block]
    letter = block["letter"]
    pairs = [(modules, size) for modules in range(1, 4) for size in block["sizes"]]
    build = pathlib.Path(args.build).resolve()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(check, block, step, modules, size, build)
                for step in ("lint", "elab") for modules, size in pairs]
        for job in concurrent.futures.as_completed(jobs):
            name, ok, detail = job.result()
            results[name] = (ok, detail)
    status = summarize(results)
    cases = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--block",
                            args.block, "--build", str(build / "tb"), "--jobs", str(args.jobs),
                            "--filter", "^sweep_"], cwd=ROOT, capture_output=True, text=True)
    print(cases.stdout + cases.stderr, end="")

    # TABLE
    verdicts = {}
    verdict = re.compile(rf"^(PASS|FAIL|KNOWN-FAIL) {block['prefix']}:sweep_(m\d+_{letter}\d+)\b")
    for line in cases.stdout.splitlines():
        match = verdict.match(line)
        if match:
            verdicts[match.group(2)] = match.group(1).lower()
    print("\n| build | lint | elab | case | result |")
    print("|---|---|---|---|---|")
    missing = 0
    for modules, size in pairs:
        pair = f"m{modules}_{letter}{size}"
        row = ["pass" if results[f"{step}:{pair}"][0] else "fail" for step in ("lint", "elab")]
        row.append(verdicts.get(pair, "no result"))
        missing += pair not in verdicts
        overall = "pass" if row == ["pass", "pass", "pass"] else "fail"
        print(f"| N_MODULES={modules} {block['parameter']}={size} | " + " | ".join(row)
              + f" | {overall} |")
    if missing:
        print(f"{missing} sweep builds have no case result")
    return 1 if status or cases.returncode or missing else 0


if __name__ == "__main__":
    sys.exit(main())
