import pathlib
import re
import sys
from collections import Counter

UNITS = ["u_timer", "u_input", "u_conv", "u_dense", "u_select", "u_sched", "u_cfg", "u_health"]
COPIES = (0, 1, 2)
CELL = re.compile(r"^\s*([A-Za-z]\w*_ASAP7_75t_[A-Z])\s+(\\\S+|[A-Za-z_]\w*)\s*\(")
FLOP_TYPE = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHLx|DLLx)")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}
# The flattened netlist names a kept copy flop after its bit of the whole copy_r vector, e.g.
# u_conv.g_stage[1].u_tag.copy_r[130]$_SDFF_PN0_. Copy 0 sits in the top third of the vector.
COPY_FLOP = re.compile(r"^(.*)\.copy_r\[(\d+)\]\$")
RTLIL_MODULE = re.compile(r"^module (\S+)")
RTLIL_CELL = re.compile(r"^  cell (\\\S+) \\(\S+)")
RTLIL_COPY = re.compile(r"^  wire width (\d+) \\copy_r$")
SECTIONS = ("setup", "hold", "paths", "endpoints", "summary", "end")
PATH_LINE = re.compile(r"^(setup|internal|hold)\s+(WC|BC)\s+(-?[\d.]+)\s+(\S+)\s+(\S+)$")
ENDPOINT_LINE = re.compile(r"^endpoint\s+(-?[\d.]+)\s+(\S+)$")
SUMMARY_LINE = re.compile(r"^(wns|tns)\s+(setup|hold)\s+(WC|BC)\s+(-?[\d.]+)$")
PERIOD = 2778.0


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def unit_of(name):
    name = name.lstrip("\\")
    return next((unit for unit in UNITS if name.startswith(unit + ".")), "top")


def read_netlist(netlist):
    """Cells, flops and kept copy bits per unit.

    Flattening keeps the hierarchical name of every flop but not of the logic that ABC maps,
    so a combinational cell is counted in the unit that most of its loads belong to, found by
    walking forward to the flops and ports it feeds.
    """
    cell_type = {}
    cell_pins = {}
    current = None
    for line in netlist.read_text().splitlines():
        match = CELL.match(line)
        if match:
            kind, name = match.groups()
            current = name.strip()
            cell_type[current] = kind
            cell_pins[current] = []
            continue
        if current is None:
            continue
        match = PIN.match(line)
        if match:
            cell_pins[current].append((match.group(1), match.group(2).strip()))
        elif line.strip() == ");":
            current = None

    loads = {}
    outputs = {}
    for name, pins in cell_pins.items():
        outputs[name] = [net for pin, net in pins if pin in OUTPUT_PINS]
        for pin, net in pins:
            if pin not in OUTPUT_PINS:
                loads.setdefault(net, []).append(name)

    unit = {}
    for name, kind in cell_type.items():
        if FLOP_TYPE.match(kind):
            unit[name] = unit_of(name)

    def resolve(start):
        # Iterative depth-first walk, because logic cones are too deep for recursion.
        stack = [start]
        while stack:
            name = stack[-1]
            pending = [load for net in outputs[name] for load in loads.get(net, [])
                       if load not in unit]
            if pending:
                stack.extend(pending)
                continue
            stack.pop()
            if name in unit:
                continue
            votes = Counter(unit[load] for net in outputs[name] for load in loads.get(net, []))
            unit[name] = votes.most_common(1)[0][0] if votes else "top"

    cells = Counter()
    flops = Counter()
    copy_bits = {}
    for name, kind in cell_type.items():
        if name not in unit:
            resolve(name)
        cells[unit[name]] += 1
        if FLOP_TYPE.match(kind):
            flops[unit[name]] += 1
            copy = COPY_FLOP.match(name.lstrip("\\"))
            if copy:
                copy_bits.setdefault(copy.group(1), set()).add(int(copy.group(2)))
    return cells, flops, copy_bits


def read_tmr_widths(rtlil):
    """Width of copy_r for every vae_tmr_reg instance, found by walking the kept hierarchy."""
    children = {}
    copy_width = {}
    module = None
    for line in rtlil.read_text().splitlines():
        match = RTLIL_MODULE.match(line)
        if match:
            module = match.group(1)
            children[module] = []
            continue
        match = RTLIL_CELL.match(line)
        if match and module is not None:
            children[module].append(match.groups())
            continue
        match = RTLIL_COPY.match(line)
        if match and module is not None:
            copy_width[module] = int(match.group(1))
    if "\\vae_top" not in children:
        fail(f"no vae_top module in {rtlil}")

    widths = {}
    stack = [("\\vae_top", "")]
    while stack:
        module, path = stack.pop()
        if module in copy_width:
            widths[path] = copy_width[module]
            continue
        for child_type, child_name in children.get(module, []):
            if child_type in children:
                stack.append((child_type, f"{path}.{child_name}" if path else child_name))
    return widths


def split_sections(text):
    sections = {}
    current = None
    for line in text.splitlines():
        if line.startswith("SECTION "):
            current = line.split()[1]
            sections[current] = []
        elif current is not None:
            sections[current].append(line.rstrip())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"sta log has no section {', '.join(missing)}")
    return sections


