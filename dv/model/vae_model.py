"""Bit-exact transaction-level reference model of Veronica-AE."""

import heapq
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import case_file  # noqa: E402

# CONSTANTS
SYNC = 0xA5C3
BX_MAX = 3563
REGION_ENTRIES = 256
DESCRIPTORS = 16
BANK_WORDS = 163
CYCLES = 9
SCRUB_STEP = 4
SCRUB_VISITS = 2 * BANK_WORDS
RESET_LEAD = 9  # first cycle with i_rst_n high is nine cycles before crossing 0

# ENCODER READS
# Words read for module m in beat j, as cycle offsets from the boundary
# (plus 3m + j), and the cycles after the boundary (plus 3m) at which the
# record is complete and at which it counts.
CONV_WORDS = tuple(range(144, 154)) + (162,)
BIAS_WORDS = tuple(range(154, 163))
READ_BEATS = ((2, CONV_WORDS), (8, None), (9, BIAS_WORDS))
RECORD_DONE = 11
COUNT_CYCLE = 16
READ, FINISH, WRITEBACK = 0, 1, 2  # order of bank events within one cycle

MODE_DISABLED, MODE_ENCODER, MODE_TOPN, MODE_THRESHOLD = 0, 1, 2, 3

IRQ_WATCHDOG, IRQ_STROBE, IRQ_WERR, IRQ_SWAP_REFUSED, IRQ_SEU = 1, 2, 4, 8, 16

GLOBAL_COUNTERS = ["SEU", "WERR_CORR", "WERR_UNCORR", "SCRUB_FIX", "SCRUB_PASS",
                   "WATCHDOG", "STROBE_ERR", "SWAP_REFUSED", "FIXED_DISCARD"]
MODULE_COUNTERS = {0xF0: "SEU", 0xF4: "CRC_ERR", 0xF8: "TRUNC", 0xFC: "BX_MISMATCH", 0x8C: "LOCK_LOSS"}

MODE_MASK = 0x070FFFF3
QUOTA_MASK = 0xF77


# CRC-8
def _crc_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
        table.append(crc)
    return table


CRC_TABLE = _crc_table()
CRC_TABLE16 = [CRC_TABLE[CRC_TABLE[value >> 8] ^ (value & 0xFF)] for value in range(1 << 16)]
MASK336 = (1 << 336) - 1


_CRC_MEMO = {}


def _crc_message(message):
    crc = 0
    table = CRC_TABLE16
    data = message.to_bytes(48, "big")
    for i in range(0, 48, 2):
        crc = table[(crc << 8) ^ (data[i] << 8 | data[i + 1])]
    return crc


def frame_crc(frame):
    """CRC over F[383:344] then F[335:0]; a leading zero byte keeps the sum unchanged and aligns it to 16 bits.

    The CRC is linear with a zero initial value, so the head and the cells are summed apart and cached apart.
    """
    head, cells = (frame >> 344) << 336, frame & MASK336
    if len(_CRC_MEMO) > 1 << 20:
        _CRC_MEMO.clear()
    crc_head = _CRC_MEMO.get(head)
    if crc_head is None:
        crc_head = _CRC_MEMO[head] = _crc_message(head)
    crc_cells = _CRC_MEMO.get(cells)
    if crc_cells is None:
        crc_cells = _CRC_MEMO[cells] = _crc_message(cells)
    return crc_head ^ crc_cells


def frame_words(frame):
    return [(frame >> (64 * (5 - i))) & ((1 << 64) - 1) for i in range(6)]


def words_frame(words):
    frame = 0
    for word in words:
        frame = (frame << 64) | word
    return frame


def build_frame(bx, codes, reserved=0, crc_flip=0, sync=SYNC):
    frame = (sync << 368) | ((bx & 0xFFF) << 356) | ((reserved & 0xFFF) << 344)
    bits = np.unpackbits(np.asarray(codes, dtype=np.uint8).reshape(48, 1), axis=1)[:, 1:]
    frame |= int.from_bytes(np.packbits(bits.reshape(-1)).tobytes(), "big")
    frame |= ((frame_crc(frame) ^ crc_flip) & 0xFF) << 336
    return frame_words(frame)


def frame_codes(frame):
    bits = np.unpackbits(np.frombuffer((frame & MASK336).to_bytes(42, "big"), dtype=np.uint8))
    return bits.reshape(48, 7) @ CODE_WEIGHTS


# DECODE AND SELECTION CODES
def decode(code):
    exponent, mantissa = code >> 3, code & 7
    return mantissa if exponent == 0 else (8 + mantissa) << (exponent - 1)


CODE_WEIGHTS = np.array([64, 32, 16, 8, 4, 2, 1], dtype=np.int64)
LIN_TABLE = np.array([decode(code) for code in range(128)], dtype=np.int64)


def encode_value(value):
    """Re-encode an 8-bit cell value in 4E3M, rounded down."""
    value = int(value)
    if value < 8:
        return value
    top = value.bit_length() - 1
    return ((top - 2) << 3) | ((value >> (top - 3)) - 8)


CODE_OF_VALUE = np.array([encode_value(v) for v in range(256)], dtype=np.int64)


def calibrate(codes, cal, cal_shift):
    lin = LIN_TABLE[np.asarray(codes, dtype=np.int64)]
    return np.minimum(255, (lin * np.asarray(cal, dtype=np.int64)) >> cal_shift)


def topn_entries(cells, count):
    order = np.lexsort((np.arange(48), -cells))[:count]
    return [(int(a) << 7) | int(CODE_OF_VALUE[cells[a]]) for a in order]


def topn_words(entries, count):
    bits = 0
    for e, entry in enumerate(entries):
        bits |= entry << (13 * e)
    return [(bits >> (32 * w)) & 0xFFFFFFFF for w in range(topn_width(count))]


def topn_width(count):
    return (13 * count + 31) // 32


def threshold_select(cells, threshold):
    addresses = np.nonzero(cells >= threshold)[0]
    entries = [(int(a) << 7) | int(CODE_OF_VALUE[cells[a]]) for a in addresses]
    return entries, int(cells.sum())


def fixed_width(mode, count):
    if mode == MODE_ENCODER:
        return 2
    if mode == MODE_TOPN:
        return topn_width(count)
    return 0


