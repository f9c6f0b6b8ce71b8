# Block-level transaction model

from bisect import bisect_left, bisect_right

from . import config as C
from .config import Config
from .crc import crc32_words
from .frontend import RESET_LENGTH as HEALTH_RESET_LENGTH
from .frontend import SWEEP
from .frontend import (
    HealthMonitor,
    MaskTimeline,
    effective_mask_fn,
    glitch_pulses,
    level_runs,
    merge_tile,
    tile_unavailable,
)
from .intervals import Lookup, clip, intersect, merge, shift, stretch, union
from .links import LinkReceiver
from .neural import TICK, NeuronLayers, encode_spikes, nn_window, tick_held_by, weight_faults
from .timetag import TimeTag
from .watchdog import CFG as CFG_UNIT
from .watchdog import COND as COND_UNIT
from .watchdog import L1 as L1_UNIT
from .watchdog import L2 as L2_UNIT
from .watchdog import LINK as LINK_UNIT
from .watchdog import RESET_CYCLES as RESET_SPAN
from .watchdog import SPAN as LOCAL_SPAN
from .watchdog import Watchdog

# Fault log unit of a WEIGHT_ECC fault, by layer
WEIGHT_UNITS = (L1_UNIT, L2_UNIT)

# A CTRL write that starts in cycle c has its access in c + 1 and changes NN_HOLD from c + 2
HOLD_DELAY = 2

# Cycles that a level held through a conditioner reset must have been high before it,
# so that the filter's holdoff has run out by the time it fires again
STUCK_LEAD = 96

SETTLE = 128
MSG_SLOTS = 4
MSG_HEADER = 0xE5 << 24 | 1 << 20 | 8 << 8

# CONFIG bit 31 flags an uncorrectable queued word. No case flips two bits of
# one queued word, so every message the model writes has it clear.
QUEUE_UNCORR_BIT = 31
QUEUE_UNCORR_CLEAR = 0

# Commit sequence steps in cycles
HOST_CHECK = 453
INHIBIT = 2
HOST_COPY = 454
SAFE_COPY = 454
MASK_COPY = 1

# The CRC sweep reads one active word a cycle
CRC_PASS = 448

# A copy loads active word k so that it reads new from d + 6 + k. The glitch
# filter uses a new TILE_RO word in that cycle, and the time tag uses a new
# TIME_NOMINAL or TIME_TOLERANCE from the third cycle after it.
COPY_LEAD = 6
TIME_CFG_DELAY = 3

# A register write with one wait state acts in the cycle after its setup phase
APB_ACCESS = 1

# First word two cycles after the accept or the previous TLAST handshake
FIRST_WORD = 2
MESSAGE_GAP = 1

# Under random TREADY the model also assumes one word every 64 cycles, and
# the case must not depend on which holds
OUTPUT_VARIANTS = [False, True]
RANDOM_WORD_BOUND = 64


class ModelError(Exception):
    pass


def mask_request_start(differs, free, cleared, resets, limit):
    """First cycle s from free on in which the engine finds mask_request raised, and the cycle it rose.

    mask_request takes the outcome of each sweep end e (differs(e)) from e + 1,
    counting sweep ends from cleared on, the cycle after the copy that last
    applied the mask. A local reset of the monitor clears it, and a sweep end
    inside the reset sets nothing. The engine takes a request raised in cycle
    s - 1 at s. Returns (None, None) if no request is raised before limit.
    """
    spans = [(start, start + HEALTH_RESET_LENGTH) for start in resets]

    def in_reset(low, high):
        return any(a <= high and low < b for a, b in spans)

    def sets(e):
        return e >= cleared and not in_reset(e, e) and differs(e)

    def rise_of(e):
        while sets(e - SWEEP) and not in_reset(e - SWEEP, e - 1):
            e -= SWEEP
        return e + 1

    # Raised in cycle free - 1 by the last sweep end before it
    last = free - 2 - (free - 2 - (SWEEP - 1)) % SWEEP
    while last >= cleared and in_reset(last, last):
        last -= SWEEP
    if last >= cleared and sets(last) and not in_reset(last + 1, free - 2):
        return free, rise_of(last)

    # Otherwise raised by a later sweep end
    for e in range(last + SWEEP, limit, SWEEP):
        if sets(e):
            return e + 2, e + 1
    return None, None


class Event:
    def __init__(self, t0, cfg, epoch):
        self.t0 = t0
        self.cfg = cfg
        self.epoch = epoch
        self.window = cfg.window
        self.latency = cfg.latency
        self.summary = 0
        self.neural = 0
        self.decision = t0 + cfg.latency
        self.klass = None
        self.fired = 0
        self.passed = 0
        self.message = None
        self.tag = 0


