"""Stimulus and expected outputs for the input unit testbench."""

import argparse
import random

MAX_MODULES = 3
PHASES = 9
SLOTS = 8
CELLS = 48
BX_MAX = 3563
SYNC = 0xA5C3
FRAME_WORDS = 6
# A beat read in cycle t leaves in cycle t + 3, and status and events show one cycle after
# the cycle that decided them.
BEAT_DELAY = 3
RESET_CYCLES = 4
MASK64 = (1 << 64) - 1


# FRAME FORMAT

def crc8(bits):
    """CRC-8, polynomial 0x07, init 0, MSB first over a string of '0' and '1'."""
    crc = 0
    for bit in bits:
        feedback = ((crc >> 7) & 1) ^ int(bit)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def frame_words(bx, codes, reserved=0, corrupt_crc=False, sync=SYNC):
    """Return the six link words of one frame (word 0 first)."""
    body = "".join(format(code, "07b") for code in codes)
    head = format(sync, "016b") + format(bx, "012b") + format(reserved, "012b")
    crc = crc8(head + body)
    if corrupt_crc:
        crc ^= 1 << random.randrange(8)
    bits = head + format(crc, "08b") + body
    assert len(bits) == 384
    return [int(bits[64 * i:64 * i + 64], 2) for i in range(FRAME_WORDS)]


def frame_fields(words):
    """Split six words into (sync ok, crc ok, bx, codes)."""
    bits = "".join(format(word, "064b") for word in words)
    sync_ok = int(bits[0:16], 2) == SYNC
    crc_ok = crc8(bits[0:40] + bits[48:384]) == int(bits[40:48], 2)
    bx = int(bits[16:28], 2)
    codes = [int(bits[48 + 7 * i:55 + 7 * i], 2) for i in range(CELLS)]
    return sync_ok, crc_ok, bx, codes


def calibrate(code, cal, shift):
    exponent, mantissa = code >> 3, code & 7
    lin = mantissa if exponent == 0 else (8 + mantissa) << (exponent - 1)
    return min(255, (lin * cal) >> shift)


# SETTINGS

class ModCfg:
    def __init__(self, rng, full_scale=False):
        self.mode = rng.choice([0, 1, 1, 2, 3, 3])
        self.top_n = rng.randrange(16)
        self.threshold = rng.randrange(256)
        self.cal_shift = rng.randrange(3) if full_scale else rng.randrange(16)
        self.delay = rng.randrange(7)
        if full_scale:
            self.cal = [rng.choice([255, 255, rng.randrange(256)]) for _ in range(CELLS)]
        else:
            self.cal = [rng.randrange(256) for _ in range(CELLS)]

    def packed(self):
        return ((self.mode << 19) | (self.top_n << 15) | (self.threshold << 7)
                | (self.cal_shift << 3) | self.delay)

    def cal_packed(self):
        value = 0
        for cell in reversed(range(CELLS)):
            value = (value << 8) | self.cal[cell]
        return value


class GlobCfg:
    def __init__(self, rng):
        self.latency = rng.randrange(32)
        self.bcr_delay = rng.randrange(16)
        self.lock_count = rng.choice([0, 1, 2, 3, 3, 4])
        self.unlock_count = rng.choice([0, 1, 2, 3, 3, 5])
        self.mismatch_count = rng.choice([0, 1, 2, 3, 3, 4])

    def packed(self):
        return ((self.latency << 16) | (self.bcr_delay << 12) | (self.lock_count << 8)
                | (self.unlock_count << 4) | self.mismatch_count)


# TIMER AND SETTINGS SCHEDULE

class Cycle:
    """Inputs of one cycle."""

    def __init__(self):
        self.rst_n = 1
        self.run = 0
        self.phase = 0
        self.crossing = 0
        self.bx = 0
        self.flush = 0
        self.valid = [0] * MAX_MODULES
        self.data = [0] * MAX_MODULES
        self.realign = [0] * MAX_MODULES
        self.glob = None
        self.bank = 0
        self.mods = None


