# Short case for the slow simulators

from tkmodel import casekit


def short(stim):
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    gen.gamma(4, origin + 100)
    gen.charged(9, origin + 500)
    casekit.finish(stim, origin + 500)


short.seed = 13
CASES = {"short": short}
