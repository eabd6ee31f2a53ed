import pathlib
import re
import sys
from collections import Counter, defaultdict

UNITS = []
OWNERS = []
TOP = "vae_top"
PERIOD = 2778.0

# NETLIST AND ELABORATION PATTERNS
MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(")
CELL = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")
FLOP_TYPE = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHLx|DLLx)")
MACRO_TYPE = re.compile(r"^fakeram")
COPY_FLOP = re.compile(r"^(?:(.*)\.)?copy_r\[(\d+)\]\$")
STAT_MODULE = re.compile(r"^=== (\S+) ===$")
STAT_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
STAT_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$")
RTLIL_MODULE = None
RTLIL_COPY = re.compile(r"^  wire width (\d+) \\copy_r$")

# STA prints its banner and the liberty warnings before the first section.
PREAMBLE = re.compile(r"^(OpenSTA \d|License GPL|This is free software|under certain conditions"
                      r"|This program comes with|Warning \d+: \S+\.lib(\.gz)? line \d+, "
                      r"|Warning 1111: cell \S+ .* not found in cell |$)")

# STA LOG PATTERNS
SECTIONS = ("paths", "inputs", "units", "summary", "end")
TAIL = r"(WC|BC) (-?[\d.]+) (-?[\d.]+) (\S+) (\S+)$"
LINES = {
    "paths": re.compile(r"^(setup|internal|hold) " + TAIL),
    "inputs": re.compile(r"^(input \w+|link) " + TAIL),
    "units": re.compile(r"^unit (\w+) (setup|hold) " + TAIL),
    "summary": re.compile(r"^summary (setup|hold) (WC|BC) (-?[\d.]+) (-?[\d.]+) (\d+)$"),
    "end": re.compile(r"^$"),
}


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read_netlist(path):
    """Leaf cells of every module, and the unit instances of the top."""
    cells = defaultdict(list)
    module = None
    for line in path.read_text().splitlines():
        match = MODULE.match(line)
        if match:
            module = match.group(1).lstrip("\\")
            continue
        match = CELL.match(line)
        if match and module is not None:
            kind, name = (field.lstrip("\\") for field in match.groups())
            cells[module].append((kind, name))
    if TOP not in cells:
        fail(f"no {TOP} module in {path}")

    instances = {}
    for kind, name in cells[TOP]:
        if kind in cells:
            instances[name] = kind
    if sorted(instances) != sorted(UNITS):
        fail(f"{TOP} instantiates {sorted(instances)}, expected {sorted(UNITS)}")
    for unit, module in instances.items():
        if any(kind in cells for kind, _ in cells[module]):
            fail(f"{unit} keeps a submodule, so its cells are not all leaf cells")
    modules = dict(instances, top=TOP)
    leaves = {owner: [(kind, name) for kind, name in cells[modules[owner]] if kind not in cells]
              for owner in OWNERS}
    return modules, leaves


def read_stat(path):
    """Local cell count and area of every module from the Yosys stat report."""
    count, area = {}, {}
    module = None
    for line in path.read_text().splitlines():
        match = STAT_MODULE.match(line)
        if match:
            module = match.group(1)
            continue
        match = STAT_CELLS.match(line)
        if match and module is not None and module not in count:
            count[module] = int(match.group(1))
            continue
        match = STAT_AREA.match(line)
        if match:
            area[match.group(1)] = float(match.group(2))
    return count, area


def read_tmr_widths(path):
    """Width of copy_r in every elaborated vae_tmr_reg, keyed by instance path."""
    widths = {}
    instance = None
    for line in path.read_text().splitlines():
        if line.startswith("module "):
            match = RTLIL_MODULE.match(line)
            instance = match.group(2) if match else None
            continue
        match = RTLIL_COPY.match(line)
        if match:
            if instance is None:
                fail(f"copy_r outside a uniquified module: {line.strip()}")
            widths[instance] = int(match.group(1))
    if not widths:
        fail(f"no vae_tmr_reg in {path}")
    return widths


def read_sta(path):
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SECTION "):
            current = line.split()[1]
            if current not in LINES:
                fail(f"unknown section {current} in {path}")
            sections[current] = []
        elif current is None:
            if not PREAMBLE.match(line):
                fail(f"unexpected line before the first section: {line}")
        else:
            match = LINES[current].match(line)
            if not match:
                fail(f"unparsed line in section {current}: {line}")
            sections[current].append(match.groups())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"sta log has no section {', '.join(missing)}")
    return sections


