# Uncorrectable weight rows under both degradation policies

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import upsetcount as U
from tkmodel import weights
from tkmodel.neural import TICK, decode_row, encode_row, nn_ecc_count_at, nn_invalid_at, nn_window, row_slot

# The setup bound allows 144 cycles for each weight row, which takes at most 36
ROW_SLACK = 96
ACCESS_BOUND = 64

IRQ_EN = 0x100
NN_HOLD = 0x2
NN_RDATA_LO = C.NN_WADDR + 0x10
NN_WSTATUS = C.NN_WADDR + 0x18

# POLICY bits of WEIGHT_UNCORR and CORE_INVALID, beside the reset value
POLICY_RESET = 0x02
POLICY_WEIGHT = 1 << (C.WEIGHT_UNCORR - 8) | 1 << (C.CORE_INVALID - 8)

# A short accept deadtime, so that the two events around the first lost tick are
# both decided
DEADTIME = 8

# Stored width of a weight macro word. Bit 63 is written but never read.
MACRO_WIDTH = 64
MACRO_UNREAD_BIT = 63

# Core and tower of the events around the first lost tick. The layer-1 row is an
# extra row of that core in macro word 10, so that it is marked well after the
# update of the tick before. It drives a neuron that the weight set leaves unused
# from the tower's low calorimeter flag, and that neuron alone drives a spare
# output neuron. The layer-2 row is the core's row of output neuron 0.
CORE = 12
L1_ROW = 40
L1_SOURCE_ROW = 8
SPARE_NEURON = 3
SPARE_OUTPUT = 5
L2_NEURON = 0

# Rows read in the first two slots of a tick, whose mark comes before the update
# of the tick before. Layer-1 row 5 of core 12 (layer 5 of tower 12) is from the
# weight set, with a weight of 31 added for neuron 4, which the set leaves unused
# and which alone drives spare output neuron 6. Layer-2 row 1 is the row of core 1
# in output neuron 0, which fires on gammas in tower 1.
EARLY_L1_ROW = 5
EARLY_NEURON = 4
EARLY_OUTPUT = 6
EARLY_L2_ROW = 1
EARLY_TOWER = 1

# One layer-1 spike of weight 31 fires an output neuron
L2_THRESHOLD = 31

# Quiet cycles around the hold, so that no spike meets its edges
QUIET = 600
SPACING = 300

# Cycles from the hold or the rewrite to a gamma whose ticks are all held
HELD_EVENT = 300


def _named_bit(seed, width):
    """Bit that an upset of a single word flips, by the testbench's own generator."""
    mask = (1 << 64) - 1
    state = (seed * 2654435761 + 977) & mask
    draws = []
    for _ in range(3):
        state = (state * 6364136223846793005 + 1442695040888963407) & mask
        draws.append(state >> 33)
    return draws[2] % width


def _two_seeds(seed):
    """Two seeds that flip different stored and read bits of one macro word."""
    bits = []
    seeds = []
    while len(seeds) < 2:
        bit = _named_bit(seed, MACRO_WIDTH)
        if bit != MACRO_UNREAD_BIT and bit not in bits:
            bits.append(bit)
            seeds.append(seed)
        seed += 1
    return seeds


def _macro(layer, index, row):
    if layer:
        bank = "tb.dut.u_neuron_l2.g_out[%d].u_out.u_bank" % index
        word = row
    else:
        bank = "tb.dut.u_neuron_l1.g_core[%d].u_core.g_bank[%d].u_bank" % (index, row & 3)
        word = row >> 2
    return "%s.u_ram.g_macro.g_slice[0].g_64.u_macro@%d" % (bank, word)


def _rows():
    """The committed weight set, with an extra layer-1 row in a late read slot and the layer-2 row it feeds."""
    rows, threshold = weights.read()
    source = [data for layer, index, row, data in rows if (layer, index, row) == (0, CORE, L1_SOURCE_ROW)][0]
    weights_l1 = [31 if i == SPARE_NEURON else 0 for i in range(C.N_NPC)]
    rows.append((0, CORE, L1_ROW, encode_row(source & 0xFF, weights_l1)))
    rows.append((1, SPARE_OUTPUT, CORE, encode_row(0, weights_l1)))

    # Add the early row's own neuron and its output
    for i, (layer, index, row, data) in enumerate(rows):
        if (layer, index, row) == (0, CORE, EARLY_L1_ROW):
            source, early = decode_row(data)
            early[EARLY_NEURON] = 31
            rows[i] = (layer, index, row, encode_row(source, early))
    weights_l2 = [31 if i == EARLY_NEURON else 0 for i in range(C.N_NPC)]
    rows.append((1, EARLY_OUTPUT, CORE, encode_row(0, weights_l2)))
    return rows, threshold


