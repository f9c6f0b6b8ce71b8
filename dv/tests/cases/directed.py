# Directed cases on latency, windows, stretches, classes and deadtime

from tkmodel import casekit
from tkmodel import config as C


def latency_case(latency, window):
    def build(stim):
        origin = casekit.setup(stim, words=[(C.LATENCY, latency), casekit.windows(window=window)])
        gen = casekit.generator(stim)
        last = casekit.mix(gen, origin + 128, 12, 300, jitter=40)
        casekit.finish(stim, last)

    build.seed = latency * 100 + window
    return build


def min_spacing(stim):
    """W = 1, L = 255, a window every second cycle, so 128 events are in flight."""
    origin = casekit.setup(
        stim,
        words=[
            (C.LATENCY, 255),
            casekit.windows(window=1, acd=1, tracker=1, cal=1),
            (C.MODE_CFG + 4, 0x0007 | 30 << 16),
        ],
    )
    start = origin + 64 - origin % 8
    count = 0
    for period in range(80):
        for phase in (0, 2, 4, 6):
            tower = phase + (8 if period % 2 else 0)
            frame = start + 8 * period + phase
            stim.frame(frame, tower, 0, 0x07, 0x07, 20, 0)
            count += 1
    casekit.finish(stim, start + 8 * 80)


def limits(tile_delay, tower_delay, acd, tracker, cal, window):
    def build(stim):
        fields = [(C.TOWER + 4 * t, 0, 6, tower_delay) for t in range(C.N_TOWERS)]
        fields += [(C.TILE + 8 * t + 4, 0, 6, tile_delay) for t in range(C.N_TILES)]
        origin = casekit.setup(stim, words=[casekit.windows(window, acd, tracker, cal)], fields=fields)
        gen = casekit.generator(stim)
        last = casekit.mix(gen, origin + 128, 12, 250, charged_every=2, jitter=30)
        casekit.finish(stim, last)

    build.seed = tile_delay + 7 * tower_delay + acd + 3 * tracker + 5 * cal + window
    return build


def one_particle(window, stretch):
    """One particle per tower gives one decision whatever the window and stretch."""

    def build(stim):
        words = [casekit.windows(window, min(stretch, 32), stretch, stretch), (C.MODE_CFG, 16 | 128 << 8 | 1 << 16 | 0x0F << 24)]
        origin = casekit.setup(stim, words=words)
        gen = casekit.generator(stim)
        cycle = origin + 128
        for tower in range(C.N_TOWERS):
            if tower % 4 == 3:
                gen.charged(tower, cycle)
            else:
                gen.gamma(tower, cycle, energy=250.0)
            cycle += 2 * window + 2 * stretch + 64
        casekit.finish(stim, cycle)

    build.seed = 31 * window + stretch
    return build


def prescale(stim):
    origin = casekit.setup(stim, words=[(C.PRESCALE, 2 | 1 << 16)])
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 18, 300, charged_every=0)
    casekit.finish(stim, last)


prescale.seed = 4


def decision_classes(stim):
    """ACCEPTED, NO_ENGINE, PRESCALED, DEAD and POLICY_VETO each more than once."""
    # tile 5 has both readouts forced off, so tower 5 has an unknown veto
    origin = casekit.setup(
        stim,
        words=[(C.PRESCALE, 1)],
        fields=[(C.TILE + 8 * 5, 12, 2, C.FORCE_OFF), (C.TILE + 8 * 5, 28, 2, C.FORCE_OFF)],
    )
    gen = casekit.generator(stim)
    cycle = origin + 128
    for i in range(2):
        gen.gamma(1, cycle, energy=80.0)
        gen.charged(2, cycle + 400)
        gen.gamma(3, cycle + 800, energy=80.0)
        gen.charged(4, cycle + 1200, high=200)
        gen.gamma(5, cycle + 1600, energy=290.0)
        frame = gen.gamma(6, cycle + 2000, energy=80.0)
        stim.set_busy(frame + 12 + 150, 1)
        stim.set_busy(frame + 12 + 250, 0)
        cycle += 2600
    casekit.finish(stim, cycle)


