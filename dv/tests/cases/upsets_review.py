# Single upsets of the design review's hardening cases

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import upsetcount as U
from tkmodel import watchdog as W
from tkmodel.frontend import COUNT_WORD, ecc_count_at
from tkmodel.model import Model

HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]
ACCESS_BOUND = 64

# The flop behind TMR_MISMATCH, and a counter triplet whose upset is a real disagreement.
# TMR_MISMATCH counts the cycles in which any triplet of the unit disagreed, the flop's own included.
MISMATCH_FLOP = "*.u_counters.u_mismatch_seen"
COUNTER = "*.u_counters.u_event_number.u_count"
MISMATCH_FEEDS = ["*.u_counters.*"]

# Heartbeat triplet of the counters unit, one of the triplets that TMR_MISMATCH counts
COUNT_BEAT = "*.u_counters.u_beat"

# A weight memory flag and a membrane triplet of one output neuron, both gathered by the
# layer's mismatch register (? stands for the brackets of the generate index)
L2_BANK_FLAG = "*.u_neuron_l2.g_out?4?.u_out.u_bank.u_single"
L2_MEMBRANE = "*.u_neuron_l2.g_out?4?.u_out.u_update.u_membrane"

# Write enable with write address, and bypass register, of the rate memory
RATE_WRITE = [
    "*.u_health_mon.u_rate.u_rate_ram.g_macro.u_write",
    "*.u_health_mon.u_rate.u_rate_ram.g_macro.u_bypass",
]

# Entry arrays of the two logs, and their stored width with check bits
FAULT_LOG = "*.u_fault_mgr.u_log"
MASK_LOG = "*.u_health_mon.u_masklog.u_log"
LOG_WIDTH = {FAULT_LOG: 63, MASK_LOG: 68}

# Corrected-error counts of the logs
FAULT_ECC_COUNT = 0x0524
MASKLOG_ECC_COUNT = 0x0528
LOG_COUNT = {FAULT_LOG: FAULT_ECC_COUNT, MASK_LOG: MASKLOG_ECC_COUNT}


def _start(stim, words=()):
    origin = casekit.setup(stim, words=words)
    stim.apb_bound(origin, ACCESS_BOUND)
    return origin, casekit.generator(stim)


def _no_fault(stim, masks=True):
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.extra_exp += ["reg %04X 0 80000000" % (C.FAULT_STATUS + 4)]
    if masks:
        stim.extra_exp += ["reg %04X 0 FFFF003F" % C.MASKLOG_STATUS]


def upset_tmr_mismatch(stim):
    """TMR_MISMATCH flop upsets alone and in the cycle after a real counter disagreement."""
    origin, gen = _start(stim)
    ledger = U.UpsetLedger()
    last = casekit.mix(gen, origin + 200, 24, 300, charged_every=3, jitter=60)

    # The flop alone, which must count nowhere but in UPSET_COUNT
    cycle = origin + 300
    for k in range(8):
        stim.upset_at(cycle, MISMATCH_FLOP, 2001 + k)
        ledger.add(cycle, MISMATCH_FLOP)
        cycle += 97

    # A counter disagreement, then the flop upset while it holds that disagreement
    for k in range(8):
        stim.upset_at(cycle, COUNTER, 2101 + k)
        ledger.add(cycle, COUNTER)
        stim.upset_at(cycle + 1, MISMATCH_FLOP, 2201 + k)
        ledger.add(cycle + 1, MISMATCH_FLOP)
        cycle += 97

    # Counter disagreements alone
    for k in range(4):
        stim.upset_at(cycle, COUNTER, 2301 + k)
        ledger.add(cycle, COUNTER)
        cycle += 97
    stim.note("%d upsets, TMR_MISMATCH %d" % (len(ledger.hits), ledger.tmr_mismatch(MISMATCH_FEEDS)))

    # Read both counts mid-run and at the end
    stim.timed_rd(cycle + 20, C.TMR_MISMATCH, ledger.tmr_mismatch(MISMATCH_FEEDS, cycle + 20))
    stim.timed_rd(cycle + 28, U.UPSET_COUNT + 4 * W.COUNT, ledger.count(W.COUNT, cycle + 28), 0xFFFF)
    stim.extra_exp += ledger.lines() + [U.tmr_mismatch_line(ledger, MISMATCH_FEEDS)]
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 100))


upset_tmr_mismatch.seed = 281


