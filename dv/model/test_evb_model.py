import os
import sys
import zlib

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import evb_model as em  # noqa: E402
import gen_evb_case as gen  # noqa: E402


def words_bytes(words):
    return b"".join(w.to_bytes(4, "big") for w in words)


# CRC-32
@pytest.mark.parametrize("words", [[], [0], [0xEB000000, 0x00000E31], list(range(1, 45))])
def test_crc_matches_zlib(words):
    assert em.crc32_words(words) == zlib.crc32(words_bytes(words))


def test_crc_of_reference_string():
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert em.crc32_words([0x31323334, 0x35363738]) == zlib.crc32(b"12345678")


# PACKING
def test_raw_subpacket_has_eleven_words():
    codes = list(range(48))
    words = em.subpacket(1, em.MODE_RAW, 0, 0x123, codes)
    assert len(words) == 12
    assert words[0] == (1 << 30) | (0x123 << 18) | (48 << 12) | (1 << 10)
    assert words[1] >> 25 == 0 and (words[1] >> 18) & 0x7F == 1
    assert words[11] & 0xFFFF == 0


def test_zero_suppressed_all_and_none_kept():
    full = em.subpacket(0, em.MODE_ZS, 0, 0, [127] * 48, [0] * 48)
    assert len(full) == 1 + 2 + 11
    assert full[1] == 0xFFFFFFFF and full[2] == 0xFFFF0000
    empty = em.subpacket(2, em.MODE_ZS, 0, 0, [5] * 48, [5] * 48)
    assert empty == [(2 << 30) | (2 << 10), 0, 0]


def test_kept_codes_are_packed_across_words():
    codes = [0] * 48
    codes[0], codes[33], codes[47] = 0x7F, 0x01, 0x40
    words = em.subpacket(0, em.MODE_ZS, 0, 0, codes, [0] * 48)
    assert words[1] == 1 << 31
    assert words[2] == (1 << 30) | (1 << 16)
    assert words[3] == (0x7F << 25) | (0x01 << 18) | (0x40 << 11)
    assert (words[0] >> 12) & 0x3F == 3


def test_header_only_subpacket_with_flags():
    words = em.subpacket(1, em.MODE_RAW, em.FLAG_STALE | em.FLAG_NO_FRAME, 0, list(range(48)))
    assert words == [(1 << 30) | (1 << 10) | 9]


def test_packet_lengths():
    assert len(em.packet(5, 0, 0, 0, relock=1)) == 3
    subs = [em.subpacket(m, em.MODE_ZS, 0, 0, [100] * 48, [0] * 48) for m in range(3)]
    words = em.packet(7, 0x5A, 3, 7, subpackets=subs)
    assert len(words) == 45
    assert (words[1] >> 3) & 0x3F == 45
    assert words[1] >> 20 == 0x5A and (words[1] >> 12) & 0xFF == 3 and (words[1] >> 9) & 7 == 7
    assert words[0] == 0xEB000007
    assert words[-1] == zlib.crc32(words_bytes(words[:-1]))


def test_ring_words_carry_the_code_vector():
    codes = [(7 * i + 3) & 0x7F for i in range(48)]
    vector = 0
    for code in codes:
        vector = (vector << 7) | code
    words = em.ring_row_words(vector, 0xABC, 1, 1, 0x55, 0x123)
    assert words[:10] + [words[10] >> 16] == em.pack_codes(codes)[:10] + [em.pack_codes(codes)[10] >> 16]
    assert words[11] == (0x55 << 25) | 0x123
    assert em.frame_codes(vector) == codes


def test_packet_flags_walk_the_subpackets():
    subs = [em.subpacket(0, em.MODE_RAW, 0, 5, list(range(48))), em.subpacket(1, em.MODE_ZS, em.FLAG_STALE, 0),
            em.subpacket(2, em.MODE_ZS, 0, 7, [9] * 48, [3] * 24 + [20] * 24)]
    header, flags = em.packet_flags(em.packet(4, 0x12, 0, 7, subpackets=subs))
    assert header >> 20 == 0x12
    assert flags == {m: sub[0] for m, sub in enumerate(subs)}


# SCHEDULES
def run(commands, n_modules=3, events=32):
    model = em.Model(n_modules, events)
    expect = model.run(commands)
    return model, expect


def test_latency_of_a_45_word_packet():
    scenario, model, _ = gen.build("packet_sizes")
    seen = [x for x in model.seen if len(x.copy.words) == 45 and x.copy.crossing == 360]
    assert seen[0].first_valid == em.CYCLES * 360 + 37


def test_before_start_packet_and_readout_timing():
    # L1A on the pin in crossing 3 phase 3: sampled in crossing 3, P1 is the boundary of crossing 4
    model, expect = run([("T", 3, 3), ("Q", 12)])
    assert len(model.seen) == 1
    words = model.seen[0].words
    assert len(words) == 6
    assert words[1] == (6 << 3) | (7 << 9) | 1
    assert all(w == (m << 30) | (2 << 10) | em.FLAG_NO_FRAME for m, w in enumerate(words[2:5]))
    assert model.seen[0].first_valid == em.CYCLES * 4 + 23 + 1