def _start(stim, policy):
    stim.wr(C.CTRL, IRQ_EN)
    rows, threshold = _rows()
    stim.load_weights(rows)
    fields = casekit.core_thresholds(threshold)
    fields += [(C.POLICY, 0, 7, policy), (C.MODE_CFG + 4, 16, 16, DEADTIME), (C.L2_CFG0, 0, 16, L2_THRESHOLD)]
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    stim.apb_bound(origin, ACCESS_BOUND)
    return origin, casekit.generator(stim)


def _read_row(stim, cycle, layer, index, row, status, data=None):
    stim.timed_wr(cycle, C.NN_WADDR, row | index << 6 | layer << 10)
    stim.timed_wr(cycle + 4, C.NN_WCMD, 2)
    if data is not None:
        stim.timed_rd(cycle + 8, NN_RDATA_LO, data & 0xFFFFFFFF)
        stim.timed_rd(cycle + 12, NN_RDATA_LO + 4, data >> 32 & 0xFFFFFF)
    stim.timed_rd(cycle + 16, NN_WSTATUS, status, 3)


def _events(gen, start, count, tower=CORE):
    """Gammas on one tower with a charged particle elsewhere every third; returns the next free cycle."""
    cycle = start
    for i in range(count):
        if i % 3 == 2:
            gen.charged(int(gen.rng.integers(0, C.N_TOWERS)), cycle)
        else:
            gen.gamma(tower, cycle)
        cycle += SPACING + int(gen.rng.integers(0, 60))
    return cycle


def _probe(stim, cycle, addr, access):
    """Timed read with its access cycle given, expecting the model's value there."""
    if addr == C.NN_INVALID:
        expect = nn_invalid_at(stim.lost_rows, access)
    else:
        expect = nn_ecc_count_at(stim.lost_rows, access)
    stim.timed_rd(access - 1, addr, expect, 0xFFFFFFFF, access + 1)
    return expect


def _episode(stim, gen, start, layer, index, row, seed, tower=CORE, probe=None):
    """Clean events, two flips of one row between reads, flagged events, then the row
    rewritten under NN_HOLD and clean events again. probe is a register and the
    offset of its access cycle from the marking read. Returns the last cycle used."""
    cycle = _events(gen, start, 6, tower)

    # Two gammas, elsewhere and on the tower, whose windows end just before and start
    # just after the first tick that reads the row with both flips
    tick = (cycle + 300) // TICK + 1
    before = TICK * tick - 26
    gen.gamma((tower + 8) % C.N_TOWERS, before, energy=150.0)
    gen.gamma(tower, before + TICK, energy=150.0)

    # Flip two bits of the stored row between its reads for ticks tick - 1 and tick
    read = row_slot(layer, row, tick - 1)
    flips = [read + 5, read + 7]
    for cycle_flip, flip_seed in zip(flips, _two_seeds(seed)):
        stim.upset_at(cycle_flip, _macro(layer, index, row), flip_seed)
    lost = stim.lose_row(layer, index, row, flips)
    if lost.first_tick != tick:
        raise SystemExit("weights_uncorr: row lost from tick %d, %d planned" % (lost.first_tick, tick))
    stim.note("row %d %d %d flipped at %s, lost from tick %d" % (layer, index, row, flips, tick))

    # NN_INVALID or NN_ECC_COUNT read at the edge of the marking
    if probe is not None:
        addr, offset = probe
        value = _probe(stim, lost.mark_slot + offset - 1, addr, lost.mark_slot + offset)
        stim.note("register %04X read at n + %d, %X expected" % (addr, offset, value))

    # Flagged events, then the row read back as uncorrectable with its core invalid
    cycle = _events(gen, before + SPACING, 12, tower)
    _probe(stim, cycle + 1, C.NN_INVALID, cycle + 2)
    _probe(stim, cycle + 17, C.NN_ECC_COUNT, cycle + 18)
    _read_row(stim, cycle + 32, layer, index, row, 2)

    # Hold the path, rewrite the row and release, with a gamma in the held ticks
    # before the rewrite and one after it
    hold = cycle + QUIET
    stim.timed_wr(hold, C.CTRL, IRQ_EN | NN_HOLD)
    gen.gamma(tower, hold + HELD_EVENT)
    request = stim.timed_weight_row(hold + 2 * HELD_EVENT, layer, index, row)
    _probe(stim, request + 97, C.NN_INVALID, request + 98)
    _probe(stim, request + 113, C.NN_ECC_COUNT, request + 114)
    gen.gamma(tower, request + HELD_EVENT)
    release = request + 2 * HELD_EVENT
    stim.timed_wr(release, C.CTRL, IRQ_EN)
    table = stim.weights.l2 if layer else stim.weights.l1
    _read_row(stim, release + 64, layer, index, row, 0, table[(index, row)])

    return _events(gen, release + QUIET, 6, tower)


