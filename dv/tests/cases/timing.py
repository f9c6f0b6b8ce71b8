# PPS and time tag case

from tkmodel import casekit
from tkmodel import config as C

# A short second keeps the case to a few seconds of flywheel and drift
NOMINAL = 5000
TOLERANCE = 100


def pps(stim):
    """Regular, early, missing and drifting PPS, with re-acquisition and mission time loads."""
    origin = casekit.setup(stim, words=[(C.TIME_NOMINAL, NOMINAL), (C.TIME_TOLERANCE, TOLERANCE)])
    gen = casekit.generator(stim)
    # first pulse near a second boundary of the free-running tag
    edge = (origin // NOMINAL + 1) * NOMINAL + 40
    stim.mission_time(edge - 500, 1000)
    for k in range(3):
        stim.pps_pulse(edge + k * NOMINAL)
    # an early pulse, ignored and counted
    stim.pps_pulse(edge + 2 * NOMINAL + 1750)
    # a missing pulse: the tag flywheels, then a pulse drifting late by 600 cycles
    late = edge + 4 * NOMINAL + TOLERANCE + 500
    stim.pps_pulse(late)
    stim.mission_time(late + 1250, 2000)
    stim.pps_pulse(late + NOMINAL - 37)
    stim.pps_pulse(late + 2 * NOMINAL - 37)
    stim.pps_pulse(late + 3 * NOMINAL - 37)
    stop = late + 3 * NOMINAL + 2000
    cycle = origin + 300
    while cycle < stop:
        gen.gamma(int(gen.rng.integers(0, 16)), cycle, energy=100.0)
        cycle += 1500 + int(gen.rng.integers(0, 300))
    casekit.finish(stim, cycle)


pps.seed = 41

CASES = {"pps": pps}
