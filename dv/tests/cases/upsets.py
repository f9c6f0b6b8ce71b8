# Single upsets into the hardened registers and memories

from tkmodel import casekit
from tkmodel import config as C
from tkmodel import watchdog as W

# The setup bound allows 144 cycles for each weight row, which takes at most 36 (three
# writes and a command that waits up to 19 cycles for its slot), so the origin is
# placed 96 cycles a row earlier
ROW_SLACK = 96

# Name patterns of the upset groups. Each group takes its unit's scope and the
# registers that the hardening names, and every glob must match at least one
# triplet or memory array.
GROUPS = {
    "apb": [
        "*.u_cfg.u_apb.*",
        "*.u_cfg.u_apb.u_control",
        "*.u_cfg.u_apb.u_request",
        "*.u_cfg.u_apb.u_prdata",
        "*.u_cfg.u_shadow.u_read_valid",
    ],
    "weight_port": [
        "*.u_neuron_l1.u_port.*",
        "*.u_neuron_l2.u_port.*",
        "*.u_neuron_l1.*.u_bank.u_port",
        "*.u_neuron_l1.*.u_bank.u_scrub",
        "*.u_neuron_l2.*.u_bank.u_port",
        "*.u_neuron_l2.*.u_bank.u_scrub",
        "*.u_neuron_l1.u_port.u_rdata",
        "*.u_neuron_l1.u_port.u_wstatus",
        "*.u_neuron_l2.u_port.u_rdata",
        "*.u_neuron_l2.u_port.u_wstatus",
    ],
    "cfg_copy": [
        "*.u_cfg.u_commit.*",
        "*.u_cfg.u_commit.u_decode_index",
        "*.u_cfg.u_commit.u_load",
        "*.u_cfg.u_shadow.u_read_*",
        "*.u_cfg.u_active.u_rb_word",
    ],
    "sequencers": [
        "*.u_spike_enc.u_phase",
        "*.u_neuron_l1.u_phase",
        "*.u_neuron_l1.u_schedule",
        "*.u_neuron_l2.u_phase",
        "*.u_neuron_l2.u_schedule",
        "*.u_health_mon.u_sweep",
    ],
    "flags": [
        "*.u_trigger.u_s?_*",
        "*.u_trigger.u_engines.u_s3_*",
        "*.u_neuron_l1.*flags",
        "*.u_neuron_l1.u_held",
        "*.u_neuron_l1.u_uncorr",
        "*.u_neuron_l2.*flags",
        "*.u_neuron_l2.u_held",
        "*.u_neuron_l2.u_uncorr",
    ],
    "tower_delay": ["*.u_coinc.*", "*.u_coinc.u_age"],
    # Triplets only, so that no stored entry takes a flip before its own single one
    "logs": [
        "*.u_fault_mgr.u_log.*",
        "*.u_health_mon.u_masklog.u_log.*",
        "*.u_health_mon.u_masklog.u_entry",
        "*.u_health_mon.u_masklog.u_overflow*",
    ],
    "health": ["*.u_health_mon.*", "*.u_health_mon.u_rate.*", "*.u_health_mon.g_ro*", "*.u_health_mon.u_class"],
    "cfg_check": ["*.u_cfg.u_commit.u_check*", "*.u_cfg.u_commit.u_check.*"],
    "window": ["*.u_coinc.u_window.*", "*.u_coinc.u_window.u_t0", "*.u_coinc.u_window.u_summary"],
    "link_lock": ["*.u_link_rx.*", "*.u_link_rx*.u_lock"],
    "mismatch": [
        "*.u_mismatch",
        "*.u_cfg.u_mismatch",
        "*.u_health_mon.u_mismatch",
        "*.u_spike_enc.u_mismatch",
        "*.u_neuron_l1.u_mismatch",
        "*.u_neuron_l2.u_mismatch",
        "*.u_fault_mgr.u_flag",
    ],
}

# Entry arrays of the two logs, for single upsets word by word
FAULT_LOG = "*.u_fault_mgr.u_log"
MASK_LOG = "*.u_health_mon.u_masklog.u_log"

