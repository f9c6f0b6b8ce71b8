# Spike encoder and the two neuron layers

import numpy as np

from .config import N_CORES, N_NPC, N_OUT, N_SPK

TICK = 16
PEND_MAX = 3
MEMBRANE_MIN = -32768
MEMBRANE_MAX = 32767


def signed6(value):
    value &= 0x3F
    return value - 64 if value & 0x20 else value


def encode_row(source, weights):
    data = source & 0xFF
    for i, weight in enumerate(weights):
        data |= (weight & 0x3F) << (8 + 6 * i)
    return data


def decode_row(data):
    return data & 0xFF, [signed6(data >> (8 + 6 * i)) for i in range(N_NPC)]


class WeightMemory:
    """Stored weight rows; a row never written reads as zero."""

    def __init__(self):
        self.l1 = {}
        self.l2 = {}

    def write(self, layer, index, row, data):
        (self.l2 if layer else self.l1)[(index, row)] = data & ((1 << 56) - 1)

    def arrays(self):
        sources = np.zeros((N_CORES, 64), dtype=np.int64)
        w1 = np.zeros((N_CORES, 64, N_NPC), dtype=np.int64)
        w2 = np.zeros((N_OUT, N_CORES, N_NPC), dtype=np.int64)
        for (core, row), data in self.l1.items():
            source, weights = decode_row(data)
            sources[core, row] = source
            w1[core, row] = weights
        for (neuron, row), data in self.l2.items():
            if row < N_CORES:
                w2[neuron, row] = decode_row(data)[1]
        return sources, w1, w2


