# Single upsets of plain registers on the weight and message paths

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import upsetcount as U

# The setup bound allows 144 cycles for each weight row, which takes at most 36
ROW_SLACK = 96
ACCESS_BOUND = 64

NN_RDATA_LO = C.NN_WADDR + 0x10
NN_RDATA_HI = C.NN_WADDR + 0x14
NN_WSTATUS = C.NN_WADDR + 0x18
QUEUE_ECC_COUNT = 0x0518

# Stored width of a weight macro word. Bit 63 is written but never read, so a plant
# there would be no error at all.
MACRO_WIDTH = 64
MACRO_UNREAD_BIT = 63

# Flips of one bank are spaced well past a read, its write-back and the next read
EXPERIMENT_SPACING = 256
READ_SPACING = 64

# Cycles that separate the upsets from the particles, so that no spike is in flight
# while a decoded row is flipped
QUIET = 800


def _bank(layer, index, row):
    """Scope of the weight bank that holds a row, and the row's word in its macro."""
    if layer:
        return "tb.dut.u_neuron_l2.g_out[%d].u_out.u_bank" % index, row
    return "tb.dut.u_neuron_l1.g_core[%d].u_core.g_bank[%d].u_bank" % (index, row & 3), row >> 2


def _port(layer):
    return "tb.dut.u_neuron_l%d.u_port.capture" % (layer + 1)


def _named_bit(seed, width):
    """Bit that an upset of a single word or register flips, by the testbench's own generator."""
    mask = (1 << 64) - 1
    state = (seed * 2654435761 + 977) & mask
    draws = []
    for _ in range(3):
        state = (state * 6364136223846793005 + 1442695040888963407) & mask
        draws.append(state >> 33)
    return draws[2] % width


def _plant_seed(seed):
    """First seed from seed on whose flip of a macro word lands on a stored and read bit."""
    while _named_bit(seed, MACRO_WIDTH) == MACRO_UNREAD_BIT:
        seed += 1
    return seed


def _start(stim):
    threshold = casekit.load_weight_set(stim)
    fields = casekit.core_thresholds(threshold)
    origin = casekit.setup(stim, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    stim.apb_bound(origin, ACCESS_BOUND)
    return origin, casekit.generator(stim)


def _read_row(stim, cycle, layer, index, row, status=0):
    """Read one weight row back and compare it with the stored data and status."""
    table = stim.weights.l2 if layer else stim.weights.l1
    data = table.get((index, row), 0)
    stim.timed_wr(cycle, C.NN_WADDR, row | index << 6 | layer << 10)
    stim.timed_wr(cycle + 4, C.NN_WCMD, 2)
    stim.timed_rd(cycle + 8, NN_RDATA_LO, data & 0xFFFFFFFF)
    stim.timed_rd(cycle + 12, NN_RDATA_HI, data >> 32 & 0xFFFFFF)
    stim.timed_rd(cycle + 16, NN_WSTATUS, status, 3)


def _no_fault(stim):
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.extra_exp += ["reg %04X 0 80000000" % (C.FAULT_STATUS + 4)]
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.MASKLOG_STATUS]


# Rows of the write-back and read-back experiments, as (layer, index, row). They hold
# non-zero weights of the committed set and spread over every bank of a core.
L1_ROWS = [(0, 0, 0), (0, 3, 5), (0, 6, 10), (0, 9, 15), (0, 12, 2), (0, 15, 7), (0, 2, 12), (0, 7, 9)]
L2_ROWS = [(1, 0, 3), (1, 1, 8), (1, 2, 14), (1, 0, 11)]