# Unit scopes of every hardened group, for the long upset runs
SCOPES = [
    "*.u_input_cond.*",
    "*.u_link_rx.*",
    "*.u_health_mon.*",
    "*.u_coinc.*",
    "*.u_spike_enc.*",
    "*.u_neuron_l1.*",
    "*.u_neuron_l2.*",
    "*.u_trigger.*",
    "*.u_cfg.*",
    "*.u_evt_out.*",
    "*.u_counters.*",
    "*.u_fault_mgr.*",
]

# UPSET_COUNT group of each unit scope, by the unit IDs of the watchdog. The
# counts themselves are in group 11 as well, so a case never flips them together
# with the fault manager.
UPSET_COUNT = 0x0540
UNIT_GROUPS = {
    "*.u_input_cond.*": W.COND,
    "*.u_link_rx.*": W.LINK,
    "*.u_health_mon.*": W.HEALTH,
    "*.u_coinc.*": W.COINC,
    "*.u_spike_enc.*": W.SPIKE,
    "*.u_neuron_l1.*": W.L1,
    "*.u_neuron_l2.*": W.L2,
    "*.u_trigger.*": W.TRIGGER,
    "*.u_cfg.*": W.CFG,
    "*.u_evt_out.*": W.EVT_OUT,
    "*.u_counters.*": W.COUNT,
    "*.u_fault_mgr.*": 11,
    "*.u_upset_count.*": 11,
}

# Units whose upset counts each case checks
MISMATCH_COUNTS = {
    "apb": ["*.u_cfg.*"],
    "weight_port": ["*.u_neuron_l1.*", "*.u_neuron_l2.*"],
    "cfg_copy": ["*.u_cfg.*"],
    "sequencers": ["*.u_spike_enc.*", "*.u_neuron_l1.*", "*.u_neuron_l2.*", "*.u_health_mon.*"],
    "flags": ["*.u_trigger.*", "*.u_neuron_l1.*", "*.u_neuron_l2.*"],
    "tower_delay": ["*.u_coinc.*"],
    "logs": ["*.u_fault_mgr.*", "*.u_health_mon.*"],
    "health": ["*.u_health_mon.*"],
    "cfg_check": ["*.u_cfg.*"],
    "window": ["*.u_coinc.*"],
    "link_lock": ["*.u_link_rx.*"],
    "mismatch": ["*.u_cfg.*", "*.u_health_mon.*", "*.u_spike_enc.*", "*.u_neuron_l1.*", "*.u_neuron_l2.*", "*.u_fault_mgr.*"],
}

FAULT_HEAD = C.FAULT_STATUS + 4
NN_RDATA_LO = C.NN_WADDR + 0x10
NN_RDATA_HI = C.NN_WADDR + 0x14
NN_WSTATUS = C.NN_WADDR + 0x18
HM_FAST = [(C.HM_WINDOW, 16), (C.HM_HOT_ON, 20), (C.HM_HOT_OFF, 10), (C.HM_STUCK, 2048)]

# Longest access without a commit: a weight command within 19 cycles plus the
# slave's wait states, with room for a health status read
ACCESS_BOUND = 64


def _start(stim, words=(), weights=True):
    """Weight set, configuration and commit; returns origin and generator."""
    fields = []
    if weights:
        # Commit the words ahead of the weight rows, so that a new HM_WINDOW is active
        # before the sweep counter reaches it
        if words:
            for addr, value in words:
                stim.wr(addr, value)
            stim.commit()
            words = ()
        threshold = casekit.load_weight_set(stim)
        fields = casekit.core_thresholds(threshold)
    origin = casekit.setup(stim, words=words, fields=fields, margin=-ROW_SLACK * stim.weight_rows)
    stim.apb_bound(origin, ACCESS_BOUND)
    return origin, casekit.generator(stim)


