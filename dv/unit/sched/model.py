#!/usr/bin/env python3
"""Scheduler scenarios and expected lanes, modelled from the interface specification.

The model works crossing by crossing: records are written during the crossing
after their input crossing, the allocation of crossing x runs during x - 1, and
every lane word of every crossing is predicted.
"""

import argparse
import collections
import random
import sys

DISABLED, ENCODER, TOPN, THRESHOLD = 0, 1, 2, 3
REGION_ENTRIES = 256
DESCRIPTORS = 16
BX_MAX = 3563
END_RESET = 5  # the testbench resets over the last cycles of a case

# triplicated registers of the scheduler, in the order the testbench numbers them
RING_ENTRIES = 16
GLOBAL_TARGETS = 7 + RING_ENTRIES
MODULE_TARGETS = 4 + DESCRIPTORS + RING_ENTRIES + 7


def fixed_words(mode, top_n):
    if mode == ENCODER:
        return 2
    if mode == TOPN:
        return (13 * top_n + 31) // 32
    return 0


class Settings:
    def __init__(self, n_modules, latency, modes, top_n, g, cap, q):
        self.n_modules = n_modules
        self.latency = latency
        self.modes = list(modes)
        self.top_n = list(top_n)
        self.g = list(g)
        self.cap = list(cap)
        self.q = list(q)

    def fixed(self, m):
        return fixed_words(self.modes[m], self.top_n[m])

    def valid(self, n_lanes):
        f = sum(self.fixed(m) for m in range(self.n_modules))
        gs = sum(self.g[m] for m in range(self.n_modules) if self.modes[m] == THRESHOLD)
        if 1 + f + gs > n_lanes:
            return False
        for m in range(self.n_modules):
            if self.modes[m] == THRESHOLD:
                if self.g[m] < 2 or self.g[m] > self.cap[m] or self.q[m] < 1:
                    return False
            if self.modes[m] == TOPN and not 1 <= self.top_n[m] <= 12:
                return False
        return 6 <= self.latency <= 16


class Scenario:
    """Input-side and output-side settings over time, plus record contents."""

    def __init__(self, name, n_modules, n_lanes, crossings, seed):
        self.name = name
        self.n_modules = n_modules
        self.n_lanes = n_lanes
        self.crossings = crossings
        self.rng = random.Random(seed)
        self.swaps = []  # (X, Settings)
        self.flushes = set()
        self.cut = {}  # relock crossing -> phases its predecessor keeps
        self.mask_prob = 0.0
        self.count_fn = None  # (m, c) -> list of three beat counts
        self.bx = {}
        self.missing_enc = set()  # (m, c) whose encoder-side beat is left out
        self.mask_fn = None  # (m, c) -> masked, instead of mask_prob
        self.upsets = []  # (cycle, target, copy, bit)
        self.required = set()  # model events the case must reach
        self.bound_expect = {}  # crossing -> bound input crossing or None, as worked out by hand
        self.discard_expect = None  # total fixed discards, as worked out by hand

    def input_settings(self, c):
        chosen = self.swaps[0][1]
        for x, s in self.swaps:
            if x <= c:
                chosen = s
        return chosen

    def output_settings(self, x):
        chosen = self.swaps[0][1]
        for i, (sx, s) in enumerate(self.swaps):
            if i == 0 or sx + s.latency <= x:
                chosen = s
        return chosen

    def latency_after(self, c):
        """Latency of the first swap after input crossing c."""
        later = [s.latency for x, s in self.swaps if x > c]
        return later[0] if later else None

    def skipped(self, cycle):
        """Cycles cut from the crossing before a relock boundary."""
        return any(9 * (y - 1) + self.cut[y] <= cycle < 9 * y for y in self.flushes)

    def bx_of(self, c):
        if c not in self.bx:
            self.bx[c] = self.rng.randrange(BX_MAX + 1)
        return self.bx[c]


def upset_groups(n_modules):
    """Accepted (module flags, global flag) in the cycle of an upset, by target number.

    Shared state counts on the global group: the record writer, the allocator's
    pointer and read control, the formatter and the crossing ring. A module's
    queue pointers and descriptors count on the module. Its fixed ring entries,
    its unbound-record flag and its allocation state are not plainly part of its
    queues, so either group is accepted for them, but never both.
    """
    groups = [[(0, 1)]] * GLOBAL_TARGETS
    for m in range(n_modules):
        own = [(1 << m, 0)]
        either = [(1 << m, 0), (0, 1)]
        groups += [own] * (4 + DESCRIPTORS) + [either] * (RING_ENTRIES + 7)
    return groups


