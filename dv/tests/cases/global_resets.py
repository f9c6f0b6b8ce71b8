# Global reset in mid-traffic

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.model import Model

# The testbench asserts rst_n in this cycle of the first pass (tb.mk passes it as +global_reset_at)
RESET_AT = 3800
FIRST_LATENCY = 150
HELD_READOUT = 77


def global_reset_mid(stim):
    """A global reset during a host commit, with a shadow read held, a message held by TREADY and
    a chattering readout, then a shadow write in the first cycle after the reset."""

    # Write a latency in the first cycle, read it back and restore the reset value
    reset_latency = C.Config().view().latency
    stim.setup[0] += " %04X %X %X" % (C.LATENCY, FIRST_LATENCY, reset_latency)
    stim.accesses += 3
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    latency = stim.active.view().latency
    if RESET_AT - origin < 2000:
        raise SystemExit("global_reset_mid: origin %d leaves too little traffic before cycle %d" % (origin, RESET_AT))

    # Traffic up to the reset
    last = casekit.mix(gen, origin + 128, 6, 300)

    # A message waiting on TREADY when the reset comes
    stim.set_tready(RESET_AT - 400, "stall")
    frame = gen.gamma(5, RESET_AT - 300, energy=250.0)
    if frame + 12 + latency + 2 >= RESET_AT or last >= RESET_AT - 500:
        raise SystemExit("global_reset_mid: the held message is not on the port before the commit")

    # A host commit of the unchanged shadow set, and a shadow read held by it over the reset
    commit = RESET_AT - 150
    read = RESET_AT - 100
    stim.timed_wr(commit, C.CTRL, 1)
    gen.chatter(HELD_READOUT, RESET_AT - 60, RESET_AT + 40)
    stim.end_cycle = RESET_AT + 2000
    model = Model(stim).run()
    stim.end_cycle = None
    ready = model.shadow_ready(read, False)
    if ready <= RESET_AT + 8:
        raise SystemExit("global_reset_mid: the shadow read ends at %d, before the reset" % ready)
    stim.timed_rd(read, C.LATENCY, latency, 0xFF, ready)
    stim.note("global reset at %d, shadow read held to %d" % (RESET_AT, ready))

    # Release the message after the commit, and traffic to the end
    stim.set_tready(ready + 100, "ready")
    last = casekit.mix(gen, ready + 400, 8, 300)
    casekit.finish(stim, last)


global_reset_mid.seed = 31
CASES = {"global_reset_mid": global_reset_mid}
