#!/usr/bin/env python3
"""Case generator of the event buffer: writes stim.txt and expect.txt for one named case from the model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import case_file  # noqa: E402
import evb_model as em  # noqa: E402
import showers  # noqa: E402
import vae_model as vm  # noqa: E402

CYCLES = em.CYCLES
FULL = em.FULL

# REGISTER ADDRESSES
ID, PARAMS, CTRL, APPLY, APPLY_STATUS, STATUS, IRQ_STATUS, IRQ_ENABLE, EVENT_COUNT = (
    0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020)
G_L1_LATENCY, G_BCR, G_LINK, G_BUSY = 0x040, 0x044, 0x048, 0x04C
COUNTER = {name: 0x080 + 4 * i for i, name in enumerate(em.GLOBAL_COUNTERS)}
MODULE_COUNTER = {name: offset for offset, name in em.MODULE_COUNTERS.items()}
UTILIZATION_TARGET = 0.95


def page(m, offset):
    return 0x100 + 0x100 * m + offset


def mode_word(mode, delay=0):
    return mode | (delay << 4)


def threshold_words(thresholds):
    words = [0] * 12
    for i, value in enumerate(thresholds):
        words[i // 4] |= (value & 0x7F) << (8 * (i % 4))
    return words


class Scenario(case_file.Script):
    """Builds the command list of one case; frame BX values are filled in from a timer pass at the end."""

    CYCLES = CYCLES

    def __init__(self, n_modules, events, seed):
        self.n_modules, self.events = n_modules, events
        self.rng = np.random.default_rng(seed)
        self.commands = []
        self.frames = []
        self.cursor = 0
        self.operations = 0
        self.bcr_delay = 0
        self.windows = False
        self.checks = []

    def apply(self):
        return self.write(APPLY, 1)

    def settings(self, k, p=0, latency=None, busy=None, modes=None, thresholds=None, link=None, bcr=None):
        """Shadow writes from crossing k phase p, then APPLY."""
        self.at(k, p)
        if latency is not None:
            self.write(G_L1_LATENCY, latency)
        if busy is not None:
            self.write(G_BUSY, busy)
        if link is not None:
            self.write(G_LINK, link)
        if bcr is not None:
            self.write(G_BCR, bcr)
            self.bcr_delay = bcr
        for m, word in (modes or {}).items():
            self.write(page(m, 0x00), word)
        for m, values in (thresholds or {}).items():
            for w, word in enumerate(threshold_words(values)):
                self.write(page(m, 0x40 + 4 * w), word)
        self.apply()

    def counters(self, names=("L1A", "MISS", "L1A_ERR", "RING_CORR", "RING_UNCORR", "STORE_CORR", "STORE_UNCORR",
                              "STROBE_ERR", "RELOCK_CUT"), module_names=("CRC_ERR", "BX_MISMATCH", "LOCK_LOSS")):
        for name in names:
            self.read(COUNTER[name])
        for m in range(self.n_modules):
            for name in module_names:
                self.read(page(m, MODULE_COUNTER[name]))
        self.read(IRQ_STATUS)
        self.read(STATUS)
        self.read(EVENT_COUNT)

    # STIMULUS
    def l1a(self, k, p=3):
        self.commands.append(("T", k, p))

    def ready(self, k, p, percent, seed=1):
        self.commands.append(("Y", k, p, percent, seed))

    def frame(self, k, p, m, codes, delay=0, bx=None, gaps=0, crc_flip=0, bx_offset=0):
        self.frames.append((k, p, m, gaps, [int(c) for c in codes], delay, bx, crc_flip, bx_offset))

    def stream(self, first, last, modules, source, phase=1, delays=None, skip=None):
        for k in range(first, last):
            for m in modules:
                if skip and skip(k, m):
                    continue
                self.frame(k, phase, m, source(k, m), delay=delays[m] if delays else 0)

    def command(self, *fields):
        self.commands.append(tuple(fields))

    def relock(self, k, p):
        """Three strobes on the pin at phase p of crossings k - 2 to k, the regular ones between them left out."""
        for j in (2, 1, 0):
            self.command("S", k - j, p)
        self.command("N", k - 1)
        self.command("N", k)

    def irq(self, k):
        self.command("I", k)

    def busy(self, k):
        self.command("H", k)

    def require(self, check):
        self.checks.append(check)


# TIMER PASS
def timeline(commands, stop, bcr_delay):
    """Crossing of every cycle (epoch and count since the start, None while stopped) and the BX of each crossing."""
    strobe_off, strobe_extra, reset_cycles, bcr_pins = set(), set(), set(), set()
    for command in commands:
        kind = command[0]
        if kind == "N":
            strobe_off.add(CYCLES * command[1] - 1)
        elif kind == "S":
            strobe_extra.add(CYCLES * command[1] + command[2])
        elif kind == "X":
            start = CYCLES * command[1] + command[2]
            reset_cycles.update(range(start, start + command[3]))
        elif kind == "B":
            bcr_pins.add(CYCLES * command[1] + command[2] + 1)
    timer = em.Timer()
    epoch = 0
    crossing_at = {}
    bx_of = {}
    ends = {}
    for t in range(-em.RESET_LEAD, stop):
        if t in reset_cycles:
            if t - 1 not in reset_cycles:
                timer.reset()
                epoch += 1
            continue
        pin = t - 1
        strobe = (pin in strobe_extra or (pin >= -1 and pin % CYCLES == CYCLES - 1 and pin not in strobe_off)) \
            and pin not in reset_cycles
        event, _ = timer.step(strobe)
        if event and event != "start":
            ends[(epoch, timer.crossing - 1)] = event
        if timer.running:
            crossing_at[t] = (epoch, timer.crossing)
            bx_of[(epoch, timer.crossing)] = timer.bx
            if t in bcr_pins and t - 1 not in reset_cycles:
                timer.bcr(bcr_delay)
    return crossing_at, bx_of, ends


def resolve_frames(scenario, stop):
    crossing_at, bx_of, _ = timeline(scenario.commands, stop, scenario.bcr_delay)
    commands = []
    for k, p, m, gaps, codes, delay, bx, crc_flip, bx_offset in scenario.frames:
        if m >= scenario.n_modules:
            continue
        end = CYCLES * k + p + 5 + bin(gaps & 0x3F).count("1")
        where = crossing_at.get(end)
        if bx is None:
            bx = 0
            if where is not None:
                target = (where[0], where[1] + 1 + delay)
                last = max(c for e, c in bx_of if e == where[0]) if target not in bx_of else None
                if last is None:
                    bx = bx_of[target]
                else:
                    bx = (bx_of[(where[0], last)] + target[1] - last) % (vm.BX_MAX + 1)
            bx = (bx + bx_offset) % 4096
        commands.append(("F", k, p, m, gaps, vm.build_frame(bx, codes, crc_flip=crc_flip)))
    return commands


# SOURCES
def shower_source(scenario, share_random=0.2):
    rng = scenario.rng
    pool = np.concatenate([showers.shower_codes(rng, 4096), showers.random_codes(rng, 1024)])

    def source(k, m):
        return pool[rng.integers(0, len(pool))]
    return source


def constant_source(code):
    return lambda k, m: [code] * 48


def quick_setup(s, latency=20, modes=None, thresholds=None, busy=None, k=1):
    s.settings(k, 0, latency=latency, busy=busy, modes=modes, thresholds=thresholds)


def standard_thresholds(s):
    return {m: [int(v) for v in s.rng.integers(0, 24, 48)] for m in range(s.n_modules)}


# CASES
def case_basic(s):
    modes = {0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 2)}
    delays = [0, 0, 2]
    quick_setup(s, modes=modes, thresholds=standard_thresholds(s))
    s.stream(-1, 160, range(s.n_modules), shower_source(s), delays=delays)
    for k in list(range(4, 30, 3)) + list(range(40, 60)) + [90, 91, 93, 120]:
        s.l1a(k, int(s.rng.integers(0, 9)))
    for k in (5, 30, 50, 100):
        s.irq(k)
        s.busy(k)
    s.at(40, 0)
    s.write(IRQ_ENABLE, FULL)
    s.at(150, 0)
    s.counters()
    s.command("Q", 165)


def case_l1a_flood(s):
    level = s.events // 2 + 4
    quick_setup(s, busy=level, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2)})
    s.stream(-1, 340, range(s.n_modules), shower_source(s))
    s.ready(30, 0, 100)
    for k in range(30, 30 + s.events + 24):
        s.l1a(k, 4)
        s.busy(k)
    s.ready(30 + s.events + 24, 5, 0)
    for k in range(30 + s.events + 24, 150):
        s.l1a(k, 4)
        s.busy(k)
    s.windows = True
    s.at(10, 0)
    s.write(IRQ_ENABLE, em.IRQ_MISS)
    for k in (20, 40, 80):
        s.irq(k)
    s.at(330, 0)
    s.counters()
    s.command("Q", 340)


def start_case(latency):
    def case(s):
        s.command("M", int(s.rng.integers(1, 1 << 31)))

        # Latency written and applied while the timer is stopped.
        s.at(-1, 0)
        s.write(G_L1_LATENCY, latency)
        s.apply()
        s.stream(-1, latency + 40, range(s.n_modules), shower_source(s), delays=[0, 3, 6])
        s.settings(2, 0, modes={1: mode_word(2, 3), 2: mode_word(1, 6)})
        for k in list(range(0, 12)) + list(range(latency - 2, latency + 12)):
            s.l1a(k, 4 if k % 2 else 7)

        # A reset, then L1As right after the timer starts again.
        restart = latency + 45
        s.command("X", restart - 1, 0, 2)
        s.at(restart - 1, 2)
        s.write(G_L1_LATENCY, latency)
        s.apply()
        s.stream(restart - 1, restart + latency + 30, range(s.n_modules), shower_source(s))
        s.l1a(restart - 1, 8)
        for k in list(range(restart, restart + 8)) + list(range(restart + latency - 1, restart + latency + 8)):
            s.l1a(k, 2)
        s.at(restart + latency + 25, 0)
        s.counters()
        s.command("Q", restart + latency + 32)
    return case


def case_delays(s):
    quick_setup(s, modes={0: mode_word(1, 0), 1: mode_word(2, 6), 2: mode_word(1, 3)})
    s.stream(-1, 100, range(s.n_modules), shower_source(s), delays=[0, 6, 3])
    s.settings(100, 0, modes={0: mode_word(2, 6), 1: mode_word(1, 0), 2: mode_word(2, 1)})
    s.stream(100, 200, range(s.n_modules), shower_source(s), delays=[6, 0, 1])
    for k in list(range(25, 95, 4)) + list(range(100, 130)) + list(range(140, 190, 5)):
        s.l1a(k, 5)
    s.at(195, 0)
    s.counters()
    s.command("Q", 200)


def case_frame_phases(s):
    quick_setup(s, modes={0: mode_word(1), 1: mode_word(1, 1), 2: mode_word(2)})
    source = shower_source(s)
    delays = [0, 1, 0]
    for k in range(-1, 260):
        for m in range(s.n_modules):
            q = (k + 3 * m) % 10
            if q == 9:
                continue
            gaps = int(s.rng.integers(0, 4)) << 2 if k % 3 == 0 else 0
            start = CYCLES * k + q - 5 - bin(gaps).count("1")
            s.frame(start // CYCLES, start % CYCLES, m, source(k, m), delay=delays[m], gaps=gaps)
    for k in range(22, 250, 4):
        s.l1a(k, k % 9)
    s.at(255, 0)
    s.counters()
    s.command("Q", 262)


def case_packet_sizes(s):
    rng = s.rng
    quick_setup(s, modes={m: mode_word(2) for m in range(3)})
    codes = {}
    for k in range(-1, 340):
        phase = (k // 20) % 4
        for m in range(s.n_modules):
            if phase == 0:
                values = rng.integers(1, 128, 48)
            elif phase == 1:
                values = np.zeros(48, dtype=np.int64)
            else:
                values = rng.integers(0, 128, 48)
            codes[(k, m)] = values
    s.stream(-1, 340, range(s.n_modules), lambda k, m: codes[(k, m)])

    # Every mode on every module in turn.
    combos = [(a, b, c) for a in range(3) for b in range(3) for c in range(3)]
    for i, combo in enumerate(combos[:12]):
        k = 30 + 25 * i
        s.settings(k, 1, modes={m: mode_word(combo[m]) for m in range(3)},
                   thresholds={m: [int(v) for v in rng.integers(0, 128, 48)] for m in range(3)} if i % 3 == 2 else None)
        for j in (6, 11, 15, 20):
            s.l1a(k + j, 8)

    # One 45-word packet on an idle store, the L1A sampled at a boundary.
    s.settings(331, 0, modes={m: mode_word(2) for m in range(3)}, thresholds={m: [0] * 48 for m in range(3)})
    s.l1a(360 - 1, 8)
    s.stream(340, 380, range(s.n_modules), constant_source(0x55))

    def check(model, expect):
        sampled = CYCLES * 360
        seen = [x for x in model.seen if x.copy.crossing == 360 and len(x.copy.words) == 45]
        if not seen or seen[0].first_valid != sampled + 37:
            raise ValueError("the 45-word packet is not on the port 37 cycles after its L1A")
        return "45-word packet first on the port %d cycles after the sampled L1A" % (seen[0].first_valid - sampled)
    s.require(check)
    s.at(385, 0)
    s.counters()
    s.command("Q", 390)


def case_apply_traffic(s):
    rng = s.rng
    quick_setup(s, modes={0: mode_word(2), 1: mode_word(2), 2: mode_word(1)})
    s.stream(-1, 330, range(s.n_modules), shower_source(s))
    for i in range(12):
        k = 30 + 24 * i
        p = i % 9
        s.at(k, p)
        for m in range(s.n_modules):
            s.write(page(m, 0x00), mode_word(int(rng.integers(0, 3))))
            for w in range(12):
                s.write(page(m, 0x40 + 4 * w), int(rng.integers(0, 1 << 32)) & em.THRESHOLD_MASK)
        s.apply()
        s.apply()
        s.write(page(0, 0x44), 0x01010101)
        s.read(APPLY_STATUS)
        apply_at = s.cursor
        for j in range(-2, 4):
            kk = (apply_at // CYCLES) + j
            s.l1a(kk, 7 if j % 2 else 5)
        s.read(page(0, 0x80))
        s.read(page(1, 0xC4))
    s.at(325, 0)
    s.counters()
    s.command("Q", 332)


def case_relock_cuts(s):
    quick_setup(s, latency=12, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 1)})
    warm = 530
    s.stream(-1, warm + 260, range(s.n_modules), shower_source(s), delays=[0, 0, 1])
    for j in range(1, 9):
        k = warm + 24 * j
        # L1A in crossing k - 1, so P1 is the boundary of k, and the relock lands at P1 + j
        s.l1a(k - 1, 4)
        s.relock(k, j - 1)
        for kk in range(k, k + 14, 3):
            s.l1a(kk, 6)
    for k in (warm - 20, warm - 10):
        s.l1a(k, 1)
    s.at(warm + 240, 0)
    s.counters()
    s.command("Q", warm + 262)


# CUT ROWS
def crossing_starts(s, stop):
    """First cycle of every (epoch, crossing) and the crossings that a relock ends, from a timer pass."""
    crossing_at, _, ends = timeline(s.commands, stop, s.bcr_delay)
    starts = {}
    for t in sorted(crossing_at):
        starts.setdefault(crossing_at[t], t)
    return starts, ends


def cut_rows(s, stop):
    """(epoch, row a, relock boundary F) of every row write that a relock cuts."""
    starts, ends = crossing_starts(s, stop)
    found = []
    for (epoch, c), event in sorted(ends.items()):
        if event != "relock" or c < 1:
            continue
        end = starts[(epoch, c + 1)]
        if end - starts[(epoch, c)] < em.SUB_ROWS:
            found.append((epoch, c - 1, end))
    return found


def l1a_sampled(s, cycle):
    pin = cycle - 1
    s.l1a(pin // CYCLES, pin % CYCLES)


def hit_cut_rows(s, stop, latency, delays):
    """L1As whose row X or module rows are cut rows, and one sampled in each cut crossing."""
    starts, _ = crossing_starts(s, stop)
    taken = set()
    targets = []
    for epoch, a, relock in cut_rows(s, stop):
        # Sampled in the last cycle of crossing a + 1, so its copy starts at the relock
        if (epoch, a + 1) in taken or a + 1 < latency:
            raise ValueError("cut crossing %d has no free L1A after the start" % (a + 1))
        taken.add((epoch, a + 1))
        l1a_sampled(s, relock - 1)
        for x in sorted({a} | {a + 1 + d for d in delays}):
            if (epoch, x) in targets:
                continue
            c = x + latency
            if (epoch, c) in taken or (epoch, c + 1) not in starts:
                raise ValueError("the L1A for row X %d of cut row %d has no crossing of its own" % (x, a))
            taken.add((epoch, c))
            first = starts[(epoch, c)]
            l1a_sampled(s, first + min(4, starts[(epoch, c + 1)] - first - 1))
            targets.append((epoch, x))
    return targets


def cut_row_check(s, stop, targets):
    """Every read of a cut row is stale or BX bad, and every copy starting at a cut relock is cut."""
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)
    cut = {(epoch, a & em.CROSSING_MASK): relock for epoch, a, relock in cut_rows(s, stop)}
    relocks = set(cut.values())
    wanted = {(epoch, x & em.CROSSING_MASK) for epoch, x in targets}

    def check(model, expect):
        rows = bx_words = at_relock = 0
        found = set()
        for seen in model.seen:
            copy = seen.copy
            if seen.state == 2 or copy.before:
                continue
            if copy.p1 in relocks:
                if len(seen.words) != 3 or not seen.words[1] & 2:
                    raise ValueError("event %d starts at a relock that cuts a row write and is not cut" % copy.event)
                at_relock += 1
                continue
            if copy.cut:
                continue
            epoch = crossing_at[copy.p1][0]
            header, subs = em.packet_flags(seen.words)
            if (epoch, copy.x) in cut:
                bx_words += 1
                if not header & 4:
                    raise ValueError("event %d: row X %d was cut, and the BX is not bad" % (copy.event, copy.x))
            for m, word in subs.items():
                row = (copy.x - 1 - copy.settings.delay(m)) & em.CROSSING_MASK
                if (epoch, row) in cut:
                    rows += 1
                    if not word & em.FLAG_STALE:
                        raise ValueError("event %d: module %d reads cut row %d, which is not stale" % (
                            copy.event, m, row))
            found.add((epoch, copy.x))
        if wanted - found or at_relock != len(cut):
            raise ValueError("%d target copies missing, %d of %d copies at a cut relock seen" % (
                len(wanted - found), at_relock, len(cut)))
        return "%d cut rows: %d module reads stale, %d BX words bad, %d copies cut at the relock" % (
            len(cut), rows, bx_words, at_relock)
    return check


def case_reset_stale_row(s):
    latency, delays = 20, [0, 6, 3]
    modes = {0: mode_word(1, 0), 1: mode_word(2, 6), 2: mode_word(1, 3)}
    thresholds = standard_thresholds(s)
    reset_at, last = 480, 980
    stop = CYCLES * (last + 1)
    quick_setup(s, latency=latency, modes=modes, thresholds=thresholds)
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=delays)
    for k in range(30, reset_at - 10, 25):
        s.l1a(k, 5)

    # A reset once rows 0 to 478 hold frames, the same settings after it
    s.command("X", reset_at, 3, 5)
    s.settings(reset_at + 2, 0, latency=latency, modes=modes, thresholds=thresholds)

    # Relocks at P + 1, P + 2 and P + 3 of the writes of rows 150, 290 and 430 of the new run
    for a, phase in ((150, 0), (290, 1), (430, 2)):
        starts, _ = crossing_starts(s, stop)
        boundary = starts[(1, a + 1)]
        if boundary % CYCLES:
            raise ValueError("crossing %d of the new run does not start at phase 0" % (a + 1))
        s.relock(boundary // CYCLES, phase)
    targets = hit_cut_rows(s, stop, latency, delays)
    for k in range(reset_at + 30, reset_at + 140, 9):
        s.l1a(k, 2)
    s.require(cut_row_check(s, stop, targets))
    s.at(last - 8, 0)
    s.counters()
    s.command("Q", last)


def case_relock_first_pass(s):
    latency, delays = 12, [0, 6, 2]
    s.command("M", int(s.rng.integers(1, 1 << 31)))
    quick_setup(s, latency=latency, modes={0: mode_word(1), 1: mode_word(2, 6), 2: mode_word(2, 2)},
                thresholds=standard_thresholds(s))
    last = 330
    stop = CYCLES * (last + 1)
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=delays)

    # Relocks at P1 + 1 to P1 + 8, so at P + 1 to P + 3 of a row write and of the row write three crossings on
    for j in range(1, 9):
        k = 20 + 30 * j
        s.l1a(k - 1, 4)
        s.relock(k, j - 1)
    targets = hit_cut_rows(s, stop, latency, delays)
    s.require(cut_row_check(s, stop, targets))
    s.at(last - 10, 0)
    s.counters()
    s.command("Q", last)


def case_ram_errors(s):
    quick_setup(s, latency=30, modes={m: mode_word(1) for m in range(3)})
    s.stream(-1, 400, range(s.n_modules), constant_source(0x21))
    s.at(5, 0)
    s.write(IRQ_ENABLE, em.IRQ_RING_UNCORR | em.IRQ_STORE_UNCORR)

    # Ring words, flipped in the L1A crossing after their row was written
    ring_plan = [(0, 3, (1,)), (0, 5, (2, 7)), (1, 10, (34,)), (1, 11, (3, 33)), (2, 0, (0, 38)), (2, 11, (5,)),
                 (0, 11, (4, 20)), (1, 7, (31,))]
    k = 60
    for m, w, bits in ring_plan:
        s.l1a(k, 6)
        row = (k - 30 - 1) % em.RING_ROWS
        macro, addr = em.ring_location(m, row, w)
        for bit in bits:
            s.command("V", k, 2, "R", macro, addr, bit)
        k += 6

    # The BX word of module 0 in row X
    for bits in ((3,), (4, 9)):
        s.l1a(k, 6)
        macro, addr = em.ring_location(0, (k - 30) % em.RING_ROWS, 11)
        for bit in bits:
            s.command("V", k, 2, "R", macro, addr, bit)
        k += 6

    # Stored words held back by a stalled stream: headers, length, codes and the trailer
    s.ready(k + 2, 0, 100)
    first = k + 4
    store_plan = [(0, (1, 2)), (1, (5, 6)), (38, (0, 31)), (20, (7,)), (1, (3,)), (38, (36,)), (10, (12, 13))]
    for j in range(len(store_plan) + 1):
        s.l1a(first + j, 3)

    # The first of these packets is partly in the read-ahead buffer already
    accepted = len(ring_plan) + 3
    for j, (word, bits) in enumerate(store_plan):
        slot = (accepted + j) % s.events
        macro, addr = em.store_location(slot, word)
        for bit in bits:
            s.command("V", first + len(store_plan) + 4, 2 + j % 5, "S", macro, addr, bit)
    s.ready(first + len(store_plan) + 8, 0, 0)
    for kk in (k - 2, first + 30):
        s.irq(kk)
    s.at(first + 40, 0)
    s.counters()
    s.command("Q", first + 50)


def case_link_bx(s):
    quick_setup(s, modes={m: mode_word(2) for m in range(3)})
    source = shower_source(s)
    for k in range(-1, 260):
        for m in range(s.n_modules):
            flip = 0x5A if m == 1 and 80 <= k < 90 else 0
            offset = 7 if m == 2 and 120 <= k < 150 else 0
            s.frame(k, 1, m, source(k, m), crc_flip=flip, bx_offset=offset)
    for k in range(22, 255, 5):
        s.l1a(k, 5)
    s.at(3, 0)
    s.write(IRQ_ENABLE, FULL)
    for k in (70, 95, 140, 200):
        s.irq(k)
        s.at(k, 4)
        s.read(STATUS)
        s.read(IRQ_STATUS)
        s.write(IRQ_STATUS, FULL)
    s.at(255, 0)
    s.counters()
    s.command("Q", 262)


def case_l1a_errors(s):
    # L1As while the timer is stopped; the one in phase 8 of crossing -1 is sampled in crossing 0
    for p in (0, 4, 8):
        s.l1a(-1, p)
    quick_setup(s, latency=10, modes={0: mode_word(1), 1: mode_word(0), 2: mode_word(2)})
    s.stream(-1, 120, range(s.n_modules), shower_source(s))
    for k in range(15, 100, 7):
        s.l1a(k, 1)
        s.l1a(k, 5)
    s.l1a(101, 8)
    s.l1a(102, 0)
    s.at(3, 0)
    s.write(IRQ_ENABLE, em.IRQ_L1A_ERR)
    s.irq(2)
    s.irq(20)
    s.at(110, 0)
    s.counters()
    s.command("Q", 120)


def case_reset_mid_packet(s):
    quick_setup(s, modes={m: mode_word(1) for m in range(3)})
    s.stream(-1, 200, range(s.n_modules), shower_source(s))
    for k in range(25, 40):
        s.l1a(k, 3)
    s.ready(30, 0, 40, 77)
    reset_at = 52
    s.command("X", reset_at, 3, 5)
    # first cycle with i_rst_n high is crossing reset_at phase 8
    s.l1a(reset_at, 8)
    s.at(reset_at, 8)
    s.read(STATUS)
    s.read(EVENT_COUNT)
    s.settings(reset_at + 2, 0, latency=20, modes={m: mode_word(2) for m in range(3)})
    for k in range(reset_at + 25, reset_at + 40):
        s.l1a(k, 2)
    s.ready(reset_at + 1, 0, 0)
    s.busy(reset_at + 1)
    s.irq(reset_at + 1)
    s.at(reset_at + 120, 0)
    s.counters()
    s.command("Q", reset_at + 130)


def case_long_stall(s):
    quick_setup(s, busy=16, modes={m: mode_word(2) for m in range(3)})
    s.stream(-1, 420, range(s.n_modules), shower_source(s))
    s.ready(25, 0, 100)
    for k in range(25, 250, 4):
        s.l1a(k, 6)
    for k in range(20, 300, 5):
        s.busy(k)
    s.ready(230, 3, 0)
    s.at(200, 0)
    s.read(STATUS)
    s.at(410, 0)
    s.counters()
    s.command("Q", 420)


def case_upsets(s):
    rng = s.rng
    quick_setup(s, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 1)}, thresholds=standard_thresholds(s))
    length = 3000
    s.stream(-1, length + 20, range(s.n_modules), shower_source(s), delays=[0, 0, 1])
    s.ready(10, 0, 30, 5)
    for k in range(20, length):
        if rng.random() < 0.12:
            s.l1a(k, int(rng.integers(0, 9)))
        s.command("U", k, int(rng.integers(0, 9)))
    used = set()
    for k in range(64, length, 64):
        if (k // 64) % 2:
            m, w = int(rng.integers(0, s.n_modules)), int(rng.integers(0, 12))
            macro, addr = em.ring_location(m, (k - 1) % em.RING_ROWS, w)
            s.command("V", k, 5, "R", macro, addr, int(rng.integers(0, 39)))
        else:
            while True:
                macro, addr = int(rng.integers(0, 10)), int(rng.integers(0, em.SLOT_ROWS * s.events))
                if (macro, addr) not in used:
                    used.add((macro, addr))
                    break
            s.command("V", k, 5, "S", macro, addr, int(rng.integers(0, 39)))
    s.at(length + 10, 0)
    seu = [s.read(COUNTER["SEU"], 0)] + [s.read(page(m, 0xF0), 0) for m in range(s.n_modules)]
    s.command("C", seu)
    s.counters()
    s.command("Q", length + 20)


def case_registers(s):
    n = s.n_modules
    s.at(-1, 0)
    s.read(ID)
    s.read(PARAMS)
    s.at(0, 0)
    for addr in (CTRL, APPLY, APPLY_STATUS, STATUS, IRQ_STATUS, IRQ_ENABLE, EVENT_COUNT, G_L1_LATENCY, G_BCR, G_LINK,
                 G_BUSY, 0x060, 0x064, 0x068, 0x06C):
        s.read(addr)
    for name in em.GLOBAL_COUNTERS:
        s.read(COUNTER[name])
    for m in range(3):
        for offset in [0x00, 0x80, 0xF0, 0xF4, 0xF8, 0xFC] + [0x40 + 4 * w for w in range(12)] + [0xC0, 0xEC]:
            s.read(page(m, offset))

    # PSLVERR
    s.at(20, 0)
    for addr in (0x024, 0x03C, 0x050, 0x070, 0x0A8, 0x0FC, page(0, 0x04), page(0, 0x3C), page(0, 0x70), page(0, 0x84),
                 page(n, 0x00), 0x400, 0x800, 0xFFC):
        s.read(addr)
        s.write(addr, 0)
    for addr in (ID, PARAMS, APPLY_STATUS, STATUS, EVENT_COUNT, 0x060, 0x06C, COUNTER["L1A"], COUNTER["RELOCK_CUT"],
                 page(0, 0x80), page(0, 0xC0), page(0, 0xF8)):
        s.write(addr, 0x12345678)
    for data in (7, 501, 0x1FF, 0):
        s.write(G_L1_LATENCY, data)
    s.write(G_BUSY, s.events + 1)
    s.write(G_BUSY, 0x3F)
    s.write(page(0, 0x00), 3)
    s.write(page(0, 0x00), 0x71)
    s.read(G_L1_LATENCY)
    s.read(G_BUSY)
    s.read(page(0, 0x00))

    # Field widths and unused bits
    s.at(40, 0)
    s.write(G_L1_LATENCY, 8)
    s.write(G_L1_LATENCY, 500)
    s.write(G_BCR, FULL)
    s.write(G_LINK, FULL)
    s.write(G_BUSY, s.events)
    s.write(G_BUSY, 0)
    s.write(IRQ_ENABLE, FULL)
    s.write(page(0, 0x00), 0xFFFFFF82 & ~0x70)
    s.write(page(n - 1, 0x00), 0x61)
    s.write(page(0, 0x40), FULL)
    s.write(page(n - 1, 0x6C), 0x01020304)
    for addr in (G_L1_LATENCY, G_BCR, G_LINK, G_BUSY, IRQ_ENABLE, page(0, 0x00), page(n - 1, 0x00), page(0, 0x40),
                 page(n - 1, 0x6C)):
        s.read(addr)

    # APPLY, a second APPLY while pending, stalled shadow writes, APPLY of 0
    s.at(50, 4)
    s.write(APPLY, 0)
    s.read(APPLY_STATUS)
    s.write(APPLY, 1)
    s.write(APPLY, 1)
    s.read(APPLY_STATUS)
    s.write(G_BUSY, 3)
    s.read(0x06C)
    s.read(page(0, 0x80))
    s.read(page(n - 1, 0xEC))
    s.write(G_BCR, 0)
    s.write(G_LINK, 0x33)
    s.write(page(0, 0x00), 2)
    s.write(page(n - 1, 0x00), 2)
    s.write(G_L1_LATENCY, 100)
    s.write(G_BUSY, s.events)
    s.apply()
    s.read(APPLY_STATUS)
    s.at(54, 0)
    for addr in (0x060, 0x064, 0x068, 0x06C, APPLY_STATUS):
        s.read(addr)

    # Counters, clear, write-1-to-clear
    s.stream(-1, 200, range(n), shower_source(s))
    for k in range(110, 160, 2):
        s.l1a(k, 2)
    s.l1a(150, 5)
    s.at(165, 0)
    s.counters()
    s.write(IRQ_STATUS, em.IRQ_L1A_ERR)
    s.read(IRQ_STATUS)
    s.write(CTRL, 1 << 8)
    s.counters()
    s.write(CTRL, 1)
    s.read(STATUS)
    s.at(175, 0)
    s.read(STATUS)
    s.read(page(0, 0xFC))
    s.command("Q", 260)


def case_long(s):
    rng = s.rng
    length = 100000
    quick_setup(s, latency=120, busy=28, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 2)},
                thresholds=standard_thresholds(s))
    source = shower_source(s)
    realign, loss, bcr, relock, change = 30000, 60000, 45000, 75000, 52000
    s.at(realign, 4)
    s.write(CTRL, 1 << 1)
    s.command("B", bcr, 5)
    s.relock(relock, 3)
    s.settings(change, 2, latency=260)
    for k in range(-1, length + 40):
        for m in range(s.n_modules):
            flip = 0x81 if m == 2 and loss <= k < loss + 40 else 0
            s.frame(k, 1, m, source(k, m), delay=2 if m == 2 else 0, crc_flip=flip)

    # L1As at 1 in 40 on average, with bursts past the store depth
    k = 20
    while k < length - 300:
        if rng.random() < 0.004:
            for j in range(int(rng.integers(s.events, s.events + 20))):
                s.l1a(k + j, int(rng.integers(0, 9)))
            k += s.events + 40
        else:
            k += int(rng.geometric(1 / 40.0))
            s.l1a(k, int(rng.integers(0, 9)))

    # Backpressure: random percent, with long stalls
    k = 50
    while k < length:
        if rng.random() < 0.1:
            s.ready(k, 0, 100)
            k += int(rng.integers(20, 200))
        else:
            s.ready(k, int(rng.integers(0, 9)), int(rng.integers(0, 60)), int(rng.integers(1, 1 << 32)))
            k += int(rng.integers(100, 2000))
    s.ready(length, 0, 0)
    s.windows = True
    for k in range(1000, length, 5000):
        s.busy(k)
    s.at(length + 30, 0)
    s.counters()
    s.command("Q", length + 40)


def case_link_modules(s):
    quick_setup(s, modes={m: mode_word(2) for m in range(3)})
    source = shower_source(s)

    # One and two bad frames give CRC errors, three in a row a lock loss
    bad = {0: {60, 100, 101, 102}, 2: {75, 76, 130, 131, 132}}
    for k in range(-1, 200):
        for m in range(s.n_modules):
            flip = 0x3C if k in bad.get(m, ()) else 0
            s.frame(k, 1, m, source(k, m), crc_flip=flip)
    for k in range(22, 190, 4):
        s.l1a(k, 6)
    s.at(3, 0)
    s.write(IRQ_ENABLE, FULL)
    for k in (50, 64, 80, 104, 136, 160):
        s.irq(k)
        s.at(k, 2)
        s.read(STATUS)
        s.read(IRQ_STATUS)
        for m in range(s.n_modules):
            s.read(page(m, MODULE_COUNTER["CRC_ERR"]))
            s.read(page(m, MODULE_COUNTER["LOCK_LOSS"]))
        s.write(IRQ_STATUS, FULL)
        s.read(IRQ_STATUS)
    s.at(190, 0)
    s.counters()
    s.command("Q", 200)


def case_miss_saturated(s):
    quick_setup(s, busy=s.events, modes={0: mode_word(1), 1: mode_word(0), 2: mode_word(2)})
    stall, release = 25, 25 + s.events + 300
    s.stream(-1, release + 120, range(s.n_modules), shower_source(s))

    # An L1A in every crossing through the stall and past the release
    s.ready(stall, 0, 100)
    for k in range(stall, release + 30):
        s.l1a(k, 4)
    s.ready(release, 5, 0)
    for k in range(stall, release + 40, 20):
        s.busy(k)
    s.at(5, 0)
    s.write(IRQ_ENABLE, em.IRQ_MISS)
    s.irq(20)
    s.irq(release)
    for k in (stall + 100, release - 10):
        s.at(k, 0)
        s.read(COUNTER["MISS"])
        s.read(STATUS)
        s.read(EVENT_COUNT)

    def check(model, expect):
        saturated = [x for x in model.seen if (x.words[1] >> 12) & 0xFF == em.MISS_LIMIT]
        if len(saturated) != 1:
            raise ValueError("expected one packet with a saturated miss field, found %d" % len(saturated))
        return "miss field 255 in the packet of event %d" % (saturated[0].words[0] & em.EVENT_MASK)
    s.require(check)
    s.at(release + 110, 0)
    s.counters()
    s.command("Q", release + 120)


def case_bx_wrap(s):
    latency = 40
    quick_setup(s, latency=latency, modes={0: mode_word(1), 1: mode_word(2, 3), 2: mode_word(2, 6)},
                thresholds=standard_thresholds(s))
    wrap = vm.BX_MAX + 1
    length = wrap + 140
    source = shower_source(s)

    # Module 1 (delay 3) swaps the frame BX of the last crossing before the wrap and the first after it
    swapped = {wrap - 5: 0, wrap - 4: vm.BX_MAX}
    for k in range(-1, length):
        for m in range(s.n_modules):
            bx = swapped.get(k) if m == 1 else None
            s.frame(k, 1, m, source(k, m), delay=[0, 3, 6][m], bx=bx)

    # Few L1As, most with X close to the wrap
    for k in (60, 700, 1500, 2300, 3100):
        s.l1a(k, 5)
    for x in range(wrap - 12, wrap + 10):
        s.l1a(x + latency, 1 + x % 7)
    s.at(length - 15, 0)
    s.counters()
    s.command("Q", length)


def case_link_counts(s):
    modes = {0: mode_word(2), 1: mode_word(1), 2: mode_word(2, 1)}

    # LOCK_COUNT 0 and UNLOCK_COUNT 0 act as 1
    s.settings(1, 0, latency=20, link=0x00, modes=modes)
    bad = {0: {40, 50, 51}, 2: {45}}

    # LOCK_COUNT 15 and UNLOCK_COUNT 15 from crossing 70, long runs on module 1 and a run of exactly 15 on module 2
    bad[1] = set(range(80, 94)) | set(range(95, 109)) | set(range(115, 135))
    bad[2] |= set(range(170, 185))
    last = 230
    source = shower_source(s)
    for k in range(-1, last):
        for m in range(s.n_modules):
            flip = 0xA5 if k in bad.get(m, ()) else 0
            s.frame(k, 1, m, source(k, m), delay=1 if m == 2 else 0, crc_flip=flip)

    for k in range(22, last - 30, 4):
        s.l1a(k, 7)

    # STATUS in the runs, the counters now and then, and a realign that needs 15 good frames to lock again
    reads = [40, 41, 45, 46, 50, 51, 52, 93, 108, 110, 128, 130, 140, 148, 149, 155, 164, 165, 180, 184, 185, 199,
             200]
    for k in sorted(reads + [60, 70, 120, 150, 215]):
        if k in reads:
            s.at(k, 8)
            s.read(STATUS)
        elif k == 70:
            s.settings(k, 0, link=0xFF)
        elif k == 150:
            s.at(k, 7)
            s.write(CTRL, 1)
        else:
            s.at(k, 3)
            for m in range(s.n_modules):
                s.read(page(m, MODULE_COUNTER["CRC_ERR"]))
                s.read(page(m, MODULE_COUNTER["LOCK_LOSS"]))
            s.read(0x068)
    s.at(last - 8, 0)
    s.counters()
    s.command("Q", last)


def case_register_edges(s):
    n = s.n_modules
    page_offsets = [0x00, 0x80, 0xF0, 0xF4, 0xF8, 0xFC] + [0x40 + 4 * w for w in range(12)] + \
        [0xC0 + 4 * w for w in range(12)]
    holes = list(range(0x04, 0x40, 4)) + list(range(0x70, 0x80, 4)) + list(range(0x84, 0xC0, 4))
    global_holes = list(range(0x024, 0x040, 4)) + list(range(0x050, 0x060, 4)) + list(range(0x070, 0x080, 4)) + \
        list(range(0x0A8, 0x100, 4))

    # Known shadow values first
    s.at(2, 0)
    s.write(IRQ_ENABLE, FULL)
    s.write(G_L1_LATENCY, 33)
    s.write(G_BCR, 5)
    s.write(G_LINK, 0x24)
    s.write(G_BUSY, 7)
    for m in range(n):
        s.write(page(m, 0x00), mode_word(1, m + 1))
        for w in range(12):
            s.write(page(m, 0x40 + 4 * w), int(s.rng.integers(0, 1 << 32)) & em.THRESHOLD_MASK)

    # Pages of missing modules, every register on the first ones
    s.at(10, 0)
    for m in range(n, 15):
        for offset in page_offsets + [0x70, 0x74] if m < 4 else (0x00, 0x04, 0x40, 0x70, 0x80, 0xC0, 0xF0, 0xFC):
            s.read(page(m, offset))
            s.write(page(m, offset), 0x00000011 if offset == 0x00 else 0x01010101)

    # Unmapped words of existing pages and of the global space
    for m in range(n):
        for offset in holes:
            s.read(page(m, offset))
            s.write(page(m, offset), FULL)
    for addr in global_holes:
        s.read(addr)
        s.write(addr, FULL)

    # Bits 1:0 of the address are ignored
    for addr in (0x001, 0x016, 0x043, page(0, 0x02), page(0, 0x07), page(n, 0x01)):
        s.read(addr)
    s.write(page(0, 0x03), mode_word(2, 4))
    s.write(page(0, 0x05), 1)

    # Error writes complete at once while an apply is pending, and a valid shadow write stalls
    s.at(s.cursor // CYCLES + 1, 0)
    s.apply()
    s.write(page(n, 0x00), 1)
    s.write(page(0, 0x04), 1)
    s.write(0x050, 1)
    s.write(page(0, 0x44), 0x05050505)
    s.read(APPLY_STATUS)

    # Everything reads back as written
    s.at(s.cursor // CYCLES + 2, 0)
    for addr in (IRQ_ENABLE, G_L1_LATENCY, G_BCR, G_LINK, G_BUSY, 0x060, 0x064, 0x068, 0x06C, STATUS, IRQ_STATUS):
        s.read(addr)
    for m in range(n):
        for offset in page_offsets:
            s.read(page(m, offset))

    # A little traffic on the applied settings
    k = s.cursor // CYCLES + 2
    s.stream(-1, k + 80, range(n), shower_source(s))
    for kk in range(k + 40, k + 60, 3):
        s.l1a(kk, 4)
    s.at(k + 75, 0)
    s.counters()
    s.command("Q", k + 80)


def case_irq_apply_edges(s):
    n = s.n_modules
    rng = s.rng

    # Active settings with their shadow addresses and reset values
    shadow = {0x060: G_L1_LATENCY, 0x064: G_BCR, 0x068: G_LINK, 0x06C: G_BUSY}
    active = {0x060: 100, 0x064: 0, 0x068: 0x33, 0x06C: s.events}
    for m in range(n):
        shadow[page(m, 0x80)] = page(m, 0x00)
        active[page(m, 0x80)] = mode_word(2)
        for w in range(12):
            shadow[page(m, 0xC0 + 4 * w)] = page(m, 0x40 + 4 * w)
            active[page(m, 0xC0 + 4 * w)] = 0

    def new_value(addr):
        while True:
            if addr == 0x060:
                value = int(rng.integers(8, 501))
            elif addr == 0x064:
                value = int(rng.integers(0, 16))
            elif addr == 0x068:
                value = int(rng.integers(0, 256))
            elif addr == 0x06C:
                value = int(rng.integers(0, s.events + 1))
            elif addr & 0xFF == 0x80:
                value = mode_word(int(rng.integers(0, 3)), int(rng.integers(0, 7)))
            else:
                value = int(rng.integers(0, 1 << 32)) & em.THRESHOLD_MASK
            if value != active[addr]:
                return value

    # READS NEXT TO THE APPLY BOUNDARY
    # The APPLY access is in phase 3 of crossing k, so X is the boundary of crossing k + 1.
    # Reads set up in X - 1 and X + 1 share one apply, and the read in X takes another.
    reads = []
    applies = []
    k = 2
    for addr in active:
        for offsets in ((-1, 1), (0,)):
            value = new_value(addr)
            s.at(k, 0)
            s.write(shadow[addr], value)
            s.apply()
            x = CYCLES * (k + 1)
            applies.append(x)
            for offset in offsets:
                s.cursor = x + offset
                reads.append((s.read(addr), x + offset, active[addr] if offset < 0 else value))
            active[addr] = value
            k += 2

    # INTERRUPT EDGES
    # A bit set or cleared in cycle n is held from n + 1 and seen on o_irq from n + 2.
    edges = [(-CYCLES, 0)]
    k += 2
    s.at(k, 0)
    s.write(IRQ_ENABLE, em.IRQ_L1A_ERR | em.IRQ_STROBE)

    # Second L1A of a crossing, sampled and counted in phase 5
    s.l1a(k + 2, 1)
    s.l1a(k + 2, 4)
    edges.append((CYCLES * (k + 2) + 7, 1))

    # Write-1-to-clear with its access in phase 1
    s.at(k + 4, 0)
    s.write(IRQ_STATUS, em.IRQ_L1A_ERR)
    edges.append((CYCLES * (k + 4) + 3, 0))

    # A strobe error counted in the access cycle of its write-1-to-clear keeps the bit
    s.command("S", k + 6, 2)
    s.at(k + 6, 2)
    s.write(IRQ_STATUS, em.IRQ_STROBE)
    edges.append((CYCLES * (k + 6) + 5, 1))
    s.at(k + 8, 0)
    s.write(IRQ_STATUS, FULL)
    edges.append((CYCLES * (k + 8) + 3, 0))

    # Masked and unmasked by IRQ_ENABLE
    s.command("S", k + 10, 2)
    edges.append((CYCLES * (k + 10) + 5, 1))
    s.at(k + 12, 0)
    s.write(IRQ_ENABLE, em.IRQ_L1A_ERR)
    edges.append((CYCLES * (k + 12) + 3, 0))
    s.at(k + 14, 0)
    s.write(IRQ_ENABLE, em.IRQ_L1A_ERR | em.IRQ_STROBE)
    edges.append((CYCLES * (k + 14) + 3, 1))

    # Reset from phase 4, o_irq low from the cycle after the first reset edge
    s.command("X", k + 16, 4, 3)
    edges.append((CYCLES * (k + 16) + 5, 0))
    s.at(k + 18, 0)
    s.write(IRQ_ENABLE, em.IRQ_L1A_ERR)
    s.l1a(k + 20, 2)
    s.l1a(k + 20, 6)
    edges.append((CYCLES * (k + 21), 1))
    for kk in range(k + 1, k + 25, 2):
        s.irq(kk)
    s.at(k + 24, 0)
    s.counters()
    last = k + 30
    s.command("Q", last)

    def check(model, expect):
        if model.applies != applies:
            raise ValueError("applies at %s, expected %s" % (model.applies[:4], applies[:4]))
        for op, cycle, value in reads:
            entry = model.apb_ops[op]
            if entry["setup"] != cycle or entry["err"] or entry["rdata"] != value:
                raise ValueError("read %d of %03x set up in cycle %d returns %08x, expected %08x in cycle %d" % (
                    op, entry["addr"], entry["setup"], entry["rdata"], value, cycle))
        if model.irq_changes != edges:
            raise ValueError("o_irq changes %s, expected %s" % (model.irq_changes, edges))
        return "%d applies with %d active setting reads next to X, o_irq changes in %d cycles" % (
            len(applies), len(reads), len(edges) - 1)
    s.require(check)


def case_apb_reset_cut(s):
    n, events = s.n_modules, s.events
    reset_values = {G_L1_LATENCY: 100, G_BCR: 0, G_LINK: 0x33, G_BUSY: events, page(0, 0x00): mode_word(2),
                    page(0, 0x44): 0}
    cut = []  # operation and the cycle it completes in, with PSLVERR
    kept = []  # operation, completion cycle and read data of an access phase in the first reset cycle
    unchanged = []  # read after a lost write, and the reset value it returns

    def active(addr):
        return addr + (0x20 if addr < 0x100 else 0x80)

    def reset(k, p, cycles):
        s.command("X", k, p, cycles)
        return CYCLES * k + p + cycles + 1  # second cycle with i_rst_n high

    def read_back(addr):
        unchanged.append((s.read(addr), reset_values[addr]))
        unchanged.append((s.read(active(addr)), reset_values[addr]))
        s.read(APPLY_STATUS)

    # STALLED WRITES CUT BY A RESET
    # The APPLY access is in phase 1, so X is the next boundary and a shadow write stalls up to X + 1.
    # The reset starts between the APPLY and X, in X itself, or lasts two cycles.
    for k, addr, value, (reset_k, reset_p, cycles) in (
            (4, page(0, 0x00), mode_word(1, 3), (4, 5, 1)),
            (10, G_BUSY, events // 2, (11, 0, 1)),
            (16, G_LINK, 0x5A, (16, 6, 2))):
        s.at(k, 0)
        s.apply()
        cut.append((s.write(addr, value), reset(reset_k, reset_p, cycles)))
        s.at(k + 3, 0)
        read_back(addr)

    # ACCESSES SET UP IN A RESET CYCLE
    # The requester holds each one through the reset, in the first or a later cycle with i_rst_n low
    for k, p, cycles, offset, access in (
            (22, 3, 2, 0, ("R", ID)),
            (26, 3, 2, 0, ("W", G_L1_LATENCY, 200)),
            (30, 3, 2, 0, ("W", page(0, 0x44), 0x05050505)),
            (34, 2, 3, 2, ("R", PARAMS)),
            (38, 2, 1, 0, ("W", G_LINK, 0x5A)),
            (42, 2, 1, 0, ("R", G_LINK))):
        s.at(k, p + offset)
        operation = s.read(access[1]) if access[0] == "R" else s.write(access[1], access[2])
        cut.append((operation, reset(k, p, cycles)))
        s.at(k + 2, 0)
        s.read(ID)
        if access[0] == "W":
            read_back(access[1])

    # ACCESS PHASE IN THE FIRST RESET CYCLE
    # It completes there, the read with the value from before the reset and the write lost
    s.at(46, 4)
    kept.append((s.read(ID), CYCLES * 46 + 5, em.ID_VALUE))
    reset(46, 5, 2)
    s.at(50, 4)
    kept.append((s.write(G_BCR, 5), CYCLES * 50 + 5, 0))
    reset(50, 5, 2)
    s.at(52, 0)
    read_back(G_BCR)

    # ORDINARY TRAFFIC AFTER
    modes = {m: mode_word(1 + m % 2) for m in range(n)}
    s.settings(54, 0, latency=20, modes=modes)
    s.read(ID)
    s.read(G_L1_LATENCY)
    s.at(56, 0)
    s.read(0x060)
    for m in range(n):
        s.read(page(m, 0x80))
    s.stream(54, 110, range(n), shower_source(s))
    for k in range(74, 86, 2):
        s.l1a(k, 4)
    s.at(102, 0)
    s.counters()
    s.command("Q", 110)

    def check(model, expect):
        ops = model.apb_ops
        for operation, done in cut:
            op = ops[operation]
            if (op["done"], op["err"], op["rdata"]) != (done, 1, 0):
                raise ValueError("access %d held over a reset completes in cycle %d with PSLVERR %d and data %08x, "
                                 "expected cycle %d with PSLVERR and zero" % (
                                     operation, op["done"], op["err"], op["rdata"], done))
        for operation, done, data in kept:
            op = ops[operation]
            if (op["done"], op["err"], op["rdata"]) != (done, 0, data):
                raise ValueError("access %d in the first reset cycle completes in cycle %d with PSLVERR %d" % (
                    operation, op["done"], op["err"]))
        for operation, value in unchanged:
            if ops[operation]["rdata"] != value or ops[operation]["err"]:
                raise ValueError("read %d after a lost write returns %08x, expected the reset value %08x" % (
                    operation, ops[operation]["rdata"], value))
        return "%d accesses held over a reset with PSLVERR, %d completed in the first reset cycle, %d reads of " \
            "reset values after them" % (len(cut), len(kept), len(unchanged))
    s.require(check)


CASES = {
    "basic": (3, 32, 1, case_basic),
    "basic_m1": (1, 32, 2, case_basic),
    "basic_m2": (2, 32, 3, case_basic),
    "basic_e4": (3, 4, 4, case_basic),
    "l1a_flood": (3, 32, 5, case_l1a_flood),
    "start_l8": (3, 32, 6, start_case(8)),
    "start_l500": (3, 32, 7, start_case(500)),
    "delays": (3, 32, 8, case_delays),
    "frame_phases": (3, 32, 9, case_frame_phases),
    "packet_sizes": (3, 32, 10, case_packet_sizes),
    "apply_traffic": (3, 32, 11, case_apply_traffic),
    "relock_cuts": (3, 32, 12, case_relock_cuts),
    "relock_first_pass": (3, 32, 41, case_relock_first_pass),
    "reset_stale_row": (3, 32, 42, case_reset_stale_row),
    "ram_errors": (3, 32, 13, case_ram_errors),
    "link_bx": (3, 32, 14, case_link_bx),
    "l1a_errors": (3, 32, 15, case_l1a_errors),
    "reset_mid_packet": (3, 32, 16, case_reset_mid_packet),
    "long_stall": (3, 32, 17, case_long_stall),
    "upsets": (3, 32, 18, case_upsets),
    "registers": (3, 32, 19, case_registers),
    "registers_m2_e8": (2, 8, 20, case_registers),
    "link_modules": (3, 32, 22, case_link_modules),
    "miss_saturated": (3, 32, 23, case_miss_saturated),
    "bx_wrap": (3, 32, 24, case_bx_wrap),
    "link_counts": (3, 32, 25, case_link_counts),
    "register_edges_m1": (1, 32, 26, case_register_edges),
    "register_edges_m2": (2, 32, 27, case_register_edges),
    "register_edges_m3": (3, 32, 43, case_register_edges),
    "irq_apply_edges": (3, 32, 44, case_irq_apply_edges),
    "irq_apply_edges_m1_e4": (1, 4, 45, case_irq_apply_edges),
    "apb_reset_cut": (3, 32, 46, case_apb_reset_cut),
    "apb_reset_cut_m1_e4": (1, 4, 47, case_apb_reset_cut),
    "long_100k": (3, 32, 21, case_long),
}



# STRESS CASES
STRESS_GLOBAL_READS = [STATUS, IRQ_STATUS, IRQ_ENABLE, EVENT_COUNT, APPLY_STATUS, G_L1_LATENCY, G_BUSY, 0x060, 0x064,
                       0x068, 0x06C] + [COUNTER[name] for name in em.GLOBAL_COUNTERS]
STRESS_MODULE_READS = [0x00, 0x80, 0xC0, 0xEC, 0xF0, 0xF4, 0xF8, 0xFC]


def stress_reads(s, count):
    """A few random reads of status, counter and setting registers."""
    rng = s.rng
    addresses = STRESS_GLOBAL_READS + [page(m, offset) for m in range(s.n_modules) for offset in STRESS_MODULE_READS]
    for _ in range(count):
        s.read(addresses[int(rng.integers(0, len(addresses)))])


def toggle_ready(s, first, last, low=1, high=1):
    """i_ro_ready low for low cycles and high for high cycles, from cycle first to cycle last."""
    t = first
    while t < last:
        s.ready(t // CYCLES, t % CYCLES, 100)
        s.ready((t + low) // CYCLES, (t + low) % CYCLES, 0)
        t += low + high


def stress_mix(length, reset_share=None):
    def case(s):
        rng = s.rng
        n, events = s.n_modules, s.events

        def pick(low, high):
            return int(rng.integers(low, high + 1))

        s.bcr_delay = pick(0, 15)
        end = length - 100
        reset_k = int(length * reset_share) if reset_share else None
        quiet = set()
        if reset_k is not None:
            quiet.update(range(reset_k - 4, reset_k + 6))

        # Relocks whose boundaries cut no ring row write (strobes in phase 3 or 4), and single strobe errors
        for centre in (length // 4, 3 * length // 4):
            k = centre + pick(-100, 100)
            s.relock(k, pick(3, 4))
            quiet.update(range(k - 10, k + 12))
        k = 40
        while k < end:
            k += pick(100, 300)
            if k < end and k not in quiet:
                s.command("S", k, pick(0, 7))
        k = 60
        while k < end:
            k += pick(200, 700)
            if k < end and k not in quiet:
                s.command("B", k, pick(0, 8))
        if reset_k is not None:
            s.command("X", reset_k, pick(0, 8), pick(1, 12))

        # L1As, some in bursts past the store depth and some twice in a crossing
        k = 20
        while k < end:
            if rng.random() < 1 / 300:
                for j in range(events + pick(0, 20)):
                    s.l1a(k + j, pick(0, 8))
                    if rng.random() < 0.05:
                        s.l1a(k + j, pick(0, 8))
                k += events + 30
            else:
                k += int(rng.geometric(0.25))
                if k < end:
                    s.l1a(k, pick(0, 8))

        # Backpressure: random shares, long stalls and ready toggling every cycle
        k = 30
        while k < end:
            choice = rng.random()
            if choice < 0.15:
                s.ready(k, pick(0, 8), 100)
                k += pick(20, 150)
            elif choice < 0.3:
                span = pick(5, 30)
                toggle_ready(s, CYCLES * k, CYCLES * (k + span), pick(1, 2), pick(1, 2))
                k += span
            else:
                s.ready(k, pick(0, 8), pick(0, 70), pick(1, (1 << 31) - 1))
                k += pick(50, 400)
        s.ready(end, 0, 0)

        # Settings applied under traffic, with reads, interrupt writes, clears and realigns between them
        plan = [(-10, [0, 0, 0], 20)]

        def apply_group(k, p, full=False):
            s.at(k, p)
            latency, delays = plan[-1][2], list(plan[-1][1])
            if full or rng.random() < 0.4:
                latency = pick(8, 60) if rng.random() < 0.7 else pick(8, 500)
                s.write(G_L1_LATENCY, latency)
            if full or rng.random() < 0.4:
                s.write(G_BUSY, pick(0, events))
            if full or rng.random() < 0.2:
                s.write(G_LINK, pick(1, 4) | pick(1, 4) << 4)
            if full:
                s.write(G_BCR, s.bcr_delay)
            for m in range(n):
                if full or rng.random() < 0.5:
                    delays[m] = pick(0, 6)
                    s.write(page(m, 0x00), mode_word(pick(0, 2) if not full else pick(1, 2), delays[m]))
                if full or rng.random() < 0.3:
                    low = rng.random() < 0.6
                    for w in range(12):
                        value = int(rng.integers(0, 1 << 32)) & em.THRESHOLD_MASK
                        s.write(page(m, 0x40 + 4 * w), value & 0x0F0F0F0F if low else value)
            s.apply()
            plan.append((s.cursor // CYCLES + 1, delays, latency))

        apply_group(1, 0, full=True)
        s.write(IRQ_ENABLE, FULL)
        k = 5
        while k < end:
            k = max(k + pick(5, 60), s.cursor // CYCLES + 1)
            if k >= end:
                break
            if reset_k is not None and k >= reset_k - 15 and plan[-1][0] < reset_k:
                k = reset_k + 3
                plan.append((k, [0, 0, 0], 100))
                apply_group(k, pick(0, 8), full=True)
                continue
            s.at(k, pick(0, 8))
            choice = rng.random()
            if choice < 0.5:
                stress_reads(s, pick(2, 8))
            elif choice < 0.75:
                apply_group(k, pick(0, 8))
            elif choice < 0.87:
                s.write(IRQ_STATUS, FULL if rng.random() < 0.5 else int(rng.integers(0, 1 << 32)))
                s.read(IRQ_STATUS)
                if rng.random() < 0.3:
                    s.write(IRQ_ENABLE, int(rng.integers(0, 1 << 32)))
            elif choice < 0.94:
                s.write(CTRL, 1 << 8)
                stress_reads(s, 2)
            else:
                s.write(CTRL, pick(1, 7))
                s.read(STATUS)

        # Link frames at random phases, with runs of bad CRCs that may lose the lock
        source = shower_source(s)
        bad = {m: set() for m in range(n)}
        for m in range(n):
            for _ in range(pick(2, 6)):
                first = pick(50, end)
                bad[m].update(range(first, first + pick(1, 6)))
        index = 0
        for k in range(-1, length + 10):
            while index + 1 < len(plan) and plan[index + 1][0] <= k + plan[index][2] + 2:
                index += 1
            delays = plan[index][1]
            for m in range(n):
                if rng.random() < 0.02:
                    continue
                p = pick(0, 2)
                gaps = 1 << pick(0, 5) if rng.random() < 0.2 else 0
                flip = 0x24 if k in bad[m] else 0
                s.frame(k, p, m, source(k, m), delay=delays[m], gaps=gaps, crc_flip=flip)

        for k in range(10, length, 7):
            s.busy(k)
        for k in range(10, length, 11):
            s.irq(k)
        s.at(length + 140, 0)
        s.counters()
        s.command("Q", length + 160)
    return case


def case_stress_ready_toggle(s):
    quick_setup(s, modes={0: mode_word(1), 1: mode_word(2, 1), 2: mode_word(2)}, thresholds=standard_thresholds(s))
    s.stream(-1, 700, range(s.n_modules), shower_source(s), delays=[0, 1, 0])
    for k in range(20, 540, 2):
        s.l1a(k, k % 9)
    for k in range(23, 540, 6):
        s.l1a(k, 8)

    # One low and one high, two low and one high, one low and two high, then two and two
    toggle_ready(s, CYCLES * 20, CYCLES * 160, 1, 1)
    toggle_ready(s, CYCLES * 160, CYCLES * 300, 2, 1)
    toggle_ready(s, CYCLES * 300, CYCLES * 440, 1, 2)
    toggle_ready(s, CYCLES * 440, CYCLES * 560 + 1, 2, 2)
    s.ready(560, 3, 0)
    for k in range(20, 680, 5):
        s.busy(k)
    for k in (100, 250, 400, 550):
        s.at(k, k % 9)
        s.read(STATUS)
        s.read(COUNTER["MISS"])
    s.at(685, 0)
    s.counters()
    s.command("Q", 700)


def case_stress_busy(s):
    events = s.events
    quick_setup(s, busy=0, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 2)})
    s.stream(-1, 560, range(s.n_modules), shower_source(s), delays=[0, 0, 2])

    # Level 0 first, then EVENTS, 1, EVENTS - 1, half, 0 and EVENTS, each applied under traffic in another phase
    for i, level in enumerate([events, 1, events - 1, events // 2, 0, events]):
        s.settings(40 + 60 * i, (2 * i + 1) % 9, busy=level)
    for i in range(6):
        k = 15 + 60 * i
        s.ready(k, i % 9, 100)
        for j in range(events + 6):
            s.l1a(k + 2 + j, (j + i) % 9)
        s.ready(k + events + 12, (i + 4) % 9, 0)
    for k in range(2, 540):
        s.busy(k)
    for k in range(5, 530, 3):
        s.at(k, k % 9)
        s.read(STATUS)

    # Out-of-range levels are refused
    s.at(531, 0)
    s.write(G_BUSY, events + 1)
    s.write(G_BUSY, 0x3F)
    s.read(G_BUSY)
    s.read(0x06C)
    s.at(540, 0)
    s.counters()
    s.command("Q", 560)


def case_stress_apply_queue(s):
    rng = s.rng
    quick_setup(s, modes={0: mode_word(2), 1: mode_word(1), 2: mode_word(2, 1)})
    s.stream(-1, 560, range(s.n_modules), shower_source(s), delays=[0, 0, 1])

    # A second APPLY in each cycle after the first, with shadow writes and reads queued behind it
    for j in range(1, 12):
        k = 20 + 8 * j
        s.at(k, 0)
        s.apply()
        s.at(k, 1 + j)
        s.apply()
        s.write(page(0, 0x00), mode_word(int(rng.integers(1, 3))))
        s.read(APPLY_STATUS)
        s.read(page(0, 0x80))
        s.write(page(2, 0x40 + 4 * (j % 12)), int(rng.integers(0, 1 << 32)) & em.THRESHOLD_MASK)
        s.read(COUNTER["L1A"])
        s.write(G_BUSY, int(rng.integers(0, s.events + 1)))
        s.apply()
        s.read(APPLY_STATUS)
        s.read(0x06C)
        for jj in range(4):
            s.l1a(k + jj, (j + 3 * jj) % 9)

    # L1_LATENCY changed under an L1A in every crossing
    for i, latency in enumerate((300, 8, 500, 40, 9)):
        s.settings(130 + 20 * i, 4 + i, latency=latency, modes={1: mode_word(int(rng.integers(0, 3)))})
        s.read(0x060)
    for k in range(125, 235):
        s.l1a(k, (k * 4) % 9)
    s.ready(140, 0, 60, 9)
    s.ready(200, 0, 0)

    # An APPLY access next to a relock boundary, which moves the apply to the boundary after it
    for i, p in enumerate((0, 1, 2, 3, 4)):
        k = 260 + 25 * i
        s.relock(k, 3 + i % 2)
        s.at(k, p)
        s.write(page(1, 0x00), mode_word(int(rng.integers(0, 3))))
        s.apply()
        s.write(page(0, 0x00), mode_word(int(rng.integers(1, 3))))
        s.read(APPLY_STATUS)
        s.read(page(1, 0x80))
        for kk in (k - 1, k + 1, k + 3, k + 6):
            s.l1a(kk, 6)

    # A reset, then an APPLY and shadow writes while the timer is stopped
    reset = 400
    s.command("X", reset, 2, 3)
    s.at(reset, 5)
    s.write(G_L1_LATENCY, 12)
    s.apply()
    s.write(page(0, 0x00), mode_word(1))
    s.write(G_L1_LATENCY, 30)
    s.read(APPLY_STATUS)
    s.read(0x060)
    s.read(page(0, 0x00))
    s.apply()
    s.read(APPLY_STATUS)
    for k in range(reset + 1, reset + 60, 2):
        s.l1a(k, 3)
    s.at(reset + 120, 0)
    s.counters()
    s.read(0x060)
    s.read(page(0, 0x80))
    s.command("Q", reset + 140)


def bx_plan(length, bcrs):
    """BX of every crossing for BCR pins (k, p, delay) on a timer that neither relocks nor resets."""
    zero = set()
    for k, p, delay in bcrs:
        taken = (CYCLES * k + p + 1) // CYCLES
        zero.add(taken + 1 + delay)
    bx = [0]
    for k in range(1, length):
        bx.append(0 if k in zero else (0 if bx[-1] >= vm.BX_MAX else bx[-1] + 1))
    return bx


def case_stress_bcr(s):
    rng = s.rng
    delays = [0, 3, 6]
    quick_setup(s, modes={0: mode_word(1, 0), 1: mode_word(2, 3), 2: mode_word(2, 6)},
                thresholds=standard_thresholds(s))
    length = 620

    # A BCR with the first strobe, then one in every phase with every delay, some of them in flight together
    bcrs = [(-1, 8, 0)]
    k, delay = 20, 0
    for i in range(16):
        delay = (7 * i + 3) % 16
        s.settings(k, 0, bcr=delay)
        for j in range(3):
            bcrs.append((k + 5 + 4 * j, (3 * i + j) % 9, delay))
        if i % 4 == 3:
            bcrs.append((k + 5 + 4 * 2 + 1, (i + 5) % 9, delay))
        k += 36
    for k, p, _ in bcrs:
        s.command("B", k, p)
    bx = bx_plan(length + 20, bcrs)
    source = shower_source(s)
    for k in range(-1, length):
        for m in range(s.n_modules):
            target = k + 1 + delays[m]
            s.frame(k, 1, m, source(k, m), bx=bx[target] if 0 <= target < len(bx) else 0)
    for k in range(25, length - 150):
        if rng.random() < 0.5:
            s.l1a(k, int(rng.integers(0, 9)))
    s.at(length - 15, 0)
    s.counters()
    s.command("Q", length)


def case_stress_strobes(s):
    quick_setup(s, latency=16, modes={0: mode_word(2), 1: mode_word(1), 2: mode_word(2, 2)})
    s.stream(-1, 500, range(s.n_modules), shower_source(s), delays=[0, 0, 2])
    s.at(3, 0)
    s.write(IRQ_ENABLE, em.IRQ_STROBE)

    # A strobe error in every phase, two in one crossing, and three in one phase with good strobes between them
    for p in range(8):
        s.command("S", 30 + 3 * p, p)
    s.command("S", 60, 2)
    s.command("S", 60, 6)
    for j in range(3):
        s.command("S", 70 + j, 5)
    # Two in one phase, a good strobe, then two more in that phase
    s.command("S", 80, 4)
    s.command("N", 81)
    s.command("S", 81, 4)
    s.command("S", 83, 4)
    s.command("N", 84)
    s.command("S", 84, 4)
    for k in range(30, 90, 2):
        s.l1a(k, (k * 2) % 9)
    for k in (50, 65, 75, 90):
        s.at(k, 1)
        s.read(COUNTER["STROBE_ERR"])
        s.read(IRQ_STATUS)
        s.read(STATUS)
        s.irq(k)
    s.at(91, 0)
    s.write(IRQ_STATUS, em.IRQ_STROBE)
    s.irq(95)

    # Relocks in phases 3 and 4, with an L1A in every crossing around them
    for i, k in enumerate((120, 160, 200, 240)):
        s.relock(k, 3 + i % 2)
        for kk in range(k - 4, k + 8):
            s.l1a(kk, (kk + i) % 9)
        s.at(k + 10, 0)
        s.read(COUNTER["STROBE_ERR"])
        s.read(COUNTER["RELOCK_CUT"])
        s.read(STATUS)

    # A relock with a BCR in its short crossing and a realign in the crossing after
    s.relock(300, 3)
    s.command("B", 300, 2)
    s.at(301, 2)
    s.write(CTRL, 1 << 1)
    for kk in range(296, 312):
        s.l1a(kk, 7)
    s.at(330, 0)
    s.counters()
    for k in range(340, 480, 6):
        s.l1a(k, 4)
    s.at(485, 0)
    s.counters()
    s.command("Q", 500)


def case_stress_error_counts(s):
    # Every module off, so every packet is three words and the store never fills
    quick_setup(s, latency=8, modes={m: mode_word(0) for m in range(s.n_modules)})
    s.at(3, 0)
    s.write(IRQ_ENABLE, em.IRQ_STROBE | em.IRQ_L1A_ERR)
    last = 8600

    # A strobe error in every phase but 8 and an L1A on the pin in every cycle
    for k in range(10, last):
        for p in range(8):
            s.command("S", k, p)
        for p in range(9):
            s.l1a(k, p)

    # A clear in a cycle with a strobe error and an L1A error, both of them lost
    s.at(200, 4)
    s.write(CTRL, 1 << 8)
    for name in ("L1A", "L1A_ERR", "STROBE_ERR"):
        s.read(COUNTER[name])
    for k in (4000, 8380, 8400, 8500, last + 5):
        s.at(k, 0)
        for name in ("L1A", "MISS", "L1A_ERR", "STROBE_ERR"):
            s.read(COUNTER[name])
        s.read(EVENT_COUNT)
    s.irq(5000)
    s.at(last + 10, 0)
    s.counters()
    s.command("Q", last + 20)


def case_stress_crossing_wrap(s):
    wrap = em.CROSSING_MASK + 1
    quick_setup(s, latency=8, modes={0: mode_word(1), 1: mode_word(2, 3), 2: mode_word(2, 6)},
                thresholds=standard_thresholds(s))
    source = shower_source(s)
    for first, last in ((-1, 120), (wrap - 60, wrap + 180)):
        s.stream(first, last, range(s.n_modules), source, delays=[0, 3, 6])

    # A stall with an L1A in every crossing for almost a whole crossing count, so MISS and L1A saturate later
    s.ready(40, 0, 100)
    s.ready(wrap - 200, 0, 0)
    for k in range(20, wrap - 200):
        s.l1a(k, 4)

    # X wraps with the crossing counter at L1_LATENCY 8, then X alone at 500
    for k in range(wrap - 10, wrap + 25):
        s.l1a(k, (2 * k) % 8)
    s.settings(wrap + 100, 3, latency=500)
    for k in range(wrap + 485, wrap + 525):
        s.l1a(k, (4 * k) % 8)

    # A second stall with L1As, then the drain
    s.ready(wrap + 535, 0, 100)
    for k in range(wrap + 535, wrap + 900):
        s.l1a(k, 1)
    s.ready(wrap + 900, 0, 0)
    for k in (30000, wrap - 210, wrap + 60, wrap + 530, wrap + 905):
        s.at(k, 0)
        for name in ("L1A", "MISS", "L1A_ERR"):
            s.read(COUNTER[name])
        s.read(STATUS)
        s.read(EVENT_COUNT)
    s.at(wrap + 1080, 0)
    s.counters()
    s.command("Q", wrap + 1100)


CASES.update({
    "stress_mix_a": (3, 32, 101, stress_mix(4000)),
    "stress_mix_b": (3, 32, 102, stress_mix(4000, reset_share=0.55)),
    "stress_mix_c": (3, 32, 103, stress_mix(6000)),
    "stress_mix_m1_e4": (1, 4, 104, stress_mix(4000, reset_share=0.4)),
    "stress_mix_m2_e8": (2, 8, 105, stress_mix(4000)),
    "stress_mix_m3_e8": (3, 8, 106, stress_mix(4000, reset_share=0.7)),
    "stress_mix_m3_e16": (3, 16, 107, stress_mix(4000)),
    "stress_ready_toggle": (3, 32, 108, case_stress_ready_toggle),
    "stress_busy_e4": (3, 4, 109, case_stress_busy),
    "stress_busy_e32": (3, 32, 110, case_stress_busy),
    "stress_apply_queue": (3, 32, 111, case_stress_apply_queue),
    "stress_bcr": (3, 32, 112, case_stress_bcr),
    "stress_strobes": (3, 32, 113, case_stress_strobes),
    "stress_error_counts_m1_e4": (1, 4, 114, case_stress_error_counts),
    "stress_crossing_wrap": (3, 32, 115, case_stress_crossing_wrap),
})

# RELOCK AND FAULT CASES
CODE_BITS = 39
FAULT_GLOBAL_READS = [STATUS, IRQ_STATUS, IRQ_ENABLE, APPLY_STATUS, G_BUSY, 0x060, 0x064, 0x068, 0x06C] + [
    COUNTER[name] for name in em.GLOBAL_COUNTERS if name not in ("SEU", "STROBE_ERR")]
FAULT_MODULE_READS = [0x00, 0x80, 0xC0, 0xE4, 0xF4, 0xF8, 0xFC]
WORD_PATTERNS = [[27], [24], [35], [3], [24, 30], [5, 33], [12, 38], [31]]


class ReadLog(em.Model):
    """The model, noting the cycle of every store word read."""

    def __init__(self, n_modules, events):
        super().__init__(n_modules, events)
        self.store_reads = {}

    def store_word(self, t, copy, i):
        self.store_reads[(copy.p1, i)] = t
        return super().store_word(t, copy, i)


def model_pass(s, model_class=em.Model):
    """The model run on the commands so far, as build runs it, for faults placed from its timing."""
    last = max([c[1] for c in s.commands if c[0] == "Q"] + [s.cursor // CYCLES + 3])
    commands = [c for c in s.commands if c[0] != "Q"] + [("Q", last)]
    model = model_class(s.n_modules, s.events)
    model.run(fit_case(resolve_frames(s, CYCLES * (last + 1)) + commands, last))
    return model


def pin_at(s, kind, cycle, *fields):
    k, p = divmod(cycle, CYCLES)
    s.command(kind, k, p, *fields)


def flip_word(s, cycle, ram, macro, addr, bits):
    for bit in bits:
        pin_at(s, "V", cycle, ram, macro, addr, int(bit))


def random_bits(s, double):
    return [int(b) for b in s.rng.choice(CODE_BITS, 2 if double else 1, replace=False)]


def fault_reads(s, count):
    """Random reads of status, counters and settings, leaving out the registers whose read timing is open."""
    rng = s.rng
    addresses = FAULT_GLOBAL_READS + [page(m, offset) for m in range(s.n_modules) for offset in FAULT_MODULE_READS]
    for _ in range(count):
        s.read(addresses[int(rng.integers(0, len(addresses)))])


def seu_sum(s):
    """The SEU counters, read without a mask and checked by their sum against the U lines since the reset."""
    first = s.cursor
    s.command("C", [s.read(COUNTER["SEU"], 0)] + [s.read(page(m, 0xF0), 0) for m in range(s.n_modules)])
    return range(first - 4, s.cursor + 40)


def relock_boundaries(s, stop):
    starts, ends = crossing_starts(s, stop)
    return sorted(starts[(epoch, c + 1)] for (epoch, c), event in ends.items()
                  if event == "relock" and (epoch, c + 1) in starts)


def place_upsets(s, cycles, quiet):
    """One U line in each of the given cycles outside the quiet windows."""
    placed = 0
    for cycle in sorted(set(cycles)):
        if cycle < 0 or any(cycle in window for window in quiet):
            continue
        pin_at(s, "U", cycle)
        placed += 1
    return placed


def ring_faults(s, model, share, stop, used):
    """Single and double-bit errors in ring words that copies of a model pass read, flipped before P1."""
    rng = s.rng
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)
    cut = {(epoch, a & em.CROSSING_MASK) for epoch, a, _ in cut_rows(s, stop)}
    placed = marked = 0
    for seen in model.seen:
        copy = seen.copy
        if copy.before or copy.cut:
            continue
        epoch = crossing_at[copy.p1][0]
        targets = [(0, copy.x, True)] + [(m, (copy.x - 1 - copy.settings.delay(m)) & em.CROSSING_MASK, False)
                                         for m in range(s.n_modules) if copy.settings.module_mode(m)]
        on_cut = [target for target in targets if (epoch, target[1]) in cut]
        if rng.random() >= (0.8 if on_cut else share):
            continue
        m, row, bx_word = (on_cut or targets)[int(rng.integers(0, len(on_cut or targets)))]
        on_cut = (epoch, row) in cut
        if bx_word or (on_cut and rng.random() < 0.75) or rng.random() < 0.3:
            w = 11
        else:
            w = int(rng.integers(0, 11))
        location = em.ring_location(m, row % em.RING_ROWS, w)
        if location in used:
            continue
        used.add(location)
        flip_word(s, copy.p1 - 1 - int(rng.integers(0, CYCLES)), "R", *location, random_bits(s, rng.random() < 0.4))
        placed += 1
        marked += int(on_cut and w == 11)
    return placed, marked


def store_faults(s, model, share):
    """Single and double-bit errors in stored packet words, between the word's write and its read."""
    rng = s.rng
    placed = 0
    for seen in model.seen:
        copy = seen.copy
        if seen.state == 2 or rng.random() >= share:
            continue
        count = 1 if rng.random() < 0.7 else 2
        for i in rng.choice(len(copy.words), count, replace=False):
            i = int(i)
            read = model.store_reads.get((copy.p1, i))
            first = copy.p1 + em.WRITE_OFFSET + i // em.STORE_ROW_WORDS + 1
            if read is None or read - 2 < first:
                continue
            flip_word(s, int(rng.integers(first, read - 1)), "S", *em.store_location(copy.slot, i),
                      random_bits(s, rng.random() < 0.4))
            placed += 1
    return placed


