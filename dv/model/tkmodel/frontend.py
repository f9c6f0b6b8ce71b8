# Input conditioner and health monitor

from bisect import bisect_left, bisect_right

from .config import AUTO, FORCE_OFF, N_RO, N_TILES
from .intervals import merge

SYNC_DELAY = 2
SWEEP = 256

# Cycles from a visit to the cycle in which its results take effect
VISIT_EFFECT = 3

# Cycles of a local reset, and of the reset with its settle
RESET_LENGTH = 16
SETTLE_LENGTH = 128
RESET_SPAN = RESET_LENGTH + SETTLE_LENGTH

# Rate memory words of a readout
COUNT_WORD, LAST_WORD, HIGH_WORD = range(3)


def level_runs(changes, end):
    """High runs [start, end) of the synchronized level s(n)."""
    runs = []
    level = 0
    start = None
    for cycle, value in changes:
        if value and not level:
            start = cycle + SYNC_DELAY
        elif level and not value:
            runs.append((start, cycle + SYNC_DELAY))
        level = value
    if level:
        runs.append((start, max(end, start + 1) + SYNC_DELAY))
    return runs


def glitch_pulses(runs, width, holdoff, changes=()):
    """Cycles of the readout pulse p(n).

    Each change (cycle, width, holdoff) is in force from its cycle on. A width
    raised during a high run can fire the run again, one cycle after the first
    fire when it rises by one.
    """
    settings = [(0, width, holdoff)] + sorted(changes)
    starts = [cycle for cycle, _, _ in settings]
    pulses = []
    last_fire = None
    last_holdoff = 0
    for start, end in runs:
        first = bisect_right(starts, start) - 1
        for k in range(first, len(settings)):
            since, w, h = settings[k]
            until = settings[k + 1][0] if k + 1 < len(settings) else end
            if since >= end:
                break

            # Fire where run(n) + 1 equals the width in force
            fire = start + w - 1
            if fire < since or fire >= min(until, end):
                continue
            if last_fire is not None and fire <= last_fire + last_holdoff:
                continue
            last_fire = fire
            last_holdoff = h
            pulses.append(fire + 1)
    return pulses


def merge_tile(pulses_a, pulses_b, window, or_mode, masked_a, masked_b):
    """Cycles of hit(n) for one tile; masked_x(n) says whether a readout is masked."""
    cycles = sorted(set(pulses_a) | set(pulses_b))
    set_a = set(pulses_a)
    set_b = set(pulses_b)
    last_a = last_b = None
    hits = []
    for n in cycles:
        pa = n in set_a
        pb = n in set_b
        ma = masked_a(n)
        mb = masked_b(n)
        if ma and mb:
            continue
        if ma or mb:
            if (pb if ma else pa):
                hits.append(n)
            continue
        if or_mode:
            hits.append(n)
            continue
        recent_a = pa or (last_a is not None and n <= last_a + window - 1)
        recent_b = pb or (last_b is not None and n <= last_b + window - 1)
        if recent_a and recent_b:
            hits.append(n)
            last_a = last_b = None
        else:
            if pa:
                last_a = n
            if pb:
                last_b = n
    return hits


class MaskTimeline:
    """Active auto-mask bit of each readout, changing after a copy cycle."""

    def __init__(self):
        self.changes = [[] for _ in range(N_RO)]

    def set(self, readout, cycle, value):
        self.changes[readout].append((cycle, value))

    def auto_at(self, readout, cycle):
        value = 0
        for when, bit in self.changes[readout]:
            if when <= cycle:
                value = bit
            else:
                break
        return value