def test_ready_low_holds_the_stream_and_skid():
    # With ready low the output register and the skid register fill, and 20 words wait in the buffer.
    commands = [("T", 3, 3), ("T", 4, 3), ("T", 5, 3), ("T", 6, 3), ("Y", 0, 0, 100, 1), ("Y", 30, 0, 0, 1), ("Q", 50)]
    model, _ = run(commands)
    assert [len(x.words) for x in model.seen] == [6, 6, 6, 6]
    stalled = model.trace_valid[em.CYCLES * 20 + em.RESET_LEAD]
    assert stalled == 1


def test_two_l1as_in_one_crossing_and_stopped_timer():
    model, expect = run([("T", -1, 2), ("T", 3, 1), ("T", 3, 4), ("R", 5, 0, gen.COUNTER["L1A_ERR"]),
                         ("R", 5, 2, gen.COUNTER["L1A"]), ("Q", 12)])
    assert "A 0 00000002 ffffffff 0" in expect
    assert "A 1 00000001 ffffffff 0" in expect


def test_miss_accounting_with_four_slots():
    # Ready low: three 6-word packets leave the store for the buffer and the output stage, the next four
    # fill the slots, and the last three L1As are missed.
    stall = [("Y", 0, 0, 100, 1)] + [("T", k, 2) for k in range(1, 11)]
    model, expect = run(stall + [("R", 15, 0, gen.COUNTER["MISS"]), ("Y", 20, 0, 0, 1), ("T", 40, 2), ("Q", 60)],
                        events=4)
    assert "A 0 00000003 ffffffff 0" in expect
    numbers = [x.words[0] & 0xFFFFFF for x in model.seen]
    misses = [(x.words[1] >> 12) & 0xFF for x in model.seen]
    assert numbers == [0, 1, 2, 3, 4, 5, 6, 10]
    assert misses == [0] * 7 + [3]
    assert all(x.state == 1 for x in model.seen)


def test_xorshift_ready_generator():
    model = em.Model(1, 4)
    model.ready_changes = __import__("collections").deque([(0, 50, 0)])
    model.ready_percent = 0
    model.ready_state = 1
    x = 1
    for t in range(100):
        x ^= (x << 13) & 0xFFFFFFFF
        x ^= x >> 17
        x ^= (x << 5) & 0xFFFFFFFF
        assert model.ready_pin(t) == (x % 100 >= 50)


def store_traffic(commands, events=32):
    """Run a case and return the cycles of store row reads and of store row writes."""
    model = em.Model(3, events)
    reads, writes = [], []
    read_word, write_row = model.store_word, model.store_write

    def logged_read(t, copy, i):
        if i % em.STORE_ROW_WORDS == 0:
            reads.append(t)
        return read_word(t, copy, i)

    def logged_write(copy, r):
        writes.append(model.now)
        write_row(copy, r)

    model.store_word, model.store_write = logged_read, logged_write
    model.run(commands)
    return reads, writes


def test_store_write_holds_off_the_read():
    # Ready low fills the buffer, and the drain from crossing 8 phase 2 makes a row read due in cycle 83,
    # where the copy of the L1A of crossing 6 writes its row, so the read moves to cycle 84.
    commands = [("Y", 0, 0, 100, 1)] + [("T", k, 3) for k in range(1, 30)] + [("Y", 8, 2, 0, 1), ("Q", 80)]
    reads, writes = store_traffic(commands)
    assert not set(reads) & set(writes)
    assert 77 in reads and 83 in writes and 84 in reads


def test_repeated_l1a_line_is_one_pulse():
    model, expect = run([("T", 3, 1), ("T", 3, 1), ("R", 5, 0, gen.COUNTER["L1A_ERR"]),
                         ("R", 5, 2, gen.COUNTER["L1A"]), ("Q", 12)])
    assert "A 0 00000000 ffffffff 0" in expect
    assert "A 1 00000001 ffffffff 0" in expect


# CASE LIMITS
def test_case_keeps_to_its_crossings():
    frame = [0] * 6
    commands = [("F", -2, 6, 0, 0, frame), ("F", -1, 0, 0, 0, frame), ("F", 9, 4, 0, 0, frame),
                ("F", 9, 3, 0, 0, frame), ("F", 10, 0, 0, 0, frame), ("T", 4, 2), ("T", 4, 2), ("T", 4, 3),
                ("Q", 9)]
    fitted = gen.fit_case(commands, 9)
    assert [c[1:3] for c in fitted if c[0] == "F"] == [(-1, 0), (9, 3)]
    assert [c[1:3] for c in fitted if c[0] == "T"] == [(4, 2), (4, 3)]
    with pytest.raises(ValueError):
        gen.fit_case([("R", 10, 0, 0), ("Q", 9)], 9)
    with pytest.raises(ValueError):
        gen.fit_case([("T", -2, 8), ("Q", 9)], 9)


