# Commit, mask update and safe load sequences, periodic and pattern triggers

from tkmodel import casekit
from tkmodel import config as C

# Cycles of the setup bound that a weight row never uses, as in upsets.py
ROW_SLACK = 96

HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]


def _only(model, kind):
    commits = [c for c in model.commits if c.kind == kind]
    if len(commits) != 1:
        raise SystemExit("expected one %s sequence, the model has %d" % (kind, len(commits)))
    return commits[0]


def _gamma_at(gen, t0, first=0):
    """A gamma whose window opens at t0 exactly."""
    frame = t0 - 12
    return gen.gamma(casekit.tower_at(frame, first), frame, energy=250.0)


def commit_drain(stim):
    """Host commit with one event in flight, one opening the cycle before the inhibit, and hits during the drain."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 6, 400, charged_every=0)

    # Burst mode and a shorter latency in the shadow set
    write = last + 200
    stim.timed_wr(write - 12, C.MODE, 3)
    stim.timed_wr(write - 8, C.LATENCY, 150)
    stim.timed_wr(write - 4, C.PRESCALE + 96, 1 << 16)
    gen.gamma(2, write - 60, energy=250.0)
    stim.timed_wr(write, C.CTRL, 1)
    commit = _only(casekit.predict(stim), "host")

    # One event opens in the last cycle before the inhibit and holds the drain
    _gamma_at(gen, commit.inhibit - 1)
    commit = _only(casekit.predict(stim), "host")
    stim.note("host request %d, inhibit %d, drain end %d, flush %d" % (commit.request, commit.inhibit, commit.drain, commit.flush))

    # Hits during the drain and in the last settle cycle open nothing, the next one opens
    _gamma_at(gen, commit.inhibit + 40, 8)
    _gamma_at(gen, commit.drain - 5, 8)
    _gamma_at(gen, commit.settle_end)
    _gamma_at(gen, commit.settle_end + 1, 8)
    casekit.sequence_reads(stim, casekit.predict(stim), commit)
    casekit.snap_edges(stim, commit)
    last = casekit.mix(gen, commit.settle_end + 300, 12, 300, charged_every=3)
    casekit.finish(stim, last)


commit_drain.seed = 71


def mask_mid_physics(stim):
    """An auto-mask update during physics, with no busy cover, and a charged particle on the stuck tile."""
    origin = casekit.setup(stim, words=HM_FAST)
    gen = casekit.generator(stim)
    stuck = 60
    gen.stuck(stuck, origin + 500)
    update = casekit.mask_updates(stim)[0]
    stim.note("mask request %d, inhibit %d" % (update.request, update.inhibit))

    # Physics across the update, one event in flight at the inhibit
    tile = stuck // 2
    tower = [t for t in range(C.N_TOWERS) if stim.active.view().veto_map[tile] >> t & 1][0]
    cycle = origin + 300
    while cycle < update.request + 3000:
        if abs(cycle - update.inhibit) > 60:
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), cycle)
        cycle += 150
    _gamma_at(gen, update.inhibit - 3)
    gen.charged(tower, update.request - 900, tile_index=tile)
    gen.charged(tower, update.request + 2200, tile_index=tile)
    model = casekit.predict(stim)
    update = [c for c in model.commits if c.mask][0]
    stim.note("drain end %d, flush %d" % (update.drain, update.flush))
    casekit.snap_edges(stim, update)
    last = cycle + 400
    casekit.finish(stim, last)


mask_mid_physics.seed = 72


def commit_and_mask(lead):
    """A host commit whose request cycle is lead cycles before the cycle in which the mask request rises."""

    def build(stim):
        origin = casekit.setup(stim, words=HM_FAST)
        gen = casekit.generator(stim)
        gen.stuck(121, origin + 900)
        update = casekit.mask_updates(stim)[0]
        request = update.request - lead

        # New latency, and the CTRL write acting in the chosen cycle
        stim.timed_wr(request - 40, C.LATENCY, 170)
        stim.timed_wr(request - 1, C.CTRL, 1)
        casekit.mix(gen, origin + 300, 12, 260, charged_every=3)
        _gamma_at(gen, request + 300)
        model = casekit.predict(stim)
        commit = _only(model, "host")
        shared = lead == 0
        if commit.mask != shared or len(model.commits) != (1 if shared else 2):
            raise SystemExit("the mask update %s the host commit" % ("did not join" if shared else "joined"))
        stim.note("host request %d, inhibit %d, drain end %d, flush %d" % (request, commit.inhibit, commit.drain, commit.flush))
        # Timed reads of the later sequence only, so that no two accesses meet on the bus
        if not shared:
            stim.snap(commit.inhibit - 1)
            commit = model.commits[1]
            stim.note("mask sequence: inhibit %d, flush %d" % (commit.inhibit, commit.flush))
        casekit.sequence_reads(stim, model, commit)
        casekit.snap_edges(stim, commit)
        last = casekit.mix(gen, commit.settle_end + 300, 12, 300, charged_every=3)
        casekit.finish(stim, last)

    build.seed = 73 + lead
    return build


def safe_load(stim):
    """An active word forced in all three copies: CFG_CRC fault, safe mode and the built-in set."""
    origin = casekit.setup(stim, words=[(C.LATENCY, 150), (C.MODE, 3)])
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 8, 400, charged_every=3)

    # Engine 15 is enabled in no mode, so its forced REQUIRE word changes no decision
    force = last + 400
    stim.force_cfg(force, C.ENG + 8 * 15, 0x1)

    # Events around the CRC passes and through the safe sequence
    casekit.mix(gen, force + 100, 6, 250, charged_every=3)
    model = casekit.predict(stim)
    safe = _only(model, "safe")
    stim.note("CFG_CRC raised %d, safe request %d, drain end %d, flush %d" % (model.crc_faults[0], safe.request, safe.drain, safe.flush))
    _gamma_at(gen, safe.inhibit - 1)
    model = casekit.predict(stim)
    safe = _only(model, "safe")
    casekit.sequence_reads(stim, model, safe)
    casekit.snap_edges(stim, safe)
    stim.timed_rd(safe.drain - 2, C.STATUS, 0, 1 << 2)
    stim.timed_rd(safe.drain + 1, C.STATUS, 1 << 2, 1 << 2)

    # Log: CFG_CRC of unit CFG, then SAFE_MODE of unit 15, each written the cycle
    # after its raise and tagged with that cycle
    entries = [(model.crc_faults[0] + 1, 0x80000308), (safe.drain + 3, 0x8000050F)]
    cycle = safe.settle_end + 100
    stim.timed_rd(cycle, C.FAULT_STATUS, 2, 0xFFFF003F)
    for written, head in entries:
        tag, _ = model.time.at(written)
        stim.timed_rd(cycle + 8, C.FAULT_STATUS + 4, head, 0xC0000F0F)
        stim.timed_rd(cycle + 16, C.FAULT_STATUS + 8, tag & 0xFFFFFFFF)
        stim.timed_rd(cycle + 24, C.FAULT_STATUS + 12, tag >> 32, 0xFFFF)
        stim.timed_wr(cycle + 32, C.FAULT_STATUS + 16, 0)
        cycle += 32
    stim.timed_rd(cycle + 8, C.FAULT_STATUS, 0, 0xFFFF003F)
    stim.timed_rd(cycle + 16, C.WD_RESETS, 0, 0xFFFF)
    last = casekit.mix(gen, cycle + 200, 12, 300, charged_every=3)
    casekit.finish(stim, last)


safe_load.seed = 74


def calibration(stim):
    """Periodic and pattern triggers over host commits that restart the periodic phase."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 4, 400, charged_every=0)
    plan = [
        ("calibration, period 700", [(C.MODE, 1), (C.CAL_PERIOD, 700), (C.PATTERN_MASK, 1 << 2 | 1 << 9)], 3000),
        ("period 1000", [(C.CAL_PERIOD, 1000)], 3000),
        ("period 1, a level", [(C.CAL_PERIOD, 1)], 1500),
        ("science, no period", [(C.MODE, 0), (C.CAL_PERIOD, 0)], 2000),
    ]
    write = last + 300
    for label, words, length in plan:
        for k, (addr, value) in enumerate(words):
            stim.timed_wr(write - 4 * (len(words) - k), addr, value)
        stim.timed_wr(write, C.CTRL, 1)
        commit = casekit.predict(stim).commits[-1]
        stim.note("%s: request %d, flush %d" % (label, commit.request, commit.flush))
        casekit.snap_edges(stim, commit)
        start = commit.settle_end + 200

        # Pattern hits on towers 2 and 9, three cycles apart, then each alone
        cycle = start
        while cycle < start + length - 600:
            frame = gen.gamma(2, cycle, energy=120.0)
            gen.gamma(9, frame + 3, energy=120.0)
            gen.gamma(2 if cycle % 2 else 9, frame + 450, energy=120.0)
            cycle = frame + 1100
        write = start + length
    casekit.finish(stim, write)


