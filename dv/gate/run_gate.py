"""Gate-level checks of the synthesized netlist with the ASAP7 cell models."""

import argparse
import concurrent.futures
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from known import summarize  # noqa: E402

GATE = ROOT / "dv" / "gate"

CELL_FILES = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "empty.v",
]

# BLOCKS
# The case testbenches have no bind files, so no case may inject upsets, weight flips or RAM
# faults, nor fill the RAMs from a seed. The event buffer's netlist does not show EVENTS at its
# ports, and make synth builds it with the default of 32. Its case runs from X as well. The
# concentrator's case from X fails on a BX bit of the same timer (gate:case_topn_x), which the
# event buffer's netlist does not show.
BLOCKS = {
    "vae": {
        "top": "vae_top",
        "netlist_top": "vae_gate_netlist",
        "generator": ROOT / "dv" / "model" / "gen_case.py",
        "case": "topn",
        "bind_commands": ("U", "V"),
        "shell": GATE / "vae_gate_top.sv",
        "models": [],
        "reset_tb": "vae_gate_reset_tb",
        "case_tb": "vae_gate_case_tb",
        "prefix": "gate:",
        "x_case": True,
        "build": "gate",
    },
    "evb": {
        "top": "vae_evb_top",
        "netlist_top": "vae_gate_evb_netlist",
        "generator": ROOT / "dv" / "model" / "gen_evb_case.py",
        "case": "l1a_flood",
        "bind_commands": ("U", "V", "M"),
        "shell": GATE / "vae_gate_evb_top.sv",
        "models": [GATE / "vae_gate_ram.sv"],
        "reset_tb": "vae_gate_evb_reset_tb",
        "case_tb": "vae_gate_evb_case_tb",
        "prefix": "gate:evb_",
        "x_case": True,
        "build": "gate_evb",
        "events": 32,
    },
}
BLOCK = BLOCKS["vae"]

PORT = re.compile(r"\b(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\w+)\s*;")

# Flops of the copy with start values. A sequential cell without a wrapper in
# vae_gate_powerup.sv stops the check, because it would start at X.
FLOP_CELL = "DFFHQx4_ASAP7_75t_R"
SEQUENTIAL = re.compile(r"^\s*((?:DFF|DHL|DLL|ICG|SDF|ASYNC)\w*_ASAP7_75t_R)\s")

# An Icarus build of the full netlist takes about 8 GB and a simulation about 3 GB, so the builds
# run one at a time and at most --jobs builds and simulations run at once.
SLOTS = threading.Semaphore(2)


class GateError(RuntimeError):
    pass


def need_tool(name):
    path = shutil.which(name)
    if path is None:
        raise GateError(f"{name} not found on PATH")
    return path


def cell_models():
    flow_home = os.environ.get("FLOW_HOME", "")
    if not flow_home:
        raise GateError("FLOW_HOME is not set")
    folder = pathlib.Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = [folder / name for name in CELL_FILES]
    for file in files:
        if not file.is_file():
            raise GateError(f"cell model {file} not found")
    return files