def cut_summary(s, stop, minimum=1):
    """Counts the copies that start at a relock cutting a row write and the reads of cut rows."""
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)
    found = cut_rows(s, stop)
    cut = {(epoch, a & em.CROSSING_MASK) for epoch, a, _ in found}
    relocks = {relock for _, _, relock in found}

    def check(model, expect):
        at_relock = rows = 0
        for seen in model.seen:
            copy = seen.copy
            if copy.before or copy.p1 is None:
                continue
            if copy.p1 in relocks:
                at_relock += 1
                continue
            if copy.cut:
                continue
            epoch = crossing_at[copy.p1][0]
            rows += int((epoch, copy.x) in cut)
            rows += sum(int((epoch, (copy.x - 1 - copy.settings.delay(m)) & em.CROSSING_MASK) in cut)
                        for m in range(s.n_modules) if copy.settings.module_mode(m))
        if len(found) < minimum or not at_relock or not rows:
            raise ValueError("%d cut rows, %d copies at their relocks and %d reads of them" % (
                len(found), at_relock, rows))
        return "%d cut rows of %d relocks, %d copies starting at such a relock, %d reads of cut rows" % (
            len(found), len(relock_boundaries(s, stop)), at_relock, rows)
    return check


def fault_settings(s, delays, latency=None):
    """Shadow writes and APPLY at the cursor, all of them when latency is given."""
    rng = s.rng
    full = latency is not None
    if full:
        s.write(G_L1_LATENCY, latency)
    if full or rng.random() < 0.4:
        s.write(G_BUSY, int(rng.integers(0, s.events + 1)))
    if rng.random() < 0.15:
        s.write(G_LINK, int(rng.integers(1, 5)) | int(rng.integers(1, 5)) << 4)
    for m in range(s.n_modules):
        if full or rng.random() < 0.5:
            delays[m] = int(rng.integers(0, 7))
            s.write(page(m, 0x00), mode_word(int(rng.integers(1 if full else 0, 3)), delays[m]))
        if full or rng.random() < 0.3:
            mask = 0x0F0F0F0F if rng.random() < 0.6 else em.THRESHOLD_MASK
            for w in range(12):
                s.write(page(m, 0x40 + 4 * w), int(rng.integers(0, 1 << 32)) & mask)
    return s.apply()


