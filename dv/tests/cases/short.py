# Short case for the slow simulators

from tkmodel import casekit


def short(stim):
    # Place the origin just after the two setup reads, which end in cycle 466, because
    # Icarus runs the block at about ten cycles a second
    origin = casekit.setup(stim, margin=-768)
    gen = casekit.generator(stim)

    # Three particles, the first message held by a TREADY stall
    gen.gamma(4, origin + 20)
    gen.charged(9, origin + 60)
    gen.gamma(11, origin + 140)
    stim.set_tready(origin + 180, "stall")
    stim.set_tready(origin + 320, "ready")
    casekit.finish(stim, origin + 140)


short.seed = 13
CASES = {"short": short}