class Commit:
    """One run of the commit engine, from the cycle s it takes its request."""

    def __init__(self, kind, request, start, cfg=None, mask=False):
        self.kind = kind
        self.request = request
        self.start = start
        self.cfg = cfg
        self.host = kind == "host"
        self.safe = kind == "safe"
        self.mask = mask or kind == "mask"
        self.staged = None
        self.relative = False
        self.refused = False
        self.check_end = None
        if self.host:
            self.inhibit = start + HOST_CHECK + 1
        else:
            self.inhibit = start + 1
        self.set_drain(None)

    def refuse(self):
        """A refused host check: the sequence ends at s + 454, or goes on as a mask-only sequence."""
        self.refused = True
        self.host = False
        self.check_end = self.start + HOST_CHECK + 1
        if self.mask:
            self.kind = "mask"
            self.set_drain(None)
        else:
            self.inhibit = None

    def set_drain(self, last_decision):
        if self.inhibit is None:
            return
        earliest = self.inhibit + INHIBIT
        self.drain = earliest if last_decision is None else max(earliest, last_decision + 1)
        if self.host:
            self.flush = self.drain + HOST_COPY + 1
        elif self.safe:
            self.flush = self.drain + SAFE_COPY + 1
        else:
            self.flush = self.drain + MASK_COPY + 1

    @property
    def copy(self):
        return self.drain + 1

    @property
    def settle_end(self):
        return self.flush + SETTLE

    @property
    def last(self):
        """Last cycle of the sequence."""
        return self.check_end if self.inhibit is None else self.settle_end

    @property
    def hold_end(self):
        """Last cycle in which a shadow access is held."""
        return self.check_end if self.refused else self.flush - 1


def builtin_set(active):
    """Reset values of every field except the ground overrides, which keep their active values."""
    cfg = Config()
    for t in range(C.N_TILES):
        for lsb in (12, 28):
            cfg.set_field(C.TILE + 8 * t, lsb, 2, active.field(C.TILE + 8 * t, lsb, 2))
    return cfg


def _health_fields(view):
    return (view.hm_window, view.hot_on, view.hot_off, view.dead_on, view.dead_off, view.stuck, view.automask,
            tuple(view.override))


def _health_epochs(epochs):
    """Epochs in which a field of the health monitor changes."""
    kept = []
    for cycle, view in epochs:
        if not kept or _health_fields(view) != _health_fields(kept[-1][1]):
            kept.append((cycle, view))
    return kept


def _health_key(epochs):
    return [(c, _health_fields(v)) for c, v in epochs]


