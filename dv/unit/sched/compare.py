#!/usr/bin/env python3
"""Compares the logged crossings of the scheduler testbench with the model."""

import sys


def read(path):
    lines = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if parts:
                lines[(parts[0], int(parts[1]))] = parts[2:]
    return lines


def shares(actual, n_modules, guarantee):
    beyond = [0] * n_modules
    for (kind, _), fields in actual.items():
        if kind != 'L':
            continue
        header = int(fields[0], 16)
        for m in range(n_modules):
            words = (header >> (15 - 6 * m)) & 7
            beyond[m] += max(0, words - guarantee)
    return beyond


def main():
    expect_path, actual_path, label = sys.argv[1:4]
    expected = read(expect_path)
    actual = read(actual_path)
    failures = 0
    for key in sorted(expected, key=lambda k: (k[1], k[0])):
        got = actual.get(key)
        # an upset line lists every accepted flag pair, the testbench logs one
        if key[0] == 'S' and got and len(got) == 1 and got[0] in expected[key]:
            continue
        if got != expected[key]:
            failures += 1
            if failures <= 20:
                where = f"{'cycle' if key[0] == 'S' else 'crossing'} {key[1]} {key[0]}"
                print(f"{label}: {where}: expected {' '.join(expected[key])}")
                print(f"{label}: {where}: actual   {' '.join(got) if got else 'missing'}")
    for key in sorted(actual, key=lambda k: k[1]):
        if key in expected:
            continue
        if key[0] == 'S':
            failures += 1
            if failures <= 20:
                print(f"{label}: cycle {key[1]}: SEU flags {actual[key][0]} without an upset")
        elif key[0] == 'D':
            failures += 1
            if failures <= 20:
                print(f"{label}: cycle {key[1]}: {actual[key][0]} fixed discards, none expected")
    if len(sys.argv) > 4:
        n_modules = int(sys.argv[4])
        beyond = shares(actual, n_modules, 2)
        total = sum(beyond)
        print(f"{label}: words beyond the guarantee per module {beyond}")
        if total == 0 or abs(beyond[0] / total - 0.6) > 0.02 or abs(beyond[1] - beyond[2]) > 2:
            print(f"{label}: shares are not 3:1:1")
            failures += 1
    print(f"{label}: {len(expected)} lines compared, {failures} mismatches")
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
