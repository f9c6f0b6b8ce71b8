# Long runs: upsets, acceptance under noise, random family

import importlib.util
import os

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.stim import Stim
from tkmodel.model import Model

# Cycles of the setup bound that a weight row never uses, as in upsets.py
ROW_SLACK = 96


def _upset_module():
    """The upset groups and helpers of upsets.py."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "upsets.py")
    spec = importlib.util.spec_from_file_location("tkcase_upset_groups", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# Cycles that the pattern stream spends on one hardened group before the next
SEGMENT = 5000
TIMEBASE_WRAP = 65536


def upset_run(cycles, slack=0, wrap=False):
    def build(stim):
        """An upset every 1000 cycles into triplets and weight words, and one every 1000 cycles
        half way between into the hardened groups in turn, with exact decisions."""
        upsets = _upset_module()
        threshold = casekit.load_weight_set(stim)
        origin = casekit.setup(stim, fields=casekit.core_thresholds(threshold), margin=-slack * stim.weight_rows)
        stim.apb_bound(origin, upsets.ACCESS_BOUND)
        gen = casekit.generator(stim)
        stop = origin + cycles
        stim.upset(origin + 1000, "all", 1000, 4242)
        last = casekit.mix(gen, origin + 500, cycles * 39 // 100000, 2500, charged_every=3, jitter=200)

        # Gammas a hundred cycles apart across the wrap of the 16-bit time base
        if wrap:
            cycle = TIMEBASE_WRAP - 1500
            for i in range(24):
                gen.gamma(i % 16, cycle, energy=120.0)
                cycle += 97 + int(gen.rng.integers(0, 40))

        # Take the groups in turn, each with the traffic that its registers serve
        names = ["scopes"] + list(upsets.GROUPS)
        words = sorted(stim.shadow.words.items())
        rows = upsets._weight_rows()
        cycle = origin + 1500
        k = 0
        while cycle + SEGMENT <= min(last, stop):
            name = names[k % len(names)]
            pattern = upsets.SCOPES if name == "scopes" else upsets.GROUPS[name]
            stim.upset_named(cycle, ",".join(pattern), 1000, 4343 + k)
            if name == "apb":
                for j in range(24):
                    addr, value = words[(24 * k + j) % len(words)]
                    stim.timed_rd(cycle + 100 + 40 * j, addr, value)
            elif name in ("weight_port", "sequencers"):
                for j in range(20):
                    layer, index, row = rows[(20 * k + j) % len(rows)]
                    # The weight words take upsets of their own, so a read can be a corrected one
                    upsets._read_row(stim, cycle + 100 + 40 * j, layer, index, row, status=False)
            elif name in ("cfg_copy", "cfg_check") and k < 2 * len(names):
                # Place the second flip of the segment in the copy or in the check
                stim.timed_wr(cycle + (100 if name == "cfg_copy" else 700), C.CTRL, 1)
            elif name == "link_lock":
                link = k % C.N_TOWERS
                gen.track_frame(link, cycle + 100, 0, 0, 0, 0, error=("crc_err", "seq_err", "sync_err")[k % 3])
            cycle += SEGMENT
            k += 1
        stim.upset_off(min(last, stop))
        stim.upset_named_off(min(last, stop))
        casekit.finish(stim, max(last, stop - 1000))

        # Mismatch cycles depend on which copy the testbench hits
        stim.skip_regs = (C.TMR_MISMATCH,)

        # Read the fault log empty, with no local reset and nothing dropped
        stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
        stim.extra_exp += ["reg %04X 0 80000000" % (C.FAULT_STATUS + 4)]

    return build


upset_2m = upset_run(2000000)
upset_2m.seed = 61
upset_100k = upset_run(100000, slack=ROW_SLACK, wrap=True)
upset_100k.seed = 65


def busy_upsets(stim):
    """Busy raised early and held to the end, with upsets into the control triplets."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 4, 300, charged_every=0)
    stim.set_busy(last + 100, 1)
    stim.upset(last + 150, "ctl", 300, 3131)
    last = casekit.mix(gen, last + 400, 40, 400, charged_every=3, jitter=100)
    casekit.finish(stim, last)

    # Read the fault log empty, with no local reset and nothing dropped
    fault_head = C.FAULT_STATUS + 4
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.extra_exp += ["reg %04X 0 80000000" % fault_head]
    stim.extra_exp += ["reg %04X 0 FFFF" % C.WD_RESETS]
    stim.skip_regs = (C.TMR_MISMATCH,)


