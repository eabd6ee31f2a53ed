"""Summarize make synth: cells and flops per unit, triplicated flops, slack."""

import pathlib
import re
import sys
from collections import Counter

UNITS = ["u_timer", "u_input", "u_conv", "u_dense", "u_select", "u_sched", "u_cfg", "u_health"]
FLOP = re.compile(r"^\s*(DFF\w+|DHLx\w+|DLLx\w+|ASYNC_DFF\w+|SDF\w+)\s+(\S+)")
CELL = re.compile(r"^\s*([A-Za-z]\w*_ASAP7_75t_\w+)\s+(\S+)\s*\(")


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def main():
    build = pathlib.Path(sys.argv[1])
    netlist = build / "results/asap7/vae_top/base/1_2_yosys.v"
    sta_log = build / "sta.log"
    for path in (netlist, sta_log):
        if not path.exists():
            fail(f"missing {path}")

    cells = Counter()
    flops = Counter()
    copies = Counter()
    for line in netlist.read_text().splitlines():
        match = CELL.match(line)
        if not match:
            continue
        cell_type, name = match.groups()
        name = name.lstrip("\\")
        unit = next((u for u in UNITS if name.startswith(u + ".") or name.startswith(u + "/")
                     or f".{u}." in name), "top")
        cells[unit] += 1
        if cell_type.startswith("DFF") or cell_type.startswith("ASYNC_DFF"):
            flops[unit] += 1
            copy = re.search(r"copy_r\[(\d)\]", name)
            if copy:
                copies[copy.group(1)] += 1
    if not cells:
        fail("no standard cells found in the netlist")

    text = sta_log.read_text()
    for section in ("SECTION setup", "SECTION hold", "SECTION summary"):
        if section not in text:
            fail(f"sta log has no '{section}'")
    slacks = re.findall(r"^worst slack\s+(-?[\d.]+)", text, re.M)
    if len(slacks) < 2:
        fail("sta log has no worst slack lines")

    rows = ["| unit | cells | flops |", "|---|---|---|"]
    for unit in UNITS + ["top"]:
        rows.append(f"| {unit} | {cells[unit]} | {flops[unit]} |")
    rows.append(f"| total | {sum(cells.values())} | {sum(flops.values())} |")
    summary = "\n".join(rows)
    summary += f"\n\ntriplicated copies kept: copy 0 {copies['0']}, copy 1 {copies['1']}, copy 2 {copies['2']} flops\n"
    summary += f"worst setup slack (WC, ps): {slacks[0]}\nworst hold slack (BC, ps): {slacks[1]}\n"
    (build / "summary.md").write_text(summary)
    print(summary)
    if not (copies["0"] == copies["1"] == copies["2"] and copies["0"] > 0):
        fail("the three copies of the triplicated registers did not all survive")


if __name__ == "__main__":
    main()
