# Upset counts of single upsets by name

from fnmatch import fnmatchcase

from . import config as C
from . import watchdog as W

UPSET_COUNT = 0x0540
UPSET_GROUPS = 12

# Unit scope of each UPSET_COUNT group. The fault manager, the upset counts and the
# corrected-error counts share group 11.
SCOPES = [
    ("*.u_input_cond.*", W.COND),
    ("*.u_link_rx*", W.LINK),
    ("*.u_health_mon.*", W.HEALTH),
    ("*.u_coinc.*", W.COINC),
    ("*.u_spike_enc.*", W.SPIKE),
    ("*.u_neuron_l1.*", W.L1),
    ("*.u_neuron_l2.*", W.L2),
    ("*.u_trigger.*", W.TRIGGER),
    ("*.u_cfg.*", W.CFG),
    ("*.u_evt_out.*", W.EVT_OUT),
    ("*.u_counters.*", W.COUNT),
    ("*.u_fault_mgr.*", 11),
    ("*.u_upset_count.*", 11),
    ("*.u_ecc_count*", 11),
]


def group_of(name):
    """UPSET_COUNT group of a triplet instance name."""
    for glob, group in SCOPES:
        if fnmatchcase(name, glob):
            return group
    raise ValueError("no upset group holds %s" % name)


class UpsetLedger:
    """Single triplet upsets of a case, each named by the one triplet that its pattern matches.

    A flip written in cycle n makes the copies disagree in cycle n, and the vote
    refreshes the copy at the end of it. Upsets of one group in one cycle count
    once, and a count read in cycle n + 2 or later holds the disagreement of n.
    """

    def __init__(self):
        self.hits = []

    def add(self, cycle, name):
        self.hits.append((cycle, name))

    def count(self, group, before=None):
        cycles = {c for c, name in self.hits if group_of(name) == group and (before is None or c + 2 <= before)}
        return len(cycles)

    def tmr_mismatch(self, counter_globs, before=None):
        """Cycles in which a triplet that feeds TMR_MISMATCH disagreed, counted one cycle later."""
        cycles = set()
        for cycle, name in self.hits:
            if any(fnmatchcase(name, glob) for glob in counter_globs) and (before is None or cycle + 2 <= before):
                cycles.add(cycle)
        return len(cycles)

    def lines(self, groups=None):
        """Final register lines of the upset counts, for every group or the listed ones."""
        out = []
        for group in range(UPSET_GROUPS) if groups is None else groups:
            out.append("reg %04X %X FFFF" % (UPSET_COUNT + 4 * group, self.count(group) & 0xFFFF))
        return out


def tmr_mismatch_line(ledger, counter_globs):
    return "reg %04X %X FFFFFFFF" % (C.TMR_MISMATCH, ledger.tmr_mismatch(counter_globs))
