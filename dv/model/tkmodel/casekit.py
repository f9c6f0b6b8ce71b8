# Helpers shared by the case descriptions

from . import config as C
from .events import Generator
from .frontend import VISIT_EFFECT


def setup(stim, words=(), fields=(), nn_hold=None, commit=True, margin=0):
    """Identify the block, write configuration, commit and fix the origin."""
    stim.rd(C.ID, 0x544B5452)
    stim.rd(C.VERSION, 0x00010000)
    for addr, value in words:
        stim.wr(addr, value)
    for addr, lsb, width, value in fields:
        stim.field(addr, lsb, width, value)
    if nn_hold is not None:
        stim.wr(C.CTRL, 2 if nn_hold else 0)
    if commit and (words or fields):
        stim.commit()
    return stim.begin(margin)


def windows(window=8, acd=4, tracker=8, cal=8):
    return (C.WINDOWS, window | acd << 8 | tracker << 16 | cal << 24)


def generator(stim, seed=None):
    return Generator(stim, stim.seed if seed is None else seed)


def finish(stim, last_cycle, tail=64):
    latency = stim.active.view().latency
    stim.end(last_cycle + latency + tail)


def load_weight_set(stim):
    """Write the committed weight set over APB, with its core threshold."""
    from .weights import read

    rows, threshold = read()
    stim.load_weights(rows)
    return threshold


def core_thresholds(threshold):
    return [(C.CORE + 8 * c, 0, 16, threshold) for c in range(C.N_CORES)]


def predict(stim, tail=4096):
    """Run the model on the stimulus so far."""
    from .model import Model

    saved = stim.end_cycle
    if saved is None:
        stim.end_cycle = max([c for c, _, _ in stim.timed] + [stim.origin]) + tail
    model = Model(stim).run()
    stim.end_cycle = saved
    return model


def mask_updates(stim):
    """Run the model on the stimulus so far and return its mask update commits."""
    return predict(stim).mask_commits


def tower_at(cycle, first=0):
    """A tower whose frames start at a cycle, so that a particle there has t0 = cycle + 12."""
    return first + cycle % 8


def snap_edges(stim, commit):
    """Snapshots that capture in the first inhibit cycle and a few cycles after the settle time."""
    stim.snap(commit.inhibit - 1)
    stim.snap(commit.settle_end + 8)


def sequence_reads(stim, model, commit):
    """Read COMMIT_BUSY after the request, at the last settle cycle and after it, and COMMIT_TIME."""
    for setup in (commit.request + 2, commit.settle_end - 1, commit.settle_end + 2):
        stim.timed_rd(setup, C.STATUS, int(model.commit_busy(setup + 1)), 1)
    setup = commit.settle_end + 5
    flushes = [c.flush for c in model.commits if c.flush <= setup]
    stim.timed_rd(setup, C.COMMIT_TIME, max(flushes))


def cover_commits(stim, commits, before=32, after=1500):
    """Hold busy over each mask update, so that its unspecified timing changes no count."""
    spans = []
    for commit in commits:
        sweep_end = commit.request - 1
        start = sweep_end - before
        stop = sweep_end + after
        if spans and start <= spans[-1][1]:
            spans[-1][1] = stop
        else:
            spans.append([start, stop])
    for start, stop in spans:
        stim.set_busy(start, 1)
        stim.set_busy(stop, 0)
    return [(a - 300, b + 300) for a, b in spans]


def free(cycle, spans):
    return all(not (a <= cycle < b) for a, b in spans)


def read_mask_log(stim, model, cycle):
    """Read and pop every mask log entry from a cycle on; returns the next free cycle."""
    for visit, readout, bit, hot, dead, stuck in model.health.log[:32]:
        tag, _ = model.time.at(visit)
        head = readout | bit << 8 | hot << 9 | dead << 10 | stuck << 11 | 1 << 31
        stim.timed_rd(cycle, C.MASKLOG_HEAD, head)
        stim.timed_rd(cycle + 32, C.MASKLOG_TIME_LO, tag & 0xFFFFFFFF)
        stim.timed_rd(cycle + 64, C.MASKLOG_TIME_HI, tag >> 32)
        stim.timed_wr(cycle + 96, C.MASKLOG_POP, 0)
        cycle += 128
    stim.timed_rd(cycle, C.MASKLOG_STATUS, max(0, len(model.health.log) - 32) << 16, 0xFFFF003F)
    return cycle + 32


