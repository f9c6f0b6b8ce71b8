# PPS-disciplined time tag


class TimeTag:
    """Time tag state during every cycle, kept as a list of segments.

    Each segment starts at a cycle with (sec, cyc, flywheel) and runs until the
    next one; within a segment cyc counts up and, while flywheeling, wraps at
    the nominal period.
    """

    def __init__(self, nominal, tolerance, pps_changes, mtime_strobes, end):
        self.nominal = nominal
        self.tolerance = tolerance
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

    def _run(self, edges, strobes):
        nominal, tol = self.nominal, self.tolerance
        sec, cyc, fly = 0, 0, False
        pending = None
        strobe_i = 0
        last_edge = None
        n = 0
        self.segments.append((0, sec, cyc, fly))
        for edge in edges + [None]:
            target = self.end + 1 if edge is None else edge
            # advance without an edge up to the edge cycle
            while n < target:
                if not fly:
                    limit = nominal + tol
                    # cycle at which c = cyc + 1 first exceeds the limit
                    start_fly = n + (limit - cyc)
                    if start_fly < target:
                        n = start_fly + 1
                        cyc, sec, fly = cyc + (limit - cyc) + 1 - nominal, sec + 1, True
                        last_edge = None
                        self.segments.append((n, sec, cyc, fly))
                        continue
                    cyc += target - n
                    n = target
                else:
                    wrap = n + (nominal - 1 - cyc)
                    if wrap < target:
                        n = wrap + 1
                        cyc, sec = 0, sec + 1
                        self.segments.append((n, sec, cyc, fly))
                        continue
                    cyc += target - n
                    n = target
            if edge is None or edge > self.end:
                break
            # pending mission time held during the edge cycle
            while strobe_i < len(strobes) and strobes[strobe_i][0] < edge:
                pending = strobes[strobe_i][1] & 0x1FFFFF
                strobe_i += 1
            c = cyc + 1
            if not fly:
                if c >= nominal - tol:
                    sec = pending if pending is not None else sec + 1
                    pending = None
                    cyc = 0
                else:
                    self.early += 1
                    cyc = c
            else:
                if last_edge is not None and nominal - tol <= edge - last_edge <= nominal + tol:
                    if pending is not None:
                        sec = pending
                        pending = None
                    elif c >= nominal >> 1:
                        sec += 1
                    cyc = 0
                    fly = False
                    self.steps += 1
                    last_edge = None
                else:
                    last_edge = edge
                    cyc = c if c < nominal else 0
                    if c >= nominal:
                        sec += 1
            n = edge + 1
            self.segments.append((n, sec & 0x1FFFFF, cyc, fly))
            sec &= 0x1FFFFF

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
        start, sec, cyc, fly = self._segment(cycle)
        cyc += cycle - start
        if fly:
            sec += cyc // self.nominal
            cyc %= self.nominal
        return ((sec & 0x1FFFFF) << 27) | cyc, fly

    def flywheel_in(self, low, high):
        for i, (start, _, _, fly) in enumerate(self.segments):
            stop = self.segments[i + 1][0] if i + 1 < len(self.segments) else self.end + 1
            if fly and start <= high and stop > low:
                return True
        return False

    def flywheel_at(self, cycle):
        return self._segment(cycle)[3]