def _stream(stim, group, start, stop, every, seed, single=False):
    """Upsets into one group from start to stop, with the group's mismatch count where it has one.
    Single upsets place one command in each cycle, each with its own seed."""
    units = MISMATCH_COUNTS.get(group, [])
    pattern = ",".join(GROUPS[group])
    lead = max(64, 8 * len(units) + 16)
    for k, glob in enumerate(units):
        stim.mismatch_mark(start - lead + 8 * k, UPSET_COUNT + 4 * UNIT_GROUPS[glob], 0, 16, glob)
    if single:
        for k, cycle in enumerate(range(start, stop, every)):
            stim.upset_at(cycle, pattern, seed + k)
    else:
        stim.upset_named(start, pattern, every, seed)
        stim.upset_named_off(stop)
    for k, glob in enumerate(units):
        stim.mismatch_check(stop + 64 + 8 * k, UPSET_COUNT + 4 * UNIT_GROUPS[glob], 0, 16, glob)


def _no_fault(stim, masks=True):
    """An empty fault log, no local reset, and no mask log entry."""
    stim.extra_exp += ["reg %04X 0 FFFF003F" % C.FAULT_STATUS]
    stim.extra_exp += ["reg %04X 0 80000000" % FAULT_HEAD]
    if masks:
        stim.extra_exp += ["reg %04X 0 FFFF003F" % C.MASKLOG_STATUS]


def _physics(gen, start, stop, spacing=300):
    """Gammas and charged particles over every tower; returns the last cycle used."""
    count = max(1, (stop - start) // spacing)
    return casekit.mix(gen, start, count, spacing, charged_every=3, jitter=60)


def _weight_rows():
    """Every row of both layers, as (layer, index, row)."""
    rows = [(0, core, row) for core in range(C.N_CORES) for row in range(64)]
    rows += [(1, neuron, row) for neuron in range(C.N_OUT) for row in range(C.N_CORES)]
    return rows


def _read_row(stim, cycle, layer, index, row, status=True):
    """Read one weight row back and compare it with the stored data."""
    table = stim.weights.l2 if layer else stim.weights.l1
    data = table.get((index, row), 0)
    stim.timed_wr(cycle, C.NN_WADDR, row | index << 6 | layer << 10)
    stim.timed_wr(cycle + 4, C.NN_WCMD, 2)
    stim.timed_rd(cycle + 8, NN_RDATA_LO, data & 0xFFFFFFFF)
    stim.timed_rd(cycle + 12, NN_RDATA_HI, data >> 32 & 0xFFFFFF)
    if status:
        stim.timed_rd(cycle + 16, NN_WSTATUS, 0, 3)


def _read_weights(stim, cycle, spacing=36, status=True, rows=None):
    """Weight read-back, of every row unless rows are given; returns the next free cycle."""
    for layer, index, row in rows or _weight_rows():
        _read_row(stim, cycle, layer, index, row, status)
        cycle += spacing
    return cycle


def _read_shadow(stim, cycle, spacing=8):
    """Every shadow word read back against the model's shadow set; returns the next free cycle."""
    for addr, value in sorted(stim.shadow.words.items()):
        stim.timed_rd(cycle, addr, value)
        cycle += spacing
    return cycle


def _write_row(stim, cycle, layer, index, row):
    """Write a row again with the data it holds, so the model's weights stay valid."""
    table = stim.weights.l2 if layer else stim.weights.l1
    data = table.get((index, row), 0)
    stim.timed_wr(cycle, C.NN_WADDR, row | index << 6 | layer << 10)
    stim.timed_wr(cycle + 4, C.NN_WDATA_LO, data & 0xFFFFFFFF)
    stim.timed_wr(cycle + 8, C.NN_WDATA_HI, data >> 32 & 0xFFFFFF)
    stim.timed_wr(cycle + 12, C.NN_WCMD, 1)


def upset_apb(stim):
    """APB slave state and shadow read-valid upsets while idle and in mid-access, with read-back."""
    origin, gen = _start(stim)
    last = _physics(gen, origin + 200, origin + 6000)

    # Idle bus first, then accesses back to back under the same stream
    cycle = _read_shadow(stim, origin + 6200)
    cycle = _read_weights(stim, cycle + 100, rows=_weight_rows()[::4])
    last = max(last, _physics(gen, origin + 6200, cycle))
    cycle = _read_shadow(stim, cycle + 100, spacing=6)
    _stream(stim, "apb", origin + 100, cycle, 13, 1701)
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 200))