def test_generated_cases_keep_to_their_crossings():
    for name in ("ram_errors", "reset_mid_packet", "frame_phases", "start_l8"):
        scenario, _, _ = gen.build(name)
        last = max(c[1] for c in scenario.commands if c[0] == "Q")
        pulses = [c[1:3] for c in scenario.commands if c[0] == "T"]
        assert len(pulses) == len(set(pulses))
        for command in scenario.commands:
            if command[0] in ("F", "J"):
                start, end = gen.frame_cycles(command)
                assert start >= -em.RESET_LEAD and end < em.CYCLES * (last + 1)
            elif command[0] not in ("M", "Q", "I", "H", "C"):
                assert -em.RESET_LEAD <= em.CYCLES * command[1] + command[2] and command[1] <= last


# LINK COUNTS
def good_frame(bx=0, crc_flip=0):
    return em.vm.build_frame(bx, [0] * 48, crc_flip=crc_flip)


def feed(aligner, frames, lock_count, unlock_count):
    events = []
    for frame in frames:
        for word in frame:
            stored, event = aligner.word(word, lock_count, unlock_count)
        events.append((stored is not None, event, aligner.locked))
    return events


def test_lock_and_unlock_counts_of_zero_act_as_one():
    aligner = em.Aligner()
    events = feed(aligner, [good_frame(), good_frame(crc_flip=1), good_frame(crc_flip=1), good_frame()], 0, 0)
    assert events == [(True, None, True), (False, "LOCK_LOSS", False), (False, None, False), (True, None, True)]


def test_counts_of_fifteen():
    aligner = em.Aligner()
    events = feed(aligner, [good_frame()] * 15, 15, 15)
    assert [e[2] for e in events] == [False] * 14 + [True]
    events = feed(aligner, [good_frame(crc_flip=2)] * 14 + [good_frame()] + [good_frame(crc_flip=2)] * 15, 15, 15)
    assert [e[1] for e in events] == ["CRC_ERR"] * 14 + [None] + ["CRC_ERR"] * 14 + ["LOCK_LOSS"]
    assert not aligner.locked


# MISS FIELD AND BX WRAP
def test_miss_field_saturates():
    scenario, model, _ = gen.build("miss_saturated")
    misses = [(x.words[1] >> 12) & 0xFF for x in model.seen]
    assert misses.count(em.MISS_LIMIT) == 1 and model.notes["missed"] > em.MISS_LIMIT
    numbers = [x.words[0] & em.EVENT_MASK for x in model.seen]
    index = misses.index(em.MISS_LIMIT)
    assert numbers[index] - numbers[index - 1] > em.MISS_LIMIT


def test_event_bx_wraps_without_bcr():
    scenario, model, _ = gen.build("bx_wrap")
    by_crossing = {x.copy.x: x.words[1] >> 20 for x in model.seen}
    assert by_crossing[em.vm.BX_MAX] == em.vm.BX_MAX and by_crossing[em.vm.BX_MAX + 1] == 0
    assert by_crossing[em.vm.BX_MAX + 5] == 4


# REGISTER MAP EDGES
@pytest.mark.parametrize("n_modules", [1, 2, 3])
def test_pages_and_holes_return_pslverr(n_modules):
    model = em.Model(n_modules, 32)
    for m in range(n_modules, 15):
        for offset in (0x00, 0x40, 0x80, 0xC0, 0xF0):
            assert model.read(gen.page(m, offset)) == (0, 1)
            assert model.write_error(gen.page(m, offset), 1) == 1
    holes = list(range(0x04, 0x40, 4)) + list(range(0x70, 0x80, 4)) + list(range(0x84, 0xC0, 4))
    for m in range(n_modules):
        for offset in holes:
            assert model.read(gen.page(m, offset))[1] == 1 and model.write_error(gen.page(m, offset), 0) == 1
    for addr in list(range(0x024, 0x040, 4)) + list(range(0x050, 0x060, 4)) + list(range(0x070, 0x080, 4)) + \
            list(range(0x0A8, 0x100, 4)):
        assert model.read(addr) == (0, 1) and model.write_error(addr, 0) == 1
    assert model.read(gen.page(0, 0x03)) == (em.MODE_ZS, 0)


# APB ACCESS HELD OVER A RESET
def apb_result(expect, index):
    """Read data, PSLVERR and completion cycle of one access from its A and E lines."""
    data = err = done = None
    for line in expect:
        fields = line.split()
        if fields[:2] == ["A", str(index)]:
            data, err = int(fields[2], 16), int(fields[4])
        elif fields[:2] == ["E", str(index)]:
            done = em.CYCLES * int(fields[2]) + int(fields[3])
    return data, err, done


