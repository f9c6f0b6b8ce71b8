# Local resets, stuck units, safe mode and long legal waits

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import watchdog as W
from tkmodel.model import Model
from tkmodel.neural import encode_row

TIMEOUT = 512
SAFE_TIMEOUT = 64
IRQ_EN = 0x100


def _timeouts(value, units=range(C.N_UNITS)):
    return [(C.WD_TIMEOUT + 4 * u, value) for u in units if C.WD_TIMEOUT + 4 * u in C.WORD_MASK]


def _timeout_of(stim, unit):
    return W.Watchdog._timeout(stim.active, unit)


def _physics(gen, start, stop, spacing, charged_every=3):
    """Gammas and charged particles from start to stop; returns the frames used."""
    frames = []
    cycle = start
    i = 0
    while cycle < stop:
        tower = int(gen.rng.integers(0, C.N_TOWERS))
        if charged_every and i % charged_every == charged_every - 1:
            frames.append(gen.charged(tower, cycle))
        else:
            frames.append(gen.gamma(tower, cycle))
        cycle += spacing + int(gen.rng.integers(0, 40))
        i += 1
    return frames


def _expect(stim):
    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post


def _force_reset(stim, unit, low_at):
    """Beat every cycle up to low_at - 1, then stop; returns the reset start."""
    stim.heartbeat(low_at - 16, unit, "high")
    stim.heartbeat(low_at, unit, "low")
    return low_at + _timeout_of(stim, unit)


PROBE_TILE = 5
STUCK_RO = 40
CLEARED_RO = 52


def _spike_probe(stim):
    """Weights that pass a spike of the probe tile to output neuron 0 in the same tick."""
    rows = [(0, 0, 0, encode_row(PROBE_TILE, [31] * 8)), (1, 0, 0, encode_row(0, [31] * 8))]
    stim.load_weights(rows)
    fields = [(C.CORE, 0, 16, 16), (C.L2_CFG0, 0, 16, 16), (C.CORE + 4, 8, 4, 0), (C.L2_CFG1, 8, 4, 0)]
    for lsb in (0, 16):
        fields += [(C.TILE + 8 * PROBE_TILE, lsb, 4, 1), (C.TILE + 8 * PROBE_TILE, lsb + 4, 6, 0)]
    return fields


