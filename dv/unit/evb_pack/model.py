#!/usr/bin/env python3
import argparse
import random
import zlib

CELLS = 48
CODE_W = 7
MAX_MODULES = 3
MARKER = 0xEB
STORE_MACROS = 10
OFF, RAW, ZS = 0, 1, 2
NO_FRAME = 1
WORD_MASK = 0xFFFFFFFF

# spacing of copy starts after a copy that reads the ring, and the results latency
COPY_SPACING = 9
T_RESULT = 10
T_STORE_WRITE = 20


class Module:
    def __init__(self, mode, thresholds, flags, frame_bx, codes):
        self.mode = mode
        self.thresholds = thresholds
        self.flags = flags
        self.frame_bx = frame_bx
        self.codes = codes


class Event:
    def __init__(self, start, cut, before, bx_bad, event_bx, number, miss, slot, modules):
        self.start = start
        self.cut = cut
        self.before = before
        self.bx_bad = bx_bad
        self.event_bx = event_bx
        self.number = number
        self.miss = miss
        self.slot = slot
        self.modules = modules


def pack_fields(values, width):
    """Cell 0 in the least significant field, as the packed arrays of the design."""
    total = 0
    for i, value in enumerate(values):
        total |= value << (width * i)
    return total


def bits_to_words(bits):
    """A string of '0' and '1', first bit in bit 31 of the first word, padded with zeros."""
    bits += "0" * (-len(bits) % 32)
    return [int(bits[i:i + 32], 2) for i in range(0, len(bits), 32)]


def subpacket(index, module):
    if module.mode == OFF:
        return []
    data = module.flags == 0
    if not data:
        kept = []
    elif module.mode == RAW:
        kept = list(module.codes)
    else:
        kept = [c for c, t in zip(module.codes, module.thresholds) if c > t]
    frame_bx = module.frame_bx
    header = (index << 30) | (frame_bx << 18) | (len(kept) << 12) | (module.mode << 10)
    header |= module.flags
    if not data:
        return [header]
    words = [header]
    if module.mode == ZS:
        bitmap = "".join("1" if c > t else "0" for c, t in zip(module.codes, module.thresholds))
        words += bits_to_words(bitmap + "0" * 16)
    words += bits_to_words("".join(format(c, "07b") for c in kept))
    return words


def packet(event, n_modules):
    body = []
    mask = 0
    if not event.cut:
        for m in range(n_modules):
            sub = subpacket(m, event.modules[m])
            if sub:
                mask |= 1 << m
            body += sub
    length = 2 + len(body) + 1
    plain = not event.cut and not event.before
    bx = event.event_bx if plain and not event.bx_bad else 0
    bx_bad = 1 if plain and event.bx_bad else 0
    head0 = (MARKER << 24) | event.number
    head1 = (bx << 20) | (event.miss << 12) | (mask << 9) | (length << 3)
    head1 |= (bx_bad << 2) | (int(event.cut) << 1) | int(event.before)
    words = [head0, head1] + body
    crc = zlib.crc32(b"".join(w.to_bytes(4, "big") for w in words))
    words.append(crc)
    assert 3 <= length <= 45 and len(words) == length
    return words


# EVENT GENERATION
def random_codes(rng, style):
    if style == "zero":
        return [0] * CELLS
    if style == "max":
        return [127] * CELLS
    if style == "sparse":
        return [rng.randrange(1, 128) if rng.random() < 0.15 else 0 for _ in range(CELLS)]
    if style == "low":
        return [rng.randrange(0, 4) for _ in range(CELLS)]
    return [rng.randrange(128) for _ in range(CELLS)]


def random_thresholds(rng, style, codes):
    if style == "zero":
        return [0] * CELLS
    if style == "max":
        return [127] * CELLS
    if style == "equal":
        # kept exactly when above, so equal codes are dropped
        return [max(0, c - rng.randrange(2)) for c in codes]
    if style == "low":
        return [rng.randrange(0, 3) for _ in range(CELLS)]
    return [rng.randrange(128) for _ in range(CELLS)]


def random_module(rng, mode=None, flags=None, full=False):
    if mode is None:
        mode = rng.choice([OFF, RAW, ZS, ZS])
    if flags is None:
        flags = 0 if rng.random() < 0.6 else rng.randrange(1, 32)
    if full:
        codes = [rng.randrange(1, 128) for _ in range(CELLS)]
        thresholds = [0] * CELLS
    else:
        codes = random_codes(rng, rng.choice(["uniform", "sparse", "zero", "max", "low"]))
        thresholds = random_thresholds(rng, rng.choice(["uniform", "zero", "max", "equal", "low"]),
                                       codes)
    frame_bx = rng.randrange(4096)
    return Module(mode, thresholds, flags, frame_bx, codes)


def random_event(rng, start, cut=False, before=False, modes=None, flags=None, full=False):
    modules = []
    for m in range(MAX_MODULES):
        mode = None if modes is None else modes[m]
        module = random_module(rng, mode, None if flags is None else flags[m], full)
        if before:
            module.flags = NO_FRAME
        modules.append(module)
    return Event(start, cut, before, rng.random() < 0.15, rng.randrange(4096),
                 rng.randrange(1 << 24), rng.randrange(256), rng.randrange(32), modules)


