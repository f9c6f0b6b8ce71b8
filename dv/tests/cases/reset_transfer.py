# Global reset that cuts an APB read

from tkmodel import casekit
from tkmodel import config as C

# The testbench asserts rst_n in this cycle of the first pass and drops the bus with it
# (tb.mk passes +global_reset_at and +global_reset_drop)
RESET_AT = 1600
RESET_LOW = 4
ID_VALUE = 0x544B5452
SNAPSHOT_ACCESSES = 64


def reset_transfer(stim):
    """A read of ID with its setup phase in the cycle before the global reset, so that the
    master drops PSEL after the setup phase, and the first access after the reset in cycle 0."""

    # Hold the reset for 5 or 6 cycles, as the second pass starts one or two edges after the cut
    stim.setup[0] = "reset %d" % RESET_LOW
    origin = casekit.setup(stim)
    setup = RESET_AT - 1
    if setup < origin + SNAPSHOT_ACCESSES:
        raise SystemExit("reset_transfer: origin %d leaves the bus busy in cycle %d" % (origin, setup))
    gen = casekit.generator(stim)

    # One event before the cut and two after it
    gen.gamma(3, origin + 40)
    stim.timed_rd(setup, C.ID, ID_VALUE, 0xFFFFFFFF, setup + 2)
    stim.note("read of ID set up in cycle %d, cut by the global reset in cycle %d" % (setup, RESET_AT))
    gen.gamma(9, RESET_AT + 60)
    gen.charged(12, RESET_AT + 400)
    casekit.finish(stim, RESET_AT + 400)


reset_transfer.seed = 5
CASES = {"reset_transfer": reset_transfer}