def _spike_burst(stim, gen, stop, after):
    """Probe tile chatter that leaves pending counts at a cycle, and gammas on the ticks from a later one."""
    for readout in (2 * PROBE_TILE, 2 * PROBE_TILE + 1):
        gen.chatter(readout, stop - 100, stop - 20)
    first = -(-after // 16)
    for k in (first, first + 3):
        t0 = 16 * k + 4
        gen.gamma(casekit.tower_at(t0 - 12, 8), t0 - 12, energy=250.0)


def local_reset(unit):
    def build(stim):
        words = [(C.CTRL, IRQ_EN)] + _timeouts(TIMEOUT)

        # A long accept deadtime that the trigger reset must cut short
        if unit == W.TRIGGER:
            words.append((C.MODE_CFG + 4, 0x0007 | 400 << 16))
        fields = []
        if unit in (W.SPIKE, W.TRIGGER):
            fields = _spike_probe(stim)
        if unit == W.HEALTH:
            words.append((C.HM_STUCK, 2048))
        origin = casekit.setup(stim, words=words, fields=fields)
        gen = casekit.generator(stim)
        latency = stim.active.view().latency

        # A readout stuck high through the monitor reset, and one whose stuck flag sets and clears before it
        if unit == W.HEALTH:
            gen.stuck(STUCK_RO, origin + 100)
            stim.pulse(CLEARED_RO, origin + 100, 2800)
        _physics(gen, origin + 128, origin + 3000, 300)

        # Reset in mid-traffic, with one decision falling inside it
        low_at = origin + 3400
        start = _force_reset(stim, unit, low_at)
        if start - 400 > origin + 3000:
            _physics(gen, origin + 3000, start - 400, 300)
        gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), start + 40 - latency - 12, energy=250.0)

        # An accept whose deadtime runs into the trigger reset, and events in flight at several ages: decided in
        # the first reset cycle, inside the reset, in the last settle cycle and just after the settle
        if unit == W.TRIGGER:
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), start - 120 - latency - 12, energy=250.0)
            for decision in (start + 1, start + 70, start + W.SPAN, start + W.SPAN + 9):
                t0 = decision - latency
                gen.gamma(casekit.tower_at(t0 - 12, 8), t0 - 12, energy=250.0)

            # Probe spikes in the window of the last one, whose tick outputs arrive during the reset
            for readout in (2 * PROBE_TILE, 2 * PROBE_TILE + 1):
                gen.chatter(readout, start + W.SPAN + 9 - latency - 24, start + W.SPAN + 9 - latency - 6)

        # A gamma whose track rises just after the conditioner settles, vetoed for its unknown veto
        if unit == W.COND:
            tower = (start + W.SPAN - 10) % 8
            stim.frame(start + W.SPAN - 10, tower, 0, 0x1C, 0x1C, 200, 200)

        # A window open at the conditioner reset, and a second track rising in the first cycle of its unknown veto
        if unit == W.COND:
            first = start - 3 - 12
            stim.frame(first, first % 8, 0, 0x1C, 0x1C, 200, 200)
            second = start + 2 - 12
            stim.frame(second, second % 8 + 8, 0, 0x38, 0x38, 30, 0)

        # A window open at the link group reset, and tracks in the first frames after the settle
        if unit == W.LINK:
            first = start - 3 - 12
            stim.frame(first, first % 8, 0, 0x1C, 0x1C, 200, 200)
            settled = start + W.SPAN
            for k, frame in enumerate((settled, settled + 5, settled + 24)):
                stim.frame(frame, frame % 8 + 8 * (k % 2), 0, 0x0E, 0x0E, 200, 200)

        # Pending spikes of the probe tile before the encoder reset, which the reset must clear
        if unit == W.SPIKE:
            _spike_burst(stim, gen, origin + 3250, origin + 3250 - 16)
            _spike_burst(stim, gen, start, start + W.SPAN)

        # A calorimeter window open when the coincidence unit enters reset
        if unit == W.COINC:
            tower = (start - 16) % 8
            stim.frame(start - 16, tower, 0, 0, 0, 200, 200)

        # Windows that open while a unit without inhibit is in reset or settling
        if unit not in W.INHIBIT_UNITS:
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), start + 30, energy=250.0)
            gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), start + W.SPAN - 40, energy=250.0)

        # Traffic after the settle, and snapshots across the reset
        after = start + W.SPAN + W.FRONT_TAIL + 64
        frames = _physics(gen, after, after + 3000, 300)

        # The stuck readout keeps its flags and masks, and the log entries made before the reset are read back
        if unit == W.HEALTH:
            model = casekit.predict(stim)
            read = casekit.quiet_read_cycle(STUCK_RO, start + W.SPAN + 600)
            stim.timed_rd(read, C.HM_STATUS + 4 * STUCK_RO, casekit.hm_status(model, STUCK_RO, read), 0xFFFFFFFF)
            casekit.read_mask_log(stim, model, read + 300)
        stim.wd_snap(start - 200)
        stim.wd_snap(start + W.SPAN + 40)
        casekit.finish(stim, frames[-1] + 64)
        stim.wd_snap(stim.end_cycle - 64)
        _expect(stim)

    build.seed = 700 + unit
    return build


def stuck(unit):
    """A stuck state deposited into the unit: one WATCHDOG reset, recovery and no second reset."""

    def build(stim):
        origin = casekit.setup(stim, words=[(C.CTRL, IRQ_EN)] + _timeouts(TIMEOUT))
        gen = casekit.generator(stim)
        timeout = _timeout_of(stim, unit)
        _physics(gen, origin + 128, origin + 2500, 300)

        # Freeze the unit under a forced beat, and release the beat once the stuck state has landed
        at = origin + 3000
        free = at + W.HOOK_LANDS
        stim.heartbeat(at - 16, unit, "high")
        stim.stuck(at, unit)
        stim.heartbeat(free, unit, "free")
        start = free + timeout

        # Hold busy over the landing of a trigger hook, whose held deadtime is dead from there on
        if unit == W.TRIGGER:
            stim.set_busy(at - 32, 1)
            stim.set_busy(at + 32, 0)

        # Snapshots at both edges of a dead reset and settle time
        if unit in W.DEAD_UNITS:
            stim.snap(start - 1)
            stim.snap(start + W.SPAN - 1)

        # Later events, and time for a second timeout that must not come
        after = start + W.SPAN + W.FRONT_TAIL + 64
        frames = _physics(gen, after, after + timeout + 2 * W.SPAN + 1500, 300)
        stim.wd_snap(start + W.SPAN + 80)
        casekit.finish(stim, frames[-1] + 64)
        stim.wd_snap(stim.end_cycle - 64)
        _expect(stim)

    build.seed = 800 + unit
    return build


