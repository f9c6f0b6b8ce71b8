# Single upsets into the persistent counters and neuron state

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import upsetcount as U
from tkmodel import watchdog as W
from tkmodel.neural import TICK

# Name patterns of each group. Every glob must match at least one triplet, so a
# case fails until its group is built as named.
GROUPS = {
    "link_counters": [
        "*.u_link_rx*.u_crc_count",
        "*.u_link_rx*.u_sync_count",
        "*.u_link_rx*.u_seq_count",
        "*.u_link_rx*.u_loss_count",
    ],
    "coinc_period": [
        "*.u_coinc.u_cond.u_pulse_count",
        "*.u_coinc.u_cond.u_pulse_flags",
        "*.u_coinc.u_cond.u_period",
    ],
    "spike_drop": ["*.u_spike_enc.u_drop", "*.u_spike_enc.u_drop_groups", "*.u_spike_enc.u_drop_count"],
    "membranes": [
        "*.u_neuron_l1.g_core*.u_update.u_membrane",
        "*.u_neuron_l1.g_core*.u_update.u_refractory",
        "*.u_neuron_l1.u_invalid",
        "*.u_neuron_l2.g_out*.u_update.u_membrane",
        "*.u_neuron_l2.g_out*.u_update.u_refractory",
        "*.u_neuron_l2.u_invalid",
    ],
    "neuron_datapath": [
        "*.u_neuron_l1.g_core*.u_leak",
        "*.u_neuron_l1.g_core*.u_shifted",
        "*.u_neuron_l1.g_core*.u_leaked",
        "*.u_neuron_l1.g_core*.u_sum",
        "*.u_neuron_l1.g_core*.u_acc",
        "*.u_neuron_l1.g_core*.u_reset_value",
        "*.u_neuron_l1.g_core*.u_refractory_value",
        "*.u_neuron_l1.g_core*.u_threshold",
        "*.u_neuron_l2.g_out*.u_leak",
        "*.u_neuron_l2.g_out*.u_shifted",
        "*.u_neuron_l2.g_out*.u_leaked",
        "*.u_neuron_l2.g_out*.u_sum",
        "*.u_neuron_l2.g_out*.u_acc",
        "*.u_neuron_l2.g_out*.u_reset_value",
        "*.u_neuron_l2.g_out*.u_refractory_value",
    ],
}
GROUPS["neuron_datapath_l2"] = [glob for glob in GROUPS["neuron_datapath"] if ".u_neuron_l2." in glob]

HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]
ACCESS_BOUND = 64

# Tick phases of the calc and membrane update cycles
L1_PHASES = (4, 5)
L2_PHASES = (8, 9)


def _pattern(group):
    pattern = ",".join(GROUPS[group])

    # Refuse a list that the testbench would cut at its 512-character field
    if len(pattern) >= 512:
        raise SystemExit("group %s: name pattern of %d characters" % (group, len(pattern)))
    return pattern


def _start(stim, words=(), fields=(), weights=False):
    """Configuration, optional weight set, commit; returns origin and generator."""
    fields = list(fields)
    if weights:
        fields += casekit.core_thresholds(casekit.load_weight_set(stim))
    origin = casekit.setup(stim, words=words, fields=fields)
    stim.apb_bound(origin, ACCESS_BOUND)
    return origin, casekit.generator(stim)


def _segments(every, group):
    if isinstance(every, int):
        return [(0, every, group)]
    return [segment if len(segment) == 3 else segment + (group,) for segment in every]


def _stream(stim, group, units, start, stop, every, seed):
    """Upsets into one group, with the upset count of each of its units checked by the testbench.

    every is a spacing, or a list of segments (offset from start, spacing and
    optionally a group of their own)."""
    lead = 8 * len(units) + 64
    for k, (glob, unit) in enumerate(units):
        stim.mismatch_mark(start - lead + 8 * k, U.UPSET_COUNT + 4 * unit, 0, 16, glob)
    for k, (offset, spacing, segment_group) in enumerate(_segments(every, group)):
        stim.upset_named(start + offset, _pattern(segment_group), spacing, seed + k)
    stim.upset_named_off(stop)
    for k, (glob, unit) in enumerate(units):
        stim.mismatch_check(stop + 64 + 8 * k, U.UPSET_COUNT + 4 * unit, 0, 16, glob)


