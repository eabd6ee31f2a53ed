import argparse
import os

FULL = 0xFFFFFFFF


# STIMULUS LINES
def _frame(fields):
    k, p, m, gaps = (int(x) for x in fields[1:5])
    return ("F", k, p, m, gaps, [int(w, 16) for w in fields[5:11]])


def _timed(fields):
    return (fields[0], int(fields[1]), int(fields[2]))


def _crossing(fields):
    return (fields[0], int(fields[1]))


READERS = {
    "F": _frame,
    "J": lambda fields: ("J", int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4], 16)),
    "W": lambda fields: ("W", int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16)),
    "R": lambda fields: ("R", int(fields[1]), int(fields[2]), int(fields[3], 16)),
    "B": _timed,
    "S": _timed,
    "U": _timed,
    "N": _crossing,
    "Q": _crossing,
    "X": lambda fields: ("X", int(fields[1]), int(fields[2]), int(fields[3])),
}


def _write_frame(command):
    _, k, p, m, gaps, words = command
    return "F %d %d %d %d %s" % (k, p, m, gaps, " ".join("%016x" % w for w in words))


WRITERS = {
    "F": _write_frame,
    "J": lambda command: "J %d %d %d %016x" % command[1:],
    "W": lambda command: "W %d %d %03x %08x" % command[1:],
    "R": lambda command: "R %d %d %03x" % command[1:4],
    "B": lambda command: "%s %d %d" % command,
    "S": lambda command: "%s %d %d" % command,
    "U": lambda command: "%s %d %d" % command,
    "N": lambda command: "%s %d" % command,
    "Q": lambda command: "%s %d" % command,
    "X": lambda command: "X %d %d %d" % command[1:],
}


def parse_stimulus(text, readers):
    """Return the P line values and the command tuples; readers adds the commands of one block."""
    commands = []
    header = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        kind = fields[0]
        if kind == "P":
            header = (int(fields[1]), int(fields[2]))
        elif kind in READERS:
            commands.append(READERS[kind](fields))
        elif kind in readers:
            commands.append(readers[kind](fields))
        else:
            raise ValueError("unknown stimulus command: %s" % line)
    if header is None:
        raise ValueError("stimulus has no P line")
    return header, commands


# A command kind that neither table knows is left out of the file.
def stimulus_lines(header, commands, writers):
    lines = ["P %d %d" % header]
    for command in commands:
        kind = command[0]
        if kind in WRITERS:
            lines.append(WRITERS[kind](command))
        elif kind in writers:
            lines.append(writers[kind](command))
    return lines


# APB OPERATIONS
def apb_operation(command, index, cycles):
    write = command[0] == "W"
    return {"time": cycles * command[1] + command[2], "write": write, "addr": command[3], "data": command[4] if write else 0,
            "mask": 0 if write else (command[4] if len(command) > 4 else FULL), "index": index, "stalled": False}


class ApbMaster:
    """One access at a time in file order; the model supplies apb_read and apb_write."""

    def apb_cycle(self, t, ready, reset):
        if self.apb_current is None:
            if self.apb_next >= len(self.apb_ops) or t < self.apb_free:
                return
            op = self.apb_ops[self.apb_next]
            if t < op["time"]:
                return
            self.apb_current = op
            op["setup"] = t

            # A setup phase with i_rst_n low is not decoded, so the access
            # returns zero data and PSLVERR and has no effect when it completes.
            op["decoded"] = not reset
            if not op["decoded"]:
                op["rdata"], op["err"] = 0, 1
                return

            # A read is sampled in its setup cycle, so a change in its access
            # cycle (the first strobe, a boundary) is not seen.
            if not op["write"]:
                op["rdata"], op["err"] = self.apb_read(t, op["addr"])
            return
        op = self.apb_current
        if not ready:
            return
        if op["write"] and op["decoded"]:
            result = self.apb_write(t, op["addr"], op["data"])
            if result is None:
                op["stalled"] = True
                return
            op["rdata"], op["err"] = result
        op["done"] = t
        self.apb_current = None
        self.apb_next += 1
        self.apb_free = t + 1


# EXPECTATION LINES
def apb_lines(operations, cycles):
    lines = []
    for op in operations:
        if op["write"]:
            lines.append("A %d 00000000 00000000 %d" % (op["index"], op["err"]))
        else:
            mask = op["mask"]
            lines.append("A %d %08x %08x %d" % (op["index"], op["rdata"] & mask, mask, op["err"]))
        lines.append("E %d %d %d" % (op["index"], op["done"] // cycles, op["done"] % cycles))
    return lines


def sum_lines(sums):
    return ["C %d %s" % (total, " ".join(str(i) for i in indices)) for indices, total in sums]


# GENERATOR
class Script:
    """Command list of one case with a cursor in cycles; a subclass sets CYCLES."""

    def at(self, k, p=2):
        self.cursor = self.CYCLES * k + p
        return self

    def write(self, addr, data):
        k, p = divmod(self.cursor, self.CYCLES)
        self.commands.append(("W", k, p, addr, data))
        self.cursor += 2
        self.operations += 1
        return self.operations - 1

    def read(self, addr, mask=FULL):
        k, p = divmod(self.cursor, self.CYCLES)
        self.commands.append(("R", k, p, addr, mask))
        self.cursor += 2
        self.operations += 1
        return self.operations - 1


def case_arguments(description, cases):
    """Parse the command line; with --list print the cases and return None."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("name", nargs="?")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--out")
    args = parser.parse_args()
    if args.list:
        for name, (first, second, _, _) in cases.items():
            print(name, first, second)
        return None
    if not args.name or not args.out or args.name not in cases:
        parser.error("give a case name from --list and --out")
    return args


def write_case(out, stimulus, expect):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    with open(os.path.join(out, "expect.txt"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
