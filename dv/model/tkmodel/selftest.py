# Model self-tests

import sys
import zlib

import numpy as np

from . import config as C
from .crc import crc8, crc32_bytes, crc32_words, words_to_bytes
from .frontend import COUNT_WORD, HIGH_WORD, LAST_WORD, HealthMonitor, ecc_count_at
from .model import Model, mask_request_start
from .intervals import Lookup
from .neural import (
    LostRow,
    NeuronLayers,
    WeightMemory,
    decode_row,
    encode_row,
    nn_ecc_count_at,
    nn_invalid_at,
    row_slot,
    tick_held_by,
    weight_faults,
    write_slot,
)
from .watchdog import FaultLog, WEIGHT_ECC
from .stim import Stim
from .timetag import TimeTag

failures = []


def check(name, seen, expected):
    if seen != expected:
        failures.append("%s: expected %r, seen %r" % (name, expected, seen))
        print("  fail %s: expected %r, seen %r" % (name, expected, seen))
    else:
        print("  ok %s" % name)


def test_crc():
    print("CRC-8 and CRC-32")
    check("crc8 check string", crc8(b"123456789"), 0xF4)
    check("crc8 zero payload", crc8(bytes(6)), 0x00)
    check("crc8 single bit", crc8(bytes([0x80])), 0x89)
    rng = np.random.default_rng(5)
    for i in range(20):
        data = bytes(rng.integers(0, 256, int(rng.integers(1, 64))).tolist())
        check("crc32 random %d" % i, crc32_bytes(data), zlib.crc32(data))
    words = [0xE5100800, 1, 2, 3, 4, 5, 6]
    check("crc32 word order", crc32_words(words), zlib.crc32(words_to_bytes(words)))
    check("crc32 byte order", words_to_bytes([0x11223344])[0], 0x44)


def test_neuron():
    print("Neuron arithmetic")
    update = NeuronLayers.update

    def one(v, rc, current, leak, threshold, reset=0, refractory=2):
        nv, nrc, fire = update(np.array([v]), np.array([rc]), np.array([current]), leak, threshold, reset, refractory)
        return int(nv[0]), int(nrc[0]), bool(fire[0])

    check("leak 100 k3", one(100, 0, 0, 3, 1000), (88, 0, False))
    check("leak -100 k3 floors", one(-100, 0, 0, 3, 1000), (-87, 0, False))
    check("leak -1 k3 reaches 0", one(-1, 0, 0, 3, 1000), (0, 0, False))
    check("leak 7 k3 sticks", one(7, 0, 0, 3, 1000), (7, 0, False))
    check("leak k0 empties", one(1234, 0, 0, 0, 1000), (0, 0, False))
    check("threshold equal fires", one(0, 0, 64, 3, 64, reset=-5, refractory=3), (-5, 3, True))
    check("below threshold", one(0, 0, 63, 3, 64), (63, 0, False))
    check("saturate high", one(32767, 0, 1984, 15, 32767, reset=0), (0, 2, True))
    check("clamp high kept", one(32000, 0, 1984, 15, 0x7FFF, reset=7), (7, 2, True))
    check("clamp low", one(-32768, 0, -1984, 15, 100), (-32768, 0, False))
    check("clamp low with leak", one(-32768, 0, -10, 15, 100), (-32768, 0, False))
    check("refractory counts down", one(500, 2, 100, 3, 64, reset=9), (9, 1, False))
    check("refractory last", one(500, 1, 100, 3, 64, reset=9), (9, 0, False))
    check("negative threshold fires", one(0, 0, 0, 3, -1, reset=0, refractory=0), (0, 0, True))
    row = encode_row(200, [-32, 31, -1, 0, 1, 5, -7, 17])
    check("row round trip", decode_row(row), (200, [-32, 31, -1, 0, 1, 5, -7, 17]))
    check("row bits", row >> 8 & 0x3F, 0x20)