decision_classes.seed = 5


def busy_long(stim):
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 4, 400)
    stim.set_busy(last + 50, 1)
    last = casekit.mix(gen, last + 200, 12, 500)
    stim.set_busy(last + 100, 0)
    last = casekit.mix(gen, last + 400, 4, 400)
    casekit.finish(stim, last)


busy_long.seed = 6


def backpressure(stim):
    """Random TREADY with room in the queue, then TREADY held low until the queue is full."""
    origin = casekit.setup(stim, words=[(C.MODE_CFG + 4, 0x0007 | 20 << 16)])
    gen = casekit.generator(stim)
    stim.set_tready(origin + 16, "random", 300, 77)
    last = casekit.mix(gen, origin + 128, 10, 700, charged_every=0, jitter=50)
    stim.set_tready(last, "stall")
    last = casekit.mix(gen, last + 100, 12, 120, charged_every=0)
    stim.set_tready(last + 600, "ready")
    last = casekit.mix(gen, last + 900, 8, 200, charged_every=0)
    casekit.finish(stim, last)


backpressure.seed = 7


def rate_50k(stim):
    """Accepts every 1920 cycles on average, all of them live."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    cycle = origin + 128
    for i in range(24):
        tower = i % 16
        gen.gamma(tower, cycle + int(gen.rng.integers(-150, 150)), energy=200.0)
        cycle += 1920
    casekit.finish(stim, cycle)


rate_50k.seed = 8


def high_rate_mode(stim):
    origin = casekit.setup(stim, words=[(C.MODE, 2)])
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 15, 450)
    casekit.finish(stim, last)


high_rate_mode.seed = 9


def counter_wrap(stim):
    """Decisions and neural ticks across the 16-bit time base wrap, and prescale counts coming round."""
    origin = casekit.setup(stim, words=[(C.PRESCALE, 3)], margin=60000)
    gen = casekit.generator(stim)
    cycle = 65536 - 1500
    for i in range(24):
        gen.gamma(i % 16, cycle, energy=120.0)
        cycle += 97 + int(gen.rng.integers(0, 40))
    casekit.finish(stim, cycle)


counter_wrap.seed = 10


def commit_in_flight(stim):
    """A mode commit while an event is in flight; the event is decided on the old set."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 6, 400, charged_every=0)
    frame = gen.gamma(2, last + 100, energy=250.0)
    t0 = frame + 12
    # burst mode with engine 1 prescaled, requested two cycles after the window opened
    stim.timed_wr(t0 + 1, C.MODE, 3)
    stim.timed_wr(t0 + 2, C.PRESCALE + 96, 1 << 16)
    stim.timed_wr(t0 + 4, C.CTRL, 1)
    stim.set_busy(t0 + 200, 1)
    stim.set_busy(t0 + 3200, 0)
    last = casekit.mix(gen, t0 + 3500, 16, 300, charged_every=0)
    casekit.finish(stim, last)


commit_in_flight.seed = 12

CASES = {}
for _latency in (96, 192, 255):
    for _window in (1, 32):
        CASES["latency_%d_w%d" % (_latency, _window)] = latency_case(_latency, _window)
CASES["min_spacing"] = min_spacing
CASES["limits_min"] = limits(0, 0, 1, 1, 1, 1)
CASES["limits_max"] = limits(48, 48, 32, 32, 32, 32)
CASES["limits_tiles_late"] = limits(48, 0, 1, 32, 1, 8)
CASES["limits_towers_late"] = limits(0, 48, 32, 1, 32, 8)
for _window in (1, 4, 8, 32):
    for _stretch in (1, 8, 32):
        CASES["one_particle_w%d_s%d" % (_window, _stretch)] = one_particle(_window, _stretch)
CASES["prescale"] = prescale
CASES["decision_classes"] = decision_classes
CASES["busy_long"] = busy_long
CASES["backpressure"] = backpressure
CASES["rate_50k"] = rate_50k
CASES["high_rate_mode"] = high_rate_mode
CASES["counter_wrap"] = counter_wrap
CASES["commit_in_flight"] = commit_in_flight