def next_start(rng, events, low=None, high=None):
    """Cut and before-start copies may be followed 1 to 8 cycles later, as after a relock. The
    ring has two copies in flight, so the copy two back must have its results first."""
    event = events[-1]
    least = 1 if event.cut or event.before else COPY_SPACING
    if len(events) > 1:
        least = max(least, events[-2].start + T_RESULT - event.start)
    low = least if low is None else max(low, least)
    high = max(low, high if high is not None else low + 12)
    return event.start + rng.randint(low, high)


def generate(case, seed):
    rng = random.Random(seed)
    events = []
    start = 8
    if case == "random":
        for _ in range(400):
            roll = rng.random()
            event = random_event(rng, start, cut=roll < 0.25, before=0.25 <= roll < 0.35)
            events.append(event)
            start = next_start(rng, events)
    elif case == "full":
        # back to back every crossing, largest packets and every all-kept shape
        for i in range(200):
            modes = [rng.choice([RAW, ZS]) for _ in range(MAX_MODULES)]
            if i % 3 == 0:
                modes = [ZS] * MAX_MODULES
            event = random_event(rng, start, modes=modes, flags=[0] * MAX_MODULES, full=True)
            events.append(event)
            start += COPY_SPACING
    elif case == "cut":
        # cut copies followed 1 to 8 cycles later by another copy of any kind
        for _ in range(300):
            roll = rng.random()
            if roll < 0.6:
                event = random_event(rng, start, cut=True)
            else:
                event = random_event(rng, start, before=roll > 0.9)
            events.append(event)
            start = next_start(rng, events, high=8 if event.cut or event.before else 12)
    elif case == "modes":
        # every mode combination, each with cell data, without, and before the start
        for combo in range(27):
            modes = [(combo // 9) % 3, (combo // 3) % 3, combo % 3]
            for variant in range(4):
                flags = [0] * MAX_MODULES if variant < 2 else None
                event = random_event(rng, start, modes=modes, flags=flags, before=variant == 3)
                events.append(event)
                start = next_start(rng, events, high=COPY_SPACING)
    elif case == "close":
        # a copy before the start followed 1 to 8 cycles later by another, for example an L1A of
        # crossing 5 with latency 100 and one sampled at the boundary of crossing 6 when a relock
        # lands four cycles into crossing 6
        for i in range(240):
            events.append(random_event(rng, start, before=True))
            kind = (i // 8) % 5
            modes = [rng.choice([RAW, ZS]) for _ in range(MAX_MODULES)] if kind == 3 else None
            flags = [0] * MAX_MODULES if kind >= 3 else None
            events.append(random_event(rng, start + 1 + i % 8, cut=kind == 1, before=kind == 2,
                                       modes=modes, flags=flags, full=kind == 3))
            start = next_start(rng, events, low=COPY_SPACING)
    elif case == "slots":
        # a copy with cell data, a cut or before-start copy at its next boundary and a copy with
        # cell data 1 to 8 cycles after that, so a start lands on P1 + 10 to P1 + 17 of the first
        for i in range(200):
            events.append(random_event(rng, start, modes=[ZS] * MAX_MODULES,
                                       flags=[0] * MAX_MODULES))
            events.append(random_event(rng, start + COPY_SPACING, cut=i % 2 == 0,
                                       before=i % 2 == 1))
            modes = [rng.choice([RAW, ZS]) for _ in range(MAX_MODULES)]
            events.append(random_event(rng, start + COPY_SPACING + 1 + (i // 2) % 8, modes=modes,
                                       flags=[0] * MAX_MODULES))
            start = next_start(rng, events)
    else:
        raise SystemExit(f"unknown case {case}")
    return events


# FILES
def write_stimulus(path, events):
    with open(path, "w") as handle:
        for e in events:
            fields = [e.start, int(e.cut), int(e.before), int(e.bx_bad), e.event_bx, e.number,
                      e.miss, e.slot]
            line = " ".join(format(v, "x") for v in fields)
            for module in e.modules:
                line += " %x %x %x %x %x" % (module.mode, pack_fields(module.thresholds, CODE_W),
                                             module.flags, module.frame_bx,
                                             pack_fields(module.codes, CODE_W))
            handle.write(line + "\n")


def write_expected(path, events, n_modules):
    with open(path, "w") as handle:
        for e in events:
            words = packet(e, n_modules)
            length = len(words)
            rows = (length + STORE_MACROS - 1) // STORE_MACROS
            words += [0] * (rows * STORE_MACROS - length)
            for r in range(rows):
                done = r == rows - 1
                fields = [e.start + T_STORE_WRITE + r, e.slot, r, int(done), length if done else 0]
                fields += words[r * STORE_MACROS:(r + 1) * STORE_MACROS]
                handle.write(" ".join(format(v, "x") for v in fields) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--modules", type=int, default=MAX_MODULES)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    events = generate(args.case, args.seed)
    write_stimulus(args.stim, events)
    write_expected(args.expect, events, args.modules)


if __name__ == "__main__":
    main()