def test_encoder():
    print("Spike encoder")
    from .neural import encode_spikes

    never = Lookup([])
    spikes, overflow, dropped = encode_spikes([[0, 1, 2, 3, 4], [15, 31, 32], [14, 15]], never, [], 200)
    check("queue limit spikes", sorted(k for k, v in spikes.items() if 0 in v), [0, 1, 2])
    check("queue limit overflow", sorted(overflow), [0])
    check("queue limit dropped", dropped, 2)
    check("hit on the last cycle", sorted(k for k, v in spikes.items() if 1 in v), [0, 1, 2])
    check("two hits at a tick end", sorted(k for k, v in spikes.items() if 2 in v), [0, 1])
    spikes, overflow, dropped = encode_spikes([[0, 1, 2, 3]], Lookup([(8, 1 << 40)]), [], 100)
    check("held tick clears", (spikes, dropped), ({}, 1))

    # One held cycle at 5 clears the two counts before it and ignores its own hit,
    # and a hit at 6 counts again
    spikes, _, _ = encode_spikes([[0, 1, 20], [5], [6]], Lookup([(5, 6)]), [], 100)
    check("held cycle clears counts", sorted(k for k, v in spikes.items() if 0 in v), [1])
    check("hit in a held cycle ignored", sorted(k for k, v in spikes.items() if 1 in v), [])
    check("hit after a held cycle", sorted(k for k, v in spikes.items() if 2 in v), [0])

    # Three hits spike in tick 0, and a hold of cycle 31 alone clears the other two
    spikes, _, _ = encode_spikes([[0, 1, 2]], Lookup([(31, 32)]), [], 100)
    check("hold at a tick end", spikes, {0: {0}})

    # Reset and settle over cycles 20 to 39, so tick 2 is held. Its two later hits count, its
    # last cycle takes one of them without a spike, and the other spikes in tick 3.
    spikes, overflow, dropped = encode_spikes([[25, 42, 43]], never, [], 100, resets=[(20, 40)])
    check("hits after the settle", (spikes, sorted(overflow), dropped), ({3: {0}}, [], 0))


def first_event(stim):
    model = Model(stim).run()
    return [ev.t0 for ev in model.events if ev.t0 >= stim.origin]


def test_delays():
    print("Front-end delay formulas")
    for width, delay, or_mode in ((1, 0, 1), (2, 0, 0), (15, 48, 0), (7, 13, 1)):
        stim = Stim("delay")
        cfg = stim.shadow
        stim.field(C.TILE + 8 * 5, 0, 4, width)
        stim.field(C.TILE + 8 * 5, 16, 4, width)
        stim.field(C.TILE + 8 * 5 + 4, 0, 6, delay)
        stim.field(C.MERGE, 8, 1, or_mode)
        stim.field(C.MODE_CFG, 24, 6, 0x08)
        stim.commit()
        origin = stim.begin()
        m = origin + 100
        stim.pulse(10, m, width + 1)
        stim.pulse(11, m, width + 3)
        stim.end(m + 500)
        check("tile w%d d%d or%d" % (width, delay, or_mode), first_event(stim), [m + width + 5 + delay])
        del cfg
    for wa, wb in ((2, 5), (5, 2), (1, 4)):
        stim = Stim("delay")
        stim.field(C.TILE + 8 * 9, 0, 4, wa)
        stim.field(C.TILE + 8 * 9, 16, 4, wb)
        stim.field(C.MODE_CFG, 24, 6, 0x08)
        stim.commit()
        origin = stim.begin()
        m = origin + 64
        stim.pulse(18, m, 20)
        stim.pulse(19, m, 20)
        stim.end(m + 500)
        check("tile AND wA%d wB%d" % (wa, wb), first_event(stim), [m + max(wa, wb) + 5])
    for tower, delay in ((0, 0), (7, 48), (12, 5)):
        stim = Stim("delay")
        stim.field(C.TOWER + 4 * tower, 0, 6, delay)
        stim.commit()
        origin = stim.begin()
        frame = origin + 64 + (tower - origin - 64) % 8
        stim.frame(frame, tower, 0, 0x1C, 0x1C, 0, 0)
        stim.end(frame + 500)
        check("tower %d d%d" % (tower, delay), first_event(stim), [frame + 12 + delay])
    stim = Stim("glitch")
    stim.field(C.MODE_CFG, 24, 6, 0x08)
    stim.field(C.MERGE, 8, 1, 1)
    stim.commit()
    origin = stim.begin()
    m = origin + 64
    stim.pulse(20, m, 1)
    stim.pulse(20, m + 40, 2)
    stim.end(m + 500)
    check("glitch filter width 2", first_event(stim), [m + 40 + 2 + 5])


