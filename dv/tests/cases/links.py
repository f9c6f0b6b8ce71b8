# Link error cases

from tkmodel import casekit
from tkmodel import config as C


def crc_error_mid_event(stim):
    """A bad CRC on one tower while a gamma in another tower has its window open."""
    origin = casekit.setup(stim, words=[casekit.windows(window=16)])
    gen = casekit.generator(stim)
    cycle = origin + 128
    for i in range(8):
        frame = gen.gamma(3, cycle, energy=150.0)
        # link 4 frames one cycle after link 3, so its bad frame falls inside the window
        stim.frame(frame + 1, 4, 0, 0x1F, 0x1F, 40, 0, "crc_err")
        # the lost frame itself carried a gamma in the next round
        if i % 2:
            stim.frame(frame + 201, 4, 0, 0x0F, 0x0F, 60, 0, "crc_err")
        cycle += 500
    casekit.finish(stim, cycle)


crc_error_mid_event.seed = 21


def seq_error(stim):
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    cycle = origin + 128
    for i in range(6):
        frame = gen.gamma(6, cycle, energy=90.0)
        stim.frame(frame + 64, 6, 0, 0, 0, 0, 0, "seq_err")
        gen.gamma(6, frame + 120, energy=90.0)
        cycle += 600
    # a bad sync byte and an FE_ERROR frame as well
    stim.frame(cycle - cycle % 8 + 1, 9, 0, 0, 0, 0, 0, "sync_err")
    stim.frame(cycle - cycle % 8 + 2 + 80, 10, 1, 0x3F, 0x3F, 40, 0)
    casekit.finish(stim, cycle + 200)


seq_error.seed = 22


def lock_loss_relock(stim):
    origin = casekit.setup(stim)
    gen = casekit.generator(stim)
    last = casekit.mix(gen, origin + 128, 6, 300, charged_every=0)
    stim.link_off(last, 5, last + 200)
    # a gamma in tower 5 while it is unknown opens nothing; one in tower 7 carries UNKNOWN_TOWER
    gen.gamma(7, last + 100, energy=100.0)
    stim.link_off(last + 1000, 13, last + 1013)
    gen.gamma(1, last + 1020, energy=100.0)
    last = casekit.mix(gen, last + 1600, 10, 300, charged_every=0)
    casekit.finish(stim, last)


lock_loss_relock.seed = 23

CASES = {
    "crc_error_mid_event": crc_error_mid_event,
    "seq_error": seq_error,
    "lock_loss_relock": lock_loss_relock,
}
