#!/usr/bin/env python3
"""Scenario generator: writes stim.txt and expect.txt for one named case from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import case_file  # noqa: E402
import showers  # noqa: E402
import vae_model as vm  # noqa: E402

CYCLES = vm.CYCLES
FULL = 0xFFFFFFFF

# REGISTER ADDRESSES
CTRL, SWAP_CMD, SWAP_STATUS, STATUS, IRQ_STATUS, IRQ_ENABLE, WERR_INFO = 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020
G_LATENCY, G_BCR, G_LINK = 0x040, 0x044, 0x048
COUNTER = {name: 0x080 + 4 * i for i, name in enumerate(vm.GLOBAL_COUNTERS)}
MODULE_COUNTER = {name: offset for offset, name in vm.MODULE_COUNTERS.items()}


def page(m, offset):
    return 0x100 + 0x100 * m + offset


def mode_word(mode, count=4, threshold=0, cal_shift=7, delay=0):
    return mode | (count << 4) | (threshold << 8) | (cal_shift << 16) | (delay << 24)


def quota_word(g=2, cap=6, q=1):
    return g | (cap << 4) | (q << 8)


class Scenario(case_file.Script):
    """Builds a command list in time order and keeps the generator's view of crossing numbers and BX."""

    CYCLES = CYCLES

    def __init__(self, n_modules, n_lanes, seed):
        self.n_modules, self.n_lanes = n_modules, n_lanes
        self.rng = np.random.default_rng(seed)
        self.commands = []
        self.cursor = 0
        self.operations = 0
        self.segments = [(0, 0)]
        self.zero_points = []
        self.comments = []
        self.busy = {}
        self.flooding = None
        self.checks = []
        self.refusing = False  # the case expects refused swaps

    # TIME AND BX
    def dut_crossing(self, k):
        start, dut = [s for s in self.segments if s[0] <= k][-1]
        return dut + k - start

    def bx(self, k):
        start = [s for s in self.segments if s[0] <= k][-1][0]
        dut = self.dut_crossing(k)
        zeros = [z[1] for z in self.zero_points if z[0] == start and z[1] <= dut]
        base = zeros[-1] if zeros else 0
        return (dut - base) % (vm.BX_MAX + 1)

    # APB
    def load_weights(self, words):
        for w, word in enumerate(words):
            self.write(0x400 + 4 * w, word)

    def swap(self, k, p, bits):
        """SWAP_CMD at crossing k phase p; returns the boundary X it lands on."""
        self.at(k, p)
        self.write(SWAP_CMD, bits)
        return k + 1 if p <= 5 else k + 2

    # LINK
    def frame(self, k, p, m, codes, read_delay=0, bx=None, gaps=0, crc_flip=0, sync=vm.SYNC):
        end = CYCLES * k + p + 5 + bin(gaps).count("1")
        if bx is None:
            bx = self.bx(end // CYCLES + 1 + read_delay)
        self.commands.append(("F", k, p, m, gaps, vm.build_frame(bx, codes, crc_flip=crc_flip, sync=sync)))

    def stream(self, first, last, modules, source, phase=1, delays=None, skip=None):
        for k in range(first, last):
            for m in modules:
                if skip and skip(k, m):
                    continue
                delay = delays[m] if delays else 0
                self.frame(k, phase, m, source(k, m), read_delay=delay)

    # OTHER COMMANDS
    def command(self, *fields):
        self.commands.append(tuple(fields))

    def bcr(self, k, p, delay):
        """BCR on the pin at crossing k phase p; the design takes it in the cycle after."""
        self.commands.append(("B", k, p))
        taken = (CYCLES * k + p + 1) // CYCLES
        dut = self.dut_crossing(taken) + 1 + delay
        start = [s for s in self.segments if s[0] <= taken][-1]
        self.zero_points.append((start[0], dut))
        self.zero_points.sort()

    def reset(self, k, p, length):
        """The first strobe taken after the reset is the first one driven in a cycle with i_rst_n high."""
        self.commands.append(("X", k, p, length))
        first = (CYCLES * k + p + length) // CYCLES + 1
        self.segments.append((first, 0))

    def irq(self, k):
        self.commands.append(("I", k))

    def seu_sum(self, operations):
        self.commands.append(("C", list(operations)))

    def require(self, check):
        """check(model, expect) runs after the model and returns a line for the log or raises ValueError."""
        self.checks.append(check)


# SOURCES
def shower_source(scenario, share_random=0.2):
    def source(k, m):
        if scenario.rng.random() < share_random:
            return showers.random_codes(scenario.rng, 1)[0]
        return showers.shower_codes(scenario.rng, 1)[0]
    return source


def constant_source(code):
    return lambda k, m: [code] * 48


# COMMON STEPS
def configure(scenario, k, modes=None, quotas=None, latency=None, weights=None, bank=True, extra=()):
    """Write shadow settings (and a weight set) from crossing k and swap; returns X."""
    scenario.at(k, 1)
    if weights is not None:
        scenario.load_weights(vm.pack_weights(**weights))
    for m, word in (modes or {}).items():
        scenario.write(page(m, 0x00), word)
    for m, word in (quotas or {}).items():
        scenario.write(page(m, 0x04), word)
    if latency is not None:
        scenario.write(G_LATENCY, latency)
    for addr, data in extra:
        scenario.write(addr, data)
    done = (scenario.cursor + CYCLES) // CYCLES + 1
    return scenario.swap(done, 1, 3 if bank else 1)


def counter_reads(scenario, modules=None, names=("CRC_ERR", "TRUNC", "BX_MISMATCH"), globals_=("WATCHDOG",)):
    for name in globals_:
        scenario.read(COUNTER[name])
    for m in (range(scenario.n_modules) if modules is None else modules):
        for name in names:
            scenario.read(page(m, MODULE_COUNTER[name]))


def encoder_modes(scenario):
    return {m: mode_word(1) for m in range(scenario.n_modules)}


# CASES
def case_enc_showers(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.stream(x - 5, x + 400, range(s.n_modules), shower_source(s))
    end = x + 400 + 10
    s.at(end - 2, 3)
    s.read(STATUS, 0x1777)
    counter_reads(s)
    s.command("Q", end)


def latency_case(latency):
    def case(s):
        x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), latency=latency)
        s.stream(x - 5, x + 120, range(s.n_modules), shower_source(s))
        end = x + 120 + latency + 2
        s.at(end - 2, 3)
        s.read(0x060)
        s.read(0x06C)
        counter_reads(s, names=("CRC_ERR",))
        s.command("Q", end)
    return case


def case_full_scale(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.stream(x - 5, x + 40, range(s.n_modules), constant_source(127))
    modes = {m: mode_word(1, cal_shift=0) for m in range(s.n_modules)}
    cal = [(page(m, 0x40 + 4 * w), 0xFFFFFFFF) for m in range(s.n_modules) for w in range(12)]
    x2 = configure(s, x + 10, modes=modes, bank=False, extra=cal)
    s.stream(x + 40, x2 + 40, range(s.n_modules), constant_source(127))
    end = x2 + 40 + 10
    s.command("Q", end)



HIGH, LOW, THRESHOLD = 26, 2, 20  # codes for cells 40 and 2 with the reset calibration


def pattern_codes(pattern):
    return [HIGH if pattern >> i & 1 else LOW for i in range(48)]


def row_pattern(counts):
    """Cells above threshold: the given number in each 16-cell pair of rows, picked from the front."""
    pattern = 0
    for pair, count in enumerate(counts):
        for i in range(count):
            pattern |= 1 << (16 * pair + i)
    return pattern


def batch_source(scenario, count, share_random=0.2):
    codes = showers.shower_codes(scenario.rng, count)
    random = showers.random_codes(scenario.rng, count)
    pick = scenario.rng.random(count) < share_random
    codes[pick] = random[pick]
    cursor = [0]

    def source(k, m):
        cursor[0] = (cursor[0] + 1) % count
        return codes[cursor[0]]
    return source


def threshold_source(scenario, patterns):
    return lambda k, m: pattern_codes(patterns[(k + m) % len(patterns)])


def quiet_reads(scenario, k, modules=None, names=("CRC_ERR", "TRUNC", "BX_MISMATCH")):
    scenario.at(k, 2)
    counter_reads(scenario, modules, names)
    scenario.read(STATUS, 0x1777)


def case_link_errors(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)
    first, last = x - 5, x + 140
    bad = {x + 10: 0, x + 30: 1, x + 31: 1, x + 50: 2}
    missing = {(x + 20, 0), (x + 21, 2), (x + 60, 1)}
    for k in range(first, last):
        for m in range(s.n_modules):
            if (k, m) in missing:
                continue
            if m == 2 and k >= x + 80:
                continue
            flip = 0x5A if bad.get(k) == m else 0
            gaps = 0b101010 if (k + m) % 7 == 0 else 0
            s.frame(k, 1 if not gaps else 0, m, source(k, m), crc_flip=flip, gaps=gaps)

    # realign module 2 with garbage and a shifted frame phase
    s.at(x + 81, 4)
    s.write(CTRL, 1 << 2)
    for k in range(x + 81, x + 83):
        for p in (1, 3, 6):
            s.command("J", k, p, 2, int(s.rng.integers(0, 1 << 48)) | (0x1234 << 48))
    for k in range(x + 83, last):
        s.frame(k, 3, 2, source(k, 2))
    end = last + 10
    quiet_reads(s, end - 3)
    s.read(page(2, MODULE_COUNTER["CRC_ERR"]))
    s.command("Q", end)


def case_delay_sweep(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)
    k = x - 5
    for delay in range(7):
        delays = {m: (delay + m) % 7 for m in range(s.n_modules)}
        if delay:
            modes = {m: mode_word(1, delay=delays[m]) for m in range(s.n_modules)}
            x = configure(s, k - 4, modes=modes, bank=False)
            k = max(k, x - 1)
        # completion at the earliest phase, the latest, and after starting in the crossing before
        completions = [0, 8, 5, 2]
        for j in range(24):
            for m in range(s.n_modules):
                start = CYCLES * (k + j) + completions[(j + m) % 4] - 5
                s.frame(start // CYCLES, start % CYCLES, m, source(k + j, m), read_delay=delays[m])
        k += 24
    end = k + 12
    quiet_reads(s, end - 2, names=("BX_MISMATCH",))
    s.command("Q", end)


def case_bcr_in_flight(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), extra=[(G_BCR, 3)])
    for k, delay in ((x + 20, 3), (x + 22, 3), (x + 60, 3)):
        s.bcr(k, 4, delay)
    x2 = configure(s, x + 70, bank=False, extra=[(G_BCR, 0)])
    s.bcr(x2 + 10, 8, 0)
    source = batch_source(s, 64)
    s.stream(x - 5, x2 + 40, range(s.n_modules), source)
    end = x2 + 50
    quiet_reads(s, end - 2, names=("BX_MISMATCH",))
    s.read(0x064)
    s.command("Q", end)


def case_reset_mid_traffic(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)
    k = x + 30
    s.stream(x - 5, k, range(s.n_modules), source)
    s.frame(k, 1, 0, source(k, 0))
    s.reset(k, 4, 20)
    first = CYCLES * k + 4 + 20
    fk, fp = divmod(first, CYCLES)
    s.at(fk, fp)
    s.read(0x000)
    s.write(IRQ_ENABLE, 0x1F)
    s.read(IRQ_ENABLE)
    s.read(G_LATENCY)
    s.frame(fk, fp, 1, source(fk, 1))
    s.stream(fk + 1, fk + 60, range(s.n_modules), source, skip=lambda k, m: k == fk + 1 and m == 1)
    x2 = configure(s, fk + 5, weights=showers.load_weights())
    s.stream(fk + 60, x2 + 30, range(s.n_modules), source)
    end = x2 + 40
    quiet_reads(s, end - 2)
    s.command("Q", end)


def other_weights(seed):
    weights = showers.load_weights()
    rng = np.random.default_rng(seed)
    weights["wd"] = np.clip(weights["wd"] + rng.integers(-6, 7, weights["wd"].shape), -32, 31)
    weights["bd"] = weights["bd"] + rng.integers(-200, 200, 16)
    return weights


def case_bank_swap_dense(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)
    k = x
    for round_ in range(4):
        s.at(k + 3, 1)
        s.load_weights(vm.pack_weights(**other_weights(round_)))
        k = s.swap(k + 42, 1 + 2 * round_, 2)
    s.stream(x - 5, k + 20, range(s.n_modules), source)
    end = k + 30
    s.at(end - 2, 2)
    s.read(SWAP_STATUS)
    s.command("Q", end)


def case_apb_around_swap(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 3, 1)
    s.load_weights(vm.pack_weights(**showers.load_weights()))
    source = batch_source(s, 64)
    k = x + 42
    value = 0x00400040
    for phase in range(CYCLES):
        for before in (True, False):
            start = CYCLES * k + phase
            value += 0x00050003
            if before:
                s.cursor = start - 2
                s.write(0x400 + 4 * 161, value)
                s.write(SWAP_CMD, 2)
            else:
                s.cursor = start
                s.write(SWAP_CMD, 2)
                s.write(0x400 + 4 * 161, value)
            land = k + 1 if phase <= 5 else k + 2
            s.at(land + 3, 4)
            s.read(0x400 + 4 * 161)
            s.read(0x800 + 4 * 161)
            s.read(SWAP_STATUS, 0x7)
            k = land + 10
    s.stream(x - 5, k + 5, range(s.n_modules), source)
    s.command("Q", k + 15)


def threshold_modes(scenario, threshold=THRESHOLD):
    return {m: mode_word(3, threshold=threshold) for m in range(scenario.n_modules)}


def case_thr_entries(s):
    quotas = {m: quota_word(2, 6, 1) for m in range(3)}
    x = configure(s, 0, modes=threshold_modes(s), quotas=quotas)
    patterns = [row_pattern((15, 16, 16)), row_pattern((1, 0, 16)), row_pattern((3, 2, 0)), row_pattern((5, 0, 0)),
                0, row_pattern((16, 16, 16)), row_pattern((7, 9, 1))]
    s.stream(x - 5, x + 80, range(3), threshold_source(s, patterns))
    end = x + 80 + 20
    quiet_reads(s, end - 2)
    s.command("Q", end)


def case_thr_mixed(s):
    modes = {0: mode_word(1), 1: mode_word(3, threshold=THRESHOLD), 2: mode_word(0)}
    x = configure(s, 0, modes=modes, quotas={1: quota_word(2, 4, 1)}, weights=showers.load_weights())
    patterns = [row_pattern((15, 16, 16)), row_pattern((1, 0, 16)), row_pattern((3, 0, 0)), 0]
    s.stream(x - 5, x + 80, (0,), batch_source(s, 32))
    s.stream(x - 5, x + 80, (1,), threshold_source(s, patterns))
    end = x + 100
    quiet_reads(s, end - 2, modules=(0, 1))
    s.command("Q", end)


def case_thr_lanes(s):
    if s.n_lanes == 4:
        modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(0), 2: mode_word(0)}
        quotas = {0: quota_word(3, 3, 1)}
    else:
        modes = threshold_modes(s)
        quotas = {m: quota_word(2, s.n_lanes - 1, 1 + m) for m in range(3)}
    x = configure(s, 0, modes=modes, quotas=quotas)
    patterns = [row_pattern((4, 2, 1)), row_pattern((1, 0, 0)), 0, row_pattern((9, 0, 3))]
    active = [m for m in range(3) if modes[m] & 3]
    s.stream(x - 5, x + 60, active, threshold_source(s, patterns))
    end = x + 80
    quiet_reads(s, end - 2, modules=active)
    s.command("Q", end)


LIGHT_CODE = 0x2F  # decodes to 240, so no cell reaches the threshold of 255


def flood_setup(s, quotas):
    s.flooding = 0
    modes = {0: mode_word(3, threshold=0), 1: mode_word(3, threshold=255), 2: mode_word(3, threshold=255)}
    return configure(s, 0, modes=modes, quotas=quotas)


def flood_source(s):
    """Module 0 floods, and the others send empty records that fit in their guarantee."""
    source = batch_source(s, 64, share_random=0.0)
    return lambda k, m: source(k, m) if m == 0 else np.minimum(source(k, m), LIGHT_CODE)


def case_thr_flood(s):
    x = flood_setup(s, {0: quota_word(2, 6, 1), 1: quota_word(2, 6, 1), 2: quota_word(2, 6, 1)})
    s.stream(x - 5, x + 200, range(3), flood_source(s))
    end = x + 230
    quiet_reads(s, end - 2)
    s.command("Q", end)


def case_thr_flood_quota(s):
    x = flood_setup(s, {0: quota_word(2, 6, 1), 1: quota_word(2, 6, 1), 2: quota_word(2, 6, 1)})
    x2 = configure(s, x + 60, bank=False, quotas={0: quota_word(2, 3, 2), 1: quota_word(2, 2, 4), 2: quota_word(2, 5, 1)})
    x3 = configure(s, x2 + 40, bank=False, quotas={0: quota_word(2, 7, 5), 1: quota_word(2, 2, 1), 2: quota_word(2, 3, 1)})
    s.stream(x - 5, x3 + 60, range(3), flood_source(s))
    end = x3 + 90
    quiet_reads(s, end - 2)
    s.command("Q", end)


def case_thr_mode_change(s):
    modes = {0: mode_word(1), 1: mode_word(3, threshold=THRESHOLD), 2: mode_word(1)}
    x = configure(s, 0, modes=modes, weights=showers.load_weights())
    x2 = configure(s, x + 30, bank=False, modes={0: mode_word(3, threshold=THRESHOLD), 1: mode_word(1)})
    x3 = configure(s, x2 + 30, bank=False, modes={0: mode_word(1), 1: mode_word(3, threshold=THRESHOLD)})
    patterns = [row_pattern((15, 16, 16)), row_pattern((2, 1, 0)), 0]
    source = batch_source(s, 32)
    pattern = threshold_source(s, patterns)
    s.stream(x - 5, x3 + 40, range(3), lambda k, m: pattern(k, m) if k % 3 else source(k, m))
    end = x3 + 60
    quiet_reads(s, end - 2)
    s.command("Q", end)


def latency_change_case(old, new):
    def case(s):
        modes = {0: mode_word(1), 1: mode_word(2, count=4), 2: mode_word(3, threshold=THRESHOLD)}
        x = configure(s, 0, modes=modes, latency=old, weights=showers.load_weights())
        # Clear only after X + 8, because discards from the reset latency of 8 may be counted until then.
        s.at(x + 10, 1)
        s.write(CTRL, 1 << 8)
        x2 = configure(s, x + 30, bank=False, latency=new)
        patterns = [row_pattern((3, 2, 0)), row_pattern((15, 16, 16)), 0]
        source = batch_source(s, 32)
        pattern = threshold_source(s, patterns)
        s.stream(x - 5, x2 + 40, range(3), lambda k, m: pattern(k, m) if m == 2 else source(k, m))
        end = x2 + 40 + new + 10
        s.at(end - 2, 2)
        s.read(COUNTER["FIXED_DISCARD"])
        s.read(0x06C)
        s.read(COUNTER["WATCHDOG"])
        quiet_reads(s, end - 1)
        s.command("Q", end)
    return case