class HealthMonitor:
    """Rate, hot, dead and stuck classification per readout at its visits."""

    def __init__(self, cfg, runs, pulses, end, time_tag, epochs=None, resets=(), cond_resets=()):
        self.cfg = cfg
        self.resets = sorted(resets)
        self.cond_resets = sorted(cond_resets)
        self.epochs = epochs or [(0, cfg)]
        self.end = end
        self.time_tag = time_tag
        self.count = [0] * N_RO
        self.last_count = [0] * N_RO
        self.hot = [0] * N_RO
        self.dead = [0] * N_RO
        self.stuck = [0] * N_RO
        self.high_time = [0] * N_RO
        self.staged = [0] * N_RO
        self.log = []
        self.status_history = [[] for _ in range(N_RO)]
        self.window_ends = [[] for _ in range(N_RO)]
        self.staged_changes = []
        self._run(runs, pulses)

    def _low_cycles(self, runs):
        """Intervals of low cycles, in which the level is low and was low in the cycle before.

        A reset cycle counts as high, so the first cycle after the global reset
        and after each local reset is never a low cycle. The reset and settle
        cycles of the input conditioner count as high as well.
        """
        lows = []
        edge = 0
        for start, end in runs:
            if start > edge + 1:
                lows.append((edge + 1, start))
            edge = end
        lows.append((edge + 1, 1 << 62))
        highs = [(reset, reset + RESET_LENGTH + 1) for reset in self.resets]
        highs += [(reset, reset + RESET_SPAN + 1) for reset in self.cond_resets]
        for high in highs:
            cut = []
            for a, b in lows:
                if b <= high[0] or a >= high[1]:
                    cut.append((a, b))
                    continue
                if a < high[0]:
                    cut.append((a, high[0]))
                if b > high[1]:
                    cut.append((high[1], b))
            lows = cut
        return lows

    def _no_low(self, lows, low, high):
        """Whether none of the cycles low to high - 1 is a low cycle."""
        starts = [a for a, _ in lows]
        i = bisect_right(starts, high - 1) - 1
        return i < 0 or lows[i][1] <= low

    def cfg_at(self, cycle):
        starts = [c for c, _ in self.epochs]
        return self.epochs[bisect_right(starts, cycle) - 1][1]

    def _lost(self, visit):
        """A visit has no effect when a reset cycle lies in v - 1 to v + 2."""
        return any(start <= visit + 2 and visit - 1 <= start + RESET_LENGTH - 1 for start in self.resets)

    def _run(self, runs, pulses):
        sweeps = self.end // SWEEP + 1
        lows = [self._low_cycles(readout_runs) for readout_runs in runs]
        counter = 0
        fresh = [None] * N_RO
        incomplete = [0] * N_RO
        resets = list(self.resets)
        for sweep in range(sweeps):
            # A local reset clears the sweep counter, and the sweep of its first cycle out is sweep 0
            while resets and resets[0] + RESET_LENGTH < (sweep + 1) * SWEEP:
                out = resets.pop(0) + RESET_LENGTH
                if out // SWEEP == sweep:
                    ending = counter >= self.cfg_at(max(0, sweep * SWEEP - 1)).hm_window - 1
                    if ending and out - RESET_LENGTH - 2 > sweep * SWEEP:
                        raise ValueError("monitor reset at %d in a sweep that ends a window" % (out - RESET_LENGTH))
                    counter = 0
                    fresh = [out] * N_RO
                elif out // SWEEP < sweep:
                    raise ValueError("monitor reset at %d missed by the sweep walk" % (out - RESET_LENGTH))

            # Each sweep compares with the HM_WINDOW of the cycle before it
            last = counter >= self.cfg_at(max(0, sweep * SWEEP - 1)).hm_window - 1
            for r in range(N_RO):
                visit = sweep * SWEEP + r
                if visit >= self.end:
                    break
                if self._lost(visit):
                    continue
                cfg = self.cfg_at(visit)
                limits = self.cfg_at(visit + 2)
                p = pulses[r]
                first = fresh[r] is not None and visit > fresh[r]
                since = fresh[r] if first else visit - SWEEP
                new = bisect_left(p, visit) - bisect_left(p, since)
                if first:
                    cnt = new
                    incomplete[r] = 1
                else:
                    cnt = self.count[r] + new
                before = (self.hot[r], self.dead[r], self.stuck[r])
                if cnt >= limits.hot_on:
                    self.hot[r] = 1
                if last:
                    if not incomplete[r]:
                        if cnt < limits.hot_off:
                            self.hot[r] = 0
                        if cnt < limits.dead_on:
                            self.dead[r] = 1
                        elif cnt >= limits.dead_off:
                            self.dead[r] = 0
                    self.last_count[r] = cnt
                    self.window_ends[r].append((visit, cnt))
                    cnt = 0
                    incomplete[r] = 0
                self.count[r] = cnt
                if first:
                    if not self._no_low(lows[r], since, visit):
                        self.high_time[r] = 0
                    fresh[r] = None
                elif visit >= SWEEP and self._no_low(lows[r], visit - SWEEP, visit):
                    self.high_time[r] = min(self.high_time[r] + SWEEP, 1 << 24)
                else:
                    self.high_time[r] = 0
                self.stuck[r] = 1 if self.high_time[r] >= limits.stuck else 0
                after = (self.hot[r], self.dead[r], self.stuck[r])
                if after != before or last:
                    self.status_history[r].append((visit, self.last_count[r]) + after)
                bit = int(cfg.automask and cfg.override[r] == AUTO and any(after))
                if bit != self.staged[r]:
                    self.staged[r] = bit
                    self.staged_changes.append((visit, r, bit))
                    self.log.append((visit, r, bit) + after)
            counter = 0 if last else counter + 1

    def _local_reset_of(self, visit):
        """First reset cycle of the local reset whose first visits include a visit, or None."""
        for start in self.resets:
            out = start + RESET_LENGTH
            if out < visit <= out + SWEEP:
                return start
        return None

    def rate_corrections(self, flips):
        """Cycles in which single flips of rate memory words count in RATE_ECC_COUNT.

        Each flip is (cycle, readout, word, coded), where coded is false for a
        flip of a pad bit, which no visit sees. A flip is counted in the
        write-back cycle v + 2 of the first visit v after it that has an effect,
        whether that visit uses the word or overwrites it, unless the visit
        takes the words as after the global reset.
        """
        counted = []
        taken = set()
        for cycle, readout, word, coded in sorted(flips):
            offset = (cycle - readout) % SWEEP
            if offset < 3 or offset > SWEEP - 3:
                raise ValueError("rate word flip at %d is too close to a visit of readout %d" % (cycle, readout))
            visit = cycle + SWEEP - offset

            # Skip the visits that a monitor reset leaves without effect
            while visit < self.end and self._lost(visit):
                visit += SWEEP
            if (visit, readout, word) in taken:
                raise ValueError("two flips of rate word %d of readout %d before visit %d" % (word, readout, visit))
            taken.add((visit, readout, word))
            if visit >= self.end or visit <= SWEEP or not coded:
                continue

            # Skip the first visits of a local reset early after the global reset
            start = self._local_reset_of(visit)
            if start is not None and start < SWEEP + 3:
                continue
            counted.append(visit + 2)
        return sorted(counted)

    def status_during(self, readout, cycle):
        """(last count, hot, dead, stuck) during a cycle, each visit in effect from v + 3."""
        return self.status_at(readout, cycle - VISIT_EFFECT + 1)

    def status_at(self, readout, cycle):
        """(last count, hot, dead, stuck) during a cycle."""
        value = (0, 0, 0, 0)
        for visit, *rest in self.status_history[readout]:
            if visit < cycle:
                value = tuple(rest)
            else:
                break
        return value


def ecc_count_at(corrections, access):
    """Value of a corrected-error count read with a given access cycle."""
    return bisect_right(corrections, access - 2)


def effective_mask_fn(cfg, masks, readout):
    override = cfg.override[readout]
    if override == FORCE_OFF:
        return lambda n: True
    if override != AUTO or not masks.changes[readout]:
        return lambda n: False
    return lambda n: bool(masks.auto_at(readout, n))


def tile_unavailable(cfg, masks, tile, end):
    """Intervals of the registered unavailable flag."""
    ma = effective_mask_fn(cfg, masks, 2 * tile)
    mb = effective_mask_fn(cfg, masks, 2 * tile + 1)
    points = sorted({0} | {c for c, _ in masks.changes[2 * tile]} | {c for c, _ in masks.changes[2 * tile + 1]})
    out = []
    for i, start in enumerate(points):
        stop = points[i + 1] if i + 1 < len(points) else end
        if ma(start) and mb(start):
            out.append((start + 1, stop + 1))
    return merge(out)