def build_timer(rng, cycles, knobs):
    """Timer, reset and settings for every cycle."""
    out = []
    glob = GlobCfg(rng)
    mods = [ModCfg(rng, knobs["full_scale"]) for _ in range(MAX_MODULES)]
    bank = 0
    run = False
    phase = 0
    crossing = rng.choice([0, rng.randrange(1 << 16), 0xFFF0])
    bx = rng.randrange(BX_MAX + 1)
    start_at = RESET_CYCLES + rng.randrange(40)
    reset_at = None
    if knobs["mid_reset"]:
        reset_at = rng.randrange(cycles // 3, 2 * cycles // 3)
    for t in range(cycles):
        cyc = Cycle()
        boundary = False
        flush = False
        if t < RESET_CYCLES or (reset_at is not None and reset_at <= t < reset_at + 3):
            cyc.rst_n = 0
            run = False
            if reset_at is not None and t == reset_at:
                start_at = t + 3 + rng.randrange(30)
        elif not run:
            if t >= start_at:
                run = True
                phase = 0
                boundary = True
        else:
            if phase != 0 and rng.random() < knobs["p_relock"]:
                flush = True
                phase = 0
            else:
                phase = (phase + 1) % PHASES
            if phase == 0:
                boundary = True
                crossing = (crossing + 1) & 0xFFFF
                if rng.random() < knobs["p_bcr"]:
                    bx = 0
                else:
                    bx = 0 if bx == BX_MAX else bx + 1
        # settings change only at a boundary or while the timer is stopped
        if (boundary or not run) and rng.random() < knobs["p_swap"]:
            if rng.random() < 0.3:
                glob = GlobCfg(rng)
            bank = rng.randrange(2)
            mods = list(mods)
            mods[rng.randrange(MAX_MODULES)] = ModCfg(rng, knobs["full_scale"])
        cyc.run = int(run)
        cyc.phase = phase if run else rng.randrange(PHASES)
        cyc.crossing = crossing if run else rng.randrange(1 << 16)
        cyc.bx = bx if run else rng.randrange(1 << 12)
        cyc.flush = int(flush)
        cyc.glob = glob
        cyc.bank = bank
        cyc.mods = mods
        out.append(cyc)
    return out


def future_bx(timer, t, ahead):
    """BX of the crossing that starts at the ahead-th boundary after cycle t, or None."""
    seen = 0
    for u in range(t + 1, len(timer)):
        if timer[u].run and timer[u].phase == 0 and timer[u].rst_n:
            seen += 1
            if seen == ahead:
                return timer[u].bx
    return None


# LINK STREAMS

def build_links(rng, timer, knobs):
    """Fill valid, data and realign for every module."""
    cycles = len(timer)
    for module in range(MAX_MODULES):
        start_phase = rng.randrange(PHASES)
        t = RESET_CYCLES
        while t < cycles:
            cyc = timer[t]
            if rng.random() < knobs["p_realign"]:
                cyc.realign[module] = 1
            if rng.random() < knobs["p_garbage"]:
                word = rng.getrandbits(64)
                if rng.random() < 0.3:
                    word = (SYNC << 48) | (word & ((1 << 48) - 1))
                cyc.valid[module] = 1
                cyc.data[module] = word
                t += 1
                continue
            if not (cyc.phase == start_phase or not cyc.run) or rng.random() < 0.1:
                if rng.random() < 0.02:
                    start_phase = rng.randrange(PHASES)
                cyc.data[module] = rng.getrandbits(64)
                t += 1
                continue
            # plan the word cycles of one frame
            plan = []
            u = t
            while len(plan) < FRAME_WORDS and u < cycles:
                if rng.random() >= knobs["p_gap"]:
                    plan.append(u)
                u += 1
            if len(plan) < FRAME_WORDS:
                break
            delay = timer[plan[-1]].mods[module].delay
            bx = future_bx(timer, plan[-1], 1 + delay)
            if bx is None or rng.random() < knobs["p_bx_err"]:
                bx = rng.randrange(1 << 12)
            if knobs["full_scale"] and rng.random() < 0.3:
                codes = [0x7F] * CELLS
            else:
                codes = [rng.randrange(128) for _ in range(CELLS)]
            sync = SYNC if rng.random() >= knobs["p_sync_err"] else rng.getrandbits(16)
            words = frame_words(bx, codes, rng.getrandbits(12),
                                rng.random() < knobs["p_crc_err"], sync)
            for u, word in zip(plan, words):
                timer[u].valid[module] = 1
                timer[u].data[module] = word
            for u in range(t, plan[-1] + 1):
                if u not in plan:
                    timer[u].data[module] = rng.getrandbits(64)
                if u > t and rng.random() < knobs["p_realign"]:
                    timer[u].realign[module] = 1
            t = plan[-1] + 1


# UNIT MODEL

class Aligner:
    def __init__(self):
        self.locked = False
        self.words = []
        self.streak = 0

    def step(self, valid, word, realign, lock_count, unlock_count):
        """Return (frame to store or None, crc_err, lock_loss)."""
        if realign:
            self.__init__()
            return None, 0, 1
        if not valid:
            return None, 0, 0
        if not self.words:
            if self.locked or (word >> 48) == SYNC:
                self.words = [word]
            return None, 0, 0
        self.words.append(word)
        if len(self.words) < FRAME_WORDS:
            return None, 0, 0
        sync_ok, crc_ok, bx, codes = frame_fields(self.words)
        self.words = []
        good = sync_ok and crc_ok
        if self.locked:
            if good:
                self.streak = 0
                return (bx, codes), 0, 0
            self.streak += 1
            if self.streak >= max(1, unlock_count):
                self.locked = False
                self.streak = 0
                return None, 1, 1
            return None, 1, 0
        if not good:
            self.streak = 0
            return None, 0, 0
        self.streak += 1
        if self.streak >= max(1, lock_count):
            self.locked = True
            self.streak = 0
            return (bx, codes), 0, 0
        return None, 0, 0


class InputModel:
    def __init__(self, n_modules):
        self.n = n_modules
        self.reset()

    def reset(self):
        self.aligners = [Aligner() for _ in range(self.n)]
        self.slot_valid = [[False] * SLOTS for _ in range(self.n)]
        self.slot_frame = [[None] * SLOTS for _ in range(self.n)]
        self.masked = [0] * self.n
        self.misaligned = [0] * self.n
        self.mismatches = [0] * self.n
        self.beats = {}

    def step(self, t, cyc):
        """Apply the inputs of cycle t; return the events shown in cycle t + 1."""
        events = {"crc_err": [0] * self.n, "lock_loss": [0] * self.n,
                  "bx_mismatch": [0] * self.n}
        if not cyc.rst_n:
            self.reset()
            return events
        # beats in flight are dropped by a flush
        if cyc.flush:
            for when in (t + 1, t + 2):
                self.beats.pop(when, None)

        # reads of this cycle see the slots before this cycle's writes
        if cyc.run and cyc.phase < 3 * self.n:
            module, slot_cycle = divmod(cyc.phase, 3)
            cfg = cyc.mods[module]
            slot = (cyc.crossing - 1 - cfg.delay) % SLOTS
            valid = self.slot_valid[module][slot] and not cyc.flush
            mismatch = valid and self.slot_frame[module][slot][0] != cyc.bx
            masked = (not valid) or mismatch or cfg.mode == 0
            if slot_cycle == 0:
                self.masked[module] = int(masked)
                events["bx_mismatch"][module] = int(mismatch)
                if mismatch:
                    self.mismatches[module] += 1
                    if self.mismatches[module] >= max(1, cyc.glob.mismatch_count):
                        self.misaligned[module] = 1
                else:
                    self.mismatches[module] = 0
                    if valid:
                        self.misaligned[module] = 0
            if masked:
                cells = [0] * 16
            else:
                codes = self.slot_frame[module][slot][1]
                cells = [calibrate(codes[16 * slot_cycle + n], cfg.cal[16 * slot_cycle + n],
                                   cfg.cal_shift) for n in range(16)]
            self.beats[t + BEAT_DELAY] = {
                "mod": module, "slot_cycle": slot_cycle, "crossing": cyc.crossing,
                "bx": cyc.bx, "bank": cyc.bank, "masked": int(masked),
                "due": (cyc.crossing + cyc.glob.latency) & 0xFFFF, "mode": cfg.mode,
                "delay": cfg.delay, "top_n": cfg.top_n, "threshold": cfg.threshold, "cells": cells}

        # delay-line slot ownership
        if cyc.flush:
            for module in range(self.n):
                self.slot_valid[module] = [False] * SLOTS
        if cyc.run and cyc.phase == 0:
            for module in range(self.n):
                self.slot_valid[module][cyc.crossing % SLOTS] = False

        for module in range(self.n):
            frame, crc_err, lock_loss = self.aligners[module].step(
                cyc.valid[module], cyc.data[module], cyc.realign[module],
                cyc.glob.lock_count, cyc.glob.unlock_count)
            events["crc_err"][module] = crc_err
            events["lock_loss"][module] = lock_loss
            if frame is not None and cyc.run:
                self.slot_valid[module][cyc.crossing % SLOTS] = True
                self.slot_frame[module][cyc.crossing % SLOTS] = frame
        return events


# FILES

KNOB_SETS = {
    "clean": dict(p_gap=0.15, p_crc_err=0.0, p_sync_err=0.0, p_bx_err=0.0, p_garbage=0.0,
                  p_realign=0.0, p_relock=0.0, p_bcr=0.01, p_swap=0.05, full_scale=False,
                  mid_reset=False),
    "errors": dict(p_gap=0.3, p_crc_err=0.08, p_sync_err=0.04, p_bx_err=0.1, p_garbage=0.03,
                   p_realign=0.002, p_relock=0.0, p_bcr=0.02, p_swap=0.05, full_scale=False,
                   mid_reset=False),
    "relock": dict(p_gap=0.2, p_crc_err=0.03, p_sync_err=0.0, p_bx_err=0.03, p_garbage=0.01,
                   p_realign=0.001, p_relock=0.01, p_bcr=0.05, p_swap=0.08, full_scale=False,
                   mid_reset=True),
    "full_scale": dict(p_gap=0.1, p_crc_err=0.0, p_sync_err=0.0, p_bx_err=0.0, p_garbage=0.0,
                       p_realign=0.0, p_relock=0.0, p_bcr=0.0, p_swap=0.05, full_scale=True,
                       mid_reset=False),
}


def write_case(seed, kind, n_modules, cycles, stim_path, expect_path):
    rng = random.Random(seed)
    random.seed(seed + 1)
    knobs = KNOB_SETS[kind]
    timer = build_timer(rng, cycles, knobs)
    build_links(rng, timer, knobs)
    model = InputModel(n_modules)
    shown = {"locked": [0] * n_modules, "masked": [0] * n_modules,
             "misaligned": [0] * n_modules, "crc_err": [0] * n_modules,
             "lock_loss": [0] * n_modules, "bx_mismatch": [0] * n_modules}
    counts = {"beats": 0, "unmasked": 0, "unmasked by delay": [0] * 7, "crc_err": 0, "lock_loss": 0, "bx_mismatch": 0}
    reset_seen = 0
    with open(stim_path, "w") as stim, open(expect_path, "w") as expect:
        for t, cyc in enumerate(timer):
            # outputs of cycle t come from the inputs before it
            check = int(reset_seen >= 2 and t >= 3)
            beat = model.beats.pop(t, None)
            bits = lambda values: sum(v << i for i, v in enumerate(values))
            line = [check, bits(shown["locked"]), bits(shown["masked"]),
                    bits(shown["misaligned"]), bits(shown["crc_err"]),
                    bits(shown["lock_loss"]), bits(shown["bx_mismatch"])]
            if beat is None:
                line += [0] * 12
            else:
                cells = 0
                for n in reversed(range(16)):
                    cells = (cells << 8) | beat["cells"][n]
                line += [1, beat["mod"], beat["slot_cycle"], beat["crossing"], beat["bx"],
                         beat["bank"], beat["masked"], beat["due"], beat["mode"],
                         beat["top_n"], beat["threshold"], cells]
                counts["beats"] += 1
                counts["unmasked"] += 1 - beat["masked"]
                if not beat["masked"]:
                    counts["unmasked by delay"][beat["delay"]] += 1
            expect.write(" ".join(format(v, "x") for v in line) + "\n")

            fields = [cyc.rst_n, cyc.run, cyc.phase, cyc.crossing, cyc.bx, cyc.flush,
                      bits(cyc.valid), *cyc.data, bits(cyc.realign), cyc.glob.packed(),
                      cyc.bank, *[m.packed() for m in cyc.mods],
                      *[m.cal_packed() for m in cyc.mods]]
            stim.write(" ".join(format(v, "x") for v in fields) + "\n")

            events = model.step(t, cyc)
            if not cyc.rst_n:
                reset_seen += 1
                model.beats = {}
            shown["locked"] = [int(a.locked) for a in model.aligners]
            shown["masked"] = list(model.masked)
            shown["misaligned"] = list(model.misaligned)
            for key in ("crc_err", "lock_loss", "bx_mismatch"):
                shown[key] = events[key]
                counts[key] += sum(events[key])
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--kind", choices=sorted(KNOB_SETS), required=True)
    parser.add_argument("--modules", type=int, default=3)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    counts = write_case(args.seed, args.kind, args.modules, args.cycles, args.stim, args.expect)
    print(f"case {args.kind} seed {args.seed} modules {args.modules}: "
          + ", ".join(f"{key} {value}" for key, value in counts.items()))


if __name__ == "__main__":
    main()