def monitor(resets=(), cond_resets=(), runs=None, stuck=2048, end=8192):
    """Health monitor on quiet readouts, with the given level runs of readout 5."""
    cfg = Stim("health").active.view()
    cfg.stuck = stuck
    all_runs = [[] for _ in range(C.N_RO)]
    pulses = [[] for _ in range(C.N_RO)]
    if runs is not None:
        all_runs[5] = runs
        pulses[5] = [runs[0][0] + 1]
    return HealthMonitor(cfg, all_runs, pulses, end, None, resets=resets, cond_resets=cond_resets)


def test_health():
    print("Health monitor rules")

    # Readout 5 is visited at 256k + 5, and a correction is counted at v + 2
    health = monitor()
    corrections = health.rate_corrections([(873, 5, LAST_WORD, True)])
    check("rate word counted at write-back", corrections, [1031])
    check("rate count before v + 4", ecc_count_at(corrections, 1032), 0)
    check("rate count from v + 4", ecc_count_at(corrections, 1033), 1)
    check("rate pad bit not counted", health.rate_corrections([(873, 5, LAST_WORD, False)]), [])
    check("rate word at first visits ignored", health.rate_corrections([(1, 200, HIGH_WORD, True)]), [])

    # A local reset over the visit at 1029 (cycles 1019 to 1034) moves the count to the visit at 1285
    health = monitor(resets=[1019])
    check("lost visit, high-time word", health.rate_corrections([(873, 5, HIGH_WORD, True)]), [1287])
    check("lost visit, count word", health.rate_corrections([(873, 5, COUNT_WORD, True)]), [1287])

    # A local reset at 1100 whose first visit of readout 5 is at 1285, which restarts the
    # count and still counts the corrected word, read from access cycle 1289 on
    health = monitor(resets=[1100])
    corrections = health.rate_corrections([(1200, 5, COUNT_WORD, True)])
    check("count word after local reset", corrections, [1287])
    check("count word after local reset, access 1288", ecc_count_at(corrections, 1288), 0)
    check("count word after local reset, access 1289", ecc_count_at(corrections, 1289), 1)
    both = health.rate_corrections([(1200, 5, COUNT_WORD, True), (1210, 5, LAST_WORD, True)])
    check("count and last word after local reset", both, [1287, 1287])
    check("count pad bit after local reset", health.rate_corrections([(1200, 5, COUNT_WORD, False)]), [])
    check("last word after local reset", health.rate_corrections([(1200, 5, LAST_WORD, True)]), [1287])
    check("count word a sweep later", health.rate_corrections([(1456, 5, COUNT_WORD, True)]), [1543])
    health = monitor(resets=[200])
    check("local reset before 259", health.rate_corrections([(230, 5, LAST_WORD, True)]), [])

    # Local resets at 258 and 259 over the visit at 261, whose next visit at 517 is a first visit
    health = monitor(resets=[258])
    check("count word, local reset at 258", health.rate_corrections([(300, 5, COUNT_WORD, True)]), [])
    health = monitor(resets=[259])
    check("count word, local reset at 259", health.rate_corrections([(300, 5, COUNT_WORD, True)]), [519])

    # Conditioner reset at 2000: s low from 2001 to 2017 gives no low cycle
    health = monitor(cond_resets=[2000])
    lows = health._low_cycles([(100, 2001), (2018, 5000)])
    check("conditioner reset lows cut", lows, [(1, 100), (5001, 1 << 62)])
    check("no conditioner reset, lows kept", monitor()._low_cycles([(100, 2001), (2018, 5000)])[1], (2002, 2018))

    # A level that stays low from 2001 gives its first low cycle at 2145
    check("first low after the settle", health._low_cycles([(100, 2001)]), [(1, 100), (2145, 1 << 62)])

    # Stuck from 100 with HM_STUCK 1024, which sets at the visit at 1285. Without the
    # rule the lows of 2002 to 2017 clear it at 2053, and it sets again at 3077.
    stuck_runs = [(100, 2001), (2018, 1 << 40)]
    health = monitor(cond_resets=[2000], runs=stuck_runs, stuck=1024)
    changes = [(visit, stuck) for visit, _, _, _, stuck in health.status_history[5]]
    check("stuck through a conditioner reset", changes, [(1285, 1)])
    health = monitor(runs=stuck_runs, stuck=1024)
    changes = [(visit, stuck) for visit, _, _, _, stuck in health.status_history[5]]
    check("stuck cleared by a plain low", changes, [(1285, 1), (2053, 0), (3077, 1)])