busy_upsets.seed = 63

STUCK = (10, 31, 64, 77, 100, 133, 150, 181)


def _acceptance_events(stim, origin, seed, count, spacing):
    gen = casekit.generator(stim, seed)
    cycle = origin + 2000
    for k in range(count):
        gen.gamma(int(gen.rng.integers(0, 16)), cycle)
        cycle += spacing + int(gen.rng.integers(0, 200))
    return gen, cycle


def acceptance(count, spacing=1000):
    def build(stim):
        words = [(C.HM_WINDOW, 16), (C.HM_STUCK, 2048)]

        # Clean run of the same gammas for the reference accepts
        clean = Stim(stim.name + "_clean", stim.seed)
        origin = casekit.setup(clean, words=words)
        _, last = _acceptance_events(clean, origin, stim.seed, count, spacing)
        casekit.finish(clean, last)
        reference = Model(clean).run()
        accepted = [ev.decision for ev in reference.events if ev.klass == C.ACCEPTED and ev.t0 >= origin]
        print("%s: clean run accepts %d of %d gammas" % (stim.name, len(accepted), count))

        # Same gammas with stuck readouts and dark pulses
        casekit.setup(stim, words=words)
        gen, last = _acceptance_events(stim, origin, stim.seed, count, spacing)
        for r in STUCK:
            gen.stuck(r, origin + 64)
        others = [r for r in range(C.N_RO) if r not in STUCK]
        gen.dark_pulses(others, 10e3, origin + 64, last)
        casekit.finish(stim, last)

        def lines(model):
            out = ["invariant_only"]
            out += ["score_accept %d" % n for n in accepted]
            out.append("score_min 970")
            return out

        stim.exp_override = lines

    return build


acceptance_97 = acceptance(60, spacing=600)
acceptance_97.seed = 62
acceptance_1k = acceptance(1250)
acceptance_1k.seed = 64


def random_case(index):
    def build(stim):
        rng = __import__("numpy").random.default_rng(1000 + index)
        window = int(rng.integers(1, 33))
        acd, tracker, cal = (int(x) for x in rng.integers(1, 33, 3))
        latency = int(rng.integers(96, 256))
        words = [(C.LATENCY, latency), casekit.windows(window, acd, tracker, cal)]
        words.append((C.MERGE, int(rng.integers(1, 16)) | int(rng.integers(0, 2)) << 8))
        words.append((C.PRESCALE, int(rng.integers(0, 3)) | int(rng.integers(0, 3)) << 16))
        fields = [(C.TOWER + 4 * t, 0, 6, int(rng.integers(0, 49))) for t in range(C.N_TOWERS)]
        fields += [(C.TILE + 8 * t + 4, 0, 6, int(rng.integers(0, 49))) for t in range(C.N_TILES)]
        origin = casekit.setup(stim, words=words, fields=fields)
        gen = casekit.generator(stim)
        spacing = window + 2 * max(tracker, cal) + 40
        last = casekit.mix(gen, origin + 200, 60, spacing, charged_every=int(rng.integers(2, 5)), jitter=200)
        gen.dark_pulses(range(C.N_RO), 5e3, origin + 64, last)
        for k in range(4):
            start = int(rng.integers(origin + 200, last))
            stim.set_busy(start, 1)
            stim.set_busy(start + int(rng.integers(1, 400)), 0)
        casekit.finish(stim, last)

    build.seed = 100 + index
    return build


CASES = {
    "upset_2M": upset_2m,
    "upset_100k": upset_100k,
    "busy_upsets": busy_upsets,
    "acceptance_97": acceptance_97,
    "acceptance_1k": acceptance_1k,
}
for _i in range(8):
    CASES["random_%d" % _i] = random_case(_i)
