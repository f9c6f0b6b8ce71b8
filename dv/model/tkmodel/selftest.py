# Model self-tests

import sys
import zlib

import numpy as np

from . import config as C
from .crc import crc8, crc32_bytes, crc32_words, words_to_bytes
from .frontend import COUNT_WORD, HIGH_WORD, LAST_WORD, HealthMonitor, ecc_count_at
from .model import Model
from .neural import NeuronLayers, decode_row, encode_row
from .stim import Stim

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

    spikes, overflow, dropped = encode_spikes([[0, 1, 2, 3, 4], [15, 31, 32], [14, 15]], lambda n: False, [], 200)
    check("queue limit spikes", sorted(k for k, v in spikes.items() if 0 in v), [0, 1, 2])
    check("queue limit overflow", sorted(overflow), [0])
    check("queue limit dropped", dropped, 2)
    check("hit on the last cycle", sorted(k for k, v in spikes.items() if 1 in v), [0, 1, 2])
    check("two hits at a tick end", sorted(k for k, v in spikes.items() if 2 in v), [0, 1])
    spikes, overflow, dropped = encode_spikes([[0, 1, 2, 3]], lambda n: n >= 8, [], 100)
    check("held tick clears", (spikes, dropped), ({}, 1))

    # Reset and settle over cycles 20 to 39, so tick 2 is held. Its two later hits count, its
    # last cycle takes one of them without a spike, and the other spikes in tick 3.
    spikes, overflow, dropped = encode_spikes([[25, 42, 43]], lambda n: False, [], 100, resets=[(20, 40)])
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


def main():
    test_crc()
    test_neuron()
    test_encoder()
    test_delays()
    test_health()
    if failures:
        print("FAIL model_selftest: %d checks failed" % len(failures))
        return 1
    print("PASS model_selftest")
    return 0


if __name__ == "__main__":
    sys.exit(main())