def run(command, log, cwd, timeout):
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(str(part) for part in command) + "\n")
        handle.flush()
        try:
            proc = subprocess.run([str(part) for part in command], cwd=cwd, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return None, time.monotonic() - start
    return proc.returncode, time.monotonic() - start


def peak_memory(log):
    """Largest resident size in GB that GNU time wrote at the end of a log."""
    match = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", pathlib.Path(log).read_text())
    return f", {int(match[-1]) / 1e6:.1f} GB" if match else ", memory not measured"


def timed(command):
    """Prefix a command with GNU time when it is installed, for the memory figure."""
    gnu_time = pathlib.Path("/usr/bin/time")
    return [gnu_time, "-v"] + command if gnu_time.exists() else command


# NETLIST
def prepare_netlist(netlist, build, seed):
    """Copy the netlist twice with its top renamed, once with every flop swapped for a wrapper
    with a start value drawn from the seed; read the parameters from its ports."""
    if not netlist.is_file():
        raise GateError(f"netlist {netlist} not found")
    copy = build / "netlist.v"
    powerup = build / "netlist_powerup.v"
    header = re.compile(rf"^module {BLOCK['top']}\s*\(")
    draw = random.Random(seed)
    renamed = 0
    flops = 0
    other = set()
    widths = {}
    in_top = False
    with open(netlist) as source, open(copy, "w") as target, open(powerup, "w") as started:
        for line in source:
            if header.match(line):
                line = header.sub(f"module {BLOCK['netlist_top']}(", line)
                renamed += 1
                in_top = True
            elif in_top:
                if line.startswith("endmodule"):
                    in_top = False
                else:
                    for port in PORT.finditer(line):
                        widths[port.group(3)] = int(port.group(2) or 0) + 1
            target.write(line)
            cell = SEQUENTIAL.match(line)
            if cell and cell.group(1) == FLOP_CELL:
                line = line.replace(FLOP_CELL, f"vae_gate_dff #(.START({draw.randint(0, 1)}))", 1)
                flops += 1
            elif cell:
                other.add(cell.group(1))
            started.write(line)
    if renamed != 1:
        raise GateError(f"netlist {netlist} has {renamed} modules named {BLOCK['top']}, expected 1")
    second = "o_ro_data" if "events" in BLOCK else "o_lane_data"
    for port in ("i_mod_valid", second):
        if port not in widths:
            raise GateError(f"netlist top has no port {port}")
    if widths[second] % 32:
        raise GateError(f"{second} is {widths[second]} bits wide, not a multiple of 32")
    if "events" in BLOCK:
        parameters = {"N_MODULES": widths["i_mod_valid"], "EVENTS": BLOCK["events"]}
    else:
        parameters = {"N_MODULES": widths["i_mod_valid"], "N_LANES": widths["o_lane_data"] // 32}
    return {"copy": copy, "powerup": powerup if not other else None, "flops": flops,
            "other": sorted(other), "parameters": parameters}


# ICARUS BUILD
def icarus_build(top, sources, parameters, out, timeout):
    """Build one testbench around the netlist; return (vvp file, figures) or raise GateError."""
    out.mkdir(parents=True, exist_ok=True)
    need_tool("vvp")
    command = [need_tool("iverilog"), "-g2012", "-o", out / f"{top}.vvp", "-s", top]
    command += [f"-P{top}.{name}={value}" for name, value in parameters.items()]
    command += cell_models() + BLOCK["models"] + sources + [BLOCK["shell"], GATE / f"{top}.sv"]
    with SLOTS:
        code, seconds = run(timed(command), out / "build.log", out, timeout)
    if code != 0:
        reason = "time-out" if code is None else f"exit code {code}"
        raise GateError(f"Icarus build failed, {reason} ({seconds:.0f} s, log {out / 'build.log'})")
    figures = f"build {seconds:.0f} s{peak_memory(out / 'build.log')}"
    print(f"note: Icarus build in {out.name} {figures}", flush=True)
    return out / f"{top}.vvp", figures


def simulate(test_id, command, log, timeout, figures):
    with SLOTS:
        code, seconds = run(timed(command), log, log.parent, timeout)
    return test_id, verdict(log, code, seconds, figures)


# RESET FROM X
def reset_jobs(netlist, build, seed, timeout):
    """Build the reset testbench; return the runs to start, or the failed results."""
    ids = (f"{BLOCK['prefix']}reset_held", f"{BLOCK['prefix']}reset_random")
    out = build / "reset"
    try:
        vvp, figures = icarus_build(BLOCK["reset_tb"], [netlist["copy"]], netlist["parameters"], out,
                                    timeout)
    except GateError as error:
        return {test_id: (False, str(error)) for test_id in ids}, []
    command = [shutil.which("vvp"), "-n", vvp, f"+seed={seed}", f"+ram_seed={seed}"]
    return {}, [lambda: simulate(ids[0], command, out / "held.log", timeout, figures),
                lambda: simulate(ids[1], command + ["+random"], out / "random.log", timeout, figures)]


def verdict(log, code, seconds, figures):
    """(passed, detail) from the last PASS: or FAIL: line of a simulation log."""
    if code is None:
        return False, f"time-out after {seconds:.0f} s ({figures}, log {log})"
    lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    verdicts = [line for line in lines if re.match(r"^(PASS|FAIL):", line)]
    detail = f"({figures}, run {seconds:.0f} s{peak_memory(log)}, log {log})"
    if not verdicts:
        return False, f"no verdict line, exit code {code} {detail}"
    passed = code == 0 and verdicts[-1].startswith("PASS:")
    detail = verdicts[-1].split(":", 1)[1].strip() + " " + detail
    problems = [line for line in lines
                if line.startswith(("MISMATCH", "ERROR", "%Error", "%Fatal", "TARGET", "NOTE o_prdata",
                                    "  expected", "  seen", "  held"))]
    if problems:
        detail += "\n    " + "\n    ".join(problems[:8])
    return passed, detail


# ONE TOP-LEVEL CASE
# The case runs with every flop started at a value drawn from the seed (gate:case_<name>), as the
# RTL testbench starts them, and for the concentrator also with every flop at X
# (gate:case_<name>_x).
def case_jobs(netlist, name, build, seed, timeout):
    """Generate the case and build its testbenches; return the runs to start, or failed results."""
    variants = {f"{BLOCK['prefix']}case_{name}": ("powerup", netlist["powerup"])}
    if BLOCK["x_case"]:
        variants[f"{BLOCK['prefix']}case_{name}_x"] = ("x", netlist["copy"])
    expected = [str(value) for value in netlist["parameters"].values()]
    case_dir = build / "case" / name
    case_dir.mkdir(parents=True, exist_ok=True)
    proc = subprocess.run([sys.executable, str(BLOCK["generator"]), name, "--out", str(case_dir)],
                          cwd=ROOT, capture_output=True, text=True, check=False)
    (case_dir / "gen.log").write_text(proc.stdout + proc.stderr)
    problem = None
    if proc.returncode != 0 or not (case_dir / "stim.txt").exists() or not (case_dir / "expect.txt").exists():
        problem = f"{BLOCK['generator'].name} failed (log {case_dir / 'gen.log'})"
    else:
        for line in (case_dir / "stim.txt").read_text().splitlines():
            fields = line.split()
            if fields[:1] == ["P"] and fields[1:] != expected:
                problem = (f"case is for {' and '.join(netlist['parameters'])} {' '.join(fields[1:])}, "
                           f"the netlist has {' and '.join(expected)}")
            if fields[:1] and fields[0] in BLOCK["bind_commands"]:
                problem = f"case uses '{fields[0]}', which needs the bind files"
    if problem:
        return {test_id: (False, problem) for test_id in variants}, []

    results = {}
    runs = []
    for test_id, (kind, source) in variants.items():
        if source is None:
            results[test_id] = (False, f"no start-value wrapper for {', '.join(netlist['other'])}")
            continue
        out = build / "case" / kind
        try:
            sources = [source] + ([GATE / "vae_gate_powerup.sv"] if kind == "powerup" else [])
            vvp, figures = icarus_build(BLOCK["case_tb"], sources, netlist["parameters"], out, timeout)
        except GateError as error:
            results[test_id] = (False, str(error))
            continue
        command = [shutil.which("vvp"), "-n", vvp, f"+stim={case_dir / 'stim.txt'}",
                   f"+expect={case_dir / 'expect.txt'}", f"+seed={seed}", f"+ram_seed={seed}"]
        runs.append(lambda test_id=test_id, command=command, out=out, figures=figures:
                    simulate(test_id, command, out / "sim.log", timeout, figures))
    return results, runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="vae",
                        help="vae for the concentrator, evb for the event buffer")
    parser.add_argument("--netlist", help="synthesized netlist (default build/synth/.../1_2_yosys.v, or "
                        "build/synth_evb/... for the event buffer)")
    parser.add_argument("--build", help="build folder (default build/gate, or build/gate_evb)")
    parser.add_argument("--case", help="top-level case run on the netlist (default topn, or l1a_flood)")
    parser.add_argument("--checks", default="reset,case", help="comma-separated: reset, case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build or run")
    parser.add_argument("--jobs", type=int, default=2, help="builds and simulations at once")
    args = parser.parse_args()
    global SLOTS, BLOCK
    SLOTS = threading.Semaphore(max(1, args.jobs))
    BLOCK = BLOCKS[args.block]
    synth = "synth" if args.block == "vae" else f"synth_{args.block}"
    netlist_path = args.netlist or str(ROOT / "build" / synth / "results" / "asap7" / BLOCK["top"] / "base"
                                       / "1_2_yosys.v")
    case = args.case or BLOCK["case"]

    checks = [check for check in args.checks.split(",") if check]
    unknown = set(checks) - {"reset", "case"}
    if unknown or not checks:
        print(f"unknown checks: {', '.join(sorted(unknown)) or 'none given'}")
        return 1
    build = pathlib.Path(args.build or ROOT / "build" / BLOCK["build"]).resolve()
    build.mkdir(parents=True, exist_ok=True)

    try:
        netlist = prepare_netlist(pathlib.Path(netlist_path).resolve(), build, args.seed)
    except GateError as error:
        return summarize({f"{BLOCK['prefix']}netlist": (False, str(error))})
    figures = ", ".join(f"{name} {value}" for name, value in netlist["parameters"].items())
    print(f"note: netlist {netlist_path}, {figures}, {netlist['flops']} flops given a start value", flush=True)

    # Each simulation starts as soon as its build is done, while the next build runs.
    results = {}
    futures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        if "case" in checks:
            failed, runs = case_jobs(netlist, case, build, args.seed, args.timeout)
            results.update(failed)
            futures += [pool.submit(job) for job in runs]
        if "reset" in checks:
            failed, runs = reset_jobs(netlist, build, args.seed, args.timeout)
            results.update(failed)
            futures += [pool.submit(job) for job in runs]
        for future in futures:
            test_id, result = future.result()
            results[test_id] = result
    return summarize(results)


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
