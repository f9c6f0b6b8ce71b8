# Gamma, charged-particle and noise event generators

from bisect import bisect_left

import numpy as np

from . import config as C

LINK_PHASE = 8


def frame_slot(link, cycle):
    """First frame cycle of a link at or after a cycle."""
    phase = link % 8
    return cycle + (phase - cycle) % 8


def tiles_of_tower(view, tower):
    return [t for t in range(C.N_TILES) if view.veto_map[t] >> tower & 1]


class Generator:
    """Places physics and noise on the ports of one case."""

    def __init__(self, stim, seed):
        self.stim = stim
        self.rng = np.random.default_rng(seed)
        self.view = stim.active.view()
        self.ro_busy = [[] for _ in range(C.N_RO)]
        self.frame_used = [set() for _ in range(C.N_TOWERS)]
        self.log = []

    def track_frame(self, link, cycle, x, y, low, high, flags=0, error=None):
        frame = frame_slot(link, cycle)
        while frame in self.frame_used[link] or frame - 8 in self.frame_used[link] or frame + 8 in self.frame_used[link]:
            frame += 8
        self.frame_used[link].add(frame)
        self.stim.frame(frame, link, flags, x, y, low, high, error)
        return frame

    def claim(self, readout, start, stop):
        """Reserve a readout span, with room for the holdoff on both sides."""
        guard = self.view.holdoff[readout] + self.view.width[readout] + 4
        spans = self.ro_busy[readout]
        i = bisect_left(spans, (start,))
        for j in (i - 1, i):
            if 0 <= j < len(spans) and spans[j][0] < stop + guard and start < spans[j][1] + guard:
                return False
        spans.insert(i, (start, stop))
        return True

    def readout_pulse(self, readout, cycle, width):
        if not self.claim(readout, cycle, cycle + width):
            return False
        self.stim.pulse(readout, cycle, width)
        return True

    def tile_hit(self, tile, cycle, skew=0):
        """Both readouts of a tile, B late by skew cycles; returns the t0 seen from the tile."""
        view = self.view
        width_a = view.width[2 * tile]
        width_b = view.width[2 * tile + 1]
        ok_a = self.readout_pulse(2 * tile, cycle, width_a + 2)
        ok_b = self.readout_pulse(2 * tile + 1, cycle + skew, width_b + 2)
        return ok_a and ok_b

    def layers(self, first, count):
        bits = 0
        for i in range(first, min(8, first + count)):
            bits |= 1 << i
        return bits

    def gamma(self, tower, cycle, energy=None):
        """Pair conversion in a tower: a track from its first layer down and a calorimeter deposit."""
        rng = self.rng
        first = int(rng.integers(0, 6))
        span = int(rng.integers(3, 9 - first)) if first < 6 else 3
        bits = self.layers(first, span)
        extra = int(rng.integers(0, 256)) & ~bits & (0xFF << min(first + span, 8)) & 0xFF
        energy = float(rng.uniform(10, 300)) if energy is None else energy
        low = min(255, int(energy * 0.6 + rng.uniform(0, 8)))
        high = min(255, int(max(0.0, energy - 60) * 0.8))
        frame = self.track_frame(tower, cycle, bits | (extra & 0x55), bits | (extra & 0xAA), low, high)
        self.log.append(("gamma", tower, frame))
        return frame

    def charged(self, tower, cycle, tile_index=None, offset=1, skew=0, high=0):
        """Charged particle: a tile of the tower's veto set and a straight track with a MIP deposit."""
        rng = self.rng
        view = self.view
        frame = frame_slot(tower, cycle)
        while frame in self.frame_used[tower] or frame - 8 in self.frame_used[tower] or frame + 8 in self.frame_used[tower]:
            frame += 8
        tiles = tiles_of_tower(view, tower)
        tile = tiles[int(rng.integers(0, len(tiles)))] if tile_index is None else tile_index
        width = max(view.width[2 * tile], view.width[2 * tile + 1])
        rise = frame + 12 + view.tower_delay[tower]
        line = rise - (width + 5 + view.tile_delay[tile]) - offset
        self.tile_hit(tile, line, skew)
        self.frame_used[tower].add(frame)
        low = int(rng.integers(18, 40))
        self.stim.frame(frame, tower, 0, 0xFF, 0xFF, low, high)
        self.log.append(("charged", tower, frame, tile))
        return frame

    def dark_pulses(self, readouts, rate_hz, start, stop, width=None, clock_hz=96e6):
        """Poisson dark pulses on each readout at a given rate."""
        rng = self.rng
        count = 0
        mean = clock_hz / rate_hz
        for r in readouts:
            t = start + int(rng.exponential(mean))
            while t < stop:
                w = int(rng.integers(1, 4)) + self.view.width[r] if width is None else width
                if self.readout_pulse(r, t, w):
                    count += 1
                t += max(1, int(rng.exponential(mean)))
        return count

    def chatter(self, readout, start, stop, high=1, low=1):
        """A discriminator toggling fast."""
        t = start
        while t + high < stop:
            self.stim.pulse(readout, t, high)
            t += high + low
        self.claim(readout, start, stop)

    def stuck(self, readout, cycle):
        self.stim.ro_set(cycle, readout, 1)
        self.claim(readout, cycle, 1 << 40)