def cond_reset_stuck(stim):
    """A stuck readout, auto-masked, stays stuck and masked through a conditioner reset."""
    words = [(C.CTRL, IRQ_EN), (C.HM_STUCK, 2048)] + _timeouts(TIMEOUT)
    origin = casekit.setup(stim, words=words)
    gen = casekit.generator(stim)
    gen.stuck(STUCK_RO, origin + 100)
    _physics(gen, origin + 128, origin + 3000, 300)

    # Conditioner reset once the readout is masked, with the readout still high
    start = _force_reset(stim, W.COND, origin + 3400)
    model = casekit.predict(stim)
    masked = [visit for visit, readout, bit, *_ in model.health.log if readout == STUCK_RO and bit]
    if not masked or model.masks.auto_at(STUCK_RO, start) != 1:
        raise SystemExit("cond_reset_stuck: readout %d is not masked before the reset at %d" % (STUCK_RO, start))
    stim.note("readout %d staged at %d, conditioner reset at %d" % (STUCK_RO, masked[0], start))

    # Traffic after the settle
    after = start + W.SPAN + W.FRONT_TAIL + 64
    frames = _physics(gen, after, after + 3000, 300)

    # Status and mask log after the settle, when a restarted high time would have cleared stuck
    model = casekit.predict(stim)
    read = casekit.quiet_read_cycle(STUCK_RO, start + W.SPAN + 600)
    status = casekit.hm_status(model, STUCK_RO, read)
    stuck_masked = 1 << 26 | 1 << 27 | 1 << 28
    if status & stuck_masked != stuck_masked:
        raise SystemExit("cond_reset_stuck: the model unmasks readout %d (status %08X)" % (STUCK_RO, status))
    stim.timed_rd(read, C.HM_STATUS + 4 * STUCK_RO, status, 0xFFFFFFFF)
    casekit.read_mask_log(stim, model, read + 300)
    stim.wd_snap(start - 200)
    stim.wd_snap(start + W.SPAN + 40)
    casekit.finish(stim, frames[-1] + 64)
    stim.wd_snap(stim.end_cycle - 64)
    _expect(stim)


cond_reset_stuck.seed = 720


FORCE_ON_RO = 10
FORCE_OFF_RO = 21
AUTO_RO = 30