@pytest.mark.parametrize("start", [em.CYCLES * 2 + 5, em.CYCLES * 3])
@pytest.mark.parametrize("cycles", [1, 2, 3])
def test_stalled_write_cut_by_reset_completes_with_pslverr(start, cycles):
    # APPLY access in crossing 2 phase 1, so X is crossing 3 phase 0 and the MODE write stalls through it
    mode = gen.page(0, 0x00)
    reset = ("X", start // em.CYCLES, start % em.CYCLES, cycles)
    _, expect = run([("W", 2, 0, 0x00C, 1), ("W", 2, 2, mode, gen.mode_word(1, 3)), reset,
                     ("R", 5, 0, mode), ("R", 5, 2, 0x010), ("Q", 8)])
    assert apb_result(expect, 1) == (0, 1, start + cycles + 1)
    assert apb_result(expect, 2)[:2] == (em.MODE_ZS, 0)
    assert apb_result(expect, 3)[:2] == (0, 0)


@pytest.mark.parametrize("cycles, offset", [(1, 0), (2, 0), (2, 1), (3, 2)])
def test_read_set_up_in_reset_completes_with_pslverr_and_zero(cycles, offset):
    _, expect = run([("X", 2, 3, cycles), ("R", 2, 3 + offset, 0x000), ("R", 4, 0, 0x000), ("Q", 6)])
    assert apb_result(expect, 0) == (0, 1, em.CYCLES * 2 + 3 + cycles + 1)
    assert apb_result(expect, 1)[:2] == (em.ID_VALUE, 0)


@pytest.mark.parametrize("cycles, offset", [(1, 0), (2, 0), (3, 1)])
def test_write_set_up_in_reset_completes_with_pslverr_and_no_effect(cycles, offset):
    _, expect = run([("X", 2, 3, cycles), ("W", 2, 3 + offset, gen.G_L1_LATENCY, 200),
                     ("R", 4, 0, gen.G_L1_LATENCY), ("Q", 6)])
    assert apb_result(expect, 0) == (0, 1, em.CYCLES * 2 + 3 + cycles + 1)
    assert apb_result(expect, 1)[:2] == (100, 0)


def test_access_phase_in_the_first_reset_cycle_completes_there():
    _, expect = run([("R", 2, 4, 0x000), ("X", 2, 5, 2), ("Q", 5)])
    assert apb_result(expect, 0) == (em.ID_VALUE, 0, em.CYCLES * 2 + 5)
    _, expect = run([("W", 2, 4, gen.G_BCR, 5), ("X", 2, 5, 2), ("R", 4, 0, gen.G_BCR), ("Q", 6)])
    assert apb_result(expect, 0) == (0, 0, em.CYCLES * 2 + 5)
    assert apb_result(expect, 1)[:2] == (0, 0)


def test_setup_in_the_first_cycle_after_reset_is_decoded():
    _, expect = run([("X", 2, 3, 2), ("R", 2, 5, 0x000), ("Q", 5)])
    assert apb_result(expect, 0) == (em.ID_VALUE, 0, em.CYCLES * 2 + 6)


@pytest.mark.parametrize("name", ["apb_reset_cut", "apb_reset_cut_m1_e4"])
def test_apb_reset_cut_case_meets_its_rules(name):
    scenario, _, _ = gen.build(name)
    assert scenario.results[0].startswith("9 accesses held over a reset with PSLVERR, 2 completed in the first")


# CUT MARK
def scenario_run(build_case, n_modules=3, seed=1):
    s = gen.Scenario(n_modules, 32, seed)
    build_case(s)
    last = max(c[1] for c in s.commands if c[0] == "Q")
    commands = gen.fit_case(gen.resolve_frames(s, em.CYCLES * (last + 1)) + s.commands, last)
    model = em.Model(n_modules, 32)
    expect = model.run(commands)
    return s, model, expect


def relock_scenario(j, latency=12, sample_in_cut=False, extra=None):
    """Relock at P + j of crossing 40 (row 39), on a stream of raw frames with delay 0."""
    def build_case(s):
        gen.quick_setup(s, latency=latency, modes={m: gen.mode_word(1) for m in range(3)})
        s.stream(-1, 90, range(3), gen.constant_source(0x11))
        s.relock(40, j - 1)
        if sample_in_cut:
            # Sampled in the last cycle of crossing 40, so P1 is the relock boundary
            pin = 9 * 40 + j - 2
            s.l1a(pin // 9, pin % 9)
        if extra:
            extra(s)
        s.at(80, 0)
        s.counters()
        s.command("Q", 90)
    return build_case


@pytest.mark.parametrize("j", range(1, 9))
def test_cut_mark_is_written_four_cycles_after_a_cutting_relock(j):
    _, model, _ = scenario_run(relock_scenario(j))
    marks = []
    if j <= 3:
        marks.append((9 * 40 + j + 4, 39))
    if j >= 6:
        # The regular strobes relock the timer back in crossing 43, 9 - j cycles after its boundary
        marks.append((9 * 43 + 4, 42))
    assert model.marks == marks
    for _, row in marks:
        for m in range(3):
            assert model.ring.read(*em.ring_location(m, row, 11)) == ((row >> 9) << 25 | em.CUT_MARK, 0)
    for row in {38, 39, 40, 41, 42} - {row for _, row in marks}:
        assert not model.ring.read(*em.ring_location(0, row, 11))[0] & em.CUT_MARK


def test_cut_mark_keeps_the_written_sub_rows():
    _, model, _ = scenario_run(relock_scenario(2))
    words = [model.ring.read(*em.ring_location(0, 39, w))[0] for w in range(12)]
    assert words[0] is not None and words[3] is not None
    assert all(word is None for word in words[6:11])
    assert words[11] == em.CUT_MARK


@pytest.mark.parametrize("j", range(1, 9))
def test_copy_starting_at_a_relock_is_cut_when_the_relock_cuts_a_row_write(j):
    _, model, _ = scenario_run(relock_scenario(j, sample_in_cut=True))
    seen = [x for x in model.seen if x.copy.p1 == 9 * 40 + j]
    assert len(seen) == 1
    words = seen[0].words
    if j <= 3:
        assert len(words) == 3 and (words[1] >> 1) & 1 and model.counters["RELOCK_CUT"] == 1
    else:
        assert len(words) == 2 + 3 * 12 + 1 and not (words[1] >> 1) & 1 and model.counters["RELOCK_CUT"] == 0


def test_before_start_copy_at_a_cutting_relock_is_not_cut():
    _, model, _ = scenario_run(relock_scenario(2, latency=100, sample_in_cut=True))
    seen = [x for x in model.seen if x.copy.p1 == 9 * 40 + 2]
    assert len(seen) == 1 and seen[0].words[1] & 1 and not seen[0].words[1] & 2
    assert model.counters["RELOCK_CUT"] == 0


def test_cut_row_is_stale_and_its_bx_bad_and_counts_only_a_double_bit_error():
    def extra(s):
        # One flip in module 0's mark word (also the BX word of X = 39), two in module 1's
        for m, bits in ((0, (3,)), (1, (5, 30))):
            macro, addr = em.ring_location(m, 39, 11)
            for bit in bits:
                s.command("V", 42, 4, "R", macro, addr, bit)
        # After the relocks of crossings 40 and 43, timer crossing c runs in testbench crossing c - 1
        for x in (39, 40):
            s.l1a(x + 12 - 1, 3)
    _, model, _ = scenario_run(relock_scenario(1, extra=extra))
    packets = {x.copy.x: em.packet_flags(x.words) for x in model.seen if x.copy.x in (39, 40)}
    header, subs = packets[39]
    assert header & 4 and header >> 20 == 0
    assert all(word & em.FLAG_BX_MISMATCH and not word & em.FLAG_STALE for word in subs.values())
    header, subs = packets[40]
    assert not header & 4
    assert subs[0] & 0x1F == em.FLAG_NO_FRAME | em.FLAG_STALE
    assert subs[1] & 0x1F == em.FLAG_DOUBLE
    assert subs[2] & 0x1F == em.FLAG_NO_FRAME | em.FLAG_STALE
    assert model.counters["RING_CORR"] == 0 and model.counters["RING_UNCORR"] == 1
    assert [model.module_counters[m]["BX_MISMATCH"] for m in range(3)] == [1, 1, 1]


# FRAMES OF A CROSSING THAT A RELOCK ENDS
def relock_frame_scenario(j, end, delays):
    """Relock at P + j of crossing 40, a raw frame on every module with its sixth word at P + end."""
    codes = {m: [(5 * i + 17 * m + j + end) & 0x7F for i in range(48)] for m in range(3)}

    def build_case(s):
        gen.quick_setup(s, latency=12, modes={m: gen.mode_word(1, d) for m, d in enumerate(delays)})
        s.stream(-1, 34, range(3), gen.constant_source(0x11))
        s.relock(40, j - 1)
        start = 9 * 40 + end - 5
        for m in range(3):
            s.frame(start // 9, start % 9, m, codes[m], delay=delays[m])
        # After the relocks of crossings 40 and 43, timer crossing c runs in testbench crossing c - 1
        for x in sorted({41 + d for d in delays} | {42 + d for d in delays}):
            s.l1a(x + 12 - 1, 3)
        s.command("Q", 80)
    return build_case, codes


def module_codes(words, m):
    """Flags of module m's subpacket and, for a raw subpacket with cell data, its 11 code words."""
    header, subs = em.packet_flags(words)
    i = words.index(subs[m], 2)
    return subs[m] & 0x1F, words[i + 1:i + 12] if not subs[m] & 0x1F else None


@pytest.mark.parametrize("j", range(1, 9))
def test_frame_of_a_crossing_that_a_relock_ends_goes_into_its_row(j):
    # Sixth word in each cycle P to P + j - 1 of the crossing, read through delays 0, 3 and 6
    delays = (0, 3, 6)
    for end in range(j):
        build_case, codes = relock_frame_scenario(j, end, delays)
        _, model, _ = scenario_run(build_case)
        packets = {x.copy.x: x.words for x in model.seen}
        for m, d in enumerate(delays):
            flags, words = module_codes(packets[41 + d], m)
            assert flags == 0 and words == em.pack_codes(codes[m])
            # Row X = 42 is cut for j >= 6, so its BX is bad
            assert module_codes(packets[42 + d], m)[0] & em.FLAG_NO_FRAME


@pytest.mark.parametrize("j", range(1, 9))
def test_frame_completing_in_the_relock_boundary_belongs_to_the_new_crossing(j):
    delays = (2, 4, 6)
    build_case, codes = relock_frame_scenario(j, j, delays)
    _, model, _ = scenario_run(build_case)
    packets = {x.copy.x: x.words for x in model.seen}
    for m, d in enumerate(delays):
        assert module_codes(packets[41 + d], m)[0] == em.FLAG_NO_FRAME
        flags, words = module_codes(packets[42 + d], m)
        assert flags == 0 and words == em.pack_codes(codes[m])


def test_relock_frames_reads_every_phase_of_the_ended_crossings():
    scenario, model, _ = gen.build("relock_frames")
    assert scenario.results[0].startswith("18 cut rows")
    assert scenario.results[1].startswith("144 frames of crossings that a relock ends: 143 read with cell data")


def test_reset_stale_row_reads_the_old_run_without_the_mark(monkeypatch):
    scenario, model, _ = gen.build("reset_stale_row")
    assert scenario.results[0].startswith("3 cut rows: 9 module reads stale, 3 BX words bad, 3 copies cut")
    assert [row for _, row in model.marks] == [150, 290, 430]
    monkeypatch.setattr(em.Model, "cut_mark", lambda self, t, arrival: None)
    with pytest.raises(ValueError, match="BX is not bad|not stale"):
        gen.build("reset_stale_row")


def test_first_pass_relocks_need_no_known_ring_words():
    scenario, model, _ = gen.build("relock_first_pass")
    assert any(c[0] == "M" for c in scenario.commands)
    assert len(model.marks) == 6 and all(t < em.CYCLES * em.RING_ROWS for t, _ in model.marks)
    assert scenario.results[0].startswith("6 cut rows: 18 module reads stale, 6 BX words bad")


def test_register_edges_m3_reads_page_3_and_the_word_past_the_thresholds():
    scenario, model, expect = gen.build("register_edges_m3")
    reads = {c[3] for c in scenario.commands if c[0] == "R"}
    assert {gen.page(3, offset) for offset in (0x00, 0x40, 0x6C, 0x70, 0x80, 0xC0, 0xEC, 0xF0, 0xFC)} <= reads
    assert {gen.page(m, 0x70) for m in range(4)} <= reads
    writes = {c[3] for c in scenario.commands if c[0] == "W"}
    assert gen.page(3, 0x00) in writes and gen.page(3, 0x40) in writes


# READ TIMING
EVENT_COUNT = 0x020
IRQ_STATUS = 0x018


def read_result(expect, index=0):
    line = next(line for line in expect if line.startswith("A %d " % index))
    return int(line.split()[2], 16)


@pytest.mark.parametrize("phase, number", [(3, 0), (4, 0), (5, 1), (6, 1)])
def test_event_count_is_seen_from_the_cycle_after_the_sample(phase, number):
    # L1A on the pin in crossing 3 phase 3, sampled in phase 4
    _, expect = run([("T", 3, 3), ("R", 3, phase, EVENT_COUNT), ("Q", 12)])
    assert read_result(expect) == number


@pytest.mark.parametrize("phase, count", [(2, 0), (3, 0), (4, 1), (5, 1)])
def test_strobe_error_is_seen_two_cycles_after_the_pin(phase, count):
    _, expect = run([("S", 3, 2), ("R", 3, phase, gen.COUNTER["STROBE_ERR"]), ("Q", 12)])
    assert read_result(expect) == count
    _, expect = run([("S", 3, 2), ("R", 3, phase, IRQ_STATUS), ("Q", 12)])
    assert read_result(expect) & em.IRQ_STROBE == count


def test_strobe_error_in_the_cycle_of_a_write_one_to_clear_leaves_the_bit_set():
    # The write is set up in phase 2 and takes its access cycle in phase 3, where the error counts
    _, expect = run([("S", 3, 2), ("W", 3, 2, IRQ_STATUS, em.IRQ_STROBE), ("R", 4, 0, IRQ_STATUS), ("Q", 12)])
    assert read_result(expect, 1) & em.IRQ_STROBE


def test_strobe_error_in_the_cycle_of_a_clear_is_lost():
    _, expect = run([("S", 3, 2), ("W", 3, 2, 0x008, 1 << 8), ("R", 4, 0, gen.COUNTER["STROBE_ERR"]), ("Q", 12)])
    assert read_result(expect, 1) == 0
    _, expect = run([("S", 3, 2), ("W", 3, 1, 0x008, 1 << 8), ("R", 4, 0, gen.COUNTER["STROBE_ERR"]), ("Q", 12)])
    assert read_result(expect, 1) == 1


# INTERRUPT OUTPUT
IRQ_ENABLE = 0x01C


def irq_lines(expect):
    return [tuple(int(x) for x in line.split()[1:]) for line in expect if line.startswith("L ")]


def test_irq_follows_the_bits_of_the_cycle_before():
    # Each write has its access cycle in phase 1 and changes the bits held from phase 2
    commands = [("W", 1, 0, IRQ_ENABLE, em.IRQ_STROBE), ("S", 3, 2), ("W", 5, 0, IRQ_STATUS, em.IRQ_STROBE),
                ("S", 7, 2), ("W", 9, 0, IRQ_ENABLE, 0), ("W", 11, 0, IRQ_ENABLE, em.IRQ_STROBE), ("X", 13, 4, 2),
                ("Q", 16)]
    model, expect = run(commands)
    assert irq_lines(expect) == [(-1, 0, 0), (3, 5, 1), (5, 3, 0), (7, 5, 1), (9, 3, 0), (11, 3, 1), (13, 5, 0)]
    assert model.irq_changes[-1] == (em.CYCLES * 13 + 5, 0)


def test_irq_line_needs_three_steady_cycles():
    commands = [("W", 1, 0, IRQ_ENABLE, em.IRQ_STROBE), ("S", 3, 7), ("I", 4), ("I", 5), ("Q", 8)]
    _, expect = run(commands)
    # The bit is held from crossing 4 phase 0, so o_irq rises in phase 1
    assert irq_lines(expect)[-1] == (4, 1, 1)
    assert "I 5 1" in expect and not any(line.startswith("I 4 ") for line in expect)


def test_event_in_the_access_cycle_of_its_clear_keeps_irq_high():
    commands = [("W", 1, 0, IRQ_ENABLE, em.IRQ_STROBE), ("S", 3, 2), ("W", 3, 2, IRQ_STATUS, em.IRQ_STROBE),
                ("Q", 6)]
    _, expect = run(commands)
    assert irq_lines(expect) == [(-1, 0, 0), (3, 5, 1)]


# ACTIVE SETTINGS AT THE APPLY BOUNDARY
@pytest.mark.parametrize("addr, shadow, value", [(0x060, 0x040, 200), (0x064, 0x044, 9), (0x068, 0x048, 0x5A),
                                                 (0x06C, 0x04C, 3), (0x180, 0x100, 0x61), (0x3EC, 0x36C, 0x01020304)])
@pytest.mark.parametrize("phase, new", [(7, False), (8, False), (9, True), (10, True)])
def test_active_setting_read_in_the_apply_boundary_is_new(addr, shadow, value, phase, new):
    # APPLY access in crossing 3 phase 3, so X is crossing 4 phase 0 (phase 9 of crossing 3)
    old = {0x060: 100, 0x064: 0, 0x068: 0x33, 0x06C: 32, 0x180: 2, 0x3EC: 0}[addr]
    model, expect = run([("W", 2, 0, shadow, value), ("W", 3, 2, 0x00C, 1), ("R", 3, phase, addr), ("Q", 8)])
    assert model.applies == [em.CYCLES * 4]
    assert model.apb_ops[2]["setup"] == em.CYCLES * 3 + phase
    assert read_result(expect, 2) == (value if new else old)


@pytest.mark.parametrize("name", ["irq_apply_edges", "irq_apply_edges_m1_e4"])
def test_irq_apply_edges_case_meets_its_rules(name):
    # The case's own check compares the model with the apply cycles, read values and edges it derives
    scenario, model, expect = gen.build(name)
    assert scenario.results[0].startswith("%d applies" % len(model.applies))
    assert len(irq_lines(expect)) == 10


# UPSETS
def at(cycle, *fields):
    return (fields[0], cycle // em.CYCLES, cycle % em.CYCLES) + fields[1:]


SEU_COUNTERS = [gen.COUNTER["SEU"]] + [gen.page(m, 0xF0) for m in range(3)]


@pytest.mark.parametrize("offset", [-2, -1, 0, 1, 2])
def test_upset_is_seen_from_the_cycle_after_it(offset):
    upset = em.CYCLES * 3 + 4
    _, expect = run([at(upset, "U"), at(upset + offset, "R", IRQ_STATUS), ("Q", 8)])
    assert read_result(expect) == (em.IRQ_SEU if offset >= 1 else 0)


@pytest.mark.parametrize("first, total", [(-6, 0), (-7, 0), (1, 1), (2, 1)])
def test_upset_counts_in_its_own_cycle(first, total):
    # The four SEU counters read every second cycle, all before the upset or all after it
    upset = em.CYCLES * 3 + 4
    reads = [at(upset + first + 2 * i, "R", addr, 0) for i, addr in enumerate(SEU_COUNTERS)]
    model, expect = run([at(upset, "U")] + reads + [("C", [0, 1, 2, 3]), ("Q", 8)])
    assert model.sums == [[[0, 1, 2, 3], total]]
    assert "C %d 0 1 2 3" % total in expect


def test_irq_rises_two_cycles_after_the_upset():
    upset = em.CYCLES * 3 + 4
    commands = [("W", 1, 0, IRQ_ENABLE, em.IRQ_SEU), at(upset, "U"), at(upset + 4, "W", IRQ_STATUS, em.IRQ_SEU),
                at(upset + 5, "U"), ("Q", 8)]
    _, expect = run(commands)
    # The clear's access cycle is upset + 5, where the second upset keeps the bit
    assert irq_lines(expect) == [(-1, 0, 0), (3, 6, 1)]
    _, expect = run(commands[:3] + [at(upset + 7, "U"), ("Q", 8)])
    assert irq_lines(expect) == [(-1, 0, 0), (3, 6, 1), (4, 2, 0), (4, 4, 1)]


@pytest.mark.parametrize("offset, total", [(-1, 1), (0, 0), (1, 0)])
def test_upset_in_the_cycle_of_a_counter_clear_is_lost(offset, total):
    # CTRL.CLEAR with its access cycle next to the second upset, and the interrupt bit set either way
    upset = em.CYCLES * 3 + 4
    reads = [at(upset + 6 + 2 * i, "R", addr, 0) for i, addr in enumerate(SEU_COUNTERS)]
    commands = [at(upset - 6, "U"), at(upset, "U"), at(upset + offset - 1, "W", 0x008, 1 << 8)] + reads + [
        at(upset + 14, "R", IRQ_STATUS), ("C", [1, 2, 3, 4]), ("Q", 8)]
    model, expect = run(commands)
    assert model.sums[0][1] == total
    assert read_result(expect, 5) == em.IRQ_SEU


def test_two_upsets_in_one_cycle_stop_the_model():
    with pytest.raises(ValueError, match="two U lines"):
        run([("U", 3, 4), ("U", 3, 4), ("Q", 6)])


def test_upset_between_the_reads_of_a_sum_stops_the_model():
    reads = [("R", 3, 2 * i, addr, 0) for i, addr in enumerate(SEU_COUNTERS)]
    with pytest.raises(ValueError, match="between the reads"):
        run(reads + [("U", 3, 3), ("C", [0, 1, 2, 3]), ("Q", 6)])


def test_upset_irq_case_meets_its_rule():
    # The case's own check derives every read, sum and o_irq edge from the rule and compares the model
    scenario, model, expect = gen.build("upset_irq")
    assert scenario.results[0].startswith("50 upsets, 60 IRQ_STATUS reads and 24 SEU counter sums")


def test_upset_irq_case_stops_on_an_upset_counted_a_cycle_late(monkeypatch):
    monkeypatch.setattr(em.Model, "upset", lambda self, t: self.count_at(t + 1, "UPSET"))
    with pytest.raises(ValueError):
        gen.build("upset_irq")


# RELOCK SPACING
def relock_cycles(strobes, cycles=400):
    """Cycles of the start and of every relock boundary for strobes on the pin in the given cycles."""
    timer = em.Timer()
    found = []
    for t in range(cycles):
        event, _ = timer.step(t - 1 in strobes)
        if event in ("start", "relock"):
            found.append((t, event))
    return found


@pytest.mark.parametrize("phase", range(8))
def test_next_relock_needs_three_strobes_of_its_own(phase):
    # Regular strobes from pin cycle 8, then three in the given phase of crossings 1 to 3, so F = 37 + phase.
    # The next strobes are in that phase of the crossings from F on.
    start = [8, 17]
    relock = [9 * k + 8 + phase + 1 for k in (1, 2, 3)]
    boundary = relock[-1] + 1
    following = [boundary + phase + 9 * j for j in range(3)]
    found = relock_cycles(set(start + relock + following))
    assert found == [(9, "start"), (boundary, "relock"), (boundary + 19 + phase, "relock")]


def test_relocks_are_at_least_nineteen_cycles_apart():
    # Strobes on the pin mostly in one wrong phase of the running timer, which moves after every relock.
    # The closest relock boundaries are exactly 19 cycles apart.
    rng = np.random.default_rng(5)
    timer = em.Timer()
    pin, target, last, spacings = False, 0, None, []
    for t in range(20000):
        event, _ = timer.step(pin)
        if event in ("start", "relock"):
            if event == "relock":
                spacings.append(t - last)
            last = t
            target = int(rng.integers(0, 8))
        pin = rng.random() < (0.9 if timer.phase == target or not timer.running else 0.04)
    assert len(spacings) > 300 and min(spacings) == em.RELOCK_SPACING


def test_relock_closer_than_the_spacing_stops_the_model(monkeypatch):
    # A timer that relocks again ten cycles after every relock of the rules
    step = em.Timer.step

    def early(self, strobe):
        event, error = step(self, strobe)
        countdown = getattr(self, "countdown", None)
        if event == "relock":
            self.countdown = 10
        elif countdown is not None:
            self.countdown -= 1
            if self.countdown == 0:
                self.countdown = None
                self.phase = 0
                self.crossing += 1
                return "relock", error
        return event, error
    monkeypatch.setattr(em.Timer, "step", early)
    with pytest.raises(ValueError, match="10 cycles after"):
        run([("S", 1, 3), ("S", 2, 3), ("S", 3, 3), ("N", 2), ("N", 3), ("Q", 8)])


def test_relock_spacing_case_pairs_cutting_relocks():
    scenario, model, _ = gen.build("relock_spacing")
    assert scenario.results[0].startswith("27 cut rows: 81 module reads stale, 27 BX words bad")
    assert scenario.results[1].startswith("12 relock pairs [19, 20, 21] cycles apart")