def case_back_to_back_swaps(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    k = x
    for latency in (6, 12, 7, 16, 6):
        s.at(k + 1, 1)
        s.write(G_LATENCY, latency)
        s.write(page(1, 0x00), mode_word(2, count=1 + latency % 4))
        k = s.swap(k + 3, 2, 1) + latency
        s.at(k - 1, 4)
        s.read(SWAP_STATUS, 0x3)
    s.stream(x - 5, k + 20, range(3), batch_source(s, 32))
    s.command("Q", k + 30)


def case_refused_swaps(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.refusing = True
    bad = [
        (1, {0: mode_word(2, count=12), 1: mode_word(1), 2: mode_word(1)}, {}, 8),
        (2, {0: mode_word(2, count=7), 1: mode_word(2, count=7), 2: mode_word(3)}, {2: quota_word(0, 6, 1)}, 8),
        (3, {0: mode_word(1), 1: mode_word(1), 2: mode_word(3)}, {2: quota_word(2, 1, 1)}, 8),
        (4, {0: mode_word(1), 1: mode_word(1), 2: mode_word(3)}, {2: quota_word(2, 6, 0)}, 8),
        (5, {0: mode_word(2, count=13), 1: mode_word(0), 2: mode_word(0)}, {}, 8),
        (5, {0: mode_word(2, count=0), 1: mode_word(1), 2: mode_word(1)}, {}, 8),
        (6, {0: mode_word(1, delay=7), 1: mode_word(1), 2: mode_word(1)}, {}, 8),
        (7, encoder_modes(s), {}, 5),
        (7, encoder_modes(s), {}, 17),
    ]
    k = x + 10
    for code, modes, quotas, latency in bad:
        s.at(k, 1)
        for m, word in modes.items():
            s.write(page(m, 0x00), word)
        for m in range(3):
            s.write(page(m, 0x04), quotas.get(m, quota_word()))
        s.write(G_LATENCY, latency)
        land = s.swap(k + 2, 3, 1)
        s.at(land + 1, 3)
        s.read(SWAP_STATUS)
        s.read(COUNTER["SWAP_REFUSED"])
        s.read(0x060)
        k = land + 4
    s.at(k, 1)
    for m in range(3):
        s.write(page(m, 0x00), mode_word(1))
        s.write(page(m, 0x04), quota_word())
    s.write(G_LATENCY, 8)
    s.write(IRQ_ENABLE, 0x8)
    land = s.swap(k + 2, 3, 1)
    s.at(land + 1, 3)
    s.read(SWAP_STATUS)
    s.read(IRQ_STATUS, 0x1F)
    s.irq(land + 2)
    s.stream(x - 5, land + 20, range(3), batch_source(s, 32))
    s.command("Q", land + 30)


def case_swap_while_busy(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), latency=12)
    start = x + 14
    s.at(start - 1, 1)
    s.write(G_LATENCY, 9)
    land = s.swap(start, 0, 1)
    s.at(start, 4)
    s.write(SWAP_CMD, 1)
    s.read(SWAP_STATUS)
    s.at(land + 3, 2)
    s.write(SWAP_CMD, 2)
    s.read(SWAP_STATUS)
    s.at(land + 9, 2)
    s.read(SWAP_STATUS)
    s.write(SWAP_CMD, 0)
    s.read(SWAP_STATUS)
    s.stream(x - 5, land + 30, range(3), batch_source(s, 32))
    s.command("Q", land + 40)


def topn_modes(count):
    """Top-N on module 0 beside encoder and threshold modules, as far as seven lanes allow."""
    width = vm.topn_width(count)
    other = {1: mode_word(1) if width <= 4 else mode_word(0),
             2: mode_word(3, threshold=THRESHOLD) if width <= 2 else mode_word(0)}
    other[0] = mode_word(2, count=count)
    return other


def case_topn(s):
    x = configure(s, 0, modes=topn_modes(1), weights=showers.load_weights())
    source = batch_source(s, 64)
    ties = [[20] * 48, [HIGH if i % 5 == 0 else 20 for i in range(48)], [127] * 48]
    patterns = [row_pattern((3, 2, 0)), 0]
    k = x
    for count in range(2, 13):
        k = configure(s, k + 12, bank=False, modes=topn_modes(count))
    k += 14

    def pick(c, m):
        if m == 2:
            return pattern_codes(patterns[c % 2])
        return ties[c % 3] if c % 4 == 0 else source(c, m)
    s.stream(x - 5, k + 10, range(3), pick)
    s.command("Q", k + 20)


def case_registers(s):
    n = s.n_modules
    s.at(0, 1)
    for addr in (0x000, 0x004, CTRL, SWAP_CMD, SWAP_STATUS, STATUS, IRQ_STATUS, IRQ_ENABLE, WERR_INFO,
                 G_LATENCY, G_BCR, G_LINK, 0x060, 0x064, 0x068, 0x06C):
        s.read(addr)
    for name in vm.GLOBAL_COUNTERS:
        s.read(COUNTER[name], 0 if name == "SEU" else FULL)
    for m in range(3):
        for offset in [0x00, 0x04, 0x80, 0x84, 0x88, 0xF0, 0xF4, 0xF8, 0xFC] + [0x40 + 4 * w for w in range(12)]:
            s.read(page(m, offset), 0 if offset == 0xF0 else FULL)
        s.read(page(m, 0xC0 + 4 * (m + 2)))
    for addr in (0x024, 0x03C, 0x04C, 0x070, 0x0A4, 0x0FC, 0x108, 0x170, 0x18C, 0x1BC, 0xC00, 0xFFC,
                 0x400 + 4 * 163, 0x7FC, 0x800 + 4 * 163):
        s.read(addr)
        s.write(addr, 0x12345678)

    # read-only and write-only behaviour
    for addr in (0x000, 0x004, SWAP_STATUS, STATUS, WERR_INFO, 0x060, 0x06C, COUNTER["WATCHDOG"],
                 page(0, 0x80), page(0, 0x88), page(0, 0xC0), page(0, 0xF4), 0x800):
        s.write(addr, 0xFFFFFFFF)
    s.write(CTRL, 0xFFFFFEF8)
    s.read(CTRL)
    s.read(SWAP_CMD)

    # write and read back
    for addr, value in ((IRQ_ENABLE, 0xFFFFFFFF), (G_LATENCY, 0xFFFFFFEA), (G_BCR, 0xFFFFFFF5), (G_LINK, 0xFFFFF123),
                        (page(0, 0x00), 0xFFFFFFFF), (page(0, 0x04), 0xFFFFFFFF), (page(n - 1, 0x6C), 0xA5A55A5A),
                        (0x400, 0xDEADBEEF), (0x400 + 4 * 162, 0x12345678)):
        s.write(addr, value)
        s.read(addr)
    s.read(0x060)
    s.read(page(0, 0x80))
    s.read(0x800)
    s.write(IRQ_ENABLE, 0)
    s.write(IRQ_STATUS, 0xFFFFFFFF)
    s.read(IRQ_STATUS, 0xFFFFFFEF)
    s.command("Q", 30)


def case_tmr_upsets(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 2, 1)
    s.write(CTRL, 1 << 8)
    s.read(COUNTER["SCRUB_FIX"])
    length = 2100
    first = x + 4
    flipped = {}
    flips = 0
    for j in range(length):
        k = first + j
        s.command("U", k, int(s.rng.integers(1, 9)))
        if j % 64 == 10:
            while True:
                word = int(s.rng.integers(0, vm.BANK_WORDS))
                bit = int(s.rng.integers(0, 39))
                phase = int(s.rng.integers(1, 9))
                t = CYCLES * k + phase
                if t - flipped.get(word, -10 ** 6) > 2 * 1304 and scrub_clear(1, word, t):
                    break
            flipped[word] = t
            s.command("V", k, phase, 1, word, bit)
            flips += 1
    s.stream(x - 5, first + length + 5, range(3), batch_source(s, 128))
    end = first + length + 170
    s.at(end - 3, 2)
    reads = [s.read(COUNTER["SEU"], 0)] + [s.read(page(m, 0xF0), 0) for m in range(3)]
    s.seu_sum(reads)
    s.read(COUNTER["SCRUB_FIX"])
    s.read(COUNTER["WERR_CORR"])
    s.read(COUNTER["WERR_UNCORR"])
    s.command("Q", end)
    s.flips = flips


def scrub_clear(bank, word, t, margin=8):
    position = bank * vm.BANK_WORDS + word
    origin = -vm.RESET_LEAD + vm.SCRUB_STEP - 1
    period = vm.SCRUB_STEP * vm.SCRUB_VISITS
    offset = (t - origin - vm.SCRUB_STEP * position) % period
    return margin <= offset <= period - margin


def scrub_visit(bank, word, t):
    """First cycle at or after t in which the model's scrubber reads the word."""
    origin = -vm.RESET_LEAD + vm.SCRUB_STEP - 1 + vm.SCRUB_STEP * (bank * vm.BANK_WORDS + word)
    period = vm.SCRUB_STEP * vm.SCRUB_VISITS
    return t + (origin - t) % period


def scrub_writeback(bank, word, t):
    """First cycle at or after t in which the scrubber writes the word back, in a case without a reset."""
    first = -vm.RESET_LEAD + vm.SCRUB_STEP * (bank * vm.BANK_WORDS + word) + 2
    period = vm.SCRUB_STEP * vm.SCRUB_VISITS
    return t + (first - t) % period


def case_double_bit(s):
    topn = {m: mode_word(2, count=4) for m in range(3)}
    x = configure(s, 0, modes=topn, weights=showers.load_weights())
    s.at(x + 2, 1)
    s.write(IRQ_ENABLE, 0x4)
    k = x + 6
    t = CYCLES * k + 4
    while not scrub_clear(1, 100, t, 16):
        t += CYCLES
    k = t // CYCLES
    s.command("V", k, 4, 1, 100, 3)
    s.command("V", k, 4, 1, 100, 17)
    x2 = configure(s, k + 2, bank=False, modes=encoder_modes(s))
    x3 = configure(s, x2 + 20, bank=False, modes=topn)
    s.stream(x - 5, x3 + 20, range(3), batch_source(s, 32))
    end = x3 + 30
    s.at(end - 2, 2)
    s.read(COUNTER["WERR_UNCORR"])
    s.read(WERR_INFO)
    s.read(IRQ_STATUS, 0x4)
    s.irq(end - 3)
    s.read(0x800 + 4 * 99)
    s.write(IRQ_STATUS, 0x4)
    s.read(WERR_INFO)
    s.command("Q", end)


def case_scrub_double(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 2, 1)
    s.write(IRQ_ENABLE, 0x4)
    s.read(COUNTER["SCRUB_FIX"])
    s.read(WERR_INFO)

    # bank 0 is the shadow bank from X on, so only the scrubber reads the broken word
    start = CYCLES * (x + 4) + 4
    word = min(range(vm.BANK_WORDS), key=lambda w: scrub_visit(0, w, start + 10 * CYCLES))
    visit = scrub_visit(0, word, start + 10 * CYCLES)
    k = start // CYCLES
    if not scrub_clear(0, word, start, 16):
        raise ValueError("flip of bank 0 word %d meets a scrub visit" % word)
    s.command("V", k, 4, 0, word, 9)
    s.command("V", k, 4, 0, word, 35)
    s.at(k + 2, 2)
    s.read(IRQ_STATUS, 0x4)
    s.read(WERR_INFO)
    s.irq(k + 3)

    # first visit sets WERR, and the word keeps its error for the next pass
    found = visit // CYCLES + 3
    s.irq(found)
    s.at(found, 2)
    s.read(IRQ_STATUS, 0x4)
    s.read(WERR_INFO)
    s.read(COUNTER["SCRUB_FIX"])
    s.read(COUNTER["WERR_UNCORR"])
    s.write(IRQ_STATUS, 0x4)
    s.read(IRQ_STATUS, 0x4)
    s.read(WERR_INFO)
    s.irq(found + 2)

    again = scrub_visit(0, word, visit + 1) // CYCLES + 3
    s.stream(x - 5, again + 2, range(s.n_modules), batch_source(s, 64))
    s.at(again, 2)
    s.read(IRQ_STATUS, 0x4)
    s.read(WERR_INFO)
    s.read(COUNTER["SCRUB_FIX"])
    s.read(COUNTER["SCRUB_PASS"])
    s.read(COUNTER["WERR_UNCORR"])
    s.irq(again + 1)
    s.command("Q", again + 12)


def case_scrub_fix_clear(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 2, 1)
    s.read(COUNTER["SCRUB_FIX"])

    # CLEAR AROUND A WRITEBACK
    # One flipped word of the shadow bank per round, with the CTRL.CLEAR
    # access cycle one before, at and one after the writeback that fixes it.
    leads = (-1, 0, 1)
    rounds = []
    t = CYCLES * (x + 4) + 4
    for lead in leads:
        word = min(range(vm.BANK_WORDS), key=lambda w: scrub_writeback(0, w, t + 4 * CYCLES))
        writeback = scrub_writeback(0, word, t + 4 * CYCLES)
        if not scrub_clear(0, word, t, 16):
            raise ValueError("flip of bank 0 word %d meets a scrub visit" % word)
        s.command("V", t // CYCLES, t % CYCLES, 0, word, 11)
        setup = writeback + lead - 1
        if s.cursor > setup:
            raise ValueError("CTRL.CLEAR set up in cycle %d meets earlier APB traffic" % setup)
        s.cursor = setup
        clear = s.write(CTRL, 1 << 8)
        s.cursor = writeback + 4
        rounds.append((clear, setup, s.read(COUNTER["SCRUB_FIX"]), int(lead < 0)))
        t = writeback + 4 * CYCLES

    # The next pass finds every word fixed and counts nothing.
    again = scrub_writeback(0, word, writeback + 1) // CYCLES + 3
    s.at(again, 2)
    s.read(COUNTER["SCRUB_FIX"])
    s.read(COUNTER["WERR_CORR"])
    s.stream(x - 5, again + 2, range(s.n_modules), batch_source(s, 64))
    s.command("Q", again + 6)

    def check(model, expect):
        ends = apb_ends(expect)
        for clear, setup, read, wanted in rounds:
            if ends[clear] != setup + 1:
                raise ValueError("CTRL.CLEAR %d completes in cycle %d, not %d" % (clear, ends[clear], setup + 1))
            if apb_result(expect, read) != wanted:
                raise ValueError("SCRUB_FIX reads %d after CTRL.CLEAR %d, not %d" % (
                    apb_result(expect, read), clear, wanted))
        return "%d clears around a scrub writeback, SCRUB_FIX %s" % (
            len(rounds), [wanted for _, _, _, wanted in rounds])
    s.require(check)


def case_fixed_latency_100k(s):
    modes = {0: mode_word(1), 1: mode_word(2, count=4), 2: mode_word(3, threshold=60)}
    x = configure(s, 0, modes=modes, weights=showers.load_weights(), quotas={2: quota_word(2, 2, 1)})
    length = 100000
    source = batch_source(s, 4096)
    realign, loss, bcr = x + 30000, x + 60000, x + 45000
    s.bcr(bcr, 5, 0)
    s.at(realign, 4)
    s.write(CTRL, 1 << 1)
    for k in range(x - 5, x + length):
        for m in range(3):
            if m == 2 and loss <= k < loss + 40:
                continue
            if m == 1 and realign <= k < realign + 2:
                continue
            s.frame(k, 1 if not (m == 1 and k >= realign) else 5, m, source(k, m))
    end = x + length + 20
    quiet_reads(s, end - 2)
    s.command("Q", end)


def case_strobe_errors(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 32)
    s.stream(x - 5, x + 20, range(3), source)
    for k, phase in ((x + 5, 4), (x + 6, 4), (x + 9, 2), (x + 12, 7)):
        s.command("S", k, phase)
    relock = x + 22
    for k in range(relock, relock + 3):
        s.command("S", k, 5)
        if k > relock:
            s.command("N", k)
    back = relock + 12
    for k in range(relock + 3, back - 2):
        s.command("S", k, 5)
        s.command("N", k)
    s.segments.append((back + 1, back + 2))
    s.stream(back + 1, back + 30, range(3), source)
    s.at(back + 28, 2)
    s.read(COUNTER["STROBE_ERR"])
    s.read(IRQ_STATUS, 0x2)
    s.command("Q", back + 32)


# RESET, STROBE AND BCR TIMING
STATUS_TIMER = 0x1007  # running and locked; the masked bits follow the pipeline within a crossing


def reset_reads(scenario, k, p):
    """Register accesses whose first setup phase is at crossing k phase p."""
    scenario.cursor = CYCLES * k + p
    scenario.read(0x000)
    scenario.read(STATUS, STATUS_TIMER)
    scenario.write(IRQ_ENABLE, 0x2)
    scenario.read(IRQ_ENABLE)
    scenario.read(G_LATENCY)


def quiet_around(resets):
    """Skip frames whose words would meet a reset or the crossing after it."""
    def skip(k, m):
        return any(first - 1 <= k <= last + 1 for first, last in resets)
    return skip


def case_first_strobe(s):
    source = batch_source(s, 64)

    # The first strobe on the pin is in the last cycle of crossing -1. The
    # read set up in that cycle sees the timer stopped, and the next one,
    # set up in crossing 0 phase 1, sees it running.
    s.at(-1, 8)
    s.read(STATUS, STATUS_TIMER)
    s.read(STATUS, STATUS_TIMER)
    x = configure(s, 1, modes=encoder_modes(s), weights=showers.load_weights())

    # RESET ENDING ON THE STROBE
    # i_rst_n rises in phase 8, so the strobe in that cycle is taken.
    a = x + 12
    s.reset(a, 4, 13)
    reset_reads(s, a + 1, 8)

    # STROBE IN THE LAST RESET CYCLE
    # The access phase of the first read is in the cycle of the strobe that
    # ends crossing b + 2, and a BCR in the last reset cycle is ignored.
    b = a + 20
    s.reset(b, 4, 14)
    s.command("B", b + 1, 8)
    reset_reads(s, b + 2, 0)
    s.at(b + 2, 7)
    s.read(STATUS, STATUS_TIMER)

    # STROBES NEXT TO A RESET OFF THE GRID
    # i_rst_n rises in phase 3, a strobe in phase 2 is ignored and the one in
    # phase 3 starts crossing 0 in phase 4. The regular strobes are then
    # three wrong strobes, and the third relocks the timer onto the grid.
    c = b + 20
    s.reset(c, 4, 8)
    s.command("S", c + 1, 2)
    s.command("S", c + 1, 3)
    reset_reads(s, c + 1, 3)
    s.segments.append((c + 5, 4))

    end = c + 40
    resets = [(a, a + 2), (b, b + 2), (c, c + 4)]
    s.stream(x - 5, end - 6, range(s.n_modules), source, skip=quiet_around(resets))
    s.at(end - 3, 2)
    s.read(COUNTER["STROBE_ERR"])
    s.read(IRQ_STATUS, 0x2)
    require_bx_match(s)
    s.command("Q", end)


def case_relock(s):
    modes = {0: mode_word(1), 1: mode_word(2, count=2), 2: mode_word(3, threshold=THRESHOLD)}
    x = configure(s, 0, modes=modes, quotas={2: quota_word(2, 3, 1)}, weights=showers.load_weights())
    source = batch_source(s, 64)
    patterns = [row_pattern((2, 1, 0)), row_pattern((1, 0, 0)), 0, row_pattern((3, 2, 1))]
    pattern = threshold_source(s, patterns)

    # The strobe moves to phase 3 for good. The design relocks at the third
    # strobe, so its boundaries fall in phase 4 of the testbench crossings.
    j = x + 30
    end = j + 40
    move_strobe(s, j, 3, end - j)
    s.segments.append((j + 3, j + 4))
    s.stream(x - 5, end - 6, range(3), lambda k, m: pattern(k, m) if m == 2 else source(k, m))
    s.at(end - 3, 2)
    s.read(COUNTER["STROBE_ERR"])
    counter_reads(s, names=("CRC_ERR", "TRUNC"))
    require_bx_match(s)
    s.command("Q", end)


def case_bcr_strobe(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)

    # A BCR one cycle before the strobe on the pins belongs to the crossing
    # that the strobe ends, one in the cycle of the strobe or one cycle after
    # it to the next crossing.
    k = x + 20
    for offset in (-1, 0, 1):
        s.bcr(k - 1 + (offset + 8) // CYCLES, (offset + 8) % CYCLES, 0)
        k += 15
    s.stream(x - 5, k + 10, range(s.n_modules), source)
    end = k + 15
    quiet_reads(s, end - 2, names=("BX_MISMATCH",))
    s.command("Q", end)


def case_apb_after_reset(s):
    # APB access right after the reset at the start of the case
    reset_reads(s, -1, 0)
    x = configure(s, 1, modes=encoder_modes(s), weights=showers.load_weights(), latency=10)
    source = batch_source(s, 64)

    # MID-TRAFFIC RESET
    # An access phase in the first reset cycle completes with the data from
    # before the reset, and the write in the same position is lost.
    a = x + 15
    s.at(a, 1)
    s.write(CTRL, 1 << 8)
    s.cursor = CYCLES * a + 5
    s.read(G_LATENCY)
    s.reset(a, 6, 20)
    h = CYCLES * a + 6 + 20
    reset_reads(s, h // CYCLES, h % CYCLES)

    # ONE-CYCLE RESET
    b = a + 25
    s.at(b, 0)
    s.write(G_LATENCY, 12)
    s.cursor = CYCLES * b + 3
    s.write(IRQ_ENABLE, 0x1F)
    s.reset(b, 4, 1)
    reset_reads(s, b, 5)

    # RESET WHILE THE TIMER IS STOPPED
    # A single cycle with i_rst_n high separates two resets. The read set up
    # in it has its access phase in the first cycle of the second reset.
    c = b + 20
    s.reset(c, 2, 5)
    s.at(c, 7)
    s.read(0x000)
    s.reset(c, 8, 3)
    reset_reads(s, c + 1, 2)

    # SETUP PHASES WITH i_rst_n LOW
    # An access set up in a reset cycle is not decoded. The testbench holds
    # it into the first cycle with i_rst_n high, and it completes in the
    # second with PSLVERR, zero data and no effect. The setup phases fall in
    # a held reset cycle, the last one, the only one of a one-cycle reset
    # and the first one of a longer reset.
    d = c + 20
    held = [(d, 1, 6, 2, (G_LATENCY, 12)), (d + 12, 1, 4, 3, (0x000, None)), (d + 24, 3, 1, 0, (G_BCR, 5)),
            (d + 36, 2, 5, 0, (0x000, None))]
    for k, p, length, offset, (addr, data) in held:
        s.reset(k, p, length)
        s.cursor = CYCLES * k + p + offset
        if data is None:
            s.read(addr)
        else:
            s.write(addr, data)
        s.cursor = CYCLES * k + p + length + 2
        s.read(addr)
        s.read(G_LATENCY)
        s.read(G_BCR)

    end = d + 60
    resets = [(a, a + 3), (b, b), (c, c + 1)] + [(k, k + 1) for k, _, _, _, _ in held]
    s.stream(x - 5, end - 6, range(s.n_modules), source, skip=quiet_around(resets))
    s.at(end - 3, 2)
    s.read(COUNTER["STROBE_ERR"])
    counter_reads(s, names=("BX_MISMATCH", "CRC_ERR"), globals_=())
    s.command("Q", end)


def require_bx_match(scenario):
    """The last module reads of BX_MISMATCH must be zero, so every stored frame carried the expected BX."""
    reads = [scenario.read(page(m, MODULE_COUNTER["BX_MISMATCH"])) for m in range(scenario.n_modules)]

    def check(model, expect):
        if any(apb_result(expect, index) for index in reads):
            raise ValueError("frames carry a BX that the model does not expect")
        return "no BX mismatch"
    scenario.require(check)


def move_strobe(scenario, k, phase, strobes):
    """Drive the strobe in the given phase instead of phase 8 from crossing k for a number of strobes."""
    for i in range(strobes):
        scenario.command("S", k + i, phase)
        scenario.command("N", k + i + 1)


def case_relock_threshold(s):
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(3, threshold=THRESHOLD), 2: mode_word(1)}
    quotas = {0: quota_word(2, 4, 1), 1: quota_word(2, 4, 2)}
    x = configure(s, 0, modes=modes, quotas=quotas, weights=showers.load_weights())
    patterns = [row_pattern((15, 16, 16)), row_pattern((7, 9, 1)), row_pattern((3, 2, 0)), row_pattern((16, 6, 0)),
                0, row_pattern((5, 0, 0))]
    source = batch_source(s, 64)
    pattern = threshold_source(s, patterns)

    # SHORT MOVE
    # Three strobes in phase 3 relock the timer to phase 4, and the three
    # regular strobes that follow relock it back to phase 0, one crossing
    # later than before.
    j = x + 30
    move_strobe(s, j, 3, 3)
    s.segments.append((j + 3, s.dut_crossing(j + 2) + 2))

    # LONG MOVE
    # Fifteen strobes in phase 5 keep the timer in phase 6 long enough for
    # the queues to fill again before the second pair of flushes.
    e = j + 40
    dut = s.dut_crossing(e + 2)
    move_strobe(s, e, 5, 15)
    s.segments.append((e + 3, dut + 2))

    end = e + 60
    s.stream(x - 5, end - 20, range(3), lambda k, m: source(k, m) if m == 2 else pattern(k, m))
    s.at(end - 3, 2)
    s.read(COUNTER["STROBE_ERR"])
    trunc = [s.read(page(m, MODULE_COUNTER["TRUNC"])) for m in range(2)]
    s.read(page(2, MODULE_COUNTER["CRC_ERR"]))
    require_bx_match(s)
    s.command("Q", end)

    def check(model, expect):
        relocks = [line for line in expect if line.startswith("R ")]
        flushed = [k for k, (_, flags) in pool_headers(expect, s.n_modules).items()
                   if any(flags) and any(int(line.split()[1]) == k - 1 for line in relocks)]
        return "%d relocks, truncation counts %s, %d crossings after a relock with truncated flags" % (
            len(relocks), [apb_result(expect, index) for index in trunc], len(flushed))
    s.require(check)


# EXPECTATION HELPERS
def pool_headers(expect, n_modules):
    """Crossing to (pool words, truncated flags) per module, from the expected crossing headers."""
    headers = {}
    for line in expect:
        if line.startswith("L "):
            fields = line.split()
            header = int(fields[2], 16)
            groups = [header >> (12 - 6 * m) for m in range(n_modules)]
            headers[int(fields[1])] = ([group >> 3 & 7 for group in groups], [group & 1 for group in groups])
    return headers


def expected_records(expect):
    """T lines as (crossing, module, bx, n, age, cut)."""
    records = []
    for line in expect:
        if line.startswith("T "):
            fields = line.split()
            records.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4]), int(fields[6]),
                            int(fields[7])))
    return records