def test_lost_rows():
    print("Uncorrectable weight rows")
    check("layer-1 slot, word 10", row_slot(0, 40, 100), 1626)
    check("layer-2 slot, row 12", row_slot(1, 12, 100), 1648)

    # Row 40 (position 10) read for tick 100 in 1626, marked from 1630
    lost = LostRow(0, 3, 40, [1620, 1622])
    check("first lost tick", lost.first_tick, 100)
    check("marked from n + 4", lost.mark, 1630)
    check("tick before, position 10", (lost.lost(99), lost.invalid(99)), (False, False))
    check("first tick lost and invalid", (lost.lost(100), lost.invalid(100)), (True, True))
    check("NN_INVALID before n + 5", nn_invalid_at([lost], 1630), 0)
    check("NN_INVALID from n + 5", nn_invalid_at([lost], 1631), 1 << 3)
    check("count before n + 6", nn_ecc_count_at([lost], 1631), 0)
    check("count from n + 6", nn_ecc_count_at([lost], 1632), 1 << 16)
    check("WEIGHT_ECC raised at n + 5", weight_faults([lost]), [(1631, 0)])
    log = FaultLog()
    for cycle, layer in weight_faults([lost]):
        log.raise_fault(cycle + 1, 5 + layer, WEIGHT_ECC)
    check("fault entry written at n + 6", log.entries()[0], [(1632, 5, WEIGHT_ECC, 0)])

    # A rewrite starting in 2000 has its PENABLE cycle in 2001, so it takes the first
    # slot of phase 10 from 2005 on, which is 2010, read for tick 124
    lost.rewritten(2000)
    check("rewrite slot", lost.rewrite, 2010)
    check("last tick before rewrite", (lost.lost(123), lost.invalid(123)), (True, True))
    check("first tick after rewrite", (lost.lost(124), lost.invalid(124)), (False, False))
    check("NN_INVALID in the write cycle", nn_invalid_at([lost], 2010), 1 << 3)
    check("NN_INVALID from w + 1", nn_invalid_at([lost], 2011), 0)
    check("count kept after rewrite", nn_ecc_count_at([lost], 2011), 1 << 16)

    # A start in 2005 still makes the slot at 2010, four cycles after PENABLE in 2006.
    # A start in 2006 is one cycle late for it and waits for 2026, read for tick 125.
    check("rewrite started 2005", write_slot(0, 40, 2005), 2010)
    check("rewrite started 2006", write_slot(0, 40, 2006), 2026)
    lost.rewritten(2006)
    check("late rewrite, tick 124 still lost", (lost.lost(124), lost.lost(125)), (True, False))
    check("late rewrite, NN_INVALID", (nn_invalid_at([lost], 2026), nn_invalid_at([lost], 2027)), (1 << 3, 0))

    # Layer-2 row 12 has phase 0, so starts in 2011 and 2012 take the slots at 2016 and 2032
    check("layer-2 rewrite started 2011", write_slot(1, 12, 2011), 2016)
    check("layer-2 rewrite started 2012", write_slot(1, 12, 2012), 2032)

    # Layer-1 row 5 (position 1) read in 1617 and marked in 1621, before the layer-1
    # update of tick 99, so tick 99 is invalid but keeps the row
    early = LostRow(0, 4, 5, [1605, 1607])
    check("position 1 first tick", early.first_tick, 100)
    check("position 1 mark at 16k + 21", early.mark, 1621)
    check("position 1 tick before", (early.lost(99), early.invalid(99)), (False, True))
    check("position 1 two ticks before", early.invalid(98), False)
    late = LostRow(0, 4, 8, [1606, 1608])
    check("position 2 tick before", (late.lost(99), late.invalid(99)), (False, False))

    # Layer-2 rows 1 and 2 read for tick 100 in 1637 and 1638
    out1 = LostRow(1, 2, 1, [1625, 1627])
    check("layer-2 row 1 mark at 16k + 41", (out1.first_tick, out1.mark), (100, 1641))
    check("layer-2 position 1 tick before", (out1.lost(99), out1.invalid(99)), (False, True))
    out2 = LostRow(1, 2, 2, [1626, 1628])
    check("layer-2 position 2 tick before", (out2.lost(99), out2.invalid(99)), (False, False))
    check("NN_INVALID of an output neuron", nn_invalid_at([out1], 1642), 1 << 18)

    # Two rows of one core stay invalid until the second is rewritten
    first = LostRow(0, 4, 0, [1605, 1607])
    second = LostRow(0, 4, 1, [1605, 1607])
    first.rewritten(2000)
    check("core invalid until its last row", nn_invalid_at([first, second], 2100), 1 << 4)
    check("both rows counted", nn_ecc_count_at([first, second], 2100), 2 << 16)

    # Rows of one layer marked in one cycle raise one fault, the other layer its own
    other = LostRow(0, 9, 0, [1605, 1607])
    check("one fault per layer and cycle", weight_faults([first, other, out1]), [(1621, 0), (1642, 1)])
    check("corrected rows from c + 2", (nn_ecc_count_at([], 501, [500]), nn_ecc_count_at([], 502, [500])), (0, 1))

    try:
        LostRow(0, 3, 40, [1625, 1627])
        check("flip at a read refused", False, True)
    except ValueError:
        check("flip at a read refused", True, True)

    # A lost row gives nothing to the sum
    weights = WeightMemory()
    weights.write(0, 0, 0, encode_row(5, [10] + [0] * 7))
    layers = NeuronLayers(weights, C.Config().view())
    layers.tick({5}, [(0, 0, 0)])
    check("lost row, membrane", int(layers.v1[0, 0]), 0)
    layers.tick({5})
    check("row back, membrane", int(layers.v1[0, 0]), 10)


