"""Draw the mutant lines once with shuf and write the mutant table.

The table is written before any mutant is run.  A later draw only appends rows.
"""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
SEED = "veronica-ae mutant draw"

# unit folder, share of the 30 lines, test that runs against it
UNITS = {
    "common": (3, "unit:tmr"),  # timer and SECDED lines are given unit:timer and unit:secded
    "input": (4, "unit:input"),
    "conv": (3, "unit:encoder"),
    "dense": (3, "unit:encoder"),
    "select": (4, "unit:select"),
    "sched": (5, "unit:sched"),
    "cfg": (5, "unit:cfg"),
    "health": (3, "unit:health"),
}

# event buffer units: files below rtl/evb, share and test
EVB_UNITS = {
    "evb_input": (1, "unit:evb_ring", ["vae_evb_input.sv"]),
    "evb_ring": (2, "unit:evb_ring", ["vae_evb_ring.sv"]),
    "evb_trigger": (2, "unit:evb_trigger", ["vae_evb_trigger.sv"]),
    "evb_pack": (2, "unit:evb_pack", ["vae_evb_pack*.sv"]),
    "evb_readout": (2, "unit:evb_readout", ["vae_evb_store.sv", "vae_evb_readout.sv"]),
    "evb_cfg": (2, "unit:evb_cfg", ["vae_evb_cfg*.sv"]),
}

# second draw of the event buffer, 19 lines so that the block has 30, over its files below rtl/
# (the copy's zero suppression and CRC, the register unit's parts and the shared register pieces
# it uses); rows whose lines the later RTL removed get their replacements from the same unit
EVB_UNITS_SECOND = {
    "evb_input": (1, "unit:evb_ring", ["evb/vae_evb_input.sv"]),
    "evb_ring": (3, "unit:evb_ring", ["evb/vae_evb_ring.sv"]),
    "evb_trigger": (3, "unit:evb_trigger", ["evb/vae_evb_trigger.sv"]),
    "evb_pack": (4, "unit:evb_pack", ["evb/vae_evb_pack.sv", "evb/vae_evb_zs.sv",
                                      "evb/vae_evb_crc.sv"]),
    "evb_readout": (3, "unit:evb_readout", ["evb/vae_evb_store.sv", "evb/vae_evb_readout.sv"]),
    "evb_cfg": (5, "unit:evb_cfg", ["evb/vae_evb_cfg*.sv", "evb/vae_evb_apb.sv",
                                    "evb/vae_evb_settings.sv", "evb/vae_evb_mod_settings.sv",
                                    "evb/vae_evb_counters.sv", "common/vae_apb_completer.sv",
                                    "common/vae_ctr_bank.sv", "common/vae_status_bank.sv",
                                    "common/vae_apply_control.sv"]),
}

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("ge-gt", r">=", ">"),
    ("gt-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("lt-le", r" < ", " <= "),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("true-false", r"1'b1", "1'b0"),
    ("false-true", r"1'b0", "1'b1"),
    ("band-bor", r" & ", " | "),
    ("bor-band", r" \| ", " & "),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~", ""),
    ("shl-shr", r"<<(?!<)", ">>"),
    ("shr-shl", r"(?<!>)>>(?!>)", "<<"),
]

SKIP = re.compile(r"^\s*(//|input|output|logic|parameter|localparam|typedef|import|module|endmodule|"
                  r"package|endpackage|function|endfunction|assert|assume|cover|property|endproperty|"
                  r"`|\.|\)|\(|end\b|begin\b|default:|genvar|int\b|integer\b|for\b)")
CONTROL = re.compile(r"state|valid|ptr|pointer|count|phase|crossing|deficit|turn|pending|busy|lock|mask|"
                     r"due|deadline|enable|load|flush|run|strobe|drop|trunc|bank|swap|scrub|desc|head|tail|"
                     r"alloc|sel|slot|cycle|mismatch|error|err|ready|write|read|we\b|addr", re.I)


def unit_files(unit, second=False):
    if second:
        return sorted({path for pattern in EVB_UNITS_SECOND[unit][2]
                       for path in (ROOT / "rtl").glob(pattern)})
    if unit in EVB_UNITS:
        return sorted({path for pattern in EVB_UNITS[unit][2]
                       for path in (ROOT / "rtl" / "evb").glob(pattern)})
    return sorted((ROOT / "rtl" / unit).glob("*.sv"))


def candidates(unit, second=False):
    rows = []
    for path in unit_files(unit, second):
        if path.name in ("vae_pkg.sv", "vae_evb_pkg.sv"):
            continue
        in_assert_block = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if "ASSERTIONS" in text:
                in_assert_block = True
            if in_assert_block or not code.strip() or SKIP.match(code):
                continue
            for name, pattern, replacement in OPERATORS:
                if len(re.findall(pattern, code)) == 1:
                    new = re.sub(pattern, replacement, code).rstrip()
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path.relative_to(ROOT).as_posix(), number, kind, name,
                                 code.rstrip(), new))
                    break
    return rows


def shuffled(items, tag):
    """Order items with shuf and a fixed random source."""
    if not items:
        return []
    source = subprocess.run(["bash", "-c", f"yes '{SEED} {tag}' | head -c 65536"],
                            capture_output=True, check=True).stdout
    random_file = ROOT / "build" / "mutant-random-source"
    random_file.parent.mkdir(exist_ok=True)
    random_file.write_bytes(source)
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={random_file}"], input=lines.encode(),
                            capture_output=True, check=True).stdout.decode().split()
    return [items[int(index)] for index in result]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", action="store_true", help="append a further draw to the existing table")
    parser.add_argument("--evb", action="store_true", help="draw the event buffer units")
    parser.add_argument("--evb-second", action="store_true",
                        help="the event buffer's second draw, with the replacements given")
    parser.add_argument("--replace", action="append", default=[], metavar="UNIT",
                        help="add one replacement line in UNIT (once per removed row)")
    args = parser.parse_args()
    draw_units = ({unit: (share, test) for unit, (share, test, _) in EVB_UNITS.items()}
                  if args.evb else UNITS)
    if args.evb_second:
        draw_units = {unit: (share + args.replace.count(unit), test)
                      for unit, (share, test, _) in EVB_UNITS_SECOND.items()}
    existing = []
    if TABLE.exists():
        if not args.add:
            print(f"{TABLE} exists: the draw is made once, use --add for a later draw")
            return 1
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], int(row["line"])) for row in existing}
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    rows = list(existing)
    want_control = True
    for unit, (share, test) in draw_units.items():
        pool = [row for row in candidates(unit, args.evb_second) if (row[0], row[1]) not in taken]
        tag = unit + (" second" if args.evb_second else "")
        control = shuffled([row for row in pool if row[2] == "control"], tag + " control")
        data = shuffled([row for row in pool if row[2] == "data"], tag + " data")
        picked = []
        while len(picked) < share and (control or data):
            source = control if (want_control and control) or not data else data
            picked.append(source.pop(0))
            want_control = not want_control
        if len(picked) < share:
            print(f"unit {unit}: only {len(picked)} candidate lines")
        for file, number, kind, name, old, new in picked:
            row_test = test
            if "vae_timer" in file:
                row_test = "unit:timer"
            elif "secded" in file:
                row_test = "unit:secded"
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number,
                         "class": kind, "operator": name, "old": old.strip(), "new": new.strip(),
                         "test": row_test, "waiver": ""})
            next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"wrote {len(rows)} rows to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