def fault_mix(length, resets=0, fill=False):
    def case(s):
        rng = s.rng
        n, events = s.n_modules, s.events

        def pick(low, high):
            return int(rng.integers(low, high + 1))

        end = length - 120
        last = length + 160
        stop = CYCLES * (last + 1)
        if fill:
            s.command("M", pick(1, (1 << 31) - 1))

        # Resets released in phase 8, so the regular strobe of the first cycle high starts the timer
        releases = []
        blocked = []
        for i in range(resets):
            k = (i + 1) * length // (resets + 1) + pick(-60, 60)
            first = CYCLES * k + pick(0, 8)
            release = first + (CYCLES - 1 - first % CYCLES) % CYCLES + CYCLES * pick(0, 1)
            if release == first:
                release += CYCLES
            s.command("X", k, first % CYCLES, release - first)
            releases.append((first, release))
            blocked.append(range(k - 8, release // CYCLES + 14))

        # Relocks with their strobes in any phase 0 to 7, so some boundaries cut a row write and some a copy
        k = 50
        relock_windows = []
        while True:
            k += pick(110, 300)
            if k >= end:
                break
            if all(kk not in window for window in blocked for kk in range(k - 4, k + 6)):
                s.relock(k, pick(0, 7))
                relock_windows.append(range(k - 5, k + 7))
        blocked += relock_windows
        starts, ends = crossing_starts(s, stop)
        crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)
        boundaries = relock_boundaries(s, stop)
        latency = {0: pick(8, 40)}
        for epoch in range(1, resets + 1):
            latency[epoch] = pick(8, 40) if rng.random() < 0.8 else pick(41, 200)

        # L1As at random with bursts past the store depth, and some second L1As in a crossing
        k = 20
        while k < end:
            if rng.random() < 1 / 300:
                for j in range(events + pick(0, 20)):
                    s.l1a(k + j, pick(0, 8))
                    if rng.random() < 0.05:
                        s.l1a(k + j, pick(0, 8))
                k += events + 30
            else:
                k += int(rng.geometric(0.25))
                if k < end:
                    s.l1a(k, pick(0, 8))

        # L1As in every crossing around each relock boundary, one sampled in the crossing that it ends
        for (epoch, c), event in sorted(ends.items()):
            if event != "relock":
                continue
            for cc in range(c - 3, c + 4):
                if (epoch, cc) in starts and (epoch, cc + 1) in starts:
                    l1a_sampled(s, int(rng.integers(starts[(epoch, cc)], starts[(epoch, cc + 1)])))
            if rng.random() < 0.5:
                l1a_sampled(s, starts[(epoch, c + 1)] - 1)

        # L1As whose row X or a module row is a cut row
        for epoch, a, _ in cut_rows(s, stop):
            for x in {a, a + 1 + pick(0, 6), a + 1 + pick(0, 6)}:
                c = x + latency[epoch]
                if (epoch, c) in starts and (epoch, c + 1) in starts:
                    l1a_sampled(s, int(rng.integers(starts[(epoch, c)], starts[(epoch, c + 1)])))

        # Backpressure: random shares, long stalls and ready toggling every cycle or two
        k = 30
        while k < end:
            choice = rng.random()
            if choice < 0.1:
                s.ready(k, pick(0, 8), 100)
                k += pick(20, 100)
            elif choice < 0.25:
                span = pick(5, 30)
                toggle_ready(s, CYCLES * k, CYCLES * (k + span), pick(1, 2), pick(1, 2))
                k += span
            else:
                s.ready(k, pick(0, 8), pick(0, 40), pick(1, (1 << 31) - 1))
            s.ready(k, pick(0, 8), 0)
            k += pick(50, 300)
        s.ready(end, 0, 0)

        # APB groups in time order: settings after every start, applies (some at a relock), reads and
        # interrupt writes, and the SEU sum before every reset and at the end
        groups = [(CYCLES + 0, "start", 0)]
        for epoch, (first, release) in enumerate(releases, 1):
            groups.append((release, "start", epoch))
            groups.append((first - CYCLES * 6, "seu", None))
        for window in relock_windows:
            if rng.random() < 0.4:
                groups.append((CYCLES * (window.start + 5) + pick(-9, 17), "apply", None))
        k = 5
        while True:
            k += pick(8, 50)
            if k >= end:
                break
            groups.append((CYCLES * k + pick(0, 8), "other", None))
        groups.sort(key=lambda group: group[0])
        delays = [0, 0, 0]
        plan = [(-10, [0, 0, 0], latency[0])]
        applies = []
        quiet = []
        for cycle, kind, epoch in groups:
            crossing = cycle // CYCLES
            near_reset = any(crossing in range(first // CYCLES - 5, release // CYCLES)
                             for first, release in releases)
            if kind != "start" and (cycle < s.cursor + CYCLES or near_reset):
                continue
            s.at(crossing, cycle % CYCLES)
            if kind == "start":
                delays = [0, 0, 0]
                applies.append((s.cursor, fault_settings(s, delays, latency[epoch])))
                s.write(IRQ_ENABLE, FULL)
            elif kind == "seu":
                quiet.append(seu_sum(s))
            elif kind == "apply":
                applies.append((s.cursor, fault_settings(s, delays)))
            else:
                choice = rng.random()
                if choice < 0.55:
                    if not any(crossing in window for window in relock_windows):
                        fault_reads(s, pick(2, 8))
                elif choice < 0.8:
                    applies.append((s.cursor, fault_settings(s, delays)))
                elif choice < 0.92:
                    s.write(IRQ_STATUS, FULL if rng.random() < 0.5 else int(rng.integers(0, 1 << 32)))
                    if rng.random() < 0.3:
                        s.write(IRQ_ENABLE, int(rng.integers(0, 1 << 32)))
                else:
                    s.write(CTRL, pick(1, 7))
                    s.read(STATUS)
            if list(delays) != plan[-1][1] or kind == "start":
                current = latency[sum(1 for _, release in releases if release <= cycle)]
                plan.append((s.cursor // CYCLES + 1, list(delays), current))

        # Link frames at random phases, with runs of bad CRCs and the frame BX of the delays read later
        source = shower_source(s)
        bad = {m: set() for m in range(n)}
        for m in range(n):
            for _ in range(pick(2, 5)):
                first = pick(50, end)
                bad[m].update(range(first, first + pick(1, 6)))
        index = 0
        for k in range(-1, last + 10):
            while index + 1 < len(plan) and plan[index + 1][0] <= k + plan[index][2] + 2:
                index += 1
            delays = plan[index][1]
            for m in range(n):
                if rng.random() < 0.02:
                    continue
                gaps = 1 << pick(0, 5) if rng.random() < 0.2 else 0
                s.frame(k, pick(0, 2), m, source(k, m), delay=delays[m], gaps=gaps,
                        crc_flip=0x24 if k in bad[m] else 0)
        for k in range(10, length, 7):
            s.busy(k)
        for k in range(10, length, 11):
            s.irq(k)
        s.at(length + 120, 0)
        quiet.append(seu_sum(s))
        s.counters()
        s.command("Q", last)

        # Upsets around every relock boundary, apply and reset, and a few more at random
        cycles = []
        for boundary in boundaries:
            cycles += [t for t in range(boundary - 4, boundary + 13) if rng.random() < 0.5]
        for cycle, _ in applies:
            cycles += [t for t in range(cycle - 2, cycle + 16) if rng.random() < 0.4]
        for first, release in releases:
            cycles += [t for t in range(first - 4, release + 13) if rng.random() < 0.5]
        cycles += [CYCLES * k + pick(0, 8) for k in range(10, end) if rng.random() < 0.25]
        upsets = place_upsets(s, cycles, quiet)

        # RAM errors in ring and store words that the copies read, placed from two model passes
        ring, marked = ring_faults(s, model_pass(s), 0.25, stop, set())
        stored = store_faults(s, model_pass(s, ReadLog), 0.3)
        summary = cut_summary(s, stop)
        s.require(lambda model, expect: "%d U lines, %d ring words flipped (%d cut-marked), %d store words" % (
            upsets, ring, marked, stored))
        s.require(summary)
    return case


def case_relock_windows(s):
    rng = s.rng
    latency, delays = 10, [0, 3, 6]
    quick_setup(s, latency=latency, modes={0: mode_word(1, 0), 1: mode_word(2, 3), 2: mode_word(2, 6)},
                thresholds=standard_thresholds(s))
    relocks = [(40 + 40 * i, i % 8) for i in range(48)]
    last = relocks[-1][0] + 60
    stop = CYCLES * (last + 1)
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=delays)
    s.ready(20, 0, 20, 3)
    for k, p in relocks:
        s.relock(k, p)
    starts, ends = crossing_starts(s, stop)

    # One L1A in every crossing from three before each relock boundary to three after it, some of them twice,
    # and the L1A of the crossing that a relock ends in its last cycle or the L1A after it in the first
    taken = set()
    turn = 0
    for (epoch, c), event in sorted(ends.items()):
        if event != "relock":
            continue
        boundary = starts[(epoch, c + 1)]
        special = {c: boundary - 1} if turn % 2 == 0 else {c + 1: boundary}
        turn += 1
        for cc in range(c - 3, c + 4):
            if (epoch, cc) in taken:
                continue
            taken.add((epoch, cc))
            first, after = starts[(epoch, cc)], starts[(epoch, cc + 1)]
            l1a_sampled(s, special.get(cc, int(rng.integers(first, after))))
            if rng.random() < 0.25:
                l1a_sampled(s, int(rng.integers(first, after)))

    # L1As whose row X or module row is a cut row
    targets = []
    for epoch, a, _ in cut_rows(s, stop):
        for x in sorted({a} | {a + 1 + d for d in delays}):
            c = x + latency
            if (epoch, c) in taken:
                raise ValueError("the L1A for row X %d of cut row %d has no crossing of its own" % (x, a))
            taken.add((epoch, c))
            l1a_sampled(s, starts[(epoch, c)] + int(rng.integers(0, 8)))
            targets.append((epoch, x))
    for k, _ in relocks:
        s.at(k + 25, 0)
        for name in ("RELOCK_CUT", "L1A", "L1A_ERR", "RING_UNCORR"):
            s.read(COUNTER[name])
        s.read(STATUS)
    s.ready(last - 40, 0, 0)
    s.require(cut_row_check(s, stop, targets))
    s.at(last - 10, 0)
    s.counters()
    s.command("Q", last)


def case_relock_frames(s):
    latency, delays = 10, [0, 3, 6]
    modes = {0: mode_word(1, 0), 1: mode_word(2, 3), 2: mode_word(2, 6)}
    thresholds = standard_thresholds(s)
    quick_setup(s, latency=latency, modes=modes, thresholds=thresholds)
    relocks = [(40 + 40 * i, i % 8) for i in range(24)]
    last = relocks[-1][0] + 60
    stop = CYCLES * (last + 1)
    for k, p in relocks:
        s.relock(k, p)
    starts, ends = crossing_starts(s, stop)
    source = shower_source(s)

    # In every crossing that a relock ends, each module's sixth word lands in turn in each of its cycles or in
    # the relock boundary, with a frame in the crossing before and one in the crossing after
    planned, reserved, spans = [], [], {m: [] for m in range(s.n_modules)}
    turns = {}
    for (epoch, c), event in sorted(ends.items()):
        if event != "relock":
            continue
        first, boundary = starts[(epoch, c)], starts[(epoch, c + 1)]
        length = boundary - first
        reserved.append((first - 12, boundary + 10))
        for m in range(s.n_modules):
            q = turns.get(length, 0) % (length + 1)
            turns[length] = turns.get(length, 0) + 1
            frames = [min(first - 1, first + q - 6), first + q] + ([boundary + 6] if q < length else [])
            for end in frames:
                if any(lo <= end and end - 5 <= hi for lo, hi in spans[m]):
                    raise ValueError("frames overlap on module %d at cycle %d" % (m, end))
                spans[m].append((end - 5, end))
                codes = [int(code) for code in source(0, m)]
                s.frame((end - 5) // CYCLES, (end - 5) % CYCLES, m, codes, delay=delays[m])
                if end == first + q:
                    planned.append((epoch, c if q < length else c + 1, m, length, q, codes))
    s.stream(-1, last + 10, range(s.n_modules), source, delays=delays,
             skip=lambda k, m: any(lo <= CYCLES * k + 6 and CYCLES * k + 1 <= hi for lo, hi in reserved))

    # L1As that read the rows of these crossings and of the crossings after them through every delay, and
    # the reads of the cut rows
    targets = hit_cut_rows(s, stop, latency, delays)
    taken = {(epoch, x + latency) for epoch, x in targets}
    taken |= {(epoch, a + 1) for epoch, a, _ in cut_rows(s, stop)}
    wanted = set(targets)
    for (epoch, c), event in sorted(ends.items()):
        if event != "relock":
            continue
        for x in sorted({c + 1 + d for d in delays} | {c + 2 + d for d in delays}):
            if (epoch, x) in wanted:
                continue
            if (epoch, x + latency) in taken or (epoch, x + latency + 1) not in starts:
                raise ValueError("the L1A for row X %d has no crossing of its own" % x)
            taken.add((epoch, x + latency))
            wanted.add((epoch, x))
            first = starts[(epoch, x + latency)]
            l1a_sampled(s, first + min(4, starts[(epoch, x + latency + 1)] - first - 1))
            targets.append((epoch, x))
    s.require(cut_row_check(s, stop, targets))

    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)

    def check(model, expect):
        reads = {}
        for seen in model.seen:
            copy = seen.copy
            if seen.state == 1 and not copy.before and not copy.cut:
                reads[(crossing_at[copy.p1][0], copy.x)] = seen.words
        covered, bx_bad, boundary_frames = set(), 0, 0
        for epoch, row, m, length, q, codes in planned:
            x = (row + 1 + delays[m]) & em.CROSSING_MASK
            if (epoch, x) not in reads:
                raise ValueError("no packet reads row %d of module %d" % (row, m))
            words = reads[(epoch, x)]
            header, subs = em.packet_flags(words)
            if header & 4:
                bx_bad += 1
                continue
            start = words.index(subs[m], 2)
            sub = em.subpacket(m, modes[m] & 3, 0, (subs[m] >> 18) & 0xFFF, codes,
                               em.threshold_cells(threshold_words(thresholds[m])))
            if words[start:start + len(sub)] != sub:
                raise ValueError("module %d: the frame of row %d ending in cycle %d of a %d-cycle crossing is not "
                                 "in the packet of X %d" % (m, row, q, length, x))
            covered.add((length, q))
            if q == length:
                boundary_frames += 1
                before = reads.get((epoch, (x - 1) & em.CROSSING_MASK))
                if before is None or not em.packet_flags(before)[1][m] & em.FLAG_NO_FRAME:
                    raise ValueError("module %d: the frame of relock boundary %d is in the row before" % (m, row))
        missing = {(j, q) for j in range(1, 9) for q in range(j + 1)} - covered
        if missing:
            raise ValueError("no frame read with cell data for (crossing cycles, phase) %s" % sorted(missing))
        return "%d frames of crossings that a relock ends: %d read with cell data (%d from the relock boundary), " \
            "%d with the BX bad" % (len(planned), len(planned) - bx_bad, boundary_frames, bx_bad)
    s.require(check)
    s.at(last - 10, 0)
    s.counters()
    s.command("Q", last)


def case_reset_phases(s):
    rng = s.rng
    latency = 8
    modes = {0: mode_word(1, 0), 1: mode_word(2, 3), 2: mode_word(1, 6)}
    thresholds = standard_thresholds(s)

    # Resets at P1 + 0 to P1 + 32 of a copy, so also at P + 0 to P + 3 of a row write, and at F + 0 to F + 5
    # of a relock that cuts a row write, so before, in and after the cycle of the cut mark
    plan = [("copy", j) for j in range(33)] + [("mark", p, j) for p in range(3) for j in range(6)]
    epoch, release, horizon = 0, None, 40
    s.settings(1, 0, latency=latency, modes=modes, thresholds=thresholds)
    for index, item in enumerate(plan):
        starts, _ = crossing_starts(s, CYCLES * horizon)
        if release is not None:
            s.settings(release // CYCLES, release % CYCLES, latency=latency, modes=modes)
        for c in range(9, 21):
            l1a_sampled(s, int(rng.integers(starts[(epoch, c)], starts[(epoch, c + 1)])))
        p1 = starts[(epoch, 22)]
        l1a_sampled(s, p1 - 1 - int(rng.integers(0, 3)))
        at = starts[(epoch, 18)]
        s.at(at // CYCLES, at % CYCLES)
        for name in ("L1A", "MISS", "RELOCK_CUT", "RING_CORR"):
            s.read(COUNTER[name])
        s.read(STATUS)
        if rng.random() < 0.4:
            pin_at(s, "Y", starts[(epoch, 10)], 50, int(rng.integers(1, 1 << 31)))
        if item[0] == "copy":
            first = p1 + item[1]
        else:
            if p1 % CYCLES:
                raise ValueError("crossing 22 of run %d does not start at phase 0" % epoch)
            s.relock(p1 // CYCLES, item[1])
            first = p1 + item[1] + 1 + item[2]

        # Every third reset of a copy ends in a random phase with a strobe in the first cycle high
        if item[0] == "copy" and index % 3 == 2:
            release = first + int(rng.integers(1, 13))
            pin_at(s, "S", release)
        else:
            release = first + (CYCLES - 1 - first % CYCLES) % CYCLES + CYCLES * int(rng.integers(0, 2))
            if release == first:
                release += CYCLES
        pin_at(s, "X", first, release - first)
        pin_at(s, "Y", release, 0, 1)
        epoch += 1
        horizon = release // CYCLES + 40

    # The last run
    starts, _ = crossing_starts(s, CYCLES * (horizon + 40))
    s.settings(release // CYCLES, release % CYCLES, latency=latency, modes=modes)
    for c in range(9, 21):
        l1a_sampled(s, int(rng.integers(starts[(epoch, c)], starts[(epoch, c + 1)])))
    last = release // CYCLES + 120
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=[0, 3, 6])
    s.at(last - 12, 0)
    s.counters()
    s.command("Q", last)


def case_upset_windows(s):
    rng = s.rng
    latency = 12
    modes = {0: mode_word(1, 0), 1: mode_word(2, 2), 2: mode_word(2, 5)}
    thresholds = standard_thresholds(s)
    s.settings(1, 0, latency=latency, modes=modes, thresholds=thresholds)
    s.write(IRQ_ENABLE, FULL)
    length = 1400
    s.ready(10, 0, 30, 11)
    quiet = []
    windows = []

    # Relocks in every phase, each with an APPLY in a different cycle next to its boundary
    for i in range(16):
        k = 40 + 40 * i
        p = i % 8
        s.relock(k, p)
        s.at(k, (p + i // 8 * 4) % 9)
        s.write(page(i % s.n_modules, 0x00), mode_word(1 + i % 2, i % 7))
        s.write(G_BUSY, int(rng.integers(0, s.events + 1)))
        windows.append(range(CYCLES * k - 2, CYCLES * k + 30))
        s.apply()
        s.settings(k + 20, int(rng.integers(0, 9)),
                   modes={m: mode_word(int(rng.integers(1, 3)), m) for m in range(s.n_modules)})
        windows.append(range(s.cursor - 6, s.cursor + 16))

    # Resets in every phase, released in phase 8 or with a strobe in a random first cycle high
    k = 720
    for i in range(9):
        s.at(k - 6, 0)
        quiet.append(seu_sum(s))
        first = CYCLES * k + i
        if i % 2:
            release = first + int(rng.integers(1, 12))
            pin_at(s, "S", release)
        else:
            release = first + (CYCLES - 1 - first % CYCLES) % CYCLES
            if release == first:
                release += CYCLES
        pin_at(s, "X", first, release - first)
        windows.append(range(first - 5, release + 14))
        s.settings(release // CYCLES, release % CYCLES, latency=latency, modes=modes, thresholds=thresholds)
        windows.append(range(release, release + 30))
        k += 70
    for kk in range(20, k + 20, 3):
        s.l1a(kk, int(rng.integers(0, 9)))
    last = k + 150
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=[0, 2, 5])
    s.ready(k + 25, 0, 0)
    s.at(last - 30, 0)
    quiet.append(seu_sum(s))
    s.counters()
    s.command("Q", last)

    # One upset in every cycle of the windows, and a few in between
    stop = CYCLES * (last + 1)
    cycles = [t for boundary in relock_boundaries(s, stop) for t in range(boundary - 4, boundary + 13)]
    cycles += [t for window in windows for t in window]
    cycles += [CYCLES * kk + int(rng.integers(0, 9)) for kk in range(10, last - 40, 3)]
    upsets = place_upsets(s, cycles, quiet)
    s.require(lambda model, expect: "%d U lines" % upsets)


def case_ram_cut_marks(s):
    rng = s.rng
    latency, delays = 10, [0, 2, 5]
    quick_setup(s, latency=latency, modes={0: mode_word(1, 0), 1: mode_word(2, 2), 2: mode_word(1, 5)},
                thresholds=standard_thresholds(s))
    last = 40 + 45 * 24 + 40
    stop = CYCLES * (last + 1)
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=delays)
    for i in range(24):
        s.relock(40 + 45 * i, (0, 1, 2, 5, 6, 7)[i % 6])
    hit_cut_rows(s, stop, latency, delays)
    for k in range(30, last - 30, 4):
        if rng.random() < 0.5:
            s.l1a(k, int(rng.integers(0, 9)))
    s.ready(30, 0, 40, 21)
    s.ready(last - 200, 0, 100)
    s.ready(last - 180, 0, 0)
    s.at(last - 10, 0)
    s.counters()
    s.command("Q", last)

    # Errors in word 11 of the cut rows that copies read, and of rows next to them, in turn of pattern
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)
    cut = {(epoch, a & em.CROSSING_MASK) for epoch, a, _ in cut_rows(s, stop)}
    near = {(epoch, (a + 3) & em.CROSSING_MASK) for epoch, a in cut}
    used = set()
    turn = {"cut": 0, "near": 0}
    for seen in model_pass(s).seen:
        copy = seen.copy
        if copy.before or copy.cut:
            continue
        epoch = crossing_at[copy.p1][0]
        rows = [(0, copy.x)] + [(m, (copy.x - 1 - copy.settings.delay(m)) & em.CROSSING_MASK)
                                for m in range(s.n_modules)]
        for m, row in rows:
            group = "cut" if (epoch, row) in cut else "near" if (epoch, row) in near else None
            location = em.ring_location(m, row % em.RING_ROWS, 11)
            if group is None or location in used:
                continue
            used.add(location)
            bits = WORD_PATTERNS[turn[group] % len(WORD_PATTERNS)]
            turn[group] += 1
            flip_word(s, copy.p1 - 2 - int(rng.integers(0, 6)), "R", *location, bits)

    # Stored words of the packets held back by the stalls
    store = store_faults(s, model_pass(s, ReadLog), 0.5)
    s.require(lambda model, expect: "word 11 errors: %d in cut rows, %d in rows next to them, %d store words" % (
        turn["cut"], turn["near"], store))


def case_relock_spacing(s):
    rng = s.rng
    latency, delays = 10, [0, 3, 6]
    quick_setup(s, latency=latency, modes={0: mode_word(1, 0), 1: mode_word(2, 3), 2: mode_word(2, 6)},
                thresholds=standard_thresholds(s))
    pairs = [(40 + 50 * i, (0, 1, 2, 0)[i % 4]) for i in range(12)]
    last = pairs[-1][0] + 60
    stop = CYCLES * (last + 1)
    s.stream(-1, last + 10, range(s.n_modules), shower_source(s), delays=delays)
    s.ready(20, 0, 20, 7)

    # The first relock of a pair cuts the row write in P + p + 1. The strobes of the second one are in phase p
    # of the crossings that start at the first one's boundary F, so it comes at F + 19 + p and cuts a row write
    # as well. Its first strobe is where a count that kept the first relock's strobes would relock at once.
    planned = []
    for k, p in pairs:
        s.relock(k, p)
        boundary = CYCLES * k + p + 1
        for j in range(3):
            pin_at(s, "S", boundary + p + CYCLES * j)
        s.command("N", k + 1)
        s.command("N", k + 2)
        planned.append((boundary, boundary + em.RELOCK_SPACING + p))
    starts, ends = crossing_starts(s, stop)
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)

    # L1As read the cut rows, one starts at each cut relock, and one is in every crossing around each boundary
    targets = hit_cut_rows(s, stop, latency, delays)
    taken = {crossing_at[CYCLES * c[1] + c[2] + 1] for c in s.commands if c[0] == "T"}
    for (epoch, c), event in sorted(ends.items()):
        if event != "relock":
            continue
        for cc in range(c - 2, c + 3):
            if (epoch, cc) not in taken and (epoch, cc + 1) in starts:
                taken.add((epoch, cc))
                l1a_sampled(s, int(rng.integers(starts[(epoch, cc)], starts[(epoch, cc + 1)])))
    for k, _ in pairs:
        s.at(k + 30, 0)
        for name in ("RELOCK_CUT", "RING_UNCORR", "L1A_ERR"):
            s.read(COUNTER[name])
        s.read(STATUS)
    s.require(cut_row_check(s, stop, targets))
    cut = {relock for _, _, relock in cut_rows(s, stop)}

    def check(model, expect):
        boundaries = relock_boundaries(s, stop)
        marks = {t for t, _ in model.marks}
        for first, second in planned:
            if first not in boundaries or second not in boundaries or not {first, second} <= cut:
                raise ValueError("the relocks planned at cycles %d and %d are not both there and cutting" % (
                    first, second))
            if boundaries[boundaries.index(first) + 1] != second:
                raise ValueError("another relock between cycles %d and %d" % (first, second))
            if not {first + em.MARK_OFFSET, second + em.MARK_OFFSET} <= marks:
                raise ValueError("no cut mark four cycles after the relocks in cycles %d and %d" % (first, second))
        spacing = min(b - a for a, b in zip(boundaries, boundaries[1:]))
        if spacing != em.RELOCK_SPACING:
            raise ValueError("the closest relock boundaries are %d cycles apart" % spacing)
        return "%d relock pairs %s cycles apart, %d relocks, each of the pairs cutting two row writes" % (
            len(planned), sorted({b - a for a, b in planned}), len(boundaries))
    s.require(check)
    s.at(last - 10, 0)
    s.counters()
    s.command("Q", last)


def case_upset_irq(s):
    n = s.n_modules
    quick_setup(s, modes={0: mode_word(1), 1: mode_word(2), 2: mode_word(2, 1)}, thresholds=standard_thresholds(s))
    s.write(IRQ_ENABLE, em.IRQ_SEU)
    enabled = s.cursor - 1
    counters = [COUNTER["SEU"]] + [page(m, MODULE_COUNTER["SEU"]) for m in range(n)]
    upsets, clears, counter_clears = [], [], []  # upset cycles, access cycles of write-1-to-clear and CTRL.CLEAR
    status_reads, sums = [], []

    def upset(cycle):
        pin_at(s, "U", cycle)
        upsets.append(cycle)

    def read_status(cycle):
        s.cursor = cycle
        status_reads.append((s.read(IRQ_STATUS), cycle))

    def clear_bit(cycle):
        s.cursor = cycle - 1
        s.write(IRQ_STATUS, em.IRQ_SEU)
        clears.append(cycle)

    def clear_counters(cycle):
        s.cursor = cycle - 1
        s.write(CTRL, 1 << 8)
        counter_clears.append(cycle)

    def counter_sum(first, turn):
        s.cursor = first
        order = counters[turn % len(counters):] + counters[:turn % len(counters)]
        operations = [s.read(addr, 0) for addr in order]
        s.command("C", operations)
        sums.append((operations, first))

    # Blocks six crossings apart, each with its upset u in another phase
    k = 16
    for block in range(36):
        u = CYCLES * k + 12 + block % 9
        kind, parity = divmod(block, 2)
        kind %= 6
        if kind == 0:
            # IRQ_STATUS set up in u - 2, u and u + 2, or in u - 1, u + 1 and u + 3
            upset(u)
            for offset in (-2, 0, 2):
                read_status(u + offset + parity)
            clear_bit(u + 7)
            read_status(u + 8)
        elif kind == 1:
            # The SEU counters read before and after the upset, the last before it in u or u - 1
            count = 2 * len(counters)
            counter_sum(u - parity - count + 2, block)
            upset(u)
            counter_sum(u - parity + 2, block + 1)
            read_status(s.cursor)
            clear_bit(s.cursor + 1)
        elif kind == 2:
            # Write-1-to-clear with its access cycle before, in or after the upset's cycle. The bit is set in
            # advance for the clear in u, which it keeps, and the clear in u + 1 leaves o_irq high for one cycle.
            clear_at = u - 1 + (parity + block // 12) % 3
            if clear_at == u:
                upset(u - 10)
            upset(u)
            clear_bit(clear_at)
            read_status(s.cursor)
            read_status(s.cursor)
            clear_bit(s.cursor + 1)
        elif kind == 3:
            # CTRL.CLEAR with its access cycle before, in or after the upset's cycle, and the one in u loses the count
            clear_at = u - 1 + (parity + block // 12) % 3
            upset(u)
            clear_counters(clear_at)
            counter_sum(s.cursor + 1, block)
            read_status(s.cursor)
            clear_bit(s.cursor + 1)
        elif kind == 4:
            # Upsets one or two cycles apart count twice
            upset(u)
            upset(u + 1 + parity)
            read_status(u + 1)
            counter_sum(u + 4, block)
            clear_bit(s.cursor + 1)
        else:
            # An upset right after a write-1-to-clear, with o_irq low for one cycle or two
            upset(u - 6)
            clear_bit(u - 1 - parity)
            upset(u)
            read_status(u + 1)
            clear_bit(s.cursor + 1)
        k += 6
    last = k + 10
    s.stream(-1, last + 10, range(n), shower_source(s))
    for kk in range(20, last - 20, 7):
        s.l1a(kk, kk % 9)
    for kk in range(15, last, 4):
        s.irq(kk)
    s.at(last - 6, 0)
    s.counters()
    s.command("Q", last)

    # An upset in cycle u sets the bit and counts in cycle u, so a read set up in u + 1 sees both, and o_irq
    # follows the bit held in the cycle before
    held, bit = {}, 0
    for t in range(-em.RESET_LEAD, CYCLES * (last + 1)):
        held[t] = bit
        bit = int((bit and t not in clears) or t in upsets)

    def counted(cycle):
        cleared = max([t for t in counter_clears if t < cycle], default=-CYCLES)
        return sum(1 for t in upsets if cleared < t < cycle)

    def check(model, expect):
        for op, cycle in status_reads:
            entry = model.apb_ops[op]
            if entry["setup"] != cycle or bool(entry["rdata"] & em.IRQ_SEU) != held[cycle]:
                raise ValueError("IRQ_STATUS read %d set up in cycle %d returns %08x" % (
                    op, entry["setup"], entry["rdata"]))
        for operations, first in sums:
            total = next(value for indices, value in model.sums if indices == operations)
            setups = [model.apb_ops[op]["setup"] for op in operations]
            if setups != list(range(first, first + 2 * len(operations), 2)) or total != counted(first):
                raise ValueError("SEU counters read from cycle %d add up to %d, not %d" % (
                    first, total, counted(first)))
        edges, level = [(-CYCLES, 0)], 0
        for t in range(enabled + 2, CYCLES * (last + 1)):
            if held[t - 1] != level:
                level = held[t - 1]
                edges.append((t, level))
        if model.irq_changes != edges:
            raise ValueError("o_irq changes %s, expected %s" % (model.irq_changes[:6], edges[:6]))
        return "%d upsets, %d IRQ_STATUS reads and %d SEU counter sums next to them, o_irq changes in %d cycles" % (
            len(upsets), len(status_reads), len(sums), len(edges) - 1)
    s.require(check)


def case_before_start_pairs(s):
    rng = s.rng
    n = s.n_modules
    big, small = 500, 12
    plans = [(40 + 26 * i, 1 + i % 8, i % 5 != 4) for i in range(16)]
    last = plans[-1][0] + 40
    stop = CYCLES * (last + 1)
    quick_setup(s, latency=big, modes={m: mode_word(2) for m in range(n)}, thresholds=standard_thresholds(s))
    s.stream(-1, last + 10, range(n), lambda k, m: rng.integers(0, 128, 48))
    s.ready(20, 0, 30, 5)
    for b, k, _ in plans:
        s.relock(b, k - 1)
    starts, _ = crossing_starts(s, stop)
    crossing_at, _, _ = timeline(s.commands, stop, s.bcr_delay)

    # Copies Z and A before the start, and B started by the relock k cycles after P1 of A, where an
    # APPLY loads new thresholds. B takes the slot that A loaded, while the other one holds Z's.
    for b, k, lower in plans:
        p1 = CYCLES * b
        if starts.get(crossing_at.get(p1 + k)) != p1 + k:
            raise ValueError("the relock of crossing %d is not at P1 + %d" % (b, k))
        s.at(b - 12, 0)
        if lower:
            s.write(G_L1_LATENCY, small)
        for m in range(n):
            for w, word in enumerate(threshold_words([int(v) for v in rng.integers(0, 128, 48)])):
                s.write(page(m, 0x40 + 4 * w), word)
        s.at(b - 1, 2)
        s.apply()
        for cycle in (p1 - CYCLES - 6, p1 - 6, p1 + int(rng.integers(0, k)), p1 + k + 3, p1 + k + CYCLES + 2):
            l1a_sampled(s, cycle)

        # Latency back up for the next pair
        s.at(b + 6, 0)
        s.write(G_L1_LATENCY, big)
        s.apply()

    def check(model, expect):
        seen = sorted(model.seen, key=lambda x: x.copy.p1)
        found = set()
        for first, second in zip(seen, seen[1:]):
            gap = second.copy.p1 - first.copy.p1
            if gap >= CYCLES or not first.copy.before:
                continue
            kind = "cut" if second.copy.cut else "before" if second.copy.before else "full"
            if kind == "full":
                _, subs = em.packet_flags(second.words)
                if not any(word & 0x1F == 0 and (word >> 12) & 0x3F for word in subs.values()):
                    raise ValueError("event %d, %d cycles after a copy before the start, has no cell data" % (
                        second.copy.event, gap))
            found.add((gap, kind))
        wanted = {(gap, "cut") for gap in (1, 2, 3)} | {(gap, "full") for gap in range(4, 9)}
        if not wanted <= found:
            raise ValueError("pairs after a copy before the start missing: %s" % sorted(wanted - found))
        return "pairs after a copy before the start (cycles apart, second copy): %s" % sorted(found)
    s.require(check)
    s.ready(last - 20, 0, 0)
    s.at(last - 8, 0)
    s.counters()
    s.command("Q", last)


def case_first_word_relock(s):
    n = s.n_modules
    latency = 12
    quick_setup(s, latency=latency, modes={m: mode_word(2) for m in range(n)}, thresholds=standard_thresholds(s))
    plans = [(4, 1)] + [(40 + 30 * i, k) for i, k in enumerate((1, 2, 3, 4))]
    last = plans[-1][0] + 30
    s.stream(-1, last + 10, range(n), shower_source(s))

    # First copy on an idle store, the second sampled in P1 and started by the relock
    for b, k in plans:
        s.relock(b, k - 1)
        l1a_sampled(s, CYCLES * b - 5)
        l1a_sampled(s, CYCLES * b)

    # P1 + 23 + R, and a cycle later when the second copy writes its row in P1 + 21
    def check(model, expect):
        by_start = {x.copy.p1: x for x in model.seen}
        lines = []
        for b, k in plans:
            p1 = CYCLES * b
            first, second = by_start.get(p1), by_start.get(p1 + k)
            if first is None or second is None or first.copy.rows != 1:
                raise ValueError("the copies of the pair at crossing %d are not where they were placed" % b)
            if first.first_valid != p1 + 24 + int(k == 1):
                raise ValueError("the first word of the copy at P1 = %d is in P1 + %d" % (p1, first.first_valid - p1))
            lines.append("P1 + %d" % (first.first_valid - p1))
        return "first words of the copies before a second copy 1, 1, 2, 3 and 4 cycles later: %s" % ", ".join(lines)
    s.require(check)
    s.at(last - 8, 0)
    s.counters()
    s.command("Q", last)


CASES.update({
    "fault_mix_a": (3, 32, 201, fault_mix(3000)),
    "fault_mix_b": (3, 32, 202, fault_mix(3000, resets=2, fill=True)),
    "fault_mix_c": (3, 32, 203, fault_mix(4000, resets=1)),
    "fault_mix_m1_e4": (1, 4, 204, fault_mix(3000, resets=1)),
    "fault_mix_m2_e4": (2, 4, 205, fault_mix(3000, resets=1, fill=True)),
    "relock_windows": (3, 32, 206, case_relock_windows),
    "reset_phases": (3, 32, 207, case_reset_phases),
    "reset_phases_m1_e4": (1, 4, 208, case_reset_phases),
    "upset_windows": (3, 32, 209, case_upset_windows),
    "ram_cut_marks": (3, 32, 210, case_ram_cut_marks),
    "relock_frames": (3, 32, 211, case_relock_frames),
    "relock_spacing": (3, 32, 212, case_relock_spacing),
    "upset_irq": (3, 32, 213, case_upset_irq),
    "before_start_pairs": (3, 32, 214, case_before_start_pairs),
    "before_start_pairs_m1_e4": (1, 4, 215, case_before_start_pairs),
    "before_start_pairs_m2_e8": (2, 8, 216, case_before_start_pairs),
    "first_word_relock": (3, 32, 217, case_first_word_relock),
})


# SWEEP CASES
def sweep_case(s):
    rng = s.rng
    n, events = s.n_modules, s.events
    delays = [0, 2, 5]

    def modes(even, odd):
        return {m: mode_word(odd if m % 2 else even, delays[m]) for m in range(n)}

    # The store drains at about one word a cycle, so the case grows with the words that a full store holds.
    burst = 110
    release = burst + events + 8
    drain = release + (events * (3 + 12 * n) * 4 // 3) // CYCLES + 20
    end = drain + 80
    last = end + 30

    quick_setup(s, busy=events // 2, modes=modes(em.MODE_RAW, em.MODE_ZS), thresholds=standard_thresholds(s))
    s.at(3, 0)
    s.write(IRQ_ENABLE, FULL)
    s.stream(-1, last + 10, range(n), shower_source(s), delays=delays)

    # Mixed traffic
    s.ready(20, 0, 30, int(rng.integers(1, 1 << 31)))
    for k in range(25, burst - 4):
        if rng.random() < 0.2:
            s.l1a(k, int(rng.integers(0, 9)))

    # Burst on a stalled stream, past the store depth
    s.ready(burst - 2, 0, 100)
    for k in range(burst, burst + events + 6):
        s.l1a(k, int(rng.integers(0, 8)))
    for k in range(burst - 4, release + 20):
        s.busy(k)
    s.at(burst + events + 2, 4)
    s.read(STATUS)
    s.read(COUNTER["MISS"])
    s.ready(release, 0, 20, int(rng.integers(1, 1 << 31)))

    # Modes swapped, so every module runs both raw and zero-suppressed
    s.settings(release + 2, int(rng.integers(0, 9)), modes=modes(em.MODE_ZS, em.MODE_RAW))
    s.ready(drain, 0, 30, int(rng.integers(1, 1 << 31)))
    for k in range(drain, end):
        if rng.random() < 0.2:
            s.l1a(k, int(rng.integers(0, 9)))
    s.ready(end, 0, 0)
    for k in range(10, last, 10):
        s.irq(k)

    # One upset and one single-bit error in a stored word between its write and its read
    upset = CYCLES * int(rng.integers(30, end)) + int(rng.integers(0, 9))
    pin_at(s, "U", upset)
    s.at(end + 20, 0)
    s.command("C", [s.read(COUNTER["SEU"], 0)] + [s.read(page(m, 0xF0), 0) for m in range(n)])
    s.counters()
    s.command("Q", last)
    model = model_pass(s, ReadLog)
    words = []
    for seen in model.seen:
        copy = seen.copy
        if seen.state != 1:
            continue
        for i in range(len(copy.words)):
            first = copy.p1 + em.WRITE_OFFSET + i // em.STORE_ROW_WORDS + 1
            read = model.store_reads.get((copy.p1, i))
            if read is not None and read - 2 >= first:
                words.append((copy, i, first, read))
    if not words:
        raise ValueError("no stored word waits long enough for a flip")
    copy, i, first, read = words[int(rng.integers(0, len(words)))]
    flip_word(s, int(rng.integers(first, read - 1)), "S", *em.store_location(copy.slot, i), random_bits(s, False))

    def check(model, expect):
        used = {mode for seen in model.seen if not seen.copy.before
                for mode in (seen.copy.settings.module_mode(m) for m in range(n))}
        counts = model.counters
        if used != {em.MODE_RAW, em.MODE_ZS} or not counts["MISS"] or counts["STORE_CORR"] != 1:
            raise ValueError("modes %s, %d missed, %d store words corrected" % (
                sorted(used), counts["MISS"], counts["STORE_CORR"]))
        return "%d packets in raw and zero-suppressed modes, %d missed, 1 store word corrected, 1 upset" % (
            len(model.seen), counts["MISS"])
    s.require(check)


for _modules in range(1, 4):
    for _index, _events in enumerate((4, 8, 16, 32)):
        CASES["sweep_m%d_e%d" % (_modules, _events)] = (_modules, _events, 300 + 10 * _modules + _index, sweep_case)


# UTILIZATION WINDOWS
def windows(model, minimum=60):
    """Stretches of a backlog, from the first valid word to the end, long enough to measure throughput."""
    pending, valid, ready = model.trace_pending, model.trace_valid, model.trace_ready
    found = []
    start = None
    for index in range(len(pending) + 1):
        on = index < len(pending) and pending[index]
        if on and start is None:
            start = index
        elif not on and start is not None:
            first = start
            while first < index and not valid[first]:
                first += 1
            if index - first >= minimum:
                found.append((first, index - first))
            start = None
    words = cycles = 0
    for first, count in found:
        for index in range(first, first + count):
            if ready[index]:
                cycles += 1
                words += valid[index]
    return found, words, cycles


# CASE LIMITS
def frame_cycles(command):
    """First and last cycle of the words of an F or J line."""
    start = CYCLES * command[1] + command[2]
    if command[0] == "J":
        return start, start
    return start, start + 5 + bin(command[4] & 0x3F).count("1")


def fit_case(commands, last):
    """Drop the frames outside the case and repeated T lines; any other command outside is an error."""
    first, stop = -em.RESET_LEAD, CYCLES * (last + 1)
    fitted = []
    pulses = set()
    for command in commands:
        kind = command[0]
        if kind in ("F", "J"):
            start, end = frame_cycles(command)
            if start >= first and end < stop:
                fitted.append(command)
            continue
        if kind == "T":
            if command[1:3] in pulses:
                continue
            pulses.add(command[1:3])
        if kind in ("W", "R", "B", "S", "U", "T", "X", "Y", "V", "N"):
            cycle = CYCLES * command[1] + (command[2] if kind != "N" else 0)
            if cycle < first or command[1] > last:
                raise ValueError("%s line at crossing %d is outside the case" % (kind, command[1]))
        fitted.append(command)
    return fitted


# OUTPUT
def build(name, seed=None):
    n_modules, events, default_seed, function = CASES[name]
    scenario = Scenario(n_modules, events, default_seed if seed is None else seed)
    function(scenario)
    last = max([c[1] for c in scenario.commands if c[0] == "Q"] + [scenario.cursor // CYCLES + 3])
    scenario.commands = [c for c in scenario.commands if c[0] != "Q"] + [("Q", last)]
    scenario.commands = fit_case(resolve_frames(scenario, CYCLES * (last + 1)) + scenario.commands, last)
    model = em.Model(n_modules, events)
    expect = model.run(scenario.commands)
    scenario.results = [check(model, expect) for check in scenario.checks]
    if scenario.windows:
        found, words, cycles = windows(model)
        for first, count in found:
            t = first - em.RESET_LEAD
            expect.append("G %d %d %d" % (t // CYCLES, t % CYCLES, count))
        share = words / cycles if cycles else 0.0
        scenario.results.append("utilization expected by the model: %d/%d %.2f%% over %d windows" % (
            words, cycles, 100 * share, len(found)))
        if share < UTILIZATION_TARGET:
            raise ValueError("%s: the model expects utilization %.4f, below the target" % (name, share))
    return scenario, model, expect


STIMULUS_WRITERS = {
    "T": lambda command: "%s %d %d" % command,
    "M": lambda command: "%s %d" % command,
    "Y": lambda command: "Y %d %d %d %d" % command[1:],
    "V": lambda command: "V %d %d %s %d %d %d" % command[1:],
}


def stimulus_lines(scenario):
    return case_file.stimulus_lines((scenario.n_modules, scenario.events), scenario.commands, STIMULUS_WRITERS)


def main():
    args = case_file.case_arguments(__doc__, CASES)
    if args is None:
        return
    scenario, model, expect = build(args.name, args.seed)
    case_file.write_case(args.out, stimulus_lines(scenario), expect)
    notes = model.notes
    print("%s: %d packets, %d accepted, %d missed, %d cut, %d before the start, %d L1A errors" % (
        args.name, len(model.seen), notes["accepted"], notes["missed"], notes["cut"], notes["before"],
        notes["l1a_errors"]))
    for line in scenario.results:
        print(line)


if __name__ == "__main__":
    main()