def add_upsets(sc, seed):
    """One upset in one copy of every triplicated register, at least two cycles apart."""
    rng = random.Random(1000 + seed)
    targets = list(range(GLOBAL_TARGETS + MODULE_TARGETS * sc.n_modules))
    rng.shuffle(targets)
    free = [c for c in range(90, 9 * sc.crossings - 18, 2) if not sc.skipped(c)]
    cycles = sorted(rng.sample(free, len(targets)))
    sc.upsets = [(cycle, target, rng.randrange(3), rng.randrange(1 << 16))
                 for cycle, target in zip(cycles, targets)]


def random_entries(rng, n):
    return [rng.randrange(1 << 13) for _ in range(n)]


def build_beats(sc):
    """Every record beat of the case, as (cycle, kind, fields)."""
    rng = sc.rng
    beats = []
    records = {}
    for c in range(sc.crossings):
        s = sc.input_settings(c)
        for m in range(sc.n_modules):
            mode = s.modes[m]
            if sc.mask_fn:
                masked = mode == DISABLED or sc.mask_fn(m, c)
            else:
                masked = mode == DISABLED or rng.random() < sc.mask_prob
            due = c + s.latency
            bx = sc.bx_of(c)
            latents = [rng.randrange(16) for _ in range(16)] if not masked else [0] * 16
            dbe = (mode == ENCODER) and rng.random() < 0.05
            if dbe:
                latents = [0] * 16
            tag = dict(mod=m, crossing=c, bx=bx, masked=int(masked), due=due, mode=mode,
                       top_n=s.top_n[m])
            if (m, c) not in sc.missing_enc:
                beats.append((9 * c + 14 + 3 * m, 'E', dict(tag, dbe=int(dbe), latents=latents)))
            if mode == TOPN:
                words = [0] * 5
                if not masked:
                    bits = 0
                    for e, value in enumerate(random_entries(rng, s.top_n[m])):
                        bits |= value << (13 * e)
                    words = [(bits >> (32 * i)) & 0xFFFFFFFF for i in range(5)]
                beats.append((9 * c + 11 + 3 * m, 'N', dict(tag, words=words)))
            if mode == THRESHOLD and not masked:
                counts = sc.count_fn(m, c) if sc.count_fn else [rng.randrange(17) for _ in range(3)]
                entries = random_entries(rng, sum(counts))
                total = rng.randrange(1 << 14)
                records[(m, c)] = dict(entries=entries, sum=total)
                pos = 0
                for k in range(3):
                    chunk = entries[pos:pos + counts[k]]
                    pos += counts[k]
                    padded = chunk + random_entries(rng, 16 - len(chunk))
                    beat_sum = total if k == 2 else 0
                    beats.append((9 * (c + 1) + 3 * m + k, 'H',
                                  dict(tag, k=k, count=counts[k], sum=beat_sum, entries=padded)))
            if mode == ENCODER:
                records[('enc', m, c)] = latents
    # a flush throws away every beat still in the pipeline at its boundary
    kept = []
    for cycle, kind, f in beats:
        lost = any(f['crossing'] < x and cycle >= 9 * x for x in sc.flushes) or sc.skipped(cycle)
        if not lost and cycle < 9 * sc.crossings:
            kept.append((cycle, kind, f))
    kept.sort(key=lambda b: (b[0], b[1]))
    return kept, records


