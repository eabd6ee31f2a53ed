"""Build the top-level testbench and run every case against the design."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

from known import summarize
from slots import Slots, child_env

ROOT = pathlib.Path(__file__).resolve().parent.parent
GENERATOR = ROOT / "dv" / "model" / "gen_case.py"
HAND_CASES = ROOT / "dv" / "tests" / "cases"
TB_FILES = ROOT / "dv" / "tb" / "vae_tb.f"
RTL_FILES = ROOT / "rtl" / "vae.f"

# The generated C++ is large, and -O1 compiles in about two thirds of the
# time of the default -Os.
COMPILE_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Each retry drops a fault injection point that the design may not have yet.
# A case that uses a dropped point fails inside the testbench.
BUILD_VARIANTS = [
    [],
    ["+define+VAE_TB_NO_WEIGHT_FLIP"],
    ["+define+VAE_TB_NO_WEIGHT_FLIP", "+define+VAE_TB_NO_UPSET"],
]

# Each block has its own generator, hand cases, testbench and second parameter. The event
# buffer's results are named evb:NAME, so its case names may repeat the concentrator's.
BLOCKS = {
    "vae": {
        "generator": GENERATOR,
        "hand_cases": HAND_CASES,
        "tb_files": TB_FILES,
        "rtl_files": RTL_FILES,
        "top": "vae_tb",
        "parameter": "N_LANES",
        "letter": "l",
        "prefix": "top",
        "variants": BUILD_VARIANTS,
        "build": "tb",
    },
    "evb": {
        "generator": ROOT / "dv" / "model" / "gen_evb_case.py",
        "hand_cases": ROOT / "dv" / "tests" / "evb_cases",
        "tb_files": ROOT / "dv" / "tb_evb" / "vae_evb_tb.f",
        "rtl_files": ROOT / "rtl" / "evb.f",
        "top": "vae_evb_tb",
        "parameter": "EVENTS",
        "letter": "e",
        "prefix": "evb",
        "variants": [
            [],
            ["+define+VAE_EVB_TB_NO_RAM_HOOKS"],
            ["+define+VAE_EVB_TB_NO_RAM_HOOKS", "+define+VAE_TB_NO_UPSET"],
        ],
        "build": "tb_evb",
    },
}
BLOCK = BLOCKS["vae"]


def generated_names():
    """Ask the reference model for its case names and their (N_MODULES, N_LANES or EVENTS) pairs."""
    generator = BLOCK["generator"]
    proc = subprocess.run([sys.executable, str(generator), "--list"], cwd=ROOT,
                          capture_output=True, text=True, check=False)
    if proc.returncode != 0:
        raise RuntimeError(f"{generator.name} --list failed: {proc.stderr.strip()[-300:]}")
    names = {}
    for line in proc.stdout.splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            try:
                names[fields[0]] = (int(fields[1]), int(fields[2]))
            except (IndexError, ValueError):
                names[fields[0]] = None
    if not names:
        raise RuntimeError(f"{generator.name} --list returned no cases")
    return names


def case_parameters(stim):
    """The (N_MODULES, N_LANES or EVENTS) pair from the P line of a stimulus file."""
    for line in stim.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "P" and len(fields) == 3:
            return int(fields[1]), int(fields[2])
        break
    raise RuntimeError(f"{stim} does not start with a P line")


def generate(name, out):
    out.mkdir(parents=True, exist_ok=True)
    generator = BLOCK["generator"]
    proc = subprocess.run([sys.executable, str(generator), name, "--out", str(out)], cwd=ROOT,
                          capture_output=True, text=True, check=False)
    (out / "gen.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0:
        raise RuntimeError(f"{generator.name} failed (log {out / 'gen.log'})")
    for needed in ("stim.txt", "expect.txt"):
        if not (out / needed).exists():
            raise RuntimeError(f"{generator.name} wrote no {needed}")
    return out


def build(pair, build_root, coverage, suffix=""):
    """Verilate the testbench for one parameter pair; return (executable, note)."""
    modules, lanes = pair
    label = f"m{modules} {BLOCK['letter']}{lanes}"
    out = build_root / f"m{modules}_{BLOCK['letter']}{lanes}{suffix}"
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    text = ""
    for variant in BLOCK["variants"]:
        command = ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
                   "--x-assign", "unique", "-Wno-fatal", "--timescale", "1ns/100ps",
                   "--top-module", BLOCK["top"], f"-GN_MODULES={modules}",
                   f"-G{BLOCK['parameter']}={lanes}",
                   "--build-jobs", "2", "-MAKEFLAGS", COMPILE_FLAGS,
                   "-Mdir", str(out / "obj"), "-o", BLOCK["top"],
                   "-F", str(BLOCK["rtl_files"]), "-F", str(BLOCK["tb_files"])] + variant
        if coverage:
            command += ["--coverage-line", "--coverage-user"]
        proc = subprocess.run(command, cwd=out, capture_output=True, text=True, check=False)
        text += " ".join(command) + "\n" + proc.stdout + proc.stderr + "\n"
        log.write_text(text)
        if proc.returncode == 0:
            note = ""
            if variant:
                note = "built without " + ", ".join(v.split("+")[-1] for v in variant)
            return out / "obj" / BLOCK["top"], note
    raise RuntimeError(f"testbench does not build for {label} (log {log})")


def run_case(name, case_dir, executable, seed, timeout, coverage):
    command = [str(executable), f"+stim={case_dir / 'stim.txt'}",
               f"+expect={case_dir / 'expect.txt'}", f"+seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    (case_dir / "coverage.dat").unlink(missing_ok=True)
    if coverage:
        command.append(f"+verilator+coverage+file+{case_dir / 'coverage.dat'}")
    start = time.monotonic()
    try:
        proc = subprocess.run(command, cwd=case_dir, capture_output=True, text=True,
                              timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return False, f"time-out after {timeout} s"
    output = proc.stdout + proc.stderr
    (case_dir / "sim.log").write_text(output)
    seconds = time.monotonic() - start
    lines = output.splitlines()
    verdict = [line for line in lines if re.match(r"^(PASS|FAIL):", line)]
    figures = [line for line in lines if line.startswith(("FIGURE", "TARGET"))]
    passed = proc.returncode == 0 and bool(verdict) and verdict[-1].startswith("PASS:")
    detail = f"({seconds:.0f} s, log {case_dir / 'sim.log'})"
    if verdict:
        detail = verdict[-1].split(":", 1)[1].strip() + " " + detail
    else:
        detail = f"no verdict line, exit code {proc.returncode} " + detail
    if figures:
        detail += "\n    " + "\n    ".join(figures)
    if not passed:
        problems = [line for line in lines
                    if line.startswith(("MISMATCH", "ERROR", "%Error", "%Fatal", "TARGET"))]
        if problems:
            detail += "\n    " + "\n    ".join(problems[:6])
    return passed, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="vae",
                        help="vae for the concentrator, evb for the event buffer")
    parser.add_argument("--build", default=None, help="build folder, below build/ or outside the "
                        "repository (default build/tb, or build/tb_evb for the event buffer)")
    parser.add_argument("--jobs", type=int, default=2, help="cases run in parallel")
    parser.add_argument("--filter", default="", help="regular expression on case names")
    parser.add_argument("--seed", type=int, default=1, help="testbench seed")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per case")
    parser.add_argument("--coverage", action="store_true", help="collect line coverage")
    parser.add_argument("--plain", default="", help="regular expression on case names that run "
                        "without coverage in their own build, started first")
    args = parser.parse_args()
    global BLOCK
    BLOCK = BLOCKS[args.block]
    prefix = BLOCK["prefix"]
    generator = BLOCK["generator"]
    gen_id = f"{prefix}:{generator.stem}"

    build_root = pathlib.Path(args.build or ROOT / "build" / BLOCK["build"]).resolve()
    inside = ROOT in build_root.parents or build_root == ROOT
    if inside and (ROOT / "build") not in [build_root, *build_root.parents]:
        print(f"the build folder {build_root} must be below build/ or outside the repository")
        return 1
    pattern = re.compile(args.filter)
    results = {}
    began = time.monotonic()

    # CASE LIST
    cases = {}
    pairs = {}
    if BLOCK["hand_cases"].is_dir():
        for stim in sorted(BLOCK["hand_cases"].glob("*/stim.txt")):
            cases[stim.parent.name] = stim.parent
    try:
        names = generated_names() if generator.exists() else None
    except RuntimeError as error:
        names = None
        results[gen_id] = (False, str(error))
    if names is None and gen_id not in results:
        results[gen_id] = (False, f"{generator.relative_to(ROOT)} not found")
    for name, pair in (names or {}).items():
        if name in cases:
            results[f"{prefix}:{name}"] = (False, "name used by a hand-written case too")
        else:
            cases[name] = None
            if pair:
                pairs[name] = pair
    selected = {name: path for name, path in cases.items() if pattern.search(name)}
    if not selected:
        print(f"no case matches '{args.filter}'")
        return 1
    plain = re.compile(args.plain) if args.plain else None

    def coverage_of(name):
        return args.coverage and not (plain and plain.search(name))

    def build_key(name):
        return (*pairs[name], coverage_of(name))

    # SCHEDULE
    # A build compiles with two jobs and takes two slots, but a lone build may start with one
    # slot free. Otherwise the builds could wait behind runs for as long as runs are left.
    slots = Slots(args.jobs)
    os.environ.update(child_env(os.environ))
    ready = []
    running = {}
    held = {}
    prepared = {}
    executables = {}
    waiting = set(selected)

    def first(name):
        return bool(plain and plain.search(name))

    def add_build(key):
        if key in executables or any(item[1] == "build" and item[2] == key
                                     for item in ready + list(running.values())):
            return
        lead = any(first(name) and name in pairs and build_key(name) == key for name in waiting)
        ready.append(((3 if lead else 2, 0), "build", key))

    def add_run(name):
        if name not in prepared or build_key(name) not in executables:
            return
        waiting.discard(name)
        built = executables[build_key(name)]
        if isinstance(built, RuntimeError):
            results[f"{prefix}:{name}"] = (False, str(built))
            return
        size = (prepared[name] / "stim.txt").stat().st_size
        ready.append(((3 if first(name) else 0, size), "run", name))

    for name, path in selected.items():
        if path is None:
            ready.append(((3 if first(name) else 1, 0), "generate", name))
        else:
            prepared[name] = path
            try:
                pairs[name] = case_parameters(path / "stim.txt")
            except (RuntimeError, ValueError) as error:
                results[f"{prefix}:{name}"] = (False, str(error))
                waiting.discard(name)
                continue
        if name in pairs:
            add_build(build_key(name))

    def start(pool, kind, item):
        if kind == "generate":
            return pool.submit(generate, item, build_root / "cases" / item)
        if kind == "build":
            modules, lanes, covered = item
            suffix = "_plain" if args.coverage and not covered else ""
            return pool.submit(build, (modules, lanes), build_root, covered, suffix)
        case_dir = prepared[item]
        if case_dir.is_relative_to(ROOT):
            case_dir = build_root / "cases" / item
            case_dir.mkdir(parents=True, exist_ok=True)
            for file in ("stim.txt", "expect.txt"):
                (case_dir / file).write_text((prepared[item] / file).read_text())
        return pool.submit(run_case, item, case_dir, executables[build_key(item)][0], args.seed,
                           args.timeout, coverage_of(item))

    def take(kind):
        if kind != "build":
            return slots.try_take(1)
        building = any(entry[1] == "build" for entry in running.values())
        return slots.try_take(2, minimum=2 if building else 1)

    # Slots that make's other recipes give back are only seen by asking again, so the wait
    # ends every half second while jobs are left to start.
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.limit) as pool:
        while ready or running:
            ready.sort(key=lambda entry: entry[0], reverse=True)
            for entry in list(ready):
                taken = take(entry[1])
                if taken:
                    ready.remove(entry)
                    future = start(pool, entry[1], entry[2])
                    running[future] = entry
                    held[future] = taken
            done, _ = concurrent.futures.wait(list(running), timeout=0.5 if ready else None,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                _, kind, item = running.pop(future)
                slots.give(held.pop(future))
                if kind == "generate":
                    try:
                        prepared[item] = future.result()
                        stim_pair = case_parameters(prepared[item] / "stim.txt")
                    except (RuntimeError, ValueError) as error:
                        results[f"{prefix}:{item}"] = (False, str(error))
                        waiting.discard(item)
                        continue
                    if pairs.setdefault(item, stim_pair) != stim_pair:
                        results[f"{prefix}:{item}"] = (False, f"P line {stim_pair} differs from "
                                                  f"{generator.name} --list {pairs[item]}")
                        waiting.discard(item)
                        continue
                    add_build(build_key(item))
                    add_run(item)
                elif kind == "build":
                    try:
                        executables[item] = future.result()
                        if executables[item][1]:
                            print(f"note: m{item[0]} {BLOCK['letter']}{item[1]} "
                                  f"{executables[item][1]}")
                    except RuntimeError as error:
                        executables[item] = error
                    for name in list(waiting):
                        if name in pairs and build_key(name) == item:
                            add_run(name)
                else:
                    results[f"{prefix}:{item}"] = future.result()
    for name in waiting:
        results.setdefault(f"{prefix}:{name}", (False, "never ran"))

    print(f"{prefix}: {len(selected)} cases in {time.monotonic() - began:.0f} s")
    return summarize(results)


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
