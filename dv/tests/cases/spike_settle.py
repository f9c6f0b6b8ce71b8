# Spike encoder hits in the tick where its settle time ends

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import watchdog as W
from tkmodel.neural import TICK, encode_row

TIMEOUT = 512
IRQ_EN = 0x100
PROBE_TILE = 5
OVERFLOW_TILE = 9

# A readout pulse rising at m reaches the encoder as a tile hit at m + w + 3 with a glitch
# width w of 1 and no delay, two cycles ahead of its window opener
HIT_DELAY = 1 + 5 - 2

# Cycles of the settle-end tick left after the settle, where the hits are placed
AFTER_SETTLE = 12

# Ticks from the held tick to the free one, past the accept deadtime of the first gamma
LIVE_TICKS = 10


def _probe(stim):
    """Weights that pass a spike of the probe tile to output neuron 0 in the same tick."""
    rows = [(0, 0, 0, encode_row(PROBE_TILE, [31] * 8)), (1, 0, 0, encode_row(0, [31] * 8))]
    stim.load_weights(rows)
    fields = [(C.CORE, 0, 16, 16), (C.L2_CFG0, 0, 16, 16), (C.CORE + 4, 8, 4, 0), (C.L2_CFG1, 8, 4, 0)]
    for tile in (PROBE_TILE, OVERFLOW_TILE):
        for lsb in (0, 16):
            fields += [(C.TILE + 8 * tile, lsb, 4, 1), (C.TILE + 8 * tile, lsb + 4, 6, 0)]
    return fields


def _probe_hit(stim, hit):
    """Both readouts of the probe tile, so that the tile reaches the encoder at cycle hit."""
    for readout in (2 * PROBE_TILE, 2 * PROBE_TILE + 1):
        stim.pulse(readout, hit - HIT_DELAY, 2)


def _gamma_on_tick(gen, tick, phase=4):
    """A gamma whose window opens at a phase of a tick; returns its t0."""
    t0 = TICK * tick + phase
    gen.gamma(casekit.tower_at(t0 - 12, 8), t0 - 12, energy=250.0)
    return t0


def spike_settle_hit(stim):
    """One probe hit after a spike encoder settle, in the tick that the settle ends in. The
    tick is held, so it sends nothing, and its last cycle takes the pending hit. No later tick
    spikes for it, while a hit in a later free tick spikes as usual. Five hits of another tile
    in the same held tick drop two, so the held tick carries SPIKE_OVERFLOW."""
    words = [(C.CTRL, IRQ_EN)] + [(C.WD_TIMEOUT + 4 * u, TIMEOUT) for u in range(C.N_UNITS) if C.WD_TIMEOUT + 4 * u in C.WORD_MASK]
    origin = casekit.setup(stim, words=words, fields=_probe(stim))
    gen = casekit.generator(stim)
    casekit.mix(gen, origin + 128, 6, 300, charged_every=3, jitter=40)

    # Stop the encoder beat so that its settle ends AFTER_SETTLE cycles before a tick end
    low_at = origin + 3000
    start = low_at + W.Watchdog._timeout(stim.active, W.SPIKE)
    free = start + W.SPAN
    shift = (TICK - AFTER_SETTLE - free % TICK) % TICK
    low_at += shift
    start += shift
    free += shift
    stim.heartbeat(low_at - 16, W.SPIKE, "high")
    stim.heartbeat(low_at, W.SPIKE, "low")
    held_tick = (free - 1) // TICK
    if free // TICK != held_tick or free % TICK != TICK - AFTER_SETTLE:
        raise SystemExit("spike_settle_hit: the settle does not end inside a tick")

    # The hits in the held tick and a gamma whose window covers it and the next tick, then a
    # hit and a gamma in a free tick
    _probe_hit(stim, free + 1)
    held_t0 = _gamma_on_tick(gen, held_tick, phase=12)
    for readout in (2 * OVERFLOW_TILE, 2 * OVERFLOW_TILE + 1):
        gen.chatter(readout, free + 1 - HIT_DELAY, free + 11 - HIT_DELAY)
    _probe_hit(stim, TICK * (held_tick + LIVE_TICKS) + 2)
    live_t0 = _gamma_on_tick(gen, held_tick + LIVE_TICKS)

    model = casekit.predict(stim)
    probe_ticks = sorted(k for k, inputs in model.spikes.items() if PROBE_TILE in inputs and k >= held_tick)
    if probe_ticks != [held_tick + LIVE_TICKS]:
        raise SystemExit("spike_settle_hit: probe spikes in ticks %s, only %d expected" % (probe_ticks, held_tick + LIVE_TICKS))
    neural = {ev.t0: ev.neural for ev in model.events}
    if neural.get(held_t0) != 0 or not neural.get(live_t0, 0) & 1:
        raise SystemExit("spike_settle_hit: the gammas do not see the probe ticks as planned")
    if sorted(model.overflow_ticks) != [held_tick] or model.dropped != 2:
        raise SystemExit("spike_settle_hit: overflow in ticks %s with %d drops" % (sorted(model.overflow_ticks), model.dropped))
    summary = {ev.t0: ev.summary for ev in model.events}
    if not summary.get(held_t0, 0) >> C.SPIKE_OVF & 1:
        raise SystemExit("spike_settle_hit: the gamma over the held tick does not see its overflow")
    accepted = {ev.t0 for ev in model.events if ev.klass == C.ACCEPTED}
    if held_t0 not in accepted or live_t0 not in accepted:
        raise SystemExit("spike_settle_hit: a probe gamma is not accepted")
    stim.note("reset at %d, settle ends at %d in tick %d, gammas at %d and %d" % (start, free - 1, held_tick, held_t0, live_t0))

    last = casekit.mix(gen, live_t0 + 600, 6, 300, charged_every=3, jitter=40)
    stim.wd_snap(start - 200)
    stim.wd_snap(free + 40)
    casekit.finish(stim, last)

    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post


spike_settle_hit.seed = 293


CASES = {
    "spike_settle_hit": spike_settle_hit,
}