def test_hold_spans():
    print("NN_HOLD spans")

    # Cycles 176 and 177 are 16k + 16 and 16k + 17 of tick 10, which lie in the
    # layer-2 span of tick 8, the layer-1 span of tick 9 and the encoder span of tick 11
    edge = Lookup([(176, 178)])
    check("hold in 16k + 16 and 16k + 17", [k for k in range(5, 15) if tick_held_by(edge, k)], [8, 9, 11])

    # Cycle 198 is 16k + 38 of tick 10, in the layer-2 spans of ticks 9 and 10, the
    # layer-1 span of tick 11 and the encoder span of tick 12
    one = Lookup([(198, 199)])
    check("hold in 16k + 38", [k for k in range(5, 15) if tick_held_by(one, k)], [9, 10, 11, 12])
    check("hold at 16k + 57 only", [k for k in range(5, 15) if tick_held_by(Lookup([(217, 218)]), k)], [10, 11, 12, 13])

    # A CTRL write starting in c sets NN_HOLD from c + 2
    stim = Stim("hold")
    stim.commit()
    origin = stim.begin()
    start = origin + 160 - origin % 16 + 14
    stim.timed_wr(start, C.CTRL, 2)
    stim.timed_wr(start + 4, C.CTRL, 0)
    stim.end(start + 400)
    model = Model(stim).run()
    check("NN_HOLD levels around the writes", [model.held(start + d) for d in (1, 2, 5, 6)], [False, True, True, False])
    tick = (start - 14) // 16
    held = [k - tick for k in range(tick - 3, tick + 4) if model.nn_flags.get(k, 0) & 1 << 3]
    check("ticks held by 16k + 16 to 16k + 19", held, [-2, -1, 0, 1])