upset_apb.seed = 171


def upset_weight_port(stim):
    """Port and scrub register upsets during host row writes and scrubbing, with read-back."""
    origin, gen = _start(stim)
    last = _physics(gen, origin + 200, origin + 4000)

    # Rewrite every fourth row with its data while the neural path is held
    rows = _weight_rows()[::4]
    hold = origin + 4400
    stim.timed_wr(hold, C.CTRL, 2)
    cycle = hold + 40
    for layer, index, row in rows:
        _write_row(stim, cycle, layer, index, row)
        cycle += 24
    stim.timed_wr(cycle + 40, C.CTRL, 0)

    # Physics with scrubbing, then the read-back
    last = max(last, _physics(gen, cycle + 300, cycle + 6000))
    cycle = _read_weights(stim, last + 100, rows=rows)
    _stream(stim, "weight_port", origin + 100, cycle, 7, 1702)
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 200))


upset_weight_port.seed = 172


def upset_cfg_copy(stim):
    """Upsets at every copy step of a host commit, active set exact by CFG_CRC and decisions."""
    origin, gen = _start(stim)
    last = _physics(gen, origin + 200, origin + 3000)

    # New latency, mode and prescale in the shadow set, then the commit
    write = last + 200
    stim.timed_wr(write - 12, C.LATENCY, 150)
    stim.timed_wr(write - 8, C.PRESCALE, 1)
    stim.timed_wr(write - 4, C.MERGE, stim.shadow.words[C.MERGE] ^ 1 << 8)
    stim.timed_wr(write, C.CTRL, 1)
    stim.apb_bound(write - 16, 0)
    model = casekit.predict(stim)
    commit = [c for c in model.commits if c.host][0]
    stim.note("host request %d, drain end %d, flush %d" % (commit.request, commit.drain, commit.flush))

    # One upset at every third step of the copy
    _stream(stim, "cfg_copy", commit.drain + 1, commit.flush + 1, 3, 1703, single=True)
    stim.apb_bound(commit.settle_end + 8, ACCESS_BOUND)
    stim.timed_rd(commit.settle_end + 16, C.CFG_CRC, stim.shadow.crc())
    last = _physics(gen, commit.settle_end + 300, commit.settle_end + 5000)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_cfg_copy.seed = 173


def upset_sequencers(stim):
    """Tick sequencer and health sweep upsets while events pass."""
    origin, gen = _start(stim)
    _stream(stim, "sequencers", origin + 100, origin + 10000, 17, 1704)
    last = _physics(gen, origin + 200, origin + 10000, spacing=211)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_sequencers.seed = 174


def upset_flags(stim):
    """Trigger stage flags and layer 1 and 2 per-tick flags while events pass."""
    origin, gen = _start(stim)
    _stream(stim, "flags", origin + 100, origin + 10000, 11, 1705)
    last = _physics(gen, origin + 200, origin + 10000, spacing=173)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_flags.seed = 175


def upset_tower_delay(stim):
    """Tower delay upsets during traffic, with delays spread over the towers."""
    fields = [(C.TOWER + 4 * t, 0, 6, 3 * t) for t in range(C.N_TOWERS)]
    threshold = casekit.load_weight_set(stim)
    origin = casekit.setup(stim, fields=fields + casekit.core_thresholds(threshold), margin=-ROW_SLACK * stim.weight_rows)
    stim.apb_bound(origin, ACCESS_BOUND)
    gen = casekit.generator(stim)
    _stream(stim, "tower_delay", origin + 100, origin + 10000, 5, 1706)
    last = _physics(gen, origin + 200, origin + 10000, spacing=157)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_tower_delay.seed = 176


def _force_reset(stim, unit, low_at):
    """Beat every cycle up to low_at - 1, then stop; returns the reset start."""
    stim.heartbeat(low_at - 16, unit, "high")
    stim.heartbeat(low_at, unit, "low")
    return low_at + W.Watchdog._timeout(stim.active, unit)


