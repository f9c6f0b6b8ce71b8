# Stuck-high readouts with short lows

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.model import Model

HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]


def _low(stim, readout, cycle, width):
    stim.ro_set(cycle, readout, 0)
    stim.ro_set(cycle + width, readout, 1)


def stuck_short_lows(stim):
    """One-cycle lows keep a readout stuck, two-cycle lows restart its high time."""
    origin = casekit.setup(stim, words=HM_FAST)
    gen = casekit.generator(stim)
    onset = origin + 500
    stop = onset + 9000

    # Readout 60: a one-cycle low every 300 cycles, so every sweep holds one
    # Readout 131: a one-cycle low in the cycle before each of its visits
    # Readout 90: two-cycle lows every 1,500 cycles, which restart the high time
    # Readout 170: stuck, then a two-cycle low ending at a visit, then one-cycle lows
    for readout in (60, 131, 90, 170):
        gen.stuck(readout, onset)
    for cycle in range(onset + 200, stop, 300):
        _low(stim, 60, cycle, 1)
    sweep = onset // 256 + 2
    while sweep * 256 < stop:
        # The synchronized level lags the readout by two cycles
        _low(stim, 131, sweep * 256 + 131 - 1 - 2, 1)
        sweep += 1
    for cycle in range(onset + 700, stop, 1500):
        _low(stim, 90, cycle, 2)
    visit = (onset + 4000) // 256 * 256 + 170
    _low(stim, 170, visit - 1 - 2, 2)
    for cycle in range(visit + 150, stop, 290):
        _low(stim, 170, cycle, 1)

    # Physics away from the mask updates, then status and the mask log
    spans = casekit.cover_commits(stim, casekit.mask_updates(stim))
    last = casekit.mix(gen, origin + 300, 30, 400, charged_every=2, avoid=spans)
    last = max(last, stop)
    stim.end_cycle = last + 2000
    model = Model(stim).run()
    stim.end_cycle = None
    for readout in (60, 131, 90, 170):
        changes = [(visit, bit) for visit, r, bit, *_ in model.health.log if r == readout]
        stim.note("readout %d staged changes %s" % (readout, changes))
    cycle = last + 300
    stim.apb_bound(cycle - 100, 1024)
    for readout in (60, 131, 90, 170):
        read = casekit.quiet_read_cycle(readout, cycle)
        stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status(model, readout, read))
        cycle = read + 256
    cycle = casekit.read_mask_log(stim, model, cycle + 64)
    stim.end(cycle + 256)


stuck_short_lows.seed = 291

CASES = {"stuck_short_lows": stuck_short_lows}
