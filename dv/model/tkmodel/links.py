# Front-end link driver and receiver

from bisect import bisect_right

from .crc import crc8

SYNC = 0xBC
FIRST_SYNC = 8


class LinkDriver:
    """Bytes on one link, as the testbench driver sends them."""

    def __init__(self, link):
        self.link = link
        self.first = FIRST_SYNC + (link - FIRST_SYNC) % 8
        self.frames = {}
        self.seq_skips = []
        self.off = []

    def add_frame(self, cycle, flags, x, y, low, high, error=None):
        if (cycle - self.first) % 8 or cycle < self.first:
            raise ValueError("link %d has no frame at cycle %d" % (self.link, cycle))
        self.frames[cycle] = (flags, x, y, low, high, error)
        if error == "seq_err":
            self.seq_skips.append(cycle)
            self.seq_skips.sort()

    def set_off(self, start, end):
        self.off.append((start, end))
        self.off.sort()

    def is_off(self, cycle):
        for start, end in self.off:
            if start <= cycle < end:
                return True
        return False

    def seq(self, slot_cycle):
        slot = (slot_cycle - self.first) // 8
        skips = bisect_right(self.seq_skips, slot_cycle)
        return (slot + skips) % 16

    def frame_bytes(self, slot_cycle):
        flags, x, y, low, high, error = self.frames.get(slot_cycle, (0, 0, 0, 0, 0, None))
        payload = [(self.seq(slot_cycle) << 4) | (flags & 0xF), x & 0xFF, y & 0xFF, low & 0xFF, high & 0xFF, 0]
        crc = crc8(payload)
        if error == "crc_err":
            crc ^= 1
        sync = 0x00 if error == "sync_err" else SYNC
        return [sync] + payload + [crc]

    def byte(self, cycle):
        if cycle < self.first or self.is_off(cycle):
            return 0
        slot_cycle = cycle - (cycle - self.first) % 8
        return self.frame_bytes(slot_cycle)[cycle - slot_cycle]

    def special_cycles(self):
        out = set(self.frames)
        for start, end in self.off:
            out.add(start)
            out.add(end)
        return sorted(out)


class LinkReceiver:
    """Lock, checks and tower state of one link, from the specification."""

    DELAY = 10

    def __init__(self, driver, end_cycle):
        self.driver = driver
        self.end = end_cycle
        self.segments = []
        self.crc_errors = 0
        self.sync_errors = 0
        self.seq_errors = 0
        self.lock_losses = 0
        self.last_flags = 0
        self.locked = False
        self.run()

    def _set_state(self, cycle, state):
        if self.segments and self.segments[-1][1] == state:
            return
        if self.segments and self.segments[-1][0] == cycle:
            self.segments[-1] = (cycle, state)
        else:
            self.segments.append((cycle, state))

    def _frame(self, cycle):
        data = [self.driver.byte(cycle + i) for i in range(8)]
        good = data[0] == SYNC and crc8(data[1:7]) == data[7]
        return data, good

    def _hunt(self, start):
        cycle = start
        previous = {}
        while cycle + 15 < self.end:
            data, good = self._frame(cycle)
            if good:
                earlier = previous.get(cycle - 8)
                if earlier is not None and (earlier + 1) % 16 == data[1] >> 4:
                    return cycle, data
                previous[cycle] = data[1] >> 4
            cycle += 1
        return None, None

    def run(self):
        driver = self.driver
        specials = driver.special_cycles()
        self._set_state(0, None)
        start = 0
        while True:
            slot, data = self._hunt(start)
            if slot is None:
                self.locked = False
                return
            self.locked = True
            self._accept(slot, data)
            expected = ((data[1] >> 4) + 1) % 16
            bad = 0
            slot += 8
            while slot + 8 <= self.end:
                # skip stretches of clean idle frames
                if bad == 0 and slot % 8 == driver.first % 8:
                    i = bisect_right(specials, slot - 16)
                    limit = specials[i] if i < len(specials) else self.end
                    limit = min(limit, self.end)
                    if self.segments[-1][1] == (1, 0, 0, 0, 0) and limit - slot > 64:
                        jump = (limit - 32 - slot) // 8
                        if jump > 0 and driver.seq(slot) == expected:
                            after = slot + 8 * jump
                            if driver.seq(after) == (expected + jump) % 16:
                                slot = after
                                expected = (expected + jump) % 16
                                self.last_flags = 0
                data, good = self._frame(slot)
                seq = data[1] >> 4
                if data[0] != SYNC:
                    self.sync_errors += 1
                    discard = True
                elif not good:
                    self.crc_errors += 1
                    discard = True
                elif seq != expected:
                    self.seq_errors += 1
                    discard = True
                    expected = seq
                else:
                    discard = False
                if discard:
                    bad += 1
                    self._set_state(slot + self.DELAY, None)
                    expected = (expected + 1) % 16
                    if bad == 4:
                        self.lock_losses += 1
                        self.locked = False
                        start = slot + 1
                        break
                else:
                    bad = 0
                    self._accept(slot, data)
                    expected = (seq + 1) % 16
                slot += 8
            else:
                return

    def _accept(self, slot, data):
        flags = data[1] & 0xF
        self.last_flags = flags
        if flags & 1:
            state = None
        else:
            state = (1, data[2], data[3], data[4], data[5])
        self._set_state(slot + self.DELAY, state)

    def state_at(self, cycle):
        starts = [s for s, _ in self.segments]
        i = bisect_right(starts, cycle) - 1
        return self.segments[i][1] if i >= 0 else None