def upset_count_beat(stim):
    """Heartbeat triplet of the counters unit, counted in TMR_MISMATCH as in UPSET_COUNT."""
    origin, gen = _start(stim)
    ledger = U.UpsetLedger()
    last = casekit.mix(gen, origin + 200, 12, 300, charged_every=3, jitter=60)

    # One copy of the heartbeat at a time, far enough apart to count each alone
    cycle = origin + 300
    for k in range(8):
        stim.upset_at(cycle, COUNT_BEAT, 2401 + k)
        ledger.add(cycle, COUNT_BEAT)
        cycle += 97
    stim.note("%d upsets, TMR_MISMATCH %d" % (len(ledger.hits), ledger.tmr_mismatch(MISMATCH_FEEDS)))

    # Read UPSET_COUNT first, so that a wrong TMR_MISMATCH is seen after it, then both at the end
    stim.timed_rd(cycle + 20, U.UPSET_COUNT + 4 * W.COUNT, ledger.count(W.COUNT, cycle + 20), 0xFFFF)
    stim.timed_rd(cycle + 28, C.TMR_MISMATCH, ledger.tmr_mismatch(MISMATCH_FEEDS, cycle + 28))
    stim.extra_exp += ledger.lines() + [U.tmr_mismatch_line(ledger, MISMATCH_FEEDS)]
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 100))


upset_count_beat.seed = 287


def upset_count_adjacent(stim):
    """A weight memory flag of layer 2, then a membrane in the next cycle, which count twice."""
    origin, gen = _start(stim)
    ledger = U.UpsetLedger()
    last = casekit.mix(gen, origin + 200, 12, 300, charged_every=3, jitter=60)

    # Six pairs, the membrane one cycle after the flag
    cycle = origin + 300
    for k in range(6):
        stim.upset_at(cycle, L2_BANK_FLAG, 2601 + 2 * k)
        ledger.add(cycle, L2_BANK_FLAG)
        stim.upset_at(cycle + 1, L2_MEMBRANE, 2602 + 2 * k)
        ledger.add(cycle + 1, L2_MEMBRANE)
        cycle += 97
    stim.note("%d upsets in %d cycles" % (len(ledger.hits), len({c for c, _ in ledger.hits})))
    stim.extra_exp += ledger.lines()
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 100))


upset_count_adjacent.seed = 289


def upset_rate_write(stim):
    """Rate memory write enable, write address and bypass upsets at visits of stuck-high readouts."""
    origin, gen = _start(stim, words=HM_FAST)
    stuck = (60, 131)
    onset = origin + 500
    for readout in stuck:
        gen.stuck(readout, onset)

    # One upset at each visit, cycling through the targets and the cycles around the visit
    ledger = U.UpsetLedger()
    sweep = onset // 256 + 1
    k = 0
    for _ in range(12):
        for readout in stuck:
            target = RATE_WRITE[k % len(RATE_WRITE)]
            cycle = sweep * 256 + readout - 1 + (k // len(RATE_WRITE)) % 4
            stim.upset_at(cycle, target, 2401 + k)
            ledger.add(cycle, target)
            k += 1
        sweep += 1
    stim.note("%d upsets from %d to %d" % (k, ledger.hits[0][0], ledger.hits[-1][0]))

    # Physics away from the mask updates, then the status of the stuck readouts and their neighbours
    spans = casekit.cover_commits(stim, casekit.mask_updates(stim))
    last = casekit.mix(gen, origin + 300, 30, 500, charged_every=2, avoid=spans)
    stim.end_cycle = last + 2000
    model = Model(stim).run()
    stim.end_cycle = None
    for readout in stuck:
        masked = [visit for visit, r, bit, *_ in model.health.log if r == readout and bit]
        stim.note("readout %d masked at visit %s" % (readout, masked[:1]))
    cycle = last + 300
    stim.apb_bound(cycle - 100, 1024)
    for readout in (59, 60, 61, 130, 131, 132):
        read = casekit.quiet_read_cycle(readout, cycle)
        stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status(model, readout, read))
        cycle = read + 256
    cycle = casekit.read_mask_log(stim, model, cycle + 64)
    stim.extra_exp += ledger.lines()
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.end(cycle + 256)


upset_rate_write.seed = 282


def _named_bit(seed, words, width):
    """Bit that an upset_at of one memory word flips, by the testbench's own generator."""
    mask = (1 << 64) - 1
    state = (seed * 2654435761 + 977) & mask
    draws = []
    for _ in range(3):
        state = (state * 6364136223846793005 + 1442695040888963407) & mask
        draws.append(state >> 33)
    return draws[2] % width


