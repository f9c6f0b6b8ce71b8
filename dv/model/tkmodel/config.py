# Register map and configuration set

from .crc import crc32_words

N_TILES = 96
N_RO = 192
N_TOWERS = 16
N_CORES = 16
N_NPC = 8
N_OUT = 16
N_ENG = 16
N_SPK = N_TILES + 10 * N_TOWERS
N_UNITS = 11
CFG_WORDS = 448

# Control, status and counters
ID = 0x0000
VERSION = 0x0004
CTRL = 0x0008
STATUS = 0x000C
COMMIT_TIME = 0x0010
CFG_CRC = 0x0014
COMMIT_COUNT = 0x0018
CFG_ECC = 0x001C
CNT_SNAP = 0x0020
EVENT_NUMBER = 0x0100
ELAPSED_LO = 0x0104
LIVE_LO = 0x010C
DEAD_LO = 0x0114
CLASS_BASE = 0x0124
SPIKE_OVERFLOW = 0x0138
PPS_STATUS = 0x013C
TMR_MISMATCH = 0x0140
ENG_FIRED = 0x0200
ENG_PASSED = 0x0240
PRESC_COUNT = 0x0280
LINK_BASE = 0x0400
FAULT_STATUS = 0x0500
WD_RESETS = 0x0514
MASKLOG_STATUS = 0x0600
MASKLOG_HEAD = 0x0604
MASKLOG_TIME_LO = 0x0608
MASKLOG_TIME_HI = 0x060C
MASKLOG_POP = 0x0610
NN_WADDR = 0x0700
NN_WDATA_LO = 0x0704
NN_WDATA_HI = 0x0708
NN_WCMD = 0x070C
NN_ECC_COUNT = 0x071C
NN_INVALID = 0x0720
HM_STATUS = 0x0800

# Shadow set
CFG_BASE = 0x1000
MODE = 0x1000
LATENCY = 0x1004
WINDOWS = 0x1008
MERGE = 0x100C
POLICY = 0x1010
CAL_PERIOD = 0x1014
PATTERN_MASK = 0x1018
TIME_NOMINAL = 0x101C
TIME_TOLERANCE = 0x1020
HM_WINDOW = 0x1024
HM_HOT_ON = 0x1028
HM_HOT_OFF = 0x102C
HM_DEAD_ON = 0x1030
HM_DEAD_OFF = 0x1034
HM_STUCK = 0x1038
HM_CTRL = 0x103C
WD_CTRL = 0x1040
MODE_CFG = 0x1100
PRESCALE = 0x1180
ENG = 0x1200
CORE = 0x1280
L2_CFG0 = 0x1300
L2_CFG1 = 0x1304
TOWER = 0x1340
WD_TIMEOUT = 0x1380
TILE = 0x1400

# Summary bits
TRACK, TRACK_VETOED, TRACK_CLEAR, CAL_LOW, CAL_HIGH, TILE_BIT = 0, 1, 2, 3, 4, 5
PERIODIC, PATTERN, UNKNOWN_TOWER, UNKNOWN_VETO, FLYWHEEL = 6, 7, 8, 9, 10
SPIKE_OVF, WEIGHT_UNCORR, CORE_INVALID, NEURAL_HELD = 11, 12, 13, 14

# Decision classes, in counter order
ACCEPTED, NO_ENGINE, PRESCALED, DEAD, POLICY_VETO = 0, 1, 2, 3, 4
CLASS_NAMES = ["ACCEPTED", "NO_ENGINE", "PRESCALED", "DEAD", "POLICY_VETO"]

# Overrides
AUTO, FORCE_ON, FORCE_OFF = 0, 1, 2

MODE_RESET = [
    (16, 128, 1, 0x07, 0x0007, 96),
    (16, 128, 0, 0x31, 0x0018, 96),
    (48, 192, 0, 0x05, 0x0003, 192),
    (16, 128, 1, 0x07, 0x0007, 48),
]
ENG_RESET = {0: (0x4, 0x2), 1: (0x10, 0), 2: (0x10001, 0x2), 3: (0x40, 0), 4: (0x80, 0)}


