# Neural path cases

from tkmodel import casekit
from tkmodel import config as C
from tkmodel.neural import encode_row

# Cycles of the setup bound that a weight row never uses, as in upsets.py
ROW_SLACK = 96


def neural(stim):
    """Weights loaded over APB; gammas whose t0 falls on every phase of the tick."""
    threshold = casekit.load_weight_set(stim)
    origin = casekit.setup(stim, fields=casekit.core_thresholds(threshold), margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)
    cycle = origin + 256
    for k in range(48):
        phase = k % 16
        frame = cycle + (phase - 12 - cycle) % 16
        tower = frame % 8 + (8 if k % 3 == 1 else 0)
        if k % 4 == 3:
            gen.charged(tower, frame)
        else:
            gen.gamma(tower, frame)
        cycle = frame + 307
    casekit.finish(stim, cycle)


neural.seed = 51


def storm(stim):
    """Tile storm into core 0: the spike queue overflows and membranes saturate low."""
    storm_tiles = (0, 16, 32)
    rows = []
    for row, tile in enumerate(storm_tiles):
        rows.append((0, 0, row, encode_row(tile, [-32] * 8)))
    for i in range(8):
        rows.append((0, 0, 8 + i, encode_row(C.N_TILES + i, [31] * 8)))
    rows.append((1, 0, 0, encode_row(0, [31] * 8)))
    stim.load_weights(rows)
    fields = [(C.CORE + 4, 0, 4, 15), (C.HM_CTRL, 0, 1, 0)]
    for tile in storm_tiles:
        fields += [(C.TILE + 8 * tile, 0, 4, 1), (C.TILE + 8 * tile, 4, 6, 0)]
        fields += [(C.TILE + 8 * tile, 16, 4, 1), (C.TILE + 8 * tile, 20, 6, 0)]
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)
    start = origin + 200
    stop = start + 3000
    for tile in storm_tiles:
        gen.chatter(2 * tile, start, stop)
        gen.chatter(2 * tile + 1, start, stop)
    cycle = origin + 100
    while cycle < stop + 3000:
        tower = int(gen.rng.integers(0, 16))
        gen.gamma(tower, cycle, energy=150.0)
        cycle += 211
    casekit.finish(stim, cycle)


storm.seed = 52


def storm_high(stim):
    """Excitatory tile storm into cores 0 and 1: both layers saturate at the top and fire every tick."""
    storm_tiles = (0, 16, 32)
    rows = []
    for core in (0, 1):
        for row in range(48):
            rows.append((0, core, row, encode_row(storm_tiles[row % 3], [31] * 8)))
    rows.append((1, 0, 0, encode_row(0, [31] * 8)))
    rows.append((1, 0, 1, encode_row(0, [31] * 8)))
    rows.append((1, 1, 1, encode_row(0, [31] * 8)))
    stim.load_weights(rows)

    # Reset at the top, so a neuron that fires stays saturated while its input lasts
    top = 0x7FFF
    fields = [(C.HM_CTRL, 0, 1, 0), (C.WINDOWS, 0, 6, 32)]
    fields += [(C.MODE_CFG + 4, 16, 16, 20)]
    for core, leak in ((0, 14), (1, 6)):
        fields += [(C.CORE + 8 * core, 0, 32, top | top << 16)]
        fields += [(C.CORE + 8 * core + 4, 0, 4, leak), (C.CORE + 8 * core + 4, 8, 4, 0)]
    fields += [(C.L2_CFG0, 0, 32, top | top << 16), (C.L2_CFG1, 0, 4, 12), (C.L2_CFG1, 8, 4, 0)]
    for tile in storm_tiles:
        fields += [(C.TILE + 8 * tile, 0, 4, 1), (C.TILE + 8 * tile, 4, 6, 0)]
        fields += [(C.TILE + 8 * tile, 16, 4, 1), (C.TILE + 8 * tile, 20, 6, 0)]
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    gen = casekit.generator(stim)

    # Storm, then the decay after it
    start = origin + 200
    stop = start + 3000
    for tile in storm_tiles:
        gen.chatter(2 * tile, start, stop)
        gen.chatter(2 * tile + 1, start, stop)

    # Gammas outside tower 0 every three ticks, so their windows cover every tick
    cycle = origin + 100
    while cycle < stop + 2500:
        tower = int(gen.rng.integers(1, 16))
        gen.gamma(tower, cycle, energy=150.0)
        cycle += 48
    casekit.finish(stim, cycle)


storm_high.seed = 53

CASES = {"neural": neural, "storm": storm, "storm_high": storm_high}