calibration.seed = 75


def periodic_setup(stim):
    """Periodic triggers from the setup commit, whose flush only the testbench can read."""
    casekit.setup(stim, words=[(C.MODE, 1), (C.CAL_PERIOD, 6000)])
    stim.relative_setup = True

    # End well before the next pulse wherever the real flush falls
    casekit.finish(stim, stim.setup_flush + 3 * 6000 + 1500)


periodic_setup.seed = 76

def periodic_chatter(stim):
    """Calibration triggers on a period far above the spacing of the mask updates of a chattering readout."""
    origin = casekit.setup(stim, words=HM_FAST)
    gen = casekit.generator(stim)
    period = 6000

    # Calibration mode from a timed commit, so that the phase is known
    write = origin + 200
    stim.timed_wr(write - 8, C.MODE, 1)
    stim.timed_wr(write - 4, C.CAL_PERIOD, period)
    stim.timed_wr(write, C.CTRL, 1)
    host = casekit.predict(stim).commits[-1]
    stim.note("host request %d, flush %d" % (host.request, host.flush))

    # Readout 77 high for 3,000 cycles and low for 24, so its stuck flag sets and clears
    chatter = 77
    cycle = host.settle_end + 300
    stop = host.flush + 7 * period
    while cycle < stop:
        stim.ro_set(cycle, chatter, 1)
        stim.ro_set(cycle + 3000, chatter, 0)
        cycle += 3024
    casekit.finish(stim, stop)
    model = casekit.predict(stim)
    masks = [c for c in model.commits if c.kind == "mask"]
    spacing = max(b.request - a.request for a, b in zip(masks, masks[1:]))
    periodic = [ev for ev in model.events if ev.summary >> C.PERIODIC & 1 and ev.klass == C.ACCEPTED]
    stim.note("%d mask updates at most %d cycles apart, %d periodic accepts" % (len(masks), spacing, len(periodic)))
    if len(masks) < 10 or spacing >= period or len(periodic) < 5:
        raise SystemExit("periodic_chatter: the chatter does not outpace the period")
    for commit in masks[3:6]:
        casekit.snap_edges(stim, commit)


