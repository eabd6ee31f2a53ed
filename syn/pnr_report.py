import json
import pathlib
import re
import sys

SECTIONS = ("design", "timing", "routing", "end")
DESIGN_LINE = re.compile(r"^(cells|area|utilization)\s+(-?[\d.]+)$")
TIMING_LINE = re.compile(r"^(setup|hold)\s+(WC|BC)\s+(-?[\d.]+(?:e[+-]?\d+)?)$")
ROUTING_LINE = re.compile(r"^unrouted\s+(\d+)$")
RESET_FALSE_PATH = re.compile(r"set_false_path\b.*-from\s+\[get_ports\s+\{?i_rst_n\}?\]")
CORNERS = ("WC", "BC")
DRC_METRIC = "detailedroute__route__drc_errors"


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read_summary(path):
    if not path.is_file():
        fail(f"missing report {path}")
    values = {}
    seen = []
    section = None
    for line in path.read_text().splitlines():
        if line.startswith("SECTION "):
            section = line.split()[1]
            seen.append(section)
            continue
        if not line.strip():
            continue
        patterns = {"design": DESIGN_LINE, "timing": TIMING_LINE, "routing": ROUTING_LINE}
        match = patterns.get(section, re.compile(r"^$")).match(line)
        if not match:
            fail(f"unparsed line in {path}: {line}")
        if section == "design":
            values[match.group(1)] = float(match.group(2))
        elif section == "timing":
            values[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
        else:
            values["unrouted"] = int(match.group(1))
    if tuple(seen) != SECTIONS:
        fail(f"{path} has sections {seen}, expected {list(SECTIONS)}")
    needed = ["cells", "area", "utilization", "unrouted"]
    needed += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    missing = [key for key in needed if key not in values]
    if missing:
        fail(f"{path} lacks {', '.join(missing)}")
    return values


def read_drc(path):
    if not path.is_file():
        fail(f"missing metrics {path}")
    metrics = json.loads(path.read_text())
    if DRC_METRIC not in metrics:
        fail(f"{path} lacks {DRC_METRIC}")
    return int(metrics[DRC_METRIC])


def reset_timed(path):
    if not path.is_file():
        fail(f"missing constraints {path}")
    text = path.read_text().replace("\\\n", " ")
    return not RESET_FALSE_PATH.search(text)


def main():
    if len(sys.argv) < 3:
        fail("usage: pnr_report.py WORK_HOME UNIT [UNIT ...]")
    work = pathlib.Path(sys.argv[1])
    rows = []
    for unit in sys.argv[2:]:
        base = f"asap7/{unit}/base"
        values = read_summary(work / "reports" / base / "6_vae_unit.rpt")
        values["drc"] = read_drc(work / "logs" / base / "5_2_route.json")
        values["reset"] = reset_timed(work / "results" / base / "6_final.sdc")
        slacks = [values[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        values["pass"] = (min(slacks) >= 0 and values["unrouted"] == 0 and values["drc"] == 0
                          and values["reset"])
        rows.append((unit, values))

    header = ["unit", "cells", "area um2", "util %", "setup WC", "hold WC", "setup BC",
              "hold BC", "unrouted", "DRC", "reset timed", "result"]
    table = [header]
    for unit, values in rows:
        table.append([
            unit, f"{values['cells']:.0f}", f"{values['area']:.1f}",
            f"{values['utilization']:.1f}", f"{values['setup WC']:.1f}",
            f"{values['hold WC']:.1f}", f"{values['setup BC']:.1f}", f"{values['hold BC']:.1f}",
            str(values["unrouted"]), str(values["drc"]), "yes" if values["reset"] else "no",
            "pass" if values["pass"] else "FAIL"
        ])
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    for row in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    sys.exit(0 if all(values["pass"] for _, values in rows) else 1)


if __name__ == "__main__":
    main()