def test_mask_requests():
    print("Mask requests")

    # Sweep ends fall at 256k + 255, and a request raised by the one at e rises in e + 1
    def differ_at(*ends):
        return lambda e: e in ends

    always = lambda e: True
    check("idle engine takes the first rise", mask_request_start(differ_at(511, 767), 0, 0, [], 4096), (513, 512))
    check("busy engine, request still raised", mask_request_start(lambda e: e >= 511, 1500, 0, [], 4096), (1500, 512))

    # Raised at 512 and withdrawn at 768, because the masks agree at the sweep end at 767
    check("withdrawn before the engine is free", mask_request_start(differ_at(511), 1500, 0, [], 4096), (None, None))
    check("raised again at 1280", mask_request_start(differ_at(511, 1279), 1500, 0, [], 4096), (1500, 1280))
    check("withdrawn, raised after the engine is free", mask_request_start(differ_at(511, 1535), 1500, 0, [], 4096), (1537, 1536))

    # The sweep end at 1279 raises the request in 1280, which an engine free from 1281 sees
    check("raised in the last busy cycle", mask_request_start(differ_at(1279), 1281, 0, [], 4096), (1281, 1280))
    check("raised in the first free cycle", mask_request_start(differ_at(1279), 1280, 0, [], 4096), (1281, 1280))

    # A monitor reset in 1100 to 1115 clears the request, and 1279 raises it again
    check("reset clears, next sweep end raises", mask_request_start(always, 1500, 0, [1100], 4096), (1500, 1280))

    # A reset in 1400 to 1415 clears it after 1279 raised it, and 1535 raises it again
    check("reset just before the engine is free", mask_request_start(always, 1500, 0, [1400], 4096), (1537, 1536))

    # A reset over the sweep end at 1279 (1270 to 1285) sets nothing there
    check("sweep end inside a reset", mask_request_start(differ_at(1279, 1535), 1300, 0, [1270], 4096), (1537, 1536))

    # A copy in 1299 cleared the request, so only sweep ends from 1300 on count
    check("copy clears the request", mask_request_start(always, 1300, 1300, [], 4096), (1537, 1536))

    # Readout 7 high from 2916 (origin 2816) is stuck at its visit in 5127, so the sweep end at 5375
    # raises the request in 5376, while the host sequence taken at 5278 runs to 6317
    def host_over_rise(low):
        stim = Stim("mask")
        stim.field(C.HM_STUCK, 0, 24, 2048)
        stim.commit()
        origin = stim.begin()
        stim.ro_set(origin + 100, 7, 1)
        stim.timed_wr(5276, C.CTRL, 1)
        if low is not None:
            stim.ro_set(low, 7, 0)
        stim.end(8000)
        model = Model(stim).run()
        return [(c.kind, c.request, c.start) for c in model.commits]

    check("request kept to the end of the host sequence", host_over_rise(None), [("host", 5277, 5278), ("mask", 5376, 6318)])

    # Low from 5400 unsticks the readout at its visit in 5639, so the sweep end at 5887 withdraws the request
    check("request withdrawn during the host sequence", host_over_rise(5400), [("host", 5277, 5278)])


LOCKED, FLYWHEEL = False, True


def pps_pulses(rises):
    return [change for rise in rises for change in ((rise, 1), (rise + 4, 0))]


def tag_fields(time, cycles):
    fields = []
    for cycle in cycles:
        tag, fly = time.at(cycle)
        fields.append((tag >> 27, tag & 0x7FFFFFF, fly))
    return fields


def from_x(offset):
    if offset == 0:
        return "from x"
    return "from x %s %d" % ("+" if offset > 0 else "-", abs(offset))


