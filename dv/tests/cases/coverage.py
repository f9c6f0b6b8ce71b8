# Cases for coverage holes

from tkmodel import casekit
from tkmodel import config as C


def busy_upset(stim):
    """Busy raised and never released, with triplet upsets while it is held."""
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 6, 400)
    busy_from = last + 50
    stim.set_busy(busy_from, 1)
    stim.upset(busy_from + 1500, "tmr", 300, 913)
    last = casekit.mix(gen, busy_from + 200, 16, 450)
    stim.upset_off(last)
    casekit.finish(stim, last)
    # mismatch cycles depend on which copy the testbench hits
    stim.skip_regs = (C.TMR_MISMATCH,)


busy_upset.seed = 14

CASES = {"busy_upset": busy_upset}
