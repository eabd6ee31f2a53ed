"""Bit-exact reference model of the Veronica-AE event buffer."""

import os
import sys
import zlib
from collections import deque

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import case_file  # noqa: E402
import vae_model as vm  # noqa: E402

# CONSTANTS
CYCLES = 9
RESET_LEAD = 9
FULL = 0xFFFFFFFF
CROSSING_MASK = 0xFFFF
EVENT_MASK = 0xFFFFFF
RING_ROWS = 512
ROW_WORDS = 12
SUB_ROWS = 4
STORE_ROW_WORDS = 10
SLOT_ROWS = 5
BUFFER_WORDS = 20
START_LIMIT = 1023
MISS_LIMIT = 255
MARKER = 0xEB
ID_VALUE = 0x56414502
READ_START = 4  # sub-row k of every module is read in cycle P1 + 4 + k
MARK_OFFSET = 4  # the cut mark of a row is written in cycle F + 4
CUT_MARK = 1 << 24
BX_READ = 8
COUNT_OFFSET = 10
WRITE_OFFSET = 20
RELOCK_SPACING = 19  # cycles from a start or relock boundary to the next relock boundary, at least

MODE_OFF, MODE_RAW, MODE_ZS = 0, 1, 2
FLAG_NO_FRAME, FLAG_UNLOCKED, FLAG_BX_MISMATCH, FLAG_STALE, FLAG_DOUBLE = 1, 2, 4, 8, 16

IRQ_STROBE, IRQ_L1A_ERR, IRQ_MISS, IRQ_RING_UNCORR, IRQ_STORE_UNCORR, IRQ_SEU = 1, 2, 4, 8, 16, 32
IRQ_LOCK_LOSS, IRQ_CRC_ERR, IRQ_BX_MISMATCH = 8, 12, 16  # lowest bit of each per-module group

GLOBAL_COUNTERS = ["L1A", "MISS", "L1A_ERR", "RING_CORR", "RING_UNCORR", "STORE_CORR", "STORE_UNCORR", "SEU",
                   "STROBE_ERR", "RELOCK_CUT"]
MODULE_COUNTERS = {0xF0: "SEU", 0xF4: "CRC_ERR", 0xF8: "BX_MISMATCH", 0xFC: "LOCK_LOSS"}
GLOBAL_IRQ = {"STROBE_ERR": IRQ_STROBE, "L1A_ERR": IRQ_L1A_ERR, "MISS": IRQ_MISS, "RING_UNCORR": IRQ_RING_UNCORR,
              "STORE_UNCORR": IRQ_STORE_UNCORR, "SEU": IRQ_SEU}
MODULE_IRQ = {"LOCK_LOSS": IRQ_LOCK_LOSS, "CRC_ERR": IRQ_CRC_ERR, "BX_MISMATCH": IRQ_BX_MISMATCH}

MODE_MASK = 0x73
THRESHOLD_MASK = 0x7F7F7F7F


# PACKET FORMAT
def crc32_words(words):
    return zlib.crc32(b"".join((w & FULL).to_bytes(4, "big") for w in words)) & FULL


def frame_codes(vector):
    """The 48 codes of a 336-bit code vector, cell 0 in bits 335:329."""
    return [(vector >> (329 - 7 * i)) & 0x7F for i in range(48)]


def pack_codes(codes):
    """7-bit fields in order from bit 31 of the first word, the last word padded with zeros."""
    bits = 0
    for code in codes:
        bits = (bits << 7) | (code & 0x7F)
    width = 7 * len(codes)
    count = (width + 31) // 32
    bits <<= 32 * count - width
    return [(bits >> (32 * (count - 1 - i))) & FULL for i in range(count)]


def bitmap_words(kept):
    first = second = 0
    for i in kept:
        if i < 32:
            first |= 1 << (31 - i)
        else:
            second |= 1 << (31 - (i - 32))
    return [first, second]


