# Legal inputs at the edges of the time tag and glitch filter rules

from tkmodel import casekit
from tkmodel import config as C

TIME_LO = 0x011C
TIME_HI = 0x0120

# Bus cycles between the accesses of one snapshot read-back
ACCESS_GAP = 8


def _last_host(stim):
    model = casekit.predict(stim)
    return model, [c for c in model.commits if c.host][-1]


def _time_snapshot(stim, model, setup):
    """Capture the time tag in access cycle setup + 1 and read it back; returns the next free cycle."""
    tag, flywheel = model.time.at(setup + 1)
    stim.timed_wr(setup, C.CNT_SNAP, 1)
    stim.timed_rd(setup + ACCESS_GAP, TIME_LO, tag & 0xFFFFFFFF)
    stim.timed_rd(setup + 2 * ACCESS_GAP, TIME_HI, tag >> 32)
    stim.timed_rd(setup + 3 * ACCESS_GAP, C.STATUS, int(model.time.flywheel_at(setup + 3 * ACCESS_GAP + 1)) << 6, 1 << 6)
    stim.note("snapshot in %d: sec %d cyc %d flywheel %d" % (setup + 1, tag >> 27, tag & 0x7FFFFFF, flywheel))
    return setup + 4 * ACCESS_GAP


def _flywheel_start(model, after):
    """First cycle from a given one in which the time tag flywheels."""
    for start, _, _, fly, _ in model.time.segments:
        if fly and start >= after:
            return start
    raise SystemExit("the time tag does not flywheel after cycle %d" % after)


def _wrap_after(model, cycle):
    """First cycle after a given one whose cycle field reads 0."""
    for start, _, cyc, fly, _ in model.time.segments:
        if start > cycle and fly and cyc == 0:
            return start
    raise SystemExit("the time tag does not wrap after cycle %d" % cycle)


def _snapshots_around(stim, model, edge):
    """Snapshots just before a cycle, in it and after the wrap that follows it."""
    _time_snapshot(stim, model, edge - 4 * ACCESS_GAP - 2)
    cycle = _time_snapshot(stim, model, edge - 1)
    _time_snapshot(stim, model, cycle)