def _word_table():
    masks = {}
    resets = {}

    def put(addr, mask, reset=0):
        masks[addr] = mask
        resets[addr] = reset & mask

    put(MODE, 0x3)
    put(LATENCY, 0xFF, 192)
    put(WINDOWS, 0x3F3F3F3F, 8 | 4 << 8 | 8 << 16 | 8 << 24)
    put(MERGE, 0x10F, 4)
    put(POLICY, 0x7F, 0x02)
    put(CAL_PERIOD, 0xFFFFFF)
    put(PATTERN_MASK, 0xFFFF)
    put(TIME_NOMINAL, 0x7FFFFFF, 96000000)
    put(TIME_TOLERANCE, 0xFFFFFF, 4800)
    put(HM_WINDOW, 0xFFFF, 4096)
    put(HM_HOT_ON, 0xFFFFFF, 1000)
    put(HM_HOT_OFF, 0xFFFFFF, 500)
    put(HM_DEAD_ON, 0xFFFFFF, 0)
    put(HM_DEAD_OFF, 0xFFFFFF, 0)
    put(HM_STUCK, 0xFFFFFF, 9600)
    put(HM_CTRL, 0x1, 1)
    put(WD_CTRL, 0xFFFFFF0F, 4 | 0x100000 << 8)
    for m, (low, high, run, openers, engines, deadtime) in enumerate(MODE_RESET):
        put(MODE_CFG + 8 * m, 0x3F01FFFF, low | high << 8 | run << 16 | openers << 24)
        put(MODE_CFG + 8 * m + 4, 0xFFFFFFFF, engines | deadtime << 16)
        for j in range(8):
            put(PRESCALE + 32 * m + 4 * j, 0xFFFFFFFF)
    for e in range(N_ENG):
        require, forbid = ENG_RESET.get(e, (0, 0))
        put(ENG + 8 * e, 0xFFFFFFFF, require)
        put(ENG + 8 * e + 4, 0xFFFFFFFF, forbid)
    for c in range(N_CORES):
        put(CORE + 8 * c, 0xFFFFFFFF, 64)
        put(CORE + 8 * c + 4, 0xF0F, 3 | 2 << 8)
    put(L2_CFG0, 0xFFFFFFFF, 32)
    put(L2_CFG1, 0xF0F, 3 | 2 << 8)
    for t in range(N_TOWERS):
        put(TOWER + 4 * t, 0x3F)
    for u in range(N_UNITS):
        put(WD_TIMEOUT + 4 * u, 0xFFFF, 4096)
    for t in range(N_TILES):
        put(TILE + 8 * t, 0x33FF33FF, 2 | 8 << 4 | 2 << 16 | 8 << 20)
        put(TILE + 8 * t + 4, 0xFFFF003F, 1 << (16 + t % 16))
    return masks, resets


WORD_MASK, WORD_RESET = _word_table()