class Model:
    def __init__(self, sc):
        self.sc = sc
        self.nm = sc.n_modules
        self.rings = {}  # (m, input crossing) -> record control, written by encoder-side beats
        self.ring_words = {}  # (m, input crossing) -> fixed words
        self.cross_ring = {}  # input crossing -> (due, bx)
        self.waiting = {}  # (m, due) -> newest record not yet sent, discarded or flushed
        self.bound_of = {}  # crossing -> bound input crossing or None
        self.queues = [[] for _ in range(self.nm)]
        self.pending_flag = {}  # (m, header crossing) -> True
        self.cut_pending = [False] * self.nm
        self.ptr = 0
        self.deficit = [0] * self.nm
        self.in_turn = [False] * self.nm
        self.prev_out_mode = [DISABLED] * self.nm
        self.trunc_events = []  # (cycle, m, count)
        self.discard_events = []  # cycle of each fixed discard
        self.partial = {}  # (m, c) -> list of entries so far, ok flag
        self.reached = set()  # corner cases met, for the cases that require them

    # queue helpers
    def used(self, m):
        q = self.queues[m]
        i = 0
        while i < len(q) and q[i]['gone']:
            i += 1
        live = q[i:]
        return sum(r['n'] for r in live), len(live)

    def free_space(self, m):
        # gone records at the head are freed, the rest keep their space
        q = self.queues[m]
        while q and q[0]['gone']:
            q.pop(0)
        return REGION_ENTRIES - sum(r['n'] for r in q), DESCRIPTORS - len(q)

    def drop_record(self, r):
        r['gone'] = True
        r['dropped'] = True

    # events
    def enc_beat(self, cycle, f):
        m, c, due = f['mod'], f['crossing'], f['due']
        # a record left by a latency decrease counts when a newer one with its due replaces it
        old = self.waiting.get((m, due))
        if old is not None and old['crossing'] < c and old['mode'] in (ENCODER, TOPN):
            self.discard_events.append(cycle)
            if c != due - self.sc.latency_after(old['crossing']):
                self.reached.add('replaced_by_other_latency')
        if f['mode'] == ENCODER:
            lat = f['latents']
            self.ring_words[(m, c)] = [
                sum(lat[8 * w + i] << (4 * i) for i in range(8)) for w in range(2)] + [0] * 3
        self.rings[(m, c)] = dict(due=due, masked=f['masked'], werr=f['dbe'], mode=f['mode'])
        self.waiting[(m, due)] = dict(crossing=c, mode=f['mode'])
        self.cross_ring[c] = (due, f['bx'])

    def topn_beat(self, f):
        self.ring_words[(f['mod'], f['crossing'])] = list(f['words'])

    def th_beat(self, cycle, f):
        m, c = f['mod'], f['crossing']
        if f['k'] == 0:
            self.partial[(m, c)] = []
        self.partial[(m, c)] += f['entries'][:f['count']]
        if f['k'] != 2:
            return
        entries = self.partial.pop((m, c))
        free_entries, free_desc = self.free_space(m)
        if len(entries) <= free_entries and free_desc > 0:
            n = len(entries)
            payload = []
            for i in range((n + 1) // 2):
                lo = entries[2 * i]
                hi = entries[2 * i + 1] if 2 * i + 1 < n else 0
                payload.append((hi << 13) | lo)
            self.queues[m].append(dict(crossing=c, bx=f['bx'], deadline=f['due'] + 4, n=n,
                                       sum=f['sum'], payload=payload, words=2 + len(payload),
                                       sent=0, gone=False, dropped=False))
        else:
            if len(entries) <= free_entries:
                self.reached.add('descriptors_full')
            self.trunc_events.append((cycle, m, 1))
            self.pending_flag[(m, c + 3)] = True

    def flush(self, cycle, x):
        for (m, due), old in self.waiting.items():
            if old['mode'] in (ENCODER, TOPN) and (
                    due - old['crossing'] != self.sc.output_settings(due).latency):
                self.reached.add('flushed_before_count')
        self.rings.clear()
        self.ring_words.clear()
        self.cross_ring.clear()
        self.waiting.clear()
        for m in range(self.nm):
            count = sum(1 for r in self.queues[m] if not r['gone'])
            if count:
                self.trunc_events.append((cycle, m, count))
                self.pending_flag[(m, x + 1)] = True
            self.queues[m] = []
        self.partial.clear()

    def allocate(self, x, cycle):
        """Allocation and lane words of crossing x, made during x - 1."""
        sc = self.sc
        out = sc.output_settings(x)
        n_lanes = sc.n_lanes
        truncated = [bool(self.pending_flag.pop((m, x), False)) for m in range(self.nm)]
        for m in range(self.nm):
            drops = 0
            leaving = self.prev_out_mode[m] == THRESHOLD and out.modes[m] != THRESHOLD
            for r in self.queues[m]:
                if not r['gone'] and (r['deadline'] < x or leaving):
                    self.drop_record(r)
                    drops += 1
            if drops:
                truncated[m] = True
                self.trunc_events.append((cycle, m, drops))
            self.prev_out_mode[m] = out.modes[m]

        part = [out.modes[m] == THRESHOLD for m in range(self.nm)]
        elig = []
        for m in range(self.nm):
            e = 0
            if part[m]:
                for r in self.queues[m]:
                    if not r['gone'] and x >= r['crossing'] + 3:
                        e += r['words'] - r['sent']
            elig.append(e)
        f_total = sum(out.fixed(m) for m in range(self.nm))
        pool = n_lanes - 1 - f_total
        a = [min(out.g[m], elig[m]) if part[m] else 0 for m in range(self.nm)]
        rest = pool - sum(a)
        limit = [min(elig[m], out.cap[m]) if part[m] else 0 for m in range(self.nm)]

        # deficit round robin
        start = self.ptr
        for v in range(self.nm):
            if rest <= 0:
                break
            m = (start + v) % self.nm
            want = limit[m] - a[m]
            if want <= 0:
                self.deficit[m] = 0
                self.in_turn[m] = False
                self.ptr = (m + 1) % self.nm
                continue
            if not self.in_turn[m]:
                self.deficit[m] += out.q[m]
                self.in_turn[m] = True
            t = min(self.deficit[m], want, rest)
            a[m] += t
            self.deficit[m] -= t
            rest -= t
            if self.deficit[m] == 0 or t == want:
                if a[m] == elig[m] == out.cap[m] == 7 and self.deficit[m]:
                    self.reached.add('deficit_cleared_at_cap')
                if a[m] == elig[m]:
                    self.deficit[m] = 0
                elif a[m] == out.cap[m]:
                    self.deficit[m] = min(self.deficit[m], out.q[m])
                self.in_turn[m] = False
                self.ptr = (m + 1) % self.nm
            else:
                rest = 0
        # fill
        for v in range(self.nm):
            if rest <= 0:
                break
            m = (self.ptr + v) % self.nm
            t = min(limit[m] - a[m], rest)
            if t > 0:
                a[m] += t
                rest -= t

        # binding by age: only input crossing x - L, and only when it is due in x
        c = x - out.latency
        bound = self.cross_ring.get(c)
        if bound is not None and bound[0] != x:
            bound = None
        self.bound_of[x] = c if bound else None

        # A record due in x of any other input crossing is discarded in the commit of x.
        for m in range(self.nm):
            old = self.waiting.pop((m, x), None)
            if old is not None and old['crossing'] != c and old['mode'] in (ENCODER, TOPN):
                self.discard_events.append(cycle)
                self.reached.add('discard_without_replacement')

        # crossing header
        header = (2 << 30) | ((bound[1] if bound else 0) << 18)
        present = []
        for m in range(self.nm):
            rec = self.rings.get((m, c)) if bound else None
            if rec is not None and rec['due'] != x:
                rec = None
            present.append(rec)
            masked = rec is None or rec['masked']
            werr = rec is not None and rec['mode'] == ENCODER and rec['werr']
            header |= ((a[m] << 3) | (int(masked) << 2) | (int(werr) << 1) | int(truncated[m])) << (
                12 - 6 * m)
        lanes = [header]
        report = [0, 0, 0]
        for m in range(self.nm):
            fw = out.fixed(m)
            rec = present[m]
            for w in range(fw):
                ok = rec is not None and not rec['masked']
                words = self.ring_words.get((m, c), [0] * 5) if ok else [0] * 5
                lanes.append(words[w])
            # a bound record is exactly L old, so the late flag stays clear
            if fw and bound and rec is None:
                report[1] |= 1 << m

        # threshold words
        for m in range(self.nm):
            cut_now = self.cut_pending[m] or truncated[m]
            left = a[m]
            for r in self.queues[m]:
                if left == 0:
                    break
                if r['gone'] or x < r['crossing'] + 3:
                    continue
                while left and r['sent'] < r['words']:
                    i = r['sent']
                    if i == 0:
                        age = (x - r['crossing']) & 0x1F
                        word = (1 << 31) | (r['n'] << 24) | (r['sum'] << 10) | (age << 5) | (
                            int(cut_now) << 4)
                        cut_now = False
                    elif i == 1:
                        word = (3 << 30) | r['bx']
                    else:
                        word = r['payload'][i - 2]
                    if x > r['deadline']:
                        report[2] |= 1 << m
                    lanes.append(word)
                    r['sent'] += 1
                    left -= 1
                if r['sent'] == r['words']:
                    r['gone'] = True
            self.cut_pending[m] = cut_now
        while len(lanes) < n_lanes:
            lanes.append(0)
        assert len(lanes) == n_lanes, (x, len(lanes))
        return lanes, report, a

    def run(self, beats):
        sc = self.sc
        by_crossing = {}
        for b in beats:
            by_crossing.setdefault(b[0] // 9, []).append(b)
        expected = []
        for y in range(sc.crossings):
            if y in sc.flushes:
                self.flush(9 * y, y)
            for cycle, kind, f in by_crossing.get(y, []):
                if kind == 'E':
                    self.enc_beat(cycle, f)
                elif kind == 'N':
                    self.topn_beat(f)
                else:
                    self.th_beat(cycle, f)
            # A relock boundary cuts the crossing before it short of its commit, so the allocation
            # made for it is never used and the crossing is not sent.
            x = y + 1
            if x < sc.crossings and x not in sc.flushes:
                lanes, report, a = self.allocate(x, 9 * x - 1)
                trunc = [0] * 3
                for cycle, m, count in self.trunc_events:
                    if cycle < 9 * x:
                        trunc[m] += count
                discard = sum(1 for cycle in self.discard_events if cycle < 9 * x)
                expected.append((x, lanes, report, trunc, discard, a))
        return expected


def write_files(sc, model, beats, expected, stim_path, expect_path):
    with open(stim_path, 'w') as out:
        out.write(f"P {sc.n_modules} {sc.n_lanes} {9 * sc.crossings}\n")
        for x in range(sc.crossings + 1):
            s = sc.output_settings(x)
            fields = ' '.join(f"{s.modes[m]} {s.top_n[m]} {s.g[m]} {s.cap[m]} {s.q[m]}"
                              for m in range(sc.n_modules))
            out.write(f"O {x} {s.latency} {fields}\n")
        for y in sorted(sc.flushes):
            out.write(f"F {9 * y} {sc.cut[y]}\n")
        for cycle, target, copy, bit in sc.upsets:
            out.write(f"U {cycle} {target} {copy} {bit}\n")
        for cycle, kind, f in beats:
            tag = (f"{f['mod']} {f['crossing']} {f['bx']} {f['masked']} {f['due']} {f['mode']} "
                   f"{f['top_n']}")
            if kind == 'E':
                lat = ''.join(f"{v:x}" for v in reversed(f['latents']))
                out.write(f"E {cycle} {tag} {f['dbe']} {lat}\n")
            elif kind == 'N':
                words = ' '.join(f"{w:08x}" for w in f['words'])
                out.write(f"N {cycle} {tag} {words}\n")
            else:
                entries = ' '.join(f"{e:04x}" for e in f['entries'])
                out.write(f"H {cycle} {tag} {f['k']} {f['count']} {f['sum']} {entries}\n")
    with open(expect_path, 'w') as out:
        for x, lanes, report, trunc, discard, a in expected:
            words = ' '.join(f"{w:08x}" for w in lanes)
            out.write(f"L {x} {words}\n")
            out.write(f"R {x} {report[0]} {report[1]} {report[2]}\n")
            out.write(f"C {x} {trunc[0]} {trunc[1]} {trunc[2]} {discard}\n")
        # every count in its own cycle, up to the reset at the end of the case
        counts = collections.Counter(model.discard_events)
        for cycle in sorted(counts):
            if cycle < 9 * sc.crossings - END_RESET:
                out.write(f"D {cycle} {counts[cycle]}\n")
        groups = upset_groups(sc.n_modules)
        for cycle, target, _, _ in sc.upsets:
            accepted = ' '.join(f"{mask}:{flag}" for mask, flag in groups[target])
            out.write(f"S {cycle} {accepted}\n")


def make_scenario(name, n_modules, n_lanes, seed):
    crossings = 400
    sc = Scenario(name, n_modules, n_lanes, crossings, seed)
    rng = sc.rng
    nm = n_modules
    default_modes = [ENCODER if 1 + 2 * (m + 1) <= n_lanes else DISABLED for m in range(nm)]

    def settings(latency, modes, top_n=None, g=None, cap=None, q=None):
        return Settings(nm, latency, modes, top_n or [4] * nm, g or [2] * nm,
                        cap or [n_lanes - 1] * nm, q or [1] * nm)

    if name == 'directed':
        # 47- and 17-entry records on every module, then a small flood
        modes = [THRESHOLD if 1 + 2 * (m + 1) <= n_lanes else DISABLED for m in range(nm)]
        sc.swaps = [(0, settings(8, modes, cap=[min(7, n_lanes - 1)] * nm))]
        shapes = [[15, 16, 16], [1, 0, 16], [0, 0, 0], [16, 16, 16], [1, 1, 1], [2, 0, 0]]
        sc.count_fn = lambda m, c: shapes[(c + m) % len(shapes)] if c < 60 else [
            rng.randrange(17), 0, rng.randrange(3)]
        sc.crossings = 200
    elif name == 'drr':
        # three flooding threshold modules, g = 2, q = 3, 1, 1
        sc.swaps = [(0, settings(8, [THRESHOLD] * nm, g=[2] * nm, cap=[7] * nm,
                                 q=[3, 1, 1][:nm]))]
        sc.count_fn = lambda m, c: [16, 16, 16]
        sc.crossings = 600
    elif name == 'descriptors':
        # one threshold module with 1 to 4 entries a record, a pool of two lanes
        # and L = 16, so its queue fills all 16 descriptors long before the
        # region and the next record is dropped at write
        modes = [THRESHOLD] + [ENCODER] * (nm - 1)
        sc.swaps = [(0, settings(16, modes, cap=[2] * nm))]
        sc.count_fn = lambda m, c: [1 + rng.randrange(2), 0, rng.randrange(3)]
        sc.crossings = 200
        sc.required = {'descriptors_full'}
    elif name == 'deficit':
        # Every 40 crossings module 0 has exactly 7 eligible words alone, and
        # its turn takes 5 of a quantum of 6. The 1 left over must be cleared,
        # because all its words went. Both modules then flood, and module 0's
        # next turn runs on a fresh quantum.
        modes = [THRESHOLD, THRESHOLD] + [DISABLED] * (nm - 2)
        sc.swaps = [(0, settings(8, modes, cap=[7] * nm, q=[6, 6] + [1] * (nm - 2)))]

        def alone(c):
            return c % 40 == 17

        def flooding(c):
            return 18 <= c % 40 <= 29

        sc.mask_fn = lambda m, c: not (flooding(c) or (m == 0 and alone(c)))
        sc.count_fn = lambda m, c: [10, 0, 0] if alone(c) else [16, 16, 16]
        sc.crossings = 200
        sc.required = {'deficit_cleared_at_cap'}
    elif name == 'gap':
        # latency drops from 16 to 6 under load, so newer records expire while
        # older ones are still being sent and the queue has holes in it
        modes = [THRESHOLD] + [DISABLED] * (nm - 1)
        cap = [min(7, n_lanes - 1)] * nm
        sc.swaps = [(0, settings(16, modes, cap=cap))]
        x = 30
        while x < crossings - 40:
            sc.swaps.append((x, settings(6, modes, cap=cap)))
            x += 6 + rng.randint(4, 12)
            sc.swaps.append((x, settings(16, modes, cap=cap)))
            x += 16 + rng.randint(10, 20)
        sc.count_fn = lambda m, c: [rng.randrange(17), 16, rng.randrange(17)]
        sc.mask_prob = 0.4
        sc.crossings = 1000
    elif name == 'random':
        sc.mask_prob = 0.1
        s0 = settings(8, default_modes)
        sc.swaps = [(0, s0)]
        x = 3
        while x < crossings - 40:
            for _ in range(200):
                modes = [rng.choice([DISABLED, ENCODER, TOPN, THRESHOLD]) for _ in range(nm)]
                s = Settings(nm, rng.randint(6, 16), modes,
                             [rng.randint(1, 12) for _ in range(nm)],
                             [rng.randint(2, 3) for _ in range(nm)],
                             [rng.randint(3, 7) for _ in range(nm)],
                             [rng.randint(1, 15) for _ in range(nm)])
                if s.valid(n_lanes):
                    break
            else:
                s = s0
            sc.swaps.append((x, s))
            x += s.latency + rng.randint(1, 30)
        sc.count_fn = lambda m, c: [rng.choice([0, 1, 5, 16]) for _ in range(3)]
        # The first relock comes one cycle early, in the commit phase, the second earlier still.
        sc.flushes = {crossings // 2, crossings // 2 + 40}
        sc.cut = {crossings // 2: 8, crossings // 2 + 40: 1 + (5 * seed) % 8}
        for c in range(100, crossings, 50):
            s = sc.input_settings(c)
            fixed = [m for m in range(nm) if s.modes[m] in (ENCODER, TOPN)]
            if fixed:
                sc.missing_enc.add((fixed[0], c))
        add_upsets(sc, seed)
    elif name.startswith('decrease'):
        # L falls from 16 to 6 at crossing x and changes again at x + 7, the first boundary that
        # the busy swap allows, so no record of L 6 takes the place of those due from x + 13 on.
        # Every module sends a fixed record in every crossing.
        if 1 + 2 * nm > n_lanes:
            raise ValueError(f"{name} needs {1 + 2 * nm} lanes")
        x = 81 if name == 'decrease_mode' else 80
        second = 8 if name == 'decrease_replace' else 12
        modes = [ENCODER] * nm
        if name == 'decrease_mode':
            modes = [TOPN] + [DISABLED] * (nm - 1)
        sc.swaps = [(0, settings(16, [ENCODER] * nm)), (x, settings(6, modes, top_n=[5] * nm)),
                    (x + 7, settings(second, modes, top_n=[5] * nm))]
        sc.mask_fn = lambda m, c: False
        sc.crossings = 130
        # records of input crossings x - 10 to x - 1 were due in x + 6 to x + 15
        replaced = 7 if name == 'decrease_flush' else 10
        sc.discard_expect = (replaced + (1 if name == 'decrease_flush' else 0)) * nm
        for d in range(x + 6, x + 13):
            sc.bound_expect[d] = d - 6
        sc.required = {'discard_without_replacement'}
        if name == 'decrease_replace':
            # input crossing 87 is due in 95 under L 8 and takes the place of the record of 79
            sc.bound_expect.update({93: None, 94: None, 95: 87, 96: 88})
            sc.required.add('replaced_by_other_latency')
        elif name == 'decrease_flush':
            # The relock boundary 94 cuts crossing 93 short of its commit, so the records due in
            # 94 and 95 are lost without a count.
            sc.flushes = {94}
            sc.cut = {94: 8 if seed == 1 else 1 + (3 * seed) % 8}
            sc.bound_expect.update({d: None for d in [93] + list(range(95, 106))})
            sc.bound_expect[106] = 94
            sc.required.add('flushed_before_count')
            sc.discard_expect = 8 * nm
        else:
            sc.bound_expect.update({d: None for d in range(x + 13, x + 19)})
            sc.bound_expect[x + 19] = x + 7
    else:
        raise ValueError(name)
    return sc


def hand_checks(sc, model):
    """Compares the model with the bindings and discard total that the case states."""
    problems = []
    for x, c in sorted(sc.bound_expect.items()):
        if x not in model.bound_of:
            problems.append(f"crossing {x} is never built")
        elif model.bound_of[x] != c:
            problems.append(f"crossing {x} bound to {model.bound_of[x]}, worked out {c}")
    if sc.discard_expect is not None and len(model.discard_events) != sc.discard_expect:
        problems.append(f"{len(model.discard_events)} fixed discards, "
                        f"worked out {sc.discard_expect}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--case', required=True)
    parser.add_argument('--modules', type=int, default=3)
    parser.add_argument('--lanes', type=int, default=7)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--stim', required=True)
    parser.add_argument('--expect', required=True)
    args = parser.parse_args()
    sc = make_scenario(args.case, args.modules, args.lanes, args.seed)
    beats, _ = build_beats(sc)
    model = Model(sc)
    expected = model.run(beats)
    missing = sc.required - model.reached
    if missing:
        print(f"{args.case}: the case never reaches {', '.join(sorted(missing))}")
        return 1
    problems = hand_checks(sc, model)
    if problems:
        for problem in problems:
            print(f"{args.case}: {problem}")
        return 1
    write_files(sc, model, beats, expected, args.stim, args.expect)
    return 0


if __name__ == '__main__':
    sys.exit(main())
