# Watchdog, local resets, fault log and safe mode

from . import config as C
from .crc import crc32_words
from .neural import nn_window

COND, LINK, HEALTH, COINC, SPIKE, L1, L2, TRIGGER, CFG, EVT_OUT, COUNT = range(11)
N_UNITS = 11
UNIT_NAMES = ["cond", "link", "health", "coinc", "spike", "l1", "l2", "trigger", "cfg", "evt_out", "count"]
SAFE_UNIT = 15

WATCHDOG, CFG_ECC, CFG_CRC, WEIGHT_ECC, SAFE_MODE, FLIGHT_ECC = 1, 2, 3, 4, 5, 6

RESET_CYCLES = 16
SETTLE_CYCLES = 128
SPAN = RESET_CYCLES + SETTLE_CYCLES
FAULT_DEPTH = 32
DEFAULT_TIMEOUT = 4096

# Units whose reset or settle inhibits windows, and those whose span is dead
INHIBIT_UNITS = (COND, LINK, COINC, TRIGGER)
DEAD_UNITS = (COND, LINK, COINC, TRIGGER, EVT_OUT)
DECISION_UNITS = (TRIGGER, EVT_OUT)

# Cycles after a front-end reset settles in which its unknown marks can still reach a window
FRONT_TAIL = 128

# A stuck hook lands within two cycles of its call. The forced beat is released
# after that, so the release fixes the last beat
STUCK_LATE = 2
HOOK_LANDS = STUCK_LATE + 2

# SAFE_MODE is raised in cycle d + 2 of a safe sequence that starts out of safe mode
SAFE_RAISE = 2

IRQ_LATE = 2

class WatchdogError(Exception):
    pass


def safe_entries(model):
    """Cycles in which SAFE_MODE is raised, by the safe sequences that enter safe mode."""
    out = []
    safe = False
    for commit in model.commits:
        if commit.safe:
            if not safe:
                out.append(commit.drain + SAFE_RAISE)
            safe = True
        elif commit.host:
            safe = False
    return out


def fault_rank(unit, cause):
    """Order of faults raised in one cycle."""
    if cause == WATCHDOG:
        return unit
    if cause == WEIGHT_ECC:
        return N_UNITS + 2 + (unit == L2)
    order = {CFG_ECC: 0, CFG_CRC: 1, FLIGHT_ECC: 4, SAFE_MODE: 5}
    return N_UNITS + order[cause]


class FaultLog:
    """Raised faults, written one per cycle in rank order, never popped during a case."""

    def __init__(self):
        self.raised = []

    def raise_fault(self, cycle, unit, cause, late=0):
        self.raised.append((cycle, fault_rank(unit, cause), unit, cause, late))

    def entries(self):
        written = []
        dropped = 0
        waiting = []
        free = None
        for cycle, _, unit, cause, late in sorted(self.raised):
            source = (unit, cause)
            slot = cycle if free is None else max(cycle, free)
            if any(s == source and w > cycle for s, w in waiting):
                dropped += 1
                continue
            if len(written) >= FAULT_DEPTH:
                dropped += 1
                continue
            written.append((slot, unit, cause, late))
            waiting.append((source, slot))
            free = slot + 1
        return written, dropped


class Reset:
    def __init__(self, unit, start, late, held=None):
        self.unit = unit
        self.start = start
        self.late = late
        self.held = held

    @property
    def span(self):
        """Reset and settle cycles, wide enough for a late start."""
        return (self.start, self.start + self.late + SPAN)

    def holds(self, cycle):
        low, high = self.span
        return low <= cycle < high


def builtin_set(active):
    """Reset values of every field, with the ground overrides of the active set."""
    cfg = C.Config()
    for t in range(C.N_TILES):
        addr = C.TILE + 8 * t
        keep = active.words[addr] & (3 << 12 | 3 << 28)
        cfg.words[addr] = (cfg.words[addr] & ~(3 << 12 | 3 << 28)) | keep
    return cfg