def nominal_lowered(stim):
    """TIME_NOMINAL lowered to 1024 below the running count, first while locked and then while flywheeling."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)

    # Lower the nominal while the locked count is near 3800
    write = 3340
    stim.timed_wr(write, C.TIME_NOMINAL, 1024)
    stim.timed_wr(write + 4, C.TIME_TOLERANCE, 255)
    stim.timed_wr(write + 8, C.CTRL, 1)
    model, first = _last_host(stim)
    start = _flywheel_start(model, first.drain)
    stim.note("first copy drain end %d, flywheel from %d, wrap in %d" % (first.drain, start, _wrap_after(model, start)))
    _snapshots_around(stim, model, start)
    last = casekit.mix(gen, first.settle_end + 64, 4, 260, charged_every=0)

    # Raise the nominal while flywheeling, so that the count passes 1024
    write = last + 300
    stim.timed_wr(write, C.TIME_NOMINAL, 30000)
    stim.timed_wr(write + 4, C.CTRL, 1)
    model, second = _last_host(stim)
    last = casekit.mix(gen, second.settle_end + 64, 4, 260, charged_every=0)

    # Lower it again below the count of the running second
    write = last + 300
    stim.timed_wr(write, C.TIME_NOMINAL, 1024)
    stim.timed_wr(write + 4, C.CTRL, 1)
    model, third = _last_host(stim)
    change = [cycle for cycle, nominal, _ in model.time_changes if nominal == 1024][-1]
    tag, _ = model.time.at(change)
    if tag & 0x7FFFFFF < 1024:
        raise SystemExit("the count %d is below the lowered nominal" % (tag & 0x7FFFFFF))
    stim.note("third copy drain end %d, nominal 1024 from %d with cycle field %d" % (third.drain, change, tag & 0x7FFFFFF))
    _snapshots_around(stim, model, change)
    last = casekit.mix(gen, third.settle_end + 64, 6, 260, charged_every=0)
    casekit.finish(stim, last)


nominal_lowered.seed = 141

# Width A 2 and B 2, holdoff 0 on both
TILE_RO_FAST = 0x00020002
TILE_RO_WIDE_A = 0x00020003
TILE_OPENER = 0x08


def width_raised_high(stim):
    """A commit raises the width of readout 0 from 2 to 3 while the line is high, which fires it twice."""
    words = [(C.TILE + 8 * t, TILE_RO_FAST) for t in range(C.N_TILES)]
    words += [(C.MERGE, 4 | 1 << 8), (C.HM_CTRL, 0), (C.HM_WINDOW, 32)]
    fields = [(C.MODE_CFG, 24, 6, 0x07 | TILE_OPENER)]
    origin = casekit.setup(stim, words=words, fields=fields)
    window = 32 * 256

    # Commit width A 3 for tile 0 with nothing in flight
    write = origin + 64
    stim.timed_wr(write, C.TILE, TILE_RO_WIDE_A)
    stim.timed_wr(write + 4, C.CTRL, 1)
    model, commit = _last_host(stim)

    # Hold readout 0 high from four cycles before its new width is in force
    high = commit.drain + 258
    stim.ro_set(high, 0, 1)
    stim.ro_set(commit.settle_end + 200, 0, 0)
    stim.note("drain end %d, readout 0 high from %d" % (commit.drain, high))

    # Pulses after the settle, 2 and 3 cycles wide on readout 0 and 2 wide on readout 1
    cycle = commit.settle_end + 400
    for k in range(6):
        stim.pulse(0, cycle, 2 + k % 2)
        stim.pulse(1, cycle + 100, 2)
        cycle += 200
    model = casekit.predict(stim)
    pulses = [p for p in model.pulses[0] if commit.drain < p < commit.settle_end]
    stim.note("readout 0 pulses in the sequence: %s" % pulses)

    # Read the counts of the window that holds every pulse, half a sweep from the visits
    stop = (cycle // window + 1) * window
    if commit.drain < stop - window:
        raise SystemExit("the commit falls in an earlier rate window")
    read = casekit.quiet_read_cycle(0, stop + 300)
    for r in (0, 1):
        stim.timed_rd(read + 8 * r, C.HM_STATUS + 4 * r, casekit.hm_status(model, r, read + 8 * r))
    casekit.finish(stim, read + 64)


width_raised_high.seed = 142


# Limits (TIME_NOMINAL, TIME_TOLERANCE) before and after the change
RAISED = ((1024, 255), (96000000, 4800))
LOWERED = ((1200, 0), (1024, 255))
WRAP = ((4096, 1021), (1024, 255))

# A host commit with the engine idle and nothing in flight has d = r + 457, and
# the time tag uses a new TIME_NOMINAL (word 7) from d + 16
NOMINAL_IN_USE = 473

# Changes in turn, each with the flywheel cycle (1 to 3) whose tag it captures
NOMINAL_RUNS = [
    (WRAP, 1), (RAISED, 1), (LOWERED, 1), (RAISED, 2), (WRAP, 2), (RAISED, 3),
    (LOWERED, 2), (LOWERED, 3), (WRAP, 3),
]


def _commit_limits(stim, request, limits):
    """Write both limits and CTRL.COMMIT so that the commit has a given request cycle."""
    stim.timed_wr(request - 9, C.TIME_NOMINAL, limits[0])
    stim.timed_wr(request - 5, C.TIME_TOLERANCE, limits[1])
    stim.timed_wr(request - 1, C.CTRL, 1)


def _in_use(model, nominal, after):
    """First cycle after a given one from which the time tag uses a nominal."""
    for cycle, value, _ in model.time_changes:
        if value == nominal and cycle > after:
            return cycle
    raise SystemExit("TIME_NOMINAL %d is never used after cycle %d" % (nominal, after))


def _first_wrap(model, decision):
    """Cycle of the first wrap after a flywheel start, or None."""
    for start, _, cyc, fly, _ in model.time.segments:
        if fly and cyc == 0 and start > decision + 1:
            return start
    return None


def nominal_at_flywheel_start(stim):
    """TIME_NOMINAL raised, lowered, and lowered to a wrap at x + 3, each used from x + 1 after the flywheel start in x."""
    limits = NOMINAL_RUNS[0][0][0]
    origin = casekit.setup(stim, words=[(C.TIME_NOMINAL, limits[0]), (C.TIME_TOLERANCE, limits[1])])
    gen = casekit.generator(stim)
    model = casekit.predict(stim)
    locked = not model.time.flywheel_at(origin)
    free = origin + 64
    hold = origin
    decisions = []
    captures = []

    for (old, new), offset in NOMINAL_RUNS:
        spacing = old[0] - old[1]
        first = max(decisions[-1][0] + 8 if decisions else origin, hold - spacing)

        # Bring back the old limits before the second pulse
        if limits != old:
            _commit_limits(stim, free + 9, old)
            model = casekit.predict(stim)
            restore = [c for c in model.commits if c.host and c.request == free + 9][0]
            first = max(first, _in_use(model, old[0], free) - spacing + 8)
            free = restore.settle_end + 1

        # Re-acquire on two pulses at the shortest spacing, unless still locked from reset
        after = origin
        if decisions or not locked:
            stim.pps_pulse(first)
            stim.pps_pulse(first + spacing)
            after = first + spacing + 2
            model = casekit.predict(stim)

        # Commit the new limits so that the time tag uses them from the cycle after the decision
        decision = _flywheel_start(model, after) - 1
        request = decision + 1 - NOMINAL_IN_USE
        if request - 9 < free:
            raise SystemExit("commit at %d meets the accesses before %d" % (request, free))
        _commit_limits(stim, request, new)
        model = casekit.predict(stim)
        commit = [c for c in model.commits if c.host and c.request == request][0]
        decisions.append((decision, after, new[0]))
        stim.note(
            "limits %d %d to %d %d: request %d, drain end %d, decision in %d"
            % (old[0], old[1], new[0], new[1], request, commit.drain, decision)
        )

        # Capture the tag in one of the first three flywheel cycles, after the settle and around a later wrap
        captures += [decision + offset - 1, commit.settle_end + 8]
        cycle = commit.settle_end + 8 + 4 * ACCESS_GAP
        wrap = _first_wrap(model, decision)
        if wrap is not None and decision + 3 < wrap < decision + 1100:
            captures += [wrap - 2, max(wrap - 1 + 4 * ACCESS_GAP, cycle)]
            cycle = captures[-1] + 4 * ACCESS_GAP
        hold = captures[-1] + 8

        # Decide one gamma on the flywheeling tag after the settle
        last = casekit.mix(gen, commit.settle_end + 64, 1, 260, charged_every=0)
        free = max(cycle, commit.settle_end + 1)
        limits = new
    casekit.finish(stim, max(free, last))

    # Check every corner on the whole case, then expect the snapshots from it
    model = casekit.predict(stim)
    for decision, after, nominal in decisions:
        start = _flywheel_start(model, after)
        change = _in_use(model, nominal, decision - NOMINAL_IN_USE)
        if (start, change) != (decision + 1, decision + 1):
            raise SystemExit(
                "flywheel start in %d and nominal %d from %d, not both in %d" % (start, nominal, change, decision + 1)
            )
    for setup in captures:
        _time_snapshot(stim, model, setup)


nominal_at_flywheel_start.seed = 143


# The time tag uses TIME_NOMINAL (word 7) from d + 16 and TIME_TOLERANCE (word 8)
# from d + 17, so d + 16 pairs the new nominal with the old tolerance
MIXED_AFTER_DRAIN = 16

# The synchronizer puts the edge of a pulse that rises in cycle p in p + 2
PPS_LEAD = 2

# Commits in turn (TIME_NOMINAL, TIME_TOLERANCE, edge in the mixed cycle, edge early
# on the new limits too). N - T is 0 in the first mixed cycle and -3776 in the second
TOLERANCE_RUNS = [
    (20000, 4000, False, False),
    (4000, 100, True, True),
    (96000000, 4800, False, False),
    (1024, 255, True, False),
]


def _commit_limits_at(stim, write, nominal, tolerance):
    """Write both limits and CTRL.COMMIT from a given cycle on."""
    stim.timed_wr(write, C.TIME_NOMINAL, nominal)
    stim.timed_wr(write + 4, C.TIME_TOLERANCE, tolerance)
    stim.timed_wr(write + 8, C.CTRL, 1)
    return _last_host(stim)


def _check_mixed_edge(model, drain, old, new, early_on_new):
    """Stop unless the edge falls in d + 16 with the new nominal and old tolerance, and restarts the second there."""
    mixed = drain + MIXED_AFTER_DRAIN
    changes = [change for change in model.time_changes if drain < change[0] <= drain + 2 * MIXED_AFTER_DRAIN]
    wanted = [(mixed, new[0], old[1]), (mixed + 1, new[0], new[1])]
    if changes != wanted:
        raise SystemExit("limit changes %s after drain end %d, not %s" % (changes, drain, wanted))
    if mixed not in model.time.edges:
        raise SystemExit("no PPS edge in the mixed cycle %d (edges %s)" % (mixed, model.time.edges))
    if any(abs(edge - mixed) < 2 * MIXED_AFTER_DRAIN for edge in model.time.edges if edge != mixed):
        raise SystemExit("another PPS edge near the mixed cycle %d" % mixed)
    if model.time.flywheel_at(mixed):
        raise SystemExit("the time tag flywheels in the mixed cycle %d" % mixed)

    # Require an edge that the old limits, and where asked the new ones, call early
    count = (model.time.at(mixed)[0] & 0x7FFFFFF) + 1
    if count >= old[0] - old[1] or (early_on_new and count >= new[0] - new[1]):
        raise SystemExit("count %d in %d does not make the edge early on the limits in force alone" % (count, mixed))
    tag, flywheel = model.time.at(mixed + 1)
    if tag & 0x7FFFFFF or flywheel:
        raise SystemExit("the edge in %d does not restart the second" % mixed)
    return mixed, count


def tolerance_above_nominal(stim):
    """A PPS edge in the cycle that uses a new TIME_NOMINAL at or below the old TIME_TOLERANCE."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    reset = stim.active.view()
    limits = (reset.time_nominal, reset.time_tolerance)
    write = origin + 64
    last = write
    corners = []

    for nominal, tolerance, edge, early_on_new in TOLERANCE_RUNS:
        model, commit = _commit_limits_at(stim, write, nominal, tolerance)
        write = commit.settle_end + 8
        if edge:
            # Place the edge in d + 16 and decide one gamma after the settle
            mixed = commit.drain + MIXED_AFTER_DRAIN
            stim.pps_pulse(mixed - PPS_LEAD)
            corners.append((commit.drain, limits, (nominal, tolerance), early_on_new))
            last = casekit.mix(gen, commit.settle_end + 64, 1, 260, charged_every=0)
            write = last + 16
        limits = (nominal, tolerance)
    casekit.finish(stim, last)

    # Check each corner on the whole case, then expect the snapshots from it
    model = casekit.predict(stim)
    for drain, old, new, early_on_new in corners:
        mixed, count = _check_mixed_edge(model, drain, old, new, early_on_new)
        stim.note(
            "limits %d %d to %d %d: drain end %d, edge in %d with count %d and N - T = %d"
            % (old[0], old[1], new[0], new[1], drain, mixed, count, new[0] - old[1])
        )
        _snapshots_around(stim, model, mixed + 1)


tolerance_above_nominal.seed = 144

CASES = {
    "nominal_lowered": nominal_lowered,
    "width_raised_high": width_raised_high,
    "nominal_at_flywheel_start": nominal_at_flywheel_start,
    "tolerance_above_nominal": tolerance_above_nominal,
}