def apb_result(expect, index):
    for line in expect:
        fields = line.split()
        if fields[0] == "A" and int(fields[1]) == index:
            return int(fields[2], 16)
    raise ValueError("no expectation for APB operation %d" % index)


def apb_ends(expect):
    """Completion cycle of every APB operation, from the E lines."""
    ends = {}
    for line in expect:
        fields = line.split()
        if fields[0] == "E":
            ends[int(fields[1])] = CYCLES * int(fields[2]) + int(fields[3])
    return ends


# REVIEW CASES
def case_review_quiet_to_threshold(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), latency=16)
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(2, count=4), 2: mode_word(0)}
    x2 = configure(s, x + 20, bank=False, modes=modes, quotas={0: quota_word(2, 4, 1)})
    patterns = [row_pattern((1, 0, 0)), row_pattern((2, 1, 0)), 0, row_pattern((0, 1, 1)), row_pattern((1, 0, 0))]
    source = batch_source(s, 32)
    pattern = threshold_source(s, patterns)
    s.stream(x - 5, x2 + 60, range(3), lambda k, m: pattern(k, m) if m == 0 else source(k, m))
    end = x2 + 60 + 16 + 10
    s.at(end - 2, 2)
    trunc = s.read(page(0, MODULE_COUNTER["TRUNC"]))
    counter_reads(s, names=("CRC_ERR", "BX_MISMATCH"))
    s.command("Q", end)

    # BX equals the crossing number here, so it names the input crossing of a record
    def check(model, expect):
        headers = pool_headers(expect, s.n_modules)
        first = min(k for k, (words, _) in headers.items() if words[0])
        records = [r for r in expected_records(expect) if r[1] == 0]
        if first != x2 + 16:
            raise ValueError("module 0 first sends pool words in crossing %d, not X + 16 = %d" % (first, x2 + 16))
        if apb_result(expect, trunc) or any(flags[0] for _, flags in headers.values()):
            raise ValueError("module 0 truncates")
        backlog = len([r for r in records if x2 <= r[2] < first - 3])
        return "module 0 first sends in X + 16 with %d records of X to X + 12 waiting, %d records in all" % (
            backlog, len(records))
    s.require(check)


def case_review_deadline_order(s):
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(1), 2: mode_word(1)}
    x = configure(s, 0, modes=modes, quotas={0: quota_word(2, 2, 1)}, latency=16, weights=showers.load_weights())
    x2 = configure(s, x + 30, bank=False, latency=6)
    full = (1 << 48) - 1
    source = batch_source(s, 32)

    # Module 0 starts once its output side is in threshold mode at x + 16, so its queue starts empty.
    # BX equals the crossing number here, so it names the input crossing of a record.
    def pick(k, m):
        if m:
            return source(k, m)
        return pattern_codes(full if x2 - 1 <= k + 1 <= x2 + 11 else 0)
    s.stream(x - 5, x2 + 30, range(3), pick, skip=lambda k, m: m == 0 and k < x + 14)
    end = x2 + 50
    s.at(end - 2, 2)
    trunc = s.read(page(0, MODULE_COUNTER["TRUNC"]))
    s.read(COUNTER["WATCHDOG"])
    s.read(COUNTER["FIXED_DISCARD"])
    counter_reads(s, names=("CRC_ERR", "BX_MISMATCH"), globals_=())
    s.command("Q", end)

    def check(model, expect):
        headers = pool_headers(expect, s.n_modules)
        records = [r for r in expected_records(expect) if r[1] == 0]
        live = [r for r in records if r[2] == x2 - 1]
        if not live or live[0][3] != 48:
            raise ValueError("the record of input crossing X - 1 is not sent whole")
        done = live[0][0]
        early = [k for k, (_, flags) in headers.items() if flags[0] and k <= done]
        late = [r for r in records if r[2] >= x2 and r[0] > r[2] + 6 + 4]
        if not early or late:
            raise ValueError("no truncation while the live record is sent, or a record sent late")
        return "live record of X - 1 ends in crossing %d, %d flags before it, %d truncations" % (
            done, len(early), apb_result(expect, trunc))
    s.require(check)


DRR_QUANTA = (3, 1, 1)


def case_review_drr_shares(s):
    # pool 7 less guarantees 6 leaves R = 1 for deficit round robin, below the quanta sum of 5
    modes = {m: mode_word(3, threshold=0) for m in range(3)}
    quotas = {m: quota_word(2, 7, q) for m, q in enumerate(DRR_QUANTA)}
    x = configure(s, 0, modes=modes, quotas=quotas, latency=16)
    s.stream(x - 5, x + 120, range(3), batch_source(s, 32, share_random=0.0))
    end = x + 140
    quiet_reads(s, end - 2, names=("CRC_ERR", "BX_MISMATCH"))
    s.command("Q", end)

    def check(model, expect):
        headers = pool_headers(expect, s.n_modules)
        window = range(x + 20, x + 20 + 20 * sum(DRR_QUANTA))
        extra = [sum(headers[k][0][m] - 2 for k in window) for m in range(3)]
        rounds = len(window) // sum(DRR_QUANTA)
        if extra != [q * rounds for q in DRR_QUANTA]:
            raise ValueError("words beyond the guarantees over %d crossings are %s, not %s" % (
                len(window), extra, [q * rounds for q in DRR_QUANTA]))
        return "words beyond the guarantees over %d crossings: %d %d %d" % ((len(window),) + tuple(extra))
    s.require(check)


def case_review_bcr_threshold_bx(s):
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(2, count=2), 2: mode_word(3, threshold=THRESHOLD)}
    quotas = {0: quota_word(2, 4, 1), 2: quota_word(2, 4, 1)}
    x = configure(s, 0, modes=modes, quotas=quotas, latency=8, weights=showers.load_weights(), extra=[(G_BCR, 2)])

    # BX runs to 499 from crossing 0, and a BCR in crossing 497 with a delay of 2 zeroes crossing 500
    s.bcr(497, 4, 2)
    patterns = [row_pattern((1, 0, 0)), 0, row_pattern((1, 1, 0)), 0, row_pattern((0, 0, 1))]
    source = batch_source(s, 32)
    pattern = threshold_source(s, patterns)
    s.stream(470, 530, range(3), lambda k, m: source(k, m) if m == 1 else pattern(k, m))
    end = 550
    quiet_reads(s, end - 2, names=("CRC_ERR", "TRUNC", "BX_MISMATCH"))
    s.command("Q", end)

    def check(model, expect):
        records = expected_records(expect)
        around = [r for r in records if r[2] in (498, 499, 0, 1)]
        after = [r for r in around if r[2] in (498, 499) and r[0] >= 500]
        if len(around) != 8 or not after:
            raise ValueError("records around the BCR: %s" % around)
        return "%d records of BX 498 to 1, %d of them sent after BX wrapped" % (len(around), len(after))
    s.require(check)


# TIMER CHANGE REVIEW CASES
def relock_for_good(s, moves, end):
    """Move the strobe pin to a new phase for good at each (crossing, phase); returns the relock boundary cycles."""
    grid, relocks = 0, []
    for i, (k, phase) in enumerate(moves):
        last = moves[i + 1][0] if i + 1 < len(moves) else end
        move_strobe(s, k, phase, last - k)
        s.segments.append((k + 3, s.dut_crossing(k + 2) + (2 if phase + 1 > grid else 1)))
        grid = phase + 1
        relocks.append(CYCLES * (k + 2) + phase + 1)
    return relocks


def swap_cmd_at(s, setup, bits):
    if s.cursor > setup:
        raise ValueError("APB traffic still runs at the SWAP_CMD setup cycle %d" % setup)
    s.cursor = setup
    return s.write(SWAP_CMD, bits)


def bias_writes(s, seed):
    words = vm.pack_weights(**other_weights(seed))
    for w in range(154, 163):
        s.write(0x400 + 4 * w, words[w])


def zero_reads(s, addresses):
    """Reads that the case requires the model to return as zero."""
    reads = [s.read(addr) for addr in addresses]

    def check(model, expect):
        values = [apb_result(expect, index) for index in reads]
        if any(values):
            raise ValueError("reads of %s return %s" % (["%03x" % a for a in addresses], values))
        return "%d reads are zero" % len(reads)
    s.require(check)


def header_of(expect, k):
    for line in expect:
        fields = line.split()
        if fields[0] == "L" and int(fields[1]) == k:
            return int(fields[2], 16)
    raise ValueError("no L line for crossing %d" % k)


def case_review_t3_swap_relock(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    moves = [(x + 45, 2), (x + 75, 4), (x + 105, 0)]
    end = x + 140
    relocks = relock_for_good(s, moves, end)

    # The SWAP_CMD access cycle is one, two and three cycles before the
    # relock boundary, so X is the boundary after it twice and the relock
    # boundary itself once.
    stages = [
        (1, {1: mode_word(2, count=3)}, None),
        (2, {1: mode_word(1), 2: mode_word(2, count=4)}, 2),
        (3, {0: mode_word(1, cal_shift=6)}, 3),
    ]
    for (k, _), relock, (lead, modes, seed) in zip(moves, relocks, stages):
        s.at(k - (38 if seed is None else 14), 1)
        if seed is None:
            s.load_weights(vm.pack_weights(**other_weights(1)))
        else:
            bias_writes(s, seed)
        for m, word in modes.items():
            s.write(page(m, 0x00), word)
        swap_cmd_at(s, relock - lead - 1, 3)
        s.read(SWAP_STATUS, 0x3)
        s.read(page(1, 0x80))
        s.read(page(2, 0x80))
        s.at(k + 4, 4)
        s.read(SWAP_STATUS, 0xF)
        s.read(page(0, 0x80))
        s.read(page(1, 0x80))
    s.stream(x - 5, end - 6, range(3), batch_source(s, 64))
    require_bx_match(s)
    s.command("Q", end)

    expected = [s.dut_crossing(k + 3) - (lead == 3) for (k, _), (lead, _, _) in zip(moves, stages)]

    def check(model, expect):
        landed = [crossing for crossing, _ in model.swap_log[1:]]
        if landed != expected:
            raise ValueError("swaps land on crossings %s, not %s" % (landed, expected))
        return "swaps land on crossings %s, relock boundaries at cycles %s" % (landed, relocks)
    s.require(check)


def case_review_t4_bcr_stopped(s):
    latency = 8
    a, b, end = 40, 80, 120
    s.bcr(-1, 8, 0)  # with the first strobe

    # RESETS WITH A LATE FIRST STROBE
    # Three missing strobes keep the timer stopped for three crossings after
    # each reset, long enough for the aligners to lock before crossing 0.
    for start in (a, b):
        s.at(start - 3)
        zero_reads(s, [page(m, MODULE_COUNTER["BX_MISMATCH"]) for m in range(s.n_modules)])
        s.command("X", start, 1, 3)
        for k in range(start + 1, start + 4):
            s.command("N", k)
        s.segments.append((start + 4, 0))

    # STOPPED TIMER
    # BCRs in the first cycle with i_rst_n high, in the middle and in the
    # cycle before the first strobe are ignored, and the next reset has its
    # BCR with the first strobe.
    for k, p in ((a, 4), (a + 1, 5), (a + 3, 7)):
        s.command("B", k, p)
    s.bcr(b + 3, 8, 0)

    s.stream(-1, end - 6, range(s.n_modules), batch_source(s, 64), skip=lambda k, m: k in (a, b))
    require_bx_match(s)
    s.command("Q", end)

    # Crossing 1 + L carries the BX of input crossing 1 in its header.
    wanted = {1 + latency: 0, a + 5 + latency: 1, b + 5 + latency: 0}

    def check(model, expect):
        seen = {k: header_of(expect, k) >> 18 & 0xFFF for k in wanted}
        if seen != wanted:
            raise ValueError("header BX of input crossing 1 after each start: %s, not %s" % (seen, wanted))
        return "header BX of input crossing 1 after each start: %s" % list(seen.values())
    s.require(check)


T5_PINS = (1, 2, 4, 5, 7, 0)


def case_review_t5_trunc_edges(s):
    x = configure(s, 0, modes=threshold_modes(s), bank=False)
    pattern = threshold_source(s, [row_pattern((3, 2, 1)), row_pattern((1, 1, 0)), row_pattern((4, 0, 2))])

    # The first three frames lock the aligners. Each move relocks with its
    # third strobe pin in the given phase, and the regular strobes relock
    # back four crossings later. Frames arrive only in the three crossings
    # before a relock, so three records meet each flush alone: one queued,
    # one written in the crossing that the relock ends and one still in the
    # datapath.
    for k in range(x + 1, x + 4):
        for m in range(3):
            s.frame(k, 1, m, pattern(k, m))
    reads = []
    j = x + 14
    for phase in T5_PINS:
        move_strobe(s, j, phase, 3)
        s.segments.append((j + 3, s.dut_crossing(j + 2) + 2))
        for k in range(j - 1, j + 2):
            for m in range(3):
                s.frame(k, 1, m, pattern(k, m))
        s.at(j + 12, 2)
        reads.append([s.read(page(m, MODULE_COUNTER["TRUNC"])) for m in range(3)])
        j += 16
    end = j + 4
    require_bx_match(s)
    s.command("Q", end)

    # Record m of input crossing c is queued at the end of cycle P + 3m + 11,
    # and the relock boundary is P + 10 + pin phase.
    wanted = [[1 + (phase > 1 + 3 * m) for m in range(3)] for phase in T5_PINS]

    def check(model, expect):
        totals = [[apb_result(expect, index) for index in row] for row in reads]
        deltas = [[now - before for now, before in zip(row, [0, 0, 0] if i == 0 else totals[i - 1])]
                  for i, row in enumerate(totals)]
        if deltas != wanted:
            raise ValueError("truncations per relock %s, not %s" % (deltas, wanted))
        return "truncations per relock (pin phases %s): %s" % (list(T5_PINS), deltas)
    s.require(check)


def case_review_t6_frame_at_relock(s):
    latency = 8
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    j = x + 20
    end = j + 40
    relock = relock_for_good(s, [(j, 3)], end)[0]

    # Module 0 sends a frame whose sixth word arrives in the relock boundary
    # cycle and module 1 one whose sixth word arrives in the cycle before.
    source = batch_source(s, 64)
    for m, last in ((0, relock), (1, relock - 1)):
        k, p = divmod(last - 5, CYCLES)
        s.frame(k, p, m, source(k, m))
    s.stream(x - 5, end - 6, range(3), source, skip=lambda k, m: k == j + 2 and m < 2)
    require_bx_match(s)
    s.command("Q", end)

    due = j + 3 + latency

    def check(model, expect):
        header = header_of(expect, due)
        masked = [header >> (14 - 6 * m) & 1 for m in range(3)]
        if masked != [0, 1, 0]:
            raise ValueError("crossing %d masks modules %s" % (due, masked))
        return "fixed records of the input crossing after the relock leave in crossing %d, masked %s" % (due, masked)
    s.require(check)


def case_review_t7_discard_relock(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), latency=10)
    discards = []

    # The swap lands on the relock boundary, one crossing before it, and in
    # a run without a relock, each time with L going from 10 to 6 and then
    # back to 10 for the next run.
    j = x + 15
    for offset in (0, 1, None):
        s.at(j - 6, 1)
        s.write(G_LATENCY, 6)
        if offset is None:
            swap_cmd_at(s, CYCLES * (j + 1) + 1, 1)
        else:
            move_strobe(s, j, 4, 3)
            s.segments.append((j + 3, s.dut_crossing(j + 2) + 2))
            swap_cmd_at(s, CYCLES * (j + 2) + 1 if offset == 0 else CYCLES * (j + 1) + 2, 1)
        s.at(j + 16, 2)
        discards.append(s.read(COUNTER["FIXED_DISCARD"]))
        s.read(0x06C)
        configure(s, j + 17, bank=False, latency=10)
        j += 36
    s.stream(x - 5, j - 10, range(3), batch_source(s, 64))
    require_bx_match(s)
    s.command("Q", j)

    def check(model, expect):
        totals = [apb_result(expect, index) for index in discards]
        counts = [totals[0], totals[1] - totals[0], totals[2] - totals[1]]
        if counts != [0, 0, 4 * s.n_modules]:
            raise ValueError("FIXED_DISCARD counts %s" % counts)
        return "FIXED_DISCARD counts with the relock at X, at X + 1 and without a relock: %s" % counts
    s.require(check)


T1_LEADS = ((1, "bank"), (2, "settings"), (3, "status"), (4, "bank"))
T1_FIRST = {0: mode_word(1), 1: mode_word(2, count=3), 2: mode_word(3, threshold=THRESHOLD)}
T1_SECOND = {0: mode_word(2, count=2), 1: mode_word(1), 2: mode_word(3, threshold=THRESHOLD)}
T1_WORD = 100  # bank word written again after the second swap


def stopped_setup(s, first_high, order):
    """Load both banks and two sets of settings while the timer is stopped, swapping to the first; returns the swap."""
    s.cursor = first_high
    first, second = vm.pack_weights(**showers.load_weights()), vm.pack_weights(**other_weights(7))
    s.load_weights(first)
    for m, word in T1_FIRST.items():
        s.write(page(m, 0x00), word)
    s.write(page(2, 0x04), quota_word(2, 4, 1))
    s.write(G_LATENCY, 10)
    swap = s.write(SWAP_CMD, 3)
    access = s.cursor - 1

    # The first access after SWAP_CMD is the one that hung while the timer
    # was stopped. A settings write stalls until X, and a bank write until
    # X + 2. The status reads are set up in the cycle after the access cycle
    # and in X.
    if order == "status":
        s.read(SWAP_STATUS)
        s.read(SWAP_STATUS)
    if order == "settings":
        s.write(G_LATENCY, 6)
    s.write(0x400, second[0])
    s.cursor = max(s.cursor, access + 6)
    s.read(SWAP_STATUS)
    s.read(0x060)
    s.read(page(1, 0x80))
    s.read(0x800)
    s.read(0x800 + 4 * 154)
    s.read(0x400)
    for w in range(1, vm.BANK_WORDS):
        s.write(0x400 + 4 * w, second[w])
    for m, word in T1_SECOND.items():
        s.write(page(m, 0x00), word)
    s.write(page(2, 0x04), quota_word(2, 3, 1))
    s.write(G_LATENCY, 6)
    s.read(SWAP_STATUS)
    s.read(0x06C)
    s.read(page(1, 0x88))
    s.read(page(2, 0x84))
    return swap