def encode_spikes(rises, held, flushes, end, resets=()):
    """Pending-count encoder over every input.

    rises[i] is the sorted list of rising-edge cycles of spike input i, held is
    the Lookup of the cycles in which the neural path is held, and resets are the
    [start, stop) spans of encoder resets with their settle time. Returns the
    spikes per tick, the ticks with an overflow and the total of dropped hits.
    """
    spikes = {}
    overflow = set()
    dropped = 0
    flush_list = sorted(flushes)
    flush_set = set(flushes)
    reset_list = sorted(resets)

    # Pending counts clear in every held, flush, reset and settle cycle, whose hits
    # are ignored. A tick that meets a reset sends nothing. Its cycles after the
    # settle count hits as usual, and its last cycle still takes one from a pending
    # count, because only the output of a held tick is suppressed.
    def reset_between(low, high):
        return any(a <= high and low <= b - 1 for a, b in reset_list)

    def in_reset(n):
        return any(a <= n < b for a, b in reset_list)

    def cleared_between(low, high):
        if held.overlaps(low, high) or reset_between(low, high):
            return True
        return any(low <= f <= high for f in flush_list)

    def tick_held(k):
        return reset_between(k * TICK, k * TICK + TICK - 1)

    for index, cycles in enumerate(rises):
        pc = 0
        last = -1
        for n in list(cycles) + [None]:
            stop = end if n is None else n
            # drain tick ends between the last cycle and this one
            tick_end = (last + 1) // TICK * TICK + TICK - 1
            while pc > 0 and tick_end < stop:
                if cleared_between(last + 1, tick_end):
                    pc = 0
                    break
                if not tick_held(tick_end // TICK):
                    spikes.setdefault(tick_end // TICK, set()).add(index)
                pc -= 1
                tick_end += TICK
            if pc and cleared_between(last + 1, stop - 1):
                pc = 0
            if n is None:
                break
            last = n
            if held.at(n) or in_reset(n) or n in flush_set:
                pc = 0
                continue
            a = pc + 1
            if n % TICK == TICK - 1:
                if not tick_held(n // TICK):
                    spikes.setdefault(n // TICK, set()).add(index)
                a -= 1
            if a > PEND_MAX:
                overflow.add(n // TICK)
                dropped += 1
                a = PEND_MAX
            pc = a
    return spikes, overflow, dropped


# Cycles of each unit's span that hold tick k, from 16k
HOLD_SPANS = ((0, 15), (18, 37), (38, 57))


def tick_held_by(held, tick):
    """Tick held because the path is held in one cycle of the encoder, layer-1 or layer-2 span."""
    base = TICK * tick
    return any(held.overlaps(base + first, base + last) for first, last in HOLD_SPANS)


class NeuronLayers:
    def __init__(self, weights, cfg):
        self.sources, self.w1, self.w2 = weights.arrays()
        self.cfg = cfg
        self.v1 = np.zeros((N_CORES, N_NPC), dtype=np.int64)
        self.rc1 = np.zeros((N_CORES, N_NPC), dtype=np.int64)
        self.v2 = np.zeros(N_OUT, dtype=np.int64)
        self.rc2 = np.zeros(N_OUT, dtype=np.int64)
        self.valid_source = self.sources < N_SPK

    def set_config(self, cfg):
        self.cfg = cfg

    def clear(self):
        self.v1[:] = 0
        self.rc1[:] = 0
        self.v2[:] = 0
        self.rc2[:] = 0

    def idle(self):
        return not (self.v1.any() or self.rc1.any() or self.v2.any() or self.rc2.any())

    @staticmethod
    def update(v, rc, current, leak, threshold, reset, refractory):
        t = v - (v >> leak) + current
        clamped = np.clip(t, MEMBRANE_MIN, MEMBRANE_MAX)
        refr = rc > 0
        fire = (~refr) & (clamped >= threshold)
        new_v = np.where(refr | fire, reset, clamped)
        new_rc = np.where(refr, rc - 1, np.where(fire, refractory, rc))
        return new_v, new_rc, fire

    def tick(self, spike_inputs, lost=()):
        cfg = self.cfg
        vector = np.zeros(N_SPK + 1, dtype=bool)
        if spike_inputs:
            vector[list(spike_inputs)] = True
        gate = vector[np.where(self.valid_source, self.sources, N_SPK)]

        # Drop the uncorrectable rows from the sums
        w1, w2 = self.w1, self.w2
        if lost:
            w1 = w1.copy()
            w2 = w2.copy()
            for layer, index, row in lost:
                if layer:
                    if row < N_CORES:
                        w2[index, row] = 0
                else:
                    w1[index, row] = 0
        current1 = (w1 * gate[:, :, None]).sum(axis=1)
        leak = np.array(cfg.core_leak)[:, None]
        threshold = np.array(cfg.core_threshold)[:, None]
        reset = np.array(cfg.core_reset)[:, None]
        refractory = np.array(cfg.core_refractory)[:, None]
        self.v1, self.rc1, fire1 = self.update(self.v1, self.rc1, current1, leak, threshold, reset, refractory)
        current2 = (w2 * fire1[None, :, :]).sum(axis=(1, 2))
        self.v2, self.rc2, fire2 = self.update(
            self.v2, self.rc2, current2, cfg.l2_leak, cfg.l2_threshold, cfg.l2_reset, cfg.l2_refractory
        )
        out = 0
        for n in range(N_OUT):
            if fire2[n]:
                out |= 1 << n
        l1 = 0
        flat = fire1.reshape(-1)
        for i in range(flat.size):
            if flat[i]:
                l1 |= 1 << i
        return out, l1


# Cycles from the marking read of a row to its core being invalid, to WEIGHT_ECC,
# to NN_INVALID and to the uncorrectable half of NN_ECC_COUNT
MARK_DELAY = 4
FAULT_RAISE = 5
INVALID_READ = 5
COUNT_READ = 6

# Corrected rows count in NN_ECC_COUNT from two cycles after the write-back
CORRECTED_READ = 2

# A flip this close to a read has no specified outcome
SLOT_MARGIN = 3


def row_slot(layer, row, tick):
    """Cycle in which a weight row is read for a tick (layer-1 row j at phase j div 4, layer-2 row r at phase 4 + r)."""
    if layer:
        return TICK * (tick + 2) + 4 + row
    return TICK * (tick + 1) + (row >> 2)


def row_position(layer, row):
    return row if layer else row >> 2


def write_slot(layer, row, request):
    """First slot of a row at least 4 cycles after the PENABLE cycle of a write command that starts at request."""
    phase = (4 + row) % TICK if layer else row >> 2
    enable = request + 1
    cycle = enable + 4
    return cycle + (phase - cycle) % TICK


class LostRow:
    """A weight row made uncorrectable by two flips between two of its reads.

    The first read after the flips, in cycle n of tick k, marks the row. Ticks k
    to t - 1, t being the first tick read at or after the rewrite, get nothing
    from the row and carry WEIGHT_UNCORR and CORE_INVALID. Tick k - 1 carries
    CORE_INVALID too when the row's position is 0 or 1.
    """

    def __init__(self, layer, index, row, flips):
        self.layer = layer
        self.index = index
        self.row = row
        self.flips = sorted(flips)
        self.rewrite = None
        tick = (self.flips[0] - TICK * 3) // TICK
        while row_slot(layer, row, tick) < self.flips[-1]:
            tick += 1
        self.first_tick = tick
        self.mark_slot = row_slot(layer, row, tick)
        before = row_slot(layer, row, tick - 1)
        if self.flips[0] - before < SLOT_MARGIN or self.mark_slot - self.flips[-1] < SLOT_MARGIN:
            raise ValueError("weight row flips at %s too close to the reads at %d and %d" % (self.flips, before, self.mark_slot))
        self.mark = self.mark_slot + MARK_DELAY
        self.fault = self.mark_slot + FAULT_RAISE

    @property
    def position(self):
        return row_position(self.layer, self.row)

    def rewritten(self, request):
        self.rewrite = write_slot(self.layer, self.row, request)

    def lost(self, tick):
        """The row gives nothing to the sums of a tick and flags WEIGHT_UNCORR."""
        if tick < self.first_tick:
            return False
        return self.rewrite is None or row_slot(self.layer, self.row, tick) < self.rewrite

    def invalid(self, tick):
        """The row flags CORE_INVALID in a tick."""
        if tick == self.first_tick - 1:
            return self.position <= 1
        return self.lost(tick)

    def invalid_at(self, access):
        """The row's core or output neuron reads as invalid in NN_INVALID."""
        if access < self.mark_slot + INVALID_READ:
            return False
        return self.rewrite is None or access < self.rewrite + 1

    def counted_at(self, access):
        return access >= self.mark_slot + COUNT_READ


def nn_invalid_at(lost_rows, access):
    """NN_INVALID read in an access cycle (bit 16 layer + core or output neuron)."""
    value = 0
    for row in lost_rows:
        if row.invalid_at(access):
            value |= 1 << (16 * row.layer + row.index)
    return value


def nn_ecc_count_at(lost_rows, access, writebacks=()):
    """NN_ECC_COUNT read in an access cycle, from the marked rows and the write-back cycles of corrected rows."""
    corrected = sum(1 for cycle in writebacks if access >= cycle + CORRECTED_READ)
    uncorrectable = sum(1 for row in lost_rows if row.counted_at(access))
    return (uncorrectable & 0xFFFF) << 16 | corrected & 0xFFFF


def weight_faults(lost_rows):
    """WEIGHT_ECC raise cycles by layer, one for the rows of a layer marked in one cycle."""
    return sorted({(row.fault, row.layer) for row in lost_rows})


def nn_window(t0, window):
    """Ticks whose outputs join an event opened at t0."""
    return range((t0 - 2) // TICK, (t0 + window - 1) // TICK + 1)
