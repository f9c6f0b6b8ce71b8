# HM_STATUS reads that meet a window end

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.frontend import SWEEP, VISIT_EFFECT

WINDOW = 16
LAST = 191
MIDDLE = 100

# Reads at each window end after origin, as readout and PENABLE offset from its visit.
# An HM_STATUS read holds the bus while it waits for the monitor's memory, so only
# one read a window end can be placed on its offset. The mid-sweep readout takes the
# fourth, and the read of the last readout after it starts when the bus is free.
PLAN = [
    [(LAST, -1)],
    [(LAST, -3)],
    [(LAST, 0)],
    [(MIDDLE, -1), (LAST, 4)],
    [(LAST, 1)],
]

# HM_STATUS reads wait for the monitor's memory, for which no bound is given
ACCESS_BOUND = 1024


def _width_one(readout):
    return (C.TILE + 8 * (readout // 2), 16 * (readout % 2), 4, 1)


def _status_read(stim, model, readout, visit, offset):
    """A read of HM_STATUS with PENABLE at visit + offset, expected by its access cycle."""
    effect = visit + VISIT_EFFECT
    old, new = casekit.hm_status_around(model, readout, visit)
    if old & 0xFFFFFF == new & 0xFFFFFF:
        raise SystemExit("hm_status_timing: readout %d has the same count before and after visit %d" % (readout, visit))

    # Check both values over a sweep before the switch and the access bound after it
    for cycle in range(effect - SWEEP, effect + ACCESS_BOUND):
        if casekit.hm_status_during(model, readout, cycle) != (old if cycle < effect else new):
            raise SystemExit("hm_status_timing: HM_STATUS of readout %d changes in cycle %d" % (readout, cycle))

    stim.timed_rd_switch(visit + offset - 1, C.HM_STATUS + 4 * readout, effect, old, new)
    stim.note("readout %d, visit %d, PENABLE %+d: count %d before, %d after" % (readout, visit, offset, old & 0xFFFFFF, new & 0xFFFFFF))


def hm_status_timing(stim):
    """HM_STATUS reads around window-ending visits, each expected by its access cycle."""
    pulsed = (MIDDLE, LAST)
    origin = casekit.setup(stim, words=[(C.HM_WINDOW, WINDOW)], fields=[_width_one(r) for r in pulsed])
    gen = casekit.generator(stim)

    # Find the window ends, which do not depend on the pulses
    model = casekit.predict(stim, tail=(len(PLAN) + 1) * WINDOW * SWEEP)
    ends = [visit for visit, _ in model.health.window_ends[LAST] if visit >= origin + SWEEP][: len(PLAN)]
    stop = ends[-1] + 1

    # Pulse each readout every 17 cycles in one window and every 18 in the next
    for readout in pulsed:
        cycle = origin + 8 + int(gen.rng.integers(0, 17))
        while cycle < stop:
            stim.pulse(readout, cycle, 1)
            window = (cycle - readout + SWEEP) // (WINDOW * SWEEP)
            cycle += 17 + window % 2
    stim.end(stop + SWEEP)
    model = casekit.predict(stim)
    if model.mask_commits:
        raise SystemExit("hm_status_timing: a mask update was not expected")
    if [visit for visit, _ in model.health.window_ends[LAST] if visit >= origin + SWEEP][: len(PLAN)] != ends:
        raise SystemExit("hm_status_timing: the pulses moved a window end")
    counts = [count for _, count in model.health.window_ends[LAST]]
    stim.note("window counts of readout %d: %s" % (LAST, " ".join("%d" % c for c in counts)))
    stim.apb_bound(origin, ACCESS_BOUND)

    # Read near each window end, then half a sweep after it
    for visit, reads in zip(ends, PLAN):
        base = visit - LAST
        for readout, offset in reads:
            _status_read(stim, model, readout, base + readout, offset)
        for readout in pulsed:
            read = base + SWEEP + readout - SWEEP // 2
            stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status_during(model, readout, read + 1))


hm_status_timing.seed = 141

CASES = {
    "hm_status_timing": hm_status_timing,
}