class Watchdog:
    def __init__(self, stim):
        self.stim = stim
        active = stim.active
        self.timeouts = [self._timeout(active, u) for u in range(N_UNITS)]
        self.limit = active.field(C.WD_CTRL, 0, 4)
        self.window = active.field(C.WD_CTRL, 8, 24)
        self.resets = self._resets()
        self.safe_loads = self._safe_mode()
        self.cuts = []
        self.unsure_ticks = set()
        self.inhibit_spans = [r.span for r in self.resets if r.unit in INHIBIT_UNITS]
        self.dead_spans = [r.span for r in self.resets if r.unit in DEAD_UNITS]
        self.dead_spans += [(r.held, r.start) for r in self.resets if r.held is not None]
        self.unavailable_spans = [r.span for r in self.resets if r.unit == COND]
        self.spike_spans = [r.span for r in self.resets if r.unit == SPIKE]
        self.health_resets = [r.start for r in self.resets if r.unit == HEALTH]

    @staticmethod
    def _timeout(active, unit):
        addr = C.WD_TIMEOUT + 4 * unit
        if addr in active.words:
            return active.field(addr, 0, 16)
        return DEFAULT_TIMEOUT

    # Reset starts from the forced heartbeats and the stuck-state hooks
    def _resets(self):
        commands = sorted(getattr(self.stim, "heartbeats", []))
        stucks = sorted(getattr(self.stim, "stucks", []))
        resets = []
        for unit in range(N_UNITS):
            timeout = self.timeouts[unit]
            mine = [(c, 0 if level == "free" else 1, level) for c, u, level in commands if u == unit]
            mine += [(c, 2, "stuck") for c, u in stucks if u == unit]
            high_since = None
            stuck_at = None
            restart = 0
            for cycle, _, level in sorted(mine):
                if level == "high":
                    high_since = cycle
                    continue
                if level == "stuck":
                    if high_since is None or high_since >= cycle:
                        raise WatchdogError("unit %d stuck at %d without a forced beat over the hook" % (unit, cycle))
                    stuck_at = cycle
                    continue
                if level == "free" and stuck_at is None:
                    if high_since is None:
                        raise WatchdogError("unit %d heartbeat freed at %d without being forced high" % (unit, cycle))
                    high_since = None
                    continue

                # Forced low after forced high, or freed once the stuck state has landed
                if level == "low" and (high_since is None or high_since >= cycle):
                    raise WatchdogError("unit %d heartbeat low at %d without a known last beat" % (unit, cycle))
                if level == "free" and cycle - stuck_at < HOOK_LANDS:
                    raise WatchdogError("unit %d freed at %d before its stuck state lands" % (unit, cycle))
                last = cycle - 1
                if last < restart:
                    raise WatchdogError("unit %d: last beat at %d before its timer restarts" % (unit, last))

                # A trigger stuck on its deadtime count stays dead until its reset
                held = stuck_at if level == "free" and unit == TRIGGER else None
                resets.append(Reset(unit, last + timeout + 1, 0, held))
                restart = last + timeout + 1 + SPAN
                high_since = None
                stuck_at = None
        resets.sort(key=lambda r: r.start)
        for a in resets:
            for b in resets:
                if a is not b and a.start <= b.start < a.start + a.late + RESET_CYCLES + 2:
                    raise WatchdogError("local resets of units %d and %d overlap" % (a.unit, b.unit))
        return resets

    # Safe-mode requests from repeated resets, with the set each one loads
    def _safe_mode(self):
        loads = []
        if self.limit == 0 or self.window == 0:
            return loads
        # A new WD_WINDOW above the running count lets the first period run on to its length,
        # so the periods keep the phase of the global reset only if the setup commit loads it early
        if self.window != C.Config().field(C.WD_CTRL, 8, 24) and self.window <= self.stim.origin:
            raise WatchdogError("WD_WINDOW of %d loaded after its first period may have ended" % self.window)
        counts = {}
        for reset in self.resets:
            if loads:
                raise WatchdogError("local reset at %d after the safe load, whose set changes WD_CTRL" % reset.start)
            if reset.late:
                low, high = (reset.start - 1) // self.window, (reset.start + reset.late - 1) // self.window
                if low != high:
                    raise WatchdogError("reset at %d may fall in either watchdog period" % reset.start)
            period = (reset.start - 1) // self.window
            counts[period] = counts.get(period, 0) + 1
            if counts[period] >= self.limit:
                active = self.stim.active
                for cycle, cfg in self.stim.timed_commits:
                    if cycle < reset.start and cfg is not None:
                        active = cfg
                loads.append((reset.start, builtin_set(active)))
                counts = {}
        return loads

    # Hooks of the block model
    def window_flags(self, t0, last_cycle, summary):
        """Summary bits that a local reset adds to a window, refusing windows whose flags depend on internal timing."""
        flags = 0
        for reset in self.resets:
            low, high = reset.span
            if reset.unit == COINC and not reset.late and t0 < low and low + 1 <= last_cycle:
                if summary & (1 << C.TRACK_CLEAR | 1 << C.TRACK):
                    raise WatchdogError("window at %d with a track is open at a coincidence reset" % t0)
                flags |= 1 << C.UNKNOWN_TOWER | 1 << C.UNKNOWN_VETO
                continue
            if reset.unit in (COND, LINK) and not reset.late:
                continue
            if reset.unit in (COND, LINK, COINC):
                high += FRONT_TAIL
            elif reset.unit != TRIGGER:
                continue
            if t0 < high and low <= last_cycle + 1:
                raise WatchdogError(
                    "window at %d meets the local reset of unit %s at %d, move the event"
                    % (t0, UNIT_NAMES[reset.unit], reset.start)
                )
        return flags

    def neural_held(self, tick):
        """Held ticks of the neural path; a tick that a late reset may or may not hold is noted."""
        base = 16 * tick
        spans = {SPIKE: (base, base + 15), L1: (base + 18, base + 37), L2: (base + 38, base + 57)}
        held = False
        for reset in self.resets:
            if reset.unit in spans:
                first, last = spans[reset.unit]
                low, high = reset.span
                if low <= last and first < high:
                    held = True
                    if not (reset.start + reset.late <= last and first < reset.start + SPAN):
                        self.unsure_ticks.add(tick)
        return held

    def decision_dead(self, decision):
        for reset in self.resets:
            if reset.held is not None and reset.held <= decision - 1 < reset.start:
                if decision - 1 <= reset.held + STUCK_LATE:
                    raise WatchdogError("decision at %d near the landing of a stuck hook" % decision)
                return True
            if reset.unit in DECISION_UNITS:
                low, high = reset.span
                if reset.late and (low <= decision - 1 < low + reset.late or high - reset.late <= decision - 1 < high):
                    raise WatchdogError("decision at %d near the edge of a late reset" % decision)
                if reset.holds(decision - 1):
                    return True
        return False

    def deadtime(self, accept, deadtime):
        """Accept deadtime, cut where a trigger reset clears it; the reset span is dead from there on."""
        for reset in self.resets:
            if reset.unit == TRIGGER and accept < reset.start <= accept + deadtime:
                return reset.start - accept
        return deadtime

    def after_decisions(self, model):
        for event in model.events:
            if event.klass != C.DEAD and self.unsure_ticks.intersection(nn_window(event.t0, event.window)):
                raise WatchdogError("event at %d may or may not carry NEURAL_HELD, move it" % event.t0)
        self._cut_messages(model)

    # Messages cut by a reset of the event output
    def _cut_messages(self, model):
        self.cuts = []
        accepted = sorted((ev for ev in model.events if ev.message is not None), key=lambda ev: ev.decision)
        policy = sorted(self.stim.tready)
        for reset in self.resets:
            if reset.unit != EVT_OUT:
                continue
            before = [ev for ev in accepted if reset.start - 256 <= ev.decision < reset.start]
            changes = [(c, p) for c, p in policy if c <= reset.start]
            pattern = [p for _, p in changes[-3:]] == ["stall", "ready", "stall"]
            if not before or not pattern and before[-1].decision < reset.start - 64:
                if any(p == "random" for _, p in changes[-1:]):
                    raise WatchdogError("random TREADY at the output reset")
                continue
            if not pattern:
                raise WatchdogError("TREADY must stall, run and stall again before the output reset")
            event = before[-1]
            (stall_from, _), (ready_from, _), (stall_again, _) = changes[-3:]
            if not (stall_from < event.decision and event.decision + 8 < ready_from and stall_again + 8 <= reset.start):
                raise WatchdogError("the message of the event decided at %d is not held by the stall" % event.decision)
            others = [
                ev
                for ev in accepted
                if ev is not event and event.decision - 300 <= ev.decision < reset.start + SPAN + 200
            ]
            if others:
                raise WatchdogError("another message near the cut message")
            sent = stall_again - ready_from + 1
            if not 1 < sent < 8:
                raise WatchdogError("%d words before the cut, choose 2 to 7" % sent)
            words = event.message
            close = crc32_words(words[:sent]) ^ 0xFFFFFFFF
            retry = [words[0] | 2] + words[1:7]
            retry.append(crc32_words(retry))
            event.message = retry
            self.cuts.append((words[1], sent, close))

    # Expected-file lines
    def lines(self, model):
        out = []
        for reset in self.resets:
            out.append("wd_reset %d %d %d" % (reset.unit, reset.start, reset.late))
        # Take each fault from its first possible write cycle, one after its raise
        log = FaultLog()
        for reset in self.resets:
            log.raise_fault(reset.start, reset.unit, WATCHDOG, reset.late)
        for cycle in getattr(model, "crc_faults", []):
            log.raise_fault(cycle + 1, CFG, CFG_CRC)
        for cycle in safe_entries(model):
            log.raise_fault(cycle + 1, SAFE_UNIT, SAFE_MODE)
        for cycle, unit in getattr(model, "weight_faults", []):
            log.raise_fault(cycle + 1, unit, WEIGHT_ECC)
        entries, dropped = log.entries()
        for cycle, unit, cause, late in entries:
            tag, _ = model.time.at(cycle)
            out.append("fault %d %d %X %d" % (unit, cause, tag, late))
        out.append("faults %d %d" % (len(entries), dropped))
        if self.stim.ctrl & 0x100 and entries:
            first = entries[0]
            out.append("irq %d %d" % (first[0], first[3] + IRQ_LATE))
        else:
            out.append("irq -1 0")
        for event_number, sent, close in self.cuts:
            out.append("cut %d %d %08X" % (event_number, sent, close))
        for cycle in getattr(self.stim, "snaps", []):
            tag, _ = model.time.at(cycle)
            out.append("snap %d %X" % (cycle, tag))
        return out

    def registers(self):
        return [(C.WD_RESETS, len(self.resets) & 0xFFFF, 0xFFFF)]