def _seed_pair(base, width):
    """Two seeds whose flips of one word hit different bits."""
    first = base
    second = base + 1
    while _named_bit(second, 1, width) == _named_bit(first, 1, width):
        second += 1
    return first, second


def _force_reset(stim, unit, low_at):
    """Beat every cycle up to low_at - 1, then stop; returns the reset start."""
    stim.heartbeat(low_at - 16, unit, "high")
    stim.heartbeat(low_at, unit, "low")
    return low_at + W.Watchdog._timeout(stim.active, unit)


def upset_log_walk(stim):
    """Two upsets in each held log entry, far more than one walk apart; every entry reads back correct."""
    words = HM_FAST + [(C.WD_TIMEOUT + 4 * W.COUNT, 512)]
    origin, gen = _start(stim, words=words)

    # Mask log entries from two stuck readouts, fault log entries from two counter unit resets
    for readout in (21, 140):
        gen.stuck(readout, origin + 300)
    spans = casekit.cover_commits(stim, casekit.mask_updates(stim))
    low_at = origin + 2000
    for _ in range(2):
        start = _force_reset(stim, W.COUNT, low_at)
        low_at = start + W.SPAN + 400
    last = casekit.mix(gen, origin + 200, 20, 400, charged_every=3, avoid=spans)
    model = casekit.predict(stim)
    faults = [line for line in model.watchdog.lines(model) if line.startswith("fault ")]
    masks = model.health.log[:32]
    stim.note("%d fault log entries, %d mask log entries" % (len(faults), len(masks)))
    if not faults or not masks:
        raise SystemExit("upset_log_walk: a log is empty")

    # Two upsets per held entry, 200 cycles apart, after the last entry is written
    cycle = max(low_at, last, max(visit for visit, *_ in masks)) + 2000
    counts = {FAULT_LOG: 0, MASK_LOG: 0}
    for log, held in ((FAULT_LOG, len(faults)), (MASK_LOG, len(masks))):
        for slot in range(held):
            pair = _seed_pair(3000 + 10 * slot + (500 if log == MASK_LOG else 0), LOG_WIDTH[log])
            for k, seed in enumerate(pair):
                stim.upset_at(cycle + 200 * k, "%s@%d" % (log, slot), seed)
            counts[log] += 2
            cycle += 7

    # Mask log read entry by entry, then the counts, and the fault log read by the testbench at the end
    cycle = casekit.read_mask_log(stim, model, cycle + 700)
    for log, count in counts.items():
        stim.timed_rd(cycle, LOG_COUNT[log], count)
        cycle += 8
    stim.apb_bound(cycle, 1024)

    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post
    casekit.finish(stim, cycle + 200)


upset_log_walk.seed = 283


# Word arrays of the rate memory and the in-flight queue, indexed by readout and by slot
RATE_WORDS = "*.u_health_mon.u_rate.u_rate_ram.g_macro.g_slice*.u_macro"
FLIGHT_WORDS = "*.u_trigger.u_flight"
FLIGHT_DEPTH = 128
RATE_ECC_COUNT = 0x051C
FLIGHT_ECC_COUNT = 0x0520

# Coded bits of the three 32-bit slices of a rate memory word; the rest are pad bits
RATE_CODED = (32, 31, 31)


def _rate_flip(seed):
    """Rate memory word and whether the bit is coded, for one upset_at of a readout's record."""
    mask = (1 << 64) - 1
    state = (seed * 2654435761 + 977) & mask
    draws = []
    for _ in range(3):
        state = (state * 6364136223846793005 + 1442695040888963407) & mask
        draws.append(state >> 33)
    word = draws[0] % 3
    return word, draws[2] % 32 < RATE_CODED[word]


def _rate_reads(stim, flips, reads):
    """Timed RATE_ECC_COUNT reads with one wait state, each expecting the model's count."""
    corrections = casekit.predict(stim).health.rate_corrections(flips)
    for cycle in reads:
        access = cycle + 1
        stim.timed_rd(cycle, RATE_ECC_COUNT, ecc_count_at(corrections, access), 0xFFFFFFFF, access + 1)
    return corrections