def test_time_limits():
    print("Time tag limits at the flywheel start")

    # Rises of pps_i at 1000, 2024 and 3048 make e(n) at n = rise + 2, and each restarts the
    # second with c = 1003, then 1024 twice. The locked count then reaches c = 1280 > N + T in
    # x = 4330, where cyc(n) = n - 3051 up to x.
    pulses = pps_pulses([1000, 2024, 3048])
    x = 4330
    window = range(x - 3, x + 4)
    time = TimeTag(1024, 255, pulses, [], 20000)
    check("edges two cycles after the rise", time.edges, [1002, 2026, 3050])
    check("first edge restarts the second", tag_fields(time, [1002, 1003]), [(0, 1002, LOCKED), (1, 0, LOCKED)])
    check("no early pulse", time.early, 0)

    # Start to flywheel at x with cyc 1280 - 1024 in x + 1, and wrap after cyc 1023 in x + 768
    flywheel_row = [(3, 1276, LOCKED), (3, 1277, LOCKED), (3, 1278, LOCKED), (3, 1279, LOCKED),
                    (4, 256, FLYWHEEL), (4, 257, FLYWHEEL), (4, 258, FLYWHEEL)]
    check("N 1024 unchanged", tag_fields(time, window), flywheel_row)
    check("N 1024 unchanged, wrap", tag_fields(time, [5098, 5099, 5100]),
          [(4, 1023, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])

    # Raise N to 96000000 and T to 4800
    for start in window:
        name = "N 96000000 " + from_x(start - x)
        time = TimeTag(1024, 255, pulses, [], 96010000, [(start, 96000000, 4800)])
        if start <= x:
            # Limit 96004800 at x, so the count runs on locked up to c = 96004801 in 96007851
            check(name, tag_fields(time, window), [(3, 1276, LOCKED), (3, 1277, LOCKED), (3, 1278, LOCKED),
                                                   (3, 1279, LOCKED), (3, 1280, LOCKED), (3, 1281, LOCKED),
                                                   (3, 1282, LOCKED)])
            check(name + ", late start", tag_fields(time, [96007851, 96007852]),
                  [(3, 96004800, LOCKED), (4, 4801, FLYWHEEL)])
        else:
            # Start at x on the old limits, then cyc = 255 + j in x + j up to 95999999 in x + 95999744
            check(name, tag_fields(time, window), flywheel_row)
            check(name + ", no wrap at 1024", tag_fields(time, [5098, 5099]),
                  [(4, 1023, FLYWHEEL), (4, 1024, FLYWHEEL)])
            check(name + ", wrap", tag_fields(time, [96004074, 96004075, 96004076]),
                  [(4, 95999999, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])

    # Lower N to 300, which is below the register's range, so only the arithmetic is checked
    expected = {
        # Decision at x - 3 on 300 + 255 with c = 1277 gives cyc 977 >= 299, so the next cycle wraps
        -3: [(3, 1276, LOCKED), (4, 977, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL),
             (5, 2, FLYWHEEL), (5, 3, FLYWHEEL), (5, 4, FLYWHEEL)],
        # As from x - 3, one cycle later with c = 1278
        -2: [(3, 1276, LOCKED), (3, 1277, LOCKED), (4, 978, FLYWHEEL), (5, 0, FLYWHEEL),
             (5, 1, FLYWHEEL), (5, 2, FLYWHEEL), (5, 3, FLYWHEEL)],
        # As from x - 3, two cycles later with c = 1279
        -1: [(3, 1276, LOCKED), (3, 1277, LOCKED), (3, 1278, LOCKED), (4, 979, FLYWHEEL),
             (5, 0, FLYWHEEL), (5, 1, FLYWHEEL), (5, 2, FLYWHEEL)],
        # Decision at x on the new set with c = 1280 gives cyc 980, then the wrap
        0: [(3, 1276, LOCKED), (3, 1277, LOCKED), (3, 1278, LOCKED), (3, 1279, LOCKED),
            (4, 980, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)],
    }
    for start in window:
        name = "N 300 " + from_x(start - x)
        time = TimeTag(1024, 255, pulses, [], 20000, [(start, 300, 255)])
        if start <= x:
            check(name, tag_fields(time, window), expected[start - x])
        else:
            # Start at x with cyc 256, then count to 299 in x + 44 and wrap
            check(name, tag_fields(time, window), flywheel_row)
            check(name + ", wrap", tag_fields(time, [4374, 4375, 4376]),
                  [(4, 299, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])

    # Raise T alone to 256, so a decision at x on the new limit sees c = 1280 = N + T
    time = TimeTag(1024, 255, pulses, [], 20000, [(x, 1024, 256)])
    check("T 256 from x", tag_fields(time, window), [(3, 1276, LOCKED), (3, 1277, LOCKED), (3, 1278, LOCKED),
                                                     (3, 1279, LOCKED), (3, 1280, LOCKED), (4, 257, FLYWHEEL),
                                                     (4, 258, FLYWHEEL)])
    time = TimeTag(1024, 255, pulses, [], 20000, [(x + 1, 1024, 256)])
    check("T 256 from x + 1", tag_fields(time, window), flywheel_row)

    # N 2048 and T 511 with rises at 2045, 4093 and 6141 give cyc(n) = n - 6144 from the
    # third edge, and c = 2560 > 2559 in x = 8703. N 1024 with T 255 is the lowered set.
    pulses = pps_pulses([2045, 4093, 6141])
    x = 8703
    window = range(x - 3, x + 4)
    expected = {
        # Decision at x - 3 on 1024 + 255 with c = 2557 gives cyc 1533 >= 1023, so the next cycle wraps
        -3: [(3, 2556, LOCKED), (4, 1533, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL),
             (5, 2, FLYWHEEL), (5, 3, FLYWHEEL), (5, 4, FLYWHEEL)],
        # As from x - 3, one cycle later with c = 2558
        -2: [(3, 2556, LOCKED), (3, 2557, LOCKED), (4, 1534, FLYWHEEL), (5, 0, FLYWHEEL),
             (5, 1, FLYWHEEL), (5, 2, FLYWHEEL), (5, 3, FLYWHEEL)],
        # As from x - 3, two cycles later with c = 2559
        -1: [(3, 2556, LOCKED), (3, 2557, LOCKED), (3, 2558, LOCKED), (4, 1535, FLYWHEEL),
             (5, 0, FLYWHEEL), (5, 1, FLYWHEEL), (5, 2, FLYWHEEL)],
        # Decision at x on the new set with c = 2560 gives cyc 1536, then the wrap
        0: [(3, 2556, LOCKED), (3, 2557, LOCKED), (3, 2558, LOCKED), (3, 2559, LOCKED),
            (4, 1536, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)],
    }
    for start in window:
        name = "N 2048 to 1024 " + from_x(start - x)
        time = TimeTag(2048, 511, pulses, [], 20000, [(start, 1024, 255)])
        if start <= x:
            check(name, tag_fields(time, window), expected[start - x])
        else:
            # Decision at x on 2048 gives cyc 2560 - 2048 = 512, which counts to 1023 in x + 512
            check(name, tag_fields(time, window), [(3, 2556, LOCKED), (3, 2557, LOCKED), (3, 2558, LOCKED),
                                                   (3, 2559, LOCKED), (4, 512, FLYWHEEL), (4, 513, FLYWHEEL),
                                                   (4, 514, FLYWHEEL)])
            check(name + ", wrap", tag_fields(time, [9215, 9216, 9217]),
                  [(4, 1023, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])

    # N 2000 and T 0 with rises at 1997, 3997 and 5997 restart at c = 2000, so cyc(n) = n - 6000
    # from the third edge and c = 2001 > 2000 in x = 8000. N 1024 with T 0 is the lowered set.
    pulses = pps_pulses([1997, 3997, 5997])
    x = 8000
    window = range(x - 3, x + 4)
    expected = {
        # Decision at x - 3 on 1024 + 0 with c = 1998 gives cyc 974, which counts to 1023 in 8047
        -3: [(3, 1997, LOCKED), (4, 974, FLYWHEEL), (4, 975, FLYWHEEL), (4, 976, FLYWHEEL),
             (4, 977, FLYWHEEL), (4, 978, FLYWHEEL), (4, 979, FLYWHEEL)],
        # As from x - 3, one cycle later with c = 1999
        -2: [(3, 1997, LOCKED), (3, 1998, LOCKED), (4, 975, FLYWHEEL), (4, 976, FLYWHEEL),
             (4, 977, FLYWHEEL), (4, 978, FLYWHEEL), (4, 979, FLYWHEEL)],
        # As from x - 3, two cycles later with c = 2000
        -1: [(3, 1997, LOCKED), (3, 1998, LOCKED), (3, 1999, LOCKED), (4, 976, FLYWHEEL),
             (4, 977, FLYWHEEL), (4, 978, FLYWHEEL), (4, 979, FLYWHEEL)],
        # Decision at x on the new set with c = 2001 gives cyc 977
        0: [(3, 1997, LOCKED), (3, 1998, LOCKED), (3, 1999, LOCKED), (3, 2000, LOCKED),
            (4, 977, FLYWHEEL), (4, 978, FLYWHEEL), (4, 979, FLYWHEEL)],
    }
    for start in window:
        name = "N 2000 to 1024 " + from_x(start - x)
        time = TimeTag(2000, 0, pulses, [], 20000, [(start, 1024, 0)])
        if start <= x:
            check(name, tag_fields(time, window), expected[start - x])
            check(name + ", wrap", tag_fields(time, [8047, 8048, 8049]),
                  [(4, 1023, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])
        else:
            # Decision at x on 2000 gives cyc 2001 - 2000 = 1, which counts to 1023 in x + 1023
            check(name, tag_fields(time, window), [(3, 1997, LOCKED), (3, 1998, LOCKED), (3, 1999, LOCKED),
                                                   (3, 2000, LOCKED), (4, 1, FLYWHEEL), (4, 2, FLYWHEEL),
                                                   (4, 3, FLYWHEEL)])
            check(name + ", wrap", tag_fields(time, [9023, 9024, 9025]),
                  [(4, 1023, FLYWHEEL), (5, 0, FLYWHEEL), (5, 1, FLYWHEEL)])

def main():
    test_crc()
    test_neuron()
    test_encoder()
    test_delays()
    test_health()
    test_lost_rows()
    test_mask_requests()
    test_hold_spans()
    test_time_limits()
    if failures:
        print("FAIL model_selftest: %d checks failed" % len(failures))
        return 1
    print("PASS model_selftest")
    return 0


if __name__ == "__main__":
    sys.exit(main())