def upset_logs(stim):
    """Fault log and mask log entries upset while held, then read back exactly."""
    words = HM_FAST + [(C.WD_TIMEOUT + 4 * W.COUNT, 512)]
    origin, gen = _start(stim, words=words, weights=False)

    # Mask log entries from two stuck readouts, covered by busy over the mask updates
    for readout in (21, 140):
        gen.stuck(readout, origin + 300)
    spans = casekit.cover_commits(stim, casekit.mask_updates(stim))

    # Fault log entries from three resets of the counter unit
    low_at = origin + 2000
    for k in range(3):
        start = _force_reset(stim, W.COUNT, low_at)
        low_at = start + W.SPAN + 400
    last = casekit.mix(gen, origin + 200, 40, 600, charged_every=3, avoid=spans)

    # Pointer and staging upsets, then one upset in each held entry, then the reads
    _stream(stim, "logs", low_at, low_at + 20000, 7, 1707)
    model = casekit.predict(stim)
    cycle = low_at + 20100

    # A corrected or uncorrectable entry at the head changes no upset count
    counts = [("*.u_fault_mgr.*", 11), ("*.u_health_mon.*", W.HEALTH)]
    for k, (glob, group) in enumerate(counts):
        stim.mismatch_mark(cycle - 20 + 8 * k, UPSET_COUNT + 4 * group, 0, 16, glob)
    for word in range(3):
        stim.upset_at(cycle, "%s@%d" % (FAULT_LOG, word), 1800 + word)
        cycle += 5
    held = [entry for entry in model.health.log[:32] if entry[0] + 3 < low_at + 20000]
    for word in range(len(held)):
        stim.upset_at(cycle, "%s@%d" % (MASK_LOG, word), 1900 + word)
        cycle += 5
    cycle = casekit.read_mask_log(stim, model, cycle + 100)
    for k, (glob, group) in enumerate(counts):
        stim.mismatch_check(cycle + 8 * k, UPSET_COUNT + 4 * group, 0, 16, glob)
    cycle += 8 * len(counts)

    # The testbench reads HM_STATUS of the masked readouts at the end, which waits for the monitor's memory
    stim.apb_bound(cycle, 1024)

    def post(model):
        stim.extra_exp += model.watchdog.lines(model)

    stim.post = post
    casekit.finish(stim, max(last, cycle + 200))


upset_logs.seed = 177


def upset_health(stim):
    """Health monitor upsets under dark pulses: no mask change, no log entry, status exact."""
    origin, gen = _start(stim, words=HM_FAST)
    # Every 40 cycles, so that no rate word takes two upsets between its visits
    _stream(stim, "health", origin + 100, origin + 30000, 40, 1708)
    gen.dark_pulses(range(C.N_RO), 100e3, origin + 64, origin + 30000)
    last = _physics(gen, origin + 200, origin + 30000)
    # HM_STATUS reads wait for the monitor's memory, for which no bound is given
    model = casekit.predict(stim)
    cycle = origin + 30300
    stim.apb_bound(cycle - 100, 1024)
    for readout in range(0, C.N_RO, 7):
        read = casekit.quiet_read_cycle(readout, cycle)
        stim.timed_rd(read, C.HM_STATUS + 4 * readout, casekit.hm_status(model, readout, read))
        cycle = read + 256
    _no_fault(stim)
    casekit.finish(stim, max(last, cycle + 200))


upset_health.seed = 178