def upset_rate_ecc(stim):
    """One flipped rate memory word between two visits of its readout, each counted once in RATE_ECC_COUNT."""
    origin, gen = _start(stim)
    last = casekit.mix(gen, origin + 200, 20, 400, charged_every=3, jitter=60)

    # Half a sweep after a visit of each readout, so that its next visit corrects the word
    flips = []
    sweep = origin // 256 + 2
    for k in range(24):
        readout = (37 * k + 5) % C.N_RO
        cycle = sweep * 256 + readout + 128
        stim.upset_at(cycle, "%s@%d" % (RATE_WORDS, readout), 3101 + k)
        flips.append((cycle, readout) + _rate_flip(3101 + k))
        sweep += 2
    visits = [cycle - 128 + 256 for cycle, *_ in flips]

    # The 11th correction, read in the last access cycle without it, and the 12th in the first with it
    corrections = _rate_reads(stim, flips, [visits[10] + 2, visits[11] + 3])
    stim.note("corrections at %s" % corrections)
    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (RATE_ECC_COUNT, len(corrections))]
    _no_fault(stim)
    casekit.finish(stim, max(last, visits[-1] + 400))


upset_rate_ecc.seed = 284


def _count_seed(base):
    """First seed from base whose flip of a rate record lands on a coded bit of the count word."""
    seed = base
    while _rate_flip(seed) != (COUNT_WORD, True):
        seed += 1
    return seed


def upset_rate_ecc_reset(stim):
    """Count words flipped before HEALTH local resets, each counted once at the next visit that rewrites it."""
    origin, gen = _start(stim, words=[(C.WD_TIMEOUT + 4 * W.HEALTH, 512)])
    last = casekit.mix(gen, origin + 200, 20, 400, charged_every=3, jitter=60)

    # Count words of four readouts at plain visits
    sweep = origin // 256 + 4
    plan = [(sweep * 256 + readout + 128, readout) for readout in (17, 77, 150, 180)]
    reads = [sweep * 256 + 256 + 200]

    # Two monitor resets from cycle 100 of a sweep, the first after a flip of the count word of 140,
    # whose next visit is its first after the reset, the second after a flip of that of 108, whose
    # next visit the reset leaves without effect. The testbench reads HM_STATUS in the first cycle
    # after each reset, and that read waits for the monitor's memory past s + 259. The bus is
    # therefore left unbounded over the reset, and the count is read before it and 420 cycles after.
    starts = []
    for readout in (140, 108):
        sweep += 4
        start = _force_reset(stim, W.HEALTH, sweep * 256 + 100 - 512)
        if start != sweep * 256 + 100:
            raise SystemExit("upset_rate_ecc_reset: monitor reset at %d, %d planned" % (start, sweep * 256 + 100))
        starts.append(start)
        plan.append((sweep * 256 + readout - 128, readout))
        reads += [start - 40, start + 16 + 420]
        stim.apb_bound(start - 20, 0)
        stim.apb_bound(start + 16 + 430, ACCESS_BOUND)

    # The count word of 140 once more at a plain visit, read in the first access cycle with it
    sweep += 3
    plan.append((sweep * 256 + 140 - 128, 140))
    reads.append(sweep * 256 + 140 + 3)

    flips = []
    for k, (cycle, readout) in enumerate(plan):
        seed = _count_seed(3501 + 20 * k)
        stim.upset_at(cycle, "%s@%d" % (RATE_WORDS, readout), seed)
        flips.append((cycle, readout) + _rate_flip(seed))
    stim.note("monitor resets at %s, count word flips at %s" % (starts, [cycle for cycle, *_ in flips]))

    # Every read and the end count from the model
    corrections = _rate_reads(stim, flips, sorted(reads))
    stim.note("corrections at %s" % corrections)
    if len(corrections) != len(flips):
        raise SystemExit("upset_rate_ecc_reset: %d of %d flips counted" % (len(corrections), len(flips)))
    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (RATE_ECC_COUNT, len(corrections))]
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.MASKLOG_STATUS]

    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post
    casekit.finish(stim, max(last, reads[-1] + 1000))


upset_rate_ecc_reset.seed = 288


