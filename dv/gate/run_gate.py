"""Gate-level checks of the synthesized netlist with the ASAP7 cell models."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from known import summarize  # noqa: E402

GATE = ROOT / "dv" / "gate"
GENERATOR = ROOT / "dv" / "model" / "gen_case.py"
DEFAULT_NETLIST = ROOT / "build" / "synth" / "results" / "asap7" / "vae_top" / "base" / "1_2_yosys.v"

CELL_FILES = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "empty.v",
]

# The bind files are left out, so no case may inject upsets or weight flips.
TB_DEFINES = ["+define+VAE_TB_NO_WEIGHT_FLIP", "+define+VAE_TB_NO_UPSET"]
BIND_COMMANDS = ("U", "V")

COMPILE_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

PORT = re.compile(r"\b(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\w+)\s*;")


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
    return f", {int(match[-1]) / 1e6:.1f} GB" if match else ""


def timed(command):
    """Prefix a command with GNU time when it is installed, for the memory figure."""
    gnu_time = pathlib.Path("/usr/bin/time")
    return [gnu_time, "-v"] + command if gnu_time.exists() else command


# NETLIST
def prepare_netlist(netlist, build):
    """Copy the netlist with its top renamed, and read N_MODULES and N_LANES from its ports."""
    if not netlist.is_file():
        raise GateError(f"netlist {netlist} not found")
    copy = build / "netlist.v"
    header = re.compile(r"^module vae_top\s*\(")
    renamed = 0
    widths = {}
    in_top = False
    with open(netlist) as source, open(copy, "w") as target:
        for line in source:
            if header.match(line):
                line = header.sub("module vae_gate_netlist(", line)
                renamed += 1
                in_top = True
            elif in_top:
                if line.startswith("endmodule"):
                    in_top = False
                else:
                    for port in PORT.finditer(line):
                        widths[port.group(3)] = int(port.group(2) or 0) + 1
            target.write(line)
    if renamed != 1:
        raise GateError(f"netlist {netlist} has {renamed} modules named vae_top, expected 1")
    for port in ("i_mod_valid", "o_lane_data"):
        if port not in widths:
            raise GateError(f"netlist top has no port {port}")
    if widths["o_lane_data"] % 32:
        raise GateError(f"o_lane_data is {widths['o_lane_data']} bits wide, not a multiple of 32")
    return copy, widths["i_mod_valid"], widths["o_lane_data"] // 32


# RESET FROM X
def reset_checks(netlist, modules, lanes, build, seed, timeout):
    results = {}
    out = build / "reset"
    out.mkdir(parents=True, exist_ok=True)
    try:
        need_tool("vvp")
        command = [need_tool("iverilog"), "-g2012", "-o", out / "reset.vvp", "-s", "vae_gate_reset_tb",
                   f"-Pvae_gate_reset_tb.N_MODULES={modules}", f"-Pvae_gate_reset_tb.N_LANES={lanes}"]
        command += cell_models()
        command += [netlist, GATE / "vae_gate_top.sv", GATE / "vae_gate_reset_tb.sv"]
    except GateError as error:
        return {"gate:reset_held": (False, str(error)), "gate:reset_random": (False, str(error))}

    code, seconds = run(timed(command), out / "build.log", out, timeout)
    if code != 0:
        reason = "time-out" if code is None else f"exit code {code}"
        detail = f"Icarus build failed, {reason} ({seconds:.0f} s, log {out / 'build.log'})"
        return {"gate:reset_held": (False, detail), "gate:reset_random": (False, detail)}
    print(f"note: Icarus build {seconds:.0f} s{peak_memory(out / 'build.log')}")

    def simulate(name, extra):
        log = out / f"{name}.log"
        command = [shutil.which("vvp"), "-n", out / "reset.vvp", f"+seed={seed}"] + extra
        code, seconds = run(timed(command), log, out, timeout)
        return f"gate:reset_{name}", verdict(log, code, seconds)

    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        runs = [pool.submit(simulate, "held", []), pool.submit(simulate, "random", ["+random"])]
        for future in runs:
            test_id, result = future.result()
            results[test_id] = result
    return results


def verdict(log, code, seconds):
    """(passed, detail) from the last PASS: or FAIL: line of a simulation log."""
    if code is None:
        return False, f"time-out after {seconds:.0f} s (log {log})"
    lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    verdicts = [line for line in lines if re.match(r"^(PASS|FAIL):", line)]
    detail = f"({seconds:.0f} s{peak_memory(log)}, log {log})"
    if not verdicts:
        return False, f"no verdict line, exit code {code} {detail}"
    passed = code == 0 and verdicts[-1].startswith("PASS:")
    detail = verdicts[-1].split(":", 1)[1].strip() + " " + detail
    problems = [line for line in lines
                if line.startswith(("MISMATCH", "ERROR", "%Error", "%Fatal", "TARGET", "NOTE o_prdata"))]
    if problems:
        detail += "\n    " + "\n    ".join(problems[:6])
    return passed, detail


# ONE TOP-LEVEL CASE
def case_check(netlist, modules, lanes, name, build, seed, jobs, timeout):
    test_id = f"gate:case_{name}"
    out = build / "case"
    case_dir = out / name
    case_dir.mkdir(parents=True, exist_ok=True)
    try:
        verilator = need_tool("verilator")
        cells = cell_models()
    except GateError as error:
        return {test_id: (False, str(error))}

    proc = subprocess.run([sys.executable, str(GENERATOR), name, "--out", str(case_dir)], cwd=ROOT,
                          capture_output=True, text=True, check=False)
    (case_dir / "gen.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0 or not (case_dir / "stim.txt").exists():
        return {test_id: (False, f"gen_case.py failed (log {case_dir / 'gen.log'})")}
    for line in (case_dir / "stim.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "P" and (int(fields[1]), int(fields[2])) != (modules, lanes):
            return {test_id: (False, f"case is for N_MODULES {fields[1]} N_LANES {fields[2]}, "
                                     f"the netlist has {modules} and {lanes}")}
        if fields and fields[0] in BIND_COMMANDS:
            return {test_id: (False, f"case uses '{fields[0]}', which needs the bind files")}

    command = [verilator, "--binary", "--timing", "--assert", "--x-initial", "unique",
               "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN",
               "--timescale", "1ns/100ps", "--top-module", "vae_tb",
               f"-GN_MODULES={modules}", f"-GN_LANES={lanes}",
               "--build-jobs", str(jobs), "-MAKEFLAGS", COMPILE_FLAGS,
               "-Mdir", out / "obj", "-o", "vae_tb"]
    command += TB_DEFINES + cells + [netlist, "-F", GATE / "vae_gate.f"]
    code, seconds = run(timed(command), out / "build.log", out, timeout)
    if code != 0:
        reason = "time-out" if code is None else f"exit code {code}"
        return {test_id: (False, f"Verilator build failed, {reason} ({seconds:.0f} s, log {out / 'build.log'})")}
    print(f"note: Verilator build {seconds:.0f} s{peak_memory(out / 'build.log')}")

    log = case_dir / "sim.log"
    command = [out / "obj" / "vae_tb", f"+stim={case_dir / 'stim.txt'}", f"+expect={case_dir / 'expect.txt'}",
               f"+seed={seed}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    code, seconds = run(timed(command), log, case_dir, timeout)
    return {test_id: verdict(log, code, seconds)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", default=str(DEFAULT_NETLIST), help="synthesized netlist (1_2_yosys.v)")
    parser.add_argument("--build", default=str(ROOT / "build" / "gate"), help="build folder")
    parser.add_argument("--case", default="topn", help="top-level case run on the netlist")
    parser.add_argument("--checks", default="reset,case", help="comma-separated: reset, case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3, help="C++ compile jobs of the Verilator build")
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="seconds per build or run")
    args = parser.parse_args()

    checks = [check for check in args.checks.split(",") if check]
    unknown = set(checks) - {"reset", "case"}
    if unknown or not checks:
        print(f"unknown checks: {', '.join(sorted(unknown)) or 'none given'}")
        return 1
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    try:
        netlist, modules, lanes = prepare_netlist(pathlib.Path(args.netlist).resolve(), build)
    except GateError as error:
        return summarize({"gate:netlist": (False, str(error))})
    print(f"note: netlist {args.netlist}, N_MODULES {modules}, N_LANES {lanes}")

    results = {}
    if "reset" in checks:
        results.update(reset_checks(netlist, modules, lanes, build, args.seed, args.timeout))
    if "case" in checks:
        results.update(case_check(netlist, modules, lanes, args.case, build, args.seed, args.jobs,
                                  args.timeout))
    return summarize(results)


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