def parse_lines(lines, pattern, section):
    rows = []
    for line in lines:
        if not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            fail(f"unparsed line in section {section}: {line}")
        rows.append(match.groups())
    return rows


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py BUILD/synth")
    build = pathlib.Path(sys.argv[1])
    netlist = build / "results/asap7/vae_top/base/1_2_yosys.v"
    rtlil = build / "results/asap7/vae_top/base/1_1_yosys_canonicalize.rtlil"
    sta_log = build / "sta.log"
    for path in (netlist, rtlil, sta_log):
        if not path.exists():
            fail(f"missing {path}")

    # NETLIST
    cells, flops, copy_bits = read_netlist(netlist)
    if sum(cells.values()) == 0:
        fail("no standard cells found in the netlist")
    for unit in UNITS:
        if cells[unit] == 0:
            fail(f"no cells found under {unit}")

    # TRIPLICATED REGISTERS
    # Every copy bit elaborated must still be a flop, otherwise a copy was merged or dropped.
    widths = read_tmr_widths(rtlil)
    if not widths:
        fail("no vae_tmr_reg instance found in the elaborated design")
    unknown = sorted(set(copy_bits) - set(widths))
    if unknown:
        fail(f"copy_r flops outside any known vae_tmr_reg: {unknown[0]}")
    elaborated = Counter()
    copies = {unit: Counter() for unit in UNITS + ["top"]}
    lost = []
    for path, width in widths.items():
        if width % 3:
            fail(f"{path}.copy_r has {width} bits, not three copies")
        word = width // 3
        present = copy_bits.get(path, set())
        unit = unit_of(path)
        elaborated[unit] += word
        for copy in COPIES:
            bits = range((2 - copy) * word, (3 - copy) * word)
            copies[unit][copy] += sum(1 for bit in bits if bit in present)
        missing = width - len(present)
        if missing:
            lost.append(f"{path} ({missing} of {width} bits)")

    # TIMING
    sections = split_sections(sta_log.read_text())
    paths = parse_lines(sections["paths"], PATH_LINE, "paths")
    endpoints = parse_lines(sections["endpoints"], ENDPOINT_LINE, "endpoints")
    summary = {(kind, check, corner): float(value) for kind, check, corner, value
               in parse_lines(sections["summary"], SUMMARY_LINE, "summary")}
    for key in (("wns", "setup", "WC"), ("wns", "hold", "BC"),
                ("tns", "setup", "WC"), ("tns", "hold", "BC")):
        if key not in summary:
            fail(f"sta summary has no {' '.join(key)}")
    if not any(row[0] == "setup" for row in paths) or not any(row[0] == "hold" for row in paths):
        fail("sta log lists no setup or no hold paths")

    unit_slack = {}
    for slack, endpoint in endpoints:
        unit = unit_of(endpoint)
        unit_slack[unit] = min(unit_slack.get(unit, float("inf")), float(slack))

    # SUMMARY
    text = ["# Synthesis summary", "",
            f"Netlist {netlist.name}, timed at {PERIOD:.0f} ps before placement "
            "(setup at WC, hold at BC, data pins only).", "",
            "Flops are counted by name. Mapped logic has no hierarchical name after flattening, so "
            "each combinational cell is counted in the unit that most of its loads belong to. This "
            "puts the copy comparators of every triplicated register under u_health, whose upset "
            "counters they feed.", "",
            "| unit | cells | flops | TMR bits per copy | copy 0 flops | copy 1 flops | copy 2 flops "
            "| worst setup slack (ps) |",
            "|---|---|---|---|---|---|---|---|"]
    total_copies = Counter()
    for unit in UNITS + ["top"]:
        unit_copies = copies[unit]
        total_copies.update(unit_copies)
        slack = unit_slack.get(unit)
        slack_text = f"{slack:.1f}" if slack is not None else "over 1000"
        text.append(f"| {unit} | {cells[unit]} | {flops[unit]} | {elaborated[unit]} | "
                    + " | ".join(str(unit_copies[c]) for c in COPIES) + f" | {slack_text} |")
    text.append(f"| total | {sum(cells.values())} | {sum(flops.values())} | "
                f"{sum(elaborated.values())} | "
                + " | ".join(str(total_copies[c]) for c in COPIES) + " | |")
    text += ["", f"{len(widths)} triplicated registers of {sum(widths.values()) // 3} bits per copy "
             f"were elaborated, and {len(lost)} of them lost copy flops in synthesis."]
    text += [f"- lost: `{entry}`" for entry in lost[:20]]
    text += ["",
             "| check | corner | WNS (ps) | TNS (ps) |",
             "|---|---|---|---|",
             f"| setup | WC | {summary[('wns', 'setup', 'WC')]:.1f} | "
             f"{summary[('tns', 'setup', 'WC')]:.1f} |",
             f"| hold | BC | {summary[('wns', 'hold', 'BC')]:.1f} | "
             f"{summary[('tns', 'hold', 'BC')]:.1f} |",
             "",
             "Worst paths by endpoint. The internal rows are setup paths that start at a flop.", "",
             "| check | corner | slack (ps) | startpoint | endpoint |", "|---|---|---|---|---|"]
    for check, corner, slack, start, end in paths:
        text.append(f"| {check} | {corner} | {slack} | `{start}` | `{end}` |")
    summary_text = "\n".join(text) + "\n"
    (build / "summary.md").write_text(summary_text)
    print(summary_text)

    if lost:
        fail("the three copies of the triplicated registers did not all survive")


if __name__ == "__main__":
    main()