def upset_flight_ecc(stim):
    """Every in-flight slot flipped once while three events wait at the longest latency, each counted once."""
    origin, gen = _start(stim, words=[(C.LATENCY, 255)])

    # Three gammas 20 cycles apart, then nothing until they are decided
    start = origin + 400
    for k in range(3):
        gen.gamma(k, start + 20 * k, energy=150.0)
    model = casekit.predict(stim)
    events = sorted(model.events, key=lambda ev: ev.t0)
    if len(events) != 3:
        raise SystemExit("upset_flight_ecc: %d events, 3 expected" % len(events))

    # Flip slot by slot after the last entry is written and before the second event reaches the head
    first = events[-1].t0 + events[-1].window + 24
    for slot in range(FLIGHT_DEPTH):
        stim.upset_at(first + slot, "%s@%d" % (FLIGHT_WORDS, slot), 3201 + slot)
    second_head = max(events[1].t0 + events[1].window + 3, events[0].decision - 2)
    if events[0].t0 + events[0].window + 3 + 16 > first or first + FLIGHT_DEPTH + 16 > second_head:
        raise SystemExit("upset_flight_ecc: the flips do not fall between the first and second head cycles")
    stim.note("events at %s, flips %d to %d, second head at %d" % ([ev.t0 for ev in events], first, first + FLIGHT_DEPTH - 1, second_head))

    # The head entry is decoded for as long as it waits, so the first event counts as well
    stim.extra_exp += ["reg %04X %X FFFFFFFF" % (FLIGHT_ECC_COUNT, len(events))]
    _no_fault(stim)
    last = casekit.mix(gen, events[-1].t0 + 600, 10, 400, charged_every=3)
    casekit.finish(stim, last)


upset_flight_ecc.seed = 285


# Pulse and count triplets of the corrected-error counts, in the fault group of UPSET_COUNT
ECC_COUNT = "*.u_ecc_count*"
ECC_COUNTS = (0x0518, 0x051C, 0x0520, 0x0524, 0x0528)



def _rate_seed(base):
    """First seed from base whose flip of one rate word lands on a coded bit of its slice."""
    seed = base
    while not _rate_flip(seed)[1]:
        seed += 1
    return seed


def upset_ecc_count(stim):
    """Single upsets in the corrected-error count triplets around and away from counted rate words."""
    origin, gen = _start(stim)
    last = casekit.mix(gen, origin + 200, 20, 400, charged_every=3, jitter=60)

    # One rate word flipped half a sweep before its visit v, then count copies flipped
    # around v, where the correction passes the pulse and count triplets, and later. Flips
    # are two cycles apart, because the triplet checker takes two flips of one triplet in
    # consecutive cycles as a copy that was not repaired.
    ledger = U.UpsetLedger()
    visits = []
    flips = []
    sweep = origin // 256 + 2
    for k in range(12):
        readout = (53 * k + 11) % C.N_RO
        cycle = sweep * 256 + readout + 128
        seed = _rate_seed(3301 + 20 * k)
        stim.upset_at(cycle, "%s@%d" % (RATE_WORDS, readout), seed)
        flips.append((cycle, readout) + _rate_flip(seed))
        visit = cycle + 128
        visits.append(visit)
        for j, offset in enumerate((k % 4 - 1, k % 4 + 1, 90)):
            stim.upset_at(visit + offset, ECC_COUNT, 4401 + 10 * k + j)
            ledger.add(visit + offset, ECC_COUNT)
        sweep += 2
    stim.note("%d count upsets from %d to %d" % (len(ledger.hits), ledger.hits[0][0], ledger.hits[-1][0]))

    # Read the fault group and the rate count in mid-run, and every count at the end
    middle = visits[5] + 120
    stim.timed_rd(middle, U.UPSET_COUNT + 4 * 11, ledger.count(11, middle), 0xFFFF)
    corrections = _rate_reads(stim, flips, [middle + 8])
    stim.extra_exp += ledger.lines()
    for addr in ECC_COUNTS:
        stim.extra_exp += ["reg %04X %X FFFFFFFF" % (addr, len(corrections) if addr == RATE_ECC_COUNT else 0)]
    _no_fault(stim)
    casekit.finish(stim, max(last, visits[-1] + 400))


upset_ecc_count.seed = 286


CASES = {
    "upset_tmr_mismatch": upset_tmr_mismatch,
    "upset_count_beat": upset_count_beat,
    "upset_count_adjacent": upset_count_adjacent,
    "upset_rate_write": upset_rate_write,
    "upset_log_walk": upset_log_walk,
    "upset_rate_ecc": upset_rate_ecc,
    "upset_rate_ecc_reset": upset_rate_ecc_reset,
    "upset_flight_ecc": upset_flight_ecc,
    "upset_ecc_count": upset_ecc_count,
}
