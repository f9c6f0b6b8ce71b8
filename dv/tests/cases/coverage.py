# Cases for coverage holes

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.neural import encode_row

# Cycles of the setup bound that a weight row never uses, as in upsets.py
ROW_SLACK = 96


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

def storm_saturate(stim):
    """A tile storm into core 0 long enough to drive its membranes to the lower limit."""
    storm_tiles = (0, 16, 32)
    rows = [(0, 0, row, encode_row(tile, [-32] * 8)) for row, tile in enumerate(storm_tiles)]
    stim.load_weights(rows)

    # Take the least leak, and leave the stormed tiles to the health monitor unmasked
    fields = [(C.CORE + 4, 0, 4, 15), (C.HM_CTRL, 0, 1, 0)]
    for tile in storm_tiles:
        fields += [(C.TILE + 8 * tile, 0, 4, 1), (C.TILE + 8 * tile, 4, 6, 0)]
        fields += [(C.TILE + 8 * tile, 16, 4, 1), (C.TILE + 8 * tile, 20, 6, 0)]
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)

    # Storm for 750 ticks, at most 96 down per tick, past the 32,768 of the limit
    start = origin + 200
    stop = start + 12000
    for tile in storm_tiles:
        gen.chatter(2 * tile, start, stop)
        gen.chatter(2 * tile + 1, start, stop)
    cycle = origin + 100
    while cycle < stop + 1000:
        gen.gamma(int(gen.rng.integers(0, 16)), cycle, energy=150.0)
        cycle += 997
    casekit.finish(stim, cycle)


storm_saturate.seed = 53

CASES = {"busy_upset": busy_upset, "storm_saturate": storm_saturate}