periodic_chatter.seed = 78


def flush_phases(stim):
    """Host commits whose flush falls on every phase of the tick, with hits in the ticks being computed at the flush."""
    threshold = casekit.load_weight_set(stim)
    origin = casekit.setup(stim, fields=casekit.core_thresholds(threshold), margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)
    cycle = origin + 200
    for phase in range(16):
        # Place the write so that the flush falls on the phase, with nothing in flight at the inhibit
        write = cycle + 600
        write += (phase - write - FLUSH_AFTER_WRITE) % 16
        stim.timed_wr(write - 8, C.LATENCY, 190 if phase % 2 else 192)
        stim.timed_wr(write - 4, C.L2_CFG0, (24 if phase % 2 else 32) & 0xFFFF)
        stim.timed_wr(write, C.CTRL, 1)
        commit = Planned(write + FLUSH_AFTER_WRITE)
        stim.note("phase %d: write %d, flush %d" % (phase, write, commit.flush))

        # Particles before the inhibit, and hits that reach the neurons in the ticks around the flush
        casekit.mix(gen, cycle, 2, 250, charged_every=2)
        for lead in (70, 45, 20):
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), commit.flush - lead, energy=200.0)
        gen.charged(int(gen.rng.integers(0, C.N_TOWERS)), commit.flush - 30)

        # Events on the tick phases after the settle time
        start = commit.settle_end + 1
        for k in range(4):
            t0 = start + 4 * phase + 97 * k
            gen.gamma(casekit.tower_at(t0 - 12), t0 - 12, energy=200.0)
        cycle = start + 500
    casekit.finish(stim, cycle)
    flushes = [c.flush % 16 for c in casekit.predict(stim).commits]
    if flushes != list(range(16)):
        raise SystemExit("flush_phases: flush phases %s" % flushes)