class Model:
    def __init__(self, stim):
        self.stim = stim
        self.end = stim.end_cycle
        self.horizon = self.end + 2048
        self.warnings = []

    # Run the whole case
    def run(self):
        stim = self.stim
        cfg0 = stim.active.view()
        self.cfg0 = cfg0
        self.watchdog = Watchdog(stim)
        self.filter_changes = [[] for _ in range(C.N_RO)]
        self.time_changes = []
        self.time = TimeTag(
            cfg0.time_nominal, cfg0.time_tolerance, stim.pps, [(c, v) for c, v in stim.mtime], self.horizon
        )
        self._conditioner_inputs()
        self._conditioner_resets()
        health_epochs = [(0, cfg0)]
        self.health = HealthMonitor(
            cfg0, self.runs, self.pulses, self.end + 1024, self.time, health_epochs, self.watchdog.health_resets,
            self._cond_resets(),
        )
        self._links()

        # Drains depend on the events in flight, which depend on the sequences, and the
        # health monitor's thresholds depend on the sets the sequences load
        self.drains = {}
        settled = False
        self._crc_faults([])
        for _ in range(8):
            self._commits()

            # Filter settings and time tag limits follow the copy of their words
            if self._copy_loads():
                self.health = HealthMonitor(
                    cfg0, self.runs, self.pulses, self.end + 1024, self.time, health_epochs,
                    self.watchdog.health_resets, self._cond_resets(),
                )
                continue
            requests = list(self.crc_requests)
            self._crc_faults([(c.copy, c.drain + HOST_COPY) for c in self.commits if c.host or c.safe])
            if self.crc_requests != requests:
                continue
            self._conditioner()
            self._windows()
            epochs = _health_epochs(self._epochs())
            same_health = _health_key(epochs) == _health_key(health_epochs)
            if same_health and all(self.drains.get(k) == c.hint for k, c in enumerate(self.commits)):
                settled = True
                break
            if not same_health:
                health_epochs = epochs
                self.health = HealthMonitor(
                    cfg0, self.runs, self.pulses, self.end + 1024, self.time, epochs, self.watchdog.health_resets,
                    self._cond_resets(),
                )
        if not settled:
            raise ModelError("commit sequences do not settle, change the case")
        self.warnings += self.window_warnings
        self._neural()
        outcomes = []
        for variant in OUTPUT_VARIANTS:
            outcomes.append(self._decide(variant))
        first = outcomes[0]
        for other in outcomes[1:]:
            if other != first:
                raise ModelError("expected values depend on the output timing, change the case")
        self.watchdog.after_decisions(self)
        return self

    def _cond_resets(self):
        return [reset.start for reset in self.watchdog.resets if reset.unit == COND_UNIT]

    def _readout_pulses(self, r):
        cfg = self.cfg0
        return glitch_pulses(self.runs[r], cfg.width[r], cfg.holdoff[r], self.filter_changes[r])

    def _copy_loads(self):
        """Place the filter settings and time tag limits that each copy loads; true when the pulses move."""
        filters = [[] for _ in range(C.N_RO)]
        limits = []
        current = self.cfg0
        nominal, tolerance = current.time_nominal, current.time_tolerance
        for commit in self.commits:
            if commit.cfg is not None:
                loaded = commit.cfg.view()
            elif commit.safe:
                loaded = commit.builtin.view()
            else:
                continue

            # Load word k in d + 6 + k
            def word_cycle(addr):
                return commit.drain + COPY_LEAD + (addr - C.CFG_BASE) // 4

            for r in range(C.N_RO):
                if (loaded.width[r], loaded.holdoff[r]) != (current.width[r], current.holdoff[r]):
                    filters[r].append((word_cycle(C.TILE + 8 * (r // 2)), loaded.width[r], loaded.holdoff[r]))
            if loaded.time_nominal != nominal:
                nominal = loaded.time_nominal
                limits.append((word_cycle(C.TIME_NOMINAL) + TIME_CFG_DELAY, nominal, tolerance))
            if loaded.time_tolerance != tolerance:
                tolerance = loaded.time_tolerance
                limits.append((word_cycle(C.TIME_TOLERANCE) + TIME_CFG_DELAY, nominal, tolerance))
            current = loaded

        if limits != self.time_changes:
            self.time_changes = limits
            stim = self.stim
            self.time = TimeTag(
                self.cfg0.time_nominal, self.cfg0.time_tolerance, stim.pps, [(c, v) for c, v in stim.mtime],
                self.horizon, limits,
            )
        if filters == self.filter_changes:
            return False
        moved = [r for r in range(C.N_RO) if filters[r] != self.filter_changes[r]]
        self.filter_changes = filters
        for r in moved:
            self.pulses[r] = self._readout_pulses(r)
        return True

    # Readout levels and pulses
    def _conditioner_inputs(self):
        cfg = self.cfg0
        self.runs = []
        self.pulses = []
        for r in range(C.N_RO):
            runs = level_runs(self.stim.ro[r], self.horizon)
            self.runs.append(runs)
            self.pulses.append(glitch_pulses(runs, cfg.width[r], cfg.holdoff[r], self.filter_changes[r]))

    def _conditioner_resets(self):
        """Refuse readout activity at a conditioner reset, which clears the filters and the merge.

        A readout held high from well before the reset to past its settle is
        allowed. Its synchronizer reads low from the first reset cycle b + 1 to
        b + 17, and its cleared filter fires again on the level that follows.
        """
        for reset in self.watchdog.resets:
            if reset.unit != COND_UNIT:
                continue
            if reset.late:
                raise ModelError("conditioner reset at %d is not placed to the cycle" % reset.start)
            start = reset.start
            low, high = start - 24, start + RESET_SPAN + 24
            for r in range(C.N_RO):
                near = [(a, b) for a, b in self.runs[r] if a < high and low < b]
                if not near:
                    continue
                if len(near) > 1 or near[0][0] > start - STUCK_LEAD or near[0][1] < start + LOCAL_SPAN:
                    raise ModelError("readout %d is high near the conditioner reset at %d" % (r, start))

                # Split the stuck level at the cleared synchronizer
                runs = self.runs[r]
                k = runs.index(near[0])
                runs[k : k + 1] = [(near[0][0], start + 1), (start + RESET_SPAN + 2, near[0][1])]
                self.pulses[r] = self._readout_pulses(r)

    def _crc_faults(self, copies):
        """CFG_CRC faults and safe requests of forced active words, from the CRC sweep."""
        self.crc_faults = []
        self.crc_requests = []
        if self.stim.forces and any(r.unit == CFG_UNIT for r in self.watchdog.resets):
            raise ModelError("a forced active word with a local reset of CFG")
        for cycle, word in self.stim.forces:
            if cycle < self.stim.origin + 1024:
                raise ModelError("forced word at %d too close to the setup commit" % cycle)
            first = cycle - word
            first += (CRC_PASS - first % CRC_PASS) % CRC_PASS
            passes = [first, first + CRC_PASS]
            for p in passes:
                if any(p <= b and a <= p + CRC_PASS - 1 for a, b in copies):
                    raise ModelError("the CRC passes after the forced word at %d meet a copy" % cycle)
            raised = first + 2 * CRC_PASS + 1
            self.crc_faults.append(raised)
            self.crc_requests.append(raised + 1)

    # Commit engine: host, safe and mask requests in the order it serves them
    def _commits(self):
        stim = self.stim
        hosts = [(cycle + APB_ACCESS, cfg) for cycle, cfg in stim.timed_commits]
        # A safe request from a configuration fault is placed by a COMMIT_TIME read, one
        # from the watchdog's reset limit falls on the first cycle of that reset
        safes = sorted([(cycle, True) for cycle in stim.safe_requests] +
                       [(cycle, False) for cycle, _ in self.watchdog.safe_loads] +
                       [(cycle, False) for cycle in self.crc_requests])

        # Staged masks after each change, from the cycle it takes effect
        changes = sorted((visit + 3, r, bit) for visit, r, bit in self.health.staged_changes)
        change_cycles = []
        snapshots = []
        staged = [0] * C.N_RO
        for cycle, r, bit in changes:
            staged[r] = bit
            if change_cycles and change_cycles[-1] == cycle:
                snapshots[-1] = list(staged)
            else:
                change_cycles.append(cycle)
                snapshots.append(list(staged))

        def staged_at(cycle):
            i = bisect_right(change_cycles, cycle) - 1
            return snapshots[i] if i >= 0 else [0] * C.N_RO

        masks = MaskTimeline()
        active = [0] * C.N_RO
        current = stim.active
        commits = []
        refusals = []
        free = 0
        cleared = 0
        host_next = 0
        safe_next = 0
        resets = self.watchdog.health_resets
        limit = self.end + 1024
        while True:
            mask_start, mask_request = mask_request_start(
                lambda e: staged_at(e) != active, free, cleared, resets, limit
            )
            requests = []
            if safe_next < len(safes):
                requests.append(max(free, safes[safe_next][0] + 1))
            if host_next < len(hosts):
                requests.append(max(free, hosts[host_next][0] + 1))
            if mask_start is not None:
                requests.append(mask_start)
            if not requests:
                break
            start = min(requests)
            join = mask_start == start
            if safe_next < len(safes) and safes[safe_next][0] < start:
                commit = Commit("safe", safes[safe_next][0], start, mask=join)
                commit.builtin = builtin_set(current)
                commit.relative = safes[safe_next][1]
                current = commit.builtin
                safe_next += 1
            elif host_next < len(hosts) and hosts[host_next][0] < start:
                request, cfg = hosts[host_next]
                commit = Commit("host", request, start, cfg, mask=join)
                if cfg is None:
                    commit.refuse()
                else:
                    current = cfg
                host_next += 1
            else:
                commit = Commit("mask", mask_request, start)
            if commit.inhibit is None:
                refusals.append(commit)
                free = commit.check_end + 1
                continue
            commit.hint = self.drains.get(len(commits))
            commit.set_drain(commit.hint)
            commits.append(commit)
            if commit.mask:
                snapshot = list(staged_at(commit.copy))
                commit.staged = snapshot
                for r in range(C.N_RO):
                    if snapshot[r] != active[r]:
                        masks.set(r, commit.copy + 1, snapshot[r])
                active = snapshot
                cleared = commit.copy + 1
            free = commit.settle_end + 1

        self.masks = masks
        self.commits = commits
        self.refusals = refusals
        self.mask_commits = [c for c in commits if c.mask]
        self.inhibits = Lookup(
            merge([(c.inhibit, c.settle_end + 1) for c in self.commits] + self.watchdog.inhibit_spans)
        )

    def _epochs(self):
        epochs = [(0, self.cfg0)]
        cfg = self.cfg0
        for commit in self.commits:
            if commit.cfg is not None:
                cfg = commit.cfg.view()
            elif commit.safe:
                cfg = commit.builtin.view()
            epochs.append((commit.flush + 1, cfg))
        return epochs

    def commit_busy(self, cycle):
        """STATUS.COMMIT_BUSY during a cycle: from the cycle after a request to the last cycle of its sequence."""
        sequences = self.commits + self.refusals
        return any(c.request < cycle <= c.last for c in sequences)

    def shadow_ready(self, setup, write):
        """Cycle with PREADY high of a shadow access whose setup phase is in a cycle with the bus idle."""
        enable = setup + 1
        for commit in sorted(self.commits + self.refusals, key=lambda c: c.request):
            if commit.cfg is None and not commit.refused:
                continue
            if commit.request - 1 <= setup and enable <= commit.hold_end:
                enable = commit.hold_end + 1
        return enable + (1 if write else 4)

    def cfg_at(self, cycle):
        current = self.cfg0
        for start, cfg in self._epochs():
            if start <= cycle:
                current = cfg
        return current

    # Link receivers and tower state
    def _links(self):
        self.receivers = [LinkReceiver(self.stim.links[t], self.horizon) for t in range(C.N_TOWERS)]
        for reset in self.watchdog.resets:
            if reset.unit == LINK_UNIT:
                self._link_reset(reset)

    def _link_reset(self, reset):
        """Towers unknown from the reset to the update of their first frame slot after the settle."""
        if reset.late:
            raise ModelError("link group reset at %d is not placed to the cycle" % reset.start)
        start = reset.start
        settled = start + LOCAL_SPAN
        for t, rx in enumerate(self.receivers):
            driver = self.stim.links[t]
            quiet = (start - 64, settled + 64)
            if any(quiet[0] <= f < quiet[1] and v[5] for f, v in driver.frames.items()):
                raise ModelError("frame error on link %d near the link group reset at %d" % (t, start))
            if any(a < quiet[1] and quiet[0] < b for a, b in driver.off):
                raise ModelError("link %d off near the link group reset at %d" % (t, start))
            if rx.crc_errors or rx.sync_errors or rx.seq_errors or rx.lock_losses:
                raise ModelError("link %d counts errors, which the link group reset would clear" % t)
            frame = settled + (driver.first - settled) % 8
            known = frame + LinkReceiver.DELAY
            state = rx.state_at(known)
            if state is None or any(rx.state_at(c) is None for c in (start - 1, settled)):
                raise ModelError("link %d is not in lock around the link group reset at %d" % (t, start))
            before = [(c, v) for c, v in rx.segments if c < start]
            after = [(c, v) for c, v in rx.segments if c > known]
            rx.segments = before + [(start, None), (known, state)] + after

    # Merge and tile hits
    def _conditioner(self):
        epochs = self._epochs()
        self.tile_hits = []
        self.unavail = []
        for t in range(C.N_TILES):
            hits = []
            for e, (start, cfg) in enumerate(epochs):
                stop = epochs[e + 1][0] if e + 1 < len(epochs) else self.horizon
                pa = [p for p in self.pulses[2 * t] if start <= p < stop]
                pb = [p for p in self.pulses[2 * t + 1] if start <= p < stop]
                if not pa and not pb:
                    continue
                ma = effective_mask_fn(cfg, self.masks, 2 * t)
                mb = effective_mask_fn(cfg, self.masks, 2 * t + 1)
                hits += merge_tile(pa, pb, cfg.ab_window, cfg.merge_or, ma, mb)
            self.tile_hits.append([n + 1 for n in hits])
            unavail = tile_unavailable(epochs[-1][1], self.masks, t, self.horizon)
            self.unavail.append(merge(unavail + self.watchdog.unavailable_spans))

    # Condition stage of one epoch
    def _signals(self, cfg, start, stop):
        sig = {}
        tracks, cal_low, cal_high, unknown = [], [], [], []
        spike_layers, spike_cal = [], []
        for tower in range(C.N_TOWERS):
            d = cfg.tower_delay[tower]
            segments = self.receivers[tower].segments
            bits = {k: [] for k in ("unk", "lo", "hi")}
            for i in range(8):
                bits["x%d" % i] = []
                bits["y%d" % i] = []
                bits["xy%d" % i] = []
            for j, (seg_start, state) in enumerate(segments):
                seg_stop = segments[j + 1][0] if j + 1 < len(segments) else self.horizon
                span = (seg_start + d, seg_stop + d)
                if state is None:
                    bits["unk"].append(span)
                    continue
                _, x, y, low, high = state
                if low >= cfg.cal_low:
                    bits["lo"].append(span)
                if high >= cfg.cal_high:
                    bits["hi"].append(span)
                for i in range(8):
                    if x >> i & 1:
                        bits["x%d" % i].append(span)
                    if y >> i & 1:
                        bits["y%d" % i].append(span)
                    if (x & y) >> i & 1:
                        bits["xy%d" % i].append(span)
            low_edge = start + d if start > 0 else 0
            for key in bits:
                bits[key] = clip(merge(bits[key]), low_edge, stop)

            def cond(ivs, length):
                return clip(shift(stretch(ivs, length), 1), start, stop)

            coinc = [intersect(cond(bits["x%d" % i], cfg.tkr_stretch), cond(bits["y%d" % i], cfg.tkr_stretch)) for i in range(8)]
            track = union(*[intersect(intersect(coinc[i], coinc[i + 1]), coinc[i + 2]) for i in range(6)])
            tracks.append(track)
            cal_low.append(cond(bits["lo"], cfg.cal_stretch))
            cal_high.append(cond(bits["hi"], cfg.cal_stretch))
            unknown.append(cond(bits["unk"], max(cfg.tkr_stretch, cfg.cal_stretch)))
            spike_layers.append([bits["xy%d" % i] for i in range(8)])
            spike_cal.append((bits["lo"], bits["hi"]))
        tiles = []
        tile_unav = []
        spike_tiles = []
        for t in range(C.N_TILES):
            d = cfg.tile_delay[t]
            # Drop hits that a delay line held at the flush before this epoch
            first = start if start > 0 and d > 0 else 0
            hd = merge([(n + d, n + d + 1) for n in self.tile_hits[t] if start <= n + d < stop and n >= first])
            spike_tiles.append(hd)
            tiles.append(clip(shift(stretch(hd, cfg.acd_stretch), 1), start, stop))
            ua = clip(shift(self.unavail[t], d), start, stop)
            tile_unav.append(clip(shift(stretch(ua, cfg.acd_stretch), 1), start, stop))
        veto, unknown_veto = [], []
        for tower in range(C.N_TOWERS):
            members = [t for t in range(C.N_TILES) if cfg.veto_map[t] >> tower & 1]
            veto.append(union(*[tiles[t] for t in members]))
            unknown_veto.append(union(*[tile_unav[t] for t in members]))
        pattern = []
        if cfg.pattern_mask:
            pattern = None
            for tower in range(C.N_TOWERS):
                if cfg.pattern_mask >> tower & 1:
                    pattern = tracks[tower] if pattern is None else intersect(pattern, tracks[tower])
        sig["track"] = tracks
        sig["cal_low"] = cal_low
        sig["cal_high"] = cal_high
        sig["unknown"] = unknown
        sig["tiles"] = tiles
        sig["veto"] = veto
        sig["unknown_veto"] = unknown_veto
        sig["pattern"] = pattern
        sig["spike_tiles"] = spike_tiles
        sig["spike_layers"] = spike_layers
        sig["spike_cal"] = spike_cal
        return sig

    def _periodic(self, cfg, flush, start, stop):
        if not cfg.cal_period:
            return []
        first = flush + cfg.cal_period
        out = []
        n = first
        while n < stop:
            if n >= start:
                out.append(n)
            n += cfg.cal_period
        return out

    def _phase_flush(self, epoch):
        """Flush that set the periodic phase of an epoch, the last host or safe one before it."""
        for commit in reversed(self.commits[:epoch]):
            if commit.host or commit.safe:
                return commit.flush
        return self.stim.setup_flush

    # Trigger window over every epoch
    def _windows(self):
        epochs = self._epochs()
        self.events = []
        self.epoch_signals = []
        self.window_warnings = []
        next_allowed = 0
        for e, (start, cfg) in enumerate(epochs):
            stop = epochs[e + 1][0] if e + 1 < len(epochs) else self.horizon
            flush = self._phase_flush(e)
            sig = self._signals(cfg, start, stop)
            periodic = self._periodic(cfg, flush, start, stop)
            sig["periodic"] = periodic
            self.epoch_signals.append((start, stop, cfg, sig))
            look = {
                key: [Lookup(x) for x in sig[key]]
                for key in ("track", "cal_low", "cal_high", "unknown", "tiles", "veto", "unknown_veto")
            }
            any_track = Lookup(union(*sig["track"]))
            any_low = Lookup(union(*sig["cal_low"]))
            any_high = Lookup(union(*sig["cal_high"]))
            any_unknown = Lookup(union(*sig["unknown"]))
            any_tile = Lookup(union(*sig["tiles"]))
            pattern = Lookup(sig["pattern"] or [])
            rises = set()
            if cfg.openers & 1:
                for x in sig["track"]:
                    rises.update(a for a, _ in x)
            if cfg.openers & 2:
                for x in sig["cal_low"]:
                    rises.update(a for a, _ in x)
            if cfg.openers & 4:
                for x in sig["cal_high"]:
                    rises.update(a for a, _ in x)
            if cfg.openers & 8:
                for x in sig["tiles"]:
                    rises.update(a for a, _ in x)
            if cfg.openers & 16:
                # With CAL_PERIOD = 1 the pulse is a level that rises once, in the settle time
                rises.update(periodic[:1] if cfg.cal_period == 1 else periodic)
            if cfg.openers & 32 and sig["pattern"]:
                rises.update(a for a, _ in sig["pattern"])
            periodic_set = sorted(periodic)
            commit_next = self.commits[e] if e < len(self.commits) else None
            last_decision = -1
            for n in sorted(rises):
                if n < next_allowed or n < start or n >= stop or self.inhibits.at(n):
                    continue
                event = Event(n, cfg, e)
                last_cycle = n + cfg.window - 1
                s = 0
                if any_track.overlaps(n, last_cycle):
                    s |= 1 << C.TRACK
                for tower in range(C.N_TOWERS):
                    for r in look["track"][tower].rises_in(n, last_cycle):
                        if look["veto"][tower].at(r):
                            s |= 1 << C.TRACK_VETOED
                        elif not look["unknown_veto"][tower].at(r):
                            s |= 1 << C.TRACK_CLEAR
                        if look["unknown_veto"][tower].at(r):
                            s |= 1 << C.UNKNOWN_VETO
                if any_low.overlaps(n, last_cycle):
                    s |= 1 << C.CAL_LOW
                if any_high.overlaps(n, last_cycle):
                    s |= 1 << C.CAL_HIGH
                if any_tile.overlaps(n, last_cycle):
                    s |= 1 << C.TILE_BIT
                i = bisect_left(periodic_set, n)
                if i < len(periodic_set) and periodic_set[i] <= last_cycle:
                    s |= 1 << C.PERIODIC
                if pattern.overlaps(n, last_cycle):
                    s |= 1 << C.PATTERN
                if any_unknown.overlaps(n, last_cycle):
                    s |= 1 << C.UNKNOWN_TOWER
                if self.time.flywheel_in(n, last_cycle):
                    s |= 1 << C.FLYWHEEL
                s |= self.watchdog.window_flags(n, last_cycle, s)
                event.summary = s
                self.events.append(event)
                next_allowed = n + cfg.window + 1
                last_decision = max(last_decision, event.decision)
                if commit_next is not None and n >= commit_next.inhibit:
                    raise ModelError("window opened after the inhibit")
            if commit_next is not None:
                in_flight = [ev.decision for ev in self.events if ev.epoch == e and ev.t0 < commit_next.inhibit]
                self.drains[e] = max(in_flight) if in_flight else None
                if in_flight and commit_next.mask and not commit_next.host:
                    self.window_warnings.append("mask update at %d waited for events in flight" % commit_next.request)

    # Spike encoder and neuron layers
    def _neural(self):
        stim = self.stim
        epochs = self._epochs()

        # Held cycles of the path, by NN_HOLD and by NEURAL_RUN of each epoch
        changes = sorted({0} | {c + HOLD_DELAY for c, _ in stim.nn_hold_changes} | {start for start, _ in epochs})
        hold_changes = sorted(stim.nn_hold_changes)

        def level(n):
            hold = stim.nn_hold
            for cycle, value in hold_changes:
                if cycle + HOLD_DELAY <= n:
                    hold = value
            cfg = self.cfg0
            for start, c in epochs:
                if start <= n:
                    cfg = c
            return bool(hold or not cfg.neural_run)

        spans = []
        for i, start in enumerate(changes):
            stop = changes[i + 1] if i + 1 < len(changes) else 1 << 62
            if level(start):
                spans.append((start, stop))
        held_cycles = Lookup(merge(spans))

        def held(n):
            return held_cycles.at(n)

        self.held = held
        levels = [[] for _ in range(C.N_SPK)]
        for start, stop, cfg, sig in self.epoch_signals:
            for t in range(C.N_TILES):
                levels[t] += sig["spike_tiles"][t]
            for tower in range(C.N_TOWERS):
                for i in range(8):
                    levels[C.N_TILES + 8 * tower + i] += sig["spike_layers"][tower][i]
                low, high = sig["spike_cal"][tower]
                base = C.N_TILES + 8 * C.N_TOWERS + 2 * tower
                levels[base] += low
                levels[base + 1] += high

        # Take the edges of each input over all epochs. A level held through a flush
        # with no delay is one hit, because the flush clears no encoder edge history.
        rises = [[a for a, _ in merge(x)] for x in levels]
        flushes = [c.flush for c in self.commits]
        self.spikes, self.overflow_ticks, self.dropped = encode_spikes(
            rises, held_cycles, flushes, self.horizon, self.watchdog.spike_spans
        )
        layers = NeuronLayers(stim.weights, self.cfg0)
        self.nn_out = {}
        self.nn_flags = {}
        self.l1_out = {}
        # Ticks held by a flush: layer-2 updates not before f whose input ended before f
        flush_held = set()
        for f in flushes:
            flush_held.update(k for k in range((f - 57) // TICK, f // TICK + 1) if 16 * k + 16 <= f <= 16 * k + 57)
        last_tick = self.horizon // TICK
        lost_rows = stim.lost_rows
        self.weight_faults = [(cycle, WEIGHT_UNITS[layer]) for cycle, layer in weight_faults(lost_rows)]
        for k in range(last_tick + 1):
            tick_end = k * TICK + TICK - 1
            flags = 1 if k in self.overflow_ticks else 0
            lost = [(r.layer, r.index, r.row) for r in lost_rows if r.lost(k)]
            if lost:
                flags |= 1 << 1
            if any(r.invalid(k) for r in lost_rows):
                flags |= 1 << 2

            # A held tick keeps its overflow and weight flags, as every other flag
            if tick_held_by(held_cycles, k) or self.watchdog.neural_held(k):
                layers.clear()
                self.nn_flags[k] = flags | 1 << 3
                continue

            # A tick held by a flush keeps its other flags
            if k in flush_held:
                layers.clear()
                self.nn_flags[k] = flags | 1 << 3
                continue
            if flags:
                self.nn_flags[k] = flags
            inputs = self.spikes.get(k)
            if not inputs and layers.idle():
                continue
            layers.set_config(self.cfg_at(tick_end))
            out, l1 = layers.tick(inputs, lost)
            if out:
                self.nn_out[k] = out
            if l1:
                self.l1_out[k] = l1
        for event in self.events:
            neural = 0
            flags = 0
            for k in nn_window(event.t0, event.window):
                neural |= self.nn_out.get(k, 0)
                flags |= self.nn_flags.get(k, 0)
            event.neural = neural
            event.summary |= flags << C.SPIKE_OVF

    # TREADY seen by the output
    def _tready_next(self, cycle, pessimistic):
        policy = "ready"
        for when, value in self.stim.tready:
            if when <= cycle:
                policy = value
        if cycle >= self.end:
            return cycle
        nxt = [w for w, _ in self.stim.tready if w > cycle]
        if policy == "ready":
            return cycle
        if policy == "random":
            return cycle + (RANDOM_WORD_BOUND if pessimistic else 0)
        # stalled until the next policy change
        if not nxt:
            return max(cycle, self.end)
        return self._tready_next(nxt[0], pessimistic)

    def _message_done(self, ready, pessimistic):
        cycle = ready
        for _ in range(8):
            cycle = self._tready_next(cycle, pessimistic) + 1
        return cycle - 1

    # Decisions, deadtime and counters
    def _decide(self, pessimistic):
        stim = self.stim
        busy = []
        level = 0
        # Take the busy levels in cycle order, as the testbench drives them, so overlapping spans end at the first low
        for cycle, value in sorted(stim.busy, key=lambda change: change[0]):
            if value and not level:
                busy_start = cycle + 3
            elif level and not value:
                busy.append((busy_start, cycle + 3))
            level = value
        if level:
            busy.append((busy_start, self.horizon + 3))
        busy_look = Lookup(merge(busy))
        prescale = [0] * C.N_ENG
        classes = [0] * 5
        fired_count = [0] * C.N_ENG
        passed_count = [0] * C.N_ENG
        deadtime = []
        slots = []
        accepted = 0
        last_done = -1
        for event in sorted(self.events, key=lambda ev: ev.decision):
            cfg = event.cfg
            n = event.decision
            dead = busy_look.at(n) or any(a + 1 <= n <= a + d for a, d in deadtime[-4:])
            dead = dead or self.watchdog.decision_dead(n)
            occupied = sum(1 for a, done in slots if a + 1 <= n <= done)
            if occupied >= MSG_SLOTS:
                dead = True
            cond = (event.summary & 0xFFFF) | (event.neural << 16)
            event.fired = event.passed = 0
            if dead:
                event.klass = C.DEAD
            else:
                for e in range(C.N_ENG):
                    if cfg.eng_enable >> e & 1 and cond & cfg.require[e] == cfg.require[e] and not cond & cfg.forbid[e]:
                        event.fired |= 1 << e
                        if prescale[e] == 0:
                            event.passed |= 1 << e
                        prescale[e] = 0 if prescale[e] >= cfg.prescale[e] else prescale[e] + 1
                for e in range(C.N_ENG):
                    if event.fired >> e & 1:
                        fired_count[e] += 1
                    if event.passed >> e & 1:
                        passed_count[e] += 1
                flags = (event.summary >> 8) & 0x7F
                if not event.fired:
                    event.klass = C.NO_ENGINE
                elif not event.passed:
                    event.klass = C.PRESCALED
                elif flags & cfg.policy:
                    event.klass = C.POLICY_VETO
                else:
                    event.klass = C.ACCEPTED
            classes[event.klass] += 1
            if event.klass == C.ACCEPTED:
                deadtime.append((n, self.watchdog.deadtime(n, cfg.deadtime)))
                tag, _ = self.time.at(n)
                event.tag = tag
                words = [
                    MSG_HEADER,
                    accepted,
                    tag >> 32 & 0xFFFF,
                    tag & 0xFFFFFFFF,
                    event.fired | event.passed << 16,
                    event.neural | (event.summary & 0xFFFF) << 16,
                    cfg.latency | cfg.mode << 8 | QUEUE_UNCORR_CLEAR << QUEUE_UNCORR_BIT,
                ]
                words.append(crc32_words(words))
                event.message = words
                accepted += 1
                ready = max(n + FIRST_WORD, last_done + 1 + MESSAGE_GAP)
                done = self._message_done(ready, pessimistic)
                last_done = done
                slots.append((n, done))
        self.prescale = prescale
        self.classes = classes
        self.fired_count = fired_count
        self.passed_count = passed_count
        self.accepted = accepted
        # dead cycles
        dead = list(busy)
        dead += [(a + 1, a + d + 1) for a, d in deadtime]
        changes = []
        for a, done in slots:
            changes.append((a + 1, 1))
            changes.append((done + 1, -1))
        changes.sort()
        count = 0
        full_start = None
        for cycle, step in changes:
            count += step
            if count >= MSG_SLOTS and full_start is None:
                full_start = cycle
            elif count < MSG_SLOTS and full_start is not None:
                dead.append((full_start, cycle))
                full_start = None
        dead += [(c.inhibit, c.settle_end + 1) for c in self.commits]
        dead += self.watchdog.dead_spans
        self.dead_runs = merge(dead)
        return (
            [(ev.t0, ev.klass, ev.fired, ev.passed) for ev in self.events],
            [tuple(x) for x in self.dead_runs if x[0] < self.end],
        )

    # Register values at the end of the case
    def registers(self):
        regs = []
        regs.append((C.EVENT_NUMBER, self.accepted, 0xFFFFFFFF))
        for k in range(5):
            regs.append((C.CLASS_BASE + 4 * k, self.classes[k], 0xFFFFFFFF))
        regs.append((C.SPIKE_OVERFLOW, self.dropped, 0xFFFFFFFF))
        regs.append((C.PPS_STATUS, (self.time.early & 0xFFFF) | (self.time.steps & 0xFFFF) << 16, 0xFFFFFFFF))
        for e in range(C.N_ENG):
            regs.append((C.ENG_FIRED + 4 * e, self.fired_count[e], 0xFFFFFFFF))
            regs.append((C.ENG_PASSED + 4 * e, self.passed_count[e], 0xFFFFFFFF))
            regs.append((C.PRESC_COUNT + 4 * e, self.prescale[e], 0xFFFF))
        for t, rx in enumerate(self.receivers):
            base = C.LINK_BASE + 16 * t
            known = rx.state_at(self.horizon - 1) is not None
            regs.append((base, int(rx.locked) | int(known) << 1 | rx.last_flags << 4, 0xF3))
            regs.append((base + 4, (rx.crc_errors & 0xFFFF) | (rx.sync_errors & 0xFFFF) << 16, 0xFFFFFFFF))
            regs.append((base + 8, rx.seq_errors & 0xFFFF, 0xFFFF))
            regs.append((base + 12, rx.lock_losses & 0xFFFF, 0xFFFF))
        cfg = self.cfg_at(self.horizon)
        held = self.held(self.horizon - 1)
        flywheel = self.time.flywheel_at(self.horizon - 1)
        final = self.stim.active
        safe = False
        for commit in self.commits:
            if commit.cfg is not None:
                final = commit.cfg
                safe = False
            elif commit.safe:
                final = commit.builtin
                safe = True
        refused = self.stim.refused
        hosts = sorted([c for c in self.commits if c.host] + self.refusals + [c for c in self.commits if c.refused],
                       key=lambda c: c.start)
        if hosts:
            refused = hosts[-1].refused
        status = cfg.mode << 4 | int(flywheel) << 6 | int(held) << 7 | int(refused) << 1 | int(safe) << 2
        regs.append((C.STATUS, status, 0xF6))
        regs.append((C.CFG_CRC, final.crc(), 0xFFFFFFFF))
        host = self.stim.setup_commits + sum(1 for c in self.commits if c.host)
        regs.append((C.COMMIT_COUNT, host | len(self.mask_commits) << 16, 0xFFFFFFFF))
        regs += self.watchdog.registers()
        return regs
