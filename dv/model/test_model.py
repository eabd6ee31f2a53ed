"""Checks of the reference model against values worked out by hand from the specification."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import float_encoder  # noqa: E402
import showers  # noqa: E402
import vae_model as vm  # noqa: E402


def crc_bitwise(bits):
    """CRC-8, polynomial 0x07, one message bit at a time, MSB first."""
    crc = 0
    for bit in bits:
        feedback = ((crc >> 7) & 1) ^ bit
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def test_crc_of_fixed_frame():
    codes = [(5 * i + 3) % 128 for i in range(48)]
    words = vm.build_frame(0x123, codes, reserved=0xABC)
    frame = vm.words_frame(words)
    bits = [(frame >> b) & 1 for b in range(383, 343, -1)] + [(frame >> b) & 1 for b in range(335, -1, -1)]
    assert len(bits) == 376
    assert (frame >> 336) & 0xFF == crc_bitwise(bits)
    assert words[0] >> 48 == 0xA5C3
    assert (frame >> 356) & 0xFFF == 0x123


def test_crc_single_byte():
    # 0x01 through polynomial 0x07 gives 0x07, and 0x80 gives 0x89
    assert crc_bitwise([0, 0, 0, 0, 0, 0, 0, 1]) == 0x07
    assert crc_bitwise([1, 0, 0, 0, 0, 0, 0, 0]) == 0x89


def test_decode_table():
    assert [vm.decode(c) for c in range(8)] == list(range(8))
    assert vm.decode(0b0001000) == 8
    assert vm.decode(0b0001111) == 15
    assert vm.decode(0b0010000) == 16
    assert vm.decode(0b0010001) == 18
    assert vm.decode(0b1111111) == 15 << 14
    assert vm.decode(0b0101011) == 11 << 4


def test_reencode_rounds_down():
    assert vm.encode_value(7) == 7
    assert vm.encode_value(8) == 0b0001000
    assert vm.encode_value(17) == 0b0010000
    assert vm.encode_value(255) == 0b0101111
    for value in range(256):
        assert vm.decode(vm.encode_value(value)) <= value


def test_calibrate_saturates():
    cells = vm.calibrate([127, 8, 3], [255, 200, 128], [0, 7, 7])
    assert list(cells) == [255, 12, 3]


def test_conv_and_dense_by_hand():
    weights = {"wc": np.zeros((4, 3, 3), dtype=np.int64), "bc": np.array([-5, 0, 0, 0]),
               "wd": np.zeros((16, 48), dtype=np.int64), "bd": np.zeros(16, dtype=np.int64), "sc": 1, "sd": 2}
    weights["wc"][0] = [[1, 2, 3], [4, 5, 6], [7, 8, 9]]
    cells = np.zeros(48, dtype=np.int64)
    cells[0], cells[1], cells[8], cells[9] = 10, 20, 30, 40
    # position (0, 0) sees cells (r, c) = (2i+u-1, 2j+v-1), so cells 0, 1, 8, 9 meet taps (1,1), (1,2), (2,1), (2,2)
    acc = -5 + 5 * 10 + 6 * 20 + 8 * 30 + 9 * 40
    assert vm.conv_acc(cells.reshape(1, 48), weights)[0][0] == acc
    act = min(255, (acc + 1) >> 1)
    assert act == 255
    # position (0, 1) sees cell 1 at tap (1, 0) and cell 9 at tap (2, 0)
    acc01 = -5 + 4 * 20 + 7 * 40
    assert vm.conv_acc(cells.reshape(1, 48), weights)[0][1] == acc01
    weights["wd"][3][0] = -1
    weights["wd"][3][1] = 1
    weights["bd"][3] = 2
    dense = 2 - act + (acc01 + 1) // 2
    latents = vm.encode_batch(cells, weights)[0]
    assert latents[3] == max(-8, min(7, (dense + 2) >> 2))
    assert latents[0] == 0


def test_weight_packing_round_trip():
    rng = np.random.default_rng(3)
    weights = {"wc": rng.integers(-32, 32, (4, 3, 3)), "bc": rng.integers(-32768, 32768, 4),
               "wd": rng.integers(-32, 32, (16, 48)), "bd": rng.integers(-32768, 32768, 16), "sc": 5, "sd": 11}
    words = vm.pack_weights(**weights)
    assert len(words) == 163
    back = vm.unpack_weights(words)
    for name in ("wc", "bc", "wd", "bd"):
        assert np.array_equal(back[name], np.asarray(weights[name]))
    assert (back["sc"], back["sd"]) == (5, 11)
    # weight t = 16o + 4f + j of slice k is wd[o][12f + 4k + j]: o = 0, f = 0, k = 1, j = 1 sits in word 48, bits 11:6
    assert vm.signed(words[48] >> 6, 6) == weights["wd"][0][5]


def test_topn_order_and_packing():
    cells = np.zeros(48, dtype=np.int64)
    cells[[3, 10, 20, 30]] = [50, 200, 50, 7]
    entries = vm.topn_entries(cells, 4)
    assert [e >> 7 for e in entries] == [10, 3, 20, 30]
    assert entries[0] & 0x7F == vm.encode_value(200)
    words = vm.topn_words(entries, 4)
    assert len(words) == 2
    assert words[0] & 0x1FFF == entries[0]
    assert (words[0] >> 26) | ((words[1] & 0x1) << 6) == entries[2] & 0x7F


def test_drr_long_run_shares():
    # a pool of seven lanes, three flooding modules with g = 2 and q = 3, 1, 1: one word a crossing beyond the guarantees
    allocator = vm.Allocator(3)
    quotas = [(2, 7, 3), (2, 7, 1), (2, 7, 1)]
    beyond = [0, 0, 0]
    for _ in range(3000):
        grant = allocator.allocate(7, [100, 100, 100], quotas, [True, True, True])
        assert sum(grant) == 7 and min(grant) >= 2
        beyond = [total + a - 2 for total, a in zip(beyond, grant)]
    assert beyond == [1800, 600, 600], beyond


def test_fill_takes_the_rest_when_the_pool_exceeds_the_quanta():
    # with R = 6 above the sum of the quanta, the fill hands the spare word to the module at the pointer
    allocator = vm.Allocator(3)
    grant = allocator.allocate(6, [100, 100, 100], [(0, 6, 3), (0, 6, 1), (0, 6, 1)], [True, True, True])
    assert grant == [4, 1, 1]


def test_guarantee_and_fill():
    allocator = vm.Allocator(3)
    grant = allocator.allocate(6, [1, 10, 0], [(2, 6, 1), (2, 3, 1), (2, 6, 1)], [True, True, True])
    assert grant == [1, 3, 0]


def test_checks_order():
    settings = vm.Settings(3, 7)
    assert vm.check_settings(settings, 3, 7) == 0
    settings.mode[0] = 2 | (7 << 4)
    settings.mode[1] = 2 | (7 << 4)
    settings.mode[2] = 3
    settings.quota[2] = 0 | (6 << 4) | (1 << 8)
    assert vm.check_settings(settings, 3, 7) == 2
    settings.latency = 17
    settings.quota[2] = 2 | (6 << 4) | (1 << 8)
    settings.mode[1] = 0
    assert vm.check_settings(settings, 3, 7) == 7


def test_float_matches_onnxruntime():
    weights = showers.load_weights()
    rng = np.random.default_rng(5)
    _, cells = showers.shower_cells(rng, 300)
    cells = np.concatenate([cells, rng.integers(0, 256, (100, 48))])
    worst, ok = float_encoder.cross_check(cells, weights)
    print("float versus onnxruntime, worst relative difference: %.2e" % worst)
    assert ok


def test_shower_accuracy():
    share, rails, latent_share = showers.accuracy(showers.load_weights(), count=10000)
    print("showers with all latents within 1 LSB: %.2f%%, latents at the rails: %.2f%%" % (100 * share, 100 * rails))
    assert share >= 0.99


def test_two_words_on_one_link_are_refused():
    frame = vm.build_frame(0, [0] * 48)
    commands = [("F", 5, 1, 0, 0, frame), ("F", 5, 6, 1, 0, frame), ("F", 5, 6, 0, 0, frame), ("Q", 8)]
    try:
        vm.Model(3, 7).run(commands)
    except ValueError as error:
        assert "link 0" in str(error)
    else:
        raise AssertionError("overlapping frames on link 0 were accepted")


def status_reads(model, commands):
    expect = model.run(commands)
    return [int(line.split()[2], 16) for line in expect if line.startswith("A ")]


def test_strobe_is_taken_one_cycle_after_the_pin():
    # Reset from crossing 2 phase 4 to phase 8 of crossing 3: the regular strobe in that last reset cycle
    # is ignored, so the timer starts in crossing 5 and the read in crossing 4 finds it stopped.
    commands = [("X", 2, 4, 14), ("R", 4, 3, 0x014), ("R", 5, 1, 0x014), ("Q", 8)]
    assert [value >> 12 & 1 for value in status_reads(vm.Model(3, 7), commands)] == [0, 1]


def test_bcr_before_the_strobe_belongs_to_the_ending_crossing():
    model = vm.Model(3, 7)
    model.run([("B", 4, 7), ("Q", 8)])
    assert model.bx_of[5] == 0 and model.bx_of[4] == 4
    model = vm.Model(3, 7)
    model.run([("B", 4, 8), ("Q", 8)])
    assert model.bx_of[5] == 5 and model.bx_of[6] == 0


def test_werr_corr_counts_at_its_cycle():
    # One flipped bit in word 150 of the active bank 0: module 0 of crossing 2 reads it at P + 2 and
    # counts, so a read set up in cycle P + 16 misses the count and one set up in P + 17 sees it.
    boundary = 2 * vm.CYCLES
    flip = ("V", 1, 8, 0, 150, 5)
    seen = []
    for setup in (boundary + 16, boundary + 17):
        read = ("R", setup // vm.CYCLES, setup % vm.CYCLES, 0x084)
        seen += status_reads(vm.Model(1, 4), [flip, read, ("Q", 6)])
    assert seen == [0, 1]


def test_realign_drops_the_link_word_of_its_access_cycle():
    # Frames on module 0 fill phases 1 to 6. The realign write set up in phase 0 of crossing 10 meets the
    # sync word of frame 10, so frames 11 to 13 relock and the module is still searching after frame 12.
    frames = locked_frames(0, 0, 16)
    reads = [("R", 12, 7, 0x014), ("R", 13, 7, 0x014)]
    commands = frames + [("W", 10, 0, 0x008, 1)] + reads + [("Q", 16)]
    assert [value & 1 for value in status_reads(vm.Model(3, 7), commands)[1:]] == [0, 1]

    # A realign in phase 6 meets the sixth word, so frame 10 is not stored and input crossing 11 is masked.
    model = vm.Model(3, 7)
    model.run(frames + [("W", 10, 5, 0x008, 1), ("Q", 12)])
    assert model.modules[0].slots[10 % 8] is None and not model.modules[0].locked


# LINK STATUS AND COUNTER CYCLES
def locked_frames(module, first, last, phase=1, wrong=(), bad=()):
    """Frames on one module, each read by the input crossing after it; wrong ones carry BX + 5."""
    frames = []
    for k in range(first, last):
        bx = k + 1 + (5 if k in wrong else 0)
        frames.append(("F", k, phase, module, 0, vm.build_frame(bx, [k % 128] * 48, crc_flip=0x3C if k in bad else 0)))
    return frames


def reads_at(commands, addr, setups, end):
    return [status_reads(vm.Model(3, 7), commands + [at(setup, "R", addr), ("Q", end)])[-1] for setup in setups]


def test_bx_check_shows_at_its_module_cycle():
    # Module m is checked in cycle P + 3m of input crossing 9, whose frame from crossing 8 has a wrong BX.
    # With MISMATCH_COUNT 3 the misaligned bit stays low, so only the masked bit moves.
    for m in range(3):
        frames = locked_frames(m, 0, 12, wrong=(8,))
        check = 9 * vm.CYCLES + 3 * m
        status = reads_at(frames, 0x014, (check, check + 1), 12)
        assert [value >> (4 + m) & 1 for value in status] == [0, 1], (m, status)
        counts = reads_at(frames, 0x1FC + 0x100 * m, (check + 1, check + 2), 12)
        assert counts == [0, 1], (m, counts)


def test_misaligned_interrupt_counts_after_the_check():
    # G_LINK with MISMATCH_COUNT 1 lands at the boundary of crossing 2 (SWAP_CMD set up in crossing 0).
    link = [at(1, "W", 0x048, 0x133), at(3, "W", 0x00C, 1)]
    frames = locked_frames(1, 0, 12, wrong=(8,))
    check = 9 * vm.CYCLES + 3
    status = reads_at(link + frames, 0x014, (check, check + 1), 12)
    assert [value >> 9 & 1 for value in status] == [0, 1], status
    irq = reads_at(link + frames, 0x018, (check + 1, check + 2), 12)
    assert [value >> 21 & 1 for value in irq] == [0, 1], irq


def relock_strobes(boundary, offset, end):
    """Three strobes that make boundary + offset a relock boundary, with no strobe after them up to crossing end."""
    relock = boundary + offset
    pins = [divmod(relock - 1 - vm.CYCLES * i, vm.CYCLES) for i in range(3)]
    return [("S", k, p) for k, p in pins] + [("N", k) for k in range(boundary // vm.CYCLES - 1, end)]


def test_relock_cuts_a_bx_check_in_or_after_its_boundary():
    # Module 1 of input crossing 9 (boundary P) is checked in P + 3 against the wrong BX of frame 8, with
    # MISMATCH_COUNT 1. A relock boundary F from P + 1 to P + 3 cuts the check, so nothing counts and the
    # masked bit keeps the match of crossing 8 until the empty slot of crossing F shows in F + 4. From
    # P + 4 on the check runs before F and counts in P + 4.
    link = [at(1, "W", 0x048, 0x133), at(3, "W", 0x00C, 1)]
    frames = locked_frames(1, 0, 9, wrong=(8,))
    boundary = 9 * vm.CYCLES
    for offset in range(1, 6):
        commands = link + frames + relock_strobes(boundary, offset, 14)
        relock = boundary + offset
        cut = offset <= 3
        counts = reads_at(commands, 0x2FC, (relock, relock + 1, relock + 8), 14)
        status = reads_at(commands, 0x014, (relock + 3, relock + 4, relock + 8), 14)
        irq = reads_at(commands, 0x018, (relock + 8,), 14)
        assert counts == ([0, 0, 0] if cut else [int(offset == 5), 1, 1]), (offset, counts)
        assert [value >> 5 & 1 for value in status] == [int(not cut), 1, 1], (offset, status)
        assert [value >> 9 & 1 for value in status] == [int(not cut)] * 3, (offset, status)
        assert irq[0] >> 21 & 1 == int(not cut), (offset, irq)


def test_crc_error_counts_in_the_cycle_after_the_sixth_word():
    # The bad frame of crossing 8 has its sixth word in phase 6, cycle w.
    frames = locked_frames(0, 0, 12, bad=(8,))
    w = 8 * vm.CYCLES + 6
    assert reads_at(frames, 0x1F4, (w + 1, w + 2), 12) == [0, 1]
    assert [value >> 16 & 1 for value in reads_at(frames, 0x018, (w + 1, w + 2), 12)] == [0, 1]

    # A clear in cycle w + 1 takes the count with it, and a write-1-to-clear there leaves the bit set.
    clear = status_reads(vm.Model(3, 7), frames + [at(w, "W", 0x008, 0x100), at(w + 4, "R", 0x1F4), ("Q", 12)])
    assert clear[-1] == 0
    cleared = status_reads(vm.Model(3, 7), frames + [at(w, "W", 0x018, 1 << 16), at(w + 4, "R", 0x018), ("Q", 12)])
    assert cleared[-1] >> 16 & 1 == 1


def test_lock_loss_counts_in_the_cycle_after_the_last_bad_frame():
    frames = locked_frames(2, 0, 14, bad=(8, 9, 10))
    w = 10 * vm.CYCLES + 6
    assert [value >> 2 & 1 for value in reads_at(frames, 0x014, (w, w + 1), 14)] == [1, 0]
    assert reads_at(frames, 0x38C, (w + 1, w + 2), 14) == [0, 1]
    assert reads_at(frames, 0x3F4, (w + 1, w + 2), 14) == [2, 3]


def test_realign_counts_in_the_cycle_after_its_access_cycle():
    # The CTRL write is set up in phase 7 of crossing 9, so its access cycle a is phase 8.
    frames = locked_frames(0, 0, 14)
    a = 9 * vm.CYCLES + 8
    write = [at(a - 1, "W", 0x008, 1)]
    assert reads_at(frames + write, 0x18C, (a + 1, a + 2), 14) == [0, 1]
    assert [value >> 12 & 1 for value in reads_at(frames + write, 0x018, (a + 1, a + 2), 14)] == [0, 1]
    assert reads_at(frames + write, 0x014, (a + 1,), 14)[0] & 1 == 0


def test_irq_level_follows_an_event_counted_two_cycles_before():
    # The CRC error of crossing 8 counts in phase 7, so IRQ_STATUS has the bit in phase 8 and o_irq in
    # phase 0 of crossing 9.
    commands = [at(2, "W", 0x01C, 1 << 16), ("I", 9), ("I", 8)] + locked_frames(0, 0, 12, bad=(8,)) + [("Q", 12)]
    expect = vm.Model(3, 7).run(commands)
    levels = {int(line.split()[1]): int(line.split()[2]) for line in expect if line.startswith("I ")}
    assert levels == {8: 0, 9: 1}


# SWAPS WHILE THE TIMER IS STOPPED
SWAP_CMD, SWAP_STATUS, IRQ_STATUS, G_LATENCY = 0x00C, 0x010, 0x018, 0x040
A_LATENCY, A_OUT_LATENCY, SWAP_REFUSED = 0x060, 0x06C, 0x09C


def at(t, kind, addr, data=None):
    """An APB command with its setup phase in cycle t."""
    k, p = divmod(t, vm.CYCLES)
    return (kind, k, p, addr) if data is None else (kind, k, p, addr, data)


def played(commands, first_strobe=20):
    """Run the model with no strobe before the one that starts crossing first_strobe."""
    model = vm.Model(3, 7)
    strobes = [("N", k) for k in range(first_strobe)]
    model.run(strobes + commands + [("Q", first_strobe + 12)])
    return model


def test_stopped_swap_lands_three_cycles_after_its_access_cycle():
    # SWAP_CMD set up in cycle 10 has its access cycle in 11, so X is cycle 14 and the shadow write set up
    # in cycle 12 stalls in 13 and 14 and completes in 15, after the check at X.
    commands = [at(2, "W", G_LATENCY, 6), at(10, "W", SWAP_CMD, 1), at(12, "W", G_LATENCY, 9),
                at(15, "R", 0x060), at(17, "R", SWAP_STATUS), at(19, "R", G_LATENCY)]
    model = played(commands)
    swap, write, latency, status, shadow = model.apb_ops[1:]
    assert swap["done"] == 11 and model.swap_cycles == [14] and model.swap_log == [(None, 0)]
    assert write["stalled"] and write["done"] == 15
    assert latency["rdata"] == 6 and status["rdata"] & 3 == 2 and shadow["rdata"] == 9


def test_stopped_bank_swap_holds_bank_writes_for_two_more_cycles():
    # The bank write set up right after the swap stalls while it is pending, in X and in X + 1, and lands in
    # bank 0, which is the shadow bank once the swap has switched the banks. A bank-only swap is busy for
    # the active L of 8, from cycle 14 to 21.
    word = 0x400 + 4 * 7
    commands = [at(2, "W", word, 0x1234), at(10, "W", SWAP_CMD, 2), at(12, "W", word, 0x5678),
                at(17, "R", SWAP_STATUS), at(19, "R", word + 0x400), at(21, "R", word), at(23, "R", SWAP_STATUS)]
    model = played(commands)
    write = model.apb_ops[2]
    assert write["stalled"] and write["done"] == 16
    assert [op["rdata"] for op in model.apb_ops[3:]] == [0x6, 0x1234, 0x5678, 0x4]


def test_stopped_swap_busy_and_output_switch_count_cycles():
    # L = 6 from X = 14: the output side switches in cycle 19, the last busy cycle, and a SWAP_CMD in cycle 20
    # is taken while one in cycle 19 is refused with PSLVERR.
    def seen(t, addr, kind="R", data=None):
        model = played([at(2, "W", G_LATENCY, 6), at(10, "W", SWAP_CMD, 1), at(t, kind, addr, data)])
        op = model.apb_ops[2]
        return op["err"] if kind == "W" else op["rdata"]
    assert [seen(t, A_OUT_LATENCY) for t in (18, 19)] == [8, 6]
    assert [seen(t, SWAP_STATUS) & 2 for t in (19, 20)] == [2, 0]
    assert [seen(t - 1, SWAP_CMD, "W", 1) for t in (19, 20)] == [1, 0]


def test_stopped_swap_refused():
    # L = 5 fails check 7 in cycle 14, and the refused swap is never busy.
    model = played([at(2, "W", G_LATENCY, 5), at(10, "W", SWAP_CMD, 1), at(13, "R", SWAP_STATUS),
                    at(14, "R", SWAP_STATUS), at(16, "R", SWAP_REFUSED)])
    assert model.swap_log == [(None, 7)] and model.swap_cycles == [14]
    assert [op["rdata"] for op in model.apb_ops[2:]] == [0x1, 0x78, 1]


def test_refusal_shows_in_x_and_counts_at_the_edge_that_ends_it():
    # With the timer running from cycle 0, SWAP_CMD set up in cycle 19 has its access cycle in 20, so X is
    # the boundary of crossing 3, cycle 27. SWAP_STATUS shows the refusal to a read set up in X, and
    # SWAP_REFUSED and IRQ_STATUS.SWAP_REFUSED change at the edge that ends X. A write-1-to-clear whose
    # access cycle is X therefore leaves the bit set.
    def seen(t, addr, clear=()):
        model = vm.Model(3, 7)
        model.run([at(2, "W", G_LATENCY, 5), at(19, "W", SWAP_CMD, 1)] + list(clear) + [at(t, "R", addr), ("Q", 6)])
        return model.apb_ops[-1]["rdata"]
    assert [seen(t, SWAP_STATUS) for t in (26, 27, 28)] == [0x01, 0x78, 0x78]
    assert [seen(t, SWAP_REFUSED) for t in (26, 27, 28)] == [0, 0, 1]
    assert [seen(t, IRQ_STATUS) & 0x8 for t in (26, 27, 28)] == [0, 0, 0x8]
    assert seen(29, IRQ_STATUS, [at(26, "W", IRQ_STATUS, 0x8)]) & 0x8 == 0x8


def test_accepted_swap_in_x_after_a_refusal():
    # After the refusal in cycle 27, L = 10 and bank word 7 are written, and SWAP_CMD = 3 set up in cycle 46
    # lands at X = 54. A read set up in X sees the swap busy, the last-refused bit clear with the reason
    # kept, bank 1 active, the new input-active L and the new word in the active bank window.
    def seen(t, addr):
        model = vm.Model(3, 7)
        model.run([at(2, "W", G_LATENCY, 5), at(19, "W", SWAP_CMD, 1), at(30, "W", G_LATENCY, 10),
                   at(32, "W", 0x400 + 4 * 7, 0x1234), at(46, "W", SWAP_CMD, 3), at(t, "R", addr), ("Q", 9)])
        return model.apb_ops[-1]["rdata"]
    assert [seen(t, SWAP_STATUS) for t in (53, 54)] == [0x79, 0x76]
    assert [seen(t, A_LATENCY) for t in (53, 54)] == [8, 10]
    assert [seen(t, 0x800 + 4 * 7) for t in (53, 54)] == [0, 0x1234]


def test_stopped_swap_keeps_counting_real_boundaries():
    # X is a stopped cycle three cycles before crossing 0, so with L = 6 the swap is busy over X, two more
    # stopped cycles and crossings 0 to 2, and crossing 3 finds it idle.
    start = 9 * 20
    commands = [at(2, "W", G_LATENCY, 6), at(start - 7, "W", SWAP_CMD, 1),
                at(start + 9 + 5, "R", A_OUT_LATENCY), at(start + 18 + 5, "R", SWAP_STATUS),
                at(start + 27 + 1, "R", SWAP_STATUS), at(start + 27 + 3, "R", A_OUT_LATENCY)]
    model = played(commands)
    assert model.swap_cycles == [start - 3]
    assert [op["rdata"] & 0x1F for op in model.apb_ops[2:]] == [8, 2, 0, 6]


def test_swap_across_the_first_strobe():
    # Crossing 0 starts in cycle 180. An access cycle one or two cycles before it lands the swap on
    # crossing 1, one three cycles before it on crossing 0 and one four cycles before it on cycle 179.
    landed = []
    for lead in (1, 2, 3, 4):
        model = played([at(180 - lead - 1, "W", SWAP_CMD, 3)])
        landed.append((model.swap_log[0][0], model.swap_cycles[0]))
    assert landed == [(1, 189), (1, 189), (0, 180), (None, 179)]


def test_apb_setup_in_reset_is_not_decoded():
    # Reset from cycle 29 to 33: a write set up in cycle 30 completes in 35, the second cycle with i_rst_n
    # high, with PSLVERR and no effect. So does a read set up in the first cycle of a one-cycle reset, which
    # also reads zero.
    commands = [("X", 3, 2, 5), at(30, "W", G_LATENCY, 12), at(36, "R", G_LATENCY),
                ("X", 6, 2, 1), at(56, "R", 0x000), at(59, "R", 0x000)]
    model = vm.Model(3, 7)
    model.run(commands + [("Q", 8)])
    write, latency, held, read = model.apb_ops
    assert (write["done"], write["err"], latency["rdata"]) == (35, 1, 8)
    assert (held["done"], held["rdata"], held["err"]) == (58, 0, 1)
    assert (read["rdata"], read["err"]) == (0x56414501, 0)


def e_lines(commands, first_strobe=20):
    model = vm.Model(3, 7)
    strobes = [("N", k) for k in range(first_strobe)]
    expect = model.run(strobes + commands + [("Q", first_strobe + 12)])
    return [line for line in expect if line.startswith(("E ", "# operation"))]


def test_completion_cycles_of_stalled_writes():
    # Access cycle 11 puts X in cycle 14, and the settings write set up in 12 completes in X + 1. With access
    # cycle 16, X is 19 and the bank write set up in 17 completes in X + 2 = 21, while the read after it
    # completes in its first access cycle.
    commands = [at(10, "W", SWAP_CMD, 1), at(12, "W", G_LATENCY, 9), at(15, "W", SWAP_CMD, 2),
                at(17, "W", 0x400, 5), at(22, "R", 0x400)]
    assert e_lines(commands[:2]) == ["E 0 1 2", "E 1 1 6"]
    assert e_lines(commands[2:]) == ["E 0 1 7", "E 1 2 3", "E 2 2 5"]


def test_pslverr_writes_and_refused_bank_swaps_do_not_stall():
    # A bank-window write to word 170 meets the pending swap in cycle 13 and completes there with PSLVERR,
    # and the read behind it is not delayed. After a refused bank swap with X in cycle 14, a bank write
    # whose access phase starts in X stalls there only, and one starting in X + 1 completes at once.
    stalled = e_lines([at(10, "W", SWAP_CMD, 2), at(12, "W", 0x400 + 4 * 170, 1), at(12, "R", 0x000),
                       at(30, "R", 0x000)])
    assert stalled == ["E 0 1 2", "E 1 1 4", "E 2 1 6", "E 3 3 4"]
    refused = e_lines([at(2, "W", G_LATENCY, 5), at(10, "W", SWAP_CMD, 2), at(13, "W", 0x400, 1),
                       at(17, "W", 0x400, 2)])
    assert refused[2:] == ["E 2 1 6", "E 3 2 0"]
    refused = e_lines([at(2, "W", G_LATENCY, 5), at(10, "W", SWAP_CMD, 2), at(14, "W", 0x400, 1)])
    assert refused[2] == "E 2 1 6"


def test_stalled_write_is_dropped_by_reset():
    # X is cycle 14 and the settings write set up in 12 stalls in 13 and 14. A one-cycle reset in 14 drops
    # it, so it completes in 16, the second cycle with i_rst_n high, with PSLVERR, and the shadow L keeps
    # its reset value. With the reset in 15 the write completes there without an error, and the reset
    # clears it.
    for reset, done in ((14, 16), (15, 15)):
        model = played([("X", 1, reset - 9, 1), at(2, "W", G_LATENCY, 6), at(10, "W", SWAP_CMD, 1),
                        at(12, "W", G_LATENCY, 9), at(20, "R", G_LATENCY), at(22, "R", 0x000)])
        write, latency, ident = model.apb_ops[2:]
        dropped = reset == 14
        assert (write["done"], write["err"], write["dropped"]) == (done, int(dropped), dropped)
        assert (latency["rdata"], ident["rdata"]) == (8, 0x56414501)


def test_fixed_discards_count_at_the_weight_error_cycle():
    # L from 8 to 6 at X = crossing 21 (cycle 189) discards the masked encoder records of input crossings
    # 19 and 20, which count in P + 3m + 16 of crossings 21 and 22: cycles 205, 208, 211, 214, 217 and 220.
    swap = [("W", 20, 0, G_LATENCY, 6), ("W", 20, 2, SWAP_CMD, 1)]
    reads = [at(t, "R", 0x0A0) for t in (205, 206, 220, 221)]
    model = vm.Model(3, 7)
    model.run(swap + reads + [("Q", 30)])
    assert [op["rdata"] for op in model.apb_ops[2:]] == [0, 1, 5, 6]

    # A relock boundary F in cycle 214 drops the counts of 214 and later, and one in 215 keeps 214.
    totals = []
    for relock in (214, 215):
        strobes = relock_strobes(23 * vm.CYCLES, relock - 23 * vm.CYCLES, 25)
        model = vm.Model(3, 7)
        model.run(swap + strobes + [at(260, "R", 0x0A0), ("Q", 32)])
        totals.append(model.apb_ops[2]["rdata"])
    assert totals == [3, 4]


# FIXED DISCARDS WITH A SECOND SWAP
FIXED_DISCARD = 0x0A0


def two_swaps(second, modes=()):
    """L 16 from crossing 1, 6 from X = 31 and second from X2 = 38, with SWAP_CMD set up in phase 2 each time.

    L 6 binds input crossings 31 to 37, which replace the discarded records due in 37 to 43, and the records
    due in 44 to 46 wait for an input crossing of L second.
    """
    commands = [("W", 0, 0, G_LATENCY, 16), ("W", 0, 2, SWAP_CMD, 1)]
    commands += [("W", 29, 2 * i, 0x100 + 0x100 * m, word) for i, (m, word) in enumerate(modes)]
    commands += [("W", 30, 0, G_LATENCY, 6), ("W", 30, 2, SWAP_CMD, 1)]
    return commands + [("W", 37, 0, G_LATENCY, second), ("W", 37, 2, SWAP_CMD, 1)]


def discard_totals(writes, setups, others=(), modules=1, lanes=4):
    """FIXED_DISCARD read in each setup cycle, one run per read, with the accesses in time order."""
    totals = []
    for setup in setups:
        accesses = sorted(writes + [at(setup, "R", FIXED_DISCARD)], key=lambda op: vm.CYCLES * op[1] + op[2])
        model = vm.Model(modules, lanes)
        model.run(accesses + list(others) + [("Q", 50)])
        totals.append(next(op["rdata"] for op in model.apb_ops if not op["write"]))
    return totals


def test_discards_without_a_record_in_their_place_count_in_phase_8():
    # Module 0 (masked encoder) counts the replaced records in P + 16 of input crossings 31 to 37, cycles
    # 295 to 349. The records due in 44 to 46 count in phase 8 of crossings 43 to 45, cycles 395, 404 and 413,
    # and not in input crossings 38 to 40, which L 12 binds to crossings 50 to 52.
    setups = (295, 296, 349, 350, 377, 395, 396, 404, 405, 413, 414)
    assert discard_totals(two_swaps(12), setups) == [0, 1, 6, 7, 7, 7, 8, 8, 9, 9, 10]


def test_a_record_of_the_second_latency_counts_at_its_own_write():
    # With L 8 from X2 = 38, input crossing 38 is due in 46 and counts that record in cycle 358, while the
    # records due in 44 and 45 still count in phase 8 of crossings 43 and 44.
    setups = (358, 359, 395, 396, 404, 405, 420)
    assert discard_totals(two_swaps(8), setups) == [7, 8, 8, 9, 9, 10, 10]


def test_records_of_any_mode_take_the_place_of_discarded_ones():
    # The first swap also disables module 1 and puts module 2 in threshold mode. Their input crossings still
    # count the discarded encoder records in P + 3m + 16, for input crossing 31 in cycles 295, 298 and 301 and
    # for 37 up to cycle 355, and the three records due in each of 44 to 46 count in phase 8 of the crossing
    # before.
    modes = ((1, 0x70040), (2, 0x70043))
    setups = (301, 302, 355, 356, 395, 396, 414)
    assert discard_totals(two_swaps(12, modes), setups, modules=3, lanes=7) == [2, 3, 20, 21, 21, 24, 30]


def test_relock_before_phase_8_drops_the_count_of_the_next_crossing():
    # The record due in 45 counts in phase 8 of crossing 44, cycle 404. A relock boundary in cycle 400 or
    # 404 drops it with the one of 413, and one in cycle 406, phase 1 of crossing 45, keeps it.
    totals = []
    for boundary, offset in ((44 * vm.CYCLES, 4), (44 * vm.CYCLES, 8), (45 * vm.CYCLES, 1)):
        totals += discard_totals(two_swaps(12), (430,), relock_strobes(boundary, offset, 50))
    assert totals == [8, 8, 9]


def test_scrub_pass_counts_three_cycles_after_the_visit():
    # The first pass ends with visit 325 in cycle T + 1300, with T = -9, so its count is in cycle 1294 and a
    # read set up in 1295 sees it, with the timer stopped and with it running.
    for first_strobe in (0, 160):
        values = []
        for setup in (1294, 1295):
            model = vm.Model(3, 7)
            strobes = [("N", k) for k in range(first_strobe)]
            model.run(strobes + [at(setup, "R", 0x090), ("Q", 150)])
            values.append(model.apb_ops[0]["rdata"])
        assert values == [0, 1], (first_strobe, values)


def test_clear_in_the_writeback_cycle_loses_the_scrub_fix():
    # Word 150 of bank 0 is visited in cycle T + 600 = 591 and written back in 593, where SCRUB_FIX counts.
    # A CTRL.CLEAR with its access cycle in 592 keeps the count, one in 593 or 594 loses it. The word is
    # fixed in every case, so the next pass from cycle 1895 finds nothing to count.
    flip = ("V", 1, 8, 0, 150, 5)
    for access, fixed in ((592, 1), (593, 0), (594, 0)):
        model = vm.Model(3, 7)
        commands = [flip, at(access - 1, "W", 0x008, 0x100), at(600, "R", 0x08C), at(1950, "R", 0x08C)]
        model.run(commands + [("Q", 220)])
        assert [op["rdata"] for op in model.apb_ops[1:]] == [fixed, fixed], (access, model.apb_ops)
        assert model.flips[0][150] == 0


# TRUNCATION COUNT EDGES
TRUNC_BIT = 1 << 8  # truncation interrupt of module 0


def threshold_frames(m, first, last, high):
    """Frames whose first high cells reach THRESHOLD 20 (code 26 calibrates to 40, code 2 to 2)."""
    return [("F", k, 1, m, 0, vm.build_frame(k + 1, [26 if i < high else 2 for i in range(48)]))
            for k in range(first, last)]


def threshold_setup(modules):
    """Threshold mode with g = cap = 2 on the given modules, the others disabled, swapped at X = 2."""
    commands = []
    t = 1
    for m in range(3):
        commands.append(at(t, "W", 0x100 + 0x100 * m, 3 | (20 << 8) | (7 << 16) if m in modules else 0))
        t += 2
        if m in modules:
            commands.append(at(t, "W", 0x104 + 0x100 * m, 0x122))
            t += 2
    return commands + [at(10, "W", 0x00C, 1)]


def trunc_reads(commands, addr, setups, end):
    """One run per setup cycle, so that reads in neighbouring cycles do not meet."""
    return [status_reads(vm.Model(3, 7), commands + [at(setup, "R", addr), ("Q", end)])[-1] for setup in setups]


# Records of 8 entries take three crossings at two words a crossing. The
# output side of module 0 takes part from crossing 10, and record 5 still has
# two words left when the allocation of crossing 18 drops it at its deadline
# of 17. Every later allocation drops one record.
DEADLINE_TRAFFIC = threshold_setup((0,)) + threshold_frames(0, 0, 20, 8)
DEADLINE_EDGE = 18 * vm.CYCLES - 1


def test_deadline_drop_counts_at_the_end_of_the_crossing_before():
    edge = DEADLINE_EDGE
    assert trunc_reads(DEADLINE_TRAFFIC, 0x1F8, (edge - 8, edge, edge + 1, edge + 9, edge + 10), 22) == [0, 0, 1, 1, 2]
    irq = trunc_reads(DEADLINE_TRAFFIC, 0x018, (edge, edge + 1), 22)
    assert [value & TRUNC_BIT for value in irq] == [0, TRUNC_BIT]
    expect = vm.Model(3, 7).run(DEADLINE_TRAFFIC + [("Q", 22)])
    flags = {int(line.split()[1]): int(line.split()[2], 16) >> 12 & 1 for line in expect if line.startswith("L ")}
    assert [k for k in range(10, 21) if flags[k]] == [18, 19, 20]


def test_drop_at_write_counts_at_the_queue_edge():
    # Five records of 48 entries fill the region, and nothing is sent before crossing 10, so record 8 is
    # dropped at write. Its queue edge is P + 3m + 11 with P = 72, the boundary of crossing 8.
    traffic = threshold_setup((0, 2)) + threshold_frames(0, 0, 12, 48) + threshold_frames(2, 0, 12, 48)
    for m in (0, 2):
        edge = 8 * vm.CYCLES + 3 * m + 11
        assert trunc_reads(traffic, 0x1F8 + 0x100 * m, (edge, edge + 1), 16) == [0, 1], m
        irq = trunc_reads(traffic, 0x018, (edge, edge + 1), 16)
        assert [value >> (8 + m) & 1 for value in irq] == [0, 1], m


def test_output_switch_drops_count_at_the_end_of_the_crossing_before():
    # Module 0 leaves threshold mode at X = 11, so its output side switches in the boundary of crossing 18
    # and the allocation of crossing 19 drops records 6 to 10. The deadline drop of 18 has counted before.
    traffic = DEADLINE_TRAFFIC + [at(91, "W", 0x100, 0), at(93, "W", 0x00C, 1)]
    edge = DEADLINE_EDGE + vm.CYCLES
    assert trunc_reads(traffic, 0x1F8, (edge, edge + 1, edge + 10), 24) == [1, 6, 6]


def relock_at(relock, end):
    """Three strobe pins in the phase that makes cycle relock a relock boundary, and none after them."""
    pins = [divmod(relock - 1 - vm.CYCLES * i, vm.CYCLES) for i in range(3)]
    return [("S", k, p) for k, p in pins] + [("N", k) for k in range(relock // vm.CYCLES - 2, end)]


def test_flush_counts_at_the_relock_boundary():
    # At F = 130 (crossing 14 phase 4) records 5 to 13 are queued and record 4 gets its last words in the
    # abandoned allocation of crossing 15, so ten records count. Record 13 is queued at the end of cycle
    # 128, so a relock boundary there discards it in the datapath, and one in 129 counts it.
    for relock, total in ((130, 10), (129, 10), (128, 9)):
        traffic = DEADLINE_TRAFFIC + relock_at(relock, 24)
        assert trunc_reads(traffic, 0x1F8, (relock, relock + 1, relock + 20), 24) == [0, total, total], relock
        irq = trunc_reads(traffic, 0x018, (relock, relock + 1), 24)
        assert [value & TRUNC_BIT for value in irq] == [0, TRUNC_BIT], relock


def test_relock_counts_the_records_of_an_abandoned_allocation():
    # The allocation of crossing 18 drops record 5 during crossing 17. A relock boundary in phase 4 of 17
    # abandons it, so record 5 counts with the eleven queued records at F and nothing counts at the end of
    # the old crossing. The flush flags module 0 in the first header after F, which the testbench sees in
    # phase 4 of its crossing 18.
    relock = 17 * vm.CYCLES + 4
    traffic = DEADLINE_TRAFFIC + relock_at(relock, 24)
    assert trunc_reads(traffic, 0x1F8, (relock, relock + 1, DEADLINE_EDGE + 1), 24) == [0, 12, 12]
    expect = vm.Model(3, 7).run(traffic + [("Q", 24)])
    header = expect[expect.index("G 18 4") + 1].split()
    assert header[1] == "18" and int(header[2], 16) >> 12 & 1


def test_clear_at_a_counting_edge_loses_the_whole_step():
    # A CTRL.CLEAR whose access cycle is the edge loses the step, while the interrupt bit is still set. One a
    # cycle earlier keeps it, and so does a write-1-to-clear of the bit in the edge cycle.
    cases = ((DEADLINE_TRAFFIC, DEADLINE_EDGE, 1, 22),
             (DEADLINE_TRAFFIC + relock_at(130, 24), 130, 10, 24),
             (DEADLINE_TRAFFIC + [at(91, "W", 0x100, 0), at(93, "W", 0x00C, 1)], DEADLINE_EDGE + vm.CYCLES, 5, 24))
    for traffic, edge, step, end in cases:
        for access, kept in ((edge, 0), (edge - 1, step)):
            clear = [at(edge - 5, "W", 0x018, 0x700), at(access - 1, "W", 0x008, 0x100)]
            model = vm.Model(3, 7)
            model.run(traffic + clear + [at(edge + 1, "R", 0x1F8), at(edge + 3, "R", 0x018), ("Q", end)])
            trunc, irq = (op["rdata"] for op in model.apb_ops[-2:])
            assert (trunc, irq & TRUNC_BIT) == (kept, TRUNC_BIT), (edge, access)
        w1c = [at(edge - 1, "W", 0x018, TRUNC_BIT)]
        model = vm.Model(3, 7)
        model.run(traffic + w1c + [at(edge + 1, "R", 0x018), ("Q", end)])
        assert model.apb_ops[-1]["rdata"] & TRUNC_BIT, edge

    # The drop at write of module 2 counts at the end of cycle 89.
    traffic = threshold_setup((0, 2)) + threshold_frames(0, 0, 12, 48) + threshold_frames(2, 0, 12, 48)
    for access, kept in ((89, 0), (88, 1)):
        model = vm.Model(3, 7)
        model.run(traffic + [at(access - 1, "W", 0x008, 0x100), at(90, "R", 0x3F8), ("Q", 16)])
        assert model.apb_ops[-1]["rdata"] == kept, access


def test_small_case_runs():
    import gen_case
    _, model, expect = gen_case.build("enc_latency_6")
    assert any(line.startswith("L ") for line in expect)
    assert model.notes["fixed_checked"] > 0


if __name__ == "__main__":
    failed = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print("PASS", name)
            except Exception as error:  # report every failure, then fail the run
                failed += 1
                print("FAIL", name, repr(error))
    sys.exit(1 if failed else 0)