def main():
    global TOP, RTLIL_MODULE
    if len(sys.argv) != 4:
        fail("usage: report.py BUILD/synth TOP 'UNIT ...'")
    build = pathlib.Path(sys.argv[1])
    TOP = sys.argv[2]
    UNITS.extend(sys.argv[3].split())
    OWNERS.extend(UNITS + ["top"])
    RTLIL_MODULE = re.compile(r"^module \\(\w+)\$" + re.escape(TOP) + r"\.(\S+)$")
    base = f"asap7/{TOP}/base"
    netlist = build / "results" / base / "1_2_yosys.v"
    rtlil = build / "results" / base / "1_1_yosys_canonicalize.rtlil"
    stat = build / "reports" / base / "synth_stat.txt"
    sta_log = build / "sta.log"
    for path in (netlist, rtlil, stat, sta_log, build / "sta_paths.rpt"):
        if not path.exists():
            fail(f"missing {path}")

    # CELLS, AREA AND FLOPS
    modules, leaves = read_netlist(netlist)
    stat_count, stat_area = read_stat(stat)
    cells, area, flops, macros = {}, {}, {}, {}
    for owner in OWNERS:
        module = modules[owner]
        if module not in stat_count or module not in stat_area:
            fail(f"synth_stat.txt has no entry for {module}")
        cells[owner] = len(leaves[owner])
        if cells[owner] != stat_count[module]:
            fail(f"{owner} has {cells[owner]} cells in the netlist, {stat_count[module]} in stat")
        area[owner] = stat_area[module]
        flops[owner] = sum(1 for kind, _ in leaves[owner] if FLOP_TYPE.match(kind))
        macros[owner] = sum(1 for kind, _ in leaves[owner] if MACRO_TYPE.match(kind))

    # TRIPLICATED REGISTERS
    # Copy 0 is the top third of copy_r and copy 2 the bottom third.
    widths = read_tmr_widths(rtlil)
    copy_bits = defaultdict(set)
    for owner in OWNERS:
        for kind, name in leaves[owner]:
            match = COPY_FLOP.match(name)
            if match and FLOP_TYPE.match(kind):
                local = match.group(1)
                instance = local if owner == "top" else f"{owner}.{local}" if local else owner
                copy_bits[instance].add(int(match.group(2)))
    unknown = sorted(set(copy_bits) - set(widths))
    if unknown:
        fail(f"copy_r flops outside any elaborated vae_tmr_reg: {unknown[0]}")

    copy_flops = Counter()
    broken = []
    for instance, width in sorted(widths.items()):
        if width % 3:
            fail(f"{instance}.copy_r has {width} bits, not three copies")
        word = width // 3
        present = copy_bits.get(instance, set())
        copies = [len(present & set(range((2 - copy) * word, (3 - copy) * word)))
                  for copy in range(3)]
        owner = next((unit for unit in UNITS if instance.startswith(unit + ".")), "top")
        copy_flops[owner] += sum(copies)
        if copies != [word] * 3:
            broken.append(f"{instance}: copies {copies}, {word} bits each expected")

    # TIMING
    sections = read_sta(sta_log)
    summary = {(check, corner): (float(worst), float(total), int(count))
               for check, corner, worst, total, count in sections["summary"]}
    if set(summary) != {("setup", "WC"), ("hold", "BC")}:
        fail("sta summary must hold exactly setup at WC and hold at BC")
    unit_slack = {(owner, check): float(slack)
                  for owner, check, _, slack, _, _, _ in sections["units"]}
    for owner in OWNERS:
        for check in ("setup", "hold"):
            if (owner, check) not in unit_slack:
                fail(f"sta log has no {check} slack for {owner}")
    inputs = [row for row in sections["inputs"] if row[0] != "link"]
    links = [row for row in sections["inputs"] if row[0] == "link"]
    if not links or not inputs:
        fail("sta log lists no input or no link paths")

    # SUMMARY
    text = ["# Synthesis summary", "",
            f"Netlist {netlist.name} with the units kept as hierarchy, timed at {PERIOD:.0f} ps "
            "before placement (setup at WC, hold at BC, flop data pins and output ports).", "",
            "| unit | cells | area (um2) | flops | macros | triplicated flops "
            "| setup slack WC (ps) | hold slack BC (ps) |",
            "|---|---|---|---|---|---|---|---|"]
    for owner in OWNERS:
        text.append(f"| {owner} | {cells[owner]} | {area[owner]:.1f} | {flops[owner]} | "
                    f"{macros[owner]} | {copy_flops[owner]} | {unit_slack[owner, 'setup']:.1f} | "
                    f"{unit_slack[owner, 'hold']:.1f} |")
    text.append(f"| total | {sum(cells.values())} | {sum(area.values()):.1f} | "
                f"{sum(flops.values())} | {sum(macros.values())} | {sum(copy_flops.values())} | | |")
    text += ["", f"{len(widths)} triplicated registers were elaborated and {len(broken)} of them "
             "lost copy flops in synthesis."]
    text += [f"- `{entry}`" for entry in broken[:20]]

    text += ["", "| check | corner | worst slack (ps) | total negative slack (ps) "
             "| failing endpoints |", "|---|---|---|---|---|"]
    for (check, corner), (worst, total, count) in summary.items():
        text.append(f"| {check} | {corner} | {worst:.1f} | {total:.1f} | {count} |")

    text += ["", "Worst input paths at WC, per port. The arrival includes the 30 % input delay.",
             "", "| port | slack (ps) | arrival (ps) | startpoint | endpoint |",
             "|---|---|---|---|---|"]
    for tag, _, slack, arrival, start, end in inputs:
        text.append(f"| {tag.split()[1]} | {slack} | {arrival} | `{start}` | `{end}` |")

    text += ["", "Worst paths by endpoint. Internal rows are setup paths that start at a flop, "
             "link rows start at i_mod_data.", "",
             "| check | corner | slack (ps) | arrival (ps) | startpoint | endpoint |",
             "|---|---|---|---|---|---|"]
    for check, corner, slack, arrival, start, end in sections["paths"] + links:
        text.append(f"| {check} | {corner} | {slack} | {arrival} | `{start}` | `{end}` |")

    summary_text = "\n".join(text) + "\n"
    (build / "summary.md").write_text(summary_text)
    print(summary_text)

    # VERDICT
    problems = []
    if broken:
        problems.append("triplicated registers lost copies")
    if summary["setup", "WC"][0] < 0:
        problems.append("setup fails at WC")
    if summary["hold", "BC"][0] < 0:
        problems.append("hold fails at BC")
    if problems:
        fail(", ".join(problems))


if __name__ == "__main__":
    main()
