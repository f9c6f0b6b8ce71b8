# Smoke case

from tkmodel import casekit


def smoke(stim):
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    cycle = origin + 200
    for i in range(12):
        tower = (3 * i) % 16
        if i % 3 == 2:
            gen.charged(tower, cycle)
        else:
            gen.gamma(tower, cycle)
        cycle += 400
    casekit.finish(stim, cycle)


smoke.seed = 11
CASES = {"smoke": smoke}