# A host write in cycle w requests at w + 1, and with the engine idle and nothing in flight
# the check, inhibit, drain and copy put the flush at w + 913
FLUSH_AFTER_WRITE = 913


class Planned:
    def __init__(self, flush):
        self.flush = flush
        self.settle_end = flush + 128


flush_phases.seed = 79


def _ready_wr(stim, cycle, addr, data, ready):
    stim._at(cycle, "wr %04X %X %d" % (addr, data, ready))
    stim.timed_wr_model(cycle, addr, data)


def refused_commit(stim):
    """Refused host commits: joined by a mask request, alone with COMMIT_BUSY read at its edges, and followed at once by shadow accesses and a second commit."""
    origin = casekit.setup(stim, words=HM_FAST)
    gen = casekit.generator(stim)
    gen.stuck(121, origin + 900)
    update = casekit.mask_updates(stim)[0]
    casekit.mix(gen, origin + 300, 8, 260, charged_every=3)

    # An out-of-range latency, written with the bus idle, makes every check refuse
    bad = update.request - 300
    stim.timed_rd(bad - 40, C.LATENCY, 192, 0xFF, bad - 40 + 5)
    _ready_wr(stim, bad, C.LATENCY, 50, bad + 2)

    # Refused commit whose request cycle is the mask request cycle, so the mask goes on alone
    stim.timed_wr(update.request - 1, C.CTRL, 1)
    model = casekit.predict(stim)
    joined = model.commits[0]
    if not (joined.refused and joined.mask):
        raise SystemExit("refused_commit: the mask request did not join the refused check")
    stim.note("joined: request %d, inhibit %d, flush %d" % (joined.request, joined.inhibit, joined.flush))
    casekit.sequence_reads(stim, model, joined)
    casekit.snap_edges(stim, joined)

    # Refused commits alone, with COMMIT_BUSY read in the last cycle of one and the first idle cycle of the next
    write = joined.settle_end + 600
    for k, offset in enumerate((HOST_CHECK_END, HOST_CHECK_END + 1)):
        stim.timed_wr(write, C.CTRL, 1)
        start = write + 2
        stim.timed_rd(write + 3, C.STATUS, 1, 1)
        stim.timed_rd(start + offset - 1, C.STATUS, 1 - k, 1)
        stim.timed_rd(start + offset + 8, C.STATUS, 2, 3)
        write = start + offset + 400

    # Refused commit followed at once by a held shadow write, a shadow read and a second commit
    start = write + 2
    end = start + HOST_CHECK_END
    stim.timed_wr(write, C.CTRL, 1)
    _ready_wr(stim, write + 1, C.LATENCY, 150, end + 2)
    stim.timed_rd(write + 2, C.LATENCY, 150, 0xFF, end + 8)
    stim.timed_rd(write + 3, C.STATUS, 2, 3, end + 11)
    second = end + 20
    _ready_wr(stim, second, C.CTRL, 1, second + 2)
    model = casekit.predict(stim)
    commit = model.commits[-1]
    if commit.request != second + 1 or not commit.host:
        raise SystemExit("refused_commit: the second commit is not served from its request")
    refused = model.refusals[-1]
    if refused.check_end != end or model.shadow_ready(write + 3, True) != end + 2:
        raise SystemExit("refused_commit: the model does not place the shadow hold at %d" % end)
    stim.note("last refusal: request %d, check end %d; second commit: request %d, flush %d" % (refused.request, end, commit.request, commit.flush))
    casekit.sequence_reads(stim, model, commit)
    casekit.snap_edges(stim, commit)
    last = casekit.mix(gen, commit.settle_end + 300, 10, 300, charged_every=3)
    casekit.finish(stim, last)