def hm_status(model, readout, cycle):
    return _hm_word(model, readout, cycle, model.health.status_at(readout, cycle))


def hm_status_during(model, readout, cycle):
    """HM_STATUS of a readout read with its access cycle in a given cycle."""
    return _hm_word(model, readout, cycle, model.health.status_during(readout, cycle))


def hm_status_around(model, readout, visit):
    """HM_STATUS of a readout in the last access cycle without a visit's results, and in the first with them."""
    effect = visit + VISIT_EFFECT
    return hm_status_during(model, readout, effect - 1), hm_status_during(model, readout, effect)


def _hm_word(model, readout, cycle, status):
    count, hot, dead, stuck = status
    cfg = model.cfg_at(cycle)
    auto = model.masks.auto_at(readout, cycle)
    override = cfg.override[readout]
    effective = override == C.FORCE_OFF or (override == C.AUTO and auto)
    return count | hot << 24 | dead << 25 | stuck << 26 | auto << 27 | int(effective) << 28


def quiet_read_cycle(readout, near):
    """A cycle near a given one, half a sweep away from the readout's visit."""
    return near - (near - readout) % 256 + 128


def mix(gen, start, count, spacing, charged_every=3, jitter=0, avoid=()):
    """Alternate gammas and charged particles over the towers; returns the last cycle used."""
    rng = gen.rng
    cycle = start
    for i in range(count):
        while not free(cycle, avoid) or not free(cycle + 300, avoid):
            cycle += spacing
        tower = int(rng.integers(0, C.N_TOWERS))
        if charged_every and i % charged_every == charged_every - 1:
            gen.charged(tower, cycle)
        else:
            gen.gamma(tower, cycle)
        cycle += spacing + (int(rng.integers(0, jitter)) if jitter else 0)
    return cycle


# Bus time of a timed access, for placing snapshots between them
SNAP_GAP = 12
SNAP_LIMIT = 2048
ACCESS_SPAN = 48
HM_READ_SPAN = 300
WEIGHT_SPAN = 64


def _bus_spans(stim, model):
    """Cycles in which a timed access of the case may hold the bus."""
    hosts = [c for c in model.commits + model.refusals if c.host or c.refused]
    spans = []
    for cycle, _, text in stim.timed:
        words = text.split()
        if words[0] not in ("wr", "rd", "rd_switch", "snap", "commit_time"):
            continue
        stop = cycle + ACCESS_SPAN
        if words[0] in ("wr", "rd", "rd_switch"):
            addr = int(words[1], 16)
            if C.HM_STATUS <= addr < C.HM_STATUS + 4 * C.N_RO:
                stop = cycle + HM_READ_SPAN
            elif addr == C.NN_WCMD:
                stop = cycle + WEIGHT_SPAN
            elif addr >= C.CFG_BASE:
                for commit in hosts:
                    if commit.request - 2 <= cycle <= commit.hold_end:
                        stop = max(stop, commit.hold_end + ACCESS_SPAN)
        spans.append((cycle - 2 * SNAP_GAP, stop))
    for cycle in getattr(stim, "snaps", []):
        spans.append((cycle - 2 * SNAP_GAP, cycle + ACCESS_SPAN))
    for reset in model.watchdog.resets:
        spans.append((reset.start - 64, reset.start + reset.late + 144 + 64))
    return spans


def snap_dead_runs(stim, model):
    """Snapshots that capture in the first cycle of every dead run and in the first live cycle after it."""
    if getattr(stim, "exp_override", None) is not None:
        return 0
    if not stim.exact or stim.relative_setup or any(c.relative for c in model.commits):
        return 0
    spans = _bus_spans(stim, model)
    wanted = []
    for start, stop in model.dead_runs:
        wanted += [start, stop]
    placed = []
    for capture in sorted(set(wanted)):
        cycle = capture - 1
        if cycle < stim.origin + ACCESS_SPAN or cycle + ACCESS_SPAN > stim.end_cycle:
            continue
        if placed and cycle - placed[-1] < SNAP_GAP:
            continue
        if any(a <= cycle < b for a, b in spans):
            continue
        placed.append(cycle)

    # Keep within the testbench's table of timed snapshots, dropping evenly
    room = SNAP_LIMIT - sum(1 for _, _, text in stim.timed if text == "snap")
    if len(placed) > room:
        step = len(placed) / room
        placed = [placed[int(k * step)] for k in range(room)]
    for cycle in placed:
        stim.snap(cycle)
    return len(placed)