def _signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Config:
    """One configuration set, held as shadow words by byte address."""

    def __init__(self, words=None):
        self.words = dict(WORD_RESET) if words is None else dict(words)

    def copy(self):
        return Config(self.words)

    def write(self, addr, value):
        if addr in WORD_MASK:
            self.words[addr] = value & WORD_MASK[addr]
            return True
        return False

    def set_field(self, addr, lsb, width, value):
        mask = ((1 << width) - 1) << lsb
        self.write(addr, (self.words[addr] & ~mask) | ((value << lsb) & mask))

    def field(self, addr, lsb, width):
        return (self.words[addr] >> lsb) & ((1 << width) - 1)

    def changed_words(self):
        return [(a, v) for a, v in sorted(self.words.items()) if v != WORD_RESET[a]]

    def crc(self):
        words = [0] * CFG_WORDS
        for addr, value in self.words.items():
            words[(addr - CFG_BASE) // 4] = value
        return crc32_words(words)

    # Range check of the commit, first failing word index or None
    def check(self):
        def bad(addr):
            return (addr - CFG_BASE) // 4

        latency = self.field(LATENCY, 0, 8)
        if not 96 <= latency <= 255:
            return bad(LATENCY)
        for lsb in (0, 8, 16, 24):
            if not 1 <= self.field(WINDOWS, lsb, 6) <= 32:
                return bad(WINDOWS)
        if not 1 <= self.field(MERGE, 0, 4) <= 15:
            return bad(MERGE)
        nominal = self.field(TIME_NOMINAL, 0, 27)
        if nominal < 1024:
            return bad(TIME_NOMINAL)
        if 4 * self.field(TIME_TOLERANCE, 0, 24) >= nominal:
            return bad(TIME_TOLERANCE)
        if self.field(HM_WINDOW, 0, 16) < 16:
            return bad(HM_WINDOW)
        if self.field(HM_HOT_OFF, 0, 24) > self.field(HM_HOT_ON, 0, 24):
            return bad(HM_HOT_OFF)
        if self.field(HM_DEAD_OFF, 0, 24) < self.field(HM_DEAD_ON, 0, 24):
            return bad(HM_DEAD_OFF)
        for t in range(N_TOWERS):
            if self.field(TOWER + 4 * t, 0, 6) > 48:
                return bad(TOWER + 4 * t)
        for u in range(N_UNITS):
            if self.field(WD_TIMEOUT + 4 * u, 0, 16) < 64:
                return bad(WD_TIMEOUT + 4 * u)
        for t in range(N_TILES):
            ro = TILE + 8 * t
            for lsb in (0, 16):
                if not 1 <= self.field(ro, lsb, 4) <= 15:
                    return bad(ro)
            for lsb in (12, 28):
                if self.field(ro, lsb, 2) == 3:
                    return bad(ro)
            if self.field(ro + 4, 0, 6) > 48:
                return bad(ro + 4)
        return None

    # Decoded view for the model
    def view(self):
        return ConfigView(self)


class ConfigView:
    def __init__(self, cfg):
        f = cfg.field
        self.mode = f(MODE, 0, 2)
        self.latency = f(LATENCY, 0, 8)
        self.window = f(WINDOWS, 0, 6)
        self.acd_stretch = f(WINDOWS, 8, 6)
        self.tkr_stretch = f(WINDOWS, 16, 6)
        self.cal_stretch = f(WINDOWS, 24, 6)
        self.ab_window = f(MERGE, 0, 4)
        self.merge_or = f(MERGE, 8, 1)
        self.policy = f(POLICY, 0, 7)
        self.cal_period = f(CAL_PERIOD, 0, 24)
        self.pattern_mask = f(PATTERN_MASK, 0, 16)
        self.time_nominal = f(TIME_NOMINAL, 0, 27)
        self.time_tolerance = f(TIME_TOLERANCE, 0, 24)
        self.hm_window = f(HM_WINDOW, 0, 16)
        self.hot_on = f(HM_HOT_ON, 0, 24)
        self.hot_off = f(HM_HOT_OFF, 0, 24)
        self.dead_on = f(HM_DEAD_ON, 0, 24)
        self.dead_off = f(HM_DEAD_OFF, 0, 24)
        self.stuck = f(HM_STUCK, 0, 24)
        self.automask = f(HM_CTRL, 0, 1)
        m = self.mode
        self.cal_low = f(MODE_CFG + 8 * m, 0, 8)
        self.cal_high = f(MODE_CFG + 8 * m, 8, 8)
        self.neural_run = f(MODE_CFG + 8 * m, 16, 1)
        self.openers = f(MODE_CFG + 8 * m, 24, 6)
        self.eng_enable = f(MODE_CFG + 8 * m + 4, 0, 16)
        self.deadtime = f(MODE_CFG + 8 * m + 4, 16, 16)
        self.prescale = [f(PRESCALE + 32 * m + 4 * (e // 2), 16 * (e % 2), 16) for e in range(N_ENG)]
        self.require = [f(ENG + 8 * e, 0, 32) for e in range(N_ENG)]
        self.forbid = [f(ENG + 8 * e + 4, 0, 32) for e in range(N_ENG)]
        self.core_threshold = [_signed16(f(CORE + 8 * c, 0, 16)) for c in range(N_CORES)]
        self.core_reset = [_signed16(f(CORE + 8 * c, 16, 16)) for c in range(N_CORES)]
        self.core_leak = [f(CORE + 8 * c + 4, 0, 4) for c in range(N_CORES)]
        self.core_refractory = [f(CORE + 8 * c + 4, 8, 4) for c in range(N_CORES)]
        self.l2_threshold = _signed16(f(L2_CFG0, 0, 16))
        self.l2_reset = _signed16(f(L2_CFG0, 16, 16))
        self.l2_leak = f(L2_CFG1, 0, 4)
        self.l2_refractory = f(L2_CFG1, 8, 4)
        self.tower_delay = [f(TOWER + 4 * t, 0, 6) for t in range(N_TOWERS)]
        self.width = [0] * N_RO
        self.holdoff = [0] * N_RO
        self.override = [0] * N_RO
        self.tile_delay = [0] * N_TILES
        self.veto_map = [0] * N_TILES
        for t in range(N_TILES):
            ro = TILE + 8 * t
            for side, lsb in ((0, 0), (1, 16)):
                r = 2 * t + side
                self.width[r] = f(ro, lsb, 4)
                self.holdoff[r] = f(ro, lsb + 4, 6)
                self.override[r] = f(ro, lsb + 12, 2)
            self.tile_delay[t] = f(ro + 4, 0, 6)
            self.veto_map[t] = f(ro + 4, 16, 16)