def upset_weight_writeback(stim):
    """Decoded row and coded copy flipped in the cycle a corrected row is taken for write-back,
    and in the cycle a host read takes its row; every weight reads back right."""
    origin, gen = _start(stim)
    last = casekit.mix(gen, origin + 200, 12, 300, charged_every=3, jitter=60)
    rows = L1_ROWS + L2_ROWS
    cycle = last + QUIET
    corrections = 0

    # Plant a single-bit error in a stored row, then flip the decoded row of its bank in
    # the cycle that takes the corrected row for write-back. Only the plant is corrected.
    for k, (layer, index, row) in enumerate(rows):
        bank, word = _bank(layer, index, row)
        stim.upset_at(cycle, "%s.u_ram.g_macro.g_slice[0].g_64.u_macro@%d" % (bank, word), _plant_seed(4100 + 10 * k))
        stim.upset_when(cycle + 1, bank + ".scrub_load", bank + ".data_reg", 4300 + k, 64)
        corrections += 1
        cycle += EXPERIMENT_SPACING
    stim.timed_rd(cycle, C.NN_ECC_COUNT, corrections)
    cycle += 16

    # The same with the coded copy flipped, which writes the row back with one wrong bit.
    # That bit is corrected at the next read, so each row counts two corrections.
    for k, (layer, index, row) in enumerate(rows):
        bank, word = _bank(layer, index, row)
        stim.upset_at(cycle, "%s.u_ram.g_macro.g_slice[0].g_64.u_macro@%d" % (bank, word), _plant_seed(4500 + 10 * k))
        stim.upset_when(cycle + 1, bank + ".scrub_load", bank + ".code_reg", 4700 + k, 64)
        corrections += 2
        cycle += EXPERIMENT_SPACING
    stim.timed_rd(cycle, C.NN_ECC_COUNT, corrections)
    cycle += 16

    # Host reads of clean rows with the decoded row, then the coded copy, flipped in the
    # capture cycle. NN_RDATA must be exact and NN_WSTATUS clean, with nothing counted.
    for register, seed in (("data_reg", 4900), ("code_reg", 5100)):
        for k, (layer, index, row) in enumerate(rows):
            bank, _ = _bank(layer, index, row)
            stim.upset_when(cycle + 4, _port(layer), "%s.%s" % (bank, register), seed + k, 64)
            _read_row(stim, cycle, layer, index, row)
            cycle += READ_SPACING

    # Every row of the experiments read back, then particles on the weights as stored
    for layer, index, row in rows:
        _read_row(stim, cycle, layer, index, row)
        cycle += 36
    stim.timed_rd(cycle, C.NN_ECC_COUNT, corrections)
    stim.note("%d rows, %d corrections expected" % (len(rows), corrections))
    last = casekit.mix(gen, cycle + QUIET, 12, 300, charged_every=3, jitter=60)

    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (C.NN_ECC_COUNT, corrections)]
    stim.extra_exp += ["reg %04X 0 FFFFFFFF" % C.NN_INVALID]
    stim.extra_exp += U.UpsetLedger().lines()
    _no_fault(stim)
    casekit.finish(stim, last)


upset_weight_writeback.seed = 291


# Message queue words, four slots of six coded words
QUEUE_SLOTS = "tb.dut.u_evt_out.slot_reg"
QUEUE_DEPTH = 4


def upset_queue_ecc(stim):
    """One bit of a queued message flipped while the queue is full under TREADY low, in three
    rounds. Each message leaves as the model writes it and QUEUE_ECC_COUNT counts one a round."""
    origin = casekit.setup(stim)
    stim.apb_bound(origin, ACCESS_BOUND)
    gen = casekit.generator(stim)
    cycle = origin + 200
    rounds = []
    for k in range(3):
        stim.set_tready(cycle, "stall")
        for i in range(QUEUE_DEPTH + 1):
            gen.gamma((5 * k + 3 * i) % C.N_TOWERS, cycle + 100 + 200 * i, energy=200.0)
        rounds.append(cycle)
        cycle += 100 + 200 * (QUEUE_DEPTH + 1) + 300
        stim.set_tready(cycle, "ready")
        cycle += 600

    # Flip once the queue holds four messages, none of them begun past its first word
    model = casekit.predict(stim)
    flips = []
    for k, start in enumerate(rounds):
        accepts = sorted(ev.decision for ev in model.events if ev.klass == C.ACCEPTED and start < ev.decision < start + 1400)
        if len(accepts) < QUEUE_DEPTH:
            raise SystemExit("upset_queue_ecc: round %d has %d accepts, %d needed" % (k, len(accepts), QUEUE_DEPTH))
        flip = accepts[QUEUE_DEPTH - 1] + 16
        release = start + 100 + 200 * (QUEUE_DEPTH + 1) + 300
        if flip + 16 > release:
            raise SystemExit("upset_queue_ecc: round %d fills its queue too late" % k)
        stim.upset_at(flip, QUEUE_SLOTS, 5300 + k)
        stim.timed_rd(release + 400, QUEUE_ECC_COUNT, k + 1)
        flips.append(flip)
    stim.note("queue flips at %s" % flips)

    last = casekit.mix(gen, cycle, 8, 300, charged_every=3, jitter=60)
    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (QUEUE_ECC_COUNT, len(flips))]
    stim.extra_exp += U.UpsetLedger().lines()
    _no_fault(stim)
    casekit.finish(stim, last)


upset_queue_ecc.seed = 292


CASES = {
    "upset_weight_writeback": upset_weight_writeback,
    "upset_queue_ecc": upset_queue_ecc,
}