# WEIGHT BANK LAYOUT
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_weights(wc, bc, wd, bd, sc, sd):
    wc = np.asarray(wc).reshape(4, 3, 3)
    wd = np.asarray(wd).reshape(16, 48)
    words = [0] * BANK_WORDS
    for k in range(3):
        string = 0
        for o in range(16):
            for f in range(4):
                for j in range(4):
                    t = 16 * o + 4 * f + j
                    string |= (int(wd[o][12 * f + 4 * k + j]) & 0x3F) << (6 * t)
        for w in range(48):
            words[48 * k + w] = (string >> (32 * w)) & 0xFFFFFFFF
    for n in range(36):
        f, u, v = n // 9, (n // 3) % 3, n % 3
        words[144 + n // 5] |= (int(wc[f][u][v]) & 0x3F) << (6 * (n % 5))
    for w in range(2):
        words[152 + w] = (int(bc[2 * w]) & 0xFFFF) | ((int(bc[2 * w + 1]) & 0xFFFF) << 16)
    for w in range(8):
        words[154 + w] = (int(bd[2 * w]) & 0xFFFF) | ((int(bd[2 * w + 1]) & 0xFFFF) << 16)
    words[162] = (int(sc) & 0xF) | ((int(sd) & 0xF) << 4)
    return words


def unpack_weights(words):
    wd = np.zeros((16, 48), dtype=np.int64)
    for k in range(3):
        string = 0
        for w in range(48):
            string |= (words[48 * k + w] & 0xFFFFFFFF) << (32 * w)
        for o in range(16):
            for f in range(4):
                for j in range(4):
                    t = 16 * o + 4 * f + j
                    wd[o][12 * f + 4 * k + j] = signed(string >> (6 * t), 6)
    wc = np.zeros((4, 3, 3), dtype=np.int64)
    for n in range(36):
        wc[n // 9][(n // 3) % 3][n % 3] = signed(words[144 + n // 5] >> (6 * (n % 5)), 6)
    bc = np.array([signed(words[152 + i // 2] >> (16 * (i % 2)), 16) for i in range(4)], dtype=np.int64)
    bd = np.array([signed(words[154 + i // 2] >> (16 * (i % 2)), 16) for i in range(16)], dtype=np.int64)
    return {"wc": wc, "bc": bc, "wd": wd, "bd": bd,
            "sc": words[162] & 0xF, "sd": (words[162] >> 4) & 0xF}


# ENCODER
# Row and column of the cell under each conv position and kernel tap, -1 outside the grid.
_PATCH = np.full((12, 9), 48, dtype=np.int64)
for _i in range(3):
    for _j in range(4):
        for _u in range(3):
            for _v in range(3):
                _r, _c = 2 * _i + _u - 1, 2 * _j + _v - 1
                if 0 <= _r < 6 and 0 <= _c < 8:
                    _PATCH[4 * _i + _j][3 * _u + _v] = 8 * _r + _c


def rounding(shift):
    return (1 << (shift - 1)) if shift > 0 else 0


def conv_acc(cells, weights):
    """Conv accumulators as (batch, 48) in flatten order 12f + 4i + j."""
    padded = np.concatenate([cells, np.zeros((cells.shape[0], 1), dtype=cells.dtype)], axis=1)
    patches = padded[:, _PATCH]
    acc = patches @ weights["wc"].reshape(4, 9).T + weights["bc"]
    return acc.transpose(0, 2, 1).reshape(cells.shape[0], 48)


def encode_batch(cells, weights):
    cells = np.asarray(cells, dtype=np.int64).reshape(-1, 48)
    sc, sd = weights["sc"], weights["sd"]
    act = np.minimum(255, (np.maximum(conv_acc(cells, weights), 0) + rounding(sc)) >> sc)
    acc = act @ weights["wd"].T + weights["bd"]
    return np.clip((acc + rounding(sd)) >> sd, -8, 7)


def latent_words(latents):
    words = [0, 0]
    for o, z in enumerate(latents):
        words[o // 8] |= (int(z) & 0xF) << (4 * (o % 8))
    return words


# SETTINGS
class Settings:
    """One copy of every swapped setting, held as register words."""

    def __init__(self, n_modules, n_lanes):
        self.mode = []
        for m in range(3):
            mode = MODE_ENCODER if 1 + 2 * (m + 1) <= n_lanes and m < n_modules else MODE_DISABLED
            self.mode.append(mode | (4 << 4) | (7 << 16))
        self.quota = [2 | ((n_lanes - 1) << 4) | (1 << 8) for _ in range(3)]
        self.cal = [[0x80808080] * 12 for _ in range(3)]
        self.latency = 8
        self.bcr = 0
        self.link = 3 | (3 << 4) | (3 << 8)
        self.cal_cache = {}

    def copy(self):
        other = Settings.__new__(Settings)
        other.mode = list(self.mode)
        other.quota = list(self.quota)
        other.cal = [list(words) for words in self.cal]
        other.latency, other.bcr, other.link = self.latency, self.bcr, self.link
        other.cal_cache = {}
        return other

    def module_mode(self, m):
        return self.mode[m] & 3

    def count(self, m):
        return (self.mode[m] >> 4) & 0xF

    def threshold(self, m):
        return (self.mode[m] >> 8) & 0xFF

    def cal_shift(self, m):
        return (self.mode[m] >> 16) & 0xF

    def delay(self, m):
        return (self.mode[m] >> 24) & 7

    def quotas(self, m):
        word = self.quota[m]
        return word & 7, (word >> 4) & 7, (word >> 8) & 0xF

    def cal_bytes(self, m):
        key = tuple(self.cal[m])
        if self.cal_cache.get(m, (None,))[0] != key:
            words = np.array(self.cal[m], dtype=np.uint32).astype("<u4").tobytes()
            self.cal_cache[m] = (key, np.frombuffer(words, dtype=np.uint8).astype(np.int64))
        return self.cal_cache[m][1]

    def width(self, m):
        key = (m, self.mode[m])
        if key not in self.cal_cache:
            self.cal_cache[key] = fixed_width(self.module_mode(m), self.count(m))
        return self.cal_cache[key]


def check_settings(settings, n_modules, n_lanes):
    modules = range(n_modules)
    threshold = [m for m in modules if settings.module_mode(m) == MODE_THRESHOLD]
    fixed = sum(settings.width(m) for m in modules)
    if 1 + fixed + sum(settings.quotas(m)[0] for m in threshold) > n_lanes:
        return 1
    if any(settings.quotas(m)[0] < 2 for m in threshold):
        return 2
    if any(settings.quotas(m)[0] > settings.quotas(m)[1] for m in threshold):
        return 3
    if any(settings.quotas(m)[2] < 1 for m in threshold):
        return 4
    if any(not 1 <= settings.count(m) <= 12 for m in modules if settings.module_mode(m) == MODE_TOPN):
        return 5
    if any(settings.delay(m) > 6 for m in modules):
        return 6
    if not 6 <= settings.latency <= 16:
        return 7
    return 0


# ALLOCATION
class Allocator:
    """Guarantee, deficit round robin and fill, with state kept across crossings."""

    def __init__(self, n_modules):
        self.n_modules = n_modules
        self.pointer = 0
        self.deficit = [0] * n_modules
        self.in_turn = [0] * n_modules

    def allocate(self, pool, eligible, quotas, taking_part):
        n = self.n_modules
        grant = [0] * n
        for m in range(n):
            if taking_part[m]:
                grant[m] = min(quotas[m][0], eligible[m])
        remaining = pool - sum(grant)

        # DEFICIT ROUND ROBIN
        start = self.pointer
        for step in range(n):
            if remaining <= 0:
                break
            m = (start + step) % n
            cap, quantum = quotas[m][1], quotas[m][2]
            want = min(eligible[m] - grant[m], cap - grant[m]) if taking_part[m] else 0
            if want <= 0:
                self.deficit[m] = 0
                self.in_turn[m] = 0
                self.pointer = (m + 1) % n
                continue
            if not self.in_turn[m]:
                self.deficit[m] += quantum
                self.in_turn[m] = 1
            take = min(self.deficit[m], want, remaining)
            grant[m] += take
            self.deficit[m] -= take
            remaining -= take
            if self.deficit[m] == 0 or take == want:
                if grant[m] == eligible[m]:
                    self.deficit[m] = 0
                elif grant[m] == cap:
                    self.deficit[m] = min(self.deficit[m], quantum)
                self.in_turn[m] = 0
                self.pointer = (m + 1) % n
            else:
                remaining = 0

        # FILL
        for step in range(n):
            if remaining <= 0:
                break
            m = (self.pointer + step) % n
            if not taking_part[m]:
                continue
            take = min(eligible[m] - grant[m], quotas[m][1] - grant[m], remaining)
            if take > 0:
                grant[m] += take
                remaining -= take
        return grant


# THRESHOLD RECORDS
QUEUE_EDGE = 11  # record of module m joins the queue at the end of cycle boundary + 3m + 11


class Record:
    __slots__ = ("module", "crossing", "bx", "entries", "total", "deadline", "sent", "dropped", "words", "cut", "age",
                 "queued")

    def __init__(self, module, crossing, bx, entries, total, deadline):
        self.module, self.crossing, self.bx = module, crossing, bx
        self.entries, self.total, self.deadline = entries, total, deadline
        self.sent = 0
        self.dropped = False
        self.cut = 0
        self.age = 0
        self.words = 2 + (len(entries) + 1) // 2
        self.queued = None

    def gone(self):
        return self.dropped or self.sent == self.words

    def word(self, index, crossing, cut):
        if index == 0:
            age = crossing - self.crossing
            return (1 << 31) | (len(self.entries) << 24) | (self.total << 10) | ((age & 0x1F) << 5) | (cut << 4)
        if index == 1:
            return (3 << 30) | self.bx
        i = index - 2
        low = self.entries[2 * i]
        high = self.entries[2 * i + 1] if 2 * i + 1 < len(self.entries) else 0
        return (high << 13) | low


class Module:
    """Link aligner, delay line, BX check and threshold queue of one module."""

    def __init__(self):
        self.locked = False
        self.candidate = []
        self.good_run = 0
        self.bad_run = 0
        self.slots = [None] * 8
        self.mismatch_run = 0
        self.misaligned = False
        self.masked_last = False
        self.queue = []
        self.used = 0
        self.cut_armed = False


class Model(case_file.ApbMaster):
    def __init__(self, n_modules, n_lanes):
        self.n_modules, self.n_lanes = n_modules, n_lanes
        self.expect = []
        self.flooding = None  # module named on O lines, set by the case
        self.notes = {"fixed_checked": 0, "over_demand": 0, "pool_words": 0, "pool_used": 0, "other_truncations": 0,
                      "scrub_worst_gap": 0, "flip_to_fix": 0, "masked_records": 0, "unmasked_records": 0}
        self.weight_cache = {}
        self.swap_log = []
        self.swap_cycles = []
        self.jobs = []
        self.job_weights = []
        self.now = -RESET_LEAD
        self.reset_state()

    # RESET
    def reset_state(self):
        n = self.n_modules
        self.running = False
        self.phase = 0
        self.crossing = 0
        self.bx = 0
        self.bx_of = {}
        self.bcr_zero = set()
        self.strobe_phase = None
        self.strobe_run = 0
        self.relocked = False
        self.shadow = Settings(n, self.n_lanes)
        self.active = self.shadow.copy()
        self.output = self.shadow.copy()
        self.out_switch = None
        self.swap_pending = False
        self.swap_min_cycle = 0
        self.swap_bits = 0
        self.swap_ticks = 0  # boundaries for the swap rules, every cycle while the timer is stopped
        self.busy_until = -1
        self.bank_stall_until = -1
        self.discards = {}  # due crossing to the modules of its discarded fixed records still to count
        self.last_refused = 0
        self.reason = 0
        self.active_bank = 0
        self.banks = [[0] * BANK_WORDS, [0] * BANK_WORDS]
        self.flips = [[0] * BANK_WORDS, [0] * BANK_WORDS]
        self.bank_version = [0, 0]
        self.counters = {name: 0 for name in GLOBAL_COUNTERS}
        self.module_counters = [{name: 0 for name in MODULE_COUNTERS.values()} for _ in range(3)]
        self.irq_status = 0
        self.irq_enable = 0
        self.werr_info = 0
        self.modules = [Module() for _ in range(n)]
        self.ring = {}
        self.pending_records = {}
        self.trunc_flags = {}
        self.lanes = {}
        self.allocator = Allocator(n)
        self.scrub_next = None
        self.scrub_index = 0
        self.scrub_last = {}
        self.bank_events = []
        self.bank_sequence = 0
        self.apb_bank_write = {}
        self.clear_cycle = None
        self.event_cycle = None  # cycle of the bank event being run, None outside bank_until
        self.realign_cycle = {}

    # COUNTERS AND IRQ
    def count(self, name, module=None):
        # A count in the cycle of a CTRL.CLEAR write is lost with the clear.
        cycle = self.now if self.event_cycle is None else self.event_cycle
        if cycle == self.clear_cycle:
            return
        if module is None:
            self.counters[name] = min(0xFFFF, self.counters[name] + 1)
        else:
            table = self.module_counters[module]
            table[name] = min(0xFFFF, table[name] + 1)

    def raise_irq(self, bits):
        self.irq_status |= bits

    def irq_mask(self):
        bits = 0x1F
        for m in range(self.n_modules):
            bits |= (1 << (8 + m)) | (1 << (12 + m)) | (1 << (16 + m)) | (1 << (20 + m))
        return bits

    def flag_truncation(self, module, crossing, cycle, source):
        """Flag a dropped record in the header of crossing and count it at the edge that ends cycle.

        A drop at write is flagged from its count event, because a relock boundary before that edge discards
        the record in the datapath without a flag or a count.
        """
        if source != "write":
            self.trunc_flags.setdefault(crossing, set()).add(module)
        self.bank_event(cycle, FINISH, ("trunc", module, source, crossing))

    def count_truncation(self, module, source, crossing):
        self.count("TRUNC", module)
        self.raise_irq(1 << (8 + module))
        if source == "write":
            self.trunc_flags.setdefault(crossing, set()).add(module)

    # TIMER
    def advance_bx(self, crossing):
        if crossing in self.bcr_zero:
            self.bcr_zero.discard(crossing)
            return 0
        return 0 if self.bx >= BX_MAX else self.bx + 1

    def timer_cycle(self, t, strobe):
        """Advance the timer by one cycle; return 'start', 'boundary', 'relock' or None."""
        if not self.running:
            if strobe:
                self.running = True
                self.phase = 0
                self.crossing = 0
                self.bx = 0
                return "start"
            return None
        self.phase = (self.phase + 1) % CYCLES
        event = None
        if self.phase == 0:
            event = "boundary"
        if strobe:
            if self.phase == 0:
                self.strobe_run = 0
                self.strobe_phase = None
            else:
                self.count("STROBE_ERR")
                self.raise_irq(IRQ_STROBE)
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
            self.bx = self.advance_bx(self.crossing)
        return event

    # FLUSH
    def flush(self):
        """Relock flush; the crossing is already the one that starts here."""
        for module in self.modules:
            module.slots = [None] * 8
        self.ring = {}
        self.pending_records = {}
        self.discards = {}

        # BX checks not yet run in this cycle are cut with their counts, while
        # a count that lands here from a check in the cycle before stays.
        # Encoder records started before this cycle whose count cycle is later
        # are dropped without a count.
        now = self.now
        dropped = {id(action[1]) for _, _, _, action in self.bank_events
                   if action[0] == "count" and action[1]["start"] < now
                   and action[1]["start"] + 3 * action[1]["module"] + COUNT_CYCLE > now}

        # Truncations still to land are those of the allocation that this
        # relock abandons, which the flush counts instead, and drops at write
        # whose queue edge is not before the boundary, which go uncounted.
        abandoned = [0] * self.n_modules
        for cycle, _, _, action in self.bank_events:
            if action[0] == "trunc" and cycle >= now and action[2] == "allocation":
                abandoned[action[1]] += 1
        self.bank_events = [event for event in self.bank_events if event[3][0] not in ("discard", "check")
                            and (event[3][0] not in ("read", "finish", "count") or id(event[3][1]) not in dropped)
                            and (event[3][0] != "trunc" or event[0] < now)]
        heapq.heapify(self.bank_events)

        # The words allocated for this crossing never reach the lanes, so
        # records finished by that allocation are discarded like the others.
        removed = self.lanes.pop(self.crossing, None)
        for m, module in enumerate(self.modules):
            # A record whose queue edge is not before the relock boundary is
            # still in the datapath, so it goes without a count.
            lost = [record for record in module.queue if not record.gone() and record.queued < now]
            lost += [record for record in (removed["records"] if removed else ()) if record.module == m]
            for _ in range(len(lost) + abandoned[m]):
                self.flag_truncation(m, self.crossing + 1, now, "flush")
            module.queue = []
            module.used = 0

    # CROSSING BOUNDARY
    def boundary(self, t):
        c = self.crossing
        self.bx_of[c] = self.bx
        self.swap_ticks += 1
        if self.swap_pending and t >= self.swap_min_cycle:
            self.apply_swap(c, t)
        for module in self.modules:
            module.slots[c % 8] = None
        self.input_crossing(c)
        self.write_record(c - 1)
        self.allocate(c + 1)

    def stopped_cycle(self, t):
        """A cycle with the timer stopped counts as a boundary for the swap rules and for nothing else."""
        self.swap_ticks += 1
        if self.swap_pending and t >= self.swap_min_cycle:
            self.apply_swap(None, t)
        if self.out_switch and self.out_switch[0] == self.swap_ticks:
            self.switch_output(None)

    def swap_active(self):
        return self.swap_pending or self.out_switch is not None or self.busy() or self.bank_stalled()

    def apply_swap(self, x, t):
        """Swap at boundary X, crossing x, or at a cycle with the timer stopped when x is None."""
        self.swap_pending = False
        code = check_settings(self.shadow, self.n_modules, self.n_lanes)
        self.swap_log.append((x, code))
        self.swap_cycles.append(t)
        if code:
            self.bank_event(t, FINISH, ("refused",))
            self.last_refused = 1
            self.reason = code
            return
        self.last_refused = 0
        latency_new = self.active.latency
        if self.swap_bits & 1:
            latency_old = self.active.latency
            self.active = self.shadow.copy()
            latency_new = self.active.latency
            if latency_new < latency_old and x is not None:
                self.discard_fixed(x, latency_new)
            self.out_switch = (self.swap_ticks + latency_new - 1, self.active.copy())
        if self.swap_bits & 2:
            self.active_bank ^= 1
            self.bank_stall_until = self.swap_ticks + 2
        self.busy_until = self.swap_ticks + latency_new

    # FIXED DISCARDS
    def discard_fixed(self, x, latency):
        """Drop the ring entries that a decrease of L at X leaves unsent and hold their counts by due crossing.

        Threshold and disabled modules have no fixed record to count, while masked encoder and top-N records do.
        """
        for due in [due for due, entry in self.ring.items() if entry["crossing"] < x and due >= x + latency]:
            entry = self.ring.pop(due)
            modules = {m for m in range(self.n_modules) if entry["records"][m] is not None}
            if modules:
                self.discards.setdefault(due, set()).update(modules)

    def count_discards(self, due, cycle_of):
        """Schedule the held counts of crossing due, module m in cycle cycle_of(m)."""
        for m in sorted(self.discards.pop(due, ())):
            self.bank_event(cycle_of(m), FINISH, ("discard",))

    # ENCODER READS AND THEIR COUNTS
    def bank_event(self, cycle, order, action):
        self.bank_sequence += 1
        heapq.heappush(self.bank_events, (cycle, order, self.bank_sequence, action))

    def schedule_reads(self, entry, m, bank):
        start = self.now + 3 * m
        record = {"entry": entry, "module": m, "bank": bank, "single": False, "double": None, "start": self.now}
        for j in range(3):
            for offset, words in READ_BEATS:
                self.bank_event(start + j + offset, READ, ("read", record, words or range(48 * j, 48 * j + 48)))
        self.bank_event(start + RECORD_DONE, FINISH, ("finish", record))
        self.bank_event(start + COUNT_CYCLE, FINISH, ("count", record))

    def encoder_read(self, record, words):
        for word in words:
            flipped = bin(self.flips[record["bank"]][word]).count("1")
            if flipped == 1:
                record["single"] = True
            elif flipped >= 2 and record["double"] is None:
                record["double"] = word

    def finish_record(self, record):
        if record["double"] is None:
            return
        m, entry = record["module"], record["entry"]
        entry["werr"][m] = True
        entry["records"][m] = ("enc", None)
        self.raise_irq(IRQ_WERR)
        if not self.werr_info & 1:
            self.werr_info = 1 | (record["bank"] << 1) | (record["double"] << 8)

    def count_record(self, record):
        if record["double"] is not None:
            self.count("WERR_UNCORR")
        elif record["single"]:
            self.count("WERR_CORR")

    def bank_until(self, limit, last_order=WRITEBACK):
        """Run encoder reads, scrub steps, link status changes and counts in time order up to cycle limit."""
        events = self.bank_events
        while True:
            if self.scrub_next is not None and self.scrub_next <= limit:
                if not events and not any(self.flips[0]) and not any(self.flips[1]):
                    self.scrub_skip(limit)
                    continue
                self.bank_event(self.scrub_next, READ, ("scrub", self.scrub_index))
                self.scrub_index += 1
                self.scrub_next += SCRUB_STEP
                continue
            if not events or (events[0][0], events[0][1]) > (limit, last_order):
                self.event_cycle = None
                return
            cycle, _, _, action = heapq.heappop(events)
            kind = action[0]
            self.event_cycle = cycle

            # The interrupt bit of a link event is raised even when a clear takes its count.
            if kind == "link":
                _, name, m, irq_bit = action
                self.count(name, m)
                if irq_bit is not None:
                    self.raise_irq(1 << (irq_bit + m))
                continue
            if kind == "check":
                self.run_check(cycle, *action[1:])
                continue
            if kind == "trunc":
                self.count_truncation(*action[1:])
                continue
            if kind == "read":
                self.encoder_read(action[1], action[2])
            elif kind == "finish":
                self.finish_record(action[1])
            elif kind == "count":
                self.count_record(action[1])
            elif kind == "scrub":
                self.scrub(cycle, action[1])
            elif kind == "writeback":
                self.writeback(cycle, action[1], action[2], action[3])
            elif kind == "pass":
                self.count("SCRUB_PASS")
            elif kind == "discard":
                self.count("FIXED_DISCARD")
            elif kind == "refused":
                self.count("SWAP_REFUSED")
                self.raise_irq(IRQ_SWAP_REFUSED)

    def weights_for(self, bank):
        key = (bank, self.bank_version[bank])
        if key not in self.weight_cache:
            self.weight_cache = {k: v for k, v in self.weight_cache.items() if k[0] != bank}
            self.weight_cache[key] = (len(self.job_weights), unpack_weights(self.banks[bank]))
            self.job_weights.append(self.weight_cache[key][1])
        return self.weight_cache[key][0]

    def input_crossing(self, c):
        settings = self.active
        latency = settings.latency
        bank = self.active_bank
        entry = {"crossing": c, "bx": self.bx, "masked": [True] * 3, "records": [None] * 3, "werr": [False] * 3}
        for m, module in enumerate(self.modules):
            mode = settings.module_mode(m)
            slot = module.slots[(c - 1 - settings.delay(m)) % 8]
            match = slot is not None and slot[0] == self.bx
            masked = not match or mode == MODE_DISABLED
            entry["masked"][m] = masked
            self.bank_event(self.now + 3 * m, FINISH, ("check", m, masked, match, slot is not None and not match,
                                                       max(1, (settings.link >> 8) & 0xF)))
            cells = None
            if not masked and mode == MODE_THRESHOLD:
                cells = calibrate(frame_codes(slot[1]), settings.cal_bytes(m), settings.cal_shift(m))

            if mode == MODE_ENCODER:
                if masked:
                    entry["records"][m] = ("enc", None)
                else:
                    self.jobs.append((slot[1], settings.cal_bytes(m), settings.cal_shift(m), self.weights_for(bank)))
                    entry["records"][m] = ("enc", len(self.jobs) - 1)
                self.schedule_reads(entry, m, bank)
            elif mode == MODE_TOPN:
                count = settings.count(m)
                if masked:
                    entry["records"][m] = ("topn", [0] * topn_width(count))
                else:
                    self.jobs.append((slot[1], settings.cal_bytes(m), settings.cal_shift(m), -count))
                    entry["records"][m] = ("topn", len(self.jobs) - 1)
            elif mode == MODE_THRESHOLD and not masked:
                entries, total = threshold_select(cells, settings.threshold(m))
                record = Record(m, c, self.bx, entries, total, c + latency + 4)
                record.queued = self.now + 3 * m + QUEUE_EDGE
                self.pending_records[(c, m)] = record
        self.ring[c + latency] = entry

        # The entry of every input crossing holds a record of each module in any mode, and the one that takes
        # the place of a discarded record counts it at its own count cycle.
        self.count_discards(c + latency, lambda m: self.now + 3 * m + COUNT_CYCLE)

    def run_check(self, cycle, m, masked, match, mismatch, limit):
        """BX check of module m in cycle P + 3m; its counts land in the cycle after."""
        module = self.modules[m]
        module.masked_last = masked
        if mismatch:
            module.mismatch_run += 1
            rise = module.mismatch_run >= limit and not module.misaligned
            module.misaligned |= rise
            self.bank_event(cycle + 1, FINISH, ("link", "BX_MISMATCH", m, 20 if rise else None))
        elif match:
            module.mismatch_run = 0
            module.misaligned = False
        else:
            module.mismatch_run = 0

    def write_record(self, c):
        for m, module in enumerate(self.modules):
            record = self.pending_records.pop((c, m), None)
            if record is None:
                continue
            if len(record.entries) <= REGION_ENTRIES - module.used and len(module.queue) < DESCRIPTORS:
                module.queue.append(record)
                module.used += len(record.entries)
            else:
                self.flag_truncation(m, c + 3, record.queued, "write")

    def release(self, module):
        while module.queue and module.queue[0].gone():
            module.used -= len(module.queue.pop(0).entries)

    def switch_output(self, d):
        new = self.out_switch[1]
        for m, module in enumerate(self.modules):
            if self.output.module_mode(m) == MODE_THRESHOLD and new.module_mode(m) != MODE_THRESHOLD:
                for record in module.queue:
                    if not record.gone():
                        record.dropped = True
                        self.flag_truncation(m, d, self.now + CYCLES - 1, "allocation")
        self.output = new
        self.out_switch = None

    def allocate(self, d):
        n = self.n_modules
        if self.out_switch and self.out_switch[0] == self.swap_ticks:
            self.switch_output(d)
        output = self.output

        # DEADLINE DROPS
        for m, module in enumerate(self.modules):
            for record in module.queue:
                if not record.gone() and record.deadline < d:
                    record.dropped = True
                    self.flag_truncation(m, d, self.now + CYCLES - 1, "allocation")
            self.release(module)

        # ELIGIBLE WORDS
        eligible = [0] * n
        taking_part = [output.module_mode(m) == MODE_THRESHOLD for m in range(n)]
        quotas = [output.quotas(m) for m in range(n)]
        for m, module in enumerate(self.modules):
            for record in module.queue:
                if not record.gone() and d >= record.crossing + 3:
                    eligible[m] += record.words - record.sent
        fixed = sum(output.width(m) for m in range(n))
        pool = self.n_lanes - 1 - fixed
        grant = self.allocator.allocate(pool, eligible, quotas, taking_part)
        demand = sum(min(eligible[m], quotas[m][1]) for m in range(n) if taking_part[m])
        over = demand > pool

        # POOL WORDS
        flags = self.trunc_flags.pop(d, set())
        pool_words = []
        finished = []
        for m, module in enumerate(self.modules):
            if m in flags:
                module.cut_armed = True
            left = grant[m]
            for record in module.queue:
                if left == 0:
                    break
                if record.gone() or d < record.crossing + 3:
                    continue
                while left and record.sent < record.words:
                    if record.sent == 0:
                        record.cut = int(module.cut_armed)
                        record.age = d - record.crossing
                        module.cut_armed = False
                    pool_words.append(record.word(record.sent, d, record.cut))
                    record.sent += 1
                    left -= 1
                if record.sent == record.words:
                    finished.append(record)
            self.release(module)
        pool_words += [0] * (pool - len(pool_words))

        # FIXED RECORDS AND HEADER
        # A discarded record that nothing has replaced counts in the cycle that loads the lanes of crossing d.
        self.count_discards(d, lambda m: self.now + CYCLES - 1)
        entry = self.ring.pop(d, None)
        header = (2 << 30) | ((entry["bx"] if entry else 0) << 18)
        fixed_words = []
        fixed_count = 0
        for m in range(n):
            masked = entry["masked"][m] if entry else True
            werr = entry["werr"][m] if entry else False
            header |= ((grant[m] << 3) | (masked << 2) | (werr << 1) | (m in flags)) << (12 - 6 * m)
            width = output.width(m)
            if not width:
                continue
            record = entry["records"][m] if entry else None
            if entry and not masked:
                fixed_count += 1
            if record is None or masked:
                fixed_words += [0] * width
            elif isinstance(record[1], int):
                fixed_words += [("job", record[1], w) for w in range(width)]
            elif record[1] is None:
                fixed_words += [0, 0]
            else:
                fixed_words += record[1]
        self.lanes[d] = {"words": [header] + fixed_words + pool_words, "fixed": fixed_count, "over": over,
                         "records": finished, "pool": pool, "used": sum(grant)}

    # LINK WORDS
    def store_frame(self, m, frame):
        if self.running:
            self.modules[m].slots[self.crossing % 8] = ((frame >> 356) & 0xFFF, frame & MASK336)

    def link_word(self, m, word):
        module = self.modules[m]
        link = self.active.link
        if not module.locked and not module.candidate:
            if (word >> 48) == SYNC:
                module.candidate = [word]
            return
        module.candidate.append(word)
        if len(module.candidate) < 6:
            return
        frame = words_frame(module.candidate)
        module.candidate = []
        good = (frame >> 368) == SYNC and frame_crc(frame) == (frame >> 336) & 0xFF
        if not module.locked:
            if not good:
                module.good_run = 0
                return
            module.good_run += 1
            if module.good_run >= max(1, link & 0xF):
                module.locked = True
                module.good_run = 0
                module.bad_run = 0
                self.store_frame(m, frame)
            return
        if good:
            module.bad_run = 0
            self.store_frame(m, frame)
            return
        self.bank_event(self.now + 1, FINISH, ("link", "CRC_ERR", m, 16))
        module.bad_run += 1
        if module.bad_run >= max(1, (link >> 4) & 0xF):
            self.drop_lock(m)

    def drop_lock(self, m):
        module = self.modules[m]
        module.locked = False
        module.candidate = []
        module.good_run = 0
        module.bad_run = 0
        self.bank_event(self.now + 1, FINISH, ("link", "LOCK_LOSS", m, 12))

    # SCRUBBER
    def scrub_skip(self, limit):
        """Visits with no flipped bit anywhere change nothing but SCRUB_PASS, which counts 3 cycles after the visit."""
        visits = (limit - self.scrub_next) // SCRUB_STEP + 1
        last = self.scrub_index + visits - 1
        for index in range(last - (last + 1) % SCRUB_VISITS, self.scrub_index - 1, -SCRUB_VISITS):
            self.bank_event(self.scrub_next + SCRUB_STEP * (index - self.scrub_index) + 3, WRITEBACK, ("pass",))
        if visits >= SCRUB_VISITS:
            self.notes["scrub_worst_gap"] = max(self.notes["scrub_worst_gap"], SCRUB_STEP * SCRUB_VISITS)
        self.scrub_last = {}  # visits skipped here are evenly spaced, so only gaps around flips are measured
        self.scrub_index += visits
        self.scrub_next += SCRUB_STEP * visits

    def scrub(self, t, index):
        position = index % SCRUB_VISITS
        bank, word = divmod(position, BANK_WORDS)
        last = self.scrub_last.get((bank, word))
        if last is not None:
            self.notes["scrub_worst_gap"] = max(self.notes["scrub_worst_gap"], t - last)
        self.scrub_last[(bank, word)] = t
        flipped = bin(self.flips[bank][word]).count("1")
        if flipped:
            self.bank_event(t + 2, WRITEBACK, ("writeback", bank, word, flipped))
        if position == SCRUB_VISITS - 1:
            self.bank_event(t + 3, WRITEBACK, ("pass",))

    def writeback(self, t, bank, word, flipped):
        if flipped >= 2:
            self.raise_irq(IRQ_WERR)
            if not self.werr_info & 1:
                self.werr_info = 1 | (bank << 1) | (word << 8)
            return
        if self.apb_bank_write.get((bank, word), t - 3) >= t - 2:
            return
        self.flips[bank][word] = 0
        self.count("SCRUB_FIX")
        flipped_at = self.flip_time.pop((bank, word), t)
        self.notes["flip_to_fix"] = max(self.notes["flip_to_fix"], t - flipped_at)

    # REGISTERS
    def stalls(self, addr, t):
        if not self.shadow_location(addr):
            return False

        # The stall of a pending swap lasts through its boundary X, where the shadow copy is checked.
        held = self.swap_pending or (bool(self.swap_cycles) and self.swap_cycles[-1] == t)
        page = addr & 0xC00
        if page == 0x400:
            return held or self.bank_stalled()
        if addr in (0x040, 0x044, 0x048):
            return held
        if 0x100 <= addr < 0x400:
            offset = addr & 0xFF
            return held and (offset in (0x00, 0x04) or 0x40 <= offset <= 0x6C)
        return False

    def shadow_location(self, addr):
        """A shadow setting or shadow-bank word that exists, as opposed to a PSLVERR address among them."""
        if addr & 0xC00 == 0x400:
            return (addr & 0x3FF) >> 2 < BANK_WORDS
        if 0x100 <= addr < 0x400:
            return (addr >> 8) - 1 < self.n_modules
        return True

    def bank_read(self, bank, word):
        flips = self.flips[bank][word]
        data = self.banks[bank][word]
        if bin(flips).count("1") >= 2:
            data ^= flips & 0xFFFFFFFF
        return data

    def busy(self):
        return self.swap_ticks < self.busy_until

    def bank_stalled(self):
        return self.swap_ticks < self.bank_stall_until

    def access(self, t, addr, write, data):
        """One APB access, a write in its completing cycle and a read in its setup cycle; returns (read data, error)."""
        addr &= 0xFFC
        if addr < 0x100:
            return self.global_access(t, addr, write, data)
        if addr < 0x400:
            m = (addr >> 8) - 1
            if m >= self.n_modules:
                return 0, 1
            return self.module_access(m, addr & 0xFF, write, data)
        word = (addr & 0x3FF) >> 2
        if addr >= 0xC00 or word >= BANK_WORDS:
            return 0, 1
        if addr >= 0x800:
            if write:
                return 0, 1
            return self.bank_read(self.active_bank, word), 0
        shadow = self.active_bank ^ 1
        if not write:
            return self.bank_read(shadow, word), 0
        self.banks[shadow][word] = data
        self.flips[shadow][word] = 0
        self.apb_bank_write[(shadow, word)] = t
        self.flip_time.pop((shadow, word), None)
        self.bank_version[shadow] += 1
        return 0, 0

    def global_access(self, t, addr, write, data):
        read_only = {0x000, 0x004, 0x010, 0x014, 0x020, 0x060, 0x064, 0x068, 0x06C}
        read_only |= {0x080 + 4 * i for i in range(len(GLOBAL_COUNTERS))}
        if addr in read_only:
            if write:
                return 0, 1
            return self.global_read(addr), 0
        if addr == 0x008:
            if write:
                for m in range(self.n_modules):
                    if data >> m & 1:
                        self.drop_lock(m)
                        self.realign_cycle[m] = t
                if data >> 8 & 1:
                    self.clear_counters()
            return 0, 0
        if addr == 0x00C:
            if write:
                if self.swap_pending or self.busy():
                    return 0, 1
                if data & 3:
                    self.swap_pending = True
                    self.swap_min_cycle = t + 3
                    self.swap_bits = data & 3
            return 0, 0
        if addr == 0x018:
            if write:
                self.irq_status &= ~data
                if data & IRQ_WERR:
                    self.werr_info = 0
            return (self.irq_status if not write else 0), 0
        if addr == 0x01C:
            if write:
                self.irq_enable = data & self.irq_mask()
            return (self.irq_enable if not write else 0), 0
        fields = {0x040: ("latency", 0x1F), 0x044: ("bcr", 0xF), 0x048: ("link", 0xFFF)}
        if addr in fields:
            name, mask = fields[addr]
            if write:
                setattr(self.shadow, name, data & mask)
                return 0, 0
            return getattr(self.shadow, name), 0
        return 0, 1

    def global_read(self, addr):
        if addr == 0x000:
            return 0x56414501
        if addr == 0x004:
            return self.n_modules | (self.n_lanes << 4)
        if addr == 0x010:
            return (int(self.swap_pending) | (int(self.busy()) << 1) | (self.active_bank << 2)
                    | (self.last_refused << 3) | (self.reason << 4))
        if addr == 0x014:
            value = int(self.running) << 12
            for m, module in enumerate(self.modules):
                value |= (int(module.locked) << m) | (int(module.masked_last) << (4 + m))
                value |= int(module.misaligned) << (8 + m)
            return value
        if addr == 0x020:
            return self.werr_info
        if addr == 0x060:
            return self.active.latency
        if addr == 0x064:
            return self.active.bcr
        if addr == 0x068:
            return self.active.link
        if addr == 0x06C:
            return self.output.latency
        return self.counters[GLOBAL_COUNTERS[(addr - 0x080) >> 2]]

    def module_access(self, m, offset, write, data):
        if offset in (0x00, 0x04) or 0x40 <= offset <= 0x6C:
            if offset == 0x00:
                target, index, mask = self.shadow.mode, m, MODE_MASK
            elif offset == 0x04:
                target, index, mask = self.shadow.quota, m, QUOTA_MASK
            else:
                target, index, mask = self.shadow.cal[m], (offset - 0x40) >> 2, 0xFFFFFFFF
            if write:
                target[index] = data & mask
                return 0, 0
            return target[index], 0
        if offset in MODULE_COUNTERS:
            value = self.module_counters[m][MODULE_COUNTERS[offset]]
        elif offset == 0x80:
            value = self.active.mode[m]
        elif offset == 0x84:
            value = self.output.quota[m]
        elif offset == 0x88:
            value = self.output.mode[m] & 0xF3
        elif 0xC0 <= offset <= 0xEC:
            value = self.active.cal[m][(offset - 0xC0) >> 2]
        else:
            return 0, 1
        if write:
            return 0, 1
        return value, 0

    def clear_counters(self):
        self.clear_cycle = self.now
        for name in self.counters:
            self.counters[name] = 0
        for table in self.module_counters:
            for name in table:
                table[name] = 0
        self.upsets = 0

    # APB MASTER
    def apb_read(self, t, addr):
        return self.access(t, addr, False, 0)

    def apb_write(self, t, addr, data):
        if self.stalls(addr & 0xFFC, t):
            return None
        return self.access(t, addr, True, data)

    # SIMULATION
    def run(self, commands):
        """Play stimulus commands (tuples in file order); return the expectation lines."""
        self.events = {}
        self.link_busy = {}
        self.apb_ops = []
        self.irq_checks = {}
        self.sums = []
        strobe_off, strobe_extra, reset_cycles, bcr_pins = set(), set(), set(), []
        last = 0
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
            elif kind == "F":
                _, k, p, m, gaps, words = command
                t = CYCLES * k + p
                events, busy = self.events, self.link_busy
                for i, word in enumerate(words):
                    t += (gaps >> i) & 1
                    if (t, m) in busy:
                        self.refuse_overlap(t, m, command)
                    busy[(t, m)] = command
                    if t in events:
                        events[t].append(("word", m, word))
                    else:
                        events[t] = [("word", m, word)]
                    t += 1
            elif kind == "J":
                t, m = CYCLES * command[1] + command[2], command[3]
                if (t, m) in self.link_busy:
                    self.refuse_overlap(t, m, command)
                self.link_busy[(t, m)] = command
                self.events.setdefault(t, []).append(("word", m, command[4]))
            elif kind in ("W", "R"):
                operation = case_file.apb_operation(command, len(self.apb_ops), CYCLES)
                operation["dropped"] = False
                self.apb_ops.append(operation)
            elif kind == "B":
                bcr_pins.append(CYCLES * command[1] + command[2])
            elif kind in ("U", "V"):
                self.events.setdefault(CYCLES * command[1] + command[2], []).append(command)
            elif kind == "I":
                self.irq_checks[command[1]] = None
            elif kind == "C":
                self.sums.append([command[1], None])

        # STROBE AND BCR SAMPLING
        # Both pins pass through one input register that reset clears, so a pin
        # acts one cycle later and never when it is high in a reset cycle.
        def strobe_pin(t):
            if t in strobe_extra:
                return True
            return t >= -1 and t % CYCLES == CYCLES - 1 and t not in strobe_off
        for t in bcr_pins:
            if t not in reset_cycles:
                self.events.setdefault(t + 1, []).append(("B",))
        sampled = {t + 1 for t in strobe_extra}

        self.apb_next = 0
        self.apb_current = None
        self.apb_free = -RESET_LEAD
        self.flip_time = {}
        self.upsets = 0
        self.in_reset = False
        self.scrub_next = -RESET_LEAD
        self.boundaries = []
        sum_requests = {}
        for entry in self.sums:
            sum_requests[max(entry[0])] = entry

        irq_cycles = {CYCLES * k - 1 for k in self.irq_checks}
        times = sorted(set(self.events) | sampled | irq_cycles | reset_cycles | {t + 1 for t in reset_cycles})
        pointer = 0
        t = -RESET_LEAD
        stop = CYCLES * (last + 1)
        while t < stop:
            strobe = strobe_pin(t - 1) and t - 1 not in reset_cycles
            self.cycle(t, t in reset_cycles, t - 1 in reset_cycles, strobe, sum_requests)

            # next cycle with something to do
            while pointer < len(times) and times[pointer] <= t:
                pointer += 1
            following = [CYCLES * (t // CYCLES + 1)]
            if pointer < len(times):
                following.append(times[pointer])
            if self.apb_current is not None or self.in_reset or (not self.running and self.swap_active()):
                following.append(t + 1)
            elif self.apb_next < len(self.apb_ops):
                following.append(max(self.apb_ops[self.apb_next]["time"], self.apb_free, t + 1))
            if self.running:
                following.append(t + CYCLES - self.phase)
            step = min(following)
            if self.running:
                self.phase += step - t - 1
            t = step
        self.bank_until(stop)
        if self.apb_next < len(self.apb_ops):
            raise ValueError("APB operation %d did not finish before the end of the case" % self.apb_next)
        return self.expectation(last)

    def refuse_overlap(self, t, m, command):
        raise ValueError("two words on link %d at cycle %d (crossing %d phase %d): %s and %s" % (
            m, t, t // CYCLES, t % CYCLES, self.link_busy[(t, m)][:5], command[:5]))

    def cycle(self, t, reset, after_reset, strobe, sum_requests):
        """One clock cycle. after_reset is set when i_rst_n was low in the cycle before."""
        self.now = t
        irq_check = (t + 1) // CYCLES if (t + 1) % CYCLES == 0 and (t + 1) // CYCLES in self.irq_checks else None

        # HELD IN RESET
        if reset and after_reset:
            if irq_check is not None:
                self.irq_checks[irq_check] = 0
            self.apb_cycle(t, False, True)
            if t >= 0 and t % CYCLES == 0:
                self.boundaries.append((t, "stopped", None))
            return
        if after_reset:
            self.in_reset = False
            self.scrub_next = t
            self.scrub_index = 0

        # WEIGHT BANK
        # A bit flipped in this cycle is seen by the reads of this cycle, and
        # writes at its end come after them.
        self.bank_until(t - 1)

        # o_irq is registered, so it shows the interrupt bits of this cycle
        # once the events of the cycle before have landed.
        if irq_check is not None:
            self.irq_checks[irq_check] = int(bool(self.irq_status & self.irq_enable))
        for item in self.events.get(t, ()):
            if item[0] == "V":
                bank, word, bit = item[3], item[4], item[5]
                self.flips[bank][word] ^= 1 << bit
                self.flip_time.setdefault((bank, word), t)
        self.bank_until(t, READ)

        event = self.timer_cycle(t, strobe)
        if event == "relock":
            self.flush()
        if event:
            self.boundary(t)
        elif not self.running:
            self.stopped_cycle(t)
        if t >= 0:
            self.observe(t, event)
        self.apb_cycle(t, not after_reset, reset)
        for item in self.events.get(t, ()):
            kind = item[0]
            if kind == "word":
                # A realign drops the link word of its own access cycle.
                if self.realign_cycle.get(item[1]) != t:
                    self.link_word(item[1], item[2])
            elif kind == "B":
                if self.running:
                    self.bcr_zero.add(self.crossing + 1 + self.active.bcr)
            elif kind == "U":
                self.upsets += 1
                self.raise_irq(IRQ_SEU)
        if self.apb_next and self.apb_next - 1 in sum_requests and sum_requests[self.apb_next - 1][1] is None:
            sum_requests[self.apb_next - 1][1] = min(self.upsets, 4 * 0xFFFF)

        # FIRST CYCLE WITH i_rst_n LOW
        # Outputs and the APB response still come from the state before, and
        # the edge that ends this cycle clears everything.
        if reset:
            self.reset_state()
            self.upsets = 0
            self.in_reset = True

            # An access still stalled at this edge is dropped and then
            # completes like one set up in reset.
            op = self.apb_current
            if op is not None and op["decoded"] and op["setup"] < t:
                op["decoded"], op["dropped"] = False, True
                op["rdata"], op["err"] = 0, 1

    def observe(self, t, event):
        if event == "boundary" and self.crossing >= 1:
            self.boundaries.append((t, "L", self.lanes.get(self.crossing)))
        elif event == "relock":
            self.boundaries.append((t, "R", None))
        elif event == "start":
            self.boundaries.append((t, "Z", None))
        elif not self.running and t % CYCLES == 0:
            self.boundaries.append((t, "stopped", None))

    # EXPECTATION
    def resolve_jobs(self):
        """Decode, calibrate and encode or sort every deferred fixed record in one batch."""
        words = [None] * len(self.jobs)
        if not self.jobs:
            return words
        fields = b"".join(job[0].to_bytes(42, "big") for job in self.jobs)
        bits = np.unpackbits(np.frombuffer(fields, dtype=np.uint8)).reshape(len(self.jobs), 48, 7)
        codes = bits @ CODE_WEIGHTS
        cal = np.stack([job[1] for job in self.jobs])
        shift = np.array([job[2] for job in self.jobs], dtype=np.int64).reshape(-1, 1)
        cells = np.minimum(255, (LIN_TABLE[codes] * cal) >> shift)
        groups = {}
        for index, job in enumerate(self.jobs):
            groups.setdefault(job[3], []).append(index)
        for key, indices in groups.items():
            if key >= 0:
                for i, row in zip(indices, encode_batch(cells[indices], self.job_weights[key])):
                    words[i] = latent_words(row)
                continue
            count = -key
            order = np.argsort((255 - cells[indices]) * 64 + np.arange(48), axis=1)[:, :count]
            for i, addresses in zip(indices, order):
                entries = [(int(a) << 7) | int(CODE_OF_VALUE[cells[i][a]]) for a in addresses]
                words[i] = topn_words(entries, count)
        return words

    def expect_lanes(self, lines, k, shown, lane_phase, latents):
        phase, kind, content = shown
        if phase != lane_phase:
            lines.append("G %d %d" % (k, phase))
        if kind == "Z":
            lines.append("Z %d" % k)
            return phase
        words = [latents[w[1]][w[2]] if isinstance(w, tuple) else w for w in content["words"]]
        lines.append("L %d %s" % (k, " ".join("%08x" % w for w in words)))
        if content["fixed"]:
            lines.append("K %d %d" % (k, content["fixed"]))
            self.notes["fixed_checked"] += content["fixed"]
        if content["over"]:
            if self.flooding is None:
                lines.append("O %d" % k)
            else:
                lines.append("O %d %d" % (k, self.flooding))
                self.notes["other_truncations"] += sum(
                    words[0] >> (12 - 6 * m) & 1 for m in range(self.n_modules) if m != self.flooding)
            self.notes["over_demand"] += 1
            self.notes["pool_words"] += content["pool"]
            self.notes["pool_used"] += content["used"]
        for record in content["records"]:
            lines.append("T %d %d %03x %d %d %d %d%s" % (
                k, record.module, record.bx, len(record.entries), record.total, record.age, record.cut,
                "".join(" %04x" % e for e in record.entries)))
        return phase

    def expectation(self, last):
        latents = self.resolve_jobs()
        by_crossing = {}
        for t, kind, content in self.boundaries:
            by_crossing.setdefault(t // CYCLES, []).append((t % CYCLES, kind, content))
        lines = []
        lane_phase = 0
        for k in range(last + 1):
            shown = None
            for phase, kind, content in by_crossing.get(k, ()):
                if kind == "R":
                    lines.append("R %d %d" % (k, phase))
                elif shown is None:
                    shown = (phase, "Z" if kind == "stopped" else kind, content)
                elif kind != "Z":
                    raise ValueError("crossing %d holds two lane boundaries" % k)
            if shown is None and not any(kind == "R" for _, kind, _ in by_crossing.get(k, ())):
                raise ValueError("crossing %d holds no lane boundary" % k)
            if shown is not None:
                lane_phase = self.expect_lanes(lines, k, shown, lane_phase, latents)
            if k in self.irq_checks:
                lines.append("I %d %d" % (k, self.irq_checks[k]))
        lines += case_file.apb_lines(self.apb_ops, CYCLES)
        lines += case_file.sum_lines(self.sums)
        return lines


# STIMULUS FILES
STIMULUS_READERS = {"V": lambda fields: ("V",) + tuple(int(x) for x in fields[1:6])}


def parse_stimulus(text):
    return case_file.parse_stimulus(text, STIMULUS_READERS)
