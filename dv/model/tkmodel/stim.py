# Case builder and event file writer

from . import config as C
from .config import Config
from .links import LinkDriver
from .neural import LostRow, WeightMemory

RESET_CYCLES = 8
SWEEP = 256


def roundup(value, step=256):
    return (value + step - 1) // step * step


class Stim:
    """Everything a case drives, kept for the writer and the model."""

    def __init__(self, name, seed=1):
        self.name = name
        self.seed = seed
        self.setup = ["reset %d" % RESET_CYCLES]
        self.timed = []
        self.shadow = Config()
        self.active = Config()
        self.nn_hold = 0
        self.ctrl = 0
        self.weights = WeightMemory()
        self.weight_rows = 0
        self.accesses = 0
        self.setup_commits = 0
        self.refused = False
        self.origin = None
        self.end_cycle = None
        self.ro = [[] for _ in range(C.N_RO)]
        self.ro_level = [0] * C.N_RO
        self.links = [LinkDriver(t) for t in range(C.N_TOWERS)]
        self.busy = []
        self.pps = []
        self.mtime = []
        self.tready = []
        self.nn_hold_changes = []
        self.timed_commits = []
        self.safe_requests = []
        self.forces = []
        self.commit_reads = 0
        self.relative_setup = False
        self.notes = []
        self.extra_exp = []
        self.exact = True
        self.setup_flush = None
        self.heartbeats = []
        self.stucks = []
        self.snaps = []
        self.lost_rows = []

    # Setup phase
    def wr(self, addr, data):
        self.setup.append("wr %04X %X" % (addr, data & 0xFFFFFFFF))
        self.accesses += 1
        if addr == C.CTRL:
            self.ctrl = data & 0x102
            self.nn_hold = data >> 1 & 1
        elif addr >= C.CFG_BASE:
            if not self.shadow.write(addr, data):
                raise ValueError("unmapped shadow address %04X" % addr)

    def wr_err(self, addr, data):
        self.setup.append("wr_err %04X %X" % (addr, data & 0xFFFFFFFF))
        self.accesses += 1

    def rd(self, addr, expect, mask=0xFFFFFFFF):
        self.setup.append("rd %04X %X %X" % (addr, expect & 0xFFFFFFFF, mask))
        self.accesses += 1

    def rd_err(self, addr):
        self.setup.append("rd_err %04X" % addr)
        self.accesses += 1

    def field(self, addr, lsb, width, value):
        cfg = self.shadow.copy()
        cfg.set_field(addr, lsb, width, value)
        self.wr(addr, cfg.words[addr])

    def write_config(self, cfg):
        for addr, value in sorted(cfg.words.items()):
            if value != self.shadow.words[addr]:
                self.wr(addr, value)

    def setup_bound(self, commits=0):
        """Latest cycle at which the setup accesses so far, and more commits, can end."""
        return 1024 + 24 * self.accesses + 1536 * (self.setup_commits + commits + self.refused) + 48 * self.weight_rows

    def commit(self):
        if self.shadow.check() is not None:
            raise ValueError("shadow set would be refused at word %d" % self.shadow.check())

        # The model ends rate windows at sweeps HM_WINDOW - 1, 2 HM_WINDOW - 1 and so on
        # from reset. That holds only if a new HM_WINDOW is active before the sweep counter
        # reaches the smaller of the two windows, so refuse a later setup commit.
        old = self.active.view().hm_window
        new = self.shadow.view().hm_window
        if new != old and self.origin is None and self.setup_bound(1) >= (min(old, new) - 1) * SWEEP:
            raise ValueError(
                "setup commit of HM_WINDOW %d can end at cycle %d, after sweep %d; commit it before the weights"
                % (new, self.setup_bound(1), min(old, new) - 1)
            )
        self.setup.append("commit")
        self.active = self.shadow.copy()
        self.setup_commits += 1
        self.refused = False

    def commit_refused(self):
        if self.shadow.check() is None:
            raise ValueError("shadow set passes its check")
        self.setup.append("commit_refused")
        self.refused = True

    def weight_row(self, layer, index, row, data):
        self.wr(C.NN_WADDR, row | index << 6 | layer << 10)
        self.wr(C.NN_WDATA_LO, data & 0xFFFFFFFF)
        self.wr(C.NN_WDATA_HI, data >> 32 & 0xFFFFFF)
        self.wr(C.NN_WCMD, 1)
        self.weights.write(layer, index, row, data)
        self.weight_rows += 1

    def load_weights(self, rows):
        """rows: iterable of (layer, index, row, data); only non-zero rows are written."""
        self.wr(C.CTRL, self.ctrl | 2)
        for layer, index, row, data in rows:
            if data:
                self.weight_row(layer, index, row, data)
        self.wr(C.CTRL, self.ctrl & ~2)

    def begin(self, margin=0):
        """Close the setup phase and fix the origin cycle."""
        self.origin = roundup(self.setup_bound() + margin)
        if self.setup_flush is None:
            self.setup_flush = self.origin - 256
        self.setup.append("origin %d" % self.origin)
        return self.origin

    # Timed phase
    def _at(self, cycle, text):
        if self.origin is None or cycle < self.origin:
            raise ValueError("timed command before origin: %s" % text)
        self.timed.append((cycle, len(self.timed), text))

    def ro_set(self, cycle, index, level):
        if any(c == cycle for c, _ in self.ro[index][-64:]):
            raise ValueError("readout %d driven twice at %d" % (index, cycle))
        self.ro[index].append((cycle, level))
        self.ro[index].sort()
        self.ro_level[index] = level
        self._at(cycle, "ro %d %d" % (index, level))

    def pulse(self, index, cycle, width):
        self.ro_set(cycle, index, 1)
        self.ro_set(cycle + width, index, 0)

    def sort_readouts(self):
        for changes in self.ro:
            changes.sort()

    def frame(self, cycle, link, flags=0, x=0, y=0, low=0, high=0, error=None):
        self.links[link].add_frame(cycle, flags, x, y, low, high, error)
        text = "frame %d %X %X %X %X %X" % (link, flags, x, y, low, high)
        if error:
            text += " " + error
        self._at(cycle, text)

    def link_off(self, cycle, link, until):
        self.links[link].set_off(cycle, until)
        self._at(cycle, "link %d off" % link)
        self._at(until, "link %d on" % link)

    def set_busy(self, cycle, level):
        self.busy.append((cycle, level))
        self._at(cycle, "busy %d" % level)

    def set_pps(self, cycle, level):
        self.pps.append((cycle, level))
        self._at(cycle, "pps %d" % level)

    def pps_pulse(self, cycle, width=4):
        self.set_pps(cycle, 1)
        self.set_pps(cycle + width, 0)

    def mission_time(self, cycle, value):
        self.mtime.append((cycle, value))
        self._at(cycle, "mtime %d" % value)

    def set_tready(self, cycle, policy, permille=0, seed=0):
        self.tready.append((cycle, policy))
        text = "tready %s" % policy
        if policy == "random":
            text += " %d %d" % (permille, seed)
        self._at(cycle, text)

    def timed_wr(self, cycle, addr, data):
        self._at(cycle, "wr %04X %X" % (addr, data & 0xFFFFFFFF))
        self.timed_wr_model(cycle, addr, data)

    def timed_wr_model(self, cycle, addr, data):
        if addr == C.CTRL:
            if data >> 1 & 1 != self.nn_hold_at_end():
                self.nn_hold_changes.append((cycle, data >> 1 & 1))
            if data & 1:
                cfg = self.shadow.copy()
                self.timed_commits.append((cycle, cfg if cfg.check() is None else None))
        elif addr >= C.CFG_BASE:
            self.shadow.write(addr, data)

    def nn_hold_at_end(self):
        return self.nn_hold_changes[-1][1] if self.nn_hold_changes else self.nn_hold

    def timed_rd(self, cycle, addr, expect, mask=0xFFFFFFFF, ready=None):
        text = "rd %04X %X %X" % (addr, expect & 0xFFFFFFFF, mask)
        if ready is not None:
            text += " %d" % ready
        self._at(cycle, text)

    def timed_rd_switch(self, cycle, addr, switch, old, new, mask=0xFFFFFFFF):
        """A read that must return old with its access cycle before switch, and new from switch on."""
        self._at(cycle, "rd_switch %04X %X %d %X %X" % (addr, mask, switch, old & 0xFFFFFFFF, new & 0xFFFFFFFF))

    def upset(self, cycle, kind, every, seed):
        self._at(cycle, "upset %s %d %d" % (kind, every, seed))

    def upset_off(self, cycle):
        self._at(cycle, "upset off")

    def upset_named(self, cycle, pattern, every, seed):
        self._at(cycle, "upset_named %s %d %d" % (pattern, every, seed))

    def upset_named_off(self, cycle):
        self._at(cycle, "upset_named off")

    def upset_at(self, cycle, pattern, seed):
        self._at(cycle, "upset_at %s %d" % (pattern, seed))

    def upset_when(self, cycle, signal, pattern, seed, wait):
        self._at(cycle, "upset_when %s %s %d %d" % (signal, pattern, seed, wait))

    def lose_row(self, layer, index, row, flips):
        """Two flips of one stored weight row between two of its reads, made by the case's upset lines."""
        if any(r.layer == layer and r.index == index and r.row == row and r.rewrite is None for r in self.lost_rows):
            raise ValueError("weight row %d %d %d lost twice before a rewrite" % (layer, index, row))
        lost = LostRow(layer, index, row, flips)
        self.lost_rows.append(lost)
        return lost

    def timed_weight_row(self, cycle, layer, index, row, spacing=4):
        """Host rewrite of a stored row with its own data; the neural path must be held."""
        if not self.nn_hold_at_end() and self.active.view().neural_run:
            raise ValueError("weight row written at %d with the neural path running" % cycle)
        table = self.weights.l2 if layer else self.weights.l1
        data = table.get((index, row), 0)
        self.timed_wr(cycle, C.NN_WADDR, row | index << 6 | layer << 10)
        self.timed_wr(cycle + spacing, C.NN_WDATA_LO, data & 0xFFFFFFFF)
        self.timed_wr(cycle + 2 * spacing, C.NN_WDATA_HI, data >> 32 & 0xFFFFFF)
        request = cycle + 3 * spacing
        self.timed_wr(request, C.NN_WCMD, 1)
        for lost in self.lost_rows:
            if (lost.layer, lost.index, lost.row) == (layer, index, row) and lost.rewrite is None:
                if lost.flips[-1] >= request:
                    raise ValueError("weight row rewritten before its flips")
                lost.rewritten(request)
        return request

    def apb_bound(self, cycle, limit):
        self._at(cycle, "apb_bound %d" % limit)

    def mismatch_mark(self, cycle, addr, lsb, width, glob):
        self._at(cycle, "mismatch_mark %04X %d %d %s" % (addr, lsb, width, glob))

    def mismatch_check(self, cycle, addr, lsb, width, glob):
        self._at(cycle, "mismatch_check %04X %d %d %s" % (addr, lsb, width, glob))

    # Watchdog stimulus
    def heartbeat(self, cycle, unit, level):
        self.heartbeats.append((cycle, unit, level))
        self._at(cycle, "hb %d %s" % (unit, level))

    def stuck(self, cycle, unit):
        self.stucks.append((cycle, unit))
        self._at(cycle, "stuck %d" % unit)

    def wd_snap(self, cycle):
        self.snaps.append(cycle)

    def force_cfg(self, cycle, addr, value):
        self.forces.append((cycle, (addr - C.CFG_BASE) // 4))
        self._at(cycle, "force_cfg %d %X" % ((addr - C.CFG_BASE) // 4, value & 0xFFFFFFFF))

    def snap(self, cycle):
        self._at(cycle, "snap")

    def commit_time(self, cycle):
        self._at(cycle, "commit_time")
        self.commit_reads += 1
        return self.commit_reads

    def end(self, cycle):
        self.end_cycle = cycle

    def note(self, text):
        self.notes.append(text)

    # Writers
    def stim_lines(self, generator):
        lines = ["# generated by %s, case %s, seed %d" % (generator, self.name, self.seed)]
        lines += ["# " + n for n in self.notes]
        lines += self.setup
        for cycle, _, text in sorted(self.timed):
            lines.append("at %d %s" % (cycle, text))
        lines.append("end %d" % self.end_cycle)
        return lines