def _check(stim):
    """Events on both sides of each first lost tick, and for each lost row the events
    whose neural vector it changes, by the model run without that row."""
    lost = stim.lost_rows
    with_rows = casekit.predict(stim)
    neural = {ev.t0: ev.neural for ev in with_rows.events}
    changed = []
    for row in lost:
        ticks = {ev.t0: list(nn_window(ev.t0, ev.window)) for ev in with_rows.events}
        after = [t0 for t0, t in ticks.items() if t[0] == row.first_tick]
        if not any(t[-1] == row.first_tick - 1 for t in ticks.values()) or not after:
            raise SystemExit("weights_uncorr: no events on both sides of tick %d" % row.first_tick)
        stim.lost_rows = [other for other in lost if other is not row]
        without = casekit.predict(stim)
        changed.append(sum(1 for ev in without.events if neural.get(ev.t0) != ev.neural))
        if all(neural[ev.t0] == ev.neural for ev in without.events if ev.t0 in after):
            raise SystemExit("weights_uncorr: the event at tick %d does not depend on its row" % row.first_tick)

        # The event that ends in tick k - 1 carries CORE_INVALID for a row at position 0 or 1 alone
        for ev in with_rows.events:
            if ticks[ev.t0][-1] == row.first_tick - 1 and ev.klass != C.DEAD:
                if bool(ev.summary >> C.CORE_INVALID & 1) != (row.position <= 1):
                    raise SystemExit("weights_uncorr: CORE_INVALID of tick %d wrong for position %d" % (row.first_tick - 1, row.position))
    stim.lost_rows = lost
    return changed


def _weights_uncorr(stim, policy):
    origin, gen = _start(stim, policy)
    cycle = _episode(stim, gen, origin + 200, 0, CORE, L1_ROW, 6100, probe=(C.NN_INVALID, 4))
    cycle = _episode(stim, gen, cycle + SPACING, 1, L2_NEURON, CORE, 6200, probe=(C.NN_INVALID, 5))
    cycle = _episode(stim, gen, cycle + SPACING, 0, CORE, EARLY_L1_ROW, 6300, probe=(C.NN_ECC_COUNT, 5))
    last = _episode(
        stim, gen, cycle + SPACING, 1, L2_NEURON, EARLY_L2_ROW, 6400, EARLY_TOWER, probe=(C.NN_ECC_COUNT, 6)
    )

    changed = _check(stim)
    if not all(changed):
        raise SystemExit("weights_uncorr: a lost row changes no neural vector (%s)" % changed)
    stim.note("events with a neural vector changed by each lost row: %s" % changed)

    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (C.NN_ECC_COUNT, len(stim.lost_rows) << 16)]
    stim.extra_exp += ["reg %04X 0 FFFFFFFF" % C.NN_INVALID]
    stim.extra_exp += U.UpsetLedger().lines()

    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post
    casekit.finish(stim, last)


def weights_uncorr_veto(stim):
    """Layer-1 and layer-2 rows in late and in early slots made uncorrectable, with POLICY vetoing WEIGHT_UNCORR and CORE_INVALID."""
    _weights_uncorr(stim, POLICY_RESET | POLICY_WEIGHT)


weights_uncorr_veto.seed = 301


def weights_uncorr_accept(stim):
    """The same rows with the reset POLICY, so flagged events are accepted with both flags."""
    _weights_uncorr(stim, POLICY_RESET)


weights_uncorr_accept.seed = 302


CASES = {
    "weights_uncorr_veto": weights_uncorr_veto,
    "weights_uncorr_accept": weights_uncorr_accept,
}
