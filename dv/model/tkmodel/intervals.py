# Boolean signals as sorted lists of half-open cycle intervals

from bisect import bisect_right


def merge(intervals):
    out = []
    for start, end in sorted(intervals):
        if end <= start:
            continue
        if out and start <= out[-1][1]:
            if end > out[-1][1]:
                out[-1][1] = end
        else:
            out.append([start, end])
    return [tuple(x) for x in out]


def shift(intervals, offset):
    return [(a + offset, b + offset) for a, b in intervals]


def stretch(intervals, length):
    """x_s(n + 1) = OR of x(n - j), j < length, returned one cycle late."""
    return merge([(a + 1, b + length) for a, b in intervals])


def clip(intervals, low, high):
    return merge([(max(a, low), min(b, high)) for a, b in intervals])


def union(*lists):
    allv = []
    for lst in lists:
        allv.extend(lst)
    return merge(allv)


def intersect(first, second):
    out = []
    i = j = 0
    while i < len(first) and j < len(second):
        start = max(first[i][0], second[j][0])
        end = min(first[i][1], second[j][1])
        if start < end:
            out.append((start, end))
        if first[i][1] < second[j][1]:
            i += 1
        else:
            j += 1
    return out


class Lookup:
    """Point and range queries on one interval list."""

    def __init__(self, intervals):
        self.intervals = intervals
        self.starts = [a for a, _ in intervals]

    def at(self, cycle):
        i = bisect_right(self.starts, cycle) - 1
        return i >= 0 and cycle < self.intervals[i][1]

    def overlaps(self, low, high):
        """True when any cycle of [low, high] is set."""
        i = bisect_right(self.starts, high) - 1
        return i >= 0 and self.intervals[i][1] > low

    def rises_in(self, low, high):
        i = bisect_right(self.starts, low - 1)
        out = []
        while i < len(self.starts) and self.starts[i] <= high:
            out.append(self.starts[i])
            i += 1
        return out