def _no_fault(stim, masks=True):
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.extra_exp += ["reg %04X 0 80000000" % (C.FAULT_STATUS + 4)]
    if masks:
        stim.extra_exp += ["reg %04X 0 FFFF003F" % C.MASKLOG_STATUS]


def _physics(gen, start, stop, spacing=300):
    count = max(1, (stop - start) // spacing)
    return casekit.mix(gen, start, count, spacing, charged_every=3, jitter=60)


def upset_link_counters(stim):
    """Link error counter upsets while frame errors and lock losses count on every link."""
    origin, gen = _start(stim)
    stop = origin + 16000
    _stream(stim, "link_counters", [("*.u_link_rx*", W.LINK)], origin + 100, stop, 5, 2701)
    last = _physics(gen, origin + 200, stop, spacing=250)

    # Bad frames on every link in turn, and two outages that drop lock
    errors = ("crc_err", "seq_err", "sync_err")
    cycle = origin + 300
    for k in range(48):
        link = k % C.N_TOWERS
        gen.track_frame(link, cycle, 0, 0, 0, 0, error=errors[k % 3])
        cycle += 290
    for link, start in ((3, origin + 5000), (10, origin + 11000)):
        stim.link_off(start, link, start + 200)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_link_counters.seed = 271


def upset_coinc_period(stim):
    """Periodic pulse counter, restart flag and period upsets, every periodic trigger on its cycle."""
    origin, gen = _start(stim)
    period = 700

    # Calibration mode from a timed commit, so that the phase is known
    write = origin + 200
    stim.timed_wr(write - 8, C.MODE, 1)
    stim.timed_wr(write - 4, C.CAL_PERIOD, period)
    stim.timed_wr(write, C.CTRL, 1)
    host = casekit.predict(stim).commits[-1]
    stim.note("host request %d, flush %d" % (host.request, host.flush))
    start = host.settle_end + 100
    stop = start + 14000
    _stream(stim, "coinc_period", [("*.u_coinc.*", W.COINC)], start, stop, 5, 2702)
    last = _physics(gen, start + 100, stop, spacing=410)

    # A second host commit mid-run, which restarts the phase under the same upsets
    write = start + 7001
    stim.timed_wr(write - 4, C.CAL_PERIOD, period + 37)
    stim.timed_wr(write, C.CTRL, 1)
    model = casekit.predict(stim)
    periodic = [ev for ev in model.events if ev.summary >> C.PERIODIC & 1 and ev.klass == C.ACCEPTED]
    stim.note("%d periodic accepts" % len(periodic))
    if len(periodic) < 15:
        raise SystemExit("upset_coinc_period: too few periodic triggers")
    for commit in [c for c in model.commits if c.host][-1:]:
        casekit.snap_edges(stim, commit)
    _no_fault(stim)
    casekit.finish(stim, max(last, stop))


upset_coinc_period.seed = 272


def upset_spike_drop(stim):
    """Drop-count pipeline upsets while a tile storm overflows the spike queue."""
    storm_tiles = (0, 16, 32)
    fields = [(C.HM_CTRL, 0, 1, 0)]
    for tile in storm_tiles:
        fields += [(C.TILE + 8 * tile, 0, 4, 1), (C.TILE + 8 * tile, 4, 6, 0)]
        fields += [(C.TILE + 8 * tile, 16, 4, 1), (C.TILE + 8 * tile, 20, 6, 0)]
    origin, gen = _start(stim, fields=fields, weights=True)
    start = origin + 200
    stop = start + 6000
    _stream(stim, "spike_drop", [("*.u_spike_enc.*", W.SPIKE)], start, stop + 200, 3, 2703)
    for tile in storm_tiles:
        gen.chatter(2 * tile, start, stop)
        gen.chatter(2 * tile + 1, start, stop)
    cycle = origin + 100
    while cycle < stop + 1500:
        gen.gamma(int(gen.rng.integers(1, 16)), cycle, energy=150.0)
        cycle += 211
    model = casekit.predict(stim)
    stim.note("%d spike hits dropped" % model.dropped)
    if model.dropped < 100:
        raise SystemExit("upset_spike_drop: the storm does not overflow the queue")
    casekit.finish(stim, cycle)


upset_spike_drop.seed = 273


def upset_membranes(stim):
    """Layer 1 and layer 2 membrane, refractory count and invalid flag upsets while events pass."""
    origin, gen = _start(stim, weights=True)
    stop = origin + 16000
    units = [("*.u_neuron_l1.*", W.L1), ("*.u_neuron_l2.*", W.L2)]
    _stream(stim, "membranes", units, origin + 100, stop, 5, 2704)
    last = _physics(gen, origin + 200, stop, spacing=97)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_membranes.seed = 274


def _flip_cycles(start, stop, every, group):
    segments = _segments(every, group)
    cycles = {}
    for k, (offset, spacing, segment_group) in enumerate(segments):
        end = start + segments[k + 1][0] if k + 1 < len(segments) else stop
        cycles.setdefault(segment_group, []).extend(range(start + offset, end, spacing))
    return cycles


def upset_neuron_datapath(stim):
    """Update datapath, accumulator and parameter copy triplets of both layers, hit at every tick phase."""
    origin, gen = _start(stim, weights=True)
    start = origin + 100
    stop = origin + 20100

    # Spacings 3 and 5 walk through every tick phase, and the two runs at
    # spacing 2 take the even phases and then the odd ones. Layer 2 holds one
    # target in seven, so the last run hits it alone.
    every = [(0, 3), (4000, 2), (8001, 2), (12000, 5), (16000, 3, "neuron_datapath_l2")]
    units = [("*.u_neuron_l1.*", W.L1), ("*.u_neuron_l2.*", W.L2)]
    _stream(stim, "neuron_datapath", units, start, stop, every, 2705)
    last = _physics(gen, origin + 200, stop, spacing=97)

    # Count the flips that meet a calc or update cycle, and the neural activity under them
    flips = _flip_cycles(start, stop, every, "neuron_datapath")
    both = [c % TICK for c in flips["neuron_datapath"]]
    second = [c % TICK for c in flips["neuron_datapath_l2"]]
    first_hits = sum(both.count(phase) for phase in L1_PHASES)
    second_hits = sum(second.count(phase) for phase in L2_PHASES)
    model = casekit.predict(stim)
    l1_ticks = [k for k in model.l1_out if start <= TICK * k < stop]
    l2_ticks = [k for k in model.nn_out if start <= TICK * k < stop]
    neural = [ev for ev in model.events if start <= ev.t0 < stop and ev.neural]
    stim.note("%d flips drawn over both layers, %d at the layer-1 calc and update phases" % (len(both), first_hits))
    stim.note("%d flips into layer 2 alone, %d at its calc and update phases" % (len(second), second_hits))
    stim.note(
        "%d ticks with layer-1 spikes, %d with output spikes, %d events with a neural vector"
        % (len(l1_ticks), len(l2_ticks), len(neural))
    )
    if len(set(both)) < TICK or len(set(second)) < TICK:
        raise SystemExit("upset_neuron_datapath: a tick phase has no flip")
    if first_hits < 400 or second_hits < 100:
        raise SystemExit("upset_neuron_datapath: too few flips in the calc and update cycles")
    if len(l2_ticks) < 30 or len(neural) < 30:
        raise SystemExit("upset_neuron_datapath: the neural path is too quiet under the upsets")
    _no_fault(stim)
    casekit.finish(stim, last)


upset_neuron_datapath.seed = 275


CASES = {
    "upset_link_counters": upset_link_counters,
    "upset_coinc_period": upset_coinc_period,
    "upset_spike_drop": upset_spike_drop,
    "upset_membranes": upset_membranes,
    "upset_neuron_datapath": upset_neuron_datapath,
}
