"""Merge Verilator coverage of the top-level cases and report RTL line and branch coverage."""

import argparse
import pathlib
import re
import subprocess
import sys

from known import known_failures

ROOT = pathlib.Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TARGET = 90.0

# Each block's test plan cover points sit in their own module, so the user page tells them apart.
# Verilator names the page after the module with its parameter values appended (vae_evb_tb_cover__N1
# for N_MODULES 1), so each pattern takes those pages as well.
COVER_PAGES = {
    "vae": re.compile(r"v_user/vae_tb_cover(__\w+)?"),
    "evb": re.compile(r"v_user/vae_evb_tb_cover(__\w+)?"),
}


def exclusions():
    """Lines excluded from the figure: file:line and a reason on each line."""
    result = set()
    for line in EXCLUSIONS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            location, _, reason = line.partition(" ")
            if not reason.strip():
                raise SystemExit(f"coverage exclusion without a reason: {line}")
            file, _, number = location.partition(":")
            result.add((file, int(number)))
    return result


def cover_points(data, page):
    """Hits of the test plan cover points on one user page, summed over the cases."""
    hits = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for path in data:
        for line in path.read_text(errors="replace").splitlines():
            match = entry.match(line)
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
            if page.fullmatch(fields.get("page", "")):
                hits[fields["o"]] = hits.get(fields["o"], 0) + int(match.group(2))
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--block", choices=sorted(COVER_PAGES), default="vae",
                        help="vae for the concentrator, evb for the event buffer")
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    data = sorted(build.rglob("coverage.dat"))
    if not data:
        print(f"coverage: no coverage.dat below {build}")
        return 1
    cases = sorted(path.parent.name for path in data)
    uncovered = sorted(path.parent.name for path in build.glob("cases/*/sim.log")
                       if path.parent.name not in cases)
    print(f"coverage over {len(cases)} cases")
    if uncovered:
        print("  cases without coverage data, not in the figures: " + ", ".join(uncovered))
    info = build / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data],
                   check=True)
    excluded = exclusions()
    lines = {}
    branches = {}
    source = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            path = pathlib.Path(text[3:]).resolve()
            source = path.relative_to(ROOT).as_posix() if ROOT in path.parents else None
            if source and not source.startswith("rtl/"):
                source = None
        elif source and text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = (source, int(number))
            if key not in excluded:
                lines[key] = max(lines.get(key, 0), int(hits))
        elif source and text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            key = (source, int(number))
            if key not in excluded:
                branch_key = (source, int(number), block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[branch_key] = max(branches.get(branch_key, 0), count)
    if not lines:
        print("coverage: no RTL lines in the coverage data")
        return 1
    line_pct = 100.0 * sum(1 for hits in lines.values() if hits) / len(lines)
    branch_pct = (100.0 * sum(1 for hits in branches.values() if hits) / len(branches)
                  if branches else 0.0)
    print(f"FIGURE line_coverage {line_pct:.1f} ({len(lines)} lines)")
    print(f"FIGURE branch_coverage {branch_pct:.1f} ({len(branches)} branches)")
    per_file = {}
    for (file, _), hits in lines.items():
        total, hit = per_file.get(file, (0, 0))
        per_file[file] = (total + 1, hit + (1 if hits else 0))
    for file, (total, hit) in sorted(per_file.items()):
        print(f"  {file}: {100.0 * hit / total:.1f}% of {total} lines")
    known = known_failures()
    points = cover_points(data, COVER_PAGES[args.block])
    if not points:
        print("coverage: no test plan cover points in the coverage data")
        return 1
    unhit = []
    for name, count in sorted(points.items()):
        print(f"  cover {name}: {count}")
        if count == 0 and f"cover:{name}" not in known:
            unhit.append(name)
    print(f"FIGURE cover_points {sum(1 for c in points.values() if c)} of {len(points)} hit")
    missed = line_pct < TARGET or branch_pct < TARGET
    if missed and "target:coverage" in known:
        print("coverage below target, listed in doc/known_issues.rst as target:coverage")
        missed = False
    if unhit:
        print("cover points never hit: " + ", ".join(unhit))
    return 1 if missed or unhit else 0


if __name__ == "__main__":
    sys.exit(main())
