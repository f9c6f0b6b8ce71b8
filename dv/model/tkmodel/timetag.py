# PPS-disciplined time tag


class TimeTag:
    """Time tag state during every cycle, kept as a list of segments.

    Each segment starts at a cycle with (sec, cyc, flywheel, nominal) and runs
    until the next one; within a segment cyc counts up and, while flywheeling,
    wraps at the nominal period. A change (cycle, nominal, tolerance) is used
    by the transitions from its cycle on.
    """

    def __init__(self, nominal, tolerance, pps_changes, mtime_strobes, end, changes=()):
        self.nominal = nominal
        self.tolerance = tolerance
        self.changes = sorted(changes)
        self.end = end
        self.early = 0
        self.steps = 0
        self.segments = []
        edges = []
        level = 0
        for cycle, value in pps_changes:
            if value and not level:
                edges.append(cycle + 2)
            level = value
        self.edges = edges
        self._run(edges, sorted(mtime_strobes))

    def _advance(self, target):
        """Step without an edge and with fixed limits up to the target cycle."""
        nominal, tol = self.limits
        while self.n < target:
            if not self.fly:
                limit = nominal + tol

                # Find the first transition with c = cyc + 1 above the limit
                start_fly = self.n + max(0, limit - self.cyc)
                if start_fly < target:
                    count = self.cyc + (start_fly - self.n) + 1
                    self.n = start_fly + 1
                    self.cyc, self.sec, self.fly = count - nominal, self.sec + 1, True
                    self.last_edge = None
                    self.segments.append((self.n, self.sec, self.cyc, self.fly, nominal))
                    continue
                self.cyc += target - self.n
                self.n = target
            else:
                # A count at or above a lowered nominal wraps in the next transition
                wrap = self.n + max(0, nominal - 1 - self.cyc)
                if wrap < target:
                    self.n = wrap + 1
                    self.cyc, self.sec = 0, self.sec + 1
                    self.segments.append((self.n, self.sec, self.cyc, self.fly, nominal))
                    continue
                self.cyc += target - self.n
                self.n = target

    def _run(self, edges, strobes):
        self.limits = (self.nominal, self.tolerance)
        self.sec, self.cyc, self.fly = 0, 0, False
        self.last_edge = None
        self.n = 0
        pending = None
        strobe_i = 0
        self.segments.append((0, self.sec, self.cyc, self.fly, self.nominal))

        # Take limit changes before an edge of the same cycle
        points = sorted([(cycle, 0, (nominal, tol)) for cycle, nominal, tol in self.changes] +
                        [(edge, 1, None) for edge in edges])
        final = self.end + 1
        for cycle, kind, limits in points:
            if cycle > self.end:
                if kind == 1:
                    final = cycle
                    break
                continue
            self._advance(cycle)
            if kind == 0:
                self.limits = limits
                self.segments.append((self.n, self.sec, self.cyc, self.fly, limits[0]))
                continue
            edge = cycle
            nominal, tol = self.limits

            # Take the pending mission time held during the edge cycle
            while strobe_i < len(strobes) and strobes[strobe_i][0] < edge:
                pending = strobes[strobe_i][1] & 0x1FFFFF
                strobe_i += 1
            c = self.cyc + 1
            if not self.fly:
                if c >= nominal - tol:
                    self.sec = pending if pending is not None else self.sec + 1
                    pending = None
                    self.cyc = 0
                else:
                    self.early += 1
                    self.cyc = c
            else:
                last_edge = self.last_edge
                if last_edge is not None and nominal - tol <= edge - last_edge <= nominal + tol:
                    if pending is not None:
                        self.sec = pending
                        pending = None
                    elif c >= nominal >> 1:
                        self.sec += 1
                    self.cyc = 0
                    self.fly = False
                    self.steps += 1
                    self.last_edge = None
                else:
                    self.last_edge = edge
                    self.cyc = c if c < nominal else 0
                    if c >= nominal:
                        self.sec += 1
            self.n = edge + 1
            self.sec &= 0x1FFFFF
            self.segments.append((self.n, self.sec, self.cyc, self.fly, nominal))
        self._advance(final)

    def _segment(self, cycle):
        lo, hi = 0, len(self.segments) - 1
        while lo < hi:
            mid = (lo + hi + 1) // 2
            if self.segments[mid][0] <= cycle:
                lo = mid
            else:
                hi = mid - 1
        return self.segments[lo]

    def at(self, cycle):
        start, sec, cyc, fly, nominal = self._segment(cycle)
        cyc += cycle - start

        # A segment that starts at or above its nominal lasts one cycle
        if fly and cycle > start:
            sec += cyc // nominal
            cyc %= nominal
        return ((sec & 0x1FFFFF) << 27) | cyc, fly

    def flywheel_in(self, low, high):
        for i, (start, _, _, fly, _) in enumerate(self.segments):
            stop = self.segments[i + 1][0] if i + 1 < len(self.segments) else self.end + 1
            if fly and start <= high and stop > low:
                return True
        return False

    def flywheel_at(self, cycle):
        return self._segment(cycle)[3]