refused_commit.seed = 80

# A refused host sequence with the engine idle ends at s + 454
HOST_CHECK_END = 454


def hm_window_commit(stim):
    """A host commit that raises HM_WINDOW from 16 to 24 sweeps in the middle of a window."""
    origin = casekit.setup(stim, words=[(C.HM_WINDOW, 16)])
    gen = casekit.generator(stim)
    readout = 100
    sweep = 256

    # Four pulses a sweep on one readout
    cycle = origin + 100
    stop = origin + 60 * sweep
    while cycle < stop:
        stim.pulse(readout, cycle, 3)
        cycle += 64

    # The copy falls where the sweep counter is near 5, far from both window ends
    first_end = (origin // sweep // 16 + 2) * 16 - 1
    write = (first_end + 5) * sweep - FLUSH_AFTER_WRITE + 64
    stim.timed_wr(write - 4, C.HM_WINDOW, 24)
    stim.timed_wr(write, C.CTRL, 1)
    model = casekit.predict(stim)
    commit = model.commits[-1]
    stim.note("window end at sweep %d, commit flush %d (sweep %d)" % (first_end, commit.flush, commit.flush // sweep))

    # Read the last window count after each window end, half a sweep from the visit
    for end in (first_end, first_end + 16, first_end + 24, first_end + 48):
        read = casekit.quiet_read_cycle(readout, (end + 1) * sweep + 300)
        stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status(model, readout, read), 0xFFFFFF)
        read = casekit.quiet_read_cycle(readout, end * sweep - 300)
        stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status(model, readout, read), 0xFFFFFF)
    last = casekit.mix(gen, origin + 300, 10, 500, charged_every=3)
    casekit.finish(stim, max(last, (first_end + 50) * sweep))


hm_window_commit.seed = 81


def message_timing(stim):
    """Decisions a few cycles apart with no accept deadtime, so the queue fills and frees at cycles set by the message start."""
    origin = casekit.setup(
        stim,
        words=[
            (C.LATENCY, 96),
            casekit.windows(window=1, acd=1, tracker=1, cal=1),
            (C.MODE_CFG + 4, 0x0007),
        ],
    )
    cycle = origin + 64 - origin % 8
    bursts = [(12, 2), (10, 4), (8, 6), (8, 10), (6, 12), (10, 8)]
    for count, spacing in bursts:
        for k in range(count):
            frame = cycle + k * spacing
            tower = frame % 8 + (8 if (frame // 8) % 2 else 0)
            stim.frame(frame, tower, 0, 0x07, 0x07, 20, 0)
        cycle += count * spacing + 200

    # Stall the stream over one burst and release it in a chosen cycle
    stim.set_tready(cycle - 50, "stall")
    for k in range(8):
        frame = cycle + 6 * k
        stim.frame(frame, frame % 8 + (8 if (frame // 8) % 2 else 0), 0, 0x07, 0x07, 20, 0)
    stim.set_tready(cycle + 12 + 96 + 30, "ready")
    casekit.finish(stim, cycle + 400)


message_timing.seed = 77

CASES = {
    "commit_drain": commit_drain,
    "mask_mid_physics": mask_mid_physics,
    "commit_with_mask": commit_and_mask(0),
    "commit_before_mask": commit_and_mask(1),
    "safe_load": safe_load,
    "calibration": calibration,
    "periodic_setup": periodic_setup,
    "periodic_chatter": periodic_chatter,
    "flush_phases": flush_phases,
    "refused_commit": refused_commit,
    "hm_window_commit": hm_window_commit,
    "message_timing": message_timing,
}