def threshold_cells(words):
    """Thresholds of the 48 cells from the 12 THRESHOLD register words."""
    return [(words[i // 4] >> (8 * (i % 4))) & 0x7F for i in range(48)]


def subpacket(module, mode, flags, frame_bx, codes=None, thresholds=None):
    """Subpacket words; codes is None or flags are set for a header-only subpacket."""
    body = []
    kept_count = 0
    if not flags and codes is not None:
        if mode == MODE_RAW:
            kept_count = 48
            body = pack_codes(codes)
        else:
            kept = [i for i in range(48) if codes[i] > thresholds[i]]
            kept_count = len(kept)
            body = bitmap_words(kept) + pack_codes([codes[i] for i in kept])
    header = (module << 30) | ((frame_bx & 0xFFF) << 18) | (kept_count << 12) | (mode << 10) | flags
    return [header] + body


def packet(event, bx, miss, mask, bx_bad=0, relock=0, before=0, subpackets=()):
    body = [word for sub in subpackets for word in sub]
    length = 2 + len(body) + 1
    header0 = (MARKER << 24) | (event & EVENT_MASK)
    header1 = ((bx & 0xFFF) << 20) | (miss << 12) | (mask << 9) | (length << 3) | (bx_bad << 2) | (relock << 1) | before
    words = [header0, header1] + body
    return words + [crc32_words(words)]


def packet_flags(words):
    """Header word 1 and the subpacket header of each module in the module mask."""
    header = words[1]
    subs = {}
    i = 2
    for m in range(3):
        if not header >> (9 + m) & 1:
            continue
        word = words[i]
        subs[m] = word
        if word & 0x1F:
            i += 1
        elif (word >> 10) & 3 == MODE_RAW:
            i += 12
        else:
            i += 3 + (7 * ((word >> 12) & 0x3F) + 31) // 32
    return header, subs


# RING WORD LAYOUT
def ring_row_words(vector, frame_bx, present, locked, tag, bx):
    words = [(vector >> (304 - 32 * w)) & FULL for w in range(10)]
    words.append(((vector & 0xFFFF) << 16) | ((frame_bx & 0xFFF) << 4) | (present << 3) | (locked << 2))
    words.append(((tag & 0x7F) << 25) | (bx & 0xFFF))
    return words


def ring_location(m, row, w):
    """Macro and address of ring word w of module m in a row."""
    return 3 * m + w % 3, 4 * row + w // 3


def store_location(slot, i):
    """Word position in the store row and the row's address of packet word i of a slot."""
    return i % STORE_ROW_WORDS, SLOT_ROWS * slot + i // STORE_ROW_WORDS


class Memory:
    """RAM words, each holding a data word and the bits flipped since the word was last written."""

    def __init__(self, macros, depth):
        self.value = [[None] * depth for _ in range(macros)]
        self.flips = [[0] * depth for _ in range(macros)]

    def write(self, macro, addr, value):
        self.value[macro][addr] = value
        self.flips[macro][addr] = 0

    def flip(self, macro, addr, bit):
        self.flips[macro][addr] ^= 1 << bit

    def read(self, macro, addr):
        """(data, flipped bits); both are None when the word was never written in a known way."""
        value = self.value[macro][addr]
        if value is None:
            return None, None
        return value, bin(self.flips[macro][addr]).count("1")


# TIMER
class Timer:
    """Crossing timer with relock and BCR; crossing counts up from 0 at the start without wrapping."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.running = False
        self.phase = 0
        self.crossing = 0
        self.bx = 0
        self.strobe_phase = None
        self.strobe_run = 0
        self.bcr_zero = set()

    def bcr(self, delay):
        if self.running:
            self.bcr_zero.add(self.crossing + 1 + delay)

    def step(self, strobe):
        """One cycle; returns (event, strobe error) with event 'start', 'boundary', 'relock' or None."""
        if not self.running:
            if strobe:
                self.running = True
                self.phase = 0
                self.crossing = 0
                self.bx = 0
                return "start", False
            return None, False
        self.phase = (self.phase + 1) % CYCLES
        event = "boundary" if self.phase == 0 else None
        error = False
        if strobe:
            if self.phase == 0:
                self.strobe_run = 0
                self.strobe_phase = None
            else:
                error = True
                if self.strobe_phase == self.phase:
                    self.strobe_run += 1
                else:
                    self.strobe_phase = self.phase
                    self.strobe_run = 1
                if self.strobe_run == 3:
                    self.strobe_run = 0
                    self.strobe_phase = None
                    self.phase = 0
                    event = "relock"
        if event:
            self.crossing += 1
            if self.crossing in self.bcr_zero:
                self.bcr_zero.discard(self.crossing)
                self.bx = 0
            else:
                self.bx = 0 if self.bx >= vm.BX_MAX else self.bx + 1
        return event, error


# ALIGNER
class Aligner:
    def __init__(self):
        self.locked = False
        self.candidate = []
        self.good_run = 0
        self.bad_run = 0

    def drop(self):
        self.locked = False
        self.candidate = []
        self.good_run = 0
        self.bad_run = 0

    def word(self, word, lock_count, unlock_count):
        """Take one valid link word; returns (good frame to store or None, aligner event or None)."""
        if not self.locked and not self.candidate:
            if (word >> 48) == vm.SYNC:
                self.candidate = [word]
            return None, None
        self.candidate.append(word)
        if len(self.candidate) < 6:
            return None, None
        frame = vm.words_frame(self.candidate)
        self.candidate = []
        good = (frame >> 368) == vm.SYNC and vm.frame_crc(frame) == (frame >> 336) & 0xFF
        if not self.locked:
            if not good:
                self.good_run = 0
                return None, None
            self.good_run += 1
            if self.good_run >= max(1, lock_count):
                self.locked = True
                self.good_run = 0
                self.bad_run = 0
                return frame, None
            return None, None
        if good:
            self.bad_run = 0
            return frame, None
        self.bad_run += 1
        if self.bad_run >= max(1, unlock_count):
            self.drop()
            return None, "LOCK_LOSS"
        return None, "CRC_ERR"


# SETTINGS
class Settings:
    def __init__(self, events):
        self.latency = 100
        self.bcr = 0
        self.link = 0x33
        self.busy_level = events
        self.mode = [MODE_ZS] * 3
        self.threshold = [[0] * 12 for _ in range(3)]

    def copy(self):
        other = Settings.__new__(Settings)
        other.latency, other.bcr, other.link, other.busy_level = self.latency, self.bcr, self.link, self.busy_level
        other.mode = list(self.mode)
        other.threshold = [list(words) for words in self.threshold]
        return other

    def module_mode(self, m):
        return self.mode[m] & 3

    def delay(self, m):
        return (self.mode[m] >> 4) & 7


# COPY
class Copy:
    """One accepted event from its L1A to the last word on the stream."""

    def __init__(self, event, miss, crossing, x, start, slot, before):
        self.event, self.miss, self.crossing, self.x, self.start = event, miss, crossing, x, start
        self.slot, self.before = slot, before
        self.p1 = None
        self.settings = None
        self.cut = False
        self.reads = {}
        self.bx_read = None
        self.words = None
        self.rows = 0
        self.stored = None
        self.next_row = 0


class Seen:
    """A packet as the receiver sees it."""

    def __init__(self, copy, first_valid):
        self.copy = copy
        self.first_valid = first_valid
        self.words = []
        self.state = None  # 1 good CRC, 0 CRC fails, 2 cut by reset


# MODEL
class Model(case_file.ApbMaster):
    def __init__(self, n_modules, events):
        self.n_modules, self.events = n_modules, events
        self.ring = Memory(3 * 3, SUB_ROWS * RING_ROWS)
        self.store = Memory(STORE_ROW_WORDS, SLOT_ROWS * 32)
        self.notes = {"accepted": 0, "missed": 0, "cut": 0, "before": 0, "l1a_errors": 0}
        self.marks = []  # (cycle, arrival crossing) of every cut mark written
        self.now = -RESET_LEAD
        self.uncertain = False
        self.applies = []  # cycle X of every apply
        self.irq_out = 0
        self.reset_state()

    # RESET
    def reset_state(self):
        n = self.n_modules
        self.timer = Timer()
        self.spacing_from = None  # the start or relock boundary that the next relock is measured from
        self.start_count = 0
        self.shadow = Settings(self.events)
        self.active = self.shadow.copy()
        self.apply_pending = False
        self.apply_min = 0
        self.apply_cycle = None
        self.counters = {name: 0 for name in GLOBAL_COUNTERS}
        self.module_counters = [{name: 0 for name in MODULE_COUNTERS.values()} for _ in range(3)]
        self.irq_status = 0
        self.irq_enable = 0
        self.clear_cycle = None
        self.aligners = [Aligner() for _ in range(n)]
        self.capture = [None] * n
        self.realign_cycle = {}
        self.ring_pending = None
        self.event_number = 0
        self.event_step = 0
        self.miss_field = 0
        self.accepted = 0
        self.valid_crossing = None
        self.occupancy = 0
        self.occupancy_change = 0
        self.busy_out = 0
        self.waiting = []
        self.copies = deque()  # in slot order, until their last row is read
        self.outstanding = deque()  # in slot order, until their last word is taken
        self.crossing_bx = 0
        self.agenda = {}
        self.store_writes = {}
        self.counts = {}
        self.buffer = deque()
        self.arriving = []
        self.out = None
        self.skid = None

    # COUNTERS AND IRQ
    def count_at(self, cycle, name, module=None, amount=1):
        self.counts.setdefault(cycle, []).append((name, module, amount))

    def apply_counts(self, t):
        for name, module, amount in self.counts.pop(t, ()):
            if name == "UPSET":
                # The testbench picks the register, so only the sum over the SEU counters is known
                if t != self.clear_cycle:
                    self.upsets += amount
                self.irq_status |= IRQ_SEU
            elif module is None:
                if t != self.clear_cycle:
                    self.counters[name] = min(0xFFFF, self.counters[name] + amount)
                self.irq_status |= GLOBAL_IRQ.get(name, 0)
            else:
                if t != self.clear_cycle:
                    table = self.module_counters[module]
                    table[name] = min(0xFFFF, table[name] + amount)
                if name in MODULE_IRQ:
                    self.irq_status |= 1 << (MODULE_IRQ[name] + module)
            if name == "SEU":
                self.irq_status |= IRQ_SEU

    def irq_mask(self):
        bits = 0x3F
        for m in range(self.n_modules):
            bits |= (1 << (IRQ_LOCK_LOSS + m)) | (1 << (IRQ_CRC_ERR + m)) | (1 << (IRQ_BX_MISMATCH + m))
        return bits

    def irq_level(self):
        return int(bool(self.irq_status & self.irq_enable))

    # TIMER AND RING WRITES
    def boundary(self, t, event):
        """A boundary of any kind, the start of the timer included."""
        timer = self.timer
        row_cut = False
        if event == "relock":
            # The cut mark relies on the spacing that the timer rules give, so a closer relock stops the model
            if self.spacing_from is not None and t - self.spacing_from < RELOCK_SPACING:
                raise ValueError("relock boundary in cycle %d, %d cycles after the boundary in cycle %d" % (
                    t, t - self.spacing_from, self.spacing_from))
            self.spacing_from = t
            for copy in self.copies:
                if copy.p1 is not None and not copy.before and copy.p1 < t <= copy.p1 + BX_READ:
                    copy.cut = True
            if self.ring_pending is not None and 0 < t - self.ring_pending[0] < SUB_ROWS:
                row_cut = True
                self.schedule(t + MARK_OFFSET, ("mark", self.ring_pending[3]))
        if event == "start":
            self.start_count = 0
            self.ring_pending = None
            self.spacing_from = t
        else:
            self.start_count = min(START_LIMIT, self.start_count + 1)
            arrival = timer.crossing - 1
            tag = (arrival & CROSSING_MASK) >> 9
            rows = []
            for m in range(self.n_modules):
                frame = self.capture[m]
                vector, frame_bx = (frame[1], frame[0]) if frame else (0, 0)
                rows.append(ring_row_words(vector, frame_bx, int(frame is not None), int(self.aligners[m].locked),
                                           tag, self.crossing_bx))
            self.ring_pending = (t, arrival % RING_ROWS, rows, arrival & CROSSING_MASK)
        self.capture = [None] * self.n_modules
        self.crossing_bx = timer.bx
        self.apply_boundary(t)

        # The cut mark takes macro 2 in the first read cycle of a copy starting here
        for copy in self.waiting:
            if row_cut and not copy.before:
                copy.cut = True
            self.start_copy(copy, t)
        self.waiting = []

    def ring_writes(self, t):
        if self.ring_pending is None:
            return
        start, row, rows, _ = self.ring_pending
        k = t - start
        if k >= SUB_ROWS:
            self.ring_pending = None
            return
        for m, words in enumerate(rows):
            for w in range(3 * k, 3 * k + 3):
                self.write_memory(self.ring, *ring_location(m, row, w), words[w])

    def cut_mark(self, t, arrival):
        self.marks.append((t, arrival))
        word = ((arrival >> 9) << 25) | CUT_MARK
        for m in range(self.n_modules):
            self.write_memory(self.ring, *ring_location(m, arrival % RING_ROWS, 11), word)

    def write_memory(self, memory, macro, addr, value):
        memory.write(macro, addr, None if self.uncertain else value)

    # APPLY
    def apply_boundary(self, t):
        if self.apply_pending and t >= self.apply_min:
            self.apply_pending = False
            self.apply_cycle = t
            self.applies.append(t)
            self.active = self.shadow.copy()

    # TRIGGER
    def trigger(self, t):
        timer = self.timer
        if not timer.running or self.valid_crossing == timer.crossing:
            self.count_at(t, "L1A_ERR")
            self.notes["l1a_errors"] += 1
            return
        self.valid_crossing = timer.crossing
        event = self.event_number
        self.event_step = 1
        self.count_at(t, "L1A")
        if self.occupancy >= self.events:
            self.count_at(t, "MISS")
            self.miss_field = min(MISS_LIMIT, self.miss_field + 1)
            self.notes["missed"] += 1
            return
        c = timer.crossing & CROSSING_MASK
        latency = self.active.latency
        copy = Copy(event, self.miss_field, c, (c - latency) & CROSSING_MASK, self.start_count,
                    self.accepted % self.events, self.start_count < latency)
        self.miss_field = 0
        self.accepted += 1
        self.notes["accepted"] += 1
        self.occupancy_change += 1
        self.copies.append(copy)
        self.outstanding.append(copy)
        self.waiting.append(copy)

    # COPY
    def schedule(self, cycle, action):
        self.agenda.setdefault(cycle, []).append(action)

    def start_copy(self, copy, p1):
        copy.p1 = p1
        copy.settings = self.active.copy()
        if copy.before:
            self.notes["before"] += 1
            settings = copy.settings
            subs = []
            mask = 0
            for m in range(self.n_modules):
                mode = settings.module_mode(m)
                if mode != MODE_OFF:
                    mask |= 1 << m
                    subs.append(subpacket(m, mode, FLAG_NO_FRAME, 0))
            self.finish_packet(copy, packet(copy.event, 0, copy.miss, mask, before=1, subpackets=subs))
            return
        for k in range(SUB_ROWS):
            self.schedule(p1 + READ_START + k, ("read", copy, k))
        self.schedule(p1 + BX_READ, ("bx", copy))

    def ring_read(self, copy, k):
        if copy.cut:
            return
        for m in range(self.n_modules):
            if copy.settings.module_mode(m) == MODE_OFF:
                continue
            row = (copy.x - 1 - copy.settings.delay(m)) % RING_ROWS
            words = copy.reads.setdefault(m, [None] * ROW_WORDS)
            for w in range(3 * k, 3 * k + 3):
                words[w] = self.ring.read(*ring_location(m, row, w))

    def bx_read(self, copy):
        if not copy.cut:
            copy.bx_read = self.ring.read(*ring_location(0, copy.x % RING_ROWS, 11))
        self.evaluate(copy)

    def known(self, copy, word, what):
        if word[0] is None:
            raise ValueError("event %d (crossing %d) needs %s, which holds no known value" % (
                copy.event, copy.crossing, what))
        return word[0]

    def evaluate(self, copy):
        count = copy.p1 + COUNT_OFFSET
        if copy.cut:
            self.notes["cut"] += 1
            self.count_at(count, "RELOCK_CUT")
            self.finish_packet(copy, packet(copy.event, 0, copy.miss, 0, relock=1))
            return
        settings = copy.settings
        tag_x = copy.x >> 9
        value = self.known(copy, copy.bx_read, "the BX word of row X")
        errors = copy.bx_read[1]
        corrected = uncorrected = 0
        if errors >= 2:
            bx_bad = 1
            uncorrected += 1
        else:
            bx_bad = int((value >> 25) != tag_x or bool(value & CUT_MARK))
            if errors == 1 and not bx_bad:
                corrected += 1
        event_bx = 0 if bx_bad else value & 0xFFF

        subs = []
        mask = 0
        for m in range(self.n_modules):
            mode = settings.module_mode(m)
            if mode == MODE_OFF:
                continue
            mask |= 1 << m
            row_crossing = (copy.x - 1 - settings.delay(m)) & CROSSING_MASK
            words = copy.reads[m]
            frame_bx = 0
            codes = None
            if copy.start < ((copy.crossing - row_crossing) & CROSSING_MASK):
                flags = FLAG_NO_FRAME | FLAG_STALE
            elif self.known(copy, words[11], "ring word 11 of module %d" % m) is not None and words[11][1] >= 2:
                flags = FLAG_DOUBLE
                uncorrected += 1
            elif (words[11][0] >> 25) != row_crossing >> 9 or words[11][0] & CUT_MARK:
                flags = FLAG_NO_FRAME | FLAG_STALE
            elif any(self.known(copy, word, "ring words of module %d" % m) is not None and word[1] >= 2
                     for word in words[:11]):
                flags = FLAG_DOUBLE
                uncorrected += 1
            else:
                if any(word[1] == 1 for word in words):
                    corrected += 1
                data = [self.known(copy, word, "ring word %d of module %d" % (w, m)) for w, word in enumerate(words)]
                present, locked = (data[10] >> 3) & 1, (data[10] >> 2) & 1
                flags = 0
                if not present:
                    flags |= FLAG_NO_FRAME
                if not locked:
                    flags |= FLAG_UNLOCKED
                if present:
                    frame_bx = (data[10] >> 4) & 0xFFF
                    if frame_bx != event_bx:
                        flags |= FLAG_BX_MISMATCH
                vector = 0
                for w in range(10):
                    vector = (vector << 32) | data[w]
                vector = (vector << 16) | (data[10] >> 16)
                codes = frame_codes(vector)
            if bx_bad:
                flags |= FLAG_BX_MISMATCH
            if flags & FLAG_BX_MISMATCH:
                self.count_at(count, "BX_MISMATCH", m)
            subs.append(subpacket(m, mode, flags, frame_bx, codes, threshold_cells(settings.threshold[m])))
        if corrected:
            self.count_at(count, "RING_CORR", amount=corrected)
        if uncorrected:
            self.count_at(count, "RING_UNCORR", amount=uncorrected)
        self.finish_packet(copy, packet(copy.event, event_bx, copy.miss, mask, bx_bad=bx_bad, subpackets=subs))

    def finish_packet(self, copy, words):
        copy.words = words
        copy.rows = (len(words) + STORE_ROW_WORDS - 1) // STORE_ROW_WORDS
        copy.stored = copy.p1 + WRITE_OFFSET + copy.rows
        for r in range(copy.rows):
            cycle = copy.p1 + WRITE_OFFSET + r
            self.schedule(cycle, ("write", copy, r))
            self.store_writes[cycle] = self.store_writes.get(cycle, 0) + 1

    def store_write(self, copy, r):
        for i in range(STORE_ROW_WORDS * r, min(len(copy.words), STORE_ROW_WORDS * (r + 1))):
            self.write_memory(self.store, *store_location(copy.slot, i), copy.words[i])

    def run_agenda(self, t):
        for action in self.agenda.pop(t, ()):
            kind = action[0]
            if kind == "read":
                self.ring_read(action[1], action[2])
            elif kind == "bx":
                self.bx_read(action[1])
            elif kind == "write":
                self.store_write(action[1], action[2])
            elif kind == "mark":
                self.cut_mark(t, action[1])

    # READOUT
    def readout(self, t, ready):
        out = self.out
        taken = out is not None and ready
        if taken:
            self.take(t, out)
        give = self.buffer[0] if self.buffer and self.skid is None else None

        # READ ISSUE
        read = []
        writing = self.store_writes.pop(t, 0)
        if self.copies and not writing:
            copy = self.copies[0]
            if copy.stored is not None and t >= copy.stored:
                first = STORE_ROW_WORDS * copy.next_row
                last = min(len(copy.words), first + STORE_ROW_WORDS)
                if len(self.buffer) + len(self.arriving) + last - first <= BUFFER_WORDS:
                    read = [self.store_word(t, copy, i) for i in range(first, last)]
                    copy.next_row += 1
                    if copy.next_row == copy.rows:
                        self.copies.popleft()
                        self.occupancy_change -= 1

        # OUTPUT STAGE
        if give is not None:
            self.buffer.popleft()
        if out is None or taken:
            if self.skid is not None:
                self.out, self.skid = self.skid, None
            else:
                self.out = give
            if self.out is not None and self.out[2] == 0:
                self.seen_first[self.out[0]] = t + 1
        elif give is not None:
            self.skid = give
        self.buffer.extend(self.arriving)
        self.arriving = read

    def store_word(self, t, copy, i):
        value, errors = self.store.read(*store_location(copy.slot, i))
        if value is None:
            raise ValueError("event %d: store word %d holds no known value" % (copy.event, i))
        if errors >= 2:
            value = 0
            self.count_at(t + 1, "STORE_UNCORR")
        elif errors == 1:
            self.count_at(t + 1, "STORE_CORR")
        return (copy, value, i)

    def take(self, t, token):
        copy, value, i = token
        if i == 0:
            seen = Seen(copy, self.seen_first.pop(copy, t))
            self.seen.append(seen)
            self.current = seen
        seen = self.current
        seen.words.append(value)
        if i == len(copy.words) - 1:
            seen.state = int(crc32_words(seen.words[:-1]) == seen.words[-1])
            self.current = None
            self.outstanding.remove(copy)

    def pending_stream(self, t):
        """A stored packet is not yet completely sent."""
        outstanding = self.outstanding
        if not outstanding:
            return False
        head = outstanding[0].stored
        if head is not None and head <= t:
            return True
        return any(copy.stored is not None and copy.stored <= t for copy in outstanding)

    # REGISTERS
    def write_error(self, addr, data):
        """PSLVERR of a write, decided before any stall."""
        addr &= 0xFFC
        if addr < 0x100:
            if addr in (0x008, 0x018, 0x01C, 0x044, 0x048):
                return 0
            if addr == 0x00C:
                return int(self.apply_pending)
            if addr == 0x040:
                return int(not 8 <= data & 0x1FF <= 500)
            if addr == 0x04C:
                return int(data & 0x3F > self.events)
            return 1
        m = (addr >> 8) - 1
        if m >= self.n_modules:
            return 1
        offset = addr & 0xFF
        if offset == 0x00:
            return int(data & 3 == 3 or (data >> 4) & 7 == 7)
        if 0x40 <= offset <= 0x6C:
            return 0
        return 1

    def shadow_address(self, addr):
        addr &= 0xFFC
        if addr in (0x040, 0x044, 0x048, 0x04C):
            return True
        if 0x100 <= addr < 0x400:
            offset = addr & 0xFF
            return offset == 0x00 or 0x40 <= offset <= 0x6C
        return False

    def stalls(self, addr, t):
        return self.shadow_address(addr) and (self.apply_pending or self.apply_cycle == t)

    def write(self, t, addr, data):
        addr &= 0xFFC
        if addr == 0x008:
            for m in range(self.n_modules):
                if data >> m & 1:
                    self.aligners[m].drop()
                    self.count_at(t + 1, "LOCK_LOSS", m)
                    self.realign_cycle[m] = t
            if data >> 8 & 1:
                self.clear_counters(t)
        elif addr == 0x00C:
            if data & 1:
                self.apply_pending = True
                self.apply_min = t + 3
        elif addr == 0x018:
            self.irq_status &= ~data
        elif addr == 0x01C:
            self.irq_enable = data & self.irq_mask()
        elif addr == 0x040:
            self.shadow.latency = data & 0x1FF
        elif addr == 0x044:
            self.shadow.bcr = data & 0xF
        elif addr == 0x048:
            self.shadow.link = data & 0xFF
        elif addr == 0x04C:
            self.shadow.busy_level = data & 0x3F
        else:
            m, offset = (addr >> 8) - 1, addr & 0xFF
            if offset == 0x00:
                self.shadow.mode[m] = data & MODE_MASK
            else:
                self.shadow.threshold[m][(offset - 0x40) >> 2] = data & THRESHOLD_MASK

    def read(self, addr):
        """(data, PSLVERR) of a read in its setup cycle."""
        addr &= 0xFFC
        if addr < 0x100:
            value = self.global_read(addr)
            return (0, 1) if value is None else (value, 0)
        m = (addr >> 8) - 1
        if m >= self.n_modules:
            return 0, 1
        offset = addr & 0xFF
        if offset == 0x00:
            return self.shadow.mode[m], 0
        if 0x40 <= offset <= 0x6C:
            return self.shadow.threshold[m][(offset - 0x40) >> 2], 0
        if offset == 0x80:
            return self.active.mode[m], 0
        if 0xC0 <= offset <= 0xEC:
            return self.active.threshold[m][(offset - 0xC0) >> 2], 0
        if offset in MODULE_COUNTERS:
            return self.module_counters[m][MODULE_COUNTERS[offset]], 0
        return 0, 1

    def global_read(self, addr):
        settings = {0x040: self.shadow, 0x060: self.active}
        if addr == 0x000:
            return ID_VALUE
        if addr == 0x004:
            return self.n_modules | (self.events << 8)
        if addr in (0x008, 0x00C):
            return 0
        if addr == 0x010:
            return int(self.apply_pending)
        if addr == 0x014:
            value = (int(self.timer.running) << 12) | (self.busy_out << 13) | (self.occupancy << 16)
            for m, aligner in enumerate(self.aligners):
                value |= int(aligner.locked) << m
            return value
        if addr == 0x018:
            return self.irq_status
        if addr == 0x01C:
            return self.irq_enable
        if addr == 0x020:
            return self.event_number
        base = addr & ~0x020 if addr in (0x040, 0x044, 0x048, 0x04C, 0x060, 0x064, 0x068, 0x06C) else None
        if base is not None:
            source = settings[0x040 if addr < 0x060 else 0x060]
            return (source.latency, source.bcr, source.link, source.busy_level)[(base - 0x040) >> 2]
        if 0x080 <= addr <= 0x0A4:
            return self.counters[GLOBAL_COUNTERS[(addr - 0x080) >> 2]]
        return None

    def clear_counters(self, t):
        self.clear_cycle = t
        for name in self.counters:
            self.counters[name] = 0
        for table in self.module_counters:
            for name in table:
                table[name] = 0
        self.upsets = 0

    # APB MASTER
    # The shared master completes an access set up in reset without an error, but the event
    # buffer answers every access that it did not decode with PSLVERR.
    def apb_read(self, t, addr):
        if self.apb_next in self.sum_reads:
            self.sum_reads[self.apb_next] = self.upsets
        return self.read(addr)

    def apb_write(self, t, addr, data):
        err = self.write_error(addr, data)
        if not err:
            if self.stalls(addr, t):
                return None
            self.write(t, addr, data)
        return 0, err

    # LINKS
    def link_word(self, t, m, word):
        link = self.active.link
        frame, event = self.aligners[m].word(word, link & 0xF, (link >> 4) & 0xF)
        if event:
            if event == "CRC_ERR":
                self.count_at(t + 1, "CRC_ERR", m)
            else:
                self.count_at(t + 1, "CRC_ERR", m)
                self.count_at(t + 1, "LOCK_LOSS", m)
        if frame is not None and self.timer.running:
            self.capture[m] = ((frame >> 356) & 0xFFF, frame & vm.MASK336)

    # READY GENERATOR
    def ready_pin(self, t):
        while self.ready_changes and self.ready_changes[0][0] <= t:
            _, percent, seed = self.ready_changes.popleft()
            self.ready_percent = percent
            self.ready_state = (seed & FULL) or 1
        percent = self.ready_percent
        if percent == 0:
            return True
        x = self.ready_state
        x ^= (x << 13) & FULL
        x ^= x >> 17
        x ^= (x << 5) & FULL
        self.ready_state = x
        return x % 100 >= percent

    # SIMULATION
    def run(self, commands):
        """Play stimulus commands (tuples in file order); return the expectation lines."""
        events = {}
        self.apb_ops = []
        self.irq_checks = {}
        self.busy_checks = {}
        self.sums = []
        strobe_off, strobe_extra, reset_cycles = set(), set(), set()
        l1a_pins, bcr_pins, ready_changes = set(), set(), []
        last = 0
        link_busy = {}
        for command in commands:
            kind = command[0]
            if kind == "Q":
                last = command[1]
            elif kind == "N":
                strobe_off.add(CYCLES * command[1] - 1)
            elif kind == "S":
                strobe_extra.add(CYCLES * command[1] + command[2])
            elif kind == "X":
                start = CYCLES * command[1] + command[2]
                reset_cycles.update(range(start, start + command[3]))
            elif kind in ("F", "J"):
                t, m = CYCLES * command[1] + command[2], command[3]
                words = command[5] if kind == "F" else [command[4]]
                gaps = command[4] if kind == "F" else 0
                for i, word in enumerate(words):
                    t += (gaps >> i) & 1
                    if (t, m) in link_busy:
                        raise ValueError("two words on link %d at crossing %d phase %d: %s and %s" % (
                            m, t // CYCLES, t % CYCLES, link_busy[(t, m)][:5], command[:5]))
                    link_busy[(t, m)] = command
                    events.setdefault(t, []).append(("word", m, word))
                    t += 1
            elif kind in ("W", "R"):
                self.apb_ops.append(case_file.apb_operation(command, len(self.apb_ops), CYCLES))
            elif kind == "B":
                bcr_pins.add(CYCLES * command[1] + command[2])
            elif kind == "T":
                l1a_pins.add(CYCLES * command[1] + command[2])
            elif kind == "Y":
                ready_changes.append((CYCLES * command[1] + command[2], command[3], command[4]))
            elif kind in ("U", "V"):
                events.setdefault(CYCLES * command[1] + command[2], []).append(command)
            elif kind == "I":
                self.irq_checks[command[1]] = []
            elif kind == "H":
                self.busy_checks[command[1]] = None
            elif kind == "C":
                self.sums.append([command[1], None])
        for t in sorted(bcr_pins):
            if t not in reset_cycles:
                events.setdefault(t + 1, []).append(("B",))

        # Two T lines of one cycle are one pulse on the pin
        for t in sorted(l1a_pins):
            if t not in reset_cycles:
                events.setdefault(t + 1, []).append(("L1A",))
        ready_changes.sort(key=lambda change: change[0])
        self.ready_changes = deque(ready_changes)
        self.ready_percent = 0
        self.ready_state = 1

        def strobe_pin(t):
            if t in strobe_extra:
                return True
            return t >= -1 and t % CYCLES == CYCLES - 1 and t not in strobe_off

        self.apb_next = 0
        self.apb_current = None
        self.apb_free = -RESET_LEAD
        self.upsets = 0
        self.seen = []
        self.seen_first = {}
        self.current = None
        self.sum_reads = {index: None for entry in self.sums for index in entry[0]}
        stop = CYCLES * (last + 1)
        self.trace_valid = bytearray(stop + RESET_LEAD)
        self.trace_ready = bytearray(stop + RESET_LEAD)
        self.trace_pending = bytearray(stop + RESET_LEAD)
        irq_cycles = {}
        for k in self.irq_checks:
            for t in (CYCLES * k - 1, CYCLES * k, CYCLES * k + 1):
                irq_cycles[t] = k
        self.irq_changes = []
        irq_pin = None
        for t in range(-RESET_LEAD, stop):
            self.now = t
            ready = self.ready_pin(t)
            reset = t in reset_cycles
            after_reset = t - 1 in reset_cycles
            index = t + RESET_LEAD

            # INTERRUPT FLOP
            # o_irq shows the level of the bits held in the cycle before, so it is taken here,
            # before anything of this cycle has changed them.
            if self.irq_out != irq_pin:
                irq_pin = self.irq_out
                self.irq_changes.append((t, irq_pin))
            if t in irq_cycles:
                self.irq_checks[irq_cycles[t]].append(irq_pin)
            self.irq_out = 0 if reset else self.irq_level()

            # HELD IN RESET
            if reset and after_reset:
                if t % CYCLES == 0 and t // CYCLES in self.busy_checks:
                    self.busy_checks[t // CYCLES] = 0
                self.apb_cycle(t, False, True)
                self.trace_ready[index] = ready
                for item in events.get(t, ()):
                    if item[0] == "V":
                        self.flip(item)
                continue

            # OUTPUTS OF THIS CYCLE
            if t % CYCLES == 0 and t // CYCLES in self.busy_checks:
                self.busy_checks[t // CYCLES] = 0 if after_reset else self.busy_out
            self.trace_valid[index] = self.out is not None
            self.trace_ready[index] = ready
            self.trace_pending[index] = self.pending_stream(t)
            self.uncertain = reset

            # RAM FLIPS
            for item in events.get(t, ()):
                if item[0] == "V":
                    self.flip(item)

            # TIMER
            strobe = strobe_pin(t - 1) and t - 1 not in reset_cycles
            event, error = self.timer.step(strobe)
            if error:
                self.count_at(t, "STROBE_ERR")
            if event:
                self.boundary(t, event)
            elif not self.timer.running:
                self.apply_boundary(t)
            self.ring_writes(t)
            self.run_agenda(t)

            # TRIGGER AND READOUT
            for item in events.get(t, ()):
                if item[0] == "L1A":
                    self.trigger(t)
            self.readout(t, ready)

            # APB, LINKS, BCR, UPSETS
            self.apb_cycle(t, not after_reset, reset)
            for item in events.get(t, ()):
                kind = item[0]
                if kind == "word":
                    if self.realign_cycle.get(item[1]) != t and item[1] < self.n_modules:
                        self.link_word(t, item[1], item[2])
                elif kind == "B":
                    self.timer.bcr(self.active.bcr)
                elif kind == "U":
                    self.upset(t)
            self.apply_counts(t)

            # END OF CYCLE
            self.event_number = (self.event_number + self.event_step) & EVENT_MASK
            self.event_step = 0
            self.busy_out = int(self.occupancy >= self.active.busy_level)
            self.occupancy += self.occupancy_change
            self.occupancy_change = 0
            if reset:
                self.reset_edge(t)
        if self.apb_next < len(self.apb_ops):
            raise ValueError("APB operation %d did not finish before the end of the case" % self.apb_next)
        for entry in self.sums:
            totals = {self.sum_reads[index] for index in entry[0]}
            if len(totals) != 1:
                raise ValueError("an upset counts between the reads %s of a C line" % entry[0])
            entry[1] = totals.pop()
        return self.expectation(last)

    # Two upsets of one cycle count once or twice, as the testbench puts them in one group or in two.
    def upset(self, t):
        if t in self.counts and any(name == "UPSET" for name, _, _ in self.counts[t]):
            raise ValueError("two U lines at crossing %d phase %d" % (t // CYCLES, t % CYCLES))
        self.count_at(t, "UPSET")

    def flip(self, item):
        _, _, _, target, macro, addr, bit = item
        memory = self.ring if target == "R" else self.store
        memory.flip(macro, addr, bit)

    def reset_edge(self, t):
        """The edge that ends the first cycle with i_rst_n low."""
        if self.current is not None:
            self.current.state = 2
            self.current = None
        self.seen_first = {}
        self.reset_state()
        self.upsets = 0
        self.counts = {}

        # A write still stalled at the reset edge is dropped and completes after the reset with PSLVERR
        op = self.apb_current
        if op is not None and op["decoded"] and op["setup"] < t:
            op["decoded"] = False
            op["rdata"], op["err"] = 0, 1

    # EXPECTATION
    def expectation(self, last):
        if self.current is not None:
            raise ValueError("a packet is still on the stream at the end of the case")
        lines = []
        for i, seen in enumerate(self.seen):
            state = 2 if seen.state is None else seen.state
            lines.append("K %d %d %s" % (i, state, " ".join("%08x" % w for w in seen.words)))
            lines.append("O %d %d %d" % (i, seen.first_valid // CYCLES, seen.first_valid % CYCLES))
        lines.append("Z %d" % len(self.seen))
        lines += case_file.apb_lines(self.apb_ops, CYCLES)
        for k in sorted(self.irq_checks):
            levels = self.irq_checks[k]
            if len(set(levels)) == 1:
                lines.append("I %d %d" % (k, levels[0]))
        lines += ["L %d %d %d" % (t // CYCLES, t % CYCLES, level) for t, level in self.irq_changes]
        for k in sorted(self.busy_checks):
            if self.busy_checks[k] is not None:
                lines.append("H %d %d" % (k, self.busy_checks[k]))
        lines += case_file.sum_lines(self.sums)
        return lines


# STIMULUS FILES
STIMULUS_READERS = {
    "T": lambda fields: ("T", int(fields[1]), int(fields[2])),
    "Y": lambda fields: ("Y",) + tuple(int(x) for x in fields[1:5]),
    "V": lambda fields: ("V", int(fields[1]), int(fields[2]), fields[3]) + tuple(int(x) for x in fields[4:7]),
    "M": lambda fields: ("M", int(fields[1])),
}


def parse_stimulus(text):
    return case_file.parse_stimulus(text, STIMULUS_READERS)
