# Short NN_HOLD spans at the edges of the unit spans

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.intervals import Lookup
from tkmodel.neural import TICK, nn_window, tick_held_by

# Cycles of the setup bound that a weight row never uses, as in upsets.py
ROW_SLACK = 96

NN_HOLD = 0x2

# Phase of the first held cycle from 16k, for a hold of four cycles. Tick k sees
# the hold in its layer-2 span alone (38 and 54), its encoder span alone (12), its
# layer-1 span alone (24), and in 16k + 16 and 16k + 17 besides its layer-1 span (16).
HOLD_PHASES = (38, 12, 24, 16, 54)
HOLD_CYCLES = 4

# A gamma placed this many cycles before 16j has its window in tick j alone
TO_TICK = 10

# Ticks with a gamma on either side of the held ones, and cycles between holds
MARGIN_TICKS = 3
SPACING = 600

# A short accept deadtime, so that gammas one tick apart are all decided
DEADTIME = 8


def _hold(stim, cycle):
    """NN_HOLD set by a CTRL write starting in cycle, cleared HOLD_CYCLES later, both with PREADY checked."""
    for start, data in ((cycle, NN_HOLD), (cycle + HOLD_CYCLES, 0)):
        stim._at(start, "wr %04X %X %d" % (C.CTRL, data, start + 2))
        stim.timed_wr_model(start, C.CTRL, data)


def _check(stim, holds):
    """Every hold meets events in a held tick and in the free ticks on both sides of it."""
    model = casekit.predict(stim)
    held = {k for k, flags in model.nn_flags.items() if flags & 1 << 3}
    covered = set()
    for ev in model.events:
        if ev.klass != C.DEAD:
            covered.update(nn_window(ev.t0, ev.window))
    counts = []
    for first in holds:
        ticks = [k for k in range(first // TICK - 5, first // TICK + 5) if k in held]
        if not ticks:
            raise SystemExit("neural_hold_edge: the hold at %d holds no tick" % first)
        low, high = ticks[0] - 1, ticks[-1] + 1
        if low not in covered or high not in covered or not covered.intersection(ticks):
            raise SystemExit("neural_hold_edge: the hold at %d lacks events at ticks %d to %d" % (first, low, high))
        counts.append(len(ticks))
    return counts


def neural_hold_edge(stim):
    """Four-cycle NN_HOLD spans placed in one unit span of a tick, with gammas in and around the held ticks."""
    threshold = casekit.load_weight_set(stim)
    fields = casekit.core_thresholds(threshold) + [(C.MODE_CFG + 4, 16, 16, DEADTIME)]
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)

    # Each phase twice, with a gamma on a random tower in every tick from a few
    # before the held ticks to a few after them
    cycle = origin + 400
    holds = []
    for phase in HOLD_PHASES * 2:
        tick = cycle // TICK
        first = TICK * tick + phase
        _hold(stim, first - 2)
        holds.append(first)
        span = Lookup([(first, first + HOLD_CYCLES)])
        held = [k for k in range(tick - 6, tick + 6) if tick_held_by(span, k)]
        for k in range(held[0] - MARGIN_TICKS, held[-1] + MARGIN_TICKS + 1):
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), TICK * k - TO_TICK, energy=150.0)
        cycle = first + SPACING

    counts = _check(stim, holds)
    stim.note("holds at %s, held ticks per hold %s" % (holds, counts))
    casekit.finish(stim, cycle)


neural_hold_edge.seed = 54

CASES = {"neural_hold_edge": neural_hold_edge}
