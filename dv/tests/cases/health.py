# Noise, health monitor and masking cases

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.model import Model

HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]


def dark_pulses(stim):
    """10 kHz dark pulses on every readout, AND merge keeps accidental tile hits rare."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    stop = origin + 20000
    last = casekit.mix(gen, origin + 200, 30, 640, charged_every=2)
    gen.dark_pulses(range(C.N_RO), 10e3, origin + 64, stop)
    casekit.finish(stim, max(last, stop))


dark_pulses.seed = 31


def _finish_health(stim, gen, readouts, last):
    commits = casekit.mask_updates(stim)
    avoid = casekit.cover_commits(stim, commits)
    last = casekit.mix(gen, stim.origin + 300, 40, 500, charged_every=2, avoid=avoid)
    stim.end_cycle = last + 2000
    model = Model(stim).run()
    cycle = last + 300
    for r in readouts:
        read = casekit.quiet_read_cycle(r, cycle)
        stim.timed_rd(read, C.HM_STATUS + 4 * r, casekit.hm_status(model, r, read))
        cycle = read + 256
    cycle = casekit.read_mask_log(stim, model, cycle + 64)
    stim.end(cycle + 256)


def hot_readout(stim):
    """A readout over HOT_ON, one exactly at it, one just below, and a FORCE_ON one that is never masked."""
    fields = [(C.TILE + 8 * 23, 12, 2, C.FORCE_ON)]
    origin = casekit.setup(stim, words=HM_FAST, fields=fields)
    gen = casekit.generator(stim)
    window = 16 * 256
    first = (origin // window + 1) * window
    plan = {40: 30, 42: 20, 44: 19, 46: 30}
    for r, count in plan.items():
        start = first + r - 256 + 200
        for k in range(count):
            stim.pulse(r, start + k * 180, 4)
    _finish_health(stim, gen, list(plan), first)


hot_readout.seed = 32


def stuck_readout(stim):
    origin = casekit.setup(stim, words=HM_FAST)
    gen = casekit.generator(stim)
    gen.stuck(60, origin + 500)
    gen.stuck(121, origin + 900)
    _finish_health(stim, gen, [60, 61, 121], origin)


stuck_readout.seed = 33


def a_dead_b_chatters(stim):
    """Readout A of tile 12 dead, B chattering: both end masked and tower 12 has an unknown veto."""
    fields = [(C.TILE + 8 * t, 12, 2, C.FORCE_ON) for t in range(C.N_TILES) if t != 12]
    fields += [(C.TILE + 8 * t, 28, 2, C.FORCE_ON) for t in range(C.N_TILES) if t != 12]
    words = HM_FAST[1:] + [(C.HM_WINDOW, 64), (C.HM_DEAD_ON, 1), (C.HM_DEAD_OFF, 1)]
    origin = casekit.setup(stim, words=words, fields=fields)
    gen = casekit.generator(stim)
    gen.chatter(25, origin + 300, origin + 12000, high=3, low=40)
    # gammas with a high deposit in tower 12 once both readouts are masked
    for k in range(4):
        gen.gamma(12, origin + 12000 + 700 * k, energy=290.0)
    _finish_health(stim, gen, [24, 25], origin)
    stim.skip_regs = ()


a_dead_b_chatters.seed = 34

CASES = {
    "dark_pulses": dark_pulses,
    "hot_readout": hot_readout,
    "stuck_readout": stuck_readout,
    "a_dead_b_chatters": a_dead_b_chatters,
}