def upset_cfg_check(stim):
    """Check pipeline upsets during a good, a refused and a repaired host commit."""
    origin, gen = _start(stim, weights=False)
    last = _physics(gen, origin + 200, origin + 3000)

    # A good commit, which must pass and load the new latency and prescale
    write = last + 200
    stim.timed_wr(write - 8, C.LATENCY, 160)
    stim.timed_wr(write - 4, C.PRESCALE, 2)
    commit = _checked_commit(stim, write, 1709)
    stim.timed_rd(commit.settle_end + 16, C.CFG_CRC, stim.shadow.crc())
    stim.timed_rd(commit.settle_end + 24, C.STATUS, 0, 0x2)
    last = _physics(gen, commit.settle_end + 300, commit.settle_end + 4000)

    # An out-of-range latency, which must be refused at its word
    write = last + 200
    stim.timed_wr(write - 4, C.LATENCY, 50)
    index = stim.shadow.check()
    refused = _checked_commit(stim, write, 1710)
    stim.timed_rd(refused.check_end + 20, C.STATUS, 0x2 | index << 16, 0x01FF0002)
    last = _physics(gen, refused.check_end + 300, refused.check_end + 3000)

    # The latency repaired, and a commit that passes and clears COMMIT_REFUSED
    write = last + 200
    stim.timed_wr(write - 4, C.LATENCY, 170)
    commit = _checked_commit(stim, write, 1711)
    stim.timed_rd(commit.settle_end + 16, C.CFG_CRC, stim.shadow.crc())
    stim.timed_rd(commit.settle_end + 24, C.STATUS, 0, 0x2)
    last = _physics(gen, commit.settle_end + 300, commit.settle_end + 4000)
    _no_fault(stim)
    casekit.finish(stim, last)


def _checked_commit(stim, write, seed):
    """Host commit requested by a write, with upsets every third cycle of its check; returns its sequence."""
    stim.timed_wr(write, C.CTRL, 1)
    model = casekit.predict(stim)
    sequence = max(model.commits + model.refusals, key=lambda c: c.request)
    if sequence.request != write + 1:
        raise SystemExit("upset_cfg_check: the commit written at %d is not served from its request" % write)
    stim.note("commit: request %d, check %d to %d, refused %d" % (sequence.request, sequence.start + 1, sequence.start + HOST_CHECK, sequence.refused))
    _stream(stim, "cfg_check", sequence.start + 1, sequence.start + HOST_CHECK + 1, 3, seed)
    return sequence


upset_cfg_check.seed = 179

# The check of a host sequence taken at s runs from s + 1 to s + 453
HOST_CHECK = 453


def upset_window(stim):
    """Window control, t0 and summary upsets with windows of 24 cycles opening back to back."""
    origin, gen = _start(stim, words=[casekit.windows(window=24)], weights=False)
    _stream(stim, "window", origin + 100, origin + 12000, 3, 1712)
    last = _physics(gen, origin + 200, origin + 12000, spacing=70)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_window.seed = 180


def upset_link_lock(stim):
    """Receiver lock state upsets during link traffic with frame errors, lock losses and relocks."""
    origin, gen = _start(stim, weights=False)
    stop = origin + 30000
    _stream(stim, "link_lock", origin + 100, stop, 5, 1713)
    last = _physics(gen, origin + 200, stop, spacing=250)

    # Bad frames on every link in turn, and two outages that drop lock
    errors = ("crc_err", "seq_err", "sync_err")
    cycle = origin + 400
    for k in range(48):
        link = k % C.N_TOWERS
        gen.track_frame(link, cycle, 0, 0, 0, 0, error=errors[k % 3])
        cycle += 450
    for link, start in ((5, origin + 9000), (12, origin + 21000)):
        stim.link_off(start, link, start + 200)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_link_lock.seed = 181


def upset_mismatch(stim):
    """Mismatch flag upsets of every unit that has them, with each unit's upset count checked."""
    origin, gen = _start(stim, weights=False)
    _stream(stim, "mismatch", origin + 200, origin + 16000, 7, 1714)
    last = _physics(gen, origin + 200, origin + 16000)
    _no_fault(stim)
    casekit.finish(stim, last)


upset_mismatch.seed = 182


CASES = {
    "upset_apb": upset_apb,
    "upset_weight_port": upset_weight_port,
    "upset_cfg_copy": upset_cfg_copy,
    "upset_sequencers": upset_sequencers,
    "upset_flags": upset_flags,
    "upset_tower_delay": upset_tower_delay,
    "upset_logs": upset_logs,
    "upset_health": upset_health,
    "upset_cfg_check": upset_cfg_check,
    "upset_window": upset_window,
    "upset_link_lock": upset_link_lock,
    "upset_mismatch": upset_mismatch,
}