def safe_mode(stim):
    """Four spike encoder resets in one period load the built-in set, and a host commit leaves it."""
    words = [(C.CTRL, IRQ_EN), (C.LATENCY, 160), (C.HM_STUCK, 2048)]
    words += _timeouts(SAFE_TIMEOUT, [W.SPIKE])
    fields = [(C.TILE + 8 * (FORCE_ON_RO // 2), 12, 2, C.FORCE_ON), (C.TILE + 8 * (FORCE_OFF_RO // 2), 28, 2, C.FORCE_OFF)]
    origin = casekit.setup(stim, words=words, fields=fields)
    gen = casekit.generator(stim)

    # Readouts stuck high so that the auto-mask is set under the overrides
    gen.stuck(FORCE_ON_RO, origin + 64)
    gen.stuck(AUTO_RO, origin + 64)
    commits = casekit.mask_updates(stim)
    avoid = casekit.cover_commits(stim, commits)
    quiet = max([b for _, b in avoid] + [origin + 200])
    _physics(gen, origin + 200, quiet, 350, charged_every=0)
    _physics(gen, quiet, quiet + 1500, 350)

    # Four resets of the spike encoder, events in flight around them
    low_at = quiet + 1800
    stim.end_cycle = low_at
    model = Model(stim).run()
    stim.end_cycle = None
    for k, r in enumerate((FORCE_ON_RO, FORCE_OFF_RO, AUTO_RO)):
        read = casekit.quiet_read_cycle(r, low_at - 1000 + 256 * k)
        stim.timed_rd(read, C.HM_STATUS + 4 * r, casekit.hm_status(model, r, read), 3 << 27)
    starts = []
    for k in range(4):
        start = _force_reset(stim, W.SPIKE, low_at)
        starts.append(start)
        gen.gamma(int(gen.rng.integers(0, C.N_TOWERS)), start - 20, energy=250.0)
        if k == 2:
            read = casekit.quiet_read_cycle(AUTO_RO, start + W.SPAN + 150)
            stim.timed_rd(read, C.HM_STATUS + 4 * AUTO_RO, casekit.hm_status(model, AUTO_RO, read), 3 << 27)
        low_at = start + W.SPAN + 300
    last = starts[-1]

    # Hold busy over the mask updates that follow the safe load, whose health thresholds change
    # during the copy, but not over the safe sequence itself
    stim.end_cycle = last + 4000
    model = Model(stim).run()
    stim.end_cycle = None
    safe = [c for c in model.commits if c.safe][0]
    stim.set_busy(safe.settle_end - 2, 1)
    stim.set_busy(safe.settle_end + 1600, 0)
    check = last + 1700
    stim.end_cycle = check + 4000
    model = Model(stim).run()
    stim.end_cycle = None
    view = model.cfg_at(check)
    stim.timed_rd(check, C.STATUS, 1 << 2, 1 << 2)
    builtin = model.watchdog.safe_loads[0][1] if model.watchdog.safe_loads else C.Config()
    stim.timed_rd(check + 32, C.CFG_CRC, builtin.crc())
    for k, r in enumerate((FORCE_ON_RO, FORCE_OFF_RO, AUTO_RO)):
        read = casekit.quiet_read_cycle(r, check + 300 + 256 * k)
        stim.timed_rd(read, C.HM_STATUS + 4 * r, casekit.hm_status(model, r, read), 3 << 27)
    assert view.latency == 192
    stim.wd_snap(check + 64)
    frames = _physics(gen, check + 1200, check + 3500, 350)

    # Leave safe mode with a host commit of the unchanged shadow set
    leave = frames[-1] + 600
    stim.set_busy(leave - 32, 1)
    stim.timed_wr(leave, C.CTRL, IRQ_EN | 1)
    stim.set_busy(leave + 1500, 0)
    stim.timed_rd(leave + 1600, C.STATUS, 0, 1 << 2)
    stim.timed_rd(leave + 1632, C.CFG_CRC, stim.active.crc())
    frames = _physics(gen, leave + 1700, leave + 4000, 350)
    stim.wd_snap(leave + 1664)
    casekit.finish(stim, frames[-1] + 64)
    stim.wd_snap(stim.end_cycle - 64)
    _expect(stim)


safe_mode.seed = 901


def evt_out_cut(stim, first=False):
    """A reset of the event output cuts a message held by TREADY after four words."""
    origin = casekit.setup(stim, words=[(C.CTRL, IRQ_EN)] + _timeouts(TIMEOUT, [W.EVT_OUT]))
    gen = casekit.generator(stim)
    latency = stim.active.view().latency
    _physics(gen, origin + 128, origin + 2500, 300)

    # Hold the message, let three words go, and reset the output with the fourth on the port
    frame = gen.gamma(3, origin + 3000, energy=250.0)
    decision = frame + 12 + latency
    stim.set_tready(decision - 100, "stall")
    ready = decision + 40
    stim.set_tready(ready, "ready")
    stim.set_tready(ready + 3, "stall")
    start = ready + 40
    _force_reset(stim, W.EVT_OUT, start - _timeout_of(stim, W.EVT_OUT))

    # Take the held word in the first cycle after the reset, or after the settle
    stim.set_tready(start + W.RESET_CYCLES if first else start + W.SPAN + 60, "ready")

    # An event decided while the output settles is DEAD
    gen.gamma(9, start + 60 - latency - 12, energy=250.0)
    frames = _physics(gen, start + W.SPAN + 600, start + W.SPAN + 3600, 300)
    stim.wd_snap(start + W.SPAN + 200)
    casekit.finish(stim, frames[-1] + 64)
    _expect(stim)


evt_out_cut.seed = 902


def evt_out_first(stim):
    """As evt_out_cut, with TREADY raised in the first cycle after the reset."""
    evt_out_cut(stim, first=True)


evt_out_first.seed = 902


def long_waits(stim):
    """TREADY low, busy high and a silent link, each for ten watchdog timeouts, reset nothing."""
    origin = casekit.setup(stim, words=[(C.CTRL, IRQ_EN)] + _timeouts(TIMEOUT))
    gen = casekit.generator(stim)
    span = 10 * TIMEOUT
    _physics(gen, origin + 128, origin + 1500, 300)

    # Three messages held in the queue by TREADY
    cycle = origin + 2000
    stim.set_tready(cycle, "stall")
    for k in range(3):
        gen.gamma(2 + 4 * k, cycle + 200 + 300 * k, energy=250.0)
    stim.set_tready(cycle + span, "ready")

    # Busy held with events decided DEAD
    cycle += span + 1000
    stim.set_busy(cycle, 1)
    _physics(gen, cycle + 200, cycle + span - 400, 700)
    stim.set_busy(cycle + span, 0)

    # Link 7 silent while the other towers trigger
    cycle += span + 1000
    stim.link_off(cycle, 7, cycle + span)
    for k in range(6):
        gen.gamma([1, 4, 9, 12, 14, 0][k], cycle + 300 + 700 * k, energy=250.0)
    cycle += span + 600
    frames = [gen.gamma(7, cycle + 300 * k, energy=250.0) for k in range(4)]
    stim.wd_snap(cycle - 300)
    casekit.finish(stim, frames[-1] + 64)
    _expect(stim)


long_waits.seed = 903


def fault_log_full(stim):
    """Thirty-four resets with safe mode off fill the fault log and drop two faults."""
    words = [(C.CTRL, IRQ_EN), (C.WD_CTRL, 0 | 0x100000 << 8)] + _timeouts(SAFE_TIMEOUT, [W.SPIKE])
    origin = casekit.setup(stim, words=words)
    gen = casekit.generator(stim)
    _physics(gen, origin + 128, origin + 1500, 300)
    low_at = origin + 1800
    for k in range(W.FAULT_DEPTH + 2):
        start = _force_reset(stim, W.SPIKE, low_at)
        low_at = start + W.SPAN + 40
    frames = _physics(gen, low_at + 200, low_at + 2000, 300)
    stim.wd_snap(low_at + 100)
    casekit.finish(stim, frames[-1] + 64)
    _expect(stim)


fault_log_full.seed = 904


def wd_period(stim):
    """Spike encoder resets on both sides of two WD_WINDOW boundaries, the second count reaching WD_LIMIT."""
    window = 8192
    words = [(C.CTRL, IRQ_EN), (C.WD_CTRL, 2 | window << 8)] + _timeouts(SAFE_TIMEOUT, [W.SPIKE])
    origin = casekit.setup(stim, words=words)
    if origin + 1024 > window:
        raise SystemExit("wd_period: the setup commit must load WD_WINDOW before the first period ends")
    gen = casekit.generator(stim)
    _physics(gen, origin + 128, window - 900, 300)

    # One reset in the first period, one whose cycle before is the first of the second period,
    # and one whose first cycle is the first of the third, counted in the second
    starts = [window - 400, window + 1, 2 * window]
    for start in starts:
        _force_reset(stim, W.SPIKE, start - _timeout_of(stim, W.SPIKE))
    _physics(gen, window + 300, 2 * window - 500, 300)
    stim.wd_snap(2 * window - 200)
    frames = _physics(gen, 2 * window + 1200, 2 * window + 3000, 300)
    stim.wd_snap(2 * window + 1100)
    casekit.finish(stim, frames[-1] + 64)
    _expect(stim)


wd_period.seed = 905


CASES = {}
for _unit, _name in enumerate(W.UNIT_NAMES):
    CASES["local_reset_" + _name] = local_reset(_unit)
    CASES["stuck_" + _name] = stuck(_unit)
CASES["safe_mode"] = safe_mode
CASES["evt_out_cut"] = evt_out_cut
CASES["evt_out_first"] = evt_out_first
CASES["long_waits"] = long_waits
CASES["fault_log_full"] = fault_log_full
CASES["wd_period"] = wd_period
CASES["cond_reset_stuck"] = cond_reset_stuck