def case_review_t1_swap_stopped(s):
    reads = {}
    swaps = []
    start = -1
    first_high = -vm.RESET_LEAD
    for i, (lead, order) in enumerate(T1_LEADS):
        # STOPPED TIMER
        # The first strobe comes after both bank loads. After the initial
        # reset it comes after the first scrubber pass too, and two reads
        # of SCRUB_PASS bracket the count of that pass.
        swaps.append(stopped_setup(s, first_high, order))
        if i == 0:
            s.cursor = max(s.cursor, first_high + 4 * (vm.SCRUB_VISITS - 1) + 3)
            reads["pass"] = [s.read(COUNTER["SCRUB_PASS"]), s.read(COUNTER["SCRUB_PASS"])]
        k0 = s.cursor // CYCLES + 3
        for k in range(start + 1, k0):
            s.command("N", k)
        s.segments.append((k0, 0))

        # SECOND SWAP
        # Its access cycle is lead cycles before the boundary of crossing 0,
        # so X is crossing 1 for a lead of 1 or 2, crossing 0 for 3 and the
        # stopped cycle before crossing 0 for 4. The shadow writes after it
        # stall until X and X + 2.
        swaps.append(swap_cmd_at(s, CYCLES * k0 - lead - 1, 3))
        s.write(page(0, 0x40), 0x40404040)
        s.write(0x400 + 4 * T1_WORD, 0xA5A5A5A5)
        s.read(SWAP_STATUS)
        s.read(0x060)
        s.read(page(0, 0x80))
        s.read(0x400 + 4 * T1_WORD)
        s.read(0x800 + 4 * T1_WORD)
        s.read(page(0, 0x40))

        # TRAFFIC AND COUNTERS
        source = batch_source(s, 64)
        pattern = threshold_source(s, [row_pattern((2, 1, 0)), 0, row_pattern((1, 0, 1)), 0])
        s.stream(k0 - 4, k0 + 40, range(3), lambda k, m: pattern(k, m) if m == 2 else source(k, m))
        s.at(k0 + 46, 2)
        reads.setdefault("discard", []).append(s.read(COUNTER["FIXED_DISCARD"]))
        for name in ("WATCHDOG", "STROBE_ERR", "SWAP_REFUSED", "SCRUB_PASS", "WERR_CORR", "WERR_UNCORR"):
            s.read(COUNTER[name])
        counter_reads(s, names=("CRC_ERR", "TRUNC", "LOCK_LOSS"), globals_=())
        s.read(STATUS, STATUS_TIMER)
        require_bx_match(s)

        # the next run follows a three-cycle reset
        start = k0 + 54
        if i + 1 < len(T1_LEADS):
            s.command("X", start, 1, 3)
            first_high = CYCLES * start + 4
    s.command("Q", start)

    def check(model, expect):
        applied = [(op["done"], op["err"]) for op in model.apb_ops if op["index"] in swaps]
        landed = list(zip(model.swap_log, model.swap_cycles))
        wanted = []
        for j, (done, err) in enumerate(applied):
            if err:
                raise ValueError("SWAP_CMD %d returns PSLVERR" % j)
            lead = T1_LEADS[j // 2][0]
            if j % 2 == 0 or lead > 3:
                wanted.append(((None, 0), done + 3))
            else:
                crossing = 0 if lead == 3 else 1
                wanted.append(((crossing, 0), done + lead + CYCLES * crossing))
        if landed != wanted:
            raise ValueError("swaps land at %s, not %s" % (landed, wanted))
        passes = [apb_result(expect, index) for index in reads["pass"]]
        discards = [apb_result(expect, index) for index in reads["discard"]]
        if passes != [0, 1] or discards != [2, 2, 0, 0]:
            raise ValueError("SCRUB_PASS reads %s, FIXED_DISCARD reads %s" % (passes, discards))
        return "swaps applied in cycles %s, FIXED_DISCARD %s after the second swaps" % (
            [cycle for _, cycle in landed], discards)
    s.require(check)


# APB STALL CASES
# Each round writes SWAP_CMD and places probe accesses at offsets from its
# access cycle a, from X and from X + 2 ("a", "x", "h"). The case computes
# the cycle in which each probe must complete from the stall rules alone and
# compares it with the E lines of the model.
def swap_rule_boundaries(a, first):
    """Cycles after a that count as boundaries for the swap rules, with crossing 0 starting in cycle first."""
    return [c for c in range(a + 1, a + 4 * CYCLES) if c < first or (c - first) % CYCLES == 0]


def swap_marks(a, first=0):
    """X and the boundary of X + 2 for a SWAP_CMD access cycle a."""
    boundaries = swap_rule_boundaries(a, first)
    x = [c for c in boundaries if c >= a + 3][0]
    return x, boundaries[boundaries.index(x) + 2]


class StallRounds:
    def __init__(self, s, settings):
        self.s = s
        self.settings = list(settings)  # (addr, data) pairs written in turn
        self.plan = []
        self.swaps = []
        self.refused = []
        self.errors = []

    def probe(self, kind, setup, bits, word):
        s = self.s
        if s.cursor > setup:
            raise ValueError("probe %s set up in cycle %d meets earlier APB traffic" % (kind, setup))
        s.cursor = setup
        if kind == "bank":
            return s.write(0x400 + 4 * word, int(s.rng.integers(1 << 32)))
        if kind == "settings":
            addr, data = self.settings[0]
            self.settings.append(self.settings.pop(0))
            return s.write(addr, data)
        if kind == "swap":
            return s.write(SWAP_CMD, bits)
        if kind == "other":
            return s.write(IRQ_ENABLE, 0)
        if kind == "pslverr":
            index = s.write(pslverr_address(s, len(self.errors)), int(s.rng.integers(1 << 32)))
            self.errors.append(index)
            return index
        return s.read(SWAP_STATUS)

    def round(self, setup, bits, probes, first=0, word=154, refused=False):
        """SWAP_CMD set up in cycle setup, then the probes; bank probes write the given word."""
        a = setup + 1
        self.swaps.append(swap_cmd_at(self.s, setup, bits))
        self.refused.append(refused)
        self.s.refusing |= refused
        x, h = swap_marks(a, first)
        for reference, offset, kind in probes:
            start = {"a": a, "x": x, "h": h}[reference] + offset
            hold = h if bits & 2 and not refused else x + 1
            release = {"settings": x + 1, "bank": hold}.get(kind, start + 1)
            index = self.probe(kind, start, bits, word)
            self.plan.append((index, start, max(start + 1, release), kind))

    def require(self):
        plan, swaps, errors = self.plan, self.swaps, self.errors

        def check(model, expect):
            refused = [index for index in swaps if model.apb_ops[index]["err"]]
            if refused:
                raise ValueError("SWAP_CMD operations %s return PSLVERR" % refused)
            outcomes = [code != 0 for _, code in model.swap_log[-len(swaps):]]
            if outcomes != self.refused:
                raise ValueError("refused swaps %s, the rounds want %s" % (outcomes, self.refused))
            accepted = [index for index in errors if not model.apb_ops[index]["err"]]
            if accepted:
                raise ValueError("shadow writes %s return no PSLVERR" % accepted)
            ends = apb_ends(expect)
            stalled = 0
            for index, setup, wanted, kind in plan:
                op = model.apb_ops[index]
                if op["setup"] != setup:
                    raise ValueError("%s probe %d is set up in cycle %d, not %d" % (kind, index, op["setup"], setup))
                if ends.get(index) != wanted:
                    raise ValueError("%s probe %d completes in cycle %s, the stall rules give %d" % (
                        kind, index, ends.get(index), wanted))
                stalled += wanted > setup + 1
            return "%d probes complete in the cycles the stall rules give, %d of them after a stall" % (
                len(plan), stalled)
        self.s.require(check)


def pslverr_address(s, i):
    """A write address in a shadow range that returns PSLVERR: a bank-window word above 162, or a missing module."""
    if s.n_modules < 3 and i % 2:
        offset = (0x00, 0x04, 0x40, 0x6C)[i // 2 % 4]
        return page(s.n_modules + i // 8 % (3 - s.n_modules), offset)
    return 0x400 + 4 * (vm.BANK_WORDS + i * 37 % (256 - vm.BANK_WORDS))


def stopped_start(s, start, first):
    """Reset for three cycles from crossing start phase 1 and start the timer at crossing first."""
    s.command("X", start, 1, 3)
    for k in range(start + 1, first):
        s.command("N", k)
    s.segments.append((first, 0))
    return CYCLES * start + 4


def lead_runs(s, rounds, start, leads, kind):
    """One reset per lead, each with a swap whose access cycle is lead cycles before crossing 0."""
    for lead in leads:
        first = start + 3
        stopped_start(s, start, first)
        rounds.round(CYCLES * first - lead - 1, 3, (("a", 1, kind),), first=CYCLES * first)
        start = first + 6
    return start


HOLD_ROUNDS = (
    (1, 2, (("a", 1, "bank"),)),
    (7, 2, (("a", 1, "bank"),)),
    (3, 2, (("x", -2, "bank"),)),
    (4, 3, (("x", -1, "bank"),)),
    (0, 2, (("x", 0, "read"), ("x", 2, "settings"), ("h", -2, "bank"))),
    (8, 2, (("h", -1, "bank"),)),
    (5, 2, (("h", 0, "bank"),)),
    (2, 3, (("a", 1, "read"), ("x", 1, "settings"), ("h", -1, "bank"))),
    (4, 1, (("x", 0, "bank"),)),
)
HOLD_STOPPED = (
    (("a", 1, "bank"),),
    (("x", -1, "bank"),),
    (("x", 0, "bank"),),
    (("x", 1, "bank"),),
    (("x", 2, "bank"),),
    (("a", 1, "read"), ("x", 0, "settings"), ("h", 0, "bank")),
)


def case_stall_bank_hold(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 3, 1)
    s.load_weights(vm.pack_weights(**showers.load_weights()))
    cal = [(page(m, 0x40 + 4 * w), 0x80808080 + 0x01020304 * (m + w)) for m in range(3) for w in (0, 5, 11)]
    rounds = StallRounds(s, cal)

    # RUNNING TIMER
    # Bank writes probe the last cycle of the pending swap, X, the last
    # cycle of the hold and X + 2. Each round writes a dense bias word, so
    # the lanes show which bank a stalled write reached.
    k = s.cursor // CYCLES + 2
    for r, (phase, bits, probes) in enumerate(HOLD_ROUNDS):
        rounds.round(CYCLES * k + phase, bits, probes, word=154 + r % 8)
        k += 12
    s.stream(x - 5, k, range(s.n_modules), batch_source(s, 64))
    s.at(k, 2)
    for w in range(154, 162):
        s.read(0x400 + 4 * w)
        s.read(0x800 + 4 * w)
    require_bx_match(s)

    # STOPPED TIMER
    # Every cycle counts as a boundary, so the hold ends in a + 5, and after
    # the first strobe it ends on the boundaries of the running timer.
    start = k + 4
    first_high = stopped_start(s, start, start + 14)
    cycle = first_high + 2
    for probes in HOLD_STOPPED:
        rounds.round(cycle, 2, probes, first=CYCLES * (start + 14), word=7)
        cycle += 16
    s.cursor = cycle
    s.read(0x400 + 4 * 7)
    s.read(0x800 + 4 * 7)
    start = lead_runs(s, rounds, start + 20, (1, 2, 3, 4, 5, 6), "bank")
    rounds.require()
    s.command("Q", start)


PENDING_ROUNDS = (
    (0, 1, (("a", 1, "settings"),)),
    (2, 1, (("a", 1, "settings"),)),
    (5, 3, (("a", 1, "settings"),)),
    (6, 1, (("a", 1, "settings"),)),
    (8, 1, (("a", 1, "settings"),)),
    (3, 1, (("x", -2, "settings"),)),
    (4, 3, (("x", -1, "settings"),)),
    (1, 1, (("x", 0, "settings"),)),
    (0, 1, (("a", 1, "read"), ("a", 3, "other"), ("a", 5, "swap"), ("x", -1, "settings"))),
    (7, 1, (("a", 1, "bank"),)),
    (2, 3, (("a", 1, "settings"), ("x", 2, "settings"))),
)
PENDING_STOPPED = (
    (("a", 1, "settings"),),
    (("x", -1, "settings"),),
    (("x", 0, "settings"),),
    (("a", 1, "swap"), ("x", 0, "settings")),
    (("a", 1, "bank"),),
)


def case_stall_settings_pending(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    settings = [(page(0, 0x00), mode_word(1, cal_shift=6)), (G_LATENCY, 9), (page(1, 0x44), 0x90A0B0C0),
                (page(2, 0x04), quota_word(2, 5, 2)), (G_BCR, 2), (page(0, 0x00), mode_word(1)),
                (G_LATENCY, 8), (page(2, 0x68), 0x70605040), (G_LINK, 0x333), (page(1, 0x00), mode_word(1, 4, 9))]
    rounds = StallRounds(s, settings)

    # RUNNING TIMER
    # The settings writes change the encoder inputs, and the lanes show
    # whether each one landed before or after the check at X.
    k = x + 10
    for phase, bits, probes in PENDING_ROUNDS:
        rounds.round(CYCLES * k + phase, bits, probes)
        k += 12
    s.stream(x - 5, k, range(s.n_modules), batch_source(s, 64))
    s.at(k, 2)
    s.read(0x060)
    s.read(0x064)
    s.read(page(0, 0x80))
    s.read(page(1, 0xC4))
    require_bx_match(s)

    # STOPPED TIMER
    start = k + 4
    first_high = stopped_start(s, start, start + 12)
    cycle = first_high + 2
    for probes in PENDING_STOPPED:
        rounds.round(cycle, 1, probes, first=CYCLES * (start + 12))
        cycle += 16
    start = lead_runs(s, rounds, start + 18, (1, 2, 3, 4, 5), "settings")
    rounds.require()
    s.command("Q", start)


# RESET, PSLVERR, OUTPUT SWITCH AND DISCARD CASES
RESET_WRITES = (
    ("settings", "a", 2, 1),
    ("settings", "a", 2, 3),
    ("settings", "x", -1, 2),
    ("settings", "x", 0, 1),
    ("settings", "x", 0, 4),
    ("settings", "x", 1, 1),
    ("settings", "x", 1, 3),
    ("bank", "x", 2, 1),
    ("bank", "x", 2, 3),
    ("bank", "x", 9, 2),
    ("bank", "h", -1, 1),
    ("bank", "h", -1, 3),
    ("bank", "h", 0, 1),
    ("bank", "h", 0, 2),
)
RESET_READS = (
    (-1, 1, 0x000, 0x000),
    (0, 3, 0x000, G_LINK),
    (-1, 4, G_LINK, 0x0FC),
    (0, 2, 0x004, 0x400 + 4 * 200),
    (-1, 3, page(0, 0x40), 0x06C),
)


def case_reset_stalled_access(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    plan = []
    k = x + 10

    # STALLED WRITES
    # A settings write waits for a pending swap and a bank write for the
    # hold of a bank swap. The reset starts while the write is stalled, so
    # the write is dropped and completes with PSLVERR after the reset, or in
    # the cycle that releases it, where the write completes and is lost.
    for i, (kind, reference, offset, length) in enumerate(RESET_WRITES):
        setup = CYCLES * k + (2, 7)[i % 2]
        swap_cmd_at(s, setup, 1 if kind == "settings" else 2)
        a = setup + 1
        x_cycle, h = swap_marks(a)
        word = 0x400 + 4 * (10 + i)
        if kind == "settings":
            s.cursor = a + 1
            index = s.write(G_LATENCY, 11)
            release = x_cycle + 1
        else:
            s.cursor = x_cycle + 1
            index = s.write(word, 0x5A5A0000 + i)
            release = h
        start = {"a": a, "x": x_cycle, "h": h}[reference] + offset
        s.reset(start // CYCLES, start % CYCLES, length)
        if release == start:
            plan.append((index, start, 0, 0))
        else:
            plan.append((index, start + length + 1, 0, 1))

        # The reads show that the write had no effect.
        s.cursor = start + length + 2
        for addr in (G_LATENCY, SWAP_STATUS, 0x060, word, word + 0x400):
            plan.append((s.read(addr), None, 8 if addr in (G_LATENCY, 0x060) else 0, 0))
        k = (start + length) // CYCLES + 3

    # HELD READS
    # A read of a register that is not zero completes just before the reset
    # or in its first cycle, and the read after it is set up in reset.
    # G_LINK is not zero after reset either, so only an undecoded read of it
    # returns zero.
    ident = 0x56414501
    for lead, length, before, held in RESET_READS:
        start = CYCLES * k + 4
        s.cursor = start + lead - 1
        value = {0x000: ident, G_LINK: 0x333, 0x004: s.n_modules | s.n_lanes << 4, page(0, 0x40): 0x80808080}[before]
        plan.append((s.read(before), start + lead, value, 0))
        s.reset(k, 4, length)
        s.cursor = start if lead < 0 else start + 1
        plan.append((s.read(held), start + length + 1, 0, 1))
        plan.append((s.read(0x000), None, ident, 0))
        k += 3
    s.command("Q", k + 2)

    # Completion cycles of None are checked against the E lines only.
    exact = [entry for entry in plan if entry[1] is not None]
    values = [(index, rdata, err) for index, _, rdata, err in plan]

    def check(model, expect):
        for index, rdata, err in values:
            op = model.apb_ops[index]
            if (op["rdata"], op["err"]) != (rdata, err):
                raise ValueError("operation %d returns %08x, %d, the rules give %08x, %d" % (
                    index, op["rdata"], op["err"], rdata, err))
        for index, done, _, _ in exact:
            if model.apb_ops[index]["done"] != done:
                raise ValueError("operation %d completes in cycle %d, the rules give %d" % (
                    index, model.apb_ops[index]["done"], done))
        dropped = sum(model.apb_ops[index]["dropped"] for index, _, _, _ in exact)
        return "%d accesses around resets complete as the rules give, %d of them dropped while stalled" % (
            len(exact), dropped)
    s.require(check)


PSLVERR_PHASES = (0, 5, 6, 8)


def case_stall_pslverr_shadow(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    rounds = StallRounds(s, [])

    # RUNNING TIMER
    # PSLVERR writes run back to back from the cycle after the SWAP_CMD
    # access to the cycle after X + 2, on both parities.
    k = x + 10
    for bits in (1, 2, 3):
        for phase in PSLVERR_PHASES:
            for parity in (1, 2):
                a = CYCLES * k + phase + 1
                _, h = swap_marks(a)
                probes = [("a", offset, "pslverr") for offset in range(parity, h - a + 2, 2)]
                rounds.round(a - 1, bits, probes)
                k += 11

    # STOPPED TIMER
    start = k + 2
    first = start + 12
    cycle = stopped_start(s, start, first) + 2
    for bits in (1, 2, 3):
        for parity in (1, 2):
            rounds.round(cycle, bits, [("a", offset, "pslverr") for offset in range(parity, 8, 2)],
                         first=CYCLES * first)
            cycle += 16
    rounds.require()
    s.command("Q", first + 12)


REFUSED_LEADS = ((1, -3), (4, -2), (6, -1), (8, 0), (2, 1))


def case_stall_refused_bank(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())

    # An L of 5 fails check 7, so every swap below is refused.
    s.at(x + 8, 1)
    s.write(G_LATENCY, 5)
    rounds = StallRounds(s, [(G_LATENCY, 5)])
    words = []

    # RUNNING TIMER
    # One bank write starts its access phase before X, in X, in X + 1 or
    # in the cycle after, and the writes behind it run back to back to the
    # cycle after the boundary of X + 2.
    k = x + 10
    for bits in (2, 3):
        for phase, lead in REFUSED_LEADS:
            a = CYCLES * k + phase + 1
            x_cycle, h = swap_marks(a)
            done = max(x_cycle + 1, x_cycle + lead + 1)
            probes = [("x", lead, "bank")] + [("x", offset, "bank") for offset in range(done + 1 - x_cycle,
                                                                                          h - x_cycle + 2, 2)]
            words.append(20 + len(words))
            rounds.round(a - 1, bits, probes, word=words[-1], refused=True)
            k += 5

    # STOPPED TIMER
    start = k + 2
    first = start + 12
    cycle = stopped_start(s, start, first) + 2
    s.cursor = cycle - 2
    s.write(G_LATENCY, 5)
    for bits in (2, 3):
        for lead in (-2, -1, 0, 1):
            probes = [("x", lead, "bank")] + [("x", offset, "bank") for offset in range(max(1, lead + 1) + 1, 5, 2)]
            words.append(20 + len(words))
            rounds.round(cycle, bits, probes, first=CYCLES * first, word=words[-1], refused=True)
            cycle += 12
    s.cursor = max(s.cursor, CYCLES * (first + 2))
    for word in words:
        s.read(0x400 + 4 * word)
        s.read(0x800 + 4 * word)
    rounds.require()
    s.command("Q", first + 12)


SWITCH_REGISTERS = (0x06C, page(0, 0x84), page(1, 0x88))
SWITCH_RELOCKS = (None, -1, 0, 1)


# SWAP OUTCOME IN X
ID_VALUE = 0x56414501
BANK_PROBE = 7  # bank word that tells the banks apart

# Refused rounds: SWAP_CMD setup phase, first read relative to X, registers
# read in turn (two cycles apart) and the check that refuses the swap.
REFUSED_ROUNDS = (
    (2, 0, (SWAP_STATUS, IRQ_STATUS, COUNTER["SWAP_REFUSED"]), 7),
    (0, -1, (SWAP_STATUS, SWAP_STATUS, IRQ_STATUS), 6),
    (5, 0, (IRQ_STATUS, SWAP_STATUS), 7),
    (3, 0, (SWAP_STATUS, COUNTER["SWAP_REFUSED"]), 6),
    (1, -1, (IRQ_STATUS, IRQ_STATUS), 7),
    (4, 0, (COUNTER["SWAP_REFUSED"], COUNTER["SWAP_REFUSED"]), 6),
    (4, -1, (COUNTER["SWAP_REFUSED"], COUNTER["SWAP_REFUSED"]), 7),
    (7, 0, (SWAP_STATUS, SWAP_STATUS), 6),
)

# Accepted rounds, each after a refusal: SWAP_CMD bits, first read relative
# to X and registers read in turn.
ACCEPTED_ROUNDS = (
    (3, -1, (SWAP_STATUS, SWAP_STATUS, 0x060, 0x800 + 4 * BANK_PROBE)),
    (3, 0, (SWAP_STATUS, 0x060)),
    (3, 0, (0x060, SWAP_STATUS)),
    (1, 0, (page(0, 0xC0), page(0, 0x80))),
    (1, 0, (page(0, 0x80), 0x068)),
    (2, 0, (0x800 + 4 * BANK_PROBE, SWAP_STATUS)),
    (2, 0, (SWAP_STATUS, 0x800 + 4 * BANK_PROBE)),
    (3, 0, (0x068, 0x064)),
)


def refusing_settings(reason):
    """Shadow writes that fail check 7 (L = 5) or check 6 first (DELAY 7 on module 0 as well)."""
    writes = [(G_LATENCY, 5)]
    writes.append((page(0, 0x00), mode_word(1, delay=7 if reason == 6 else 0)))
    return writes


class SwapOutcome:
    """Swaps with reads around X and the values the swap rules give for them."""

    def __init__(self, s):
        self.s = s
        self.expected = []  # (operation, value, mask, what)
        self.reset()

    def reset(self):
        self.refusals = 0
        self.reason = 0
        self.refused_bit = 0
        self.bank = 0
        self.latency = 8
        self.probe = [0, 0]  # BANK_PROBE word of each bank

    def prepare(self, cycle, writes):
        if self.s.cursor > cycle:
            raise ValueError("APB traffic still runs at cycle %d" % cycle)
        self.s.cursor = cycle
        for addr, data in writes:
            self.s.write(addr, data)

    def swap(self, setup, bits, first, offset, reads):
        swap_cmd_at(self.s, setup, bits)
        x, _ = swap_marks(setup + 1, first)
        self.s.cursor = x + offset
        return x, [(self.s.read(addr), addr, offset + 2 * i) for i, addr in enumerate(reads)]

    def status(self, pending, busy):
        return pending | busy << 1 | self.bank << 2 | self.refused_bit << 3 | self.reason << 4

    def refused(self, setup, first, offset, reads, reason):
        """The IRQ bit is cleared and the refusing settings written in the cycles before setup."""
        self.prepare(setup - 6, [(IRQ_STATUS, vm.IRQ_SWAP_REFUSED)] + refusing_settings(reason))
        x, ops = self.swap(setup, 1, first, offset, reads)
        before = self.status(1, 0), 0, self.refusals
        self.refusals += 1
        self.refused_bit, self.reason = 1, reason
        outcome = self.status(0, 0), vm.IRQ_SWAP_REFUSED, self.refusals
        for index, addr, shift in ops:
            field = {SWAP_STATUS: 0, IRQ_STATUS: 1, COUNTER["SWAP_REFUSED"]: 2}[addr]

            # The status shows the outcome from X, and the count and the
            # interrupt bit land at the edge that ends X.
            value = outcome if shift >= (0 if field == 0 else 1) else before
            mask = vm.IRQ_SWAP_REFUSED if field == 1 else FULL
            self.expected.append((index, value[field], mask, "refused, X %+d" % shift))
        return x

    def accepted(self, setup, bits, first, offset, reads, round_index):
        """Valid settings, a new probe word in the shadow bank and the swap."""
        latency = min(16, 9 + round_index) if bits & 1 else self.latency
        writes = [(G_LATENCY, latency), (page(0, 0x00), mode_word(1, cal_shift=4 + round_index % 4)),
                  (page(0, 0x40), 0x01020300 + round_index), (G_LINK, 0x211 + 0x111 * (round_index % 3)),
                  (G_BCR, round_index), (0x400 + 4 * BANK_PROBE, 0xA5000000 + round_index)]
        self.prepare(setup - 2 * len(writes), writes)
        x, ops = self.swap(setup, bits, first, offset, reads)
        before = {SWAP_STATUS: self.status(1, 0), 0x060: self.latency, 0x800 + 4 * BANK_PROBE: self.probe[self.bank]}
        self.probe[self.bank ^ 1] = 0xA5000000 + round_index
        self.refused_bit = 0
        if bits & 1:
            self.latency = latency
        if bits & 2:
            self.bank ^= 1
        after = {SWAP_STATUS: self.status(0, 1), 0x060: self.latency, 0x800 + 4 * BANK_PROBE: self.probe[self.bank]}
        for index, addr, shift in ops:
            if addr in after:
                value = after[addr] if shift >= 0 else before[addr]
                self.expected.append((index, value, FULL, "accepted %d, X %+d" % (bits, shift)))
        return x, self.latency

    def check(self, model, expect):
        for index, value, mask, what in self.expected:
            seen = apb_result(expect, index)
            if seen & mask != value & mask:
                raise ValueError("operation %d (%s) reads %08x, the swap rules give %08x under %08x" % (
                    index, what, seen, value, mask))
        return "%d reads around X agree with the swap rules" % len(self.expected)


def case_swap_status_in_x(s):
    s.refusing = True
    outcome = SwapOutcome(s)

    # REFUSED SWAPS WITH THE TIMER RUNNING
    k = 1
    for phase, offset, reads, reason in REFUSED_ROUNDS:
        x = outcome.refused(CYCLES * k + phase, 0, offset, reads, reason)
        k = x // CYCLES + 3

    # ACCEPTED SWAPS AFTER A REFUSAL
    for i, (bits, offset, reads) in enumerate(ACCEPTED_ROUNDS):
        x = outcome.refused(CYCLES * k + 2, 0, 0, (SWAP_STATUS,), 7 - i % 2)
        k = x // CYCLES + 3
        x, latency = outcome.accepted(CYCLES * k + 4, bits, 0, offset, reads, i)
        s.cursor = max(s.cursor, x + 8)
        s.read(SWAP_STATUS)
        k = x // CYCLES + latency + 1

    # REFUSED SWAPS WITH THE TIMER STOPPED
    # Every cycle counts as a boundary, so X is three cycles after the
    # access cycle of SWAP_CMD.
    outcome.reset()
    first = k + 7
    cycle = stopped_start(s, k, first) + 6
    for offset, reads, reason in ((-1, (SWAP_STATUS, SWAP_STATUS), 7), (0, (SWAP_STATUS, IRQ_STATUS), 6),
                                  (0, (COUNTER["SWAP_REFUSED"], IRQ_STATUS), 7)):
        x = outcome.refused(cycle, CYCLES * first, offset, reads, reason)
        cycle = x + 12
    if cycle > CYCLES * first - 2:
        raise ValueError("the stopped rounds run into the first strobe")
    s.at(first + 2, 0)
    s.read(SWAP_STATUS)
    s.read(COUNTER["SWAP_REFUSED"])
    s.command("Q", first + 4)
    s.require(outcome.check)


# APB TRANSFERS CUT BY A RESET
# Stalled writes: SWAP_CMD setup phase, reset start relative to the write's
# first access cycle or to X, and reset length. The write to MODE is set up
# in the cycle after the SWAP_CMD access cycle and stalls through X.
STALLED_CUTS = ((2, "access", 0, 1), (0, "access", 3, 1), (5, "access", 0, 2), (3, "x", 0, 1), (1, "x", -1, 1),
                (4, "x", 1, 1))

# Setups in reset: reset length, cycle of the cut access relative to the
# first reset cycle, its write value or None for a read of ID, and an
# access that completes in the first reset cycle before it.
HELD_CUTS = ((2, 0, None, False), (2, 0, 12, False), (2, 1, None, True), (2, 1, 12, True), (1, 0, 12, False))
CUT_MODE = mode_word(1, cal_shift=5, delay=3)


RESET_VALUES = {page(0, 0x00): mode_word(1), page(0, 0x80): mode_word(1), SWAP_STATUS: 0, G_LATENCY: 8,
                IRQ_ENABLE: 0, 0x000: ID_VALUE}


class CutPlanner:
    """Accesses around resets with the completion that the reset rules give."""

    def __init__(self, s):
        self.s = s
        self.rules = []  # (operation, done or None, read data or None, err)

    def after(self, cycle, extra):
        """Reads that show no effect, then an ordinary write and its read back."""
        s = self.s
        s.cursor = cycle
        for addr, value in RESET_VALUES.items():
            self.rules.append((s.read(addr), None, value, 0))
        addr, data = extra
        self.rules.append((s.write(addr, data), None, None, 0))
        self.rules.append((s.read(addr), None, data, 0))

    def stalled(self, k, phase, reference, offset, length):
        s = self.s
        setup = CYCLES * k + phase
        swap_cmd_at(s, setup, 1)
        x, _ = swap_marks(setup + 1)
        s.cursor = setup + 2
        index = s.write(page(0, 0x00), CUT_MODE)
        cut = (x if reference == "x" else setup + 3) + offset
        s.reset(cut // CYCLES, cut % CYCLES, length)

        # The write is still stalled at the reset edge unless the reset
        # starts in X + 1, where the write completes and is then lost.
        if cut == x + 1:
            self.rules.append((index, cut, None, 0))
        else:
            self.rules.append((index, cut + length + 1, None, 1))
        self.after(cut + length + 2, (page(0, 0x00), CUT_MODE))
        return cut + length

    def held(self, k, length, offset, data, before):
        s = self.s
        cut = CYCLES * k + 4
        if before:
            s.cursor = cut - 1
            self.rules.append((s.read(0x000), cut, ID_VALUE, 0))
        s.reset(k, 4, length)
        s.cursor = cut + offset
        index = s.read(0x000) if data is None else s.write(G_LATENCY, data)
        self.rules.append((index, cut + length + 1, 0 if data is None else None, 1))
        self.after(cut + length + 2, (G_LATENCY, 9))
        return cut + length

    def check(self, model, expect):
        for index, done, rdata, err in self.rules:
            op = model.apb_ops[index]
            if done is not None and op["done"] != done:
                raise ValueError("operation %d completes in cycle %d, the reset rules give %d" % (
                    index, op["done"], done))
            if op["err"] != err or (rdata is not None and op["rdata"] != rdata):
                raise ValueError("operation %d returns %08x with PSLVERR %d, the reset rules give %s with %d" % (
                    index, op["rdata"], op["err"], "-" if rdata is None else "%08x" % rdata, err))
        cut = sum(1 for rule in self.rules if rule[3])
        return "%d accesses around resets agree with the reset rules, %d of them cut" % (len(self.rules), cut)


def case_apb_reset_cut(s):
    plan = CutPlanner(s)
    k = 1

    # STALLED WRITE CUT BY A RESET
    for phase, reference, offset, length in STALLED_CUTS:
        end = plan.stalled(k, phase, reference, offset, length)
        k = end // CYCLES + 4

    # ACCESS SET UP WITH i_rst_n LOW
    for length, offset, data, before in HELD_CUTS:
        end = plan.held(k, length, offset, data, before)
        k = end // CYCLES + 4
    s.command("Q", k + 1)
    s.require(plan.check)


def switch_values(latency):
    """Output-active L, module 0 QUOTA and module 1 output MODE for each L of the case."""
    if latency == 7:
        return {0x06C: 7, page(0, 0x84): quota_word(3, 5, 2), page(1, 0x88): 0x32}
    return {0x06C: 12, page(0, 0x84): quota_word(), page(1, 0x88): 0x41}


def case_output_switch_reads(s):
    x = configure(s, 0, modes=encoder_modes(s), latency=12, bank=False)
    rounds = []
    k = x + 13

    # Each round reads the three registers in turn over crossings X + L - 3
    # to X + L + 1. Six turns shift the reads by one cycle and one register,
    # so every cycle of the window sees every register.
    for relock in SWITCH_RELOCKS:
        for turn in range(6):
            for new in (7, 12):
                s.at(k, 1)
                s.write(G_LATENCY, new)
                s.write(page(0, 0x04), switch_values(new)[page(0, 0x84)])
                s.write(page(1, 0x00), mode_word(2, count=3) if new == 7 else mode_word(1))
                x_crossing = s.swap(k + 1, 1, 1)
                swap_index = s.operations - 1

                # The third strobe pin of the relock is in the crossing
                # before the boundary it makes, X + L - 1 + relock.
                if relock is not None:
                    j = x_crossing + new - 4 + relock
                    move_strobe(s, j, 4, 3)
                    s.segments.append((j + 3, s.dut_crossing(j + 2) + 2))
                s.cursor = CYCLES * (x_crossing + new - 3) + turn % 2
                reads = []
                while s.cursor < CYCLES * (x_crossing + new + 2):
                    register = SWITCH_REGISTERS[(len(reads) + turn // 2) % 3]
                    reads.append((s.read(register), register))
                rounds.append((relock, new, swap_index, reads))
                k = x_crossing + new + 4
    s.command("Q", k + 2)

    def check(model, expect):
        marks = [t for t, kind, _ in model.boundaries if kind in ("L", "R")]
        seen = {}
        for relock, new, swap_index, reads in rounds:
            swap_op = model.apb_ops[swap_index]
            landed = [t for t in model.swap_cycles if t > swap_op["done"]][0]
            after = [t for t in marks if t > landed]
            window, switch, end = after[new - 3], after[new - 2], after[new]
            old_values, new_values = switch_values(19 - new), switch_values(new)
            for index, register in reads:
                op = model.apb_ops[index]
                wanted = (new_values if op["setup"] >= switch else old_values)[register]
                if op["rdata"] != wanted:
                    raise ValueError("read of %03x set up in cycle %d returns %x, the switch in cycle %d gives %x" % (
                        register, op["setup"], op["rdata"], switch, wanted))
                if window <= op["setup"] < end:
                    seen.setdefault((relock, new, end - window), set()).add((op["setup"] - window, register))
        for (relock, new, length), pairs in seen.items():
            if pairs != {(offset, register) for offset in range(length) for register in SWITCH_REGISTERS}:
                raise ValueError("reads with relock %s and L %d leave cycles of the window out" % (relock, new))
        return "%d rounds read every output-active register in every cycle from X + L - 2 to X + L" % len(rounds)
    s.require(check)


DISCARD_RELOCKS = {
    16: ((0, 4), (1, 6), (1, 7), (2, 0), (2, 1), (2, 3), (2, 4), (6, 5), (10, 6), (10, 7), (11, 0), (11, 4),
         (12, 2)),
    8: ((0, 4), (1, 6), (1, 7), (2, 0), (2, 1), (2, 3), (2, 4), (3, 6), (3, 7), (4, 2)),
}


COUNT_LAST = 3 * 2 + vm.COUNT_CYCLE  # count cycle of module 2 after its boundary


def discard_modes(variant, decreased):
    if variant == "topn":
        return {0: mode_word(2, count=4), 1: mode_word(1), 2: mode_word(2, count=2)}
    if variant == "threshold" and decreased:
        return {0: mode_word(1), 1: mode_word(1), 2: mode_word(3, threshold=THRESHOLD)}
    return {m: mode_word(1) for m in range(3)}


def discard_case(old, new, variant):
    def case(s):
        x = configure(s, 0, modes=discard_modes(variant, False), quotas={2: quota_word(2, 4, 1)}, latency=old,
                      weights=showers.load_weights())
        runs = []
        quiet = []
        k = x + old + 2
        s.at(k - 2, 2)
        baseline = s.read(COUNTER["FIXED_DISCARD"])

        # Two runs without a relock read FIXED_DISCARD back to back on both
        # parities over the count cycles, and each later run relocks with
        # its third strobe pin in phase p of crossing X + r.
        for relock in [None, None] + list(DISCARD_RELOCKS[old]):
            s.at(k, 0)
            s.write(G_LATENCY, new)
            if variant == "threshold":
                s.write(page(2, 0x00), discard_modes(variant, True)[2])
            x_crossing = s.swap(k, 4, 1)
            reads = []
            if relock is None:
                s.cursor = CYCLES * x_crossing + 14 + len(runs)
                while s.cursor < CYCLES * (x_crossing + old - new - 1) + COUNT_LAST + 4:
                    reads.append(s.read(COUNTER["FIXED_DISCARD"]))
                settle = x_crossing + old - new + 3
            else:
                r, p = relock
                move_strobe(s, x_crossing + r - 2, p, 3)
                s.segments.append((x_crossing + r + 1, s.dut_crossing(x_crossing + r) + 2))
                quiet.append((x_crossing + r - 3, x_crossing + r + 5))
                settle = x_crossing + max(r + 6, new + 1)
            s.at(settle, 2)
            total = s.read(COUNTER["FIXED_DISCARD"])
            runs.append((relock, x_crossing, reads, total))

            # back to the old L, with enough crossings after it to fill the ring
            s.write(G_LATENCY, old)
            if variant == "threshold":
                s.write(page(2, 0x00), mode_word(1))
            back = s.swap(settle + 1, 1, 1)
            k = back + old + 1
        end = k + 4
        s.stream(x - 5, end - 6, range(3), batch_source(s, 64),
                 skip=lambda k, m: any(first <= k <= last for first, last in quiet))
        require_bx_match(s)
        s.command("Q", end)

        def check(model, expect):
            before = apb_result(expect, baseline)
            counts = []
            for relock, x_crossing, reads, total in runs:
                # counts in cycles P + 3m + 16, relative to the boundary of X
                cycles = [CYCLES * c + 3 * m + 16 for c in range(old - new) for m in range(3)]
                if relock is not None:
                    flush = CYCLES * relock[0] + relock[1] + 1
                    cycles = [cycle for cycle in cycles if cycle < flush]
                for index in reads:
                    setup = model.apb_ops[index]["setup"] - CYCLES * x_crossing
                    wanted = before + sum(cycle < setup for cycle in cycles)
                    if apb_result(expect, index) != wanted:
                        raise ValueError("FIXED_DISCARD read at X + %d cycles returns %d, not %d" % (
                            setup, apb_result(expect, index), wanted))
                value = apb_result(expect, total)
                if value - before != len(cycles):
                    raise ValueError("relock %s: %d discards counted, the rule gives %d" % (
                        relock, value - before, len(cycles)))
                counts.append(value - before)
                before = value
            return "L %d to %d, discards counted without a relock and per relock (r, p) %s: %s" % (
                old, new, list(DISCARD_RELOCKS[old]), counts)
        s.require(check)
    return case


# LATENCY DECREASE FOLLOWED BY A SECOND SWAP
# L goes from 16 to 6 at X, and the swap to the second L lands in X + 7,
# before the records of input crossings X - 3 to X - 1 have a record of
# their own due crossing to take their place.
TWO_SWAP_OLD, TWO_SWAP_NEW = 16, 6


def two_swap_latency(x, x2, second):
    """L of input crossing c in a two-swap run, from the binding rule."""
    return lambda c: TWO_SWAP_OLD if c < x else TWO_SWAP_NEW if c < x2 else second


def two_swap_counts(x, x2, second, n_modules, flush=None):
    """Count cycles of the records discarded at X, worked out from the rule apart from the model.

    A record due in d counts in P + 3m + 16 of the first later input crossing due in d, else in phase 8 of
    d - 1. A relock boundary at cycle flush drops the counts of that cycle and later.
    """
    latency = two_swap_latency(x, x2, second)
    cycles = []
    for c in range(x - TWO_SWAP_OLD, x):
        due = c + TWO_SWAP_OLD
        if due < x + TWO_SWAP_NEW:
            continue
        later = [k for k in range(x, due) if k + latency(k) == due]
        for m in range(n_modules):
            cycles.append(CYCLES * later[0] + 3 * m + 16 if later else CYCLES * (due - 1) + CYCLES - 1)
    return sorted(cycle for cycle in cycles if flush is None or cycle < flush)


def discard_reads(s, first, last):
    """FIXED_DISCARD reads back to back, set up from cycle first to before cycle last."""
    s.cursor = max(s.cursor, first)
    reads = []
    while s.cursor < last:
        reads.append(s.read(COUNTER["FIXED_DISCARD"]))
    return reads


def two_swap_run(s, k, second, modes=None, relock=None):
    """Swap to L 6 with the writes from crossing k, then to second once the first swap is idle.

    L must be 16 with a full ring at crossing k. relock is the (crossing, phase) of a relock boundary.
    """
    s.at(k - 1, 2)
    run = {"second": second, "baseline": s.read(COUNTER["FIXED_DISCARD"]), "flush": None}
    s.at(k, 0)
    s.write(G_LATENCY, TWO_SWAP_NEW)
    for m, word in (modes or {}).items():
        s.write(page(m, 0x00), word)
    x = s.swap(*divmod(s.cursor, CYCLES), 1)
    run["x"] = x

    # COUNT WINDOWS
    # Reads run over the counts of the replaced records, around the second
    # swap's writes, and over phase 8 of X + 12 to X + 14.
    reads = discard_reads(s, CYCLES * x + 14, CYCLES * (x + TWO_SWAP_NEW))
    s.at(x + TWO_SWAP_NEW, 0)
    s.write(G_LATENCY, second)
    run["x2"] = s.swap(x + TWO_SWAP_NEW, 2, 1)
    reads += discard_reads(s, s.cursor, CYCLES * (x + 8) + 3 * 2 + 16 + 4)
    reads += discard_reads(s, CYCLES * (x + 12) + 6, CYCLES * (x + 14) + 12)
    run["reads"] = reads

    if relock is not None:
        crossing, phase = relock
        move_strobe(s, crossing - 2, phase - 1, 3)
        s.segments.append((crossing + 1, s.dut_crossing(crossing) + 2))
        run["flush"] = CYCLES * crossing + phase
    s.at(x + 16, 2)
    run["total"] = s.read(COUNTER["FIXED_DISCARD"])
    return run


def lane_words(expect, k):
    for line in expect:
        fields = line.split()
        if fields[0] == "L" and int(fields[1]) == k:
            return [int(word, 16) for word in fields[2:]]
    raise ValueError("no L line for crossing %d" % k)


def require_two_swaps(s, runs):
    """FIXED_DISCARD reads and the lanes from X + 6 to the first crossing of the second L against the rules."""
    n = s.n_modules
    empty = (2 << 30) | sum(4 << (12 - 6 * m) for m in range(n))

    def check(model, expect):
        counts = []
        for run in runs:
            x, x2, second, flush = run["x"], run["x2"], run["second"], run["flush"]
            cycles = two_swap_counts(x, x2, second, n, flush)
            before = apb_result(expect, run["baseline"])
            for index in run["reads"] + [run["total"]]:
                setup = model.apb_ops[index]["setup"]
                wanted = before + sum(cycle < setup for cycle in cycles)
                if apb_result(expect, index) != wanted:
                    raise ValueError("FIXED_DISCARD read in cycle %d returns %d, the rule gives %d" % (
                        setup, apb_result(expect, index), wanted))
            counts.append(len(cycles))

            # Crossing d carries input crossing d - L with the output-active L of d, when that one is due in d.
            latency = two_swap_latency(x, x2, second)
            last = x2 + second if flush is None else flush // CYCLES
            for d in range(x + TWO_SWAP_NEW, last + 1):
                c = d - (TWO_SWAP_NEW if d < x2 + second else second)
                words = lane_words(expect, d)
                if c + latency(c) == d:
                    if words[0] >> 18 & 0xFFF != s.bx(c):
                        raise ValueError("crossing %d has header %08x, not the BX of input crossing %d" % (
                            d, words[0], c))
                elif words[0] != empty or any(words[1:]):
                    raise ValueError("crossing %d has no bound input crossing but carries %s" % (
                        d, " ".join("%08x" % word for word in words)))
        return "runs with X, X2, L and relock boundary %s count %s discards" % (
            [(run["x"], run["x2"], run["second"], run["flush"]) for run in runs], counts)
    s.require(check)


def two_swap_case(second, modes=None):
    def case(s):
        x0 = configure(s, 0, modes=encoder_modes(s), latency=TWO_SWAP_OLD, weights=showers.load_weights())
        run = two_swap_run(s, 79, second, modes)
        end = run["x2"] + 2 * second
        s.stream(x0 - 5, end - 4, range(s.n_modules), batch_source(s, 64))
        s.at(end - 2, 2)
        s.read(COUNTER["FIXED_DISCARD"])
        s.read(COUNTER["WATCHDOG"])
        require_bx_match(s)
        require_two_swaps(s, [run])
        s.command("Q", end)
    return case


TWO_SWAP_MODES = {0: mode_word(2, count=5), 1: mode_word(0), 2: mode_word(0)}

# The relock boundary cuts X + 13 before its phase 8, falls on that phase,
# or follows it in X + 14, so the record due in X + 14 is dropped, dropped
# or counted.
TWO_SWAP_RELOCKS = ((13, 4), (13, 8), (14, 1))


def case_latency_two_swaps_relock(s):
    x0 = configure(s, 0, modes=encoder_modes(s), latency=TWO_SWAP_OLD, weights=showers.load_weights())
    runs, quiet = [], []
    k = 79
    for offset, phase in TWO_SWAP_RELOCKS:
        run = two_swap_run(s, k, 12, relock=(k + 1 + offset, phase))
        runs.append(run)
        quiet.append((k + 1 + offset, k + offset + 6))

        # back to L 16 once the second swap is idle, with the ring full again before the next run
        s.at(run["x2"] + 12, 0)
        s.write(G_LATENCY, TWO_SWAP_OLD)
        back = s.swap(run["x2"] + 12, 2, 1)
        k = back + TWO_SWAP_OLD + 2
    end = k
    s.stream(x0 - 5, end - 4, range(s.n_modules), batch_source(s, 64),
             skip=lambda k, m: any(first <= k <= last for first, last in quiet))
    s.at(end - 2, 2)
    s.read(COUNTER["WATCHDOG"])
    require_bx_match(s)
    require_two_swaps(s, runs)
    s.command("Q", end)


def sweep_case(s):
    n, lanes = s.n_modules, s.n_lanes
    encoder = {m: mode_word(1 if 1 + 2 * (m + 1) <= lanes else 0) for m in range(n)}
    x = configure(s, 0, modes=encoder, weights=showers.load_weights())

    # second half: module 0 in threshold mode, the rest encoder while the lanes allow
    mixed, quotas = {0: mode_word(3, threshold=THRESHOLD)}, {0: quota_word(2, lanes - 1, 1)}
    used = 3
    for m in range(1, n):
        mixed[m] = mode_word(1 if used + 2 <= lanes else 0)
        used += 2 if used + 2 <= lanes else 0
    x2 = configure(s, x + 25, modes=mixed, quotas=quotas, bank=False)
    patterns = [row_pattern((3, 2, 0)), row_pattern((15, 16, 16)), 0, row_pattern((1, 0, 1))]
    source = batch_source(s, 32)
    pattern = threshold_source(s, patterns)
    s.stream(x - 5, x2 + 40, range(n), lambda k, m: pattern(k, m) if m == 0 and k >= x2 - 1 else source(k, m))
    end = x2 + 60
    quiet_reads(s, end - 2)
    s.command("Q", end)


# REALIGN, WEIGHT ERROR, BX WRAP, LINK COUNT AND DEFICIT CLIP CASES
def sync_in_word(codes, index):
    """Cell codes whose frame word index carries the sync pattern in bits 63:48."""
    codes = [int(code) for code in codes]
    top = 383 - 64 * index
    for b in range(top - 15, top + 1):
        cell = (335 - b) // 7
        bit = b - (329 - 7 * cell)
        if vm.SYNC >> (b - top + 15) & 1:
            codes[cell] |= 1 << bit
        else:
            codes[cell] &= ~(1 << bit)
    return codes


def stray_syncs(s, wanted):
    """Link words other than word 0 that carry the sync pattern, except the (crossing, module, word) given."""
    found = []
    for command in s.commands:
        if command[0] != "F":
            continue
        for i, word in enumerate(command[5][1:], 1):
            if word >> 48 == vm.SYNC and (command[1], command[3], i) not in wanted:
                found.append((command[1], command[3], i))
    return found


REALIGN_PHASES = (0, 1, 2)  # frame start phase of each module


def case_realign_word_cycle(s):
    latency = 8
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    source = batch_source(s, 64)

    # Each hit is (crossing, modules, word met, crafted). A crafted word
    # carries the sync pattern, so a design that still takes the word in the
    # access cycle starts a candidate there and locks one crossing late.
    first, second, third = x + 10, x + 70, x + 110
    hits = [(first, (0,), 0, False), (first + 12, (1,), 3, True), (first + 24, (2,), 5, True),
            (second, (1,), 0, False), (second + 8, (2,), 3, True), (second + 16, (0,), 5, True),
            (third, (0, 1, 2), None, False)]
    crafted = {}
    link_zero = None
    for k, modules, word, special in hits:
        if k >= second and link_zero is None:
            link_zero = configure(s, first + 36, bank=False, extra=[(G_LINK, 0)])
            if link_zero >= second - 2:
                raise ValueError("G_LINK swap lands at crossing %d, after the second round starts" % link_zero)
        if word is None:
            # one write at phase 5 meets word 5 of module 0, word 4 of module 1 and word 3 of module 2
            access = 5
        else:
            access = REALIGN_PHASES[modules[0]] + word
        s.cursor = CYCLES * k + access - 1
        s.write(CTRL, sum(1 << m for m in modules))
        if special:
            crafted[(k, modules[0])] = word

    end = third + 30
    for k in range(x - 5, end - 6):
        for m in range(s.n_modules):
            codes = source(k, m)
            if (k, m) in crafted:
                codes = sync_in_word(codes, crafted[(k, m)])
            s.frame(k, REALIGN_PHASES[m], m, codes)
    stray = stray_syncs(s, {(k, m, word) for (k, m), word in crafted.items()})
    if stray:
        raise ValueError("frame words with a stray sync pattern: %s" % stray)

    s.at(end - 3, 2)
    s.read(STATUS, 0x1707)
    counter_reads(s, names=("LOCK_LOSS", "CRC_ERR", "BX_MISMATCH"), globals_=())
    s.command("Q", end)

    # The hit frame is lost, and the next frames lock the module again: three
    # with the reset G_LINK and one with G_LINK 0. A frame completing in
    # crossing j is read by input crossing j + 1, which leaves in j + 1 + L.
    def wanted_first(k):
        return k + (3 if k < link_zero else 1) + 1 + latency

    def check(model, expect):
        seen = []
        for k, modules, _, _ in hits:
            for m in modules:
                start = k + 1 + latency
                clear = next(c for c in range(start, start + 12) if not header_of(expect, c) >> (14 - 6 * m) & 1)
                if clear != wanted_first(k):
                    raise ValueError("module %d realigned in crossing %d is unmasked from crossing %d, not %d" % (
                        m, k, clear, wanted_first(k)))
                seen.append(clear - start)
        return "crossings masked after each realign: %s" % seen
    s.require(check)


WERR_WORDS = ((17, (4, 21)), (78, (9, 36)))  # bank 1 word and the two bits flipped


def case_werr_info_slices(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights())
    s.at(x + 2, 1)
    s.read(SWAP_STATUS, 0x4)
    s.write(IRQ_ENABLE, vm.IRQ_WERR)
    s.read(WERR_INFO)

    # Both flips and the flips back must fall between two scrubber visits of
    # the word, so the scrubber never sees the double-bit error.
    k = x + 6
    infos = []
    for word, bits in WERR_WORDS:
        while True:
            flip = CYCLES * k + 3
            back = CYCLES * (k + 4) + 1
            if scrub_visit(1, word, flip - 24) > back + 24:
                break
            k += 1
        for bit in bits:
            s.command("V", k, 3, 1, word, bit)
        s.irq(k + 3)
        s.at(k + 3, 2)
        infos.append((word, s.read(WERR_INFO)))
        s.read(IRQ_STATUS, vm.IRQ_WERR)
        for bit in bits:
            s.command("V", k + 4, 1, 1, word, bit)

        # the last record that read the broken word finishes in crossing k + 4
        s.at(k + 6, 2)
        s.write(IRQ_STATUS, vm.IRQ_WERR)
        s.read(WERR_INFO)
        s.read(IRQ_STATUS, vm.IRQ_WERR)
        s.irq(k + 8)
        k += 20

    end = k + 12
    s.stream(x - 5, end - 4, range(s.n_modules), batch_source(s, 64))
    s.at(end - 2, 2)
    uncorrected = s.read(COUNTER["WERR_UNCORR"])
    s.read(COUNTER["WERR_CORR"])
    s.read(COUNTER["SCRUB_FIX"])
    s.read(WERR_INFO)
    s.command("Q", end)

    def check(model, expect):
        values = [apb_result(expect, index) for _, index in infos]
        wanted = [1 | 1 << 1 | word << 8 for word, _ in infos]
        if values != wanted:
            raise ValueError("WERR_INFO reads %s, not %s" % (
                ["%04x" % v for v in values], ["%04x" % v for v in wanted]))
        return "WERR_INFO names bank 1 words %s, %d uncorrectable records" % (
            [word for word, _ in infos], apb_result(expect, uncorrected))
    s.require(check)


BX_WRAP_END = 3592


def case_bx_wrap(s):
    latency = 8
    modes = {0: mode_word(1), 1: mode_word(2, count=2), 2: mode_word(3, threshold=THRESHOLD)}
    x = configure(s, 0, modes=modes, quotas={2: quota_word(2, 3, 1)}, weights=showers.load_weights())
    if x >= 3500:
        raise ValueError("setup ends in crossing %d" % x)

    # Frames only around the wrap of BX from 3563 to 0 in crossing 3564.
    # Before them the modules are masked, and the headers still carry BX.
    patterns = [row_pattern((1, 0, 0)), 0, row_pattern((2, 0, 0)), row_pattern((0, 1, 0))]
    source = batch_source(s, 32)
    pattern = threshold_source(s, patterns)
    s.stream(3530, BX_WRAP_END - 12, range(3), lambda k, m: pattern(k, m) if m == 2 else source(k, m))
    s.at(BX_WRAP_END - 3, 2)
    s.read(STATUS, 0x1707)
    counter_reads(s, names=("CRC_ERR", "TRUNC"), globals_=("WATCHDOG",))
    require_bx_match(s)
    s.command("Q", BX_WRAP_END)

    # Crossing c carries the BX of input crossing c - L.
    wanted = {c: (c - latency) % (vm.BX_MAX + 1) for c in range(3560, BX_WRAP_END + 1)}

    def check(model, expect):
        seen = {c: header_of(expect, c) >> 18 & 0xFFF for c in wanted}
        if seen != wanted:
            wrong = [(c, seen[c], wanted[c]) for c in wanted if seen[c] != wanted[c]]
            raise ValueError("header BX differs: %s" % wrong[:4])
        around = [r for r in expected_records(expect) if r[2] >= 3560 or r[2] < 10]
        return "header BX %d in crossing 3571 and %d in crossing 3572, %d threshold records around the wrap" % (
            seen[3571], seen[3572], len(around))
    s.require(check)


def case_zero_counts(s):
    x = configure(s, 0, modes=encoder_modes(s), weights=showers.load_weights(), extra=[(G_LINK, 0)])
    source = batch_source(s, 64)
    s.at(x + 2, 1)
    s.read(0x068)
    s.write(IRQ_ENABLE, 0x777000)
    status = []
    irq = []

    def probe(k, p):
        s.at(k, p)
        status.append(s.read(STATUS, 0x1707))
        irq.append(s.read(IRQ_STATUS, 0x777000))
        s.write(IRQ_STATUS, 0x777000)

    # REALIGN AND ONE GOOD FRAME
    # The write has its access cycle in phase 8, away from the link words.
    k = x + 10
    s.at(k, 7)
    s.write(CTRL, 1 << 0)
    probe(k + 1, 0)
    probe(k + 1, 7)

    # ONE BAD FRAME
    bad = k + 10
    probe(bad, 7)
    probe(bad + 1, 7)

    # ONE BX MISMATCH
    # Module 2 sends a frame with BX + 5 and then skips a frame, so the
    # status stays set for a crossing without a valid slot and clears with
    # input crossing wrong + 3. The reads keep a crossing clear of each
    # change because the cycle of the BX check within a crossing is not fixed.
    wrong = k + 20
    probe(wrong + 2, 3)
    probe(wrong + 4, 3)

    end = k + 40
    for j in range(x - 5, end - 6):
        for m in range(s.n_modules):
            if (j, m) == (wrong + 1, 2):
                continue
            flip = 0x3C if (j, m) == (bad, 1) else 0
            bx = s.bx(j + 1) + 5 if (j, m) == (wrong, 2) else None
            s.frame(j, 1, m, source(j, m), bx=bx, crc_flip=flip)
    s.at(end - 3, 2)
    s.read(STATUS, 0x1707)
    counters = {name: [s.read(page(m, MODULE_COUNTER[name])) for m in range(s.n_modules)]
                for name in ("LOCK_LOSS", "CRC_ERR", "BX_MISMATCH")}
    s.command("Q", end)

    # locked bits, misaligned bits and interrupt bits after each step
    wanted_status = [0x1006, 0x1007, 0x1005, 0x1007, 0x1407, 0x1007]
    wanted_irq = [1 << 12, 0, 1 << 13 | 1 << 17, 0, 1 << 22, 0]
    wanted_counters = {"LOCK_LOSS": [1, 1, 0], "CRC_ERR": [0, 1, 0], "BX_MISMATCH": [0, 0, 1]}

    def check(model, expect):
        seen_status = [apb_result(expect, index) for index in status]
        seen_irq = [apb_result(expect, index) for index in irq]
        seen_counters = {name: [apb_result(expect, index) for index in reads] for name, reads in counters.items()}
        if (seen_status, seen_irq, seen_counters) != (wanted_status, wanted_irq, wanted_counters):
            raise ValueError("STATUS %s, IRQ_STATUS %s, counters %s" % (
                ["%04x" % v for v in seen_status], ["%06x" % v for v in seen_irq], seen_counters))
        return "each link count of 0 acts as 1: STATUS %s" % ["%04x" % v for v in seen_status]
    s.require(check)


DRR_CLIP_QUOTAS = ((2, 3, 3), (2, 3, 1))
DRR_CLIP_SWAP = (2, 6, 1)


def case_drr_cap_clip(s):
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(3, threshold=THRESHOLD), 2: mode_word(0)}
    quotas = {m: quota_word(*q) for m, q in enumerate(DRR_CLIP_QUOTAS)}
    x = configure(s, 0, modes=modes, quotas=quotas, latency=8)

    # Module 0 ends every turn at its cap with deficit left over, so only the
    # clip keeps its deficit at q. The wider cap after the swap shows the
    # deficit it carried over.
    x2 = configure(s, x + 40, bank=False, quotas={0: quota_word(*DRR_CLIP_SWAP)})
    patterns = [row_pattern((6, 0, 0)), 0, row_pattern((2, 0, 0)), row_pattern((4, 4, 0))]
    s.stream(x - 5, x2 + 40, range(2), threshold_source(s, patterns))
    end = x2 + 70
    quiet_reads(s, end - 2, modules=(0, 1))
    s.command("Q", end)

    def check(model, expect):
        headers = pool_headers(expect, s.n_modules)
        switch = x2 + 8
        before = {tuple(headers[c][0][:2]) for c in range(x + 20, switch)}
        after = [tuple(headers[c][0][:2]) for c in range(switch, switch + 8)]
        if before != {(3, 3)}:
            raise ValueError("pool words per module before the swap: %s" % sorted(before))

        # The clip leaves module 0 a deficit of 3. With the quantum of 1 added
        # it takes 2 words beyond its guarantee in each of two crossings.
        if after[:3] != [(4, 2), (4, 2), (3, 3)]:
            raise ValueError("pool words per module after the swap: %s" % after)
        return "pool words per module (0, 1) in the first crossings on the new quota: %s" % after
    s.require(check)


# STATUS BIT AND COUNTER CYCLES
PROBE_KINDS = ("STATUS", "IRQ", "BX_MISMATCH", "CRC_ERR", "LOCK_LOSS")
FRAME_START = (0, 3, -3)  # cycle of word 0 from the boundary of the frame's own crossing
REALIGN_ACCESS = (7, 1, 4)  # phase of each module's idle link cycles
BAD_FLIP = 0x3C
BX_ROUND = ("good", "none", "wrong", "none", "good", "wrong", "good")
BX_ROUND_CHANGES = (None, {"STATUS"}, {"STATUS", "IRQ", "BX_MISMATCH"}, set(), {"STATUS"},
                    {"STATUS", "BX_MISMATCH"}, {"STATUS"})
CRC_ROUND = ("good", "bad", "good", "bad", "good")
CRC_ROUND_CHANGES = (None, {"IRQ", "CRC_ERR"}, None, {"CRC_ERR"}, None)
LOSS_ROUND = ("good", "bad", "bad", "bad", "good", "good", "good", "good")
LOSS_ROUND_CHANGES = (None, {"IRQ", "CRC_ERR"}, {"CRC_ERR"}, {"STATUS", "IRQ", "CRC_ERR", "LOCK_LOSS"},
                      None, None, {"STATUS"}, None)


def place_ops(plan):
    """Issue the pinned APB operations of a plan in time order and keep the index of each tagged one."""
    plan.ops.sort(key=lambda op: op[0])
    for before, after in zip(plan.ops, plan.ops[1:]):
        if after[0] - before[0] < 2:
            raise ValueError("APB operations set up in cycles %d and %d overlap" % (before[0], after[0]))
    plan.index = {}
    plan.setups = []
    for cycle, write, addr, data, tag in plan.ops:
        plan.s.cursor = cycle
        index = plan.s.write(addr, data) if write else plan.s.read(addr)
        plan.setups.append((index, cycle))
        if tag is not None:
            plan.index[tag] = index


def require_prompt_ops(plan, expect):
    """Every pinned operation must complete in the cycle after its setup, or the reads miss their cycles."""
    done = apb_ends(expect)
    late = [(index, cycle) for index, cycle in plan.setups if done[index] != cycle + 1]
    if late:
        raise ValueError("APB operations not completing in the cycle after their setup: %s" % late[:4])


class PinnedPlan:
    """APB operations pinned to exact cycles and the DELAY of every module by DUT crossing."""

    def __init__(self, s):
        self.s = s
        self.ops = []  # (setup cycle, write, addr, data, tag)
        self.delays = [(0, [0, 0, 0])]  # (first DUT crossing, DELAY per module)

    def read(self, cycle, addr, tag=None):
        self.ops.append((cycle, False, addr, 0, tag))

    def write(self, cycle, addr, data):
        self.ops.append((cycle, True, addr, data, None))

    def delay(self, m, n):
        return [delays for first, delays in self.delays if first <= n][-1][m]

    @staticmethod
    def register(kind, m):
        if kind == "STATUS":
            return STATUS
        if kind == "IRQ":
            return IRQ_STATUS
        return page(m, MODULE_COUNTER[kind])

    def frame_readers(self, crossings):
        """(b, m, n) for every frame of crossing b on module m that at most one crossing n reads."""
        for b in crossings:
            for m in range(self.s.n_modules):
                readers = [n for n in range(b + 1, b + 8) if n - 1 - self.delay(m, n) == b]
                if len(readers) <= 1:
                    yield b, m, readers[0] if readers else b + 1


class CyclePlan(PinnedPlan):
    """Link frames by crossing and the changes that the pinned reads straddle."""

    def __init__(self, s):
        super().__init__(s)
        self.frames = {}  # (crossing the frame belongs to, module) to good, none, wrong or bad
        self.changes = []  # (name, module, affected kinds, {(kind, side): tag})
        self.edges = []  # (name, module, {register: (tag, wanted value, mask)})

    def link_end(self, b, m):
        return CYCLES * b + FRAME_START[m] + 5

    def quiet(self, r):
        self.write(CYCLES * r + 1, IRQ_STATUS, FULL)
        self.write(CYCLES * r + 3, CTRL, 1 << 8)

    def probe(self, name, m, first_seen, affected, kind, side, status_before=None):
        """Read one register in the cycle before a change shows (side 0) or in the first cycle it shows (side 1)."""
        seen = first_seen if kind == "STATUS" else first_seen + 1
        cycle = seen - 1 + side
        if kind == "STATUS" and side == 0 and status_before is not None:
            cycle = status_before
        tag = (name, m, kind, side)
        self.read(cycle, self.register(kind, m), tag)
        if side == 0:
            self.changes.append((name, m, affected))

    # ROUNDS
    def bx_round(self, r, label, kind, side):
        for i, pattern in enumerate(BX_ROUND):
            c = r + i
            for m in range(self.s.n_modules):
                self.frames[(c - 1 - self.delay(m, c), m)] = pattern
                if BX_ROUND_CHANGES[i] is not None:
                    self.probe((label, i), m, CYCLES * c + 3 * m + 1, BX_ROUND_CHANGES[i], kind, side)
        self.quiet(r)
        return r + len(BX_ROUND)

    def link_round(self, r, label, patterns, changes, kind, side):
        for i, pattern in enumerate(patterns):
            b = r + i
            for m in range(self.s.n_modules):
                self.frames[(b, m)] = pattern
                if changes[i] is not None:
                    self.probe((label, i), m, self.link_end(b, m) + 1, changes[i], kind, side)
        self.quiet(r)
        return r + len(patterns)

    def realign_round(self, r, kind, side):
        for m in range(self.s.n_modules):
            access = CYCLES * (r + 1 + 2 * m) + REALIGN_ACCESS[m]
            self.write(access - 1, CTRL, 1 << m)

            # A read cannot be set up in the access cycle of the CTRL write
            # itself, so the status before the change is read before it.
            self.probe(("realign", 0), m, access + 1, {"STATUS", "IRQ", "LOCK_LOSS"}, kind, side,
                       status_before=access - 3)
        self.quiet(r)
        return r + 9

    # EVENT AND REGISTER WRITE IN ONE CYCLE
    def edge_round(self, r, event, m, clear):
        if event == "BX_MISMATCH":
            c = r + 1
            self.frames[(c - 1 - self.delay(m, c), m)] = "wrong"
            count_cycle, bits, length = CYCLES * c + 3 * m + 1, 1 << (20 + m), 3
        else:
            bad = 1 if event == "CRC_ERR" else 3
            for b in range(r + 1, r + 1 + bad):
                self.frames[(b, m)] = "bad"
            count_cycle = self.link_end(r + bad, m) + 1
            bits = 1 << (16 + m) if event == "CRC_ERR" else 1 << (12 + m) | 1 << (16 + m)
            length = 3 if event == "CRC_ERR" else 8
        if clear:
            self.write(count_cycle - 1, CTRL, 1 << 8)
        else:
            self.write(count_cycle - 1, IRQ_STATUS, bits)

        # A count lost with the clear leaves every link counter of the module at zero.
        counts = {"BX_MISMATCH": (1, 0, 0), "CRC_ERR": (0, 1, 0), "LOCK_LOSS": (0, 3, 1)}[event]
        wanted = {"IRQ": (bits, bits)}
        for name, count in zip(("BX_MISMATCH", "CRC_ERR", "LOCK_LOSS"), counts):
            wanted[name] = (0 if clear else count, FULL)
        reads = {}
        cycle = CYCLES * (r + length - 1) + 2
        for name, (value, mask) in wanted.items():
            tag = ("edge", event, m, clear, name)
            self.read(cycle, self.register(name, m), tag)
            reads[name] = (tag, value, mask)
            cycle += 2
        self.edges.append(("%s %s on module %d" % ("CTRL.CLEAR" if clear else "W1C", event, m), reads))
        self.quiet(r)
        return r + length + 1

    def swap(self, k, writes, delays=None):
        cycle = CYCLES * k + 1
        for addr, data in writes:
            self.write(cycle, addr, data)
            cycle += 2
        self.write(cycle, SWAP_CMD, 1)
        x = swap_marks(cycle + 1)[0] // CYCLES
        if delays is not None:
            self.delays.append((x, delays))
        return x

    # OUTPUT
    def emit(self, first, last):
        s = self.s
        codes = [0x2A] * 48
        for b, m, n in self.frame_readers(range(first, last)):
            pattern = self.frames.get((b, m), "good")
            if pattern == "none":
                continue
            bx = s.bx(n)
            if pattern == "wrong":
                bx = (bx + 5) % (vm.BX_MAX + 1)
            k, p = divmod(CYCLES * b + FRAME_START[m], CYCLES)
            s.frame(k, p, m, codes, bx=bx, crc_flip=BAD_FLIP if pattern == "bad" else 0)

        place_ops(self)


def case_status_bit_cycles(s):
    plan = CyclePlan(s)
    k = plan.swap(0, [(G_LINK, 0x133)]) + 4

    # BX CHECK
    # MISMATCH_COUNT 1, then 0, then 1 with DELAY 2 on module 1. The frames of
    # module 1 that both delays would read are left out at the change.
    for label, link, delays in (("bx_m1", None, None), ("bx_m0", 0x033, None), ("bx_d2", 0x133, [0, 2, 0])):
        if link is not None:
            writes = [(G_LINK, link)] + ([(page(1, 0x00), mode_word(1, delay=2))] if delays else [])
            plan.swap(k, writes, delays)
            k += 6
        for kind in PROBE_KINDS:
            for side in (0, 1):
                k = plan.bx_round(k, label, kind, side)

    # LINK EVENTS
    for label, patterns, changes in (("crc", CRC_ROUND, CRC_ROUND_CHANGES), ("loss", LOSS_ROUND, LOSS_ROUND_CHANGES)):
        for kind in PROBE_KINDS:
            for side in (0, 1):
                k = plan.link_round(k, label, patterns, changes, kind, side)
    for kind in PROBE_KINDS:
        for side in (0, 1):
            k = plan.realign_round(k, kind, side)

    for event in ("BX_MISMATCH", "CRC_ERR", "LOCK_LOSS"):
        for m in range(s.n_modules):
            for clear in (True, False):
                k = plan.edge_round(k, event, m, clear)

    end = k + 3
    plan.emit(0, end - 1)
    s.command("Q", end)

    def check(model, expect):
        require_prompt_ops(plan, expect)

        # The BX check owns the masked and misaligned bits, the aligner the
        # locked bit, and each its own interrupt bits.
        fields = {True: {"STATUS": 0x110, "IRQ": 0x100000}, False: {"STATUS": 0x001, "IRQ": 0x011000}}
        probed = 0
        for name, m, affected in plan.changes:
            for kind in PROBE_KINDS:
                own = fields[name[0].startswith("bx")]
                mask = own[kind] << m if kind in own else FULL
                before = apb_result(expect, plan.index[(name, m, kind, 0)]) & mask
                after = apb_result(expect, plan.index[(name, m, kind, 1)]) & mask
                if kind in own:
                    good = (before != after) == (kind in affected)
                else:
                    good = after - before == int(kind in affected)
                if not good:
                    raise ValueError("%s of module %d at %s reads %x before and %x after" % (
                        kind, m, name, before, after))
                probed += 1
        for name, reads in plan.edges:
            for register, (tag, value, mask) in reads.items():
                seen = apb_result(expect, plan.index[tag]) & mask
                if seen != value:
                    raise ValueError("%s: %s reads %x, not %x" % (name, register, seen, value))
        return "%d changes read on both sides in %d register pairs, %d event and write cycles" % (
            len(plan.changes), probed, len(plan.edges))
    s.require(check)


# RELOCK ACROSS A BX CHECK
CUT_ROUND = 7  # DUT crossings from one round's target crossing to the next
CUT_BLOCKS = ((1, 0), (1, 2), (2, 0), (2, 2))  # MISMATCH_COUNT and DELAY of module 1


def cut_reads(n_modules):
    """Reads around F and around F + 3m + 1 as (offset from F, register, module), packed so that none overlap."""
    status = {-1, 0} | {3 * m + side for m in range(n_modules) for side in (0, 1)}
    irq = {0, 1} | {3 * m + 1 + side for m in range(n_modules) for side in (0, 1)}
    wanted = [(offset, "STATUS", None) for offset in sorted(status)]
    wanted += [(offset, "IRQ", None) for offset in sorted(irq)]
    for m in range(n_modules):
        wanted += [(offset, "BX_MISMATCH", m) for offset in sorted({0, 1, 3 * m + 1, 3 * m + 2})]
    rounds = []
    for read in wanted:
        for group in rounds:
            if all(abs(read[0] - other[0]) >= 2 for other in group):
                group.append(read)
                break
        else:
            rounds.append([read])
    return rounds


class CutPlan(PinnedPlan):
    """DUT boundaries, strobe pins and frames of a case whose relocks cut BX checks."""

    def __init__(self, s):
        super().__init__(s)
        self.segments = [(0, 0)]  # (boundary cycle, DUT crossing) where each stretch of the grid starts
        self.relocks = []
        self.wrong = set()  # DUT crossings that read a frame with a wrong BX
        self.rounds = []

    def boundary(self, n):
        cycle, first = [segment for segment in self.segments if segment[1] <= n][-1]
        return cycle + CYCLES * (n - first)

    def crossing_at(self, t):
        cycle, first = [segment for segment in self.segments if segment[0] <= t][-1]
        return first + (t - cycle) // CYCLES

    def swap(self, t, writes):
        """Shadow writes and SWAP_CMD from setup cycle t; returns X."""
        for addr, data in writes:
            self.write(t, addr, data)
            t += 2
        self.write(t, SWAP_CMD, 1)
        access = t + 1
        return self.crossing_at(access + 3 + CYCLES - 1)

    def round(self, c, offset, limit, reads):
        """Relock boundary F = P + offset, with P the boundary of DUT crossing c, and reads around it."""
        start = self.boundary(c)
        relock = start + offset
        self.write(self.boundary(c - 3) + 1, IRQ_STATUS, FULL)
        self.wrong.add(c)
        if limit == 2:
            self.wrong.add(c - 1)
        tags = []
        for shift, kind, m in reads:
            tag = (len(self.rounds), shift, kind, m)
            self.read(relock + shift, self.register(kind, m), tag)
            tags.append(tag)
        self.segments.append((relock, c + 1))
        self.relocks.append(relock)
        self.rounds.append({"start": start, "relock": relock, "offset": offset, "limit": limit, "tags": tags})

    # OUTPUT
    def emit(self, end):
        s = self.s
        last = self.crossing_at(CYCLES * end)

        # STROBE PINS
        # The regular strobes between the three of a relock would end their
        # run, so they are left out.
        pins = {self.boundary(n) - 1 for n in range(last + 1)}
        for relock in self.relocks:
            pins = {pin for pin in pins if not relock - CYCLES * 2 - 1 < pin < relock - 1}
            pins |= {relock - 1 - CYCLES * i for i in range(3)}
        for k in range(end + 1):
            if CYCLES * k - 1 not in pins:
                s.command("N", k)
        for pin in sorted(pins):
            if pin % CYCLES != CYCLES - 1:
                s.command("S", pin // CYCLES, pin % CYCLES)

        # FRAMES
        # A frame of module 1 that two delays would read is left out, and so
        # are frames in the short crossings cut by a relock.
        codes = [0x2A] * 48
        full = [b for b in range(last - 1) if self.boundary(b + 1) - self.boundary(b) == CYCLES]
        for b, m, n in self.frame_readers(full):
            bx = (n + (5 if n in self.wrong else 0)) % (vm.BX_MAX + 1)
            k, p = divmod(self.boundary(b) + 2, CYCLES)
            s.frame(k, p, m, codes, bx=bx)

        place_ops(self)


def cut_rule(plan, n_modules):
    """Module fields of every read as the relock rule gives them, independent of the model."""
    wanted = {}
    totals = [0] * n_modules
    for entry in plan.rounds:
        start, relock, limit = entry["start"], entry["relock"], entry["limit"]
        for m in range(n_modules):
            # c - 2 matches, c - 1 matches or mismatches, c mismatches unless
            # cut, and crossing c + 1 reads a flushed slot.
            checks = [(start - 2 * CYCLES + 3 * m, "match"),
                      (start - CYCLES + 3 * m, "mismatch" if limit == 2 else "match")]
            if start + 3 * m < relock:
                checks.append((start + 3 * m, "mismatch"))
            checks.append((relock + 3 * m, "empty"))
            for tag in entry["tags"]:
                _, shift, kind, module = tag
                if module not in (None, m):
                    continue
                t = relock + shift
                masked = misaligned = rise = False
                run = counted = 0
                for check, result in checks:
                    if check + 1 > t:
                        break
                    masked = result != "match"
                    run = run + 1 if result == "mismatch" else 0
                    if result == "match":
                        misaligned = False
                    if result == "mismatch" and check + 2 <= t:
                        counted += 1
                    if run >= limit and not misaligned:
                        misaligned = True
                        rise = rise or check + 2 <= t
                if kind == "STATUS":
                    field = wanted.setdefault(tag, [0, 0])
                    field[0] |= (masked << (4 + m)) | (misaligned << (8 + m))
                    field[1] |= 0x110 << m
                elif kind == "IRQ":
                    field = wanted.setdefault(tag, [0, 0])
                    field[0] |= rise << (20 + m)
                    field[1] |= 1 << (20 + m)
                else:
                    wanted[tag] = [totals[m] + counted, FULL]
            totals[m] += sum(result == "mismatch" for _, result in checks)
    return wanted


def case_relock_check_cut(s):
    plan = CutPlan(s)
    rounds = cut_reads(s.n_modules)
    c = 4
    link, delay = 3, 0
    for limit, block_delay in CUT_BLOCKS:
        writes = []
        if limit != link:
            writes.append((G_LINK, 0x033 | limit << 8))
        if block_delay != delay:
            writes.append((page(1, 0x00), mode_word(1, delay=block_delay)))
        link, delay = limit, block_delay
        x = plan.swap(plan.boundary(c) + 1, writes)
        plan.delays.append((x, [0, delay, 0]))
        c = x + 6
        for offset in range(1, CYCLES):
            for reads in rounds:
                plan.round(c, offset, limit, reads)
                c += CUT_ROUND
    end = (plan.boundary(c) + CYCLES - 1) // CYCLES
    plan.emit(end)
    s.command("Q", end)

    def check(model, expect):
        found = [CYCLES * int(line.split()[1]) + int(line.split()[2]) for line in expect if line.startswith("R ")]
        if found != plan.relocks:
            raise ValueError("relock boundaries %s, not %s" % (found[:4], plan.relocks[:4]))
        require_prompt_ops(plan, expect)
        for tag, (value, mask) in cut_rule(plan, s.n_modules).items():
            seen = apb_result(expect, plan.index[tag]) & mask
            if seen != value:
                raise ValueError("round %d, F %+d, %s of module %s reads %x, not %x" % (
                    tag[0], tag[1], tag[2], tag[3], seen, value))
        cut = sum(entry["start"] + 3 * m >= entry["relock"] for entry in plan.rounds for m in range(s.n_modules))
        return "%d relocks, %d reads as the rule gives them, %d module checks cut" % (
            len(plan.relocks), len(plan.index), cut)
    s.require(check)


# RELOCK AT A DEADLINE DROP
DEADLINE_PHASES = ((16, (1, 2, 3, 4, 5, 6, 7, 1, 8)), (6, (1, 2, 6, 3, 7, 4, 5, 8)))
DEADLINE_SETTLE = {16: 30, 6: 16}  # crossings after a flush until queued records reach their deadlines again
DEADLINE_PATTERNS = (row_pattern((4, 2, 2)), row_pattern((3, 3, 0)), row_pattern((5, 1, 2)), row_pattern((2, 2, 2)))


class DeadlineProbe(vm.Model):
    """Reference model that logs the records each allocation drops at their deadline, and every flush."""

    def __init__(self, n_modules, n_lanes):
        super().__init__(n_modules, n_lanes)
        self.deadline_drops = {}
        self.flush_log = []

    def allocate(self, d):
        dropped = [(m, record.bx) for m, module in enumerate(self.modules) for record in module.queue
                   if not record.gone() and record.deadline < d]
        self.deadline_drops[d] = (self.now, dropped)
        super().allocate(d)

    def flush(self):
        self.flush_log.append((self.now, self.crossing))
        super().flush()


def deadline_stimulus(s, moves, swap_at, end):
    """Modules 0 and 1 flood at L = 16, and the swap in crossing swap_at sets L = 6 for the later moves."""
    modes = {0: mode_word(3, threshold=THRESHOLD), 1: mode_word(3, threshold=THRESHOLD), 2: mode_word(2, count=4)}
    quotas = {0: quota_word(2, 3, 1), 1: quota_word(2, 3, 1)}
    x = configure(s, 0, modes=modes, quotas=quotas, latency=16, bank=False)
    reads = []
    for k, _ in moves:
        if swap_at is not None and k > swap_at and s.cursor < CYCLES * swap_at:
            configure(s, swap_at, bank=False, latency=6)
        s.at(k + 4, 2)
        reads.append([s.read(page(m, MODULE_COUNTER["TRUNC"])) for m in (0, 1)])
    if swap_at is not None and s.cursor < CYCLES * swap_at:
        configure(s, swap_at, bank=False, latency=6)
    if moves:
        relock_for_good(s, moves, end)
    pattern = threshold_source(s, DEADLINE_PATTERNS)
    source = batch_source(s, 64)
    s.stream(x - 5, end - 6, range(3), lambda k, m: source(k, m) if m == 2 else pattern(k, m))
    return reads


def deadline_move(probe, earliest, phase):
    """The strobe move whose relock boundary falls in the given phase of the first crossing from earliest on
    whose following allocation drops a record at its deadline."""
    for d in sorted(probe.deadline_drops):
        start, dropped = probe.deadline_drops[d]
        if start < CYCLES * (earliest + 2) or not dropped:
            continue
        k, pin = divmod(start + phase - 1, CYCLES)
        if pin > 5:
            raise ValueError("strobe pin phase %d would move the frames out of their crossings" % pin)
        return k - 2, pin
    raise ValueError("no deadline drop from crossing %d on" % earliest)


def case_relock_deadline_l16(s):
    # Each relock is placed from a model run of the stimulus so far. The two
    # wrong strobes before it change nothing but the strobe error count, so
    # the allocations up to its boundary stay as that run found them.
    moves, swap_at, earliest = [], None, 40
    for latency, phases in DEADLINE_PHASES:
        if latency == 6:
            swap_at = moves[-1][0] + 8
            earliest = swap_at + 8 + DEADLINE_SETTLE[6]
        for phase in phases:
            trial = Scenario(s.n_modules, s.n_lanes, 0)
            trial.rng.bit_generator.state = s.rng.bit_generator.state
            end = earliest + 30
            deadline_stimulus(trial, moves, swap_at, end)
            trial.command("Q", max(end, trial.cursor // CYCLES + 3))
            probe = DeadlineProbe(s.n_modules, s.n_lanes)
            probe.run(trial.commands)
            moves.append(deadline_move(probe, earliest, phase))
            earliest = moves[-1][0] + 2 + DEADLINE_SETTLE[latency]

    end = moves[-1][0] + 10
    reads = deadline_stimulus(s, moves, swap_at, end)
    s.at(end - 3, 2)
    s.read(COUNTER["STROBE_ERR"])
    require_bx_match(s)
    s.command("Q", end)
    wanted = [phase for _, phases in DEADLINE_PHASES for phase in phases]

    # BX equals the crossing number here, so a record dropped at deadline
    # c - 1 in the allocation of crossing c gives its L as c - 5 - BX.
    def check(model, expect):
        probe = DeadlineProbe(s.n_modules, s.n_lanes)
        probe.flooding = s.flooding
        if probe.run(s.commands) != expect:
            raise ValueError("the logging model does not give the same expectation")
        sent = {(record[1], record[2]) for record in expected_records(expect)}
        phases, latencies, drops = [], [], 0
        for cycle, crossing in probe.flush_log:
            start, dropped = probe.deadline_drops[crossing]
            if not dropped:
                raise ValueError("the relock at cycle %d cuts an allocation without deadline drops" % cycle)
            if sent & set(dropped):
                raise ValueError("a record dropped at its deadline has a T line: %s" % sorted(sent & set(dropped)))
            phases.append(cycle - start)
            latencies.append(sorted({crossing - 5 - bx for _, bx in dropped}))
            drops += len(dropped)
        if phases != wanted:
            raise ValueError("relock boundary phases %s, not %s" % (phases, wanted))
        if latencies != [[latency] for latency, phases in DEADLINE_PHASES for _ in phases]:
            raise ValueError("latencies of the records dropped in the cut allocations: %s" % latencies)
        totals = [[apb_result(expect, index) for index in row] for row in reads]
        steps = [[now - before for now, before in zip(row, [0, 0] if i == 0 else totals[i - 1])]
                 for i, row in enumerate(totals)]
        if any(step < 1 for row in steps for step in row):
            raise ValueError("a relock adds no truncation: %s" % steps)
        return "%d of %d relocks cut an allocation that drops records at their deadline (%d records), " \
               "boundary phases %s, truncations per relock %s" % (len(phases), len(probe.flush_log), drops, phases,
                                                                 steps)
    s.require(check)


# TRUNCATION COUNT EDGES
EDGE_PROBES = (("TRUNC", 0), ("TRUNC", 1), ("IRQ", 0), ("IRQ", 1), ("CLEAR", 0), ("CLEAR", -1))
EDGE_SPACING = 10  # cycles from a probed edge to any other APB operation outside its own probe
EDGE_QUIET = 4  # cycles before an edge in which the module must count nothing else
TRUNC_BITS = 0x700
SMALL_RECORDS = (row_pattern((4, 2, 2)), row_pattern((3, 3, 3)), row_pattern((5, 1, 2)))
FULL_RECORDS = (row_pattern((16, 16, 16)),)


class TruncProbe(vm.Model):
    """Reference model that logs every truncation count where it lands and every output-side switch that drops."""

    def __init__(self, n_modules, n_lanes):
        super().__init__(n_modules, n_lanes)
        self.landed = {}  # (edge cycle, module) to [sources, TRUNC before, TRUNC after, records]
        self.switches = set()  # (edge cycle, module)
        self.abandoned = set()  # relock boundaries that cut an allocation with drops

    def flush(self):
        if any(action[0] == "trunc" and action[2] == "allocation" and cycle >= self.now
               for cycle, _, _, action in self.bank_events):
            self.abandoned.add(self.now)
        super().flush()

    def count_truncation(self, module, source, crossing):
        value = self.module_counters[module]["TRUNC"]
        entry = self.landed.setdefault((self.event_cycle, module), [set(), value, value, 0])
        super().count_truncation(module, source, crossing)
        entry[0].add(source)
        entry[2] = self.module_counters[module]["TRUNC"]
        entry[3] += 1

    def switch_output(self, d):
        new = self.out_switch[1]
        for m, module in enumerate(self.modules):
            leaving = self.output.module_mode(m) == vm.MODE_THRESHOLD and new.module_mode(m) != vm.MODE_THRESHOLD
            if leaving and any(not record.gone() for record in module.queue):
                self.switches.add((self.now + CYCLES - 1, m))
        super().switch_output(d)

    def edges(self, kind):
        if kind == "switch":
            return {key for key in self.switches if key in self.landed and "allocation" in self.landed[key][0]}
        source = {"deadline": "allocation"}.get(kind, kind)
        return {key for key, entry in self.landed.items() if source in entry[0]}

    def quiet_before(self, cycle, m):
        return not any((cycle - back, m) in self.landed for back in range(1, EDGE_QUIET + 1))


class EdgePlan(PinnedPlan):
    """Traffic writes, and probes pinned around the edges at which truncations count."""

    def __init__(self, s):
        super().__init__(s)
        self.targets = []  # (probe, side, edge cycle, module)

    def settings(self, k, modes, quotas=None, latency=None):
        writes = [(page(m, 0x00), word) for m, word in modes.items()]
        writes += [(page(m, 0x04), word) for m, word in (quotas or {}).items()]
        if latency is not None:
            writes.append((G_LATENCY, latency))
        cycle = CYCLES * k + 1
        for addr, data in writes + [(SWAP_CMD, 1)]:
            self.write(cycle, addr, data)
            cycle += 2
        return swap_marks(cycle - 1)[0] // CYCLES

    def probe(self, kind, side, cycle, m):
        """TRUNC or IRQ_STATUS read in the edge cycle (side 0) or the one after it (side 1), or a CTRL.CLEAR whose
        access cycle is the edge (side 0) or the cycle before (side -1) with reads after it."""
        tag = len(self.targets)
        self.targets.append((kind, side, cycle, m))
        counter = page(m, MODULE_COUNTER["TRUNC"])
        if kind == "TRUNC":
            self.read(cycle + side, counter, (tag, "read"))
        elif kind == "IRQ":
            self.write(cycle - 2, IRQ_STATUS, TRUNC_BITS)
            self.read(cycle + side, IRQ_STATUS, (tag, "read"))
        else:
            self.write(cycle - 3 + side, IRQ_STATUS, TRUNC_BITS)
            self.write(cycle - 1 + side, CTRL, 1 << 8)
            self.read(cycle + 1, counter, (tag, "read"))
            self.read(cycle + 3, IRQ_STATUS, (tag, "irq"))

    def free(self, cycle):
        """No operation within EDGE_SPACING cycles of an edge, so the probe of that edge fits."""
        return all(abs(op[0] - cycle) >= EDGE_SPACING for op in self.ops)


def edge_rule(probe, target, read, irq):
    """Problem with one probe as the rule for its edge gives it, or None."""
    kind, side, cycle, m = target
    sources, before, after, records = probe.landed[(cycle, m)]
    bit = 1 << (8 + m)
    if kind == "TRUNC":
        wanted = (before, after)[side]
        if after == before or read != wanted:
            return "TRUNC reads %d, not %d (%d before the edge, %d after)" % (read, wanted, before, after)
    elif kind == "IRQ":
        if bool(read & bit) != bool(side):
            return "IRQ_STATUS reads %08x" % read
    elif read != (0 if side == 0 else min(records, 0xFFFF)) or not irq & bit:
        return "TRUNC reads %d and IRQ_STATUS %08x after the clear, with %d records" % (read, irq, records)
    return None


def edge_case(kind, traffic, modules):
    """Probes around the truncation edges of one kind that a run of the traffic alone finds."""
    def case(s):
        trial = Scenario(s.n_modules, s.n_lanes, 0)
        trial_plan = EdgePlan(trial)
        end = traffic(trial, trial_plan)
        place_ops(trial_plan)
        trial.command("Q", end)
        found = TruncProbe(s.n_modules, s.n_lanes)
        found.run(trial.commands)

        # Each edge takes the next probe its module still needs.
        plan = EdgePlan(s)
        end = traffic(s, plan)
        wanted = {m: list(EDGE_PROBES) for m in modules}
        for cycle, m in sorted(found.edges(kind)):
            if m in wanted and wanted[m] and found.quiet_before(cycle, m) and plan.free(cycle):
                plan.probe(*wanted[m].pop(0), cycle, m)
        if any(wanted.values()):
            raise ValueError("too few %s edges for the probes: %s left" % (kind, wanted))
        place_ops(plan)
        if kind == "flush":
            s.at(end - 3, 2)
            require_bx_match(s)
        s.command("Q", end)

        def check(model, expect):
            probe = TruncProbe(s.n_modules, s.n_lanes)
            if probe.run(s.commands) != expect:
                raise ValueError("the logging model does not give the same expectation")
            require_prompt_ops(plan, expect)
            edges = probe.edges(kind)
            windows = {}
            for tag, target in enumerate(plan.targets):
                probe_kind, side, cycle, m = target
                if (cycle, m) not in edges or not probe.quiet_before(cycle, m):
                    raise ValueError("no lone %s count of module %d at the edge ending cycle %d" % (kind, m, cycle))
                read = apb_result(expect, plan.index[(tag, "read")])
                irq = apb_result(expect, plan.index[(tag, "irq")]) if probe_kind == "CLEAR" else 0
                problem = edge_rule(probe, target, read, irq)
                if problem:
                    raise ValueError("%s probe %s %+d at cycle %d, module %d: %s" % (
                        kind, probe_kind, side, cycle, m, problem))
                windows[(probe_kind, side)] = windows.get((probe_kind, side), 0) + 1
            cut = len({cycle for _, _, cycle, _ in plan.targets} & probe.abandoned)
            return "%d %s edges (%d with the drops of an abandoned allocation), TRUNC reads in the edge cycle %d " \
                   "and after it %d, IRQ_STATUS %d and %d, CTRL.CLEAR at the edge %d and a cycle earlier %d" % (
                       len(plan.targets), kind, cut, windows.get(("TRUNC", 0), 0), windows.get(("TRUNC", 1), 0),
                       windows.get(("IRQ", 0), 0), windows.get(("IRQ", 1), 0), windows.get(("CLEAR", 0), 0),
                       windows.get(("CLEAR", -1), 0))
        s.require(check)
    return case


def threshold_flood(s, plan, modules=(0, 1, 2), latency=None):
    """Threshold mode with g = cap = 2 on the given modules, so that the queues back up; returns X."""
    modes = {m: mode_word(3, threshold=THRESHOLD) if m in modules else mode_word(0) for m in range(s.n_modules)}
    quotas = {m: quota_word(2, 2, 1) for m in range(s.n_modules)}
    return plan.settings(0, modes, quotas, latency)


def deadline_traffic(s, plan):
    x = threshold_flood(s, plan)
    end = x + 80
    s.stream(0, end - 6, range(3), threshold_source(s, SMALL_RECORDS))
    return end


def write_traffic(s, plan):
    x = threshold_flood(s, plan)
    end = x + 80
    s.stream(0, end - 6, range(3), threshold_source(s, FULL_RECORDS))
    return end


SWITCH_LATENCY = 6
SWITCH_ROUNDS = 13


def switch_traffic(s, plan):
    # Modules 0 and 1 take turns in threshold mode. Each swap takes one out,
    # whose queued records its output-side switch drops, and the other in.
    x = threshold_flood(s, plan, modules=(0,), latency=SWITCH_LATENCY)
    for i in range(1, SWITCH_ROUNDS):
        leaving, joining = 1 - i % 2, i % 2
        x = plan.settings(x + SWITCH_LATENCY + 1, {leaving: mode_word(0), joining: mode_word(3, threshold=THRESHOLD)})
    end = x + SWITCH_LATENCY + 10
    s.stream(0, end - 6, range(3), threshold_source(s, SMALL_RECORDS))
    return end


FLUSH_PINS = (3, 4, 5, 3, 4, 5, 3, 4, 5)
FLUSH_GAP = 26  # crossings between strobe moves, so that records reach their deadlines again


def flush_traffic(s, plan):
    # Each move relocks at its third strobe and again at the third regular
    # strobe after it, and both flushes meet queued records.
    x = threshold_flood(s, plan)
    j = x + FLUSH_GAP
    for pin in FLUSH_PINS:
        move_strobe(s, j, pin, 3)
        s.segments.append((j + 3, s.dut_crossing(j + 2) + 2))
        j += FLUSH_GAP
    end = j + 10
    s.stream(0, end - 6, range(3), threshold_source(s, SMALL_RECORDS))
    return end


CASES = {
    "enc_showers": (3, 7, 11, case_enc_showers),
    "enc_latency_6": (3, 7, 12, latency_case(6)),
    "enc_latency_16": (3, 7, 13, latency_case(16)),
    "full_scale": (3, 7, 14, case_full_scale),
    "link_errors": (3, 7, 15, case_link_errors),
    "delay_sweep": (3, 7, 16, case_delay_sweep),
    "bcr_in_flight": (3, 7, 17, case_bcr_in_flight),
    "reset_mid_traffic": (3, 7, 18, case_reset_mid_traffic),
    "bank_swap_dense": (3, 7, 19, case_bank_swap_dense),
    "apb_around_swap": (3, 7, 20, case_apb_around_swap),
    "thr_entries": (3, 7, 21, case_thr_entries),
    "thr_mixed": (3, 7, 22, case_thr_mixed),
    "thr_lanes_4": (3, 4, 23, case_thr_lanes),
    "thr_lanes_8": (3, 8, 24, case_thr_lanes),
    "thr_flood": (3, 7, 25, case_thr_flood),
    "thr_flood_quota": (3, 7, 26, case_thr_flood_quota),
    "thr_mode_change": (3, 7, 27, case_thr_mode_change),
    "latency_8_to_6": (3, 7, 28, latency_change_case(8, 6)),
    "latency_6_to_16": (3, 7, 29, latency_change_case(6, 16)),
    "back_to_back_swaps": (3, 7, 30, case_back_to_back_swaps),
    "refused_swaps": (3, 7, 31, case_refused_swaps),
    "swap_while_busy": (3, 7, 32, case_swap_while_busy),
    "topn": (3, 7, 33, case_topn),
    "registers": (3, 7, 34, case_registers),
    "registers_m2": (2, 5, 35, case_registers),
    "tmr_upsets": (3, 7, 36, case_tmr_upsets),
    "double_bit": (3, 7, 37, case_double_bit),
    "scrub_double": (3, 7, 44, case_scrub_double),
    "scrub_fix_clear": (3, 7, 87, case_scrub_fix_clear),
    "fixed_latency_100k": (3, 7, 38, case_fixed_latency_100k),
    "strobe_errors": (3, 7, 39, case_strobe_errors),
    "first_strobe": (3, 7, 45, case_first_strobe),
    "relock": (3, 7, 46, case_relock),
    "bcr_strobe": (3, 7, 47, case_bcr_strobe),
    "apb_after_reset": (3, 7, 48, case_apb_after_reset),
    "relock_threshold": (3, 7, 49, case_relock_threshold),
    "review_quiet_to_threshold": (3, 7, 40, case_review_quiet_to_threshold),
    "review_deadline_order": (3, 7, 41, case_review_deadline_order),
    "review_drr_shares": (3, 8, 42, case_review_drr_shares),
    "review_bcr_threshold_bx": (3, 7, 43, case_review_bcr_threshold_bx),
    "review_t3_swap_relock": (3, 7, 60, case_review_t3_swap_relock),
    "review_t4_bcr_stopped": (3, 7, 61, case_review_t4_bcr_stopped),
    "review_t5_trunc_edges": (3, 7, 62, case_review_t5_trunc_edges),
    "review_t6_frame_at_relock": (3, 7, 63, case_review_t6_frame_at_relock),
    "review_t7_discard_relock": (3, 7, 64, case_review_t7_discard_relock),
    "review_t1_swap_stopped": (3, 7, 65, case_review_t1_swap_stopped),
    "stall_bank_hold": (3, 7, 66, case_stall_bank_hold),
    "stall_settings_pending": (3, 7, 67, case_stall_settings_pending),
    "reset_stalled_access": (3, 7, 70, case_reset_stalled_access),
    "stall_pslverr_shadow": (3, 7, 71, case_stall_pslverr_shadow),
    "stall_pslverr_shadow_m2": (2, 5, 72, case_stall_pslverr_shadow),
    "stall_refused_bank": (3, 7, 73, case_stall_refused_bank),
    "swap_status_in_x": (3, 7, 93, case_swap_status_in_x),
    "swap_status_in_x_m1_l4": (1, 4, 94, case_swap_status_in_x),
    "swap_status_in_x_m2_l8": (2, 8, 95, case_swap_status_in_x),
    "apb_reset_cut": (3, 7, 96, case_apb_reset_cut),
    "apb_reset_cut_m1_l4": (1, 4, 97, case_apb_reset_cut),
    "apb_reset_cut_m2_l8": (2, 8, 98, case_apb_reset_cut),
    "output_switch_reads": (3, 7, 74, case_output_switch_reads),
    "discard_relock_16_to_6": (3, 7, 75, discard_case(16, 6, "encoder")),
    "discard_relock_8_to_6": (3, 7, 76, discard_case(8, 6, "encoder")),
    "discard_relock_topn_16_to_6": (3, 7, 77, discard_case(16, 6, "topn")),
    "discard_relock_topn_8_to_6": (3, 7, 78, discard_case(8, 6, "topn")),
    "discard_relock_to_threshold": (3, 7, 79, discard_case(16, 6, "threshold")),
    "realign_word_cycle": (3, 7, 80, case_realign_word_cycle),
    "werr_info_slices": (3, 7, 81, case_werr_info_slices),
    "bx_wrap": (3, 7, 82, case_bx_wrap),
    "zero_counts": (3, 7, 83, case_zero_counts),
    "drr_cap_clip": (3, 7, 84, case_drr_cap_clip),
    "status_bit_cycles": (3, 7, 85, case_status_bit_cycles),
    "relock_check_cut": (3, 7, 86, case_relock_check_cut),
    "relock_deadline_l16": (3, 7, 88, case_relock_deadline_l16),
    "trunc_edge_deadline": (3, 7, 89, edge_case("deadline", deadline_traffic, (0, 1, 2))),
    "trunc_edge_write": (3, 7, 90, edge_case("write", write_traffic, (0, 1, 2))),
    "trunc_edge_switch": (3, 7, 91, edge_case("switch", switch_traffic, (0, 1))),
    "trunc_edge_flush": (3, 7, 92, edge_case("flush", flush_traffic, (0, 1, 2))),
    "latency_two_swaps": (3, 7, 93, two_swap_case(12)),
    "latency_two_swaps_modes": (3, 7, 94, two_swap_case(12, TWO_SWAP_MODES)),
    "latency_two_swaps_replace": (3, 7, 95, two_swap_case(8)),
    "latency_two_swaps_relock": (3, 7, 96, case_latency_two_swaps_relock),
    "latency_two_swaps_m1_l4": (1, 4, 97, two_swap_case(12)),
    "latency_two_swaps_m2_l8": (2, 8, 98, two_swap_case(12)),
}
for _modules in range(1, 4):
    for _lanes in range(4, 9):
        CASES["sweep_m%d_l%d" % (_modules, _lanes)] = (_modules, _lanes, 100 + 10 * _modules + _lanes, sweep_case)


# OUTPUT
def build(name, seed=None):
    n_modules, n_lanes, default_seed, function = CASES[name]
    scenario = Scenario(n_modules, n_lanes, default_seed if seed is None else seed)
    function(scenario)
    last = scenario.cursor // CYCLES + 3
    scenario.commands = [("Q", max(c[1], last)) if c[0] == "Q" else c for c in scenario.commands]
    model = vm.Model(n_modules, n_lanes)
    model.flooding = scenario.flooding
    expect = model.run(scenario.commands)
    if model.notes["other_truncations"]:
        raise ValueError("%s: the model flags %d truncations of modules that do not flood" % (
            name, model.notes["other_truncations"]))
    scenario.results = [check(model, expect) for check in scenario.checks]
    refused = [swap for swap in model.swap_log if swap[1]]
    if refused and not scenario.refusing:
        raise ValueError("%s: swaps refused by the model: %s" % (name, refused))
    return scenario, model, expect


STIMULUS_WRITERS = {"V": lambda command: "V %d %d %d %d %d" % command[1:]}


def stimulus_lines(scenario):
    return case_file.stimulus_lines((scenario.n_modules, scenario.n_lanes), scenario.commands, STIMULUS_WRITERS)


def main():
    args = case_file.case_arguments(__doc__, CASES)
    if args is None:
        return
    scenario, model, expect = build(args.name, args.seed)
    case_file.write_case(args.out, stimulus_lines(scenario), expect)
    notes = model.notes
    print("%s: %d stimulus lines, %d expectation lines, %d fixed records checked" % (
        args.name, len(scenario.commands) + 1, len(expect), notes["fixed_checked"]))
    if notes["flip_to_fix"]:
        gap = max(notes["scrub_worst_gap"], notes["flip_to_fix"]) / CYCLES
        print("worst scrub gap per word: %.1f crossings (limit 256)" % gap)
        if gap >= 256:
            sys.exit("scrub gap above the limit")
    if notes["over_demand"]:
        print("utilization over demand: %.4f over %d crossings" % (
            notes["pool_used"] / notes["pool_words"], notes["over_demand"]))
    for line in scenario.results:
        print(line)
    if scenario.flooding is not None:
        print("truncation flags of the modules that do not flood: %d" % notes["other_truncations"])


if __name__ == "__main__":
    main()
